${TPZ_ROOT}/rtl/pkg/tpz_pkg.sv
${TPZ_ROOT}/rtl/common/tpz_fp_pkg.sv
${TPZ_ROOT}/rtl/common/tpz_fifo.sv
${TPZ_ROOT}/rtl/common/tpz_ram_1r1w.sv
${TPZ_ROOT}/rtl/common/tpz_fp_add.sv
${TPZ_ROOT}/rtl/common/tpz_fp_mul.sv
${TPZ_ROOT}/rtl/render/tpz_ldst_pkg.sv
${TPZ_ROOT}/rtl/render/tpz_ldst_addr.sv
${TPZ_ROOT}/rtl/render/tpz_ldst_load.sv
${TPZ_ROOT}/rtl/render/tpz_ldst_tbwr.sv
${TPZ_ROOT}/rtl/render/tpz_ldst_store.sv
${TPZ_ROOT}/rtl/render/tpz_ldst_wout.sv
${TPZ_ROOT}/rtl/render/tpz_ldst_resolve.sv
${TPZ_ROOT}/rtl/render/tpz_ldst_resolve_set.sv
${TPZ_ROOT}/rtl/render/tpz_ldst_records.sv
${TPZ_ROOT}/rtl/render/tpz_ldst.sv
${TPZ_ROOT}/dv/unit/ldst/tb_ldst_ref.sv
${TPZ_ROOT}/dv/unit/ldst/tb_ldst.sv
