${TPZ_ROOT}/rtl/pkg/tpz_pkg.sv
${TPZ_ROOT}/rtl/pkg/tpz_bin_pkg.sv
${TPZ_ROOT}/rtl/common/tpz_fp_pkg.sv
${TPZ_ROOT}/rtl/bin/tpz_lw_pkg.sv
${TPZ_ROOT}/rtl/bin/tpz_walker_pkg.sv
${TPZ_ROOT}/rtl/pass/tpz_pass_pkg.sv
${TPZ_ROOT}/rtl/regs/tpz_regs_desc_pkg.sv
${TPZ_ROOT}/rtl/render/tpz_blend_pkg.sv
${TPZ_ROOT}/rtl/render/tpz_depth_pkg.sv
${TPZ_ROOT}/rtl/render/tpz_ldst_pkg.sv
${TPZ_ROOT}/rtl/render/tpz_lr_pkg.sv
${TPZ_ROOT}/rtl/render/tpz_order_pkg.sv
${TPZ_ROOT}/rtl/render/tpz_raster_pkg.sv
${TPZ_ROOT}/rtl/bin/tpz_heap.sv
${TPZ_ROOT}/rtl/bin/tpz_heap_axi.sv
${TPZ_ROOT}/rtl/bin/tpz_heap_log.sv
${TPZ_ROOT}/rtl/bin/tpz_heap_stack.sv
${TPZ_ROOT}/rtl/bin/tpz_heap_window.sv
${TPZ_ROOT}/rtl/bin/tpz_list_writer.sv
${TPZ_ROOT}/rtl/bin/tpz_lw_alloc.sv
${TPZ_ROOT}/rtl/bin/tpz_lw_store.sv
${TPZ_ROOT}/rtl/bin/tpz_lw_append.sv
${TPZ_ROOT}/rtl/bin/tpz_lw_mem.sv
${TPZ_ROOT}/rtl/bin/tpz_lw_ram_fifo.sv
${TPZ_ROOT}/rtl/bin/tpz_setup.sv
${TPZ_ROOT}/rtl/bin/tpz_setup_geom.sv
${TPZ_ROOT}/rtl/bin/tpz_setup_replay.sv
${TPZ_ROOT}/rtl/bin/tpz_walker.sv
${TPZ_ROOT}/rtl/bin/tpz_walker_coarse.sv
${TPZ_ROOT}/rtl/bin/tpz_walker_emit.sv
${TPZ_ROOT}/rtl/bin/tpz_walker_fine.sv
${TPZ_ROOT}/rtl/common/tpz_edge.sv
${TPZ_ROOT}/rtl/common/tpz_fifo.sv
${TPZ_ROOT}/rtl/common/tpz_fp_add.sv
${TPZ_ROOT}/rtl/common/tpz_fp_from_int.sv
${TPZ_ROOT}/rtl/common/tpz_fp_mul.sv
${TPZ_ROOT}/rtl/common/tpz_ram_1r1w.sv
${TPZ_ROOT}/rtl/common/tpz_ram_1rw.sv
${TPZ_ROOT}/rtl/common/tpz_reset_sync.sv
${TPZ_ROOT}/rtl/common/tpz_skid.sv
${TPZ_ROOT}/rtl/mem/tpz_axi_arb.sv
${TPZ_ROOT}/rtl/mem/tpz_axi_fabric.sv
${TPZ_ROOT}/rtl/pass/tpz_pass_bitmap.sv
${TPZ_ROOT}/rtl/pass/tpz_pass_clear.sv
${TPZ_ROOT}/rtl/pass/tpz_pass_ctx.sv
${TPZ_ROOT}/rtl/pass/tpz_pass_free.sv
${TPZ_ROOT}/rtl/pass/tpz_pass_render.sv
${TPZ_ROOT}/rtl/pass/tpz_pass_first.sv
${TPZ_ROOT}/rtl/pass/tpz_pass_seq.sv
${TPZ_ROOT}/rtl/pass/tpz_pass_slots.sv
${TPZ_ROOT}/rtl/regs/tpz_regs.sv
${TPZ_ROOT}/rtl/regs/tpz_regs_partition.sv
${TPZ_ROOT}/rtl/render/tpz_blend.sv
${TPZ_ROOT}/rtl/render/tpz_blend_lane.sv
${TPZ_ROOT}/rtl/render/tpz_blend_seq.sv
${TPZ_ROOT}/rtl/render/tpz_conv_from_f32.sv
${TPZ_ROOT}/rtl/render/tpz_conv_to_f32.sv
${TPZ_ROOT}/rtl/render/tpz_depth.sv
${TPZ_ROOT}/rtl/render/tpz_depth_eval.sv
${TPZ_ROOT}/rtl/render/tpz_depth_rmw.sv
${TPZ_ROOT}/rtl/render/tpz_depth_bounds.sv
${TPZ_ROOT}/rtl/render/tpz_depth_test.sv
${TPZ_ROOT}/rtl/render/tpz_ldst.sv
${TPZ_ROOT}/rtl/render/tpz_ldst_addr.sv
${TPZ_ROOT}/rtl/render/tpz_ldst_load.sv
${TPZ_ROOT}/rtl/render/tpz_ldst_resolve.sv
${TPZ_ROOT}/rtl/render/tpz_ldst_resolve_set.sv
${TPZ_ROOT}/rtl/render/tpz_ldst_records.sv
${TPZ_ROOT}/rtl/render/tpz_ldst_store.sv
${TPZ_ROOT}/rtl/render/tpz_ldst_tbwr.sv
${TPZ_ROOT}/rtl/render/tpz_ldst_wout.sv
${TPZ_ROOT}/rtl/render/tpz_list_reader.sv
${TPZ_ROOT}/rtl/render/tpz_lr_chain.sv
${TPZ_ROOT}/rtl/render/tpz_lr_scan.sv
${TPZ_ROOT}/rtl/render/tpz_lr_vertex.sv
${TPZ_ROOT}/rtl/render/tpz_order.sv
${TPZ_ROOT}/rtl/render/tpz_order_pick.sv
${TPZ_ROOT}/rtl/render/tpz_order_retire.sv
${TPZ_ROOT}/rtl/render/tpz_raster.sv
${TPZ_ROOT}/rtl/render/tpz_raster_delay.sv
${TPZ_ROOT}/rtl/render/tpz_raster_fifo.sv
${TPZ_ROOT}/rtl/render/tpz_raster_plane.sv
${TPZ_ROOT}/rtl/render/tpz_raster_setup.sv
${TPZ_ROOT}/rtl/render/tpz_raster_walk.sv
${TPZ_ROOT}/rtl/render/tpz_recip_table.sv
${TPZ_ROOT}/rtl/render/tpz_tile_buffer.sv
${TPZ_ROOT}/rtl/top/tpz_core.sv
