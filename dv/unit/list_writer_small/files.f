${TPZ_ROOT}/rtl/pkg/tpz_pkg.sv
${TPZ_ROOT}/rtl/pkg/tpz_bin_pkg.sv
${TPZ_ROOT}/rtl/common/tpz_fifo.sv
${TPZ_ROOT}/rtl/common/tpz_ram_1r1w.sv
${TPZ_ROOT}/rtl/common/tpz_ram_1rw.sv
${TPZ_ROOT}/rtl/bin/tpz_lw_pkg.sv
${TPZ_ROOT}/rtl/bin/tpz_lw_ram_fifo.sv
${TPZ_ROOT}/rtl/bin/tpz_lw_alloc.sv
${TPZ_ROOT}/rtl/bin/tpz_lw_store.sv
${TPZ_ROOT}/rtl/bin/tpz_lw_append.sv
${TPZ_ROOT}/rtl/bin/tpz_lw_mem.sv
${TPZ_ROOT}/rtl/bin/tpz_list_writer.sv
${TPZ_ROOT}/dv/unit/heap/tb_hp_mem.sv
${TPZ_ROOT}/dv/unit/list_writer/tb_list_writer.sv
${TPZ_ROOT}/dv/unit/list_writer_small/tb_list_writer_small.sv
