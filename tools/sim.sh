#!/usr/bin/env bash
# =============================================================================
# sim.sh : compile and run one testbench in Poppy
# =============================================================================
# usage: tools/sim.sh FILELIST TOP SEED [+plusarg ...]
# SIM_ERROR_LIMIT=N ends the run at its Nth error, so that an assertion that
# fires in every clock cannot fill the disk with its log.
set -euo pipefail
filelist=$1
top=$2
seed=$3
shift 3
limit=()
if [ -n "${SIM_ERROR_LIMIT:-}" ]; then
  limit=(--stop-after-errors "$SIM_ERROR_LIMIT")
fi
exec poppy sim -f "$filelist" --top "$top" --seed "$seed" \
  --two-state=random:"$seed" --two-state-module "$top" "${limit[@]}" "$@"
