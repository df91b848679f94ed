#!/usr/bin/env bash
# =============================================================================
# sim.sh : compile and run one testbench in Poppy
# =============================================================================
# usage: tools/sim.sh FILELIST TOP SEED [+plusarg ...]
set -euo pipefail
filelist=$1
top=$2
seed=$3
shift 3
exec poppy sim -f "$filelist" --top "$top" --seed "$seed" \
  --two-state=random:"$seed" --two-state-module "$top" "$@"
