${TPZ_ROOT}/rtl/pkg/tpz_pkg.sv
${TPZ_ROOT}/rtl/common/tpz_fifo.sv
${TPZ_ROOT}/rtl/common/tpz_skid.sv
${TPZ_ROOT}/rtl/mem/tpz_axi_arb.sv
${TPZ_ROOT}/rtl/mem/tpz_axi_fabric.sv
${TPZ_ROOT}/dv/unit/fabric/tb_fabric.sv
