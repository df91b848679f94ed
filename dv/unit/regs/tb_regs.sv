// =============================================================================
// tb_regs.sv : register map, pass queue, errors and counters test
// =============================================================================
`timescale 1ns / 1ps

module tb_regs;

  import tpz_pkg::*;
  import tb_partition_model_pkg::*;

  localparam int unsigned NUM_ERR      = 5;
  localparam int unsigned QUEUE_DEPTH  = 4;
  localparam int unsigned FENCE_DEPTH  = 16;
  localparam int unsigned SETTLE       = 12;
  localparam int unsigned GAP_MAX      = 3;
  localparam int unsigned REPORT_LIMIT = 40;
  localparam longint      WATCHDOG     = 400000;
  localparam logic [31:0] BASE_LO_MASK = 32'hFFFF_FFC0;

  typedef enum int {
    ACC_RO,
    ACC_WO,
    ACC_RW,
    ACC_W1C
  } access_e;

  typedef struct {
    logic [APB_ADDR_W-1:0] addr;
    access_e               access;
    logic [31:0]           mask;     // bits compared on read-back
    logic [31:0]           zero;     // bits that must read zero
    logic [31:0]           junk;     // bits a descriptor write may fill at random
  } reg_t;

  typedef struct {
    logic [PASS_ID_W-1:0] id;
    pass_desc_t           desc;
  } pass_t;

  logic                  clk;
  logic                  rst_n;

  logic                  psel;
  logic                  penable;
  logic                  pwrite;
  logic [APB_ADDR_W-1:0] paddr;
  logic [31:0]           pwdata;
  logic [3:0]            pstrb;
  logic [2:0]            pprot;
  logic                  pready;
  logic [31:0]           prdata;
  logic                  pslverr;
  logic                  irq;

  heap_cfg_t                         heap_cfg;
  logic                              heap_init;
  logic                              heap_ready;
  logic                              heap_faulted;
  logic [PAGE_W:0]                   heap_free;
  logic [NUM_CTX-1:0][PAGE_W:0]      ctx_list_pages;
  logic [NUM_CTX-1:0][PAGE_W:0]      ctx_vertex_pages;
  ctx_cfg_t [NUM_CTX-1:0]            ctx_cfg;
  logic [NUM_CTX-1:0]                ctx_bound;
  logic [NUM_CTX-1:0][PASS_ID_W-1:0] ctx_pass;
  pass_desc_t [NUM_CTX-1:0]          ctx_desc;
  partition_t [NUM_CTX-1:0]          ctx_part;
  logic [NUM_CTX-1:0]                ctx_release;
  logic [NUM_CTX-1:0][3:0]           ctx_state;
  pass_done_t                        pass_done;
  logic                              epoch_wr;
  logic [CTX_W-1:0]                  epoch_wr_ctx;
  logic [EPOCH_W-1:0]                epoch_wr_data;
  logic [NUM_CTX-1:0][EPOCH_W-1:0]   epoch;
  err_report_t [NUM_ERR-1:0]         err;
  perf_event_t                       perf;

  // ---------------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------------
  tpz_regs #(
    .NUM_ERR (NUM_ERR)
  ) u_dut (
    .clk_i              (clk),
    .rst_ni             (rst_n),
    .apb_psel_i         (psel),
    .apb_penable_i      (penable),
    .apb_pwrite_i       (pwrite),
    .apb_paddr_i        (paddr),
    .apb_pwdata_i       (pwdata),
    .apb_pstrb_i        (pstrb),
    .apb_pprot_i        (pprot),
    .apb_pready_o       (pready),
    .apb_prdata_o       (prdata),
    .apb_pslverr_o      (pslverr),
    .irq_o              (irq),
    .heap_cfg_o         (heap_cfg),
    .heap_init_o        (heap_init),
    .heap_ready_i       (heap_ready),
    .heap_faulted_i     (heap_faulted),
    .heap_free_i        (heap_free),
    .ctx_list_pages_i   (ctx_list_pages),
    .ctx_vertex_pages_i (ctx_vertex_pages),
    .ctx_cfg_o          (ctx_cfg),
    .ctx_bound_o        (ctx_bound),
    .ctx_pass_o         (ctx_pass),
    .ctx_desc_o         (ctx_desc),
    .ctx_part_o         (ctx_part),
    .ctx_release_i      (ctx_release),
    .ctx_state_i        (ctx_state),
    .pass_done_i        (pass_done),
    .epoch_wr_o         (epoch_wr),
    .epoch_wr_ctx_o     (epoch_wr_ctx),
    .epoch_wr_data_o    (epoch_wr_data),
    .epoch_i            (epoch),
    .err_i              (err),
    .perf_i             (perf)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // ---------------------------------------------------------------------------
  // Bookkeeping
  // ---------------------------------------------------------------------------
  longint cycle;
  longint passed;
  longint failed;
  string  section;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $error("tb_regs: watchdog expired after %0d cycles in %s", cycle, section);
      $display("tb_regs: %0d passed, %0d failed", passed, failed + 1);
      $finish;
    end
  end

  // Failures are printed and counted, and $error is called once at the end,
  // because Verilator stops at the first $error.
  function automatic void fail(string message);
    failed++;
    if (failed <= REPORT_LIMIT) $display("tb_regs: FAIL [%0d] %s: %s", cycle, section, message);
  endfunction

  function automatic void check(bit ok, string message);
    if (ok) passed++;
    else fail(message);
  endfunction

  // ---------------------------------------------------------------------------
  // Register map
  // ---------------------------------------------------------------------------
  reg_t    regs[$];
  access_e access_of[logic [APB_ADDR_W-1:0]];
  int      reg_index[logic [APB_ADDR_W-1:0]];

  function automatic void add_reg(logic [APB_ADDR_W-1:0] addr, access_e access,
                                  logic [31:0] mask = 32'hFFFF_FFFF, logic [31:0] zero = 32'h0,
                                  bit aligned = 1'b0);
    reg_t r;
    r.addr   = addr;
    r.access = access;
    r.mask   = mask;
    r.zero   = zero;
    r.junk   = aligned ? 32'h0 : ~mask;
    reg_index[addr] = regs.size();
    access_of[addr] = access;
    regs.push_back(r);
  endfunction

  function automatic void build_map();
    logic [APB_ADDR_W-1:0] base;

    add_reg(REG_ID, ACC_RO);
    add_reg(REG_BUILD, ACC_RO);
    add_reg(REG_CTRL, ACC_WO);
    add_reg(REG_STATUS, ACC_RO);
    add_reg(REG_IRQ_STATUS, ACC_W1C);
    add_reg(REG_IRQ_ENABLE, ACC_RW, 32'h0000_000F);
    add_reg(REG_SUBMIT, ACC_WO);
    add_reg(REG_SUBMIT_STATUS, ACC_RO);
    add_reg(REG_ERR_INFO, ACC_RO);
    add_reg(REG_ERR_ADDR_LO, ACC_RO);
    add_reg(REG_ERR_ADDR_HI, ACC_RO);
    add_reg(REG_DONE_PASS, ACC_RO);

    add_reg(REG_HEAP_BASE_LO, ACC_RW, 32'hFFFF_F000, 32'h0000_0FFF, 1'b1);
    add_reg(REG_HEAP_BASE_HI, ACC_RW, 32'h0000_00FF);
    add_reg(REG_HEAP_PAGES, ACC_RW, 32'h001F_FFFF);
    add_reg(REG_STACK_BASE_LO, ACC_RW, BASE_LO_MASK, 32'h0, 1'b1);
    add_reg(REG_STACK_BASE_HI, ACC_RW, 32'h0000_00FF);
    add_reg(REG_LOW_MARK, ACC_RW, 32'h001F_FFFF);
    add_reg(REG_RESUME_MARK, ACC_RW, 32'h001F_FFFF);
    add_reg(REG_VERTEX_CAP, ACC_RW, 32'h0000_00FF);
    add_reg(REG_HEAP_FREE, ACC_RO);
    add_reg(REG_CTX0_PAGES, ACC_RO);
    add_reg(REG_CTX1_PAGES, ACC_RO);

    for (int c = 0; c < NUM_CTX; c++) begin
      base = REG_CTX_BASE + REG_CTX_STRIDE * c;
      add_reg(base + CTX_TABLE_LO, ACC_RW, BASE_LO_MASK, 32'h0, 1'b1);
      add_reg(base + CTX_TABLE_HI, ACC_RW, 32'h0000_00FF);
      add_reg(base + CTX_BITMAP_LO, ACC_RW, BASE_LO_MASK, 32'h0, 1'b1);
      add_reg(base + CTX_BITMAP_HI, ACC_RW, 32'h0000_00FF);
      add_reg(base + CTX_LIST_LOG_LO, ACC_RW, BASE_LO_MASK, 32'h0, 1'b1);
      add_reg(base + CTX_LIST_LOG_HI, ACC_RW, 32'h0000_00FF);
      add_reg(base + CTX_VERTEX_LOG_LO, ACC_RW, BASE_LO_MASK, 32'h0, 1'b1);
      add_reg(base + CTX_VERTEX_LOG_HI, ACC_RW, 32'h0000_00FF);
      add_reg(base + CTX_EPOCH, ACC_RW);
      add_reg(base + CTX_STATE, ACC_RO);
    end

    for (logic [APB_ADDR_W-1:0] a = REG_CYCLES_LO; a <= REG_DEPTH_REJECTS; a += 4)
      add_reg(a, ACC_RO);

    add_reg(DESC_FRAME, ACC_RW, 32'h7FFF_7FFF);
    add_reg(DESC_MODE, ACC_RW, 32'h0000_0FF3);
    add_reg(DESC_SCISSOR_X, ACC_RW, 32'h7FFF_7FFF);
    add_reg(DESC_SCISSOR_Y, ACC_RW, 32'h7FFF_7FFF);
    add_reg(DESC_SAMPLE_POS_LO, ACC_RW);
    add_reg(DESC_SAMPLE_POS_HI, ACC_RW);
    for (int i = 0; i < 4; i++) add_reg(DESC_BLEND_CONST + 4 * i, ACC_RW);
    add_reg(DESC_DS_BASE_LO, ACC_RW, BASE_LO_MASK, 32'h0, 1'b1);
    add_reg(DESC_DS_BASE_HI, ACC_RW, 32'h0000_00FF);
    add_reg(DESC_DS_PITCH, ACC_RW, 32'h00FF_FFFF);
    add_reg(DESC_DS_FORMAT, ACC_RW, 32'h0000_0FF7);
    add_reg(DESC_DS_CLEAR, ACC_RW);
    add_reg(DESC_DS_CONTROL, ACC_RW, 32'h0000_7FFF);
    add_reg(DESC_STENCIL_FRONT, ACC_RW, 32'h0000_7777);
    add_reg(DESC_STENCIL_FRONT_MASK, ACC_RW, 32'h00FF_FFFF);
    add_reg(DESC_STENCIL_BACK, ACC_RW, 32'h0000_7777);
    add_reg(DESC_STENCIL_BACK_MASK, ACC_RW, 32'h00FF_FFFF);
    for (int t = 0; t < MAX_TARGETS; t++) begin
      base = DESC_RT_BASE + DESC_RT_STRIDE * t;
      add_reg(base + RT_BASE_LO, ACC_RW, BASE_LO_MASK, 32'h0, 1'b1);
      add_reg(base + RT_BASE_HI, ACC_RW, 32'h0000_00FF);
      add_reg(base + RT_PITCH, ACC_RW, 32'h00FF_FFFF);
      add_reg(base + RT_FORMAT, ACC_RW, 32'h0001_F337);
      add_reg(base + RT_BLEND, ACC_RW, 32'h0077_FFFF);
      add_reg(base + RT_CLEAR_LO, ACC_RW);
      add_reg(base + RT_CLEAR_HI, ACC_RW);
      add_reg(base + RT_RESOLVE_LO, ACC_RW, BASE_LO_MASK, 32'h0, 1'b1);
      add_reg(base + RT_RESOLVE_HI, ACC_RW, 32'h0000_00FF);
      add_reg(base + RT_RESOLVE_PITCH, ACC_RW, 32'h00FF_FFFF);
    end
  endfunction

  function automatic bit is_epoch(logic [APB_ADDR_W-1:0] addr);
    return addr == REG_CTX_BASE + CTX_EPOCH || addr == REG_CTX_BASE + REG_CTX_STRIDE + CTX_EPOCH;
  endfunction

  // ---------------------------------------------------------------------------
  // Model
  // ---------------------------------------------------------------------------
  logic [31:0]          rw_word     [logic [APB_ADDR_W-1:0]];
  logic [3:0]           irq_status_m;
  pass_t                queue_m     [$];
  bit                   bound_m     [NUM_CTX];
  pass_t                ctx_m       [NUM_CTX];
  int unsigned          next_ctx_m;
  logic [PASS_ID_W-1:0] next_id_m;
  logic [PASS_ID_W-1:0] last_id_m;
  bit                   refused_m;
  logic [2:0]           code_m;
  bit                   heap_refused_m;
  bit                   err_valid_m;
  bit                   err_pass_known_m;
  logic [31:0]          err_info_m;
  logic [ADDR_W-1:0]    err_addr_m;
  logic [PASS_ID_W-1:0] done_pass_m;
  bit                   done_aborted_m;
  logic [15:0]          done_count_m;
  logic [31:0]          triangles_m;
  logic [31:0]          tiles_m;
  logic [31:0]          quads_m;
  logic [63:0]          rt_read_m;
  logic [63:0]          rt_write_m;
  logic [31:0]          flushes_m;
  logic [31:0]          depth_rejects_m;
  logic [31:0]          fence_log_m [$];
  int unsigned          heap_init_expected;
  logic [CTX_W+EPOCH_W-1:0] epoch_expected[$];

  // Monitors
  int unsigned              heap_init_seen;
  logic [CTX_W+EPOCH_W-1:0] epoch_seen[$];

  always @(posedge clk) begin
    if (rst_n && heap_init === 1'b1) heap_init_seen++;
    if (rst_n && epoch_wr === 1'b1) epoch_seen.push_back({epoch_wr_ctx, epoch_wr_data});
  end

  function automatic void reset_model();
    rw_word.delete();
    foreach (regs[i]) if (regs[i].access == ACC_RW) rw_word[regs[i].addr] = 32'h0;
    irq_status_m     = '0;
    bound_m          = '{default: 1'b0};
    next_ctx_m       = 0;
    next_id_m        = '0;
    last_id_m        = '0;
    refused_m        = 1'b0;
    code_m           = '0;
    heap_refused_m   = 1'b0;
    err_valid_m      = 1'b0;
    err_pass_known_m = 1'b0;
    err_info_m       = '0;
    err_addr_m       = '0;
    done_pass_m      = '0;
    done_aborted_m   = 1'b0;
    done_count_m     = '0;
    queue_m.delete();
    clear_counters_model();
    heap_init_expected = heap_init_seen;
    epoch_expected.delete();
    epoch_seen.delete();
  endfunction

  function automatic void clear_counters_model();
    triangles_m  = '0;
    tiles_m      = '0;
    quads_m      = '0;
    rt_read_m    = '0;
    rt_write_m   = '0;
    flushes_m    = '0;
    depth_rejects_m = '0;
    fence_log_m.delete();
  endfunction

  // Strict alternation: the head of the queue waits for the next context
  function automatic void model_bind();
    while (queue_m.size() != 0 && !bound_m[next_ctx_m]) begin
      bound_m[next_ctx_m] = 1'b1;
      ctx_m[next_ctx_m]   = queue_m.pop_front();
      next_ctx_m          = 1 - next_ctx_m;
    end
  endfunction

  function automatic logic [15:0] saturate16(logic [PAGE_W:0] value);
    return value > 'hFFFF ? 16'hFFFF : value[15:0];
  endfunction

  function automatic logic [3:0] irq_enable_m();
    return rw_word[REG_IRQ_ENABLE][3:0];
  endfunction

  function automatic bit model_idle();
    return queue_m.size() == 0 && !bound_m[0] && !bound_m[1];
  endfunction

  // Expected value and compared bits of a register read
  function automatic void expected_read(logic [APB_ADDR_W-1:0] addr, output logic [31:0] value,
                                        output logic [31:0] mask);
    reg_t r = regs[reg_index[addr]];
    value = '0;
    mask  = r.mask | r.zero;
    case (r.access)
      ACC_RW: begin
        value = rw_word[addr] & r.mask;
        for (int c = 0; c < NUM_CTX; c++)
          if (addr == REG_CTX_BASE + REG_CTX_STRIDE * c + CTX_EPOCH) value = epoch[c];
      end
      ACC_W1C: begin
        value = 32'(irq_status_m);
        mask  = 32'hF;
      end
      ACC_WO: mask = '0;
      default: begin
        case (addr)
          REG_ID:    value = TPZ_ID_VALUE;
          REG_BUILD: begin
            value = {16'h0, 4'(QUADS_PER_CLK), 4'(MAX_SAMPLES_LOG), 4'(MAX_TARGETS), 3'h0, WIDE};
            mask  = 32'h0000_FFF1;
          end
          REG_STATUS: begin
            value = {23'h0, heap_refused_m, model_idle(), bound_m[1], bound_m[0], heap_faulted,
                     heap_ready, 3'(queue_m.size())};
            mask  = 32'h0000_01FF;
          end
          REG_SUBMIT_STATUS: begin
            value = {8'h0, next_id_m, 4'h0, code_m, refused_m, last_id_m};
            mask  = refused_m ? 32'h00FF_0FFF : 32'h00FF_01FF;
          end
          REG_ERR_INFO: begin
            value = err_info_m;
            mask  = !err_valid_m ? 32'h0000_0001 :
                    err_pass_known_m ? 32'h01FF_01FF : 32'h0100_01FF;
          end
          REG_ERR_ADDR_LO: begin
            value = err_addr_m[31:0];
            mask  = err_valid_m ? 32'hFFFF_FFFF : 32'h0;
          end
          REG_ERR_ADDR_HI: begin
            value = 32'(err_addr_m[39:32]);
            mask  = err_valid_m ? 32'h0000_00FF : 32'h0;
          end
          REG_DONE_PASS: begin
            value = {done_count_m, 7'h0, done_aborted_m, done_pass_m};
            mask  = 32'hFFFF_01FF;
          end
          REG_HEAP_FREE: begin
            value = 32'(heap_free);
            mask  = 32'h001F_FFFF;
          end
          REG_CTX0_PAGES, REG_CTX1_PAGES: begin
            int c = addr == REG_CTX0_PAGES ? 0 : 1;
            value = {saturate16(ctx_vertex_pages[c]), saturate16(ctx_list_pages[c])};
          end
          REG_CTX_BASE + CTX_STATE, REG_CTX_BASE + REG_CTX_STRIDE + CTX_STATE: begin
            int c = addr == REG_CTX_BASE + CTX_STATE ? 0 : 1;
            value = {15'h0, bound_m[c], bound_m[c] ? ctx_m[c].id : 8'h0, 4'h0, ctx_state[c]};
            mask  = bound_m[c] ? 32'h0001_FF0F : 32'h0001_000F;
          end
          REG_CYCLES_LO, REG_CYCLES_HI: mask = '0;
          REG_TRIANGLES:   value = triangles_m;
          REG_TILES:       value = tiles_m;
          REG_QUADS:       value = quads_m;
          REG_RT_RD_LO:    value = rt_read_m[31:0];
          REG_RT_RD_HI:    value = rt_read_m[63:32];
          REG_RT_WR_LO:    value = rt_write_m[31:0];
          REG_RT_WR_HI:    value = rt_write_m[63:32];
          REG_FLUSHES:     value = flushes_m;
          REG_DEPTH_REJECTS: value = depth_rejects_m;
          REG_FENCE_LOG:   mask = '0;
          REG_FENCE_COUNT: begin
            value = 32'(fence_log_m.size());
            mask  = 32'h0000_001F;
          end
          default: mask = '0;
        endcase
      end
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // APB
  // ---------------------------------------------------------------------------
  // One driver process owns the bus and the reset, and checks reads against
  // the model, so the large compare is built once. Tasks post a request and
  // wait for it. Inputs change on the falling edge. The completing clock is
  // recognised before its rising edge, so an event can be placed in that same
  // clock. The select is dropped just after the completing edge, and a setup
  // phase on the next falling edge still makes the pair back to back.
  typedef enum int {
    BUS_ACCESS,
    BUS_RESET_IN_ACCESS,
    BUS_LEAVE_RESET
  } bus_op_e;

  bus_op_e               bus_op;
  bit                    bus_write;
  logic [APB_ADDR_W-1:0] bus_addr;
  logic [31:0]           bus_wdata;
  logic [3:0]            bus_strb;
  bit                    bus_check;
  string                 bus_what;
  logic [31:0]           bus_rdata;
  bit                    bus_slverr;
  int unsigned           bus_request = 0;
  int unsigned           bus_done = 0;

  bit hook_armed;
  bit hook_fired;
  int hook_delay;

  task automatic bus_post(bus_op_e op);
    bus_op = op;
    bus_request++;
    wait (bus_done == bus_request);
  endtask

  task automatic apb(input bit write, input logic [APB_ADDR_W-1:0] addr, input logic [31:0] wdata,
                     input logic [3:0] strb, output logic [31:0] rdata, output bit slverr,
                     input bit check_read = 1'b0, input string what = "");
    bus_write = write;
    bus_addr  = addr;
    bus_wdata = wdata;
    bus_strb  = strb;
    bus_check = check_read;
    bus_what  = what;
    bus_post(BUS_ACCESS);
    rdata  = bus_rdata;
    slverr = bus_slverr;
  endtask

  task automatic wait_ready();
    forever begin
      #1;
      if (pready === 1'b1) break;
      @(negedge clk);
    end
  endtask

  task automatic drive_access();
    logic [31:0] value;
    logic [31:0] mask;
    int unsigned gap = $urandom_range(0, GAP_MAX);

    repeat (gap + 1) @(negedge clk);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = bus_write;
    paddr   = bus_addr;
    pwdata  = bus_write ? bus_wdata : 32'($urandom());
    pstrb   = bus_write ? bus_strb : 4'h0;
    pprot   = 3'($urandom());
    @(negedge clk);
    penable = 1'b1;
    wait_ready();
    bus_rdata  = prdata;
    bus_slverr = pslverr === 1'b1;
    if (hook_armed && hook_delay == 0) fire_hook();
    @(posedge clk);
    #1;
    psel    = 1'b0;
    penable = 1'b0;
    if (hook_armed) begin
      repeat (hook_delay) @(negedge clk);
      fire_hook();
      @(posedge clk);
    end
    if (hook_fired) begin
      @(negedge clk);
      clear_pulses();
      hook_fired = 1'b0;
    end

    if (bus_check) begin
      expected_read(bus_addr, value, mask);
      check(((bus_rdata ^ value) & mask) == 0 && !$isunknown(bus_rdata & mask),
            $sformatf("%s read %03h gave %08h, expected %08h under mask %08h", bus_what, bus_addr,
                      bus_rdata, value, mask));
    end
  endtask

  // Reset asserted in the access phase of a write and held for two clocks
  // before the transfer is dropped
  task automatic drive_reset_in_access();
    @(negedge clk);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = 1'b1;
    paddr   = bus_addr;
    pwdata  = bus_wdata;
    pstrb   = 4'hF;
    @(negedge clk);
    penable = 1'b1;
    #2;
    rst_n = 1'b0;
    repeat (2) @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
    repeat (2) @(negedge clk);
  endtask

  // Reset is released on a falling edge together with the setup phase of a
  // read of ID, so the first clock out of reset carries an access.
  task automatic drive_leave_reset();
    @(negedge clk);
    rst_n   = 1'b1;
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = 1'b0;
    paddr   = REG_ID;
    pstrb   = 4'h0;
    @(negedge clk);
    penable = 1'b1;
    wait_ready();
    bus_rdata  = prdata;
    bus_slverr = pslverr === 1'b1;
    @(posedge clk);
    #1;
    psel    = 1'b0;
    penable = 1'b0;
  endtask

  // Reset starts high and falls at time 1, so the design sees an edge on its
  // asynchronous reset whatever its initial state
  initial begin : driver
    rst_n   = 1'b1;
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
    paddr   = '0;
    pwdata  = '0;
    pstrb   = '0;
    pprot   = '0;
    #1 rst_n = 1'b0;
    forever begin
      wait (bus_request != bus_done);
      case (bus_op)
        BUS_ACCESS:          drive_access();
        BUS_RESET_IN_ACCESS: drive_reset_in_access();
        default:             drive_leave_reset();
      endcase
      bus_done = bus_request;
    end
  end

  task automatic write_reg(logic [APB_ADDR_W-1:0] addr, logic [31:0] data,
                           logic [3:0] strb = 4'hF, bit expect_error = 1'b0);
    logic [31:0] rdata;
    bit          slverr;
    apb(1'b1, addr, data, strb, rdata, slverr);
    check(slverr == expect_error, $sformatf("write %03h: PSLVERR %0d, expected %0d", addr, slverr,
                                            expect_error));
    if (!expect_error && access_of.exists(addr) && access_of[addr] == ACC_RW)
      for (int b = 0; b < 4; b++)
        if (strb[b] && !is_epoch(addr)) rw_word[addr][b*8+:8] = data[b*8+:8];
  endtask

  task automatic read_reg(logic [APB_ADDR_W-1:0] addr, output logic [31:0] data,
                          input bit expect_error = 1'b0);
    bit slverr;
    apb(1'b0, addr, 32'h0, 4'h0, data, slverr);
    check(slverr == expect_error, $sformatf("read %03h: PSLVERR %0d, expected %0d", addr, slverr,
                                            expect_error));
  endtask

  task automatic check_reg(logic [APB_ADDR_W-1:0] addr, string what = "");
    logic [31:0] data;
    bit          slverr;
    apb(1'b0, addr, 32'h0, 4'h0, data, slverr, 1'b1, what);
    check(!slverr, $sformatf("%s read %03h: PSLVERR", what, addr));
  endtask

  // Every register except the destructive FENCE_LOG
  task automatic check_all_regs(string what);
    foreach (regs[i]) if (regs[i].addr != REG_FENCE_LOG) check_reg(regs[i].addr, what);
  endtask

  // ---------------------------------------------------------------------------
  // Event inputs
  // ---------------------------------------------------------------------------
  err_report_t [NUM_ERR-1:0] hook_err;
  pass_done_t                hook_done;

  function automatic void clear_pulses();
    err         = '0;
    pass_done   = '0;
    ctx_release = '0;
    perf        = '0;
  endfunction

  // Drives the armed events into the current clock
  function automatic void fire_hook();
    err        = hook_err;
    pass_done  = hook_done;
    hook_armed = 1'b0;
    hook_fired = 1'b1;
  endfunction

  function automatic err_report_t random_report();
    /* verilator no_inline_task */
    err_report_t report;
    report.valid = 1'b1;
    report.code  = err_code_e'($urandom_range(1, 5));
    report.cls   = axi_class_e'($urandom_range(0, 6));
    report.resp  = axi_resp_e'($urandom_range(0, 3));
    report.ctx   = CTX_W'($urandom_range(0, 1));
    report.addr  = {8'($urandom()), 32'($urandom())};
    return report;
  endfunction

  // Lowest-numbered valid source, captured only when nothing is held
  function automatic void model_errors(err_report_t [NUM_ERR-1:0] reports);
    for (int k = 0; k < NUM_ERR; k++) begin
      if (!reports[k].valid) continue;
      irq_status_m[1] = 1'b1;
      if (!err_valid_m) begin
        err_valid_m = 1'b1;
        err_addr_m  = reports[k].addr;
        err_info_m  = {7'h0, reports[k].ctx, ctx_m[reports[k].ctx].id, 7'h0, reports[k].resp,
                       reports[k].cls, reports[k].code, 1'b1};
        err_pass_known_m = bound_m[reports[k].ctx];
      end
      return;
    end
  endfunction

  function automatic void model_done(pass_done_t done);
    if (!done.valid) return;
    done_pass_m    = done.pass;
    done_aborted_m = done.aborted;
    done_count_m++;
    irq_status_m[0] = 1'b1;
  endfunction

  task automatic pulse_errors(err_report_t [NUM_ERR-1:0] reports);
    @(negedge clk);
    err = reports;
    model_errors(reports);
    @(negedge clk);
    err = '0;
  endtask

  task automatic pulse_done(pass_done_t done);
    @(negedge clk);
    pass_done = done;
    model_done(done);
    @(negedge clk);
    pass_done = '0;
  endtask

  task automatic release_ctx(int c);
    @(negedge clk);
    ctx_release[c] = 1'b1;
    bound_m[c]     = 1'b0;
    model_bind();
    @(negedge clk);
    ctx_release = '0;
    // The sequencer only releases a bound context, so the next release waits
    // for the binding this one allows
    repeat (SETTLE) @(negedge clk);
  endtask

  task automatic settle();
    repeat (SETTLE) @(negedge clk);
  endtask

  // ---------------------------------------------------------------------------
  // Descriptors
  // ---------------------------------------------------------------------------
  // The large pure functions below are kept out of line, because Verilator
  // otherwise inlines them at every call and the build takes many minutes.
  function automatic logic [FRAME_W-1:0] random_size();
    case ($urandom_range(0, 5))
      0:       return 1;
      1:       return 16384;
      2:       return FRAME_W'($urandom_range(1, 64));
      default: return FRAME_W'($urandom_range(1, 16384));
    endcase
  endfunction

  function automatic logic [ADDR_W-1:0] random_base();
    return {8'($urandom()), 32'($urandom())} & ~40'h3F;
  endfunction

  function automatic stencil_face_t random_face();
    stencil_face_t face;
    face = stencil_face_t'({$urandom(), $urandom()});
    return face;
  endfunction

  function automatic pass_desc_t random_desc();
    /* verilator no_inline_task */
    pass_desc_t d;
    for (int i = 0; i < $bits(pass_desc_t); i += 32) d[i+:32] = $urandom();

    d.width        = random_size();
    d.height       = random_size();
    d.samples_log2 = 2'($urandom_range(0, MAX_SAMPLES_LOG));
    d.num_targets  = 4'($urandom_range(0, MAX_TARGETS));
    d.cull         = cull_mode_e'($urandom_range(0, 2));
    if (d.scissor_en) begin
      d.scissor_x0 = FRAME_W'($urandom_range(0, 16383));
      d.scissor_x1 = FRAME_W'($urandom_range(d.scissor_x0 + 1, 16384));
      d.scissor_y0 = FRAME_W'($urandom_range(0, 16383));
      d.scissor_y1 = FRAME_W'($urandom_range(d.scissor_y0 + 1, 16384));
    end else begin
      d.scissor_x0 = FRAME_W'($urandom());
      d.scissor_x1 = FRAME_W'($urandom());
      d.scissor_y0 = FRAME_W'($urandom());
      d.scissor_y1 = FRAME_W'($urandom());
    end

    d.ds.base          = random_base();
    d.ds.pitch         = 24'($urandom()) & ~24'h3F;
    d.ds.fmt           = ds_fmt_e'($urandom_range(0, 4));
    d.ds.depth_load    = load_act_e'($urandom_range(0, 2));
    d.ds.stencil_load  = load_act_e'($urandom_range(0, 2));
    d.ds.depth_store   = $urandom_range(0, 1) ? STORE_STORE : STORE_DONTCARE;
    d.ds.stencil_store = $urandom_range(0, 1) ? STORE_STORE : STORE_DONTCARE;

    for (int t = 0; t < MAX_TARGETS; t++) begin
      d.rt[t].base          = random_base();
      d.rt[t].pitch         = 24'($urandom()) & ~24'h3F;
      d.rt[t].fmt           = color_fmt_e'(t < d.num_targets ? $urandom_range(1, 4) :
                                           $urandom_range(0, 4));
      d.rt[t].load          = load_act_e'($urandom_range(0, 2));
      d.rt[t].store         = store_act_e'($urandom_range(0, 2));
      d.rt[t].src_rgb       = blend_factor_e'($urandom_range(0, 14));
      d.rt[t].dst_rgb       = blend_factor_e'($urandom_range(0, 14));
      d.rt[t].src_alpha     = blend_factor_e'($urandom_range(0, 14));
      d.rt[t].dst_alpha     = blend_factor_e'($urandom_range(0, 14));
      d.rt[t].op_rgb        = blend_op_e'($urandom_range(0, 4));
      d.rt[t].op_alpha      = blend_op_e'($urandom_range(0, 4));
      d.rt[t].resolve_base  = random_base();
    end
    return d;
  endfunction

  // Descriptor legality
  function automatic bit desc_legal(pass_desc_t d);
    /* verilator no_inline_task */
    if (d.width < 1 || d.width > 16384 || d.height < 1 || d.height > 16384) return 1'b0;
    if (d.samples_log2 > MAX_SAMPLES_LOG || d.num_targets > MAX_TARGETS) return 1'b0;
    for (int t = 0; t < MAX_TARGETS; t++)
      if (t < d.num_targets && d.rt[t].fmt == FMT_NONE) return 1'b0;
    if (d.ds.depth_store == STORE_RESOLVE || d.ds.stencil_store == STORE_RESOLVE) return 1'b0;
    if (d.scissor_en && (d.scissor_x0 >= d.scissor_x1 || d.scissor_y0 >= d.scissor_y1))
      return 1'b0;
    return 1'b1;
  endfunction

  localparam int unsigned ILLEGAL_KINDS = 10;

  function automatic pass_desc_t illegal_desc(int kind);
    /* verilator no_inline_task */
    pass_desc_t d = random_desc();
    case (kind)
      0: d.width = 0;
      1: d.width = 16385;
      2: d.height = 0;
      3: d.height = FRAME_W'($urandom_range(16385, 32767));
      4: begin
        // Every sample count of the Wide build is legal, so the target count
        // stands in there
        if (MAX_SAMPLES_LOG < 3) d.samples_log2 = 2'($urandom_range(MAX_SAMPLES_LOG + 1, 3));
        else d.num_targets = 4'($urandom_range(MAX_TARGETS + 1, 15));
      end
      5: d.num_targets = 4'($urandom_range(MAX_TARGETS + 1, 15));
      6: begin
        d.num_targets = 4'($urandom_range(1, MAX_TARGETS));
        d.rt[$urandom_range(0, d.num_targets - 1)].fmt = FMT_NONE;
      end
      7: d.ds.depth_store = STORE_RESOLVE;
      8: d.ds.stencil_store = STORE_RESOLVE;
      default: begin
        d.scissor_en = 1'b1;
        if ($urandom_range(0, 1)) d.scissor_x1 = d.scissor_x0;
        else d.scissor_y1 = FRAME_W'($urandom_range(0, d.scissor_y0));
      end
    endcase
    return d;
  endfunction

  // Staging words of a descriptor
  function automatic void encode(pass_desc_t d, ref logic [31:0] words[logic [APB_ADDR_W-1:0]]);
    /* verilator no_inline_task */
    logic [APB_ADDR_W-1:0] base;

    words.delete();
    words[DESC_FRAME]         = {1'b0, d.height, 1'b0, d.width};
    words[DESC_MODE]          = {20'h0, d.scissor_en, d.front_ccw, d.cull, d.num_targets, 2'h0,
                                 d.samples_log2};
    words[DESC_SCISSOR_X]     = {1'b0, d.scissor_x1, 1'b0, d.scissor_x0};
    words[DESC_SCISSOR_Y]     = {1'b0, d.scissor_y1, 1'b0, d.scissor_y0};
    words[DESC_SAMPLE_POS_LO] = d.sample_pos[3:0];
    words[DESC_SAMPLE_POS_HI] = d.sample_pos[7:4];
    for (int i = 0; i < 4; i++) words[DESC_BLEND_CONST + 4 * i] = d.blend_const[i];
    words[DESC_DS_BASE_LO]    = d.ds.base[31:0];
    words[DESC_DS_BASE_HI]    = 32'(d.ds.base[39:32]);
    words[DESC_DS_PITCH]      = 32'(d.ds.pitch);
    words[DESC_DS_FORMAT]     = {20'h0, d.ds.stencil_store, d.ds.depth_store, d.ds.stencil_load,
                                 d.ds.depth_load, 1'b0, d.ds.fmt};
    words[DESC_DS_CLEAR]      = d.ds.clear_depth;
    words[DESC_DS_CONTROL]    = {17'h0, d.ds.stencil_test, d.ds.mode, d.ds.depth_write,
                                 d.ds.depth_func, d.ds.depth_test, d.ds.clear_stencil};
    words[DESC_STENCIL_FRONT] = {17'h0, d.ds.front.zpass_op, 1'b0, d.ds.front.zfail_op, 1'b0,
                                 d.ds.front.fail_op, 1'b0, d.ds.front.func};
    words[DESC_STENCIL_FRONT_MASK] = {8'h0, d.ds.front.write_mask, d.ds.front.read_mask,
                                      d.ds.front.ref_value};
    words[DESC_STENCIL_BACK]  = {17'h0, d.ds.back.zpass_op, 1'b0, d.ds.back.zfail_op, 1'b0,
                                 d.ds.back.fail_op, 1'b0, d.ds.back.func};
    words[DESC_STENCIL_BACK_MASK] = {8'h0, d.ds.back.write_mask, d.ds.back.read_mask,
                                     d.ds.back.ref_value};
    for (int t = 0; t < MAX_TARGETS; t++) begin
      base = DESC_RT_BASE + DESC_RT_STRIDE * t;
      words[base + RT_BASE_LO]       = d.rt[t].base[31:0];
      words[base + RT_BASE_HI]       = 32'(d.rt[t].base[39:32]);
      words[base + RT_PITCH]         = 32'(d.rt[t].pitch);
      words[base + RT_FORMAT]        = {15'h0, d.rt[t].blend, d.rt[t].write_mask, 2'h0,
                                        d.rt[t].store, 2'h0, d.rt[t].load, 1'b0, d.rt[t].fmt};
      words[base + RT_BLEND]         = {9'h0, d.rt[t].op_alpha, 1'b0, d.rt[t].op_rgb,
                                        d.rt[t].dst_alpha, d.rt[t].src_alpha, d.rt[t].dst_rgb,
                                        d.rt[t].src_rgb};
      words[base + RT_CLEAR_LO]      = d.rt[t].clear[31:0];
      words[base + RT_CLEAR_HI]      = d.rt[t].clear[63:32];
      words[base + RT_RESOLVE_LO]    = d.rt[t].resolve_base[31:0];
      words[base + RT_RESOLVE_HI]    = 32'(d.rt[t].resolve_base[39:32]);
      words[base + RT_RESOLVE_PITCH] = 32'(d.rt[t].resolve_pitch);
    end
  endfunction

`define TB_DESC_FIELD(field) \
    if (got.field !== want.field) \
      diff = {diff, $sformatf(" %s %0h/%0h", `"field`", got.field, want.field)};

  function automatic string desc_diff(pass_desc_t got, pass_desc_t want);
    /* verilator no_inline_task */
    string diff = "";
    `TB_DESC_FIELD(width)
    `TB_DESC_FIELD(height)
    `TB_DESC_FIELD(samples_log2)
    `TB_DESC_FIELD(num_targets)
    `TB_DESC_FIELD(cull)
    `TB_DESC_FIELD(front_ccw)
    `TB_DESC_FIELD(scissor_en)
    `TB_DESC_FIELD(scissor_x0)
    `TB_DESC_FIELD(scissor_x1)
    `TB_DESC_FIELD(scissor_y0)
    `TB_DESC_FIELD(scissor_y1)
    `TB_DESC_FIELD(sample_pos)
    `TB_DESC_FIELD(blend_const[0])
    `TB_DESC_FIELD(blend_const[1])
    `TB_DESC_FIELD(blend_const[2])
    `TB_DESC_FIELD(blend_const[3])
    `TB_DESC_FIELD(ds.base)
    `TB_DESC_FIELD(ds.pitch)
    `TB_DESC_FIELD(ds.fmt)
    `TB_DESC_FIELD(ds.depth_load)
    `TB_DESC_FIELD(ds.stencil_load)
    `TB_DESC_FIELD(ds.depth_store)
    `TB_DESC_FIELD(ds.stencil_store)
    `TB_DESC_FIELD(ds.clear_depth)
    `TB_DESC_FIELD(ds.clear_stencil)
    `TB_DESC_FIELD(ds.depth_test)
    `TB_DESC_FIELD(ds.depth_func)
    `TB_DESC_FIELD(ds.depth_write)
    `TB_DESC_FIELD(ds.mode)
    `TB_DESC_FIELD(ds.stencil_test)
    `TB_DESC_FIELD(ds.front.func)
    `TB_DESC_FIELD(ds.front.fail_op)
    `TB_DESC_FIELD(ds.front.zfail_op)
    `TB_DESC_FIELD(ds.front.zpass_op)
    `TB_DESC_FIELD(ds.front.ref_value)
    `TB_DESC_FIELD(ds.front.read_mask)
    `TB_DESC_FIELD(ds.front.write_mask)
    `TB_DESC_FIELD(ds.back.func)
    `TB_DESC_FIELD(ds.back.fail_op)
    `TB_DESC_FIELD(ds.back.zfail_op)
    `TB_DESC_FIELD(ds.back.zpass_op)
    `TB_DESC_FIELD(ds.back.ref_value)
    `TB_DESC_FIELD(ds.back.read_mask)
    `TB_DESC_FIELD(ds.back.write_mask)
    for (int t = 0; t < MAX_TARGETS; t++) begin
      string prior = diff;
      `TB_DESC_FIELD(rt[t].base)
      `TB_DESC_FIELD(rt[t].pitch)
      `TB_DESC_FIELD(rt[t].fmt)
      `TB_DESC_FIELD(rt[t].load)
      `TB_DESC_FIELD(rt[t].store)
      `TB_DESC_FIELD(rt[t].write_mask)
      `TB_DESC_FIELD(rt[t].blend)
      `TB_DESC_FIELD(rt[t].src_rgb)
      `TB_DESC_FIELD(rt[t].dst_rgb)
      `TB_DESC_FIELD(rt[t].src_alpha)
      `TB_DESC_FIELD(rt[t].dst_alpha)
      `TB_DESC_FIELD(rt[t].op_rgb)
      `TB_DESC_FIELD(rt[t].op_alpha)
      `TB_DESC_FIELD(rt[t].clear)
      `TB_DESC_FIELD(rt[t].resolve_base)
      `TB_DESC_FIELD(rt[t].resolve_pitch)
      if (diff != prior) diff = {diff, $sformatf(" (target %0d)", t)};
    end
    return diff;
  endfunction

`undef TB_DESC_FIELD

  pass_desc_t staged_m;

  // Every staging word, with random bits where no field is defined
  task automatic stage(pass_desc_t d);
    logic [31:0] words[logic [APB_ADDR_W-1:0]];
    encode(d, words);
    foreach (words[addr]) begin
      logic [31:0] junk = $urandom() & regs[reg_index[addr]].junk;
      write_reg(addr, words[addr] | junk);
    end
    staged_m = d;
  endtask

  // Only the words that differ from what is staged
  task automatic stage_changes(pass_desc_t d);
    logic [31:0] words[logic [APB_ADDR_W-1:0]];
    logic [31:0] old_words[logic [APB_ADDR_W-1:0]];
    encode(d, words);
    encode(staged_m, old_words);
    foreach (words[addr])
      if (words[addr] != old_words[addr])
        write_reg(addr, words[addr] | ($urandom() & regs[reg_index[addr]].junk));
    staged_m = d;
  endtask

  // A few fields of the staged descriptor changed, legal or not
  function automatic pass_desc_t vary_desc(bit legal);
    pass_desc_t d = random_desc();
    pass_desc_t v = staged_m;
    if (!legal) return illegal_desc($urandom_range(0, ILLEGAL_KINDS - 1));
    v.width        = d.width;
    v.height       = d.height;
    v.samples_log2 = d.samples_log2;
    v.num_targets  = d.num_targets;
    v.ds.fmt       = d.ds.fmt;
    v.ds.depth_store   = d.ds.depth_store;
    v.ds.stencil_store = d.ds.stencil_store;
    v.scissor_en   = d.scissor_en;
    v.scissor_x0   = d.scissor_x0;
    v.scissor_x1   = d.scissor_x1;
    v.scissor_y0   = d.scissor_y0;
    v.scissor_y1   = d.scissor_y1;
    for (int t = 0; t < MAX_TARGETS; t++) v.rt[t].fmt = d.rt[t].fmt;
    v.rt[$urandom_range(0, MAX_TARGETS - 1)].clear = d.rt[0].clear;
    return v;
  endfunction

  // Submission, the status it leaves and the bindings that follow
  task automatic submit(pass_desc_t d, bit restage = 1'b1, bit changes_only = 1'b0);
    bit legal = desc_legal(d);
    if (changes_only) stage_changes(d);
    else if (restage) stage(d);
    write_reg(REG_SUBMIT, 32'h1);
    // Wait for any binding, because the sequencer releases only bound contexts
    repeat (SETTLE) @(negedge clk);
    if (!legal || queue_m.size() == QUEUE_DEPTH) begin
      refused_m       = 1'b1;
      code_m          = legal ? ERR_SUBMIT_FULL : ERR_DESC_INVALID;
      irq_status_m[2] = 1'b1;
    end else begin
      pass_t p;
      p.id      = next_id_m;
      p.desc    = d;
      refused_m = 1'b0;
      last_id_m = next_id_m;
      next_id_m++;
      queue_m.push_back(p);
      model_bind();
    end
    check_reg(REG_SUBMIT_STATUS, "after a submission");
  endtask

  task automatic check_bindings(string what);
    settle();
    for (int c = 0; c < NUM_CTX; c++) begin
      check(ctx_bound[c] === bound_m[c], $sformatf("%s: ctx_bound_o[%0d] %b, expected %b", what, c,
                                                  ctx_bound[c], bound_m[c]));
      if (bound_m[c] && ctx_bound[c] === 1'b1) begin
        string diff = desc_diff(ctx_desc[c], ctx_m[c].desc);
        string part_diff = partition_diff(ctx_part[c], partition_model(ctx_m[c].desc));
        check(ctx_pass[c] === ctx_m[c].id, $sformatf("%s: ctx_pass_o[%0d] %0d, expected %0d",
                                                     what, c, ctx_pass[c], ctx_m[c].id));
        check(diff == "", $sformatf("%s: ctx_desc_o[%0d] of pass %0d, design/model%s", what, c,
                                    ctx_m[c].id, diff));
        check(part_diff == "", $sformatf("%s: ctx_part_o[%0d] of pass %0d, design/model%s", what,
                                         c, ctx_m[c].id, part_diff));
      end
    end
    check_reg(REG_STATUS, what);
    check_reg(REG_CTX_BASE + CTX_STATE, what);
    check_reg(REG_CTX_BASE + REG_CTX_STRIDE + CTX_STATE, what);
  endtask

  // A mismatch is reported once, then the model follows the design
  task automatic check_irq(string what);
    logic [31:0] data;
    settle();
    read_reg(REG_IRQ_STATUS, data);
    check(data[3:0] === irq_status_m, $sformatf("%s: IRQ_STATUS %b, expected %b", what, data[3:0],
                                                irq_status_m));
    irq_status_m = data[3:0];
    check(irq === |(irq_status_m & irq_enable_m()), $sformatf(
          "%s: irq_o %b with status %b and enable %b", what, irq, irq_status_m, irq_enable_m()));
  endtask

  task automatic clear_irq(logic [3:0] bits, logic [3:0] strb = 4'hF);
    write_reg(REG_IRQ_STATUS, {$urandom() & 32'hFFFF_FFF0, bits}, strb);
    if (strb[0]) irq_status_m &= ~bits;
  endtask

  task automatic release_all();
    while (bound_m[0] || bound_m[1] || queue_m.size() != 0)
      release_ctx(bound_m[next_ctx_m] ? next_ctx_m : 1 - next_ctx_m);
    check_bindings("after releasing every context");
  endtask

  // ---------------------------------------------------------------------------
  // Reset
  // ---------------------------------------------------------------------------
  function automatic void idle_inputs();
    heap_ready       = 1'b0;
    heap_faulted     = 1'b0;
    heap_free        = '0;
    ctx_list_pages   = '0;
    ctx_vertex_pages = '0;
    ctx_state        = '0;
    epoch            = '0;
    hook_armed       = 1'b0;
    hook_fired       = 1'b0;
    hook_delay       = 0;
    hook_err         = '0;
    hook_done        = '0;
    clear_pulses();
  endfunction

  task automatic leave_reset();
    bus_post(BUS_LEAVE_RESET);
    check(bus_rdata === TPZ_ID_VALUE && !bus_slverr,
          $sformatf("ID read in the first clock after reset gave %08h, PSLVERR %b", bus_rdata,
                    bus_slverr));
  endtask

  // ---------------------------------------------------------------------------
  // Sections
  // ---------------------------------------------------------------------------
  task automatic test_reset_values();
    section = "reset values";
    check_all_regs("reset");
    check(ctx_bound === '0, "a context is bound after reset");
    check(irq === 1'b0, "irq_o high after reset");
  endtask

  task automatic test_map();
    logic [31:0] data;
    int          unmapped = 0;

    section = "register map";
    // Unmapped words, read and written
    for (int a = 0; a < (1 << APB_ADDR_W); a += 4) begin
      if (access_of.exists(a)) continue;
      unmapped++;
      read_reg(a, data, 1'b1);
      write_reg(a, $urandom(), 4'($urandom()), 1'b1);
    end
    $display("tb_regs: %0d unmapped words checked", unmapped);

    // Writes to read-only registers are refused and change nothing
    foreach (regs[i]) begin
      if (regs[i].access != ACC_RO) continue;
      write_reg(regs[i].addr, $urandom(), 4'hF, 1'b1);
    end

    // Reads of write-only registers complete without error
    read_reg(REG_CTRL, data);
    read_reg(REG_SUBMIT, data);
    check_all_regs("after refused writes");
  endtask

  task automatic test_readback();
    reg_t order[$];

    section = "read-back";
    foreach (regs[i]) if (regs[i].access == ACC_RW && !is_epoch(regs[i].addr)) order.push_back(regs[i]);
    for (int round = 0; round < 3; round++) begin
      order.shuffle();
      foreach (order[i]) begin
        logic [3:0] strb = round == 0 ? 4'hF : 4'($urandom());
        write_reg(order[i].addr, $urandom(), strb);
        check_reg(order[i].addr, "read-back");
      end
    end
    foreach (order[i]) check_reg(order[i].addr, "final read-back");

    // Configuration outputs follow the registers
    settle();
    check(heap_cfg.heap_base[39:12] ==
          {rw_word[REG_HEAP_BASE_HI][7:0], rw_word[REG_HEAP_BASE_LO][31:12]},
          $sformatf("heap_cfg_o.heap_base %010h", heap_cfg.heap_base));
    check(heap_cfg.stack_base[39:6] ==
          {rw_word[REG_STACK_BASE_HI][7:0], rw_word[REG_STACK_BASE_LO][31:6]},
          $sformatf("heap_cfg_o.stack_base %010h", heap_cfg.stack_base));
    check(heap_cfg.heap_pages == rw_word[REG_HEAP_PAGES][20:0], "heap_cfg_o.heap_pages");
    check(heap_cfg.low_mark == rw_word[REG_LOW_MARK][20:0], "heap_cfg_o.low_mark");
    check(heap_cfg.resume_mark == rw_word[REG_RESUME_MARK][20:0], "heap_cfg_o.resume_mark");
    check(heap_cfg.vertex_cap == rw_word[REG_VERTEX_CAP][7:0], "heap_cfg_o.vertex_cap");
    for (int c = 0; c < NUM_CTX; c++) begin
      logic [APB_ADDR_W-1:0] base = REG_CTX_BASE + REG_CTX_STRIDE * c;
      check(ctx_cfg[c].table_base[39:6] ==
            {rw_word[base+CTX_TABLE_HI][7:0], rw_word[base+CTX_TABLE_LO][31:6]},
            $sformatf("ctx_cfg_o[%0d].table_base", c));
      check(ctx_cfg[c].bitmap_base[39:6] ==
            {rw_word[base+CTX_BITMAP_HI][7:0], rw_word[base+CTX_BITMAP_LO][31:6]},
            $sformatf("ctx_cfg_o[%0d].bitmap_base", c));
      check(ctx_cfg[c].list_log_base[39:6] ==
            {rw_word[base+CTX_LIST_LOG_HI][7:0], rw_word[base+CTX_LIST_LOG_LO][31:6]},
            $sformatf("ctx_cfg_o[%0d].list_log_base", c));
      check(ctx_cfg[c].vertex_log_base[39:6] ==
            {rw_word[base+CTX_VERTEX_LOG_HI][7:0], rw_word[base+CTX_VERTEX_LOG_LO][31:6]},
            $sformatf("ctx_cfg_o[%0d].vertex_log_base", c));
    end
  endtask

  task automatic test_status_inputs();
    section = "status inputs";
    for (int i = 0; i < 8; i++) begin
      @(negedge clk);
      heap_free    = 21'($urandom());
      heap_faulted = 1'($urandom());
      for (int c = 0; c < NUM_CTX; c++) begin
        ctx_list_pages[c]   = $urandom_range(0, 1) ? 21'($urandom()) : 21'($urandom_range(0, 'hFFFF));
        ctx_vertex_pages[c] = $urandom_range(0, 1) ? 21'($urandom()) : 21'($urandom_range(0, 'hFFFF));
        ctx_state[c]        = 4'($urandom());
        epoch[c]            = $urandom();
      end
      settle();
      check_reg(REG_HEAP_FREE);
      check_reg(REG_CTX0_PAGES);
      check_reg(REG_CTX1_PAGES);
      check_reg(REG_STATUS);
      check_reg(REG_CTX_BASE + CTX_STATE);
      check_reg(REG_CTX_BASE + REG_CTX_STRIDE + CTX_STATE);
      check_reg(REG_CTX_BASE + CTX_EPOCH);
      check_reg(REG_CTX_BASE + REG_CTX_STRIDE + CTX_EPOCH);
    end
    @(negedge clk);
    heap_faulted = 1'b0;
  endtask

  task automatic test_epoch();
    section = "epoch write";
    for (int i = 0; i < 16; i++) begin
      int          c = $urandom_range(0, 1);
      logic [3:0]  strb = i < 4 ? 4'hF : 4'($urandom());
      logic [31:0] data = $urandom();
      write_reg(REG_CTX_BASE + REG_CTX_STRIDE * c + CTX_EPOCH, data, strb);
      if (strb == 4'hF) epoch_expected.push_back({CTX_W'(c), data});
    end
    settle();
    check(epoch_seen.size() == epoch_expected.size(),
          $sformatf("%0d epoch write pulses, expected %0d", epoch_seen.size(),
                    epoch_expected.size()));
    while (epoch_seen.size() != 0 && epoch_expected.size() != 0) begin
      logic [CTX_W+EPOCH_W-1:0] seen = epoch_seen.pop_front();
      logic [CTX_W+EPOCH_W-1:0] want = epoch_expected.pop_front();
      check(seen == want, $sformatf("epoch write pulse ctx %0d data %08h, expected ctx %0d data %08h",
                                    seen[EPOCH_W], seen[EPOCH_W-1:0], want[EPOCH_W],
                                    want[EPOCH_W-1:0]));
    end
    epoch_seen.delete();
    epoch_expected.delete();
  endtask

  // CTRL write with the model's outcome: an initialization starts only while
  // HEAP_PAGES is at most 2^20, and a refusal stays in STATUS[8] until one does
  task automatic write_ctrl(logic [31:0] data, logic [3:0] strb = 4'hF);
    write_reg(REG_CTRL, data, strb);
    if (strb[0] && data[1]) clear_counters_model();
    if (strb[0] && data[0]) begin
      if (rw_word[REG_HEAP_PAGES][20:0] > 21'(1 << 20)) begin
        heap_refused_m = 1'b1;
      end else begin
        heap_refused_m = 1'b0;
        heap_init_expected++;
      end
    end
  endtask

  task automatic heap_init_with(logic [20:0] pages, string what);
    write_reg(REG_HEAP_PAGES, {$urandom() & 32'hFFE0_0000, 11'h0, pages});
    write_ctrl({$urandom() & 32'hFFFF_FFFC, 2'b01});
    settle();
    check(heap_init_seen == heap_init_expected,
          $sformatf("%s: %0d heap_init_o pulses, expected %0d", what, heap_init_seen,
                    heap_init_expected));
    check(heap_cfg.heap_pages == pages,
          $sformatf("%s: heap_cfg_o.heap_pages %06h, expected %06h", what, heap_cfg.heap_pages,
                    pages));
    check_reg(REG_STATUS, what);
    check_reg(REG_HEAP_PAGES, what);
  endtask

  task automatic test_heap_control();
    section = "heap control";
    write_ctrl(32'h1);
    write_ctrl(32'h1, 4'b1110);
    write_ctrl(32'h0);
    settle();
    check(heap_init_seen == heap_init_expected,
          $sformatf("%0d heap_init_o pulses, expected %0d", heap_init_seen, heap_init_expected));
    check_reg(REG_STATUS, "first initialization");

    // Heap size limit of 2^20 pages, at and above the edge
    heap_init_with(21'h10_0000, "2^20 pages");
    check(!heap_refused_m, "model refused 2^20 pages");
    heap_init_with(21'h10_0001, "2^20 + 1 pages");
    check(heap_refused_m, "model accepted 2^20 + 1 pages");
    write_ctrl(32'h2);
    write_ctrl(32'h1, 4'b1110);
    settle();
    check_reg(REG_STATUS, "refusal held over CTRL writes that start nothing");
    heap_init_with(21'h1F_FFFF, "2^21 - 1 pages");
    heap_init_with(21'h18_0000, "2^20 + 2^19 pages");
    heap_init_with(21'($urandom_range(1, 'hF_FFFF)), "random legal size");
    check(!heap_refused_m, "model refused a legal size");
    heap_init_with(21'($urandom_range('h10_0001, 'h1F_FFFF)), "random size above 2^20");
    heap_init_with(21'h00_0040, "64 pages after a refusal");

    // Heap ready raises its interrupt bit once per rising edge
    @(negedge clk);
    heap_ready      = 1'b1;
    irq_status_m[3] = 1'b1;
    check_irq("heap ready");
    check_reg(REG_STATUS, "heap ready");
    clear_irq(4'b1000);
    check_irq("heap ready cleared while still ready");
    @(negedge clk);
    heap_ready = 1'b0;
    @(negedge clk);
    heap_ready      = 1'b1;
    irq_status_m[3] = 1'b1;
    check_irq("heap ready again");
    clear_irq(4'b1000);
  endtask

  task automatic test_queue();
    pass_desc_t d;
    pass_desc_t later;

    section = "pass queue";
    // Identities 0, 1 bind at once, 2 to 5 queue
    for (int i = 0; i < 2 + QUEUE_DEPTH; i++) begin
      submit(random_desc());
      check_bindings($sformatf("submission %0d", i));
    end

    // A fifth queued pass is refused
    submit(random_desc());
    check_irq("queue full");
    clear_irq(4'b0100);
    check_all_regs("queue full");

    // Strict alternation: context 1 frees first but pass 2 waits for context 0
    release_ctx(1);
    check_bindings("context 1 released out of turn");
    release_ctx(0);
    check_bindings("context 0 released");
    check_bindings("context 1 bound after its turn");

    // Refused as illegal while the queue has room, then accepted again
    for (int kind = 0; kind < ILLEGAL_KINDS; kind++) begin
      d = illegal_desc(kind);
      submit(d);
      check(refused_m, $sformatf("illegal descriptor %0d was accepted by the model", kind));
    end
    check_irq("illegal descriptors");
    clear_irq(4'b0100);
    submit(random_desc());
    check_bindings("accepted after refusals");

    // Staging rewritten at once while the previous pass waits in the queue
    release_all();
    submit(random_desc());
    submit(random_desc());
    d     = random_desc();
    later = random_desc();
    submit(d);
    stage(later);
    release_ctx(next_ctx_m);
    check_bindings("staging rewritten while a pass was queued");
    submit(later, 1'b0);
    release_ctx(next_ctx_m);
    check_bindings("pass submitted from the rewritten staging");

    // A submit write without its low byte does nothing
    write_reg(REG_SUBMIT, 32'h1, 4'b1110);
    check_reg(REG_SUBMIT_STATUS, "submit without strobe 0");
    check_bindings("submit without strobe 0");
    release_all();
  endtask

  // Random submissions and releases until the identity has wrapped
  task automatic test_queue_random();
    int unsigned accepted = 0;

    section = "pass queue, random";
    while (accepted < 300) begin
      int roll = $urandom_range(0, 99);
      if (roll < 55) begin
        submit(vary_desc(1'b1), 1'b1, 1'b1);
        if (!refused_m) accepted++;
      end else if (roll < 60 && queue_m.size() < QUEUE_DEPTH) begin
        // The order of the two refusal checks is not specified
        submit(vary_desc(1'b0));
      end else if (bound_m[0] || bound_m[1]) begin
        release_ctx(bound_m[0] && bound_m[1] ? $urandom_range(0, 1) : (bound_m[0] ? 0 : 1));
      end
      if ($urandom_range(0, 3) == 0) check_bindings("random traffic");
    end
    $display("tb_regs: %0d passes accepted in random traffic, next identity %0d", accepted,
             next_id_m);
    check_bindings("random traffic end");
    release_all();
    clear_irq(4'b0100);
    check_irq("random traffic end");
  endtask

  task automatic test_errors();
    err_report_t [NUM_ERR-1:0] reports;

    section = "error capture";
    // Bind a pass to each context so ERR_INFO has a pass to name
    submit(random_desc());
    submit(random_desc());
    check_bindings("passes for error capture");

    // First report held
    reports = '0;
    reports[$urandom_range(0, NUM_ERR - 1)] = random_report();
    pulse_errors(reports);
    check_irq("first error");
    check_reg(REG_ERR_INFO, "first error");
    check_reg(REG_ERR_ADDR_LO, "first error");
    check_reg(REG_ERR_ADDR_HI, "first error");
    reports = '0;
    reports[$urandom_range(0, NUM_ERR - 1)] = random_report();
    pulse_errors(reports);
    check_reg(REG_ERR_INFO, "second error while held");
    check_reg(REG_ERR_ADDR_LO, "second error while held");

    // Clearing releases the hold
    clear_irq(4'b0010);
    err_valid_m = 1'b0;
    err_info_m  = '0;
    check_irq("error cleared");
    check_reg(REG_ERR_INFO, "error cleared");

    // Every set of simultaneous reports
    for (int set = 1; set < (1 << NUM_ERR); set++) begin
      reports = '0;
      for (int k = 0; k < NUM_ERR; k++) if (set[k]) reports[k] = random_report();
      pulse_errors(reports);
      check_irq($sformatf("reports from set %02h", set));
      check_reg(REG_ERR_INFO, $sformatf("reports from set %02h", set));
      check_reg(REG_ERR_ADDR_LO, $sformatf("reports from set %02h", set));
      check_reg(REG_ERR_ADDR_HI, $sformatf("reports from set %02h", set));
      clear_irq(4'b0010);
      err_valid_m = 1'b0;
      err_info_m  = '0;
    end
    check_irq("after report sets");

    // A report in the clock that clears the error bit, or in the clock after,
    // stays set and is held
    for (int delay = 0; delay < 2; delay++) begin
      hook_err = '0;
      hook_err[$urandom_range(0, NUM_ERR - 1)] = random_report();
      hook_done  = '0;
      hook_delay = delay;
      hook_armed = 1'b1;
      write_reg(REG_IRQ_STATUS, 32'h2);
      irq_status_m[1] = 1'b0;
      err_valid_m     = 1'b0;
      model_errors(hook_err);
      check(!hook_armed, "the report was not placed");
      check_irq($sformatf("report %0d clocks after its clear", delay));
      check_reg(REG_ERR_INFO, $sformatf("report %0d clocks after its clear", delay));
      check_reg(REG_ERR_ADDR_LO, $sformatf("report %0d clocks after its clear", delay));
      clear_irq(4'b0010);
      err_valid_m = 1'b0;
      err_info_m  = '0;
    end
    hook_delay = 0;
    release_all();
  endtask

  task automatic test_irq();
    pass_done_t done;

    section = "interrupt";
    for (int b = 0; b < 4; b++) begin
      write_reg(REG_IRQ_ENABLE, 32'(1 << b));
      check_irq($sformatf("enable bit %0d alone", b));
    end

    // Pass done, with the enable off and on
    write_reg(REG_IRQ_ENABLE, 32'h0);
    for (int i = 0; i < 5; i++) begin
      done.valid   = 1'b1;
      done.pass    = PASS_ID_W'($urandom());
      done.aborted = 1'($urandom());
      pulse_done(done);
      check_reg(REG_DONE_PASS, "pass done");
    end
    check_irq("pass done, enable off");
    write_reg(REG_IRQ_ENABLE, 32'h1);
    check_irq("pass done, enable on");
    clear_irq(4'b0001, 4'b1110);
    check_irq("write-one-to-clear without strobe 0");
    clear_irq(4'b1110);
    check_irq("write-one-to-clear of other bits");
    clear_irq(4'b0001);
    check_irq("write-one-to-clear");

    // Pass done in the clock that clears its bit, or in the clock after
    for (int delay = 0; delay < 2; delay++) begin
      hook_err          = '0;
      hook_done.valid   = 1'b1;
      hook_done.pass    = PASS_ID_W'($urandom());
      hook_done.aborted = 1'($urandom());
      hook_delay        = delay;
      hook_armed        = 1'b1;
      write_reg(REG_IRQ_STATUS, 32'h1);
      irq_status_m[0] = 1'b0;
      model_done(hook_done);
      check_irq($sformatf("pass done %0d clocks after its clear", delay));
      check_reg(REG_DONE_PASS, $sformatf("pass done %0d clocks after its clear", delay));
    end
    hook_delay = 0;

    // Random enables and events
    for (int i = 0; i < 20; i++) begin
      err_report_t [NUM_ERR-1:0] reports = '0;
      logic [3:0] enable = 4'($urandom());
      write_reg(REG_IRQ_ENABLE, {$urandom() & 32'hFFFF_FFF0, enable});
      case ($urandom_range(0, 3))
        0: begin
          done.valid   = 1'b1;
          done.pass    = PASS_ID_W'($urandom());
          done.aborted = 1'($urandom());
          pulse_done(done);
        end
        1: begin
          reports[$urandom_range(0, NUM_ERR - 1)] = random_report();
          pulse_errors(reports);
        end
        2: submit(illegal_desc($urandom_range(0, ILLEGAL_KINDS - 1)));
        default: clear_irq(4'($urandom()));
      endcase
      check_irq($sformatf("random interrupt step %0d", i));
    end
    clear_irq(4'hF);
    err_valid_m = 1'b0;
    err_info_m  = '0;
    write_reg(REG_IRQ_ENABLE, 32'h0);
    check_irq("interrupts cleared");
  endtask

  task automatic drive_perf(int unsigned cycles, int unsigned fence_pct);
    for (int i = 0; i < cycles; i++) begin
      perf_event_t event_now;
      @(negedge clk);
      event_now                = '0;
      event_now.triangle       = 1'($urandom());
      event_now.tile           = 1'($urandom());
      event_now.quads          = 2'($urandom());
      event_now.depth_rejects  = 2'($urandom_range(0, 2));
      event_now.rt_read_bytes  = 7'($urandom());
      event_now.rt_write_bytes = 7'($urandom());
      event_now.flush          = $urandom_range(0, 9) == 0;
      event_now.fence          = $urandom_range(0, 99) < fence_pct;
      event_now.fence_pass     = PASS_ID_W'($urandom());
      event_now.fence_seq      = SEQ_W'($urandom());
      perf = event_now;
      triangles_m += event_now.triangle;
      tiles_m     += event_now.tile;
      quads_m     += event_now.quads;
      rt_read_m   += event_now.rt_read_bytes;
      rt_write_m  += event_now.rt_write_bytes;
      flushes_m   += event_now.flush;
      depth_rejects_m += event_now.depth_rejects;
      if (event_now.fence && fence_log_m.size() < FENCE_DEPTH)
        fence_log_m.push_back({event_now.fence_pass, event_now.fence_seq});
    end
    @(negedge clk);
    perf = '0;
  endtask

  task automatic pop_fences(int unsigned count);
    logic [31:0] data;
    for (int i = 0; i < count; i++) begin
      logic [31:0] want = fence_log_m.size() != 0 ? fence_log_m.pop_front() : 32'h0;
      read_reg(REG_FENCE_LOG, data);
      check(data === want, $sformatf("FENCE_LOG read %0d gave %08h, expected %08h", i, data, want));
    end
    check_reg(REG_FENCE_COUNT, "after fence reads");
  endtask

  task automatic test_counters();
    logic [31:0] first;
    logic [31:0] second;
    longint      first_cycle;

    section = "counters";
    drive_perf(400, 3);
    settle();
    foreach (regs[i])
      if (regs[i].addr >= REG_TRIANGLES && regs[i].addr <= REG_DEPTH_REJECTS &&
          regs[i].addr != REG_FENCE_LOG)
        check_reg(regs[i].addr, "after events");

    // Cycle counter advances one per clock between two reads
    read_reg(REG_CYCLES_LO, first);
    first_cycle = cycle;
    repeat ($urandom_range(10, 200)) @(negedge clk);
    read_reg(REG_CYCLES_LO, second);
    check(second - first == 32'(cycle - first_cycle),
          $sformatf("CYCLES_LO advanced %0d in %0d clocks", second - first, cycle - first_cycle));

    // The fence log keeps the oldest 16 and reads in order, then zero
    section = "fence log";
    drive_perf(200, 15);
    check_reg(REG_FENCE_COUNT, "log filled");
    write_reg(REG_FENCE_LOG, 32'h0, 4'hF, 1'b1);
    check_reg(REG_FENCE_COUNT, "after a refused write");
    pop_fences(5);
    drive_perf(40, 20);
    pop_fences(FENCE_DEPTH + 2);

    // Clear
    section = "counter clear";
    drive_perf(100, 10);
    write_reg(REG_CTRL, 32'h2);
    first_cycle = cycle;
    clear_counters_model();
    settle();
    foreach (regs[i])
      if (regs[i].addr >= REG_TRIANGLES && regs[i].addr <= REG_DEPTH_REJECTS &&
          regs[i].addr != REG_FENCE_LOG)
        check_reg(regs[i].addr, "after clear");
    read_reg(REG_CYCLES_LO, first);
    begin
      longint since = cycle - first_cycle;
      read_reg(REG_CYCLES_HI, second);
      check(longint'(first) >= since - 2 && longint'(first) <= since + 2 && second == 0,
            $sformatf("CYCLES %08h_%08h read %0d clocks after a clear", second, first, since));
    end
    check_reg(REG_DONE_PASS, "after clear");
  endtask

  // Reset in the access phase of a write, with passes bound and queued, an
  // error held, counters running and interrupts enabled
  task automatic test_reset_mid_traffic();
    section = "reset in mid-traffic";
    submit(random_desc());
    submit(random_desc());
    submit(random_desc());
    write_reg(REG_IRQ_ENABLE, 32'hF);
    pulse_errors({NUM_ERR{random_report()}});
    drive_perf(50, 10);
    write_reg(REG_HEAP_PAGES, $urandom());

    bus_addr  = REG_IRQ_ENABLE;
    bus_wdata = 32'h0;
    bus_post(BUS_RESET_IN_ACCESS);
    idle_inputs();
    reset_model();
    leave_reset();
    test_reset_values();
  endtask

  // ---------------------------------------------------------------------------
  // Protocol assertions
  // ---------------------------------------------------------------------------
  pready_in_reset : assert property (@(posedge clk) !rst_n |-> !pready)
    else $error("tb_regs: PREADY high in reset");
  slverr_in_access : assert property (@(posedge clk) disable iff (!rst_n)
    pslverr |-> psel && penable && pready)
    else $error("tb_regs: PSLVERR outside the access phase");
  pready_known : assert property (@(posedge clk) disable iff (!rst_n)
    psel && penable |-> !$isunknown(pready))
    else $error("tb_regs: PREADY unknown in the access phase");
  rdata_known : assert property (@(posedge clk) disable iff (!rst_n)
    psel && penable && pready && !pwrite |-> !$isunknown(prdata))
    else $error("tb_regs: PRDATA unknown on a read");
  irq_known : assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(irq))
    else $error("tb_regs: irq_o unknown");
  outputs_known : assert property (@(posedge clk) disable iff (!rst_n)
    !$isunknown({ctx_bound, heap_init, epoch_wr}))
    else $error("tb_regs: a control output is unknown");

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    cycle          = 0;
    passed         = 0;
    failed         = 0;
    heap_init_seen = 0;
    section        = "power-on reset";
    build_map();
    idle_inputs();
    repeat (4) @(negedge clk);
    reset_model();
    leave_reset();

    test_reset_values();
    test_map();
    test_readback();
    test_status_inputs();
    test_epoch();
    test_heap_control();
    test_queue();
    test_errors();
    test_irq();
    test_counters();
    test_queue_random();
    test_reset_mid_traffic();
    test_queue();

    settle();
    $display("tb_regs: %0d passed, %0d failed", passed, failed);
    if (failed != 0 || passed == 0) $error("tb_regs FAILED");
    $finish;
  end

endmodule
