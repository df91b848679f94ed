${TPZ_ROOT}/rtl/pkg/tpz_pkg.sv
${TPZ_ROOT}/rtl/pkg/tpz_bin_pkg.sv
${TPZ_ROOT}/rtl/common/tpz_fifo.sv
${TPZ_ROOT}/rtl/common/tpz_reset_sync.sv
${TPZ_ROOT}/rtl/common/tpz_ram_1r1w.sv
${TPZ_ROOT}/rtl/common/tpz_ram_1rw.sv
${TPZ_ROOT}/rtl/regs/tpz_regs.sv
${TPZ_ROOT}/rtl/bin/tpz_setup.sv
${TPZ_ROOT}/rtl/bin/tpz_walker.sv
${TPZ_ROOT}/rtl/bin/tpz_list_writer.sv
${TPZ_ROOT}/rtl/bin/tpz_heap.sv
${TPZ_ROOT}/rtl/pass/tpz_pass_seq.sv
${TPZ_ROOT}/rtl/render/tpz_list_reader.sv
${TPZ_ROOT}/rtl/render/tpz_raster.sv
${TPZ_ROOT}/rtl/render/tpz_depth.sv
${TPZ_ROOT}/rtl/render/tpz_order.sv
${TPZ_ROOT}/rtl/render/tpz_blend.sv
${TPZ_ROOT}/rtl/render/tpz_tile_buffer.sv
${TPZ_ROOT}/rtl/render/tpz_ldst.sv
${TPZ_ROOT}/rtl/mem/tpz_axi_fabric.sv
${TPZ_ROOT}/rtl/top/tpz_core.sv
