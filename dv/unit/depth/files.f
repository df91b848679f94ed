${TPZ_ROOT}/rtl/pkg/tpz_pkg.sv
${TPZ_ROOT}/rtl/common/tpz_fifo.sv
${TPZ_ROOT}/rtl/common/tpz_ram_1r1w.sv
${TPZ_ROOT}/rtl/common/tpz_fp_pkg.sv
${TPZ_ROOT}/rtl/common/tpz_fp_add.sv
${TPZ_ROOT}/rtl/common/tpz_fp_mul.sv
${TPZ_ROOT}/rtl/common/tpz_fp_from_int.sv
${TPZ_ROOT}/rtl/render/tpz_raster_delay.sv
${TPZ_ROOT}/rtl/render/tpz_raster_fifo.sv
${TPZ_ROOT}/rtl/render/tpz_depth_pkg.sv
${TPZ_ROOT}/rtl/render/tpz_depth_eval.sv
${TPZ_ROOT}/rtl/render/tpz_depth_rmw.sv
${TPZ_ROOT}/rtl/render/tpz_depth_bounds.sv
${TPZ_ROOT}/rtl/render/tpz_depth_test.sv
${TPZ_ROOT}/rtl/render/tpz_depth.sv
${TPZ_ROOT}/dv/unit/fp/tb_fp_model_pkg.sv
${TPZ_ROOT}/dv/unit/depth/tb_depth.sv
