${TPZ_ROOT}/rtl/pkg/tpz_pkg.sv
${TPZ_ROOT}/rtl/common/tpz_ram_1r1w.sv
${TPZ_ROOT}/rtl/render/tpz_tile_buffer.sv
${TPZ_ROOT}/dv/unit/tile_buffer/tb_tile_buffer.sv
