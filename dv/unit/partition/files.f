${TPZ_ROOT}/rtl/pkg/tpz_pkg.sv
${TPZ_ROOT}/rtl/regs/tpz_regs_partition.sv
${TPZ_ROOT}/dv/unit/partition/tb_partition_model_pkg.sv
${TPZ_ROOT}/dv/unit/partition/tb_partition.sv
