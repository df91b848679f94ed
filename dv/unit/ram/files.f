-f ${TPZ_ROOT}/syn/macros.f
${TPZ_ROOT}/rtl/pkg/tpz_pkg.sv
${TPZ_ROOT}/rtl/bin/tpz_lw_pkg.sv
${TPZ_ROOT}/rtl/common/tpz_ram_1r1w.sv
${TPZ_ROOT}/rtl/common/tpz_ram_1rw.sv
${TPZ_ROOT}/dv/unit/ram/tb_ram_1r1w_pair.sv
${TPZ_ROOT}/dv/unit/ram/tb_ram_1rw_pair.sv
${TPZ_ROOT}/dv/unit/ram/tb_ram.sv
