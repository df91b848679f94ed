${TPZ_ROOT}/rtl/pkg/tpz_pkg.sv
${TPZ_ROOT}/rtl/pkg/tpz_bin_pkg.sv
${TPZ_ROOT}/rtl/render/tpz_lr_pkg.sv
${TPZ_ROOT}/rtl/common/tpz_fifo.sv
${TPZ_ROOT}/rtl/common/tpz_ram_1r1w.sv
${TPZ_ROOT}/rtl/render/tpz_lr_scan.sv
${TPZ_ROOT}/rtl/render/tpz_lr_chain.sv
${TPZ_ROOT}/rtl/render/tpz_lr_vertex.sv
${TPZ_ROOT}/rtl/render/tpz_list_reader.sv
${TPZ_ROOT}/dv/unit/list_reader/tb_lr_pkg.sv
${TPZ_ROOT}/dv/unit/list_reader/tb_lr_axi_port.sv
${TPZ_ROOT}/dv/unit/list_reader/tb_list_reader.sv
