#!/usr/bin/env bash
set -euo pipefail

# usage: scripts/planted.sh ID [--no-assert] -- COMMAND...
# applies row ID of dv/planted.tsv to a copy under build/planted and runs COMMAND in the copy
script=$(realpath "$0")
cd "$(dirname "$script")/.."

id=$1
shift
copy=build/planted/$id
no_assert=0
if [[ ${1:-} == --no-assert ]]; then
  no_assert=1
  copy=$copy-no-assert
  shift
fi
[[ ${1:-} == -- ]] || { echo "usage: $0 ID [--no-assert] -- COMMAND..." >&2; exit 2; }
shift

row=$(awk -F'\t' -v id="$id" '$1 == id' dv/planted.tsv)
[[ -n $row ]] || { echo "no row $id in dv/planted.tsv" >&2; exit 2; }
IFS=$'\t' read -r _ file old new <<< "$row"

rm -rf "$copy"
mkdir -p "$copy"
cp -r rtl dv sw Makefile "$copy"/
find "$copy" -name __pycache__ -prune -exec rm -rf {} +

# the row must match exactly one line, or the fault would land elsewhere or nowhere
python3 - "$copy/$file" "$old" "$new" <<'PY'
import sys

path, old, new = sys.argv[1:]
lines = open(path).read().split("\n")
found = [n for n, text in enumerate(lines) if text.strip() == old]
if len(found) != 1:
    sys.exit(f"{path}: {len(found)} lines hold '{old}'")
text = lines[found[0]]
lines[found[0]] = text[: len(text) - len(text.lstrip())] + new
open(path, "w").write("\n".join(lines))
PY

# a copy without assertions shows whether the test's own checks see the fault
if ((no_assert)); then
  sed -i 's/BUILD_ARGS = \["--assert", /BUILD_ARGS = ["--no-assert", /' "$copy/dv/tb/test_top.py"
  grep -q '"--no-assert"' "$copy/dv/tb/test_top.py" || { echo "assertions still on in $copy" >&2; exit 2; }
fi

cd "$copy"
unset SCP_TB_BUILD SCP_TB_FILELIST
status=0
"$@" > planted.log 2>&1 || status=$?
tail -n 5 planted.log
if ((status == 0)); then
  echo "$id: missed by $*"
else
  echo "$id: failed with status $status: $*"
fi
