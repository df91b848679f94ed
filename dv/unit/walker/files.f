${TPZ_ROOT}/rtl/pkg/tpz_pkg.sv
${TPZ_ROOT}/rtl/pkg/tpz_bin_pkg.sv
${TPZ_ROOT}/rtl/common/tpz_fifo.sv
${TPZ_ROOT}/rtl/common/tpz_ram_1r1w.sv
${TPZ_ROOT}/rtl/common/tpz_edge.sv
${TPZ_ROOT}/rtl/bin/tpz_setup_geom.sv
${TPZ_ROOT}/rtl/bin/tpz_setup_replay.sv
${TPZ_ROOT}/rtl/bin/tpz_setup.sv
${TPZ_ROOT}/rtl/bin/tpz_walker_pkg.sv
${TPZ_ROOT}/rtl/bin/tpz_walker_coarse.sv
${TPZ_ROOT}/rtl/bin/tpz_walker_fine.sv
${TPZ_ROOT}/rtl/bin/tpz_walker_emit.sv
${TPZ_ROOT}/rtl/bin/tpz_walker.sv
${TPZ_ROOT}/dv/unit/walker/tb_bin_model_pkg.sv
${TPZ_ROOT}/dv/unit/walker/tb_bin_env.sv
${TPZ_ROOT}/dv/unit/walker/tb_walker.sv
