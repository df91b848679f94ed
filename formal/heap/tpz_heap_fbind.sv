// =============================================================================
// tpz_heap_fbind.sv : heap ownership properties bound for simulation
// =============================================================================
bind tpz_heap tpz_heap_fprops #(
    .PAGES(1024)
) u_fprops (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .init_i      (init_i),
    .clear_i     (clear),
    .running_i   (running),
    .grant_i     (pop_fire),
    .grant_page_i(stack_pop_page),
    .grant_log_i (append_log),
    .push_i      (push_fire),
    .push_page_i (push_page),
    .push_log_i  (push_log),
    .free_count_i(free_count),
    .heap_pages_i(heap_cfg_i.heap_pages),
    .abort_i     (ctx_abort_i),
    .free_take_i (free_valid_i && free_ready_o),
    .free_req_i  (free_i),
    .free_done_i (free_done_o)
);
