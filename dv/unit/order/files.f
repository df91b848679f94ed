${TPZ_ROOT}/rtl/pkg/tpz_pkg.sv
${TPZ_ROOT}/rtl/common/tpz_fifo.sv
${TPZ_ROOT}/rtl/common/tpz_ram_1r1w.sv
${TPZ_ROOT}/rtl/render/tpz_order_pkg.sv
${TPZ_ROOT}/rtl/render/tpz_order_pick.sv
${TPZ_ROOT}/rtl/render/tpz_order_retire.sv
${TPZ_ROOT}/rtl/render/tpz_order.sv
${TPZ_ROOT}/dv/unit/order/tb_order.sv
