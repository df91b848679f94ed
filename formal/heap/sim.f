${TPZ_ROOT}/formal/heap/tpz_heap_fprops.sv
${TPZ_ROOT}/formal/heap/tpz_heap_fbind.sv
