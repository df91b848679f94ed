${TPZ_ROOT}/rtl/pkg/tpz_pkg.sv
${TPZ_ROOT}/rtl/pkg/tpz_bin_pkg.sv
${TPZ_ROOT}/rtl/common/tpz_fifo.sv
${TPZ_ROOT}/rtl/common/tpz_ram_1r1w.sv
${TPZ_ROOT}/rtl/common/tpz_fp_pkg.sv
${TPZ_ROOT}/rtl/common/tpz_fp_add.sv
${TPZ_ROOT}/rtl/common/tpz_fp_mul.sv
${TPZ_ROOT}/rtl/common/tpz_fp_from_int.sv
${TPZ_ROOT}/rtl/common/tpz_edge.sv
${TPZ_ROOT}/rtl/render/tpz_raster_pkg.sv
${TPZ_ROOT}/rtl/render/tpz_recip_table.sv
${TPZ_ROOT}/rtl/render/tpz_raster_delay.sv
${TPZ_ROOT}/rtl/render/tpz_raster_fifo.sv
${TPZ_ROOT}/rtl/render/tpz_raster_plane.sv
${TPZ_ROOT}/rtl/render/tpz_raster_setup.sv
${TPZ_ROOT}/rtl/render/tpz_raster_walk.sv
${TPZ_ROOT}/rtl/render/tpz_raster.sv
${TPZ_ROOT}/dv/unit/fp/tb_fp_model_pkg.sv
${TPZ_ROOT}/dv/unit/raster/tb_raster.sv
