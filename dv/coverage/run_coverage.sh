#!/usr/bin/env bash
# Builds every testbench of the lists once with line, branch and user coverage, runs every test,
# merges the data of the passing tests and reports coverage of the RTL.
# Usage: run_coverage.sh OUTDIR KNOWN_FAILURES EXCLUSIONS LIST...
set -uo pipefail
outdir=$1
known=$2
exclusions=$3
shift 3
lists=("$@")
here=$(cd "$(dirname "$0")" && pwd)
jobs=${JOBS:-$(nproc)}
export VERILATOR=${VERILATOR:-verilator}
export TEST_TIMEOUT=${TEST_TIMEOUT:-600}

for tool in "$VERILATOR" verilator_coverage python3; do
  command -v "$tool" >/dev/null || { echo "coverage: missing tool $tool"; exit 1; }
done

rm -rf "$outdir/dat" "$outdir/log"
mkdir -p "$outdir/dat" "$outdir/log"
export OUTDIR=$outdir
tests=$outdir/tests.txt
cat "${lists[@]}" | grep -v -E '^\s*(#|$)' >"$tests"

# BUILD ONE MODEL PER TESTBENCH TOP
build_one() {
  local filelist=$1 top=$2
  local key=${top}
  local mdir="$OUTDIR/$key"
  local extra=()
  local threads=2
  if [ "$top" = "$COVER_TOP" ]; then
    extra=("$COVER_POINTS")
  fi
  rm -f "$mdir/V$top"
  # Build without C++ optimization. The testbench tasks are inlined into coroutines of
  # a hundred thousand lines, which take the compiler minutes each at the default level.
  if "$VERILATOR" --binary --timing --assert --coverage-line --coverage-user \
    -Wno-fatal -Wno-lint -Wno-style --x-assign unique --x-initial unique \
    -MAKEFLAGS "OPT_FAST=-O0 OPT_GLOBAL=-O0" -j "$threads" -Mdir "$mdir" -F "$filelist" "${extra[@]}" --top-module "$top" \
    >"$OUTDIR/log/build_$key.log" 2>&1; then
    echo "built $key"
  else
    echo "BUILD FAILED $key"
    grep -E '^%Error' "$OUTDIR/log/build_$key.log" | head -n 20 | sed 's/^/    /'
  fi
}
export -f build_one
export COVER_POINTS=$here/hnt_cover_points.sv
export COVER_TOP=hnt_tb

# Models are built two threads each, as many at once as JOBS allows. The
# top-level testbench is built first, because it alone sets the build time.
awk '{print $4, $2}' "$tests" | sort -u | awk -v top="$COVER_TOP" '{ print ($2 == top ? 0 : 1), $0 }' |
  sort -k1,1n -s | cut -d ' ' -f 2- >"$outdir/models.txt"
build_jobs=$((jobs / 2))
[ "$build_jobs" -ge 1 ] || build_jobs=1
xargs -P "$build_jobs" -L 1 bash -c 'build_one "$@"' _ <"$outdir/models.txt"

# RUN EVERY TEST
run_one() {
  local name=$1 top=$2 dut=$3 filelist=$4 seed=$5
  shift 5
  local exe="$OUTDIR/$top/V$top"
  local log="$OUTDIR/log/$name.log"
  local verdict=FAIL
  local start=$SECONDS
  if [ -x "$exe" ]; then
    timeout "$TEST_TIMEOUT" "$exe" "$@" +verilator+seed+"$seed" +verilator+rand+reset+2 \
      +verilator+coverage+file+"$OUTDIR/dat/$name.dat" >"$log" 2>&1
    local rc=$?
    local last
    last=$(grep -v -E '^\s*$|^- ' "$log" | tail -n 1)
    if [ "$rc" -eq 0 ] && [ "$last" = "TEST PASSED" ]; then
      verdict=PASS
    fi
  else
    echo "no model for $top" >"$log"
  fi
  echo "$verdict $name $((SECONDS - start))s" >"$OUTDIR/log/$name.verdict"
}
export -f run_one

xargs -P "$jobs" -L 1 bash -c 'run_one "$@"' _ <"$tests"

# VERDICTS
passed=()
failed=0
known_failed=0
while read -r name _; do
  line=$(cat "$outdir/log/$name.verdict" 2>/dev/null || echo "FAIL $name no-verdict")
  verdict=${line%% *}
  if [ "$verdict" = PASS ]; then
    passed+=("$outdir/dat/$name.dat")
  elif grep -q -E "^$name(\s|$)" "$known" 2>/dev/null; then
    known_failed=$((known_failed + 1))
    echo "$line (known issue, not merged)"
  else
    failed=$((failed + 1))
    echo "$line (not merged)"
    grep -v -E '^\s*$' "$outdir/log/$name.log" | tail -n 8 | sed 's/^/    /'
  fi
done <"$tests"
echo "coverage runs: ${#passed[@]} passed, $failed failed, $known_failed known issues"

# MERGE AND REPORT
if [ "${#passed[@]}" -eq 0 ]; then
  echo "coverage: no passing test"
  exit 1
fi
verilator_coverage --write "$outdir/merged.dat" "${passed[@]}" >"$outdir/log/merge.log" 2>&1 || {
  echo "coverage: merge failed"
  cat "$outdir/log/merge.log"
  exit 1
}
verilator_coverage --annotate "$outdir/annotated" --annotate-min 1 "$outdir/merged.dat" \
  >"$outdir/log/annotate.log" 2>&1

python3 "$here/coverage_report.py" --data "$outdir/merged.dat" --exclusions "$exclusions" \
  --cover-source "$here/hnt_cover_points.sv" --rtl-list rtl/hnt_top.f --out "$outdir/report.txt"
report_rc=$?

[ "$report_rc" -eq 0 ] && [ "$failed" -eq 0 ]
