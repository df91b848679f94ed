+define+TPZ_WIDE
-f ${TPZ_ROOT}/rtl/tpz_wide.f
-f ${TPZ_ROOT}/dv/tb/tb_files.f
${TPZ_ROOT}/dv/tb/tb_top.sv
