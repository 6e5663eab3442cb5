#!/usr/bin/env bash
# ---------------------------------------------------------------------------
# eqcheck.sh  Equivalence of synthesized and routed netlists to RTL
# ---------------------------------------------------------------------------

set -euo pipefail

ROOT=$(cd "$(dirname "${BASH_SOURCE[0]}")/.." && pwd)
GATESYN=${GATESYN:-gatesyn}
EQCHECK=${EQCHECK:-eqcheck}
SYNTH_SDC=${SYNTH_SDC:-syn/wgx_dsa.sdc}
EQCHECK_WALL=${EQCHECK_WALL:-3600}
EQCHECK_THREADS=${EQCHECK_THREADS:-4}
EQCHECK_RSS=${EQCHECK_RSS:-}

usage() {
  cat >&2 << 'EOF'
usage: tools/eqcheck.sh TOP FILELIST OUTDIR [ROUTED_NETLIST]

Proves the netlist build/synth/TOP/TOP.v, and the routed netlist when one is
given, equal to the RTL of FILELIST with eqcheck. Synthesis is run again
with its stages kept as hints, and its netlist must match build/synth/TOP/TOP.v
byte for byte. Paths count from the repository root.

Environment: EQCHECK_WALL (3600 s a proof), EQCHECK_THREADS (4), EQCHECK_RSS
(GB a proof, unset by default; a budget keeps the hinted search of a large
top from the kernel's out-of-memory kill on a machine shared with a layout).
Exit status: 0 every netlist proved equal, 1 otherwise.
Each proof leaves one line of OUTDIR/results.txt: TOP NETLIST RESULT SECONDS,
where RESULT is PASS, FAIL (not equal), UNDECIDED, TIMEOUT, REFUSED or ERROR.
EOF
  exit 2
}

fail() {
  echo "eqcheck: $*" >&2
  echo "eqcheck: FAIL (did not run)" >&2
  exit 1
}

[[ $# -eq 3 || $# -eq 4 ]] || usage
top=$1
file_list=$2
out_dir=$3
routed=${4:-}

cd "$ROOT"
command -v "$GATESYN" > /dev/null || fail "$GATESYN is not on PATH"
command -v "$EQCHECK" > /dev/null || fail "$EQCHECK is not on PATH"
[[ -n ${FLOW_HOME:-} && -d $FLOW_HOME/platforms/asap7 ]] || fail "FLOW_HOME does not hold the asap7 platform"

lib_dir=$FLOW_HOME/platforms/asap7/lib/NLDM
cell_libs=(asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz
  asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz
  asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz)
macro_libs=(fakeram7_256x256.lib fakeregfile_128x64.lib)
netlist=build/synth/$top/$top.v

# eqcheck refuses symbolic links on the path and inputs beside its job, so
# it runs in the real folder with the inputs one folder below.
mkdir -p "$out_dir"
work=$(cd "$out_dir" && pwd -P)
results=$work/results.txt

# ---------------------------------------------------------------------------
# Netlist with stages
# ---------------------------------------------------------------------------
if [[ ! -s $netlist ]]; then
  rc=0
  tools/synth.sh "$top" "$file_list" "build/synth/$top" > /dev/null 2>&1 || rc=$?
  [[ $rc -le 1 && -s $netlist ]] || fail "synthesis of $top left no netlist $netlist"
fi
sources=build/synth/$top/sources.txt
[[ -s $sources ]] || fail "no source list $sources"
sdc=$SYNTH_SDC
[[ -f $sdc ]] || fail "no constraints $sdc"

# Stages of an earlier run are kept while they belong to the same netlist.
if [[ -d $work/in/stages && -s $work/synth/$top.v ]] && cmp -s "$work/synth/$top.v" "$netlist"; then
  find "$work" -mindepth 1 -maxdepth 1 ! -name in ! -name synth -exec rm -rf {} +
  find "$work/in" -mindepth 1 -maxdepth 1 ! -name stages -exec rm -rf {} +
else
  rm -rf "${work:?}"/*
  mkdir -p "$work/synth"
  start=$SECONDS
  "$GATESYN" tools/synth_stages.tcl "$top" "$sources" "$sdc" "$work/synth" "$work/in/stages" \
    > "$work/synth.log" 2>&1 || fail "synthesis with stages failed, see $out_dir/synth.log"
  echo "synthesis with stages $((SECONDS - start)) s"
  cmp -s "$work/synth/$top.v" "$netlist" \
    || fail "the netlist synthesized with stages differs from $netlist, so the proof would not cover it"
fi
mkdir -p "$work/in/lib"
: > "$results"
cp "$netlist" "$work/in/synth.v"

# ---------------------------------------------------------------------------
# Reference
# ---------------------------------------------------------------------------
lib_paths=()
for lib in "${cell_libs[@]}" "${macro_libs[@]}"; do
  if [[ $lib == *.gz ]]; then
    gzip -dc "$lib_dir/$lib" > "$work/in/lib/${lib%.gz}"
  else
    cp "$lib_dir/$lib" "$work/in/lib/$lib"
  fi
  lib_paths+=("in/lib/${lib%.gz}")
done

mapfile -t source_files < "$sources"
"$GATESYN" ref --top "$top" --ignore-assertions \
  --lib "$lib_dir/${macro_libs[0]}" --lib "$lib_dir/${macro_libs[1]}" \
  --findings "$work/in/findings.txt" -o "$work/in/ref.v" "${source_files[@]}" \
  > "$work/ref.log" 2>&1 || fail "the reference was not written, see $out_dir/ref.log"
[[ -f $work/in/ref.v.boxes ]] || : > "$work/in/ref.v.boxes"

# An x of the RTL (a read past the end of a table, an undriven bit) may take
# any value in the netlist, as synthesis is allowed to choose it.
golden_x=free
if grep -Eq '^(x|undriven|full_case|parallel_case)\b' "$work/in/findings.txt"; then
  golden_x=dont_care
fi

# ---------------------------------------------------------------------------
# Proofs
# ---------------------------------------------------------------------------
prove() {
  local name=$1 candidate=$2
  local job=$work/$name.yaml rc=0 result
  {
    echo "input_paths:"
    echo "  - ['in/ref.v', 'in/ref.v.boxes']"
    echo "  - ['in/$candidate', 'in/ref.v.boxes']"
    echo "verilog_design1_top: '$top'"
    echo "verilog_design2_top: '$top'"
    printf "liberty_files: [%s]\n" "$(printf "'%s', " "${lib_paths[@]}" | sed 's/, $//')"
    echo "mode: replace"
    echo "golden_x: $golden_x"
    echo "coarse_cells: true"
    echo "clock: ['i_clk']"
    echo "hints: ['in/stages']"
    echo "threads: $EQCHECK_THREADS"
    echo "budget_wall_s: $EQCHECK_WALL"
    [[ -z $EQCHECK_RSS ]] || echo "budget_rss_gb: $EQCHECK_RSS"
    echo "report_json: $name.json"
    echo "log_file: $name.log"
  } > "$job"

  local begin=$SECONDS
  (cd "$work" && timeout $((EQCHECK_WALL + 300)) "$EQCHECK" --config "$name.yaml") \
    > "$work/$name.out" 2>&1 || rc=$?
  case $rc in
    0) result=PASS ;;
    1) result=FAIL ;;
    2) result=UNDECIDED ;;
    3 | 4) result=REFUSED ;;
    124) result=TIMEOUT ;;
    *) result=ERROR ;;
  esac
  echo "$top $name $result $((SECONDS - begin))" >> "$results"
  echo "$top $name: $result in $((SECONDS - begin)) s (golden_x $golden_x), see $out_dir/$name.out"
}

prove synthesized synth.v
if [[ -n $routed ]]; then
  if [[ -s $routed ]]; then
    cp "$routed" "$work/in/routed.v"
    prove routed routed.v
  else
    echo "$top routed MISSING 0" >> "$results"
    echo "$top routed: MISSING, no routed netlist $routed"
  fi
fi

! grep -qv ' PASS ' "$results"
