-f ${TPZ_ROOT}/dv/tb/tb_files.f
+incdir+${TPZ_ROOT}/dv/tb/selftest
${TPZ_ROOT}/dv/tb/selftest/tb_selftest_pkg.sv
${TPZ_ROOT}/dv/tb/selftest/tb_selftest_axi.sv
${TPZ_ROOT}/dv/tb/selftest/tb_selftest_quad.sv
${TPZ_ROOT}/dv/tb/selftest/tb_selftest.sv
