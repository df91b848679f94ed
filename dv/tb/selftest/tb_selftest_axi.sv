// =============================================================================
// tb_selftest_axi.sv : AXI4 manager driving the memory model
// =============================================================================
`include "tb_assert.svh"

module tb_selftest_axi
  import tpz_pkg::*;
  import tb_pkg::*;
  import tb_selftest_pkg::*;
#(
    parameter int unsigned        DATA_W       = 128,
    parameter string              NAME         = "axi128",
    parameter logic        [ 7:0] CLASSES      = 8'h1f,
    parameter logic        [39:0] WINDOW       = 40'h10_0000_0000,
    parameter int unsigned        WINDOW_BYTES = 16384,
    parameter int unsigned        BURSTS       = 400,
    parameter int unsigned        SALT         = 100
) (
    input  logic clk_i,
    input  logic rst_ni,
    tb_axi_if    bus,
    output logic done_o
);

  `TB_CORE_RESET

  localparam int unsigned BYTES = DATA_W / 8;
  localparam int unsigned WORDS = DATA_W / 32;
  localparam int unsigned MAX_BEATS = 16;
  localparam int unsigned MAX_OPEN = 6;
  localparam int unsigned FAULT_OP = 20;

  tb_random             rng;
  bit            [31:0] shadow                 [bit  [37:0]];
  int unsigned          write_lock             [bit  [33:0]];
  int unsigned          read_lock              [bit  [33:0]];
  tb_selftest_op        aw_queue               [ $];
  tb_selftest_op        w_queue                [ $];
  tb_selftest_op        ar_queue               [ $];
  tb_selftest_op        write_wait             [64]          [$];
  tb_selftest_op        read_wait              [64]          [$];
  int unsigned          w_beat;
  bit                   preloaded = 1'b0;
  bit                   fault_done = 1'b0;

  longint               issued = 0;
  longint               open_ops = 0;
  longint               last_write_done = -1;
  longint               last_read_done = -1;
  int unsigned          class_bursts = 0;

  longint               stat_completed = 0;
  longint               stat_out_of_order = 0;
  longint               stat_errors_seen = 0;
  longint               stat_beats_checked = 0;

  initial begin
    tb_config::load();
    rng = new(tb_config::seed, SALT);
  end

  // ---------------------------------------------------------------------------
  // Bookkeeping
  // ---------------------------------------------------------------------------
  function automatic void lock(tb_selftest_op op, int delta);
    bit [33:0] first = op.addr[39:6];
    bit [33:0] last = op.beat_addr_last(BYTES);
    for (bit [33:0] line = first; line <= last; line++) begin
      if (op.write) write_lock[line] = write_lock.exists(line) ? write_lock[line] + delta : delta;
      else read_lock[line] = read_lock.exists(line) ? read_lock[line] + delta : delta;
    end
  endfunction

  function automatic bit conflicts(bit write, bit [39:0] addr, int unsigned beats);
    bit [33:0] first = addr[39:6];
    bit [33:0] last = 34'((addr + 40'(beats * BYTES) - 1) >> 6);
    for (bit [33:0] line = first; line <= last; line++) begin
      if (write_lock.exists(line) && write_lock[line] != 0) return 1'b1;
      if (write && read_lock.exists(line) && read_lock[line] != 0) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit [31:0] expected_word(bit [39:0] addr);
    return shadow[addr[39:2]];
  endfunction

  function automatic void retire(tb_selftest_op op);
    lock(op, -1);
    open_ops--;
    stat_completed++;
    if (op.write) begin
      if (op.index < last_write_done) stat_out_of_order++;
      last_write_done = op.index;
    end else begin
      if (op.index < last_read_done) stat_out_of_order++;
      last_read_done = op.index;
    end
  endfunction

  // Bursts of the injected class are counted in handshake order, write
  // address first, as the memory model counts them.
  function automatic void count_class(tb_selftest_op op);
    if (tb_config::err_class != int'(op.id[5:3])) return;
    class_bursts++;
    op.error_expected = class_bursts == tb_config::err_nth;
  endfunction

  function automatic tb_selftest_op new_op();
    tb_selftest_op        op;
    int unsigned          cls;
    int unsigned          max_beats;
    bit            [39:0] addr;
    bit                   write;
    int unsigned          beats;

    do cls = rng.range(0, 7); while (!CLASSES[cls]);
    write     = rng.chance(50);
    addr      = WINDOW + 40'(rng.range(0, WINDOW_BYTES / BYTES - 1) * BYTES);
    max_beats = (4096 - int'(addr[11:0])) / BYTES;
    beats     = rng.range(1, max_beats < MAX_BEATS ? max_beats : MAX_BEATS);

    if (fault == "axi_4k" && issued == FAULT_OP) begin
      addr  = WINDOW + 40'(4096 - BYTES);
      beats = 2;
    end else if (conflicts(write, addr, beats)) begin
      return null;
    end

    op       = new();
    op.write = write;
    op.id    = {3'(cls), 3'(rng.range(0, 1))};
    op.addr  = addr;
    op.beats = beats;
    op.index = issued;
    if (write) begin
      op.data = new[beats * WORDS];
      op.strb = new[beats * WORDS];
      foreach (op.data[i]) begin
        op.data[i] = rng.next();
        op.strb[i] = rng.chance(80) ? 4'hf : 4'(rng.next());
      end
    end
    return op;
  endfunction

  // ---------------------------------------------------------------------------
  // Channels
  // ---------------------------------------------------------------------------
  // Like the design, the driver stays idle until its reset synchronizer
  // would release it.
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bus.awvalid <= 1'b0;
      bus.wvalid  <= 1'b0;
      bus.arvalid <= 1'b0;
      bus.bready  <= 1'b0;
      bus.rready  <= 1'b0;
      bus.awid    <= '0;
      bus.awaddr  <= '0;
      bus.awlen   <= '0;
      bus.awsize  <= '0;
      bus.awburst <= '0;
      bus.awlock  <= 1'b0;
      bus.awcache <= '0;
      bus.awprot  <= '0;
      bus.awqos   <= '0;
      bus.wdata   <= '0;
      bus.wstrb   <= '0;
      bus.wlast   <= 1'b0;
      bus.arid    <= '0;
      bus.araddr  <= '0;
      bus.arlen   <= '0;
      bus.arsize  <= '0;
      bus.arburst <= '0;
      bus.arlock  <= 1'b0;
      bus.arcache <= '0;
      bus.arprot  <= '0;
      bus.arqos   <= '0;

      // Window preloaded once, in-flight bursts abandoned
      if (!preloaded && memory != null) begin
        for (int unsigned offset = 0; offset < WINDOW_BYTES; offset += 4) begin
          bit [31:0] word;
          word = rng.next();
          memory.write_word(WINDOW + 40'(offset), word, 4'hf);
          shadow[(WINDOW+40'(offset))>>2] = word;
        end
        preloaded = 1'b1;
      end
      aw_queue.delete();
      w_queue.delete();
      ar_queue.delete();
      foreach (write_wait[i]) write_wait[i].delete();
      foreach (read_wait[i]) read_wait[i].delete();
      write_lock.delete();
      read_lock.delete();
      w_beat   = 0;
      open_ops = 0;
    end else if (!core_reset) begin
      tb_selftest_op op;

      // Address handshakes
      if (bus.awvalid && bus.awready) begin
        op = aw_queue.pop_front();
        op.accepted = cycle;
        count_class(op);
        write_wait[op.id].push_back(op);
      end
      if (bus.arvalid && bus.arready) begin
        op = ar_queue.pop_front();
        op.accepted = cycle;
        count_class(op);
        read_wait[op.id].push_back(op);
      end
      if (bus.wvalid && bus.wready) begin
        w_beat++;
        if (w_beat == w_queue[0].beats) begin
          void'(w_queue.pop_front());
          w_beat = 0;
        end
      end

      // Write responses, in issue order per ID
      if (bus.bvalid && bus.bready) begin
        if (write_wait[bus.bid].size() == 0) begin
          tb_error($sformatf("%s: write response for idle ID %02h", NAME, bus.bid));
        end else begin
          op = write_wait[bus.bid].pop_front();
          if (op.done_beats != 0) tb_error($sformatf("%s: B before the write data", NAME));
          if (bus.bresp != (op.error_expected ? 2'(tb_config::err_resp) : RESP_OKAY))
            tb_error($sformatf(
                     "%s: write %0d to %010h got response %0d", NAME, op.index, op.addr, bus.bresp
                     ));
          if (bus.bresp != RESP_OKAY) stat_errors_seen++;
          if (bus.bresp == RESP_OKAY)
            for (int unsigned beat = 0; beat < op.beats; beat++)
            for (int unsigned word = 0; word < WORDS; word++)
            for (int b = 0; b < 4; b++)
            if (op.strb[beat*WORDS+word][b])
              shadow[(op.addr + 40'(beat * BYTES + 4 * word)) >> 2][8*b+:8] =
                        op.data[beat*WORDS+word][8*b+:8];
          retire(op);
        end
      end

      // Read data, in issue order per ID
      if (bus.rvalid && bus.rready) begin
        if (read_wait[bus.rid].size() == 0) begin
          tb_error($sformatf("%s: read data for idle ID %02h", NAME, bus.rid));
        end else begin
          op = read_wait[bus.rid][0];
          if (op.done_beats == 0 && cycle - op.accepted < longint'(tb_config::mem_lat))
            tb_error($sformatf(
                     "%s: read %0d returned after %0d cycles", NAME, op.index, cycle - op.accepted
                     ));
          if (bus.rlast != (op.done_beats == op.beats - 1))
            tb_error($sformatf(
                     "%s: RLAST %0d on beat %0d of %0d", NAME, bus.rlast, op.done_beats, op.beats));
          if (bus.rresp != (op.error_expected ? 2'(tb_config::err_resp) : RESP_OKAY))
            tb_error($sformatf(
                     "%s: read %0d of %010h got response %0d", NAME, op.index, op.addr, bus.rresp));
          if (bus.rresp == RESP_OKAY) begin
            for (int unsigned word = 0; word < WORDS; word++) begin
              bit [39:0] addr;
              addr = op.addr + 40'(op.done_beats * BYTES + 4 * word);
              if (bus.rdata[32*word+:32] != expected_word(addr))
                tb_error($sformatf(
                         "%s: read %010h gave %08h, expected %08h",
                         NAME,
                         addr,
                         bus.rdata[32*word+:32],
                         expected_word(
                             addr
                         )
                         ));
              stat_beats_checked++;
            end
          end
          op.done_beats++;
          if (op.done_beats == op.beats) begin
            if (op.error_expected) stat_errors_seen++;
            void'(read_wait[bus.rid].pop_front());
            retire(op);
          end
        end
      end

      // New bursts
      if (issued < BURSTS && open_ops < MAX_OPEN && rng.chance(40)) begin
        op = new_op();
        if (op != null) begin
          issued++;
          open_ops++;
          lock(op, 1);
          if (op.write) begin
            aw_queue.push_back(op);
            w_queue.push_back(op);
          end else begin
            ar_queue.push_back(op);
          end
        end
      end

      // Write address, where the hold fault drops valid once before ready
      if (fault == "axi_hold" && !fault_done && bus.awvalid && !bus.awready && issued > FAULT_OP)
      begin
        bus.awvalid <= 1'b0;
        fault_done = 1'b1;
      end else if (!bus.awvalid || bus.awready) begin
        if (aw_queue.size() > 0 && rng.chance(70)) begin
          op = aw_queue[0];
          bus.awvalid <= 1'b1;
          bus.awid    <= op.id;
          bus.awaddr  <= op.addr;
          bus.awlen   <= 8'(op.beats - 1);
          bus.awsize  <= 3'($clog2(BYTES));
          bus.awburst <= AXI_BURST_INCR;
          bus.awlock  <= 1'b0;
          bus.awcache <= AXI_CACHE_MODIFIABLE;
          bus.awprot  <= AXI_PROT_DATA;
          bus.awqos   <= axi_qos(axi_class_e'(op.id[5:3]));
        end else begin
          bus.awvalid <= 1'b0;
        end
      end

      // Write data may run ahead of its address
      if (!bus.wvalid || bus.wready) begin
        if (w_queue.size() > 0 && rng.chance(70)) begin
          op = w_queue[0];
          bus.wvalid <= 1'b1;
          for (int unsigned word = 0; word < WORDS; word++) begin
            bus.wdata[32*word+:32] <= op.data[w_beat*WORDS+word];
            bus.wstrb[4*word+:4]   <= op.strb[w_beat*WORDS+word];
          end
          bus.wlast <= w_beat == op.beats - 1 ||
                       (fault == "axi_wlast" && op.index >= FAULT_OP && w_beat == 0);
        end else begin
          bus.wvalid <= 1'b0;
        end
      end

      // Read address
      if (!bus.arvalid || bus.arready) begin
        if (ar_queue.size() > 0 && rng.chance(70)) begin
          op = ar_queue[0];
          bus.arvalid <= 1'b1;
          bus.arid    <= op.id;
          bus.araddr  <= op.addr;
          bus.arlen   <= 8'(op.beats - 1);
          bus.arsize  <= 3'($clog2(BYTES));
          bus.arburst <= AXI_BURST_INCR;
          bus.arlock  <= 1'b0;
          bus.arcache <= AXI_CACHE_MODIFIABLE;
          bus.arprot  <= AXI_PROT_DATA;
          bus.arqos   <= axi_qos(axi_class_e'(op.id[5:3]));
        end else begin
          bus.arvalid <= 1'b0;
        end
      end

      bus.bready <= rng.chance(80);
      bus.rready <= rng.chance(80);
    end
  end

  assign done_o = issued == BURSTS && open_ops == 0;

endmodule
