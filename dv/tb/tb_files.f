+incdir+${TPZ_ROOT}/dv/tb
${TPZ_ROOT}/dv/tb/tb_pkg.sv
${TPZ_ROOT}/dv/tb/tb_axi_if.sv
${TPZ_ROOT}/dv/tb/tb_axi_mem.sv
${TPZ_ROOT}/dv/tb/tb_shader.sv
${TPZ_ROOT}/dv/tb/tb_geom.sv
${TPZ_ROOT}/dv/tb/tb_apb_driver.sv
${TPZ_ROOT}/dv/tb/tb_rate_monitor.sv
${TPZ_ROOT}/dv/tb/tb_reset_monitor.sv
