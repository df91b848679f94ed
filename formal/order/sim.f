${TPZ_ROOT}/formal/order/tpz_order_sva.sv
