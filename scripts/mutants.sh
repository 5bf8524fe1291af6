#!/usr/bin/env bash
set -euo pipefail

script=$(realpath "$0")
cd "$(dirname "$script")/.."
table=dv/mutants.tsv
work=build/mutants

usage() {
  echo "usage: $0 draw UNIT COUNT TEST | run [ID...] | one ID | check" >&2
  exit 2
}

# COUNT lines of the unit's RTL, one fault each, with control lines making up half the table
draw() {
  local unit=$1 count=$2 test=$3
  unit=${unit#rtl/}
  unit=${unit#scp_}
  unit=${unit%.sv}
  local files
  files=$(ls rtl/scp_"$unit".sv rtl/scp_"$unit"_*.sv 2> /dev/null | grep -v '_pkg\.sv$' || true)
  [[ -n $files ]] || { echo "no RTL files for unit $unit" >&2; exit 1; }

  python3 - "$table" $files > "$work.candidates" <<'EOF'
import re, sys

table, files = sys.argv[1], sys.argv[2:]
taken = set()
for row in open(table):
    fields = row.rstrip("\n").split("\t")
    if len(fields) > 2 and fields[2].isdigit():
        taken.add((fields[1], int(fields[2])))

skip = re.compile(r"^\s*(//|$)|^\s*(input|output|inout|logic|wire|reg|localparam|parameter|typedef"
                  r"|import|package|module|endmodule|genvar|function|endfunction|task|endtask"
                  r"|end\b|begin\b|else\s*begin|endcase|endgenerate|for\s*\()|\$")
declaration = re.compile(r"^\s*\w+(::\w+)?\s*(\[[^\]]*\]\s*)*\w+\s*(\[[^\]]*\]\s*)*(,\s*\w+\s*)*;")
check = re.compile(r"\b(assert|assume|cover|property)\b")
control = re.compile(r"valid|ready|state|ptr|head|tail_tag|occupancy|full|empty|gnt|grant|req|arb|kill"
                     r"|stall|busy|hazard|fire|cmt|commit|trap|flush|alloc|free|pend|done|retire|map"
                     r"|disp|credit|outstanding|hold|older|oldest|issue|accept|seen|last|wait|slot|tag"
                     r"|cnt|count|inflight|active|pick|sel\b|ren_|_rst")
operators = [
    (r"==", "!="), (r"!=", "=="), (r"&&", "||"), (r"\|\|", "&&"),
    (r"(?<=\s)&(?=\s)", "|"), (r"(?<=\s)\|(?=\s)", "&"),
    (r"(?<=\s)\+(?=\s)", "-"), (r"(?<=\s)-(?=\s)", "+"),
    (r"(?<=\s)<(?=\s)", "<="), (r"(?<=\s)>=(?=\s)", ">"),
    (r"!(?=[a-z_(])", ""), (r"~(?=[a-z_(])", ""),
    (r"\b([a-z]\w*)_r\b", r"\1_nxt"), (r"\b([a-z]\w*)_nxt\b", r"\1_r"),
    (r"\bif \(", "if (1'b1)"), (r"\bif \(", "if (1'b0)"),
    (r"\b(\d+)'d(\d+)\b", "OFF_BY_ONE"), (r"(?<!\d)1'b1\b", "1'b0"), (r"(?<!\d)1'b0\b", "1'b1"),
]


def condition_end(line, start):
    depth = 1
    for index in range(start, len(line)):
        depth += {"(": 1, ")": -1}.get(line[index], 0)
        if depth == 0:
            return index + 1
    return None


for path in files:
    lines = open(path).read().split("\n")
    text = "\n".join(lines)
    in_check = in_simulation = False
    for number, line in enumerate(lines, 1):
        if line.startswith("`ifndef SYNTHESIS"):
            in_simulation = True
        if in_simulation:
            in_simulation = not line.startswith("`endif")
            continue
        if check.search(line):
            in_check = True
        if in_check:
            in_check = not line.rstrip().endswith(";")
            continue
        if skip.search(line) or declaration.search(line) or (path, number) in taken:
            continue
        kind = "control" if control.search(line) else "datapath"
        assignment = re.search(r"\s(<=|=)\s", line)
        for pattern, replacement in operators:
            # a register or next-state name is only swapped where it is read
            renames = pattern.endswith(("_r\\b", "_nxt\\b"))
            start = assignment.end() if assignment and renames else 0
            match = re.compile(pattern).search(line, start)
            if not match:
                continue
            end = match.end()
            if replacement == "OFF_BY_ONE":
                fault = f"{match.group(1)}'d{int(match.group(2)) + 1}"
            elif replacement.startswith("if ("):
                end = condition_end(line, match.end())
                if end is None:
                    continue
                fault = replacement
            else:
                fault = match.expand(replacement)
                target = re.match(r"\s*([\w.]+)", line)
                if re.fullmatch(r"\w+_(r|nxt)", fault) and (
                        not re.search(r"\b" + fault + r"\b", text) or target and target.group(1) == fault):
                    continue
            new = line[:match.start()] + fault + line[end:]
            print("\t".join([path, str(number), kind, line.strip(), new.strip()]))
EOF

  # one fault per line, then control rows first up to half of the grown table
  local rows controls next
  rows=$(awk -F'\t' '$1 ~ /^m[0-9]+$/' "$table" | wc -l)
  controls=$(awk -F'\t' '$1 ~ /^m[0-9]+$/ && $4 == "control"' "$table" | wc -l)
  controls=$(((rows + count + 1) / 2 - controls))
  ((controls < 0)) && controls=0
  ((controls > count)) && controls=$count
  next=$(awk -F'\t' '$1 ~ /^m[0-9]+$/ { n = substr($1, 2) + 0; if (n > max) max = n } END { print max + 1 }' "$table")
  shuf "$work.candidates" | awk -F'\t' '!seen[$1 FS $2]++' > "$work.lines"
  # a short pool is filled up from the other kind
  {
    awk -F'\t' '$3 == "control"' "$work.lines" | shuf -n "$controls"
    awk -F'\t' '$3 == "datapath"' "$work.lines" | shuf -n "$((count - controls))"
    awk -F'\t' '$3 == "control"' "$work.lines" | tail -n "+$((controls + 1))"
    awk -F'\t' '$3 == "datapath"' "$work.lines" | tail -n "+$((count - controls + 1))"
  } | awk -F'\t' '!seen[$1 FS $2]++' | head -n "$count" | while IFS=$'\t' read -r file line kind old new; do
    printf 'm%03d\t%s\t%s\t%s\t%s\t%s\t%s\tnot run\n' "$next" "$file" "$line" "$kind" "$old" "$new" "$test" >> "$table"
    next=$((next + 1))
  done
  rm -f "$work.candidates" "$work.lines"
}

# row placement in a tree, printed as id, file, recorded line, how found, line used and copies
place() {
  python3 - "$@" <<'PY'
import sys

mode, root, table, *wanted = sys.argv[1:]
for row in open(table):
    fields = row.rstrip("\n").split("\t")
    ident = fields[0]
    if not (ident[:1] == "m" and ident[1:].isdigit()) or wanted and ident not in wanted:
        continue
    path, recorded, old, new = fields[1], int(fields[2]), fields[4], fields[5]
    try:
        lines = open(f"{root}/{path}").read().split("\n")
    except FileNotFoundError:
        lines = []
    found = [number for number, text in enumerate(lines, 1) if text.strip() == old]

    # the recorded line first, then the only copy of the text, then the nearest copy
    if recorded in found:
        how, line = "same", recorded
    elif not found:
        how, line = "gone", 0
    elif len(found) == 1:
        how, line = "moved", found[0]
    else:
        distance = min(abs(number - recorded) for number in found)
        nearest = [number for number in found if abs(number - recorded) == distance]
        how, line = ("nearest", nearest[0]) if len(nearest) == 1 else ("tied", 0)
    print(ident, path, recorded, how, line, len(found), sep="\t")

    if mode == "apply" and line:
        text = lines[line - 1]
        lines[line - 1] = text[: len(text) - len(text.lstrip())] + new
        open(f"{root}/{path}", "w").write("\n".join(lines))
PY
}

# rows whose text has moved, is gone or stands on several lines
check() {
  local id file line how at copies problems=0
  while IFS=$'\t' read -r id file line how at copies; do
    case $how in
      moved) echo "$id $file:$line moved to line $at" ;;
      nearest) echo "$id $file:$line ambiguous, $copies copies, the nearest at line $at is used" ;;
      gone)
        echo "$id $file:$line gone"
        problems=$((problems + 1))
        ;;
      tied)
        echo "$id $file:$line ambiguous, $copies copies and none nearest, so it cannot run"
        problems=$((problems + 1))
        ;;
    esac
  done < <(place locate . "$table")
  if ((problems > 0)); then
    echo "$problems rows cannot be placed. A gone row leaves the table, and $0 draw adds its replacement." >&2
    exit 1
  fi
}

# unchanged Verilator output is taken from the compiler cache, so a mutant recompiles only the few
# split files that its line touches
use_cache() {
  if ! command -v ccache > /dev/null; then
    echo "ccache is not on PATH, so every mutant compiles its simulator in full" >&2
    return
  fi
  export OBJCACHE=ccache
  export CCACHE_DIR=${CCACHE_DIR:-$PWD/build/ccache}
  export CCACHE_NOHASHDIR=true
  # every build writes its sources anew and includes a precompiled header
  export CCACHE_SLOPPINESS=${CCACHE_SLOPPINESS:-pch_defines,time_macros,include_file_mtime,include_file_ctime}
}

copy_tree() {
  mkdir -p "$1"
  cp -r rtl dv sw Makefile "$1"/
  find "$1" -name __pycache__ -prune -exec rm -rf {} +
}

# pytest in a copy with its own build on JOBS compile jobs, stopped after LIMIT seconds (0 for none)
run_tests() {
  local copy=$1 jobs=$2 limit=$3
  shift 3
  (cd "$copy" && unset SCP_TB_BUILD SCP_TB_FILELIST SCP_TB_RUNS &&
    CCACHE_BASEDIR=$PWD SCP_JOBS=$jobs timeout "$limit" python3 -m pytest -q -p no:cacheprovider "$@")
}

# equivalence of the mutant with the unchanged tree under one module, synthesis view: either
# every other module is a black box and nets match by name, or with "ports" only ports match
prove() {
  local copy=$1 top=$2 mode=$3 mutated=$4 side root module blackboxes
  blackboxes="fakeregfile_64x64 fakeregfile_128x64"
  if [[ $mode != ports ]]; then
    for module in $(grep -v '_pkg\.sv$' rtl/scp_vpu.f | xargs -n 1 basename | sed 's/\.sv$//'); do
      [[ $module == "$top" || $module == "$mutated" ]] || blackboxes+=" $module"
    done
  fi
  {
    for side in gold gate; do
      root=$PWD
      [[ $side == gate ]] && root=$copy
      echo "[$side]"
      echo "read_slang -D SYNTHESIS --ignore-assertions --top $top" \
        "$(printf -- '--blackboxed-module %s ' $blackboxes)" \
        "$(sed -e "s|^|$root/|" -e "s|^$root/rtl/ram/sim/|-v $root/rtl/ram/sim/|" rtl/scp_vpu_sim.f | tr '\n' ' ')"
      echo "prep -top $top"
      echo "memory_map"
      echo
    done
    if [[ $mode == ports ]]; then
      printf '[match %s]\ngold-match i_*\ngold-match o_*\ngold-nomatch *\ngate-nomatch *\n\n' "$top"
    fi
    printf '[strategy sat]\nuse sat\ndepth 5\n'
  } > "$copy/proof.eqy"
  eqy -f -j "${SCP_JOBS:-2}" -d "$copy/proof" "$copy/proof.eqy"
}

# one mutant on its own copy of the tree
run_one() {
  local id=$1 row file line old new test started=$SECONDS
  row=$(awk -F'\t' -v id="$id" '$1 == id' "$table")
  [[ -n $row ]] || { echo "no row $id in $table" >&2; exit 1; }
  IFS=$'\t' read -r _ file line _ old new test _ <<< "$row"
  local copy=$work/$id
  rm -rf "$copy"
  copy_tree "$copy"

  local how at result status=0 lint timing=
  IFS=$'\t' read -r _ _ _ how at _ < <(place apply "$copy" "$table" "$id")
  [[ $at != 0 ]] || at=$line

  # the lint runs beside the test, and a mutant that fails it counts as no build, never as a kill
  if [[ $how != gone && $how != tied ]]; then
    (cd "$copy" && verilator --lint-only -Wno-fatal -Wno-lint -Wno-style --assert \
      --top-module scp_vpu -f rtl/scp_vpu_sim.f > lint.log 2>&1 && echo 0 > lint.status ||
      echo 1 > lint.status) &
    lint=$!
  fi

  if [[ $how == gone || $how == tied ]]; then
    result="line $how"
  elif [[ $test == eqy\ * ]]; then
    local top mode
    read -r _ top mode <<< "$test"
    wait "$lint"
    result="no build"
    if [[ $(cat "$copy/lint.status") == 0 ]]; then
      SCP_JOBS=${MUTANT_PROOF_JOBS:-${SCP_JOBS:-2}} prove "$copy" "$top" "$mode" "$(basename "$file" .sv)" \
        > "$copy/proof.log" 2>&1 && result="equivalent" || result="not proved"
    fi
  else
    # The simulator or bench is built first, with no wall-clock limit, and a build that fails is no
    # build. The limit then bounds the test alone, so a slow build on a busy machine is never a time-out.
    local built=$SECONDS jobs=${MUTANT_BUILD_JOBS:-${SCP_JOBS:-2}}
    SCP_BUILD_ONLY=1 run_tests "$copy" "$jobs" 0 -x "$test" > "$copy/build.log" 2>&1 ||
      status=$?
    timing="build $((SECONDS - built)) s"
    if ((status == 1)); then
      result="no build"
    elif ((status != 0)); then
      result="error $status"
    else
      # only a failed check, assertion or cycle watchdog kills, a wall-clock time-out does not
      local tested=$SECONDS
      run_tests "$copy" "$jobs" "${MUTANT_TIMEOUT:-900}" -x "$test" > "$copy/test.log" 2>&1 ||
        status=$?
      timing+=", test $((SECONDS - tested)) s"
      case $status in
        0) result="survived" ;;
        1)
          # an error outside the test body is no kill, nor is the unit bench's own limit on its run
          result="killed"
          tail -n 1 "$copy/test.log" | grep -q ' error' && result="error 1"
          grep -q 'TimeoutExpired' "$copy/test.log" && result="time-out"
          ;;
        124) result="time-out" ;;
        *) result="error $status" ;;
      esac
    fi
    wait "$lint"
    [[ $(cat "$copy/lint.status") == 0 ]] || result="no build"
  fi

  echo "$result" > "$copy/result"
  echo "$id $file:$at $result ($((SECONDS - started)) s${timing:+, $timing})"
}

# every row not waived, MUTANT_JOBS at a time, then the results go back into the table
run() {
  local ids
  # The proofs take longest, so they start first, then the top-level rows, which each compile the whole
  # simulator, then the unit benches. Only the test of a row runs under the limit.
  ids=$(awk -F'\t' '$1 ~ /^m[0-9]+$/ && $NF !~ /^waived/ { print ($7 ~ /^eqy /) ? 0 : ($7 ~ /^dv\/tb\//) ? 1 : 2, $1 }' \
    "$table" | sort -s -k 1,1 | cut -d ' ' -f 2)
  if [[ $# -gt 0 ]]; then
    ids=$(printf '%s\n' "$@")
  fi
  [[ -n $ids ]] || { echo "no mutants in $table" >&2; exit 1; }
  use_cache
  command -v ccache > /dev/null && ccache --zero-stats > /dev/null

  # a kill counts only if the same tests pass on the unchanged tree. That is the working tree itself,
  # so its tests share the top-level simulator of make test, which is built again only if a source
  # has changed since, and only the results go under the clean folder.
  local tests clean=$work/clean
  tests=$(awk -F'\t' -v ids="$(echo $ids)" 'BEGIN { split(ids, list, " "); for (i in list) want[list[i]] = 1 }
    $1 in want && $7 !~ /^eqy / { print $7 }' "$table" | sort -u)
  rm -rf "$clean"
  mkdir -p "$clean"
  echo 0 > "$clean/status"

  if [[ -n $tests ]]; then
    local list
    mapfile -t list <<< "$tests"
    (unset SCP_TB_BUILD SCP_TB_FILELIST && SCP_TB_RUNS=$PWD/$clean \
      python3 -m pytest -q -p no:cacheprovider "${list[@]}" > "$clean/test.log" 2>&1 ||
      echo 1 > "$clean/status") &
    local unchanged=$!

    # mutants wait for the unchanged top level, so that their builds find its objects in the cache.
    # test_top.py writes the stamp once the simulator is built.
    if grep -q '^dv/tb/' <<< "$tests"; then
      local digest
      digest=$(cd dv/tb && unset SCP_TB_FILELIST && python3 -c 'import test_top; print(test_top.source_digest())')
      while [[ $(cat build/tb/sim/sources.sha256 2> /dev/null) != "$digest" ]] && kill -0 "$unchanged" 2> /dev/null; do
        sleep 5
      done
    fi
  fi

  # one row per core, each compiling on its share of the cores, so that the single-threaded steps
  # (Verilator, the lint and the simulation) of one row overlap the compiles of the others
  local jobs=${SCP_JOBS:-2}
  export MUTANT_JOBS=${MUTANT_JOBS:-$jobs}
  export MUTANT_BUILD_JOBS=${MUTANT_BUILD_JOBS:-$((jobs > MUTANT_JOBS ? jobs / MUTANT_JOBS : 1))}
  echo "$ids" | xargs -P "$MUTANT_JOBS" -I{} "$script" one {}
  wait
  if command -v ccache > /dev/null; then
    ccache --show-stats | grep -E '^ *(Hits|Misses):' | head -n 2 || true
  fi

  local updated=$work/table.tsv row id
  : > "$updated"
  while IFS= read -r row; do
    id=${row%%$'\t'*}
    if [[ $id =~ ^m[0-9]+$ ]] && [[ -f $work/$id/result ]] && grep -qx "$id" <<< "$ids"; then
      printf '%s\t%s\n' "${row%$'\t'*}" "$(cat "$work/$id/result")" >> "$updated"
    else
      printf '%s\n' "$row" >> "$updated"
    fi
  done < "$table"
  cp "$updated" "$table"

  local status=0
  if [[ $(cat "$clean/status") != 0 ]]; then
    echo "the tests fail on the unchanged tree, see $clean" >&2
    status=1
  fi

  # every row run must be killed or proved, and a row that cannot be placed is reported apart
  local unplaced missed
  unplaced=$(awk -F'\t' '$1 ~ /^m[0-9]+$/ && $NF ~ /^line (gone|tied)$/' "$table" |
    grep -F -w -f <(echo "$ids") || true)
  missed=$(awk -F'\t' '$1 ~ /^m[0-9]+$/ && $NF !~ /^(killed|equivalent|waived|line gone|line tied)/' "$table" |
    grep -F -w -f <(echo "$ids") || true)
  if [[ -n $unplaced ]]; then
    echo "rows whose text cannot be placed, listed by $0 check:" >&2
    echo "$unplaced" >&2
    status=1
  fi
  if [[ -n $missed ]]; then
    echo "mutants not killed:" >&2
    echo "$missed" >&2
    status=1
  fi
  return "$status"
}

mkdir -p "$work"
case ${1:-} in
  draw) [[ $# -eq 4 ]] || usage; draw "$2" "$3" "$4" ;;
  run) shift; run "$@" ;;
  one) [[ $# -eq 2 ]] || usage; run_one "$2" ;;
  check) [[ $# -eq 1 ]] || usage; check ;;
  *) usage ;;
esac
