${TPZ_ROOT}/rtl/pkg/tpz_pkg.sv
${TPZ_ROOT}/rtl/pkg/tpz_bin_pkg.sv
${TPZ_ROOT}/rtl/common/tpz_fp_pkg.sv
${TPZ_ROOT}/rtl/common/tpz_fp_add.sv
${TPZ_ROOT}/rtl/common/tpz_fp_mul.sv
${TPZ_ROOT}/rtl/common/tpz_fp_from_int.sv
${TPZ_ROOT}/rtl/common/tpz_edge.sv
${TPZ_ROOT}/dv/unit/fp/tb_fp_model_pkg.sv
${TPZ_ROOT}/dv/unit/fp/tb_fp.sv
