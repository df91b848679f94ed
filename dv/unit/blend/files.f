${TPZ_ROOT}/rtl/pkg/tpz_pkg.sv
${TPZ_ROOT}/rtl/common/tpz_fp_pkg.sv
${TPZ_ROOT}/rtl/common/tpz_ram_1r1w.sv
${TPZ_ROOT}/rtl/common/tpz_fp_add.sv
${TPZ_ROOT}/rtl/common/tpz_fp_mul.sv
${TPZ_ROOT}/rtl/render/tpz_blend_pkg.sv
${TPZ_ROOT}/rtl/render/tpz_conv_to_f32.sv
${TPZ_ROOT}/rtl/render/tpz_conv_from_f32.sv
${TPZ_ROOT}/rtl/render/tpz_blend_lane.sv
${TPZ_ROOT}/rtl/render/tpz_blend_seq.sv
${TPZ_ROOT}/rtl/render/tpz_blend.sv
${TPZ_ROOT}/rtl/render/tpz_tile_buffer.sv
${TPZ_ROOT}/dv/unit/blend/tb_blend.sv
