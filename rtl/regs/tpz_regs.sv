// =============================================================================
// tpz_regs.sv : APB4 registers, pass queue, errors and counters
// =============================================================================
`include "tpz_assert.svh"

module tpz_regs
  import tpz_pkg::*;
  import tpz_regs_desc_pkg::*;
#(
  parameter int unsigned NUM_ERR = 5
) (
  input  logic                              clk_i,
  input  logic                              rst_ni,
  // APB4
  input  logic                              apb_psel_i,
  input  logic                              apb_penable_i,
  input  logic                              apb_pwrite_i,
  input  logic [APB_ADDR_W-1:0]             apb_paddr_i,
  input  logic [31:0]                       apb_pwdata_i,
  input  logic [3:0]                        apb_pstrb_i,
  input  logic [2:0]                        apb_pprot_i,
  output logic                              apb_pready_o,
  output logic [31:0]                       apb_prdata_o,
  output logic                              apb_pslverr_o,
  output logic                              irq_o,
  // Heap
  output heap_cfg_t                         heap_cfg_o,
  output logic                              heap_init_o,
  input  logic                              heap_ready_i,
  input  logic                              heap_faulted_i,
  input  logic [PAGE_W:0]                   heap_free_i,
  input  logic [NUM_CTX-1:0][PAGE_W:0]      ctx_list_pages_i,
  input  logic [NUM_CTX-1:0][PAGE_W:0]      ctx_vertex_pages_i,
  // Contexts
  output ctx_cfg_t [NUM_CTX-1:0]            ctx_cfg_o,
  output logic [NUM_CTX-1:0]                ctx_bound_o,
  output logic [NUM_CTX-1:0][PASS_ID_W-1:0] ctx_pass_o,
  output pass_desc_t [NUM_CTX-1:0]          ctx_desc_o,
  output partition_t [NUM_CTX-1:0]          ctx_part_o,
  input  logic [NUM_CTX-1:0]                ctx_release_i,
  input  logic [NUM_CTX-1:0][3:0]           ctx_state_i,
  input  pass_done_t                        pass_done_i,
  output logic                              epoch_wr_o,
  output logic [CTX_W-1:0]                  epoch_wr_ctx_o,
  output logic [EPOCH_W-1:0]                epoch_wr_data_o,
  input  logic [NUM_CTX-1:0][EPOCH_W-1:0]   epoch_i,
  // Errors and counters
  input  err_report_t [NUM_ERR-1:0]         err_i,
  input  perf_event_t                       perf_i
);

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------
  localparam int unsigned QUEUE_DEPTH = 4;
  localparam int unsigned QUEUE_PTR_W = 2;
  localparam int unsigned QUEUE_CNT_W = 3;
  localparam int unsigned ENTRY_W     = $bits(pass_desc_t) + PASS_ID_W;
  localparam int unsigned FENCE_DEPTH = 16;
  localparam int unsigned FENCE_CNT_W = 5;

  localparam int unsigned IRQ_PASS_DONE   = 0;
  localparam int unsigned IRQ_ERROR       = 1;
  localparam int unsigned IRQ_SUBMIT_FAIL = 2;
  localparam int unsigned IRQ_HEAP_READY  = 3;
  localparam int unsigned IRQ_W           = 4;

  typedef enum logic [1:0] {
    BIND_IDLE,
    BIND_READ,
    BIND_PART,
    BIND_LOAD
  } bind_state_e;

  typedef struct packed {
    logic                 valid;
    err_code_e            code;
    axi_class_e           cls;
    axi_resp_e            resp;
    logic [PASS_ID_W-1:0] pass;
    logic [CTX_W-1:0]     ctx;
    logic [ADDR_W-1:0]    addr;
  } err_capture_t;

  // ---------------------------------------------------------------------------
  // APB access
  // ---------------------------------------------------------------------------
  // The request is registered in the setup phase and every transfer takes one
  // wait state, so no APB input reaches register decode in the same clock.
  logic                    active_q;
  logic                    complete;
  logic                    access;
  logic                    wr_access;
  logic                    rd_capture;
  logic                    done_q;
  logic [APB_ADDR_W-1:0]   req_addr_q;
  logic [31:0]             req_wdata_q;
  logic [3:0]              req_strb_q;
  logic                    req_write_q;
  logic [31:0]             wr_mask;
  logic [31:0]             rd_word;
  logic                    rd_hit;
  logic                    wr_hit;
  logic [31:0]             prdata_q;
  logic                    pslverr_q;

  // PREADY stays low while reset is asserted, so no transfer completes into
  // reset logic.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_addr_q  <= '0;
      req_wdata_q <= '0;
      req_strb_q  <= '0;
      req_write_q <= 1'b0;
      done_q      <= 1'b0;
    end else begin
      if (apb_psel_i && !apb_penable_i) begin
        req_addr_q  <= apb_paddr_i;
        req_wdata_q <= apb_pwdata_i;
        req_strb_q  <= apb_pstrb_i;
        req_write_q <= apb_pwrite_i;
      end
      done_q <= complete;
    end
  end

  // A transfer that has entered its wait state is held by the master until
  // PREADY, so the completing clock is known from done_q alone and no write
  // is decoded from PSEL or PENABLE.
  assign complete   = apb_psel_i && apb_penable_i && !done_q && active_q;
  assign access     = done_q;
  assign wr_access  = access && req_write_q;
  assign rd_capture = apb_psel_i && apb_penable_i && !done_q;

  always_comb begin
    for (int b = 0; b < 4; b++) begin
      wr_mask[8*b+:8] = {8{req_strb_q[b]}};
    end
  end

  assign apb_pready_o  = done_q;
  assign apb_prdata_o  = prdata_q;
  assign apb_pslverr_o = access && pslverr_q;

  // ---------------------------------------------------------------------------
  // Configuration registers
  // ---------------------------------------------------------------------------
  heap_cfg_t                heap_cfg_q;
  ctx_cfg_t [NUM_CTX-1:0]   ctx_cfg_q;
  pass_desc_t               stage_q;
  logic [IRQ_W-1:0]         irq_status_q;
  logic [IRQ_W-1:0]         irq_enable_q;
  logic [IRQ_W-1:0]         irq_set;
  logic                     irq_q;

  function automatic logic [31:0] merge(logic [31:0] old_word, logic [31:0] new_word,
                                        logic [31:0] mask);
    merge = (old_word & ~mask) | (new_word & mask);
  endfunction

  function automatic logic is_ctx_reg(logic [APB_ADDR_W-1:0] addr, logic [CTX_W-1:0] ctx,
                                      logic [APB_ADDR_W-1:0] offset);
    is_ctx_reg = addr == REG_CTX_BASE + APB_ADDR_W'(ctx) * REG_CTX_STRIDE + offset;
  endfunction

  logic [31:0] stage_word;
  logic        stage_hit;

  assign stage_word = desc_read(stage_q, req_addr_q);
  assign stage_hit  = desc_hit(req_addr_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      heap_cfg_q   <= '0;
      ctx_cfg_q    <= '0;
      stage_q      <= '0;
      irq_enable_q <= '0;
    end else if (wr_access) begin
      unique case (req_addr_q)
        REG_IRQ_ENABLE:    irq_enable_q <= IRQ_W'(merge(32'(irq_enable_q), req_wdata_q, wr_mask));
        REG_HEAP_BASE_LO:  heap_cfg_q.heap_base[31:0] <= merge(heap_cfg_q.heap_base[31:0],
                                                               req_wdata_q, wr_mask) & ~32'hFFF;
        REG_HEAP_BASE_HI:  heap_cfg_q.heap_base[ADDR_W-1:32] <=
                             (ADDR_W - 32)'(merge(32'(heap_cfg_q.heap_base[ADDR_W-1:32]),
                                                  req_wdata_q, wr_mask));
        REG_HEAP_PAGES:    heap_cfg_q.heap_pages <= (PAGE_W + 1)'(merge(32'(heap_cfg_q.heap_pages),
                                                                        req_wdata_q, wr_mask));
        REG_STACK_BASE_LO: heap_cfg_q.stack_base[31:0] <= merge(heap_cfg_q.stack_base[31:0],
                                                                req_wdata_q, wr_mask) & ~32'h3F;
        REG_STACK_BASE_HI: heap_cfg_q.stack_base[ADDR_W-1:32] <=
                             (ADDR_W - 32)'(merge(32'(heap_cfg_q.stack_base[ADDR_W-1:32]),
                                                  req_wdata_q, wr_mask));
        REG_LOW_MARK:      heap_cfg_q.low_mark <= (PAGE_W + 1)'(merge(32'(heap_cfg_q.low_mark),
                                                                      req_wdata_q, wr_mask));
        REG_RESUME_MARK:   heap_cfg_q.resume_mark <= (PAGE_W + 1)'(merge(32'(heap_cfg_q.resume_mark),
                                                                         req_wdata_q, wr_mask));
        REG_VERTEX_CAP:    heap_cfg_q.vertex_cap <= 8'(merge(32'(heap_cfg_q.vertex_cap),
                                                             req_wdata_q, wr_mask));
        default: begin
          for (int c = 0; c < NUM_CTX; c++) begin
            if (is_ctx_reg(req_addr_q, CTX_W'(c), CTX_TABLE_LO)) begin
              ctx_cfg_q[c].table_base[31:0] <= merge(ctx_cfg_q[c].table_base[31:0],
                                                     req_wdata_q, wr_mask) & ~32'h3F;
            end
            if (is_ctx_reg(req_addr_q, CTX_W'(c), CTX_TABLE_HI)) begin
              ctx_cfg_q[c].table_base[ADDR_W-1:32] <=
                (ADDR_W - 32)'(merge(32'(ctx_cfg_q[c].table_base[ADDR_W-1:32]), req_wdata_q,
                                     wr_mask));
            end
            if (is_ctx_reg(req_addr_q, CTX_W'(c), CTX_BITMAP_LO)) begin
              ctx_cfg_q[c].bitmap_base[31:0] <= merge(ctx_cfg_q[c].bitmap_base[31:0],
                                                      req_wdata_q, wr_mask) & ~32'h3F;
            end
            if (is_ctx_reg(req_addr_q, CTX_W'(c), CTX_BITMAP_HI)) begin
              ctx_cfg_q[c].bitmap_base[ADDR_W-1:32] <=
                (ADDR_W - 32)'(merge(32'(ctx_cfg_q[c].bitmap_base[ADDR_W-1:32]), req_wdata_q,
                                     wr_mask));
            end
            if (is_ctx_reg(req_addr_q, CTX_W'(c), CTX_LIST_LOG_LO)) begin
              ctx_cfg_q[c].list_log_base[31:0] <= merge(ctx_cfg_q[c].list_log_base[31:0],
                                                        req_wdata_q, wr_mask) & ~32'h3F;
            end
            if (is_ctx_reg(req_addr_q, CTX_W'(c), CTX_LIST_LOG_HI)) begin
              ctx_cfg_q[c].list_log_base[ADDR_W-1:32] <=
                (ADDR_W - 32)'(merge(32'(ctx_cfg_q[c].list_log_base[ADDR_W-1:32]), req_wdata_q,
                                     wr_mask));
            end
            if (is_ctx_reg(req_addr_q, CTX_W'(c), CTX_VERTEX_LOG_LO)) begin
              ctx_cfg_q[c].vertex_log_base[31:0] <= merge(ctx_cfg_q[c].vertex_log_base[31:0],
                                                          req_wdata_q, wr_mask) & ~32'h3F;
            end
            if (is_ctx_reg(req_addr_q, CTX_W'(c), CTX_VERTEX_LOG_HI)) begin
              ctx_cfg_q[c].vertex_log_base[ADDR_W-1:32] <=
                (ADDR_W - 32)'(merge(32'(ctx_cfg_q[c].vertex_log_base[ADDR_W-1:32]),
                                     req_wdata_q, wr_mask));
            end
          end
          if (stage_hit) begin
            stage_q <= desc_write(stage_q, req_addr_q, merge(stage_word, req_wdata_q, wr_mask));
          end
        end
      endcase
    end
  end

  assign heap_cfg_o = heap_cfg_q;
  assign ctx_cfg_o  = ctx_cfg_q;

  // Commands
  logic submit_req;
  logic ctrl_wr;
  logic counters_clear;
  logic heap_init_req;
  logic heap_pages_over;
  logic heap_refused_q;

  assign ctrl_wr        = wr_access && (req_addr_q == REG_CTRL) && req_strb_q[0];
  assign heap_init_req  = ctrl_wr && req_wdata_q[0];
  assign counters_clear = ctrl_wr && req_wdata_q[1];

  // Heap size check
  // An initialization is refused while HEAP_PAGES exceeds 2^PAGE_W, because
  // list chunks hold PAGE_W-bit page numbers. The refusal stays in STATUS
  // until the next initialization starts.
  assign heap_pages_over = heap_cfg_q.heap_pages[PAGE_W] && (|heap_cfg_q.heap_pages[PAGE_W-1:0]);
  assign heap_init_o     = heap_init_req && !heap_pages_over;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      heap_refused_q <= 1'b0;
    end else if (heap_init_req) begin
      heap_refused_q <= heap_pages_over;
    end
  end

  logic epoch_wr_any;

  assign epoch_wr_o = epoch_wr_any;

  always_comb begin
    epoch_wr_any    = 1'b0;
    epoch_wr_ctx_o  = '0;
    epoch_wr_data_o = req_wdata_q;
    for (int c = 0; c < NUM_CTX; c++) begin
      if (wr_access && is_ctx_reg(req_addr_q, CTX_W'(c), CTX_EPOCH) && (&req_strb_q)) begin
        epoch_wr_any   = 1'b1;
        epoch_wr_ctx_o = CTX_W'(c);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Pass queue
  // ---------------------------------------------------------------------------
  logic [QUEUE_PTR_W-1:0] q_wr_ptr_q;
  logic [QUEUE_PTR_W-1:0] q_rd_ptr_q;
  logic [QUEUE_CNT_W-1:0] q_count_q;
  logic [PASS_ID_W-1:0]   next_pass_q;
  logic                   q_push;
  logic                   q_pop;
  logic                   submit_ok;
  logic                   refused_q;
  logic [2:0]             refused_code_q;
  logic [PASS_ID_W-1:0]   last_pass_q;
  logic [ENTRY_W-1:0]     q_rd_data;
  bind_state_e            bind_state_q;
  logic                   bind_start;

  // The legality check of the staged descriptor is registered. A submission
  // always follows the last staging write by at least one APB transfer, so the
  // registered result is current.
  logic stage_legal_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_legal_q <= 1'b0;
    end else begin
      stage_legal_q <= desc_valid(stage_q);
    end
  end

  // Submission, decoded in the wait state
  // The push, the refusal and the interrupt status are decoded one clock
  // before the transfer completes, so the queue pointers and the write pins of
  // the queue RAM load from registers. The queue can only lose an entry in the
  // wait state, and the staged descriptor does not change in it. The RAM write
  // enable has a register of its own, because it drives the write pins of
  // every macro of the queue and would otherwise slow the pointer logic.
  logic                   submit_req_q;
  logic                   ram_wr_q;
  logic [2:0]             submit_code_q;
  logic                   irq_wr_q;
  logic                   submit_wait;
  logic                   full_wait;

  assign submit_wait = complete && req_write_q && (req_addr_q == REG_SUBMIT) && req_strb_q[0] &&
                       req_wdata_q[0];
  assign full_wait   = (q_count_q == QUEUE_CNT_W'(QUEUE_DEPTH)) && !q_pop;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      submit_req_q  <= 1'b0;
      ram_wr_q      <= 1'b0;
      submit_code_q <= '0;
      irq_wr_q      <= 1'b0;
    end else begin
      submit_req_q  <= submit_wait;
      ram_wr_q      <= submit_wait && !full_wait && stage_legal_q;
      submit_code_q <= full_wait ? ERR_SUBMIT_FULL : (!stage_legal_q ? ERR_DESC_INVALID : ERR_NONE);
      irq_wr_q      <= complete && req_write_q && (req_addr_q == REG_IRQ_STATUS) && req_strb_q[0];
    end
  end

  assign submit_req  = submit_req_q;
  assign submit_ok   = submit_req_q && (submit_code_q == ERR_NONE);
  assign q_push      = submit_ok;

  tpz_ram_1r1w #(
    .WIDTH (ENTRY_W),
    .DEPTH (QUEUE_DEPTH)
  ) u_queue (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .rd_en_i   (bind_state_q == BIND_IDLE && bind_start),
    .rd_addr_i (q_rd_ptr_q),
    .rd_data_o (q_rd_data),
    .wr_en_i   (ram_wr_q),
    .wr_addr_i (q_wr_ptr_q),
    .wr_data_i ({next_pass_q, stage_q}),
    .wr_mask_i ({ENTRY_W{1'b1}})
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      q_wr_ptr_q     <= '0;
      q_rd_ptr_q     <= '0;
      q_count_q      <= '0;
      next_pass_q    <= '0;
      refused_q      <= 1'b0;
      refused_code_q <= '0;
      last_pass_q    <= '0;
    end else begin
      if (q_push) begin
        q_wr_ptr_q  <= q_wr_ptr_q + 1'b1;
        next_pass_q <= next_pass_q + 1'b1;
        last_pass_q <= next_pass_q;
      end
      if (q_pop) begin
        q_rd_ptr_q <= q_rd_ptr_q + 1'b1;
      end
      q_count_q <= q_count_q + QUEUE_CNT_W'(q_push) - QUEUE_CNT_W'(q_pop);
      if (submit_req) begin
        refused_q      <= !submit_ok;
        refused_code_q <= submit_code_q;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Binding to contexts, in strict alternation
  // ---------------------------------------------------------------------------
  logic [CTX_W-1:0]                   bind_ctx_q;
  logic [NUM_CTX-1:0]                 bound_q;
  logic [NUM_CTX-1:0][PASS_ID_W-1:0]  ctx_pass_q;
  pass_desc_t                         bind_desc_q;
  logic [PASS_ID_W-1:0]               bind_pass_q;
  partition_t                         bind_part;
  partition_t                         bind_part_q;
  pass_desc_t [NUM_CTX-1:0]           ctx_desc_q;
  partition_t [NUM_CTX-1:0]           ctx_part_q;

  assign bind_start = (q_count_q != '0) && !bound_q[bind_ctx_q];
  assign q_pop      = (bind_state_q == BIND_IDLE) && bind_start;

  // The shape is chosen from the queue's read data in BIND_READ, and the
  // partition of that shape from bind_desc_q in BIND_PART
  pass_desc_t q_rd_desc;

  assign q_rd_desc = pass_desc_t'(q_rd_data[$bits(pass_desc_t)-1:0]);

  tpz_regs_partition u_partition (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .shape_desc_i (q_rd_desc),
    .desc_i       (bind_desc_q),
    .part_o       (bind_part)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bind_state_q <= BIND_IDLE;
      bind_ctx_q   <= '0;
      bound_q      <= '0;
      ctx_pass_q   <= '0;
      bind_desc_q  <= '0;
      bind_pass_q  <= '0;
      bind_part_q  <= '0;
    end else begin
      unique case (bind_state_q)
        BIND_IDLE: begin
          if (bind_start) begin
            bind_state_q <= BIND_READ;
          end
        end
        BIND_READ: begin
          {bind_pass_q, bind_desc_q} <= q_rd_data;
          bind_state_q               <= BIND_PART;
        end
        BIND_PART: begin
          bind_part_q  <= bind_part;
          bind_state_q <= BIND_LOAD;
        end
        BIND_LOAD: begin
          bound_q[bind_ctx_q]    <= 1'b1;
          ctx_pass_q[bind_ctx_q] <= bind_pass_q;
          bind_ctx_q             <= bind_ctx_q + 1'b1;
          bind_state_q           <= BIND_IDLE;
        end
        default: bind_state_q <= BIND_IDLE;
      endcase
      for (int c = 0; c < NUM_CTX; c++) begin
        if (ctx_release_i[c]) begin
          bound_q[c] <= 1'b0;
        end
      end
    end
  end

  // Context descriptors are plain registers, loaded at bind and held while
  // the pass is bound.
  for (genvar c = 0; c < NUM_CTX; c++) begin : g_ctx
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        ctx_desc_q[c] <= '0;
        ctx_part_q[c] <= '0;
      end else if (bind_state_q == BIND_LOAD && bind_ctx_q == CTX_W'(c)) begin
        ctx_desc_q[c] <= bind_desc_q;
        ctx_part_q[c] <= bind_part_q;
      end
    end
  end

  assign ctx_bound_o = bound_q;
  assign ctx_pass_o  = ctx_pass_q;
  assign ctx_desc_o  = ctx_desc_q;
  assign ctx_part_o  = ctx_part_q;

  // ---------------------------------------------------------------------------
  // Completion and error capture
  // ---------------------------------------------------------------------------
  logic [PASS_ID_W-1:0] done_pass_q;
  logic                 done_aborted_q;
  logic [15:0]          done_count_q;
  err_capture_t         err_q;
  logic                 err_clear;
  logic                 err_new;
  err_report_t          err_first;
  logic                 heap_ready_q;

  always_comb begin
    err_new   = 1'b0;
    err_first = '0;
    for (int e = NUM_ERR - 1; e >= 0; e--) begin
      if (err_i[e].valid) begin
        err_new   = 1'b1;
        err_first = err_i[e];
      end
    end
  end

  assign err_clear = irq_wr_q && req_wdata_q[IRQ_ERROR];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_pass_q    <= '0;
      done_aborted_q <= 1'b0;
      done_count_q   <= '0;
      err_q          <= '0;
      heap_ready_q   <= 1'b0;
    end else begin
      heap_ready_q <= heap_ready_i;
      if (pass_done_i.valid) begin
        done_pass_q    <= pass_done_i.pass;
        done_aborted_q <= pass_done_i.aborted;
        done_count_q   <= done_count_q + 1'b1;
      end
      if (err_clear) begin
        err_q.valid <= 1'b0;
      end
      if (err_new && (!err_q.valid || err_clear)) begin
        err_q.valid <= 1'b1;
        err_q.code  <= err_first.code;
        err_q.cls   <= err_first.cls;
        err_q.resp  <= err_first.resp;
        err_q.ctx   <= err_first.ctx;
        err_q.pass  <= ctx_pass_q[err_first.ctx];
        err_q.addr  <= err_first.addr;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Interrupt
  // ---------------------------------------------------------------------------
  always_comb begin
    irq_set                  = '0;
    irq_set[IRQ_PASS_DONE]   = pass_done_i.valid;
    irq_set[IRQ_ERROR]       = err_new;
    irq_set[IRQ_SUBMIT_FAIL] = submit_req && !submit_ok;
    irq_set[IRQ_HEAP_READY]  = heap_ready_i && !heap_ready_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_status_q <= '0;
      irq_q        <= 1'b0;
    end else begin
      if (irq_wr_q) begin
        irq_status_q <= (irq_status_q & ~req_wdata_q[IRQ_W-1:0]) | irq_set;
      end else begin
        irq_status_q <= irq_status_q | irq_set;
      end
      irq_q <= |(irq_status_q & irq_enable_q);
    end
  end

  assign irq_o = irq_q;

  // ---------------------------------------------------------------------------
  // Counters
  // ---------------------------------------------------------------------------
  logic [63:0] cycles_q;
  logic [31:0] triangles_q;
  logic [31:0] tiles_q;
  logic [31:0] quads_q;
  logic [31:0] rt_read_lo_q;
  logic [31:0] rt_read_hi_q;
  logic        rt_read_carry_q;
  logic [31:0] rt_write_lo_q;
  logic [31:0] rt_write_hi_q;
  logic        rt_write_carry_q;
  logic [31:0] flushes_q;
  logic [31:0] depth_rejects_q;

  // The render-target byte counts follow the port handshakes, so they are
  // registered ahead of the adds. A clear also drops the registered count, so
  // the counters still lose exactly the bytes of the clear's clock. Each
  // 64-bit counter adds in two halves, the upper half taking the carry of
  // the lower one a clock later, and a read adds a pending carry back in.
  logic [6:0] rt_read_bytes_q;
  logic [6:0] rt_write_bytes_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rt_read_bytes_q  <= '0;
      rt_write_bytes_q <= '0;
    end else if (counters_clear) begin
      rt_read_bytes_q  <= '0;
      rt_write_bytes_q <= '0;
    end else begin
      rt_read_bytes_q  <= perf_i.rt_read_bytes;
      rt_write_bytes_q <= perf_i.rt_write_bytes;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cycles_q    <= '0;
      triangles_q <= '0;
      tiles_q     <= '0;
      quads_q     <= '0;
      {rt_read_carry_q, rt_read_lo_q}   <= '0;
      rt_read_hi_q                      <= '0;
      {rt_write_carry_q, rt_write_lo_q} <= '0;
      rt_write_hi_q                     <= '0;
      flushes_q   <= '0;
      depth_rejects_q <= '0;
    end else if (counters_clear) begin
      cycles_q    <= '0;
      triangles_q <= '0;
      tiles_q     <= '0;
      quads_q     <= '0;
      {rt_read_carry_q, rt_read_lo_q}   <= '0;
      rt_read_hi_q                      <= '0;
      {rt_write_carry_q, rt_write_lo_q} <= '0;
      rt_write_hi_q                     <= '0;
      flushes_q   <= '0;
      depth_rejects_q <= '0;
    end else begin
      cycles_q    <= cycles_q + 1'b1;
      triangles_q <= triangles_q + 32'(perf_i.triangle);
      tiles_q     <= tiles_q + 32'(perf_i.tile);
      quads_q     <= quads_q + 32'(perf_i.quads);
      {rt_read_carry_q, rt_read_lo_q}   <= 33'(rt_read_lo_q) + 33'(rt_read_bytes_q);
      rt_read_hi_q                      <= rt_read_hi_q + 32'(rt_read_carry_q);
      {rt_write_carry_q, rt_write_lo_q} <= 33'(rt_write_lo_q) + 33'(rt_write_bytes_q);
      rt_write_hi_q                     <= rt_write_hi_q + 32'(rt_write_carry_q);
      flushes_q   <= flushes_q + 32'(perf_i.flush);
      depth_rejects_q <= depth_rejects_q + 32'(perf_i.depth_rejects);
    end
  end

  // Fence log
  logic                   fence_pop;
  logic                   fence_out_valid;
  logic [31:0]            fence_out;
  logic [FENCE_CNT_W-1:0] fence_count;
  logic                   unused_fence_room;

  // The entry is removed in the clock its word is captured. Removing it when
  // the transfer completes, one clock later, lost a fence that arrived in
  // between while the read returned the empty log.
  assign fence_pop = rd_capture && !req_write_q && (req_addr_q == REG_FENCE_LOG)
                  && fence_out_valid;

  tpz_fifo #(
    .WIDTH (32),
    .DEPTH (FENCE_DEPTH)
  ) u_fence_log (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .flush_i     (counters_clear),
    .in_valid_i  (perf_i.fence),
    .in_ready_o  (unused_fence_room),
    .in_data_i   ({perf_i.fence_pass, perf_i.fence_seq}),
    .out_valid_o (fence_out_valid),
    .out_ready_i (fence_pop),
    .out_data_o  (fence_out),
    .count_o     (fence_count)
  );

  // ---------------------------------------------------------------------------
  // Inputs with no use in this block
  logic unused_inputs;

  assign unused_inputs = ^{apb_pprot_i, err_first.valid};

  // Read data and error, captured in the wait state of the access phase
  // ---------------------------------------------------------------------------
  function automatic logic [15:0] sat16(logic [PAGE_W:0] value);
    sat16 = (value > (PAGE_W + 1)'(16'hFFFF)) ? 16'hFFFF : 16'(value);
  endfunction

  always_comb begin
    rd_word = '0;
    rd_hit  = 1'b1;
    unique case (req_addr_q)
      REG_ID:            rd_word = TPZ_ID_VALUE;
      REG_BUILD:         rd_word = {16'd0, 4'(QUADS_PER_CLK), 4'(MAX_SAMPLES_LOG),
                                    4'(MAX_TARGETS), 3'd0, WIDE};
      REG_CTRL:          rd_word = '0;
      REG_STATUS:        rd_word = {23'd0, heap_refused_q, (q_count_q == '0) && (bound_q == '0),
                                    bound_q, heap_faulted_i, heap_ready_i, q_count_q};
      REG_IRQ_STATUS:    rd_word = 32'(irq_status_q);
      REG_IRQ_ENABLE:    rd_word = 32'(irq_enable_q);
      REG_SUBMIT:        rd_word = '0;
      REG_SUBMIT_STATUS: rd_word = {8'd0, next_pass_q, 4'd0, refused_code_q, refused_q,
                                    last_pass_q};
      REG_ERR_INFO:      rd_word = {7'd0, err_q.ctx, err_q.pass, 7'd0, err_q.resp, err_q.cls,
                                    err_q.code, err_q.valid};
      REG_ERR_ADDR_LO:   rd_word = err_q.addr[31:0];
      REG_ERR_ADDR_HI:   rd_word = 32'(err_q.addr[ADDR_W-1:32]);
      REG_DONE_PASS:     rd_word = {done_count_q, 7'd0, done_aborted_q, done_pass_q};
      REG_HEAP_BASE_LO:  rd_word = heap_cfg_q.heap_base[31:0];
      REG_HEAP_BASE_HI:  rd_word = 32'(heap_cfg_q.heap_base[ADDR_W-1:32]);
      REG_HEAP_PAGES:    rd_word = 32'(heap_cfg_q.heap_pages);
      REG_STACK_BASE_LO: rd_word = heap_cfg_q.stack_base[31:0];
      REG_STACK_BASE_HI: rd_word = 32'(heap_cfg_q.stack_base[ADDR_W-1:32]);
      REG_LOW_MARK:      rd_word = 32'(heap_cfg_q.low_mark);
      REG_RESUME_MARK:   rd_word = 32'(heap_cfg_q.resume_mark);
      REG_VERTEX_CAP:    rd_word = 32'(heap_cfg_q.vertex_cap);
      REG_HEAP_FREE:     rd_word = 32'(heap_free_i);
      REG_CTX0_PAGES:    rd_word = {sat16(ctx_vertex_pages_i[0]), sat16(ctx_list_pages_i[0])};
      REG_CTX1_PAGES:    rd_word = {sat16(ctx_vertex_pages_i[1]), sat16(ctx_list_pages_i[1])};
      REG_CYCLES_LO:     rd_word = cycles_q[31:0];
      REG_CYCLES_HI:     rd_word = cycles_q[63:32];
      REG_TRIANGLES:     rd_word = triangles_q;
      REG_TILES:         rd_word = tiles_q;
      REG_QUADS:         rd_word = quads_q;
      REG_RT_RD_LO:      rd_word = rt_read_lo_q;
      REG_RT_RD_HI:      rd_word = rt_read_hi_q + 32'(rt_read_carry_q);
      REG_RT_WR_LO:      rd_word = rt_write_lo_q;
      REG_RT_WR_HI:      rd_word = rt_write_hi_q + 32'(rt_write_carry_q);
      REG_FLUSHES:       rd_word = flushes_q;
      REG_FENCE_LOG:     rd_word = fence_out_valid ? fence_out : '0;
      REG_FENCE_COUNT:   rd_word = 32'(fence_count);
      REG_DEPTH_REJECTS: rd_word = depth_rejects_q;
      default: begin
        rd_hit = stage_hit;
        rd_word = stage_word;
        for (int c = 0; c < NUM_CTX; c++) begin
          if (is_ctx_reg(req_addr_q, CTX_W'(c), CTX_TABLE_LO)) begin
            rd_hit  = 1'b1;
            rd_word = ctx_cfg_q[c].table_base[31:0];
          end
          if (is_ctx_reg(req_addr_q, CTX_W'(c), CTX_TABLE_HI)) begin
            rd_hit  = 1'b1;
            rd_word = 32'(ctx_cfg_q[c].table_base[ADDR_W-1:32]);
          end
          if (is_ctx_reg(req_addr_q, CTX_W'(c), CTX_BITMAP_LO)) begin
            rd_hit  = 1'b1;
            rd_word = ctx_cfg_q[c].bitmap_base[31:0];
          end
          if (is_ctx_reg(req_addr_q, CTX_W'(c), CTX_BITMAP_HI)) begin
            rd_hit  = 1'b1;
            rd_word = 32'(ctx_cfg_q[c].bitmap_base[ADDR_W-1:32]);
          end
          if (is_ctx_reg(req_addr_q, CTX_W'(c), CTX_LIST_LOG_LO)) begin
            rd_hit  = 1'b1;
            rd_word = ctx_cfg_q[c].list_log_base[31:0];
          end
          if (is_ctx_reg(req_addr_q, CTX_W'(c), CTX_LIST_LOG_HI)) begin
            rd_hit  = 1'b1;
            rd_word = 32'(ctx_cfg_q[c].list_log_base[ADDR_W-1:32]);
          end
          if (is_ctx_reg(req_addr_q, CTX_W'(c), CTX_VERTEX_LOG_LO)) begin
            rd_hit  = 1'b1;
            rd_word = ctx_cfg_q[c].vertex_log_base[31:0];
          end
          if (is_ctx_reg(req_addr_q, CTX_W'(c), CTX_VERTEX_LOG_HI)) begin
            rd_hit  = 1'b1;
            rd_word = 32'(ctx_cfg_q[c].vertex_log_base[ADDR_W-1:32]);
          end
          if (is_ctx_reg(req_addr_q, CTX_W'(c), CTX_EPOCH)) begin
            rd_hit  = 1'b1;
            rd_word = epoch_i[c];
          end
          if (is_ctx_reg(req_addr_q, CTX_W'(c), CTX_STATE)) begin
            rd_hit  = 1'b1;
            rd_word = {15'd0, bound_q[c], ctx_pass_q[c], 4'd0, ctx_state_i[c]};
          end
        end
      end
    endcase
  end

  // Writable offsets; everything else answers SLVERR on a write
  always_comb begin
    unique case (req_addr_q)
      REG_CTRL, REG_IRQ_STATUS, REG_IRQ_ENABLE, REG_SUBMIT,
      REG_HEAP_BASE_LO, REG_HEAP_BASE_HI, REG_HEAP_PAGES, REG_STACK_BASE_LO,
      REG_STACK_BASE_HI, REG_LOW_MARK, REG_RESUME_MARK, REG_VERTEX_CAP: wr_hit = 1'b1;
      default: begin
        wr_hit = stage_hit;
        for (int c = 0; c < NUM_CTX; c++) begin
          for (int r = 0; r <= int'(CTX_EPOCH); r += 4) begin
            if (is_ctx_reg(req_addr_q, CTX_W'(c), APB_ADDR_W'(r))) begin
              wr_hit = 1'b1;
            end
          end
        end
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prdata_q  <= '0;
      pslverr_q <= 1'b0;
    end else if (rd_capture) begin
      prdata_q  <= req_write_q ? '0 : rd_word;
      pslverr_q <= req_write_q ? !wr_hit : !rd_hit;
    end
  end

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  `TPZ_ASSERT(a_apb_penable_after_setup, apb_penable_i && apb_psel_i |-> $past(apb_psel_i))
  `TPZ_ASSERT(a_apb_held_to_ready, done_q |-> apb_psel_i && apb_penable_i)
  `TPZ_ASSERT(a_submit_decode, submit_req_q == (wr_access && (req_addr_q == REG_SUBMIT) &&
                                                req_strb_q[0] && req_wdata_q[0]))
  `TPZ_ASSERT(a_ram_write_push, ram_wr_q == q_push)
  `TPZ_ASSERT(a_push_decode, q_push == (submit_req_q && stage_legal_q &&
                                        (q_count_q != QUEUE_CNT_W'(QUEUE_DEPTH))))
  `TPZ_ASSERT(a_irq_write_decode, irq_wr_q == (wr_access && (req_addr_q == REG_IRQ_STATUS) &&
                                               req_strb_q[0]))
  `TPZ_ASSERT(a_heap_init_in_range, heap_init_o |->
              heap_cfg_q.heap_pages <= (PAGE_W + 1)'(1 << PAGE_W))
  `TPZ_ASSERT(a_queue_count_range, q_count_q <= QUEUE_CNT_W'(QUEUE_DEPTH))
  `TPZ_ASSERT(a_bind_only_free, bind_state_q == BIND_LOAD |-> !bound_q[bind_ctx_q])
  `TPZ_ASSERT(a_bind_shape_desc, bind_state_q == BIND_PART |-> $past(q_rd_desc) == bind_desc_q)
  `TPZ_ASSERT(a_release_only_bound, |(ctx_release_i & ~bound_q) == 1'b0)
  `TPZ_ASSERT(a_part_fits, bind_state_q == BIND_LOAD |->
              32'(bind_part_q.slot_slices) <= SLICES_PER_BANK)
  `TPZ_ASSERT_KNOWN(a_irq_known, irq_o)
  `TPZ_ASSERT(a_fence_pop_returned, fence_pop |=> apb_pready_o && (apb_prdata_o == $past(fence_out)))
  `TPZ_ASSERT_KNOWN(a_prdata_known, apb_prdata_o, access && !req_write_q)

endmodule
