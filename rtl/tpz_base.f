+incdir+${TPZ_ROOT}/rtl/common
${TPZ_ROOT}/rtl/pkg/tpz_cfg_base_pkg.sv
-f ${TPZ_ROOT}/rtl/tpz_common.f
${TPZ_ROOT}/rtl/top/tpz_top_base.sv
