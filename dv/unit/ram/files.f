-f ${TPZ_ROOT}/syn/macros.f
${TPZ_ROOT}/rtl/common/tpz_ram_1r1w.sv
${TPZ_ROOT}/dv/unit/ram/tb_ram_1r1w_pair.sv
${TPZ_ROOT}/dv/unit/ram/tb_ram.sv
