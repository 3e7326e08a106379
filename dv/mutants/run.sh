#!/usr/bin/env bash
set -uo pipefail
cd "$(dirname "$0")/../.."
export LC_ALL=C

usage() {
  echo "usage: SIM_RUN=... run.sh [--update] OUTDIR" >&2
  exit 2
}

update=0
while [ $# -gt 0 ]; do
  case $1 in
    --update) update=1 ;;
    -*) usage ;;
    *) break ;;
  esac
  shift
done
[ $# -eq 1 ] || usage
outdir=$1
case ${outdir%/} in
  "" | . | .. | / | rtl | dv) usage ;;
esac

# BLOCK=dll runs the data link layer's table.
case ${BLOCK:-tl} in
  tl)
    export TABLE=dv/mutants/table.tsv
    waivers=dv/mutants/waivers.txt
    test_lists="dv/unit/*/tests.txt dv/tests/tests.txt"
    ;;
  dll)
    export TABLE=dv/mutants/dll_table.tsv
    waivers=dv/mutants/dll_waivers.txt
    test_lists="dv/dll/unit/*/tests.txt dv/dll/tests.txt dv/dll/tests_extra.txt"
    ;;
  *)
    echo "mutants: unknown BLOCK ${BLOCK}"
    echo "0 killed, 0 survived"
    exit 1
    ;;
esac
export TEST_LISTS=$test_lists
export MUTANT_TIMEOUT=${MUTANT_TIMEOUT:-120}
export PROOF_TIMEOUT=${PROOF_TIMEOUT:-1800}
export PROOF_JOBS=${PROOF_JOBS:-4}

fail() {
  echo "mutants: $*"
  echo "0 killed, 0 survived"
  exit 1
}

# PRECONDITIONS
[ -n "${SIM_RUN:-}" ] && [ -x "$SIM_RUN" ] || fail "SIM_RUN does not name the simulator's runner"
command -v slang >/dev/null || fail "slang is missing, so a build error cannot be told from a kill"
[ -f "$TABLE" ] || fail "no table: draw it first"

waived=$(grep -v -E '^\s*(#|$)' "$waivers" 2>/dev/null || true)
if [ -n "$waived" ]; then
  [ "$(wc -l <<<"$waived")" -le 2 ] || fail "more than two waivers"
  if awk '{ print NF }' <<<"$waived" | grep -q -x 1; then
    fail "a waiver without a reason"
  fi
fi

# Every row of the table runs, and a waiver must name one of them.
ids=$(tail -n +2 "$TABLE" | cut -f1)
[ -n "$ids" ] || fail "the table has no rows"
for id in $(cut -d ' ' -f1 <<<"$waived"); do
  grep -q -x -F "$id" <<<"$ids" || fail "waiver $id names no row of the table"
done

rm -rf "$outdir"
mkdir -p "$outdir"
export OUTDIR=$outdir

# A copy holds every source directory, since the test file lists also reach
# outside rtl/ and dv/.
sources=$(ls -A | grep -v -x -E "\.git|build|${outdir%%/*}" | tr '\n' ' ')
export SOURCES=$sources

# Columns of a test line: name top dut filelist seed plusargs.
test_line() {
  # The lists are globbed here, in the shell that runs the test.
  # shellcheck disable=SC2086
  cat $TEST_LISTS 2>/dev/null | grep -v -E '^\s*(#|$)' | awk -v t="$1" '$1 == t' | head -n 1
}

# Runs one test in a copy; prints pass, fail, timeout or no-build.
run_in_copy() {
  local dir=$1 name=$2 log=$3
  local line
  line=$(test_line "$name")
  [ -n "$line" ] || { echo "no-test"; return; }
  set -- $line
  if ! slang --quiet -F "$dir/$4" --top "$2" >"$log.build" 2>&1; then
    echo "no-build"
    return
  fi
  (cd "$dir" && timeout "$MUTANT_TIMEOUT" "$SIM_RUN" "$4" "$2" "$3" "$5" "${@:6}") >"$log" 2>&1
  local rc=$?
  if [ $rc -eq 124 ]; then
    echo "timeout"
  elif [ $rc -eq 0 ] && [ "$(grep -v '^\s*$' "$log" | tail -n 1)" = "TEST PASSED" ]; then
    echo "pass"
  else
    echo "fail"
  fi
}

base_one() {
  printf '%s\t%s\n' "$1" "$(run_in_copy "$OUTDIR/base" "$1" "$OUTDIR/base/$1.log")" >"$OUTDIR/base/$1.verdict"
}

# Prints the line of the file that holds the row's old text, or gone or ambiguous.
# The drawn line wins, else a unique line anywhere in the file, whitespace aside.
place_row() {
  local file=$1 line=$2 old=$3
  [ -f "$file" ] || { echo gone; return; }
  OLD=$old awk -v n="$line" '
    function bare(text) { gsub(/[ \t]+/, "", text); return text }
    BEGIN { want = bare(ENVIRON["OLD"]) }
    bare($0) == want { hits++; at = FNR; if (FNR == n) drawn = 1 }
    END {
      if (drawn) print n
      else if (hits == 1) print at
      else if (hits == 0) print "gone"
      else print "ambiguous"
    }' "$file"
}

row_one() {
  local id=$1 unit file line kind old new test status dir start verdict result at note
  IFS=$'\t' read -r id unit file line kind old new test status < <(awk -F '\t' -v id="$id" '$1 == id' "$TABLE")
  dir=$OUTDIR/$id
  start=$SECONDS
  note=""
  mkdir -p "$dir"
  cp -r $SOURCES "$dir"/

  at=$(place_row "$file" "$line" "$old")
  case $at in
    gone | ambiguous)
      result=$at
      echo "the old text of the row is $at in $file" >"$dir/test.log"
      ;;
    *)
      [ "$at" = "$line" ] || note="at line $at"
      NEW=$new awk -v n="$at" '
        FNR == n {
          match($0, /^[ \t]*/)
          $0 = substr($0, 1, RLENGTH) ENVIRON["NEW"]
        }
        { print }' "$file" >"$dir/$file"
      verdict=$(run_in_copy "$dir" "$test" "$dir/test.log")
      case $verdict in
        pass) result=survived ;;
        fail) result=killed ;;
        *) result=$verdict ;;
      esac
      if [ "$result" = survived ] && [ -f "dv/mutants/$id.eqy" ]; then
        result=$(prove_row "$id" "$dir")
      fi
      ;;
  esac
  printf '%s\t%s\t%s\t%s\t%ss\t%s\n' "$id" "$unit" "$test" "$result" "$((SECONDS - start))" "$note" \
    >"$OUTDIR/$id.result"
}

# A survivor with an equivalence script is proved against the unchanged copy,
# which the script reads under gold/. Only a closed proof counts.
prove_row() {
  local id=$1 dir=$2 script
  script=$(realpath "dv/mutants/$id.eqy")
  ln -s ../base "$dir/gold"
  if ! command -v eqy >/dev/null; then
    echo "proof-error"
    return
  fi
  (cd "$dir" && timeout "$PROOF_TIMEOUT" eqy -j "$PROOF_JOBS" -f "$script" -d eqy) >"$dir/eqy.log" 2>&1
  if [ $? -eq 0 ] && [ -f "$dir/eqy/PASS" ]; then
    echo "equivalent"
  elif [ -f "$dir/eqy/FAIL" ]; then
    echo "survived"
  else
    echo "proof-error"
  fi
}
export -f test_line run_in_copy base_one place_row row_one prove_row

# BASELINE
# Every test must pass on the unchanged copy, or its kills would mean nothing.
mkdir -p "$outdir/base"
cp -r $sources "$outdir/base"/
tests=$(for id in $ids; do awk -F '\t' -v id="$id" '$1 == id { print $8 }' "$TABLE"; done | sort -u)
jobs=${JOBS:-$(nproc)}
xargs -P "$jobs" -n 1 bash -c 'base_one "$1"' _ <<<"$tests"
broken=$(cat "$outdir"/base/*.verdict | awk -F '\t' '$2 != "pass" { print $1 }')

# MUTANTS
run_ids=$(for id in $ids; do
  test=$(awk -F '\t' -v id="$id" '$1 == id { print $8 }' "$TABLE")
  if grep -q -x -F "$test" <<<"$broken"; then
    unit=$(awk -F '\t' -v id="$id" '$1 == id { print $2 }' "$TABLE")
    printf '%s\t%s\t%s\tbaseline-fail\t0s\n' "$id" "$unit" "$test" >"$outdir/$id.result"
  else
    echo "$id"
  fi
done)
if [ -n "$run_ids" ]; then
  xargs -P "$jobs" -n 1 bash -c 'row_one "$1"' _ <<<"$run_ids"
fi

# SUMMARY
# A proved equivalent and a row whose line is gone do not fail the run.
killed=0
survived=0
equivalent=0
gone=0
waived_count=0
bad=0
stale=""
for id in $ids; do
  result=$(cat "$outdir/$id.result" 2>/dev/null || printf '%s\t-\t-\tno-result\t-\t\n' "$id")
  verdict=$(cut -f4 <<<"$result")
  row_waived=0
  grep -q -E "^$id\s" <<<"$waived" && row_waived=1
  # A waiver stands only for a survivor.
  if [ "$verdict" != survived ] && [ "$row_waived" -eq 1 ]; then
    stale="$stale $id"
    bad=$((bad + 1))
  fi
  case $verdict in
    killed) killed=$((killed + 1)) ;;
    equivalent) equivalent=$((equivalent + 1)) ;;
    gone) gone=$((gone + 1)) ;;
    survived)
      survived=$((survived + 1))
      if [ "$row_waived" -eq 1 ]; then
        waived_count=$((waived_count + 1))
        result="$result (waived)"
        printf '%s\n' "$id" >>"$outdir/waived.list"
      else
        bad=$((bad + 1))
      fi
      ;;
    *) bad=$((bad + 1)) ;;
  esac
  echo "$result" | tr '\t' ' ' | sed 's/ *$//'
done
for test in $broken; do
  echo "baseline failed: $test"
done
for id in $stale; do
  echo "waiver of $id stands for a row that did not survive"
done
echo
tail -n +2 "$TABLE" | cut -f1,2 | while IFS=$'\t' read -r id unit; do
  [ -f "$outdir/$id.result" ] && cut -f2,4 "$outdir/$id.result"
done | sort | uniq -c | awk '{ printf "%-18s %-12s %d\n", $2, $3, $1 }'

if [ "$update" -eq 1 ]; then
  awk -F '\t' -v OFS='\t' -v dir="$outdir" '
    FILENAME != ENVIRON["TABLE"] { waived[$1] = 1; next }
    FNR > 1 {
      file = dir "/" $1 ".result"
      if ((getline result < file) > 0) {
        split(result, field, "\t")
        $9 = (field[4] == "survived" && ($1 in waived)) ? "waived" : field[4]
      }
      close(file)
    }
    { print }' <(cat "$outdir/waived.list" 2>/dev/null) "$TABLE" >"$TABLE.new" && mv "$TABLE.new" "$TABLE"
fi

rows=$(wc -w <<<"$ids")
echo "$TABLE: $rows rows, $killed killed, $equivalent equivalent, $survived survived ($waived_count waived), $gone gone"
echo "$equivalent equivalent, $gone gone"
echo "$killed killed, $survived survived"
[ "$bad" -eq 0 ]
