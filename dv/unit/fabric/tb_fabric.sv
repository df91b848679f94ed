// =============================================================================
// tb_fabric.sv : AXI fabric routing, ordering and arbitration test
// =============================================================================
`timescale 1ns / 1ps

module tb_fabric;

  import tpz_pkg::*;

  localparam int unsigned NUM_CLIENTS  = 6;
  localparam int unsigned RT_CLIENT    = 5;
  localparam int unsigned NUM_PORTS    = 2;
  localparam int unsigned HP_PORT      = 0;
  localparam int unsigned RT_PORT      = 1;
  localparam int unsigned NUM_IDS      = 1 << AXI_ID_W;
  localparam int unsigned STRB_W       = RT_DATA_W / 8;
  localparam int unsigned W_WAITING    = 8;
  localparam int unsigned RT_RUN_MAX   = 3;
  localparam int unsigned WAIT_SLACK   = 4;
  localparam int unsigned REPORT_LIMIT = 30;
  localparam longint      WATCHDOG     = 600000;

  typedef struct {
    logic [AXI_ID_W-1:0] id;
    logic [ADDR_W-1:0]   addr;
    int unsigned         len;
    int unsigned         client;
    longint              born;
    longint              due;
    int unsigned         beat;
  } burst_t;

  typedef struct {
    logic [RT_DATA_W-1:0] data;
    logic [STRB_W-1:0]    strb;
    logic                 last;
  } w_beat_t;

  // Per-phase knobs
  typedef struct {
    int unsigned bursts;         // bursts per client and direction
    int unsigned issue_pct;
    int unsigned rt_issue_pct;
    int unsigned len_max;
    int unsigned w_gap_pct;
    int unsigned b_ready_pct;
    int unsigned r_ready_pct;
    int unsigned aw_ready_pct;
    int unsigned w_ready_pct;
    int unsigned ar_ready_pct;
    int unsigned resp_pct;       // memory response beats per hundred clocks
    int unsigned latency_max;
    bit          interleave;
    bit          heap_single;    // heap-side writes of one beat
  } knobs_t;

  logic clk;
  logic rst_n;

  axi_hp_req_t [4:0] hp_client_req;
  axi_hp_rsp_t [4:0] hp_client_rsp;
  axi_rt_req_t       rt_client_req;
  axi_rt_rsp_t       rt_client_rsp;
  axi_hp_req_t       hp_req;
  axi_hp_rsp_t       hp_rsp;
  axi_rt_req_t       rtp_req;
  axi_rt_rsp_t       rtp_rsp;

  // ---------------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------------
  tpz_axi_fabric u_dut (
    .clk_i      (clk),
    .rst_ni     (rst_n),
    .lw_req_i   (hp_client_req[0]),
    .lw_rsp_o   (hp_client_rsp[0]),
    .heap_req_i (hp_client_req[1]),
    .heap_rsp_o (hp_client_rsp[1]),
    .lr_req_i   (hp_client_req[2]),
    .lr_rsp_o   (hp_client_rsp[2]),
    .vtx_req_i  (hp_client_req[3]),
    .vtx_rsp_o  (hp_client_rsp[3]),
    .bm_req_i   (hp_client_req[4]),
    .bm_rsp_o   (hp_client_rsp[4]),
    .rt_req_i   (rt_client_req),
    .rt_rsp_o   (rt_client_rsp),
    .hp_req_o   (hp_req),
    .hp_rsp_i   (hp_rsp),
    .rtp_req_o  (rtp_req),
    .rtp_rsp_i  (rtp_rsp)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // ---------------------------------------------------------------------------
  // Uniform views of the clients and ports
  // ---------------------------------------------------------------------------
  // Data is carried at the render-target width and cut to each port's width.
  logic    [NUM_CLIENTS-1:0]                cl_aw_valid;
  axi_ax_t [NUM_CLIENTS-1:0]                cl_aw;
  logic    [NUM_CLIENTS-1:0]                cl_w_valid;
  logic    [NUM_CLIENTS-1:0][RT_DATA_W-1:0] cl_w_data;
  logic    [NUM_CLIENTS-1:0][STRB_W-1:0]    cl_w_strb;
  logic    [NUM_CLIENTS-1:0]                cl_w_last;
  logic    [NUM_CLIENTS-1:0]                cl_b_ready;
  logic    [NUM_CLIENTS-1:0]                cl_ar_valid;
  axi_ax_t [NUM_CLIENTS-1:0]                cl_ar;
  logic    [NUM_CLIENTS-1:0]                cl_r_ready;

  logic    [NUM_CLIENTS-1:0]                cl_aw_ready;
  logic    [NUM_CLIENTS-1:0]                cl_w_ready;
  logic    [NUM_CLIENTS-1:0]                cl_b_valid;
  axi_b_t  [NUM_CLIENTS-1:0]                cl_b;
  logic    [NUM_CLIENTS-1:0]                cl_ar_ready;
  logic    [NUM_CLIENTS-1:0]                cl_r_valid;
  logic    [NUM_CLIENTS-1:0][AXI_ID_W-1:0]  cl_r_id;
  logic    [NUM_CLIENTS-1:0][RT_DATA_W-1:0] cl_r_data;
  axi_resp_e [NUM_CLIENTS-1:0]              cl_r_resp;
  logic    [NUM_CLIENTS-1:0]                cl_r_last;

  logic    [NUM_PORTS-1:0]                  mp_aw_valid;
  axi_ax_t [NUM_PORTS-1:0]                  mp_aw;
  logic    [NUM_PORTS-1:0]                  mp_w_valid;
  logic    [NUM_PORTS-1:0][RT_DATA_W-1:0]   mp_w_data;
  logic    [NUM_PORTS-1:0][STRB_W-1:0]      mp_w_strb;
  logic    [NUM_PORTS-1:0]                  mp_w_last;
  logic    [NUM_PORTS-1:0]                  mp_b_ready;
  logic    [NUM_PORTS-1:0]                  mp_ar_valid;
  axi_ax_t [NUM_PORTS-1:0]                  mp_ar;
  logic    [NUM_PORTS-1:0]                  mp_r_ready;

  logic    [NUM_PORTS-1:0]                  mp_aw_ready;
  logic    [NUM_PORTS-1:0]                  mp_w_ready;
  logic    [NUM_PORTS-1:0]                  mp_b_valid;
  axi_b_t  [NUM_PORTS-1:0]                  mp_b;
  logic    [NUM_PORTS-1:0]                  mp_ar_ready;
  logic    [NUM_PORTS-1:0]                  mp_r_valid;
  logic    [NUM_PORTS-1:0][AXI_ID_W-1:0]    mp_r_id;
  logic    [NUM_PORTS-1:0][RT_DATA_W-1:0]   mp_r_data;
  axi_resp_e [NUM_PORTS-1:0]                mp_r_resp;
  logic    [NUM_PORTS-1:0]                  mp_r_last;

  for (genvar c = 0; c < RT_CLIENT; c++) begin : g_hp_client
    assign hp_client_req[c].aw_valid = cl_aw_valid[c];
    assign hp_client_req[c].aw       = cl_aw[c];
    assign hp_client_req[c].w_valid  = cl_w_valid[c];
    assign hp_client_req[c].w.data   = cl_w_data[c][HP_DATA_W-1:0];
    assign hp_client_req[c].w.strb   = cl_w_strb[c][HP_DATA_W/8-1:0];
    assign hp_client_req[c].w.last   = cl_w_last[c];
    assign hp_client_req[c].b_ready  = cl_b_ready[c];
    assign hp_client_req[c].ar_valid = cl_ar_valid[c];
    assign hp_client_req[c].ar       = cl_ar[c];
    assign hp_client_req[c].r_ready  = cl_r_ready[c];
    assign cl_aw_ready[c] = hp_client_rsp[c].aw_ready;
    assign cl_w_ready[c]  = hp_client_rsp[c].w_ready;
    assign cl_b_valid[c]  = hp_client_rsp[c].b_valid;
    assign cl_b[c]        = hp_client_rsp[c].b;
    assign cl_ar_ready[c] = hp_client_rsp[c].ar_ready;
    assign cl_r_valid[c]  = hp_client_rsp[c].r_valid;
    assign cl_r_id[c]     = hp_client_rsp[c].r.id;
    assign cl_r_data[c]   = RT_DATA_W'(hp_client_rsp[c].r.data);
    assign cl_r_resp[c]   = hp_client_rsp[c].r.resp;
    assign cl_r_last[c]   = hp_client_rsp[c].r.last;
  end

  assign rt_client_req.aw_valid = cl_aw_valid[RT_CLIENT];
  assign rt_client_req.aw       = cl_aw[RT_CLIENT];
  assign rt_client_req.w_valid  = cl_w_valid[RT_CLIENT];
  assign rt_client_req.w.data   = cl_w_data[RT_CLIENT];
  assign rt_client_req.w.strb   = cl_w_strb[RT_CLIENT];
  assign rt_client_req.w.last   = cl_w_last[RT_CLIENT];
  assign rt_client_req.b_ready  = cl_b_ready[RT_CLIENT];
  assign rt_client_req.ar_valid = cl_ar_valid[RT_CLIENT];
  assign rt_client_req.ar       = cl_ar[RT_CLIENT];
  assign rt_client_req.r_ready  = cl_r_ready[RT_CLIENT];
  assign cl_aw_ready[RT_CLIENT] = rt_client_rsp.aw_ready;
  assign cl_w_ready[RT_CLIENT]  = rt_client_rsp.w_ready;
  assign cl_b_valid[RT_CLIENT]  = rt_client_rsp.b_valid;
  assign cl_b[RT_CLIENT]        = rt_client_rsp.b;
  assign cl_ar_ready[RT_CLIENT] = rt_client_rsp.ar_ready;
  assign cl_r_valid[RT_CLIENT]  = rt_client_rsp.r_valid;
  assign cl_r_id[RT_CLIENT]     = rt_client_rsp.r.id;
  assign cl_r_data[RT_CLIENT]   = rt_client_rsp.r.data;
  assign cl_r_resp[RT_CLIENT]   = rt_client_rsp.r.resp;
  assign cl_r_last[RT_CLIENT]   = rt_client_rsp.r.last;

  assign mp_aw_valid[HP_PORT] = hp_req.aw_valid;
  assign mp_aw[HP_PORT]       = hp_req.aw;
  assign mp_w_valid[HP_PORT]  = hp_req.w_valid;
  assign mp_w_data[HP_PORT]   = RT_DATA_W'(hp_req.w.data);
  assign mp_w_strb[HP_PORT]   = STRB_W'(hp_req.w.strb);
  assign mp_w_last[HP_PORT]   = hp_req.w.last;
  assign mp_b_ready[HP_PORT]  = hp_req.b_ready;
  assign mp_ar_valid[HP_PORT] = hp_req.ar_valid;
  assign mp_ar[HP_PORT]       = hp_req.ar;
  assign mp_r_ready[HP_PORT]  = hp_req.r_ready;
  assign hp_rsp.aw_ready = mp_aw_ready[HP_PORT];
  assign hp_rsp.w_ready  = mp_w_ready[HP_PORT];
  assign hp_rsp.b_valid  = mp_b_valid[HP_PORT];
  assign hp_rsp.b        = mp_b[HP_PORT];
  assign hp_rsp.ar_ready = mp_ar_ready[HP_PORT];
  assign hp_rsp.r_valid  = mp_r_valid[HP_PORT];
  assign hp_rsp.r.id     = mp_r_id[HP_PORT];
  assign hp_rsp.r.data   = mp_r_data[HP_PORT][HP_DATA_W-1:0];
  assign hp_rsp.r.resp   = mp_r_resp[HP_PORT];
  assign hp_rsp.r.last   = mp_r_last[HP_PORT];

  assign mp_aw_valid[RT_PORT] = rtp_req.aw_valid;
  assign mp_aw[RT_PORT]       = rtp_req.aw;
  assign mp_w_valid[RT_PORT]  = rtp_req.w_valid;
  assign mp_w_data[RT_PORT]   = rtp_req.w.data;
  assign mp_w_strb[RT_PORT]   = rtp_req.w.strb;
  assign mp_w_last[RT_PORT]   = rtp_req.w.last;
  assign mp_b_ready[RT_PORT]  = rtp_req.b_ready;
  assign mp_ar_valid[RT_PORT] = rtp_req.ar_valid;
  assign mp_ar[RT_PORT]       = rtp_req.ar;
  assign mp_r_ready[RT_PORT]  = rtp_req.r_ready;
  assign rtp_rsp.aw_ready = mp_aw_ready[RT_PORT];
  assign rtp_rsp.w_ready  = mp_w_ready[RT_PORT];
  assign rtp_rsp.b_valid  = mp_b_valid[RT_PORT];
  assign rtp_rsp.b        = mp_b[RT_PORT];
  assign rtp_rsp.ar_ready = mp_ar_ready[RT_PORT];
  assign rtp_rsp.r_valid  = mp_r_valid[RT_PORT];
  assign rtp_rsp.r.id     = mp_r_id[RT_PORT];
  assign rtp_rsp.r.data   = mp_r_data[RT_PORT];
  assign rtp_rsp.r.resp   = mp_r_resp[RT_PORT];
  assign rtp_rsp.r.last   = mp_r_last[RT_PORT];

  // ---------------------------------------------------------------------------
  // Test state
  // ---------------------------------------------------------------------------
  longint      cycle;
  longint      passed;
  longint      failed;
  knobs_t      knobs;
  bit          issuing;

  // Clients
  int unsigned aw_issued_count[NUM_CLIENTS];
  int unsigned ar_issued_count[NUM_CLIENTS];
  burst_t      aw_pending     [NUM_CLIENTS];
  burst_t      w_queue        [NUM_CLIENTS][$];
  burst_t      r_expect       [NUM_IDS][$];
  burst_t      b_expect       [NUM_IDS][$];
  burst_t      aw_flight      [logic [ADDR_W-1:0]];
  burst_t      ar_flight      [logic [ADDR_W-1:0]];
  int unsigned address_count;

  // Memory ports
  burst_t      mem_w_order    [NUM_PORTS][$];
  w_beat_t     mem_w_beats    [NUM_PORTS][$];
  burst_t      mem_b_list     [NUM_PORTS][$];
  burst_t      mem_r_list     [NUM_PORTS][$];
  int          mem_r_current  [NUM_PORTS];

  // Arbitration measurements on the Base build's single port
  int unsigned rt_run         [2];
  bit          shown          [2];
  longint      grants_rt      [2];
  longint      grants_heap    [2];
  bit          measuring;
  bit          judge_priority;
  longint      rt_latency_max [2];
  int unsigned w_waiting_max;
  int unsigned w_out_max;
  bit          w_taken        [logic [ADDR_W-1:0]];
  int unsigned rt_reads_out;
  int unsigned rt_reads_max;

  function automatic void fail(string message);
    failed++;
    if (failed <= REPORT_LIMIT) $display("tb_fabric: FAIL [%0d] %s", cycle, message);
  endfunction

  function automatic void check(bit ok, string message);
    if (ok) passed++;
    else fail(message);
  endfunction

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  function automatic bit chance(int unsigned percent);
    return $urandom_range(99) < percent;
  endfunction

  function automatic int unsigned client_width(int unsigned client);
    return client == RT_CLIENT ? RT_DATA_W : HP_DATA_W;
  endfunction

  function automatic int unsigned port_width(int unsigned port);
    return port == RT_PORT ? RT_DATA_W : HP_DATA_W;
  endfunction

  function automatic logic [RT_DATA_W-1:0] width_mask(int unsigned width);
    return width == RT_DATA_W ? '1 : (RT_DATA_W'(1) << width) - 1;
  endfunction

  function automatic axi_class_e read_class(int unsigned client);
    return client == RT_CLIENT ? CLS_RT_LOAD : axi_class_e'(client);
  endfunction

  function automatic axi_class_e write_class(int unsigned client);
    return client == RT_CLIENT ? CLS_RT_STORE : axi_class_e'(client);
  endfunction

  function automatic bit client_writes(int unsigned client);
    return !(client inside {CLS_LIST_READ, CLS_VERTEX});
  endfunction

  function automatic bit is_rt(logic [AXI_ID_W-1:0] id);
    return id[AXI_ID_W-1-:AXI_CLASS_W] inside {CLS_RT_LOAD, CLS_RT_STORE};
  endfunction

  // In the Base build every class uses the heap port
  function automatic int unsigned port_of(logic [AXI_ID_W-1:0] id);
    return (WIDE && is_rt(id)) ? RT_PORT : HP_PORT;
  endfunction

  function automatic logic [31:0] mix(logic [31:0] x);
    x ^= x >> 16;
    x *= 32'h7feb352d;
    x ^= x >> 15;
    x *= 32'h846ca68b;
    x ^= x >> 16;
    return x;
  endfunction

  // Data, strobes and responses are functions of the unique burst address
  function automatic logic [RT_DATA_W-1:0] beat_data(logic [ADDR_W-1:0] addr, int unsigned beat,
                                                      bit write);
    logic [RT_DATA_W-1:0] data;
    for (int i = 0; i < RT_DATA_W / 32; i++)
      data[i*32+:32] = mix(addr[31:0] ^ mix({addr[39:32], 8'(beat), 8'(i), 7'd0, write}));
    return data;
  endfunction

  function automatic logic [STRB_W-1:0] beat_strb(logic [ADDR_W-1:0] addr, int unsigned beat);
    logic [31:0] hash = mix(addr[31:0] ^ {8'(beat), 24'h5a5a5a});
    if (hash[31:30] != 2'b00) return '1;
    return STRB_W'(mix(hash));
  endfunction

  function automatic axi_resp_e burst_resp(logic [ADDR_W-1:0] addr, bit write);
    logic [31:0] hash = mix(addr[31:0] ^ {addr[39:32], 23'h0, write});
    case (hash[4:0])
      5'd0:    return RESP_SLVERR;
      5'd1:    return RESP_DECERR;
      default: return RESP_OKAY;
    endcase
  endfunction

  // Address: class, direction, a running count and a page offset, so every
  // burst address is unique and no burst crosses 4 KB.
  function automatic burst_t new_burst(int unsigned client, bit write);
    burst_t      burst;
    int unsigned bytes = client_width(client) / 8;
    int unsigned page_beats = PAGE_BYTES / bytes;
    int unsigned offset;
    axi_class_e  cls = write ? write_class(client) : read_class(client);

    burst.len = $urandom_range(0, knobs.len_max < page_beats - 1 ? knobs.len_max : page_beats - 1);
    if (write && knobs.heap_single && client != RT_CLIENT) burst.len = 0;
    offset = $urandom_range(0, page_beats - burst.len - 1) * bytes;
    address_count++;
    burst.addr   = {1'b0, 3'(cls), write, 23'(address_count), 12'(offset)};
    burst.id     = {cls, AXI_SUB_W'($urandom())};
    burst.client = client;
    burst.born   = cycle;
    burst.due    = 0;
    burst.beat   = 0;
    return burst;
  endfunction

  function automatic axi_ax_t ax_of(burst_t burst);
    axi_ax_t ax;
    ax.id   = burst.id;
    ax.addr = burst.addr;
    ax.len  = 8'(burst.len);
    ax.size = 3'($clog2(client_width(burst.client) / 8));
    return ax;
  endfunction

  // A candidate is the oldest burst of its ID whose latency has elapsed
  function automatic int pick(burst_t list[$]);
    bit [NUM_IDS-1:0] seen = '0;
    int               candidates[$];
    foreach (list[i]) begin
      if (seen[list[i].id]) continue;
      seen[list[i].id] = 1'b1;
      if (list[i].due <= cycle) candidates.push_back(i);
    end
    if (candidates.size() == 0) return -1;
    return candidates[$urandom_range(0, candidates.size() - 1)];
  endfunction

  function automatic longint oldest_waiting(bit write, bit rt);
    longint oldest = -1;
    if (write) begin
      foreach (aw_flight[addr])
        if (is_rt(aw_flight[addr].id) == rt && (oldest < 0 || aw_flight[addr].born < oldest))
          oldest = aw_flight[addr].born;
    end else begin
      foreach (ar_flight[addr])
        if (is_rt(ar_flight[addr].id) == rt && (oldest < 0 || ar_flight[addr].born < oldest))
          oldest = ar_flight[addr].born;
    end
    return oldest;
  endfunction

  function automatic bit traffic_left();
    if (aw_flight.size() != 0 || ar_flight.size() != 0) return 1'b1;
    for (int c = 0; c < NUM_CLIENTS; c++) if (w_queue[c].size() != 0) return 1'b1;
    for (int i = 0; i < NUM_IDS; i++)
      if (r_expect[i].size() != 0 || b_expect[i].size() != 0) return 1'b1;
    for (int p = 0; p < NUM_PORTS; p++)
      if (mem_w_order[p].size() != 0 || mem_w_beats[p].size() != 0 ||
          mem_b_list[p].size() != 0 || mem_r_list[p].size() != 0)
        return 1'b1;
    return 1'b0;
  endfunction

  function automatic bit quota_left();
    for (int c = 0; c < NUM_CLIENTS; c++) begin
      if (ar_issued_count[c] < knobs.bursts) return 1'b1;
      if (client_writes(c) && aw_issued_count[c] < knobs.bursts) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic void clear_state();
    for (int c = 0; c < NUM_CLIENTS; c++) begin
      w_queue[c].delete();
      aw_issued_count[c] = 0;
      ar_issued_count[c] = 0;
    end
    for (int i = 0; i < NUM_IDS; i++) begin
      r_expect[i].delete();
      b_expect[i].delete();
    end
    aw_flight.delete();
    w_taken.delete();
    ar_flight.delete();
    for (int p = 0; p < NUM_PORTS; p++) begin
      mem_w_order[p].delete();
      mem_w_beats[p].delete();
      mem_b_list[p].delete();
      mem_r_list[p].delete();
      mem_r_current[p] = -1;
    end
    rt_run       = '{0, 0};
    shown        = '{0, 0};
    rt_reads_out = 0;
  endfunction

  // ---------------------------------------------------------------------------
  // Arbitration checks, Base build
  // ---------------------------------------------------------------------------
  // Each request is judged in the clock it first appears on the port. A
  // request counts as waiting once it has been presented for WAIT_SLACK
  // clocks, which covers the fabric's own input and output registers. The
  // fabric may choose its next request while the port stalls, so priority to
  // render-target requests is judged only in phases whose memory never stalls
  // an address.
  function automatic void note_grant(int unsigned channel, burst_t burst);
    bit     write = channel == 0;
    longint heap_since = oldest_waiting(write, 1'b0);
    longint rt_since = oldest_waiting(write, 1'b1);
    string  name = write ? "AW" : "AR";

    if (WIDE) return;
    if (is_rt(burst.id)) begin
      rt_run[channel]++;
      if (measuring) grants_rt[channel]++;
      if (rt_run[channel] > RT_RUN_MAX && heap_since >= 0 && heap_since + WAIT_SLACK <= cycle)
        fail($sformatf("%s: render-target grant %0d in a row while a heap-side request waits since %0d",
                       name, rt_run[channel], heap_since));
      else passed++;
      if (measuring && cycle - burst.born > rt_latency_max[channel])
        rt_latency_max[channel] = cycle - burst.born;
    end else begin
      if (measuring) grants_heap[channel]++;
      if (judge_priority && rt_run[channel] < RT_RUN_MAX && rt_since >= 0 &&
          rt_since + WAIT_SLACK <= cycle &&
          (write || rt_reads_out < RT_READS_MAX))
        fail($sformatf("%s: heap-side grant after %0d render-target grants while a render-target request waits since %0d",
                       name, rt_run[channel], rt_since));
      else passed++;
      rt_run[channel] = 0;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Clients and memory, one clock at a time
  // ---------------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cl_aw_valid <= '0;
      cl_w_valid  <= '0;
      cl_ar_valid <= '0;
      cl_b_ready  <= '0;
      cl_r_ready  <= '0;
      mp_aw_ready <= '0;
      mp_w_ready  <= '0;
      mp_ar_ready <= '0;
      mp_b_valid  <= '0;
      mp_r_valid  <= '0;
    end else begin
      // Client side
      for (int c = 0; c < NUM_CLIENTS; c++) begin
        automatic int unsigned width = client_width(c);
        automatic int unsigned rate = c == RT_CLIENT ? knobs.rt_issue_pct : knobs.issue_pct;

        // Write address
        if (cl_aw_valid[c] && cl_aw_ready[c]) w_queue[c].push_back(aw_pending[c]);
        if (!cl_aw_valid[c] || cl_aw_ready[c]) begin
          if (issuing && client_writes(c) && aw_issued_count[c] < knobs.bursts && chance(rate)) begin
            automatic burst_t burst = new_burst(c, 1'b1);
            aw_flight[burst.addr] = burst;
            aw_pending[c] = burst;
            b_expect[burst.id].push_back(burst);
            aw_issued_count[c]++;
            cl_aw_valid[c] <= 1'b1;
            cl_aw[c]       <= ax_of(burst);
          end else begin
            cl_aw_valid[c] <= 1'b0;
          end
        end

        // Write data, only for bursts whose address was taken
        if (cl_w_valid[c] && cl_w_ready[c]) begin
          w_queue[c][0].beat++;
          if (w_queue[c][0].beat > w_queue[c][0].len) begin
            w_taken[w_queue[c][0].addr] = 1'b1;
            void'(w_queue[c].pop_front());
          end
        end
        if (!cl_w_valid[c] || cl_w_ready[c]) begin
          if (w_queue[c].size() != 0 && !chance(knobs.w_gap_pct)) begin
            automatic burst_t burst = w_queue[c][0];
            cl_w_valid[c] <= 1'b1;
            cl_w_data[c]  <= beat_data(burst.addr, burst.beat, 1'b1) & width_mask(width);
            cl_w_strb[c]  <= beat_strb(burst.addr, burst.beat) & STRB_W'(width_mask(width / 8));
            cl_w_last[c]  <= burst.beat == burst.len;
          end else begin
            cl_w_valid[c] <= 1'b0;
          end
        end

        // Read address
        if (!cl_ar_valid[c] || cl_ar_ready[c]) begin
          if (issuing && ar_issued_count[c] < knobs.bursts && chance(rate)) begin
            automatic burst_t burst = new_burst(c, 1'b0);
            ar_flight[burst.addr] = burst;
            r_expect[burst.id].push_back(burst);
            ar_issued_count[c]++;
            cl_ar_valid[c] <= 1'b1;
            cl_ar[c]       <= ax_of(burst);
          end else begin
            cl_ar_valid[c] <= 1'b0;
          end
        end

        // Write response
        if (cl_b_valid[c] && cl_b_ready[c]) begin
          automatic logic [AXI_ID_W-1:0] id = cl_b[c].id;
          if (id[AXI_ID_W-1-:AXI_CLASS_W] != write_class(c) || !client_writes(c)) begin
            fail($sformatf("client %0d got a write response with ID %02h", c, id));
          end else if (b_expect[id].size() == 0) begin
            fail($sformatf("client %0d got a write response with ID %02h and none outstanding",
                           c, id));
          end else begin
            automatic burst_t burst = b_expect[id].pop_front();
            check(cl_b[c].resp == burst_resp(burst.addr, 1'b1),
                  $sformatf("client %0d write %010h response %0d, memory gave %0d", c,
                            burst.addr, cl_b[c].resp, burst_resp(burst.addr, 1'b1)));
          end
        end
        cl_b_ready[c] <= chance(knobs.b_ready_pct);

        // Read data
        if (cl_r_valid[c] && cl_r_ready[c]) begin
          automatic logic [AXI_ID_W-1:0] id = cl_r_id[c];
          if (id[AXI_ID_W-1-:AXI_CLASS_W] != read_class(c)) begin
            fail($sformatf("client %0d got read data with ID %02h", c, id));
          end else if (r_expect[id].size() == 0) begin
            fail($sformatf("client %0d got read data with ID %02h and none outstanding", c, id));
          end else begin
            automatic burst_t burst = r_expect[id][0];
            automatic logic [RT_DATA_W-1:0] expected = beat_data(burst.addr, burst.beat, 1'b0) &
                                             width_mask(width);
            check((cl_r_data[c] & width_mask(width)) == expected &&
                  cl_r_resp[c] == burst_resp(burst.addr, 1'b0) &&
                  cl_r_last[c] == (burst.beat == burst.len),
                  $sformatf("client %0d read %010h beat %0d: data %s, resp %0d/%0d, last %0d/%0d",
                            c, burst.addr, burst.beat,
                            (cl_r_data[c] & width_mask(width)) == expected ? "ok" : "wrong",
                            cl_r_resp[c], burst_resp(burst.addr, 1'b0), cl_r_last[c],
                            burst.beat == burst.len));
            r_expect[id][0].beat++;
            if (burst.beat == burst.len) void'(r_expect[id].pop_front());
          end
        end
        cl_r_ready[c] <= chance(knobs.r_ready_pct);
      end

      // Arbitration, judged on the heap port when a request first appears
      if (mp_aw_valid[HP_PORT] && !shown[0] && aw_flight.exists(mp_aw[HP_PORT].addr))
        note_grant(0, aw_flight[mp_aw[HP_PORT].addr]);
      if (mp_ar_valid[HP_PORT] && !shown[1] && ar_flight.exists(mp_ar[HP_PORT].addr))
        note_grant(1, ar_flight[mp_ar[HP_PORT].addr]);
      shown[0] = mp_aw_valid[HP_PORT] && !mp_aw_ready[HP_PORT];
      shown[1] = mp_ar_valid[HP_PORT] && !mp_ar_ready[HP_PORT];

      // Memory side
      for (int p = 0; p < NUM_PORTS; p++) begin
        automatic int unsigned width = port_width(p);

        // Write address
        if (mp_aw_valid[p] && mp_aw_ready[p]) begin
          automatic axi_ax_t ax = mp_aw[p];
          if (!aw_flight.exists(ax.addr)) begin
            fail($sformatf("port %0d write address %010h ID %02h was never issued or came twice",
                           p, ax.addr, ax.id));
          end else begin
            automatic burst_t burst = aw_flight[ax.addr];
            check(ax.id == burst.id && ax.len == burst.len &&
                  ax.size == $clog2(width / 8) && port_of(ax.id) == p,
                  $sformatf("port %0d write address %010h: ID %02h/%02h len %0d/%0d size %0d",
                            p, ax.addr, ax.id, burst.id, ax.len, burst.len, ax.size));
            aw_flight.delete(ax.addr);
            burst.beat = 0;
            mem_w_order[p].push_back(burst);
          end
        end
        mp_aw_ready[p] <= chance(knobs.aw_ready_pct);

        // Write data, matched to the addresses in the order they left
        if (mp_w_valid[p] && mp_w_ready[p]) begin
          w_beat_t beat;
          beat.data = mp_w_data[p];
          beat.strb = mp_w_strb[p];
          beat.last = mp_w_last[p];
          mem_w_beats[p].push_back(beat);
        end
        while (mem_w_beats[p].size() != 0 && mem_w_order[p].size() != 0) begin
          automatic w_beat_t beat = mem_w_beats[p].pop_front();
          automatic burst_t burst = mem_w_order[p][0];
          automatic logic [RT_DATA_W-1:0] data = beat_data(burst.addr, burst.beat, 1'b1) & width_mask(width);
          automatic logic [STRB_W-1:0] strb = beat_strb(burst.addr, burst.beat) &
                                    STRB_W'(width_mask(width / 8));
          check(beat.data == data && beat.strb == strb && beat.last == (burst.beat == burst.len),
                $sformatf("port %0d write %010h beat %0d: data %s, strobes %s, last %0d/%0d", p,
                          burst.addr, burst.beat, beat.data == data ? "ok" : "wrong",
                          beat.strb == strb ? "ok" : "wrong", beat.last, burst.beat == burst.len));
          mem_w_order[p][0].beat++;
          if (burst.beat == burst.len) begin
            burst = mem_w_order[p].pop_front();
            w_taken.delete(burst.addr);
            burst.due = cycle + $urandom_range(0, knobs.latency_max);
            mem_b_list[p].push_back(burst);
          end
        end
        begin
          automatic int unsigned waiting = 0;
          foreach (mem_w_order[p][i]) if (!w_taken.exists(mem_w_order[p][i].addr)) waiting++;
          if (mem_w_order[p].size() > w_out_max) w_out_max = mem_w_order[p].size();
          if (waiting > w_waiting_max && p == HP_PORT) w_waiting_max = waiting;
          // The Wide build's render-target port has one client and no write order to keep
          if (waiting > W_WAITING && p == HP_PORT)
            fail($sformatf("port %0d has %0d write bursts sent whose data the client has not given",
                           p, waiting));
        end
        mp_w_ready[p] <= chance(knobs.w_ready_pct);

        // Write response, any order across IDs
        if (mp_b_valid[p] && mp_b_ready[p]) mp_b_valid[p] <= 1'b0;
        if ((!mp_b_valid[p] || mp_b_ready[p]) && chance(knobs.resp_pct)) begin
          automatic int index = pick(mem_b_list[p]);
          if (index >= 0) begin
            automatic burst_t burst = mem_b_list[p][index];
            mem_b_list[p].delete(index);
            mp_b_valid[p]   <= 1'b1;
            mp_b[p].id      <= burst.id;
            mp_b[p].resp    <= burst_resp(burst.addr, 1'b1);
          end
        end

        // Read address
        if (mp_ar_valid[p] && mp_ar_ready[p]) begin
          automatic axi_ax_t ax = mp_ar[p];
          if (!ar_flight.exists(ax.addr)) begin
            fail($sformatf("port %0d read address %010h ID %02h was never issued or came twice",
                           p, ax.addr, ax.id));
          end else begin
            automatic burst_t burst = ar_flight[ax.addr];
            check(ax.id == burst.id && ax.len == burst.len &&
                  ax.size == $clog2(width / 8) && port_of(ax.id) == p,
                  $sformatf("port %0d read address %010h: ID %02h/%02h len %0d/%0d size %0d",
                            p, ax.addr, ax.id, burst.id, ax.len, burst.len, ax.size));
            ar_flight.delete(ax.addr);
            if (is_rt(burst.id)) rt_reads_out++;
            if (rt_reads_out > rt_reads_max) rt_reads_max = rt_reads_out;
            burst.beat = 0;
            burst.due  = cycle + $urandom_range(1, knobs.latency_max + 1);
            mem_r_list[p].push_back(burst);
          end
        end
        mp_ar_ready[p] <= chance(knobs.ar_ready_pct);

        // Read data, any order across IDs, interleaved when enabled
        if (mp_r_valid[p] && mp_r_ready[p]) begin
          automatic int index = mem_r_current[p];
          mem_r_list[p][index].beat++;
          if (mem_r_list[p][index].beat > mem_r_list[p][index].len) begin
            if (is_rt(mem_r_list[p][index].id)) rt_reads_out--;
            mem_r_list[p].delete(index);
          end
          mem_r_current[p] = -1;
          mp_r_valid[p] <= 1'b0;
        end
        if ((!mp_r_valid[p] || mp_r_ready[p]) && chance(knobs.resp_pct)) begin
          automatic int index = -1;
          if (!knobs.interleave)
            for (int i = 0; i < mem_r_list[p].size(); i++) if (mem_r_list[p][i].beat != 0) index = i;
          if (index < 0) index = pick(mem_r_list[p]);
          if (index >= 0) begin
            automatic burst_t burst = mem_r_list[p][index];
            mem_r_current[p] = index;
            mp_r_valid[p]    <= 1'b1;
            mp_r_id[p]       <= burst.id;
            mp_r_data[p]     <= beat_data(burst.addr, burst.beat, 1'b0) & width_mask(width);
            mp_r_resp[p]     <= burst_resp(burst.addr, 1'b0);
            mp_r_last[p]     <= burst.beat == burst.len;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Protocol assertions
  // ---------------------------------------------------------------------------
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port_checks
    port_aw_hold : assert property (@(posedge clk) disable iff (!rst_n)
      mp_aw_valid[p] && !mp_aw_ready[p] |=> mp_aw_valid[p] && $stable(mp_aw[p]))
      else $error("tb_fabric: port %0d AW changed before it was taken", p);
    port_w_hold : assert property (@(posedge clk) disable iff (!rst_n)
      mp_w_valid[p] && !mp_w_ready[p] |=> mp_w_valid[p] &&
        $stable({mp_w_data[p], mp_w_strb[p], mp_w_last[p]}))
      else $error("tb_fabric: port %0d W changed before it was taken", p);
    port_ar_hold : assert property (@(posedge clk) disable iff (!rst_n)
      mp_ar_valid[p] && !mp_ar_ready[p] |=> mp_ar_valid[p] && $stable(mp_ar[p]))
      else $error("tb_fabric: port %0d AR changed before it was taken", p);
    port_valid_known : assert property (@(posedge clk) disable iff (!rst_n)
      !$isunknown({mp_aw_valid[p], mp_w_valid[p], mp_ar_valid[p], mp_b_ready[p], mp_r_ready[p]}))
      else $error("tb_fabric: port %0d handshake signal unknown", p);
    port_idle_in_reset : assert property (@(posedge clk)
      !rst_n |-> !mp_aw_valid[p] && !mp_w_valid[p] && !mp_ar_valid[p])
      else $error("tb_fabric: port %0d valid in reset", p);
  end

  for (genvar c = 0; c < NUM_CLIENTS; c++) begin : g_client_checks
    client_b_hold : assert property (@(posedge clk) disable iff (!rst_n)
      cl_b_valid[c] && !cl_b_ready[c] |=> cl_b_valid[c] && $stable(cl_b[c]))
      else $error("tb_fabric: client %0d B changed before it was taken", c);
    client_r_hold : assert property (@(posedge clk) disable iff (!rst_n)
      cl_r_valid[c] && !cl_r_ready[c] |=> cl_r_valid[c] &&
        $stable({cl_r_id[c], cl_r_data[c], cl_r_resp[c], cl_r_last[c]}))
      else $error("tb_fabric: client %0d R changed before it was taken", c);
    client_valid_known : assert property (@(posedge clk) disable iff (!rst_n)
      !$isunknown({cl_aw_ready[c], cl_w_ready[c], cl_ar_ready[c], cl_b_valid[c], cl_r_valid[c]}))
      else $error("tb_fabric: client %0d handshake signal unknown", c);
    client_idle_in_reset : assert property (@(posedge clk)
      !rst_n |-> !cl_aw_ready[c] && !cl_w_ready[c] && !cl_ar_ready[c] && !cl_b_valid[c] &&
        !cl_r_valid[c])
      else $error("tb_fabric: client %0d handshake active in reset", c);
  end

  // ---------------------------------------------------------------------------
  // Watchdog
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $error("tb_fabric: watchdog expired after %0d cycles", cycle);
      $display("tb_fabric: %0d passed, %0d failed", passed, failed + 1);
      $finish;
    end
  end

  // ---------------------------------------------------------------------------
  // Phases
  // ---------------------------------------------------------------------------
  function automatic knobs_t random_knobs(int unsigned bursts, int unsigned len_max);
    knobs_t k;
    k.bursts       = bursts;
    k.issue_pct    = $urandom_range(10, 60);
    k.rt_issue_pct = $urandom_range(10, 60);
    k.len_max      = len_max;
    k.w_gap_pct    = $urandom_range(0, 40);
    k.b_ready_pct  = $urandom_range(30, 100);
    k.r_ready_pct  = $urandom_range(30, 100);
    k.aw_ready_pct = $urandom_range(30, 100);
    k.w_ready_pct  = $urandom_range(30, 100);
    k.ar_ready_pct = $urandom_range(30, 100);
    k.resp_pct     = $urandom_range(40, 100);
    k.latency_max  = $urandom_range(0, 40);
    k.interleave   = $urandom_range(0, 1);
    k.heap_single  = 1'b0;
    return k;
  endfunction

  task automatic run_phase(string name, knobs_t k);
    longint start = cycle;
    knobs   = k;
    for (int c = 0; c < NUM_CLIENTS; c++) begin
      aw_issued_count[c] = 0;
      ar_issued_count[c] = 0;
    end
    issuing = 1'b1;
    while (quota_left()) @(posedge clk);
    issuing = 1'b0;
    while (traffic_left()) @(posedge clk);
    $display("tb_fabric: phase %s done in %0d cycles", name, cycle - start);
  endtask

  // Everything saturated for a fixed time, then drained
  task automatic run_saturated(string name, knobs_t k, int unsigned cycles);
    knobs         = k;
    knobs.bursts  = 1 << 30;
    grants_rt     = '{0, 0};
    grants_heap   = '{0, 0};
    issuing       = 1'b1;
    repeat (200) @(posedge clk);
    measuring = 1'b1;
    repeat (cycles) @(posedge clk);
    measuring = 1'b0;
    issuing   = 1'b0;
    while (traffic_left()) @(posedge clk);
    if (!WIDE)
      $display("tb_fabric: phase %s grants AW %0d render-target, %0d heap-side, AR %0d, %0d",
               name, grants_rt[0], grants_heap[0], grants_rt[1], grants_heap[1]);
  endtask

  task automatic reset_for(int unsigned cycles);
    @(negedge clk);
    rst_n = 1'b0;
    clear_state();
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
  endtask

  initial begin
    knobs_t k;

    cycle          = 0;
    passed         = 0;
    failed         = 0;
    issuing        = 1'b0;
    measuring      = 1'b0;
    judge_priority = 1'b0;
    address_count  = 0;
    w_waiting_max  = 0;
    w_out_max      = 0;
    rt_reads_max   = 0;
    rt_latency_max = '{0, 0};
    knobs          = random_knobs(0, 0);
    rst_n          = 1'b1;
    #1 rst_n = 1'b0;
    clear_state();
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // Random traffic, short and long bursts
    for (int i = 0; i < 4; i++) run_phase($sformatf("random %0d", i), random_knobs(150, 15));
    run_phase("long bursts", random_knobs(20, 255));

    // Saturation with fast memory
    k = random_knobs(0, 7);
    k.issue_pct    = 100;
    k.rt_issue_pct = 100;
    k.w_gap_pct    = 0;
    k.b_ready_pct  = 100;
    k.r_ready_pct  = 100;
    k.aw_ready_pct = 100;
    k.w_ready_pct  = 100;
    k.ar_ready_pct = 100;
    k.resp_pct     = 100;
    k.latency_max  = 4;
    k.interleave   = 1'b1;
    judge_priority = 1'b1;
    run_saturated("saturated", k, 6000);
    if (!WIDE) begin
      for (int channel = 0; channel < 2; channel++) begin
        automatic longint total = grants_rt[channel] + grants_heap[channel];
        $display("tb_fabric: %s heap-side share under saturation %0d/%0d",
                 channel == 0 ? "AW" : "AR", grants_heap[channel], total);
        // One grant of slack for the edges of the measuring window
        check(total != 0 && 4 * (grants_heap[channel] + 1) >= total,
              $sformatf("%s heap-side share %0d of %0d grants is below a quarter",
                        channel == 0 ? "AW" : "AR", grants_heap[channel], total));
        check(grants_rt[channel] != 0, "no render-target grant under saturation");
      end
    end

    // Heap-side saturated, render-target requests now and then
    k.rt_issue_pct = 5;
    k.heap_single  = 1'b1;
    rt_latency_max = '{0, 0};
    run_saturated("sparse render-target", k, 6000);
    judge_priority = 1'b0;
    if (!WIDE)
      $display("tb_fabric: render-target address latency at most AW %0d, AR %0d clocks",
               rt_latency_max[0], rt_latency_max[1]);

    // Reset in mid-traffic, then traffic from the first clock out of reset
    knobs        = random_knobs(1 << 30, 15);
    issuing      = 1'b1;
    repeat (300) @(posedge clk);
    issuing = 1'b0;
    reset_for(3);
    knobs = random_knobs(100, 15);
    knobs.issue_pct    = 100;
    knobs.rt_issue_pct = 100;
    run_phase("after reset", knobs);
    run_phase("after reset, random", random_knobs(100, 15));

    check(!traffic_left(), "traffic left at the end");
    $display("tb_fabric: at most %0d write bursts on the heap port sent ahead of their client data, %0d on any port ahead of their data on the port",
             w_waiting_max, w_out_max);
    $display("tb_fabric: at most %0d render-target reads outstanding on the port", rt_reads_max);
    $display("tb_fabric: %0d passed, %0d failed", passed, failed);
    if (failed != 0 || passed == 0) $error("tb_fabric FAILED");
    $finish;
  end

endmodule
