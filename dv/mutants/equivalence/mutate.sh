#!/usr/bin/env bash
# ---------------------------------------------------------------------------
# mutate.sh  Copy one RTL file with a mutant row applied
# ---------------------------------------------------------------------------

set -euo pipefail

ROOT=$(cd "$(dirname "${BASH_SOURCE[0]}")/../../.." && pwd)
TABLE=$ROOT/dv/mutants/mutants.tsv

[[ $# -eq 2 ]] || { echo "usage: mutate.sh ID OUTPUT_DIR" >&2; exit 2; }
id=$1
out=$2

row=$(awk -F '\t' -v id="$id" '$1 == id { print; exit }' "$TABLE")
[[ -n $row ]] || { echo "mutate.sh: no row $id" >&2; exit 1; }
IFS=$'\t' read -r _ _ file line old new _ <<< "$row"

mkdir -p "$out"
target=$out/$(basename "$file")

# Replace the code of the listed line, keeping its indent, as the mutant runs
# do. When that line no longer holds the old text exactly, the one line that
# does is taken, and the copy is refused if there is none or more than one.
python3 - "$ROOT/$file" "$target" "$line" "$old" "$new" << 'PY'
import sys

source, target, line, old, new = sys.argv[1], sys.argv[2], int(sys.argv[3]), sys.argv[4], sys.argv[5]
lines = open(source).read().split("\n")
if not 0 < line <= len(lines) or lines[line - 1].split("//")[0].strip() != old:
    matches = [index for index, text in enumerate(lines, start=1) if text.split("//")[0].strip() == old]
    if len(matches) != 1:
        sys.exit(f"mutate.sh: {len(matches)} lines of {source} read: {old}")
    line = matches[0]
text = lines[line - 1]
lines[line - 1] = text[:len(text) - len(text.lstrip())] + new
open(target, "w").write("\n".join(lines))
PY

if cmp -s "$ROOT/$file" "$target"; then
  echo "mutate.sh: $id left $file unchanged" >&2
  exit 1
fi
echo "mutate.sh: $id applied to $target"
