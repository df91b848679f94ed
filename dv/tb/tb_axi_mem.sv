// =============================================================================
// tb_axi_mem.sv : AXI4 subordinate memory model with checks
// =============================================================================
`include "tb_assert.svh"

module tb_axi_mem
  import tpz_pkg::*;
  import tb_pkg::*;
#(
    parameter int unsigned       DATA_W  = 128,
    parameter string             NAME    = "m_axi",
    parameter int unsigned       SALT    = 1,
    parameter logic        [7:0] CLASSES = 8'h7f
) (
    input logic     clk_i,
    input logic     rst_ni,
          tb_axi_if bus
);

  localparam int unsigned BYTES = DATA_W / 8;
  localparam int unsigned WORDS = DATA_W / 32;
  localparam logic [2:0] SIZE = 3'($clog2(BYTES));

  typedef struct {
    logic [DATA_W-1:0] data;
    logic [BYTES-1:0]  strb;
    logic              last;
  } w_beat_t;

  tb_random    rng;
  tb_axi_burst aw_queue              [$];
  tb_axi_burst b_queue               [$];
  tb_axi_burst r_queue               [$];
  tb_axi_burst r_current;
  tb_axi_burst b_current;
  w_beat_t     w_beats               [$];
  longint      order_count;

  longint      stat_reads = 0;
  longint      stat_writes = 0;
  longint      stat_errors = 0;
  longint      stat_out_of_order = 0;
  longint      last_b_order = 0;
  longint      last_r_order = 0;

  // Clocks a write response waited beyond its own latency, per class
  longint      b_wait_max            [8];
  longint      b_wait_sum            [8];
  longint      b_count               [8];

  // Injected error, logged for the scene checker
  int          error_fd = 0;
  tb_axi_burst error_burst;
  bit          error_answered = 1'b0;

  // Burst trace of one class, used to place an injected error in time
  int          trace_class = -1;
  int          trace_fd = 0;

  initial begin
    tb_config::load();
    rng = new(tb_config::seed, SALT);
    if ($value$plusargs("MEM_TRACE_CLASS=%d", trace_class)) begin
      trace_fd = $fopen(join_path(tb_config::scene_dir, $sformatf("axi_trace_%s.txt", NAME)), "w");
      if (trace_fd == 0) tb_error($sformatf("%s: cannot write the burst trace", NAME));
    end
  end

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  function automatic int unsigned latency();
    int unsigned cycles = tb_config::mem_lat;
    if (tb_config::mem_reorder) cycles += rng.range(0, tb_config::mem_lat / 2);
    return cycles;
  endfunction

  // axi_error.txt: INJECT cycle W|R id addr beats resp for the failed burst,
  // RESPONSE cycle when the design takes its error, and after a heap error
  // AW cycle id addr beats for each later heap write
  function automatic void log_error(string line);
    if (error_fd == 0) begin
      error_fd = $fopen(join_path(tb_config::scene_dir, "axi_error.txt"), "w");
      if (error_fd == 0) begin
        tb_error($sformatf("%s: cannot write axi_error.txt", NAME));
        return;
      end
    end
    $fdisplay(error_fd, "%s", line);
    $fflush(error_fd);
  endfunction

  // The k-th burst of the selected class gets the error response
  function automatic bit [1:0] response_for(tb_axi_burst burst, bit write);
    int unsigned cls = burst.id[5:3];
    memory.class_bursts[cls]++;
    if (trace_fd != 0 && int'(cls) == trace_class) begin
      $fdisplay(trace_fd, "%0d %s %0d %010h", cycle, write ? "W" : "R", memory.class_bursts[cls],
                burst.addr);
      $fflush(trace_fd);
    end
    if (tb_config::hold_class == int'(cls) && memory.class_bursts[cls] == tb_config::hold_nth) begin
      $display("[%0d] %s: response of burst %0d of class %0d at %010h held for the aim", cycle,
               NAME, tb_config::hold_nth, cls, burst.addr);
      burst.held = 1'b1;
    end
    if (tb_config::err_class == int'(cls) && memory.class_bursts[cls] == tb_config::err_nth) begin
      $display("[%0d] %s: burst %0d of class %0d at %010h gets response %0d", cycle, NAME,
               tb_config::err_nth, cls, burst.addr, tb_config::err_resp);
      stat_errors++;
      error_burst = burst;
      if (tb_config::err_beat >= 0) begin
        // The other beats are OKAY, so a scene that lands on a write or on a
        // burst too short for the beat fails rather than testing another case
        burst.error_beat = tb_config::err_beat;
        if (write || burst.beats <= tb_config::err_beat)
          tb_error($sformatf("%s: ERR_BEAT=%0d, but the failed burst is a %0d-beat %s", NAME,
                             tb_config::err_beat, burst.beats, write ? "write" : "read"));
      end
      log_error($sformatf("INJECT %0d %s %02h %010h %0d %0d", cycle, write ? "W" : "R", burst.id,
                          burst.addr, burst.beats, tb_config::err_resp));
      return 2'(tb_config::err_resp);
    end
    return RESP_OKAY;
  endfunction

  // A list read may not overlap a list write whose response has not been
  // taken, because that write lands in memory only then
  function automatic void check_list_read(tb_axi_burst read);
    tb_axi_burst pending[$];
    longint      read_lo;
    longint      read_hi;
    pending = {aw_queue, b_queue};
    if (b_current != null) pending.push_back(b_current);
    read_lo = longint'(read.addr);
    read_hi = read_lo + longint'(read.beats * BYTES);
    foreach (pending[i]) begin
      longint write_lo = longint'(pending[i].addr);
      longint write_hi = write_lo + longint'(pending[i].beats * BYTES);
      if (pending[i].id[5:3] == CLS_LIST_WRITE && read_lo < write_hi && write_lo < read_hi)
        tb_error($sformatf("%s: list read at %010h issued before the response to the list write at %010h",
                           NAME, read.addr, pending[i].addr));
    end
  endfunction

  // HEAP-class bursts stay inside the free stack or one page log
  function automatic void check_heap_region(tb_axi_burst burst, bit write);
    longint lo;
    string  miss;
    if (!region_check || burst.id[5:3] != CLS_HEAP) return;
    lo   = longint'(burst.beat_addr(0, BYTES));
    miss = region_miss(lo, lo + longint'(burst.beats * BYTES));
    if (miss != "")
      tb_error($sformatf("%s: heap %s of %0d bytes at %010h is outside the free stack and the page logs, %s",
                         NAME, write ? "write" : "read", burst.beats * BYTES, burst.addr, miss));
  endfunction

  function automatic void note_answer(tb_axi_burst burst);
    if (error_burst == null || burst != error_burst || error_answered) return;
    error_answered = 1'b1;
    log_error($sformatf("RESPONSE %0d", cycle));
  endfunction

  // A held burst answers +AIM_DELAY clocks after the aimed beat is taken,
  // exactly. A later answer misses the clock the scene was written for.
  function automatic bit released(tb_axi_burst burst);
    if (!burst.held) return 1'b1;
    if (aim_cycle < 0 || cycle < aim_cycle + longint'(tb_config::aim_delay)) return 1'b0;
    $display("[%0d] %s: held burst at %010h released, %0d clocks after the aimed beat", cycle,
             NAME, burst.addr, cycle - aim_cycle);
    if (cycle != aim_cycle + longint'(tb_config::aim_delay))
      tb_error($sformatf(
               "%s: held burst answered %0d clocks after the aimed beat, not %0d",
               NAME,
               cycle - aim_cycle,
               tb_config::aim_delay
               ));
    $display("[%0d] %s: %0d quads issued while the burst was held", cycle, NAME, held_quads);
    if (held_quads < longint'(tb_config::hold_quads))
      tb_error($sformatf(
               "%s: %0d quads issued while the burst was held, at least %0d expected",
               NAME,
               held_quads,
               tb_config::hold_quads
               ));
    aim_released = 1'b1;
    burst.held   = 1'b0;
    return 1'b1;
  endfunction

  // A candidate is the oldest burst of its ID whose latency has elapsed.
  // Without reordering only the head of the whole queue is a candidate.
  function automatic int pick(ref tb_axi_burst list[$]);
    bit [63:0] seen = '0;
    int        candidates[$];
    for (int i = 0; i < list.size(); i++) begin
      if (seen[list[i].id]) continue;
      seen[list[i].id] = 1'b1;
      if (list[i].ready_cycle <= cycle && released(list[i])) candidates.push_back(i);
      if (!tb_config::mem_reorder) break;
    end
    if (candidates.size() == 0) return -1;
    return candidates[rng.range(0, candidates.size()-1)];
  endfunction

  function automatic void note_order(tb_axi_burst burst, ref longint last);
    if (burst.order < last) stat_out_of_order++;
    last = burst.order;
  endfunction

  function automatic void apply_write(tb_axi_burst burst);
    for (int unsigned beat = 0; beat < burst.beats; beat++)
    for (int unsigned word = 0; word < WORDS; word++)
    memory.write_word(burst.beat_addr(beat, BYTES) + 40'(4 * word), burst.data[beat*WORDS+word],
                      burst.strb[beat*WORDS+word]);
  endfunction

  function automatic logic [DATA_W-1:0] read_beat(tb_axi_burst burst, int unsigned beat);
    logic [DATA_W-1:0] data;
    for (int unsigned word = 0; word < WORDS; word++)
    data[32*word+:32] = memory.read_word(burst.beat_addr(beat, BYTES) + 40'(4 * word));
    return data;
  endfunction

  // ---------------------------------------------------------------------------
  // Channels
  // ---------------------------------------------------------------------------
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bus.awready <= 1'b0;
      bus.wready  <= 1'b0;
      bus.arready <= 1'b0;
      bus.bvalid  <= 1'b0;
      bus.bid     <= '0;
      bus.bresp   <= '0;
      bus.rvalid  <= 1'b0;
      bus.rid     <= '0;
      bus.rdata   <= '0;
      bus.rresp   <= '0;
      bus.rlast   <= 1'b0;
      aw_queue.delete();
      b_queue.delete();
      r_queue.delete();
      w_beats.delete();
      r_current = null;
      b_current = null;
      order_count = 0;
      last_b_order = 0;
      last_r_order = 0;
    end else begin
      tb_axi_burst burst;
      w_beat_t     beat;
      int          index;
      int unsigned b_class;
      longint      b_waited;

      // Write address
      if (bus.awvalid && bus.awready) begin
        burst       = new();
        burst.id    = bus.awid;
        burst.addr  = bus.awaddr;
        burst.beats = int'(bus.awlen) + 1;
        burst.resp  = response_for(burst, 1'b1);
        burst.order = order_count++;
        check_heap_region(burst, 1'b1);
        if (int'(burst.id[5:3]) == count_class && longint'(burst.addr) >= count_lo &&
            longint'(burst.addr) < count_hi)
          count_writes++;
        aw_queue.push_back(burst);
        stat_writes++;
        if (error_answered && tb_config::err_class == int'(CLS_HEAP) && burst.id[5:3] == CLS_HEAP)
          log_error($sformatf("AW %0d %02h %010h %0d", cycle, burst.id, burst.addr, burst.beats));
      end

      // Write data
      if (bus.wvalid && bus.wready) begin
        beat.data = bus.wdata;
        beat.strb = bus.wstrb;
        beat.last = bus.wlast;
        for (int b = 0; b < BYTES; b++)
        if (beat.strb[b] && $isunknown(beat.data[8*b+:8]))
          tb_error($sformatf("%s: write data byte %0d unknown under its strobe", NAME, b));
        w_beats.push_back(beat);
      end

      // Data follows the write addresses in order
      while (aw_queue.size() > 0 && w_beats.size() > 0) begin
        burst = aw_queue[0];
        beat  = w_beats.pop_front();
        if (beat.last != (burst.done_beats == burst.beats - 1))
          tb_error($sformatf(
                   "%s: WLAST %0d on beat %0d of a %0d-beat burst at %010h",
                   NAME,
                   beat.last,
                   burst.done_beats,
                   burst.beats,
                   burst.addr
                   ));
        for (int unsigned word = 0; word < WORDS; word++) begin
          burst.data.push_back(beat.data[32*word+:32]);
          burst.strb.push_back(beat.strb[4*word+:4]);
        end
        burst.done_beats++;
        if (burst.done_beats == burst.beats) begin
          burst.ready_cycle = cycle + longint'(latency());
          if (burst.held) aim_armed = 1'b1;
          b_queue.push_back(aw_queue.pop_front());
        end
      end

      // Read address
      if (bus.arvalid && bus.arready) begin
        burst             = new();
        burst.id          = bus.arid;
        burst.addr        = bus.araddr;
        burst.beats       = int'(bus.arlen) + 1;
        burst.resp        = response_for(burst, 1'b0);
        burst.order       = order_count++;
        burst.ready_cycle = cycle + longint'(latency());
        if (burst.held) aim_armed = 1'b1;
        check_heap_region(burst, 1'b0);
        if (tb_config::list_order && burst.id[5:3] == CLS_LIST_READ) check_list_read(burst);
        r_queue.push_back(burst);
        stat_reads++;
      end

      // Write response. The write lands in memory when its response is
      // taken, so a read that does not wait for it may see the old data.
      if (bus.bvalid && bus.bready) begin
        note_answer(b_current);
        b_class  = b_current.id[5:3];
        b_waited = cycle - b_current.ready_cycle;
        b_count[b_class]++;
        memory.class_answers[b_class]++;
        b_wait_sum[b_class] += b_waited;
        if (b_waited > b_wait_max[b_class]) b_wait_max[b_class] = b_waited;
        if (b_current.resp == RESP_OKAY) apply_write(b_current);
        b_current = null;
      end
      if (!bus.bvalid || bus.bready) begin
        index = rng.chance(tb_config::mem_bp) ? -1 : pick(b_queue);
        if (index >= 0) begin
          burst = b_queue[index];
          b_queue.delete(index);
          note_order(burst, last_b_order);
          b_current = burst;
          bus.bvalid <= 1'b1;
          bus.bid    <= burst.id;
          bus.bresp  <= burst.resp;
        end else begin
          bus.bvalid <= 1'b0;
        end
      end

      // Read data, sampled from memory as each beat is sent
      if (bus.rvalid && bus.rready) begin
        note_answer(r_current);
        r_current.done_beats++;
        if (r_current.done_beats == r_current.beats) begin
          memory.class_answers[r_current.id[5:3]]++;
          foreach (r_queue[i])
          if (r_queue[i] == r_current) begin
            r_queue.delete(i);
            break;
          end
          r_current = null;
        end else if (tb_config::mem_interleave) begin
          r_current = null;
        end
      end
      if (!bus.rvalid || bus.rready) begin
        if (rng.chance(tb_config::mem_bp)) begin
          bus.rvalid <= 1'b0;
        end else begin
          if (r_current == null) begin
            index = pick(r_queue);
            if (index >= 0) begin
              r_current = r_queue[index];
              if (r_current.done_beats == 0) note_order(r_current, last_r_order);
            end
          end
          if (r_current != null) begin
            bus.rvalid <= 1'b1;
            bus.rid    <= r_current.id;
            bus.rdata  <= read_beat(r_current, r_current.done_beats);
            bus.rresp  <= r_current.error_beat < 0 || r_current.done_beats == r_current.error_beat ?
                r_current.resp : RESP_OKAY;
            bus.rlast  <= r_current.done_beats == r_current.beats - 1;
          end else begin
            bus.rvalid <= 1'b0;
          end
        end
      end

      // Random ready
      bus.awready <= !rng.chance(tb_config::mem_bp);
      bus.wready  <= !rng.chance(tb_config::mem_bp);
      bus.arready <= !rng.chance(tb_config::mem_bp);
    end
  end

  final begin
    $display("%s: %0d reads, %0d writes, %0d error responses, %0d out of order", NAME, stat_reads,
             stat_writes, stat_errors, stat_out_of_order);
    for (int cls = 0; cls < 8; cls++)
    if (b_count[cls] > 0)
      $display("%s: class %0d write responses %0d, wait beyond latency mean %0d max %0d", NAME, cls,
               b_count[cls], b_wait_sum[cls] / b_count[cls], b_wait_max[cls]);
  end

  // ---------------------------------------------------------------------------
  // Protocol checks
  // ---------------------------------------------------------------------------
  `TB_CORE_RESET

  `define TB_AW_TEXT $sformatf("awid %02h awaddr %010h awlen %0d awsize %0d awburst %0d", \
    $sampled(bus.awid), $sampled(bus.awaddr), $sampled(bus.awlen), $sampled(bus.awsize), \
    $sampled(bus.awburst))
  `define TB_AR_TEXT $sformatf("arid %02h araddr %010h arlen %0d arsize %0d arburst %0d", \
    $sampled(bus.arid), $sampled(bus.araddr), $sampled(bus.arlen), $sampled(bus.arsize), \
    $sampled(bus.arburst))

  `TB_ASSERT_LOW_IN_RESET(aw_valid_in_reset, bus.awvalid)
  `TB_ASSERT_LOW_IN_RESET(w_valid_in_reset, bus.wvalid)
  `TB_ASSERT_LOW_IN_RESET(ar_valid_in_reset, bus.arvalid)

  `TB_ASSERT_KNOWN(aw_valid_known, bus.awvalid)
  `TB_ASSERT_KNOWN(w_valid_known, bus.wvalid)
  `TB_ASSERT_KNOWN(ar_valid_known, bus.arvalid)
  `TB_ASSERT_KNOWN(b_ready_known, bus.bready)
  `TB_ASSERT_KNOWN(r_ready_known, bus.rready)

  `TB_ASSERT_HOLD(aw_hold, bus.awvalid, bus.awready, {bus.awid, bus.awaddr, bus.awlen, bus.awsize,
                                                      bus.awburst, bus.awlock, bus.awcache,
                                                      bus.awprot, bus.awqos})
  `TB_ASSERT_HOLD(w_hold, bus.wvalid, bus.wready, {bus.wdata, bus.wstrb, bus.wlast})
  `TB_ASSERT_HOLD(ar_hold, bus.arvalid, bus.arready, {bus.arid, bus.araddr, bus.arlen, bus.arsize,
                                                      bus.arburst, bus.arlock, bus.arcache,
                                                      bus.arprot, bus.arqos})
  `TB_ASSERT_HOLD(b_hold, bus.bvalid, bus.bready, {bus.bid, bus.bresp})
  `TB_ASSERT_HOLD(r_hold, bus.rvalid, bus.rready, {bus.rid, bus.rdata, bus.rresp, bus.rlast})

  `TB_ASSERT(aw_known, bus.awvalid |-> !$isunknown({bus.awid, bus.awaddr, bus.awlen, bus.awsize,
                                                    bus.awburst, bus.awlock, bus.awcache,
                                                    bus.awprot, bus.awqos}))
  `TB_ASSERT(w_known, bus.wvalid |-> !$isunknown({bus.wstrb, bus.wlast}))
  `TB_ASSERT(ar_known, bus.arvalid |-> !$isunknown({bus.arid, bus.araddr, bus.arlen, bus.arsize,
                                                    bus.arburst, bus.arlock, bus.arcache,
                                                    bus.arprot, bus.arqos}))

  `TB_ASSERT_INFO(aw_incr, bus.awvalid |-> bus.awburst == AXI_BURST_INCR, `TB_AW_TEXT)
  `TB_ASSERT_INFO(ar_incr, bus.arvalid |-> bus.arburst == AXI_BURST_INCR, `TB_AR_TEXT)
  `TB_ASSERT_INFO(aw_full_width, bus.awvalid |-> bus.awsize == SIZE, `TB_AW_TEXT)
  `TB_ASSERT_INFO(ar_full_width, bus.arvalid |-> bus.arsize == SIZE, `TB_AR_TEXT)
  `TB_ASSERT_INFO(aw_no_exclusive, bus.awvalid |-> !bus.awlock, `TB_AW_TEXT)
  `TB_ASSERT_INFO(ar_no_exclusive, bus.arvalid |-> !bus.arlock, `TB_AR_TEXT)
  `TB_ASSERT_INFO(aw_cache, bus.awvalid |-> bus.awcache == AXI_CACHE_MODIFIABLE, `TB_AW_TEXT)
  `TB_ASSERT_INFO(ar_cache, bus.arvalid |-> bus.arcache == AXI_CACHE_MODIFIABLE, `TB_AR_TEXT)
  `TB_ASSERT_INFO(aw_prot, bus.awvalid |-> bus.awprot == AXI_PROT_DATA, `TB_AW_TEXT)
  `TB_ASSERT_INFO(ar_prot, bus.arvalid |-> bus.arprot == AXI_PROT_DATA, `TB_AR_TEXT)
  `TB_ASSERT_INFO(aw_class, bus.awvalid |-> CLASSES[bus.awid[5:3]], `TB_AW_TEXT)
  `TB_ASSERT_INFO(ar_class, bus.arvalid |-> CLASSES[bus.arid[5:3]], `TB_AR_TEXT)
  `TB_ASSERT_INFO(aw_qos, bus.awvalid |-> bus.awqos == axi_qos(axi_class_e'(bus.awid[5:3])),
                  `TB_AW_TEXT)
  `TB_ASSERT_INFO(ar_qos, bus.arvalid |-> bus.arqos == axi_qos(axi_class_e'(bus.arid[5:3])),
                  `TB_AR_TEXT)
  `TB_ASSERT_INFO(
      aw_inside_4k,
      bus.awvalid |-> (int'(bus.awaddr[11:0]) & ~int'(BYTES - 1)) + (int'(bus.awlen) + 1) * int'(BYTES) <= 4096,
      `TB_AW_TEXT)
  `TB_ASSERT_INFO(
      ar_inside_4k,
      bus.arvalid |-> (int'(bus.araddr[11:0]) & ~int'(BYTES - 1)) + (int'(bus.arlen) + 1) * int'(BYTES) <= 4096,
      `TB_AR_TEXT)

  `undef TB_AW_TEXT
  `undef TB_AR_TEXT

endmodule
