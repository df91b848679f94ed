${TPZ_ROOT}/rtl/pkg/tpz_pkg.sv
${TPZ_ROOT}/rtl/common/tpz_fifo.sv
${TPZ_ROOT}/rtl/common/tpz_ram_1r1w.sv
${TPZ_ROOT}/rtl/bin/tpz_heap_stack.sv
${TPZ_ROOT}/rtl/bin/tpz_heap_log.sv
${TPZ_ROOT}/rtl/bin/tpz_heap_window.sv
${TPZ_ROOT}/rtl/bin/tpz_heap_axi.sv
${TPZ_ROOT}/rtl/bin/tpz_heap.sv
${TPZ_ROOT}/dv/unit/heap/tpz_heap_props.sv
${TPZ_ROOT}/dv/unit/heap/tb_hp_mem.sv
${TPZ_ROOT}/dv/unit/heap/tb_heap.sv
