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
export TOP_OPT=${TOP_OPT:--O0}
export UNIT_OPT=${UNIT_OPT:--O0}

for tool in "$VERILATOR" verilator_coverage python3; do
  command -v "$tool" >/dev/null || { echo "coverage: missing tool $tool"; exit 1; }
done

rm -rf "$outdir/dat" "$outdir/log"
mkdir -p "$outdir/dat" "$outdir/log"
export OUTDIR=$outdir
tests=$outdir/tests.txt
cat "${lists[@]}" | grep -v -E '^\s*(#|$)' >"$tests"
started=$SECONDS

# BUILD ONE MODEL PER TESTBENCH TOP
build_one() {
  local filelist=$1 top=$2
  local key=${top}
  local mdir="$OUTDIR/$key"
  local extra=()
  local threads=2
  local opt=$UNIT_OPT
  local start=$SECONDS
  # Every model is compiled at -O0 unless asked. At -O1 the unit tests of
  # the append unit ran six times faster for the same build time, but the
  # receive credit testbench took the compiler over five minutes.
  if [ "$top" = "$COVER_TOP" ]; then
    extra=("$COVER_POINTS")
    opt=$TOP_OPT
  fi
  rm -f "$mdir/V$top"
  # The control file keeps coverage counters out of the testbench code, which
  # the report ignores. Inlined testbench tasks would otherwise carry a copy of
  # their counters at every call and swell the top-level model.
  if "$VERILATOR" --binary --timing --assert --coverage-line --coverage-user \
    -Wno-fatal -Wno-lint -Wno-style --x-assign unique --x-initial unique \
    -MAKEFLAGS "OPT_FAST=$opt OPT_SLOW=-O0 OPT_GLOBAL=$opt" -j "$threads" -Mdir "$mdir" \
    "$CONTROL" -F "$filelist" "${extra[@]}" --top-module "$top" \
    >"$OUTDIR/log/build_$key.log" 2>&1; then
    echo "built $key in $((SECONDS - start)) s"
  else
    echo "BUILD FAILED $key after $((SECONDS - start)) s"
    grep -E '^%Error' "$OUTDIR/log/build_$key.log" | head -n 20 | sed 's/^/    /'
  fi
}
export -f build_one
export COVER_POINTS=$here/hnt_cover_points.sv
export COVER_TOP=hnt_tb
export CONTROL=$here/coverage.vlt

# RUN ONE TEST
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

# SCHEDULE
# The top-level model takes longest to build, so it starts first on two
# threads. The unit models are built and their tests run on the other cores
# meanwhile, and the top-level tests follow once their model is ready.
awk '{print $4, $2}' "$tests" | sort -u >"$outdir/models.txt"
side_jobs=$((jobs - 2))
[ "$side_jobs" -ge 1 ] || side_jobs=1
build_jobs=$((side_jobs / 2))
[ "$build_jobs" -ge 1 ] || build_jobs=1

top_line=$(awk -v top="$COVER_TOP" '$2 == top' "$outdir/models.txt")
top_pid=""
if [ -n "$top_line" ]; then
  build_one $top_line &
  top_pid=$!
fi
awk -v top="$COVER_TOP" '$2 != top' "$outdir/models.txt" |
  xargs -P "$build_jobs" -L 1 bash -c 'build_one "$@"' _
awk -v top="$COVER_TOP" '$2 != top' "$tests" | xargs -P "$side_jobs" -L 1 bash -c 'run_one "$@"' _
echo "unit tests done at $((SECONDS - started)) s"
[ -z "$top_pid" ] || wait "$top_pid"
awk -v top="$COVER_TOP" '$2 == top' "$tests" | xargs -P "$jobs" -L 1 bash -c 'run_one "$@"' _
echo "top-level tests done at $((SECONDS - started)) s"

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
echo "coverage took $((SECONDS - started)) s"

[ "$report_rc" -eq 0 ] && [ "$failed" -eq 0 ]
