${TPZ_ROOT}/rtl/pkg/tpz_pkg.sv
${TPZ_ROOT}/rtl/pass/tpz_pass_pkg.sv
${TPZ_ROOT}/rtl/common/tpz_fifo.sv
${TPZ_ROOT}/rtl/pass/tpz_pass_clear.sv
${TPZ_ROOT}/rtl/pass/tpz_pass_slots.sv
${TPZ_ROOT}/rtl/pass/tpz_pass_bitmap.sv
${TPZ_ROOT}/rtl/pass/tpz_pass_render.sv
${TPZ_ROOT}/rtl/pass/tpz_pass_free.sv
${TPZ_ROOT}/rtl/pass/tpz_pass_ctx.sv
${TPZ_ROOT}/rtl/pass/tpz_pass_first.sv
${TPZ_ROOT}/rtl/pass/tpz_pass_seq.sv
${TPZ_ROOT}/dv/unit/pass_seq/tb_pass_seq.sv
