-f ${TPZ_ROOT}/rtl/tpz_base.f
-f ${TPZ_ROOT}/dv/tb/tb_files.f
${TPZ_ROOT}/dv/tb/tb_top.sv
