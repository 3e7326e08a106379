#!/usr/bin/env bash
# Runs one gate-level test in the simulator: gate_run.sh FILELIST TOP DUT SEED [PLUSARGS...]
# A DUT of "none" starts the whole design from unknown values; any other DUT
# starts from a random two-state value drawn from the seed.
set -euo pipefail
filelist=$1
top=$2
dut=$3
seed=$4
shift 4
start=()
if [ "$dut" != none ]; then
  start=(--two-state="random:$seed" --two-state-module "$dut")
fi
exec poppy sim -F "$filelist" --top "$top" --seed "$seed" -nospecify "${start[@]}" "$@"
