#!/usr/bin/env bash
# Usage: SIM_RUN=... SEEDS=N FIRST_SEED=S JOBS=J [TEST=name] regress.sh OUTDIR
set -uo pipefail
outdir=${1:-build/regress}
seeds=${SEEDS:-100}
first=${FIRST_SEED:-1}
jobs=${JOBS:-$(nproc)}
known=${KNOWN:-dv/regress/known_failures.txt}
test=${TEST:-random_churn}
prefix=churn
[ "$test" = random_churn ] || prefix=$test
mkdir -p "$outdir"
rm -f "$outdir"/*.verdict

run_seed() {
  local seed=$1 name="${PREFIX}_s$1"
  local log="$OUTDIR/$name.log" start=$SECONDS
  timeout "${TEST_TIMEOUT:-900}" "$SIM_RUN" dv/hnt_tb.f hnt_tb hnt_top "$seed" "+TEST=$TEST" \
    >"$log" 2>&1
  local rc=$? verdict=FAIL
  if [ "$rc" -eq 0 ] && [ "$(grep -v '^\s*$' "$log" | tail -n 1)" = "TEST PASSED" ]; then
    verdict=PASS
  fi
  echo "$verdict $((SECONDS - start))" >"$OUTDIR/$name.verdict"
}
export -f run_seed
export OUTDIR=$outdir SIM_RUN TEST=$test PREFIX=$prefix

seq "$first" $((first + seeds - 1)) | xargs -P "$jobs" -I{} bash -c 'run_seed {}'

passed=0
failed=0
unknown=0
for seed in $(seq "$first" $((first + seeds - 1))); do
  name="${prefix}_s$seed"
  read -r verdict secs <"$outdir/$name.verdict" 2>/dev/null || { verdict=FAIL; secs=0; }
  if [ "$verdict" = PASS ]; then
    passed=$((passed + 1))
    echo "PASS $name ${secs}s"
    continue
  fi
  failed=$((failed + 1))
  first_error=$(grep -m 1 -E 'ERROR|Error|watchdog|FATAL' "$outdir/$name.log" | tr -s ' ' | cut -c 1-160)
  reason=$(grep -E "^$name\s" "$known" 2>/dev/null | cut -d ' ' -f 2-)
  if [ -n "$reason" ]; then
    echo "FAIL $name ${secs}s known: $reason"
  else
    unknown=$((unknown + 1))
    echo "FAIL $name ${secs}s ${first_error:-no error line, see $outdir/$name.log}"
  fi
done

echo "failures not listed as known: $unknown"
echo "$passed passed, $failed failed"
[ "$unknown" -eq 0 ]
