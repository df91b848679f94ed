#!/usr/bin/env bash
# =============================================================================
# run_unit.sh : run one unit testbench in the simulator or Verilator
# =============================================================================
# usage: dv/run_unit.sh UNIT BUILD(base|wide) SIM(event|verilator) SEED [+args]
set -euo pipefail
root=$(cd "$(dirname "$0")/.." && pwd)
export TPZ_ROOT=$root
unit=$1
build=$2
sim=$3
seed=$4
shift 4
list=$root/dv/unit/$unit/files.f
out=$root/build/unit/$unit/$build/$sim
mkdir -p "$out"
{
  echo "+incdir+$root/rtl/common"
  echo "+incdir+$root/dv/common"
  echo "$root/rtl/pkg/tpz_cfg_${build}_pkg.sv"
  sed "s|\${TPZ_ROOT}|$root|g" "$list"
} > "$out/files.f"
cd "$out"
set +e
case $sim in
  event)
    "$root/tools/sim.sh" "$out/files.f" "tb_$unit" "$seed" "$@" 2>&1 | tee sim.log
    code=${PIPESTATUS[0]}
    ;;
  verilator)
    verilator --binary --timing --assert -j 4 -Wno-fatal -Wno-lint -Wno-style \
      --x-assign unique --x-initial unique \
      -f "$out/files.f" --top-module "tb_$unit" -Mdir obj >build.log 2>&1 \
      || { tail -30 build.log; exit 1; }
    "./obj/Vtb_$unit" +verilator+seed+"$seed" +verilator+rand+reset+2 "$@" 2>&1 | tee sim.log
    code=${PIPESTATUS[0]}
    ;;
  *)
    echo "unknown simulator $sim" >&2
    exit 2
    ;;
esac

# An assertion that fires fails the test, whatever the testbench reported
if [ "$code" -eq 0 ] && grep -q -E "^(ERROR|%Error)" sim.log; then
  echo "run_unit: error messages in the log"
  code=1
fi
exit "$code"
