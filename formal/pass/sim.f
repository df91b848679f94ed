${TPZ_ROOT}/formal/pass/tpz_pass_seq_sva.sv
