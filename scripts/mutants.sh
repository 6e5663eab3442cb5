#!/usr/bin/env bash
# ---------------------------------------------------------------------------
# mutants.sh  Draw and run deliberate RTL faults against the tests
# ---------------------------------------------------------------------------

set -euo pipefail

ROOT=$(cd "$(dirname "${BASH_SOURCE[0]}")/.." && pwd)
BUILD_DIR=${BUILD_DIR:-build}
MUTANT_DIR=$ROOT/$BUILD_DIR/mutants
TABLE=${MUTANT_TABLE:-$ROOT/dv/mutants/mutants.tsv}
UNITS_FILE=${MUTANT_UNITS:-$ROOT/dv/mutants/units.txt}
WAIVERS_FILE=${MUTANT_WAIVERS:-$ROOT/dv/mutants/waivers.txt}
MAX_WAIVERS=2
JOBS=${JOBS:-$(nproc)}
MUTANT_TIMEOUT=${MUTANT_TIMEOUT:-900}

usage() {
  echo "usage: mutants.sh draw UNIT N [--since COMMIT] | run [ID...] | run-one ID" >&2
  exit 2
}

# ---------------------------------------------------------------------------
# Drawing
# ---------------------------------------------------------------------------
# Logic lines are code lines of the unit's RTL outside declarations, instance
# connections, reset branches, loop headers and the assertion section, on
# which at least one fault of the list applies. Control lines are those logic
# lines inside an always_ff or always_comb block that hold "if", "case", "?",
# "==", "!=" or a name containing state, valid or ready. Half of the draw
# (rounded up) comes from control lines and the rest from the other logic
# lines; shuf picks them with a random source made from a fixed seed, the
# unit and the number of rows already drawn. With --since COMMIT only the
# lines that git diff shows as added to the working files since COMMIT can be
# drawn, and the seed also names the commit.
draw() {
  local unit=$1 count=$2 since=${3:-}
  [[ $count =~ ^[0-9]+$ ]] || usage
  if [[ -n $since ]]; then
    since=$(git -C "$ROOT" rev-parse --verify --quiet "$since^{commit}") ||
      { echo "mutants.sh: no commit $3" >&2; exit 2; }
  fi
  mkdir -p "$MUTANT_DIR"
  (cd "$ROOT" && python3 - "$unit" "$count" "$TABLE" "$MUTANT_DIR" "$since" << 'PY'
import hashlib
import os
import random
import re
import subprocess
import sys

unit, count, table, work, since = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4], sys.argv[5]
COLUMNS = ["id", "unit", "file", "line", "old", "new", "test"]


def read_list(path):
    files = []
    for raw in open(path):
        word = raw.split("//")[0].split("#")[0].strip()
        if not word:
            continue
        if word.startswith("-f "):
            continue
        if word.endswith(".sv") or word.endswith(".v"):
            files.append(word)
    return files


def bracket_depths(text):
    depths, depth = [], 0
    for character in text:
        depth += character == "["
        depth -= character == "]"
        depths.append(depth)
    return depths


def sub_first(pattern, replacement, text, outside_brackets=False):
    depths = bracket_depths(text)
    for match in re.finditer(pattern, text):
        if outside_brackets and depths[match.start()] > 0:
            continue
        return text[:match.start()] + replacement + text[match.end():]
    return None


def invert_if(text):
    match = re.search(r"\bif\s*\(", text)
    if not match:
        return None
    depth = 0
    for position in range(match.end() - 1, len(text)):
        if text[position] == "(":
            depth += 1
        elif text[position] == ")":
            depth -= 1
            if depth == 0:
                inner = text[match.end():position]
                return text[:match.end()] + "!(" + inner + ")" + text[position:]
    return None


# Fault list, tried in this order from a seeded start
FAULTS = [
    ("== to !=", lambda t: sub_first(r"(?<![=!<>])==(?!=)", "!=", t)),
    ("!= to ==", lambda t: sub_first(r"!=(?!=)", "==", t)),
    ("< to <=", lambda t: sub_first(r"(?<![<])<(?![<=])", "<=", t)),
    ("> to >=", lambda t: sub_first(r"(?<![-=>])>(?![>=])", ">=", t)),
    ("+1 to +0", lambda t: sub_first(r"\+\s*1'b1\b", "+ 1'b0", t) or sub_first(r"\+\s*1\b(?!')", "+ 0", t)),
    ("+ to -", lambda t: sub_first(r"(?<![+])\+(?![+:=])", "-", t, True)),
    ("- to +", lambda t: sub_first(r"(?<![-])-(?![->:=])", "+", t, True)),
    ("&& to ||", lambda t: sub_first(r"&&", "||", t)),
    ("|| to &&", lambda t: sub_first(r"\|\|", "&&", t)),
    ("& to |", lambda t: sub_first(r"(?<![&~])&(?![&=])", "|", t)),
    ("| to &", lambda t: sub_first(r"(?<![|~])\|(?![|=-])", "&", t)),
    ("invert if", invert_if),
    ("1'b1 to 1'b0", lambda t: sub_first(r"1'b1\b", "1'b0", t)),
    ("1'b0 to 1'b1", lambda t: sub_first(r"1'b0\b", "1'b1", t)),
    ("drop ~", lambda t: sub_first(r"~(?![&|^])", "", t)),
    ("drop !", lambda t: sub_first(r"!(?!=)", "", t)),
    ("'0 to '1", lambda t: sub_first(r"(?<![\w'])'0\b", "'1", t)),
    ("'1 to '0", lambda t: sub_first(r"(?<![\w'])'1\b", "'0", t)),
]

SKIP_START = re.compile(
    r"^(logic|wire|reg|bit|int|integer|input|output|inout|parameter|localparam|typedef|module|endmodule|"
    r"import|package|endpackage|function|endfunction|task|endtask|genvar|for|assert|assume|cover|"
    r"property|endproperty|\$|\.|`)\b|^[.)`$]")
INSTANCE = re.compile(r"^\w+\s+(#\s*\(|\w+\s*\()")
STATEMENT = re.compile(r"(?<![=!<>])=(?!=)|<=|^(else\s+)?if\b|^(unique\s+|priority\s+)?case\b")
CONTROL = re.compile(r"\bif\b|\bcase\b|\?|==|!=|\w*(state|valid|ready)\w*")


def classify(path):
    control, other = [], []
    in_assertions = False
    in_package = False
    always_depth = None
    reset_depth = None
    for number, raw in enumerate(open(path), start=1):
        stripped = raw.strip()
        if re.match(r"package\b", stripped):
            in_package = True
        if re.match(r"endpackage\b", stripped):
            in_package = False
            continue
        if "Assertions" in stripped and stripped.startswith("//"):
            in_assertions = True
        if stripped.startswith("endmodule"):
            in_assertions = False
            always_depth = None
        code = raw.split("//")[0].strip()
        if not code:
            continue
        if reset_depth is not None:
            reset_depth += len(re.findall(r"\bbegin\b", code)) - len(re.findall(r"\bend\b", code))
            if reset_depth <= 0:
                reset_depth = None
        if re.match(r"if\s*\(\s*!\s*i_rst_n\s*\)", code):
            reset_depth = len(re.findall(r"\bbegin\b", code))
        header = re.match(r"always(_ff|_comb|_latch)?\b", code) is not None
        if header:
            always_depth = 0
        inside = always_depth is not None
        if always_depth is not None:
            always_depth += len(re.findall(r"\bbegin\b", code)) - len(re.findall(r"\bend\b", code))
            if always_depth <= 0 and not header:
                always_depth = None
        if header or in_assertions or in_package or reset_depth is not None:
            continue
        if not STATEMENT.search(code):
            continue
        if not inside and re.match(r"(else\s+)?if\b", code):
            continue
        if SKIP_START.search(code) or INSTANCE.match(code) or "i_rst_n" in code:
            continue
        if "assert" in code or "disable iff" in code:
            continue
        if not any(fault(code) for _, fault in FAULTS):
            continue
        entry = (path, number, code)
        (control if inside and CONTROL.search(code) else other).append(entry)
    return control, other


def added_lines(path):
    """Line numbers of path that git diff shows as added since the commit."""
    result = subprocess.run(["git", "diff", "--unified=0", "--no-color", since, "--", path],
                            capture_output=True, text=True, check=True)
    added = set()
    for match in re.finditer(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", result.stdout, re.MULTILINE):
        start = int(match.group(1))
        length = 1 if match.group(2) is None else int(match.group(2))
        added.update(range(start, start + length))
    return added


def load_rows():
    rows = []
    if os.path.exists(table):
        for raw in open(table):
            if raw.startswith("#") or raw.startswith("id\t") or not raw.strip():
                continue
            rows.append(raw.rstrip("\n").split("\t"))
    return rows


list_path = "rtl/common/common.f" if unit == "common" else f"rtl/{unit}/{unit}.f"
if not os.path.exists(list_path):
    sys.exit(f"mutants.sh: no file list {list_path}")

rows = load_rows()
taken = {(row[2], row[4]) for row in rows}
unit_rows = [row for row in rows if row[1] == unit]

control, other = [], []
for path in read_list(list_path):
    more_control, more_other = classify(path)
    if since:
        fresh = added_lines(path)
        more_control = [entry for entry in more_control if entry[1] in fresh]
        more_other = [entry for entry in more_other if entry[1] in fresh]
    control += [entry for entry in more_control if (entry[0], entry[2]) not in taken]
    other += [entry for entry in more_other if (entry[0], entry[2]) not in taken]

# Random source for shuf from a fixed seed
seed = f"wgx_dsa mutants {unit} {len(unit_rows)}" + (f" since {since}" if since else "")
source = os.path.join(work, f"random-source-{unit}")
with open(source, "wb") as handle:
    for block in range(8192):
        handle.write(hashlib.sha256(f"{seed} {block}".encode()).digest())


def pick(entries, wanted):
    if wanted <= 0 or not entries:
        return []
    text = "".join(f"{index}\n" for index in range(len(entries)))
    result = subprocess.run(["shuf", "-n", str(wanted), f"--random-source={source}"], input=text,
                            capture_output=True, text=True, check=True)
    return [entries[int(word)] for word in result.stdout.split()]


control_wanted = min((count + 1) // 2, len(control))
chosen = pick(control, control_wanted)
chosen += pick(other, count - len(chosen))
if len(chosen) < count:
    chosen_keys = {(entry[0], entry[1]) for entry in chosen}
    spare = [entry for entry in control if (entry[0], entry[1]) not in chosen_keys]
    chosen += pick(spare, count - len(chosen))
if len(chosen) < count:
    print(f"mutants.sh: only {len(chosen)} lines left to draw in {unit}", file=sys.stderr)

numbers = [int(row[0].rsplit(".", 1)[1]) for row in unit_rows if "." in row[0]]
next_number = max(numbers, default=0) + 1
new_rows = []
for path, line, code in chosen:
    mutant_id = f"{unit}.{next_number:03d}"
    next_number += 1
    start = random.Random(f"{seed} {mutant_id}").randrange(len(FAULTS))
    for step in range(len(FAULTS)):
        name, fault = FAULTS[(start + step) % len(FAULTS)]
        mutated = fault(code)
        if mutated and mutated != code:
            break
    new_rows.append([mutant_id, unit, path, str(line), code, mutated, ""])
    print(f"{mutant_id}  {path}:{line}  {name}: {code}  ->  {mutated}")

with open(table, "a") as handle:
    for row in new_rows:
        handle.write("\t".join(row) + "\n")
PY
  )
}

# ---------------------------------------------------------------------------
# Running
# ---------------------------------------------------------------------------
row_of() {
  awk -F '\t' -v id="$1" '$1 == id { print; exit }' "$TABLE"
}

# Apply one row to a fresh copy of the repository and run its test in
# Verilator. The test's own watchdog fails the test and so kills the mutant;
# the wall-clock limit gives TIMEOUT, which is no kill.
run_one() {
  local id=$1 row unit file line old new test
  row=$(row_of "$id")
  [[ -n $row ]] || { echo "mutants.sh: no row $id" >&2; exit 2; }
  IFS=$'\t' read -r _ unit file line old new test <<< "$row"

  local dir=$MUTANT_DIR/$id
  local copy=$dir/src
  rm -rf "$dir"
  mkdir -p "$copy"
  (cd "$ROOT" && cp -r Makefile tools rtl dv "$copy/")

  if [[ -z $test ]]; then
    echo NOTEST > "$dir/result"
    return 0
  fi

  # A row whose test is eqy is settled by its equivalence proof instead. It
  # runs in the copy, so that the mutated file it writes stays in BUILD_DIR.
  if [[ $test == eqy ]]; then
    if (cd "$copy" && timeout "$MUTANT_TIMEOUT" eqy -f -d "$dir/eqy" \
      "dv/mutants/equivalence/$id/$id.eqy") > "$dir/run.log" 2>&1; then
      echo EQUIVALENT > "$dir/result"
    else
      echo UNPROVEN > "$dir/result"
    fi
    return 0
  fi

  if ! python3 - "$copy/$file" "$line" "$old" "$new" << 'PY'; then
import sys

path, line, old, new = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4]
lines = open(path).read().split("\n")
if not (0 < line <= len(lines) and lines[line - 1].split("//")[0].strip() == old):
    matches = [index for index, text in enumerate(lines, start=1) if text.split("//")[0].strip() == old]
    if len(matches) != 1:
        sys.exit(1)
    line = matches[0]
text = lines[line - 1]
indent = text[:len(text) - len(text.lstrip())]
lines[line - 1] = indent + new
open(path, "w").write("\n".join(lines))
PY
    echo STALE > "$dir/result"
    return 0
  fi

  local target=test-unit name=$test
  if [[ $test == tb.* ]]; then
    target=test-top
    name=${test#tb.}
  fi
  local rc=0
  env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL CCACHE_DIR="${CCACHE_DIR:-$ROOT/$BUILD_DIR/ccache}" \
    timeout "$MUTANT_TIMEOUT" make -C "$copy" "$target" T="$name" SIM=verilator JOBS=1 BUILD=build COVERAGE=0 \
    > "$dir/run.log" 2>&1 || rc=$?

  local statuses
  statuses=$(cat "$copy"/build/test/verilator/"$test"/*/status 2> /dev/null || true)
  if [[ $rc -eq 124 ]] || grep -q TIMEOUT <<< "$statuses"; then
    echo TIMEOUT > "$dir/result"
  elif grep -q FAIL <<< "$statuses"; then
    echo KILLED > "$dir/result"
  elif grep -q NOBUILD <<< "$statuses" || [[ -z $statuses ]]; then
    echo NOBUILD > "$dir/result"
  else
    echo SURVIVED > "$dir/result"
  fi
}

read_words() {
  [[ -f $1 ]] && sed -e 's/#.*//' "$1" | awk 'NF { print $1 }'
  return 0
}

run() {
  local ids=("$@")
  if [[ ${#ids[@]} -eq 0 ]]; then
    local units
    units=$(read_words "$UNITS_FILE")
    if [[ -z $units ]]; then
      echo "mutants: no unit has joined, dv/mutants/units.txt is empty"
      return 0
    fi
    mapfile -t ids < <(awk -F '\t' 'NR == FNR { joined[$1] = 1; next }
      $1 != "id" && $1 !~ /^#/ && ($2 in joined) { print $1 }' <(echo "$units") "$TABLE")
    if [[ ${#ids[@]} -eq 0 ]]; then
      echo "mutants: FAIL, the joined units have no rows in dv/mutants/mutants.tsv"
      return 1
    fi
  fi

  local waivers
  waivers=$(read_words "$WAIVERS_FILE")
  if [[ $(grep -c . <<< "$waivers") -gt $MAX_WAIVERS ]]; then
    echo "mutants: FAIL, dv/mutants/waivers.txt lists more than $MAX_WAIVERS mutants"
    return 1
  fi

  mkdir -p "$MUTANT_DIR"
  printf '%s\n' "${ids[@]}" | xargs -P "$JOBS" -I {} "$0" run-one {}

  local failed=0 id result row note
  printf '\n%-16s %-34s %-10s %s\n' ID TEST RESULT NOTE
  for id in "${ids[@]}"; do
    row=$(row_of "$id")
    result=$(cat "$MUTANT_DIR/$id/result" 2> /dev/null || echo MISSING)
    note=
    if [[ $result != KILLED && $result != EQUIVALENT ]]; then
      if grep -qx "$id" <<< "$waivers"; then
        note="waived: $(sed -e 's/#.*//' "$WAIVERS_FILE" | awk -v id="$id" '$1 == id { $1 = ""; print }')"
      else
        failed=$((failed + 1))
        note="see $BUILD_DIR/mutants/$id/run.log"
      fi
    fi
    printf '%-16s %-34s %-10s %s\n' "$id" "$(cut -f 7 <<< "$row")" "$result" "$note"
  done
  echo
  if [[ $failed -ne 0 ]]; then
    echo "mutants: FAIL, $failed of ${#ids[@]} mutants neither killed nor proved equivalent"
    return 1
  fi
  echo "mutants: PASS, ${#ids[@]} mutants"
}

case ${1:-} in
  draw)
    if [[ $# -eq 3 ]]; then
      draw "$2" "$3"
    elif [[ $# -eq 5 && $4 == --since ]]; then
      draw "$2" "$3" "$5"
    else
      usage
    fi
    ;;
  run) shift; run "$@" ;;
  run-one) [[ $# -eq 2 ]] || usage; run_one "$2" ;;
  *) usage ;;
esac
