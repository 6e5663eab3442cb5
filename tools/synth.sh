#!/usr/bin/env bash
# ---------------------------------------------------------------------------
# synth.sh  Synthesis and setup timing of one top in ASAP7
# ---------------------------------------------------------------------------

set -euo pipefail

ROOT=$(cd "$(dirname "${BASH_SOURCE[0]}")/.." && pwd)
GATESYN=${GATESYN:-gatesyn}
SYNTH_SDC=${SYNTH_SDC:-syn/wgx_dsa.sdc}
COMMON_LIST=rtl/common/common.f

usage() {
  cat >&2 << 'EOF'
usage: tools/synth.sh TOP FILELIST OUTDIR

Synthesizes TOP from the sources of FILELIST at the slow corner of ASAP7 and
writes the netlist, the raw reports and OUTDIR/report.txt. The common files
are added when FILELIST does not reach wgx_pkg.sv. Paths count from the
repository root.

Environment: SYNTH_SDC (syn/wgx_dsa.sdc), SYNTH_THREADS (4), GATESYN_CACHE,
SYNTH_AIM (share of the period that synthesis aims at, 0.97 for units, 0.90
for wgx_dsa).
Exit status: 0 timing met, 1 timing missed, 2 synthesis did not run.
EOF
  exit 2
}

fail() {
  echo "synth: $*" >&2
  echo "synth: FAIL (did not run)" >&2
  exit 2
}

# File list expansion, with nested -f lists
expand_list() {
  local list=$1
  local line
  [[ -f $list ]] || fail "no file list $list"
  while IFS= read -r line || [[ -n $line ]]; do
    line=${line%%#*}
    line=${line%%//*}
    read -r -a words <<< "$line"
    case ${#words[@]} in
      0) ;;
      1)
        [[ ${words[0]} != [-+]* ]] || fail "$list: option ${words[0]} is not supported"
        [[ -f ${words[0]} ]] || fail "$list: no source ${words[0]}"
        echo "${words[0]}"
        ;;
      2)
        [[ ${words[0]} == -f ]] || fail "$list: cannot read '${line}'"
        expand_list "${words[1]}"
        ;;
      *) fail "$list: cannot read '${line}'" ;;
    esac
  done < "$list"
}

[[ $# -eq 3 ]] || usage
top=$1
file_list=$2
out_dir=$3

cd "$ROOT"
command -v "$GATESYN" > /dev/null || fail "$GATESYN is not on PATH"
[[ -n ${FLOW_HOME:-} && -d $FLOW_HOME/platforms/asap7 ]] || fail "FLOW_HOME does not hold the asap7 platform"
[[ -f $SYNTH_SDC ]] || fail "no constraints $SYNTH_SDC"

mkdir -p "$out_dir"
rm -f "$out_dir"/{report.txt,digest.txt,results.txt,cells.txt,memories.txt,estimate.txt} \
  "$out_dir"/{paths.txt,synth.log,"$top".v}

# ---------------------------------------------------------------------------
# Sources
# ---------------------------------------------------------------------------
expand_list "$file_list" > "$out_dir/sources.tmp"
if ! grep -q '/wgx_pkg\.sv$' "$out_dir/sources.tmp"; then
  { expand_list "$COMMON_LIST"; cat "$out_dir/sources.tmp"; } > "$out_dir/sources.txt"
else
  cp "$out_dir/sources.tmp" "$out_dir/sources.txt"
fi
rm -f "$out_dir/sources.tmp"

# ---------------------------------------------------------------------------
# Synthesis
# ---------------------------------------------------------------------------
start=$SECONDS
if ! "$GATESYN" tools/synth.tcl "$top" "$out_dir/sources.txt" "$SYNTH_SDC" "$out_dir" \
  > "$out_dir/synth.log" 2>&1; then
  grep -E '^(Error|error)|\[(SV|WOPT|WIR|TCL|FLOW)-[0-9]+\]' "$out_dir/synth.log" | head -20 >&2 || true
  fail "synthesis of $top failed, see $out_dir/synth.log"
fi
seconds=$((SECONDS - start))
[[ -s $out_dir/results.txt && -s $out_dir/digest.txt ]] || fail "synthesis of $top left no reports"

# ---------------------------------------------------------------------------
# Report
# ---------------------------------------------------------------------------
result() {
  awk -v key="$1" 'index($0, key " ") == 1 { print $NF }' "$out_dir/results.txt"
}

slack=$(result "worst slack")
tns=$(result "total negative slack")
estimate=$(grep -o 'the clock of [0-9]* ps is [a-z]* [a-z]* [0-9]* ps' "$out_dir/synth.log" | head -1 \
  | sed -e 's/^the clock of [0-9]* ps is //' || true)
spare=$(grep -o 'speed would have some [0-9]* ps' "$out_dir/synth.log" | head -1 \
  | sed -e 's/^speed would have some //' || true)
macro_count=$(awk '$3 ~ /^fake/ { n += $1 } END { print n + 0 }' "$out_dir/cells.txt")

{
  echo "Synthesis of $top at the slow corner of ASAP7 (RVT, SS)"
  echo "Constraints $SYNTH_SDC, aim ${SYNTH_AIM:-$([[ $top == wgx_dsa ]] && echo 0.90 || echo 0.97)}"
  echo ""
  printf '%-22s %s\n' "Worst setup slack" "$slack ps"
  printf '%-22s %s\n' "Total negative slack" "$tns ps"
  printf '%-22s %s\n' "Layout estimate" "${estimate:-not given}"
  printf '%-22s %s\n' "Speed build spare" "${spare:-not given}"
  printf '%-22s %s\n' "Cells" "$(result cells)"
  printf '%-22s %s\n' "Registers" "$(result registers)"
  printf '%-22s %s\n' "Macros" "$macro_count"
  printf '%-22s %s\n' "Area" "$(result area) um2"
  printf '%-22s %s\n' "Run time" "$seconds s"
  echo ""
  echo "The slack above times the netlist with an ideal clock and wires estimated"
  echo "from fan-out. The estimate of the layout says:"
  grep -E '\[FLOW-04[0-2]\]' "$out_dir/synth.log" | sed -e 's/^Note: //' -e 's/^Warning: //' | fold -s -w 78
  echo ""
  cat "$out_dir/digest.txt"
  echo ""
  echo "Warnings of synthesis"
  echo ""
  grep '^Warning:' "$out_dir/synth.log" | sed -e 's/^Warning: //' -e 's/: simulation gives x.*$//' \
    | cut -c1-160 | sort -u | head -20 || true
  grep -q '^Warning:' "$out_dir/synth.log" || echo "none"
} > "$out_dir/report.txt"

cat "$out_dir/report.txt"

if [[ -z $slack || $slack == none ]]; then
  fail "$top has no timed path, so the constraints did not reach it"
fi
if awk -v s="$slack" 'BEGIN { exit !(s < 0) }'; then
  echo "synth: $top misses timing by ${slack#-} ps"
  exit 1
fi
echo "synth: $top meets timing with $slack ps"
