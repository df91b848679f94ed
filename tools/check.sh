#!/usr/bin/env bash
# =============================================================================
# check.sh : fail when a tool used by the flow is missing
# =============================================================================
set -euo pipefail
status=0
for tool in verilator slang poppy gatesyn; do
  if ! command -v "$tool" >/dev/null; then
    echo "missing tool: $tool"
    status=1
  fi
done
exit $status
