${TPZ_ROOT}/rtl/pkg/tpz_pkg.sv
${TPZ_ROOT}/rtl/regs/tpz_regs_desc_pkg.sv
${TPZ_ROOT}/rtl/common/tpz_fifo.sv
${TPZ_ROOT}/rtl/common/tpz_ram_1r1w.sv
${TPZ_ROOT}/rtl/regs/tpz_regs_partition.sv
${TPZ_ROOT}/rtl/regs/tpz_regs.sv
${TPZ_ROOT}/dv/unit/partition/tb_partition_model_pkg.sv
${TPZ_ROOT}/dv/unit/regs/tb_regs.sv
