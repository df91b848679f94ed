// =============================================================================
// tb_hp_mem.sv : 128-bit AXI memory model with latency and errors
// =============================================================================
module tb_hp_mem
  import tpz_pkg::*;
#(
    parameter int unsigned SEED = 1
) (
    input  logic        clk_i,
    input  logic        rst_ni,
    input  axi_hp_req_t req_i,
    output axi_hp_rsp_t rsp_o
);

  localparam int unsigned BYTES = HP_DATA_W / 8;

  localparam int unsigned MAX_BEATS = 4;

  typedef struct {
    axi_ax_t     ax;
    int unsigned due;
    axi_resp_e   resp;
    int          err_beat;
    axi_resp_e   resp_after;
    longint      order;
    axi_hp_w_t   beats[MAX_BEATS];
  } burst_t;

  // Knobs, set by the testbench
  int unsigned lat_min = 20;
  int unsigned lat_max = 60;
  int unsigned ready_pct = 80;
  int unsigned resp_pct = 85;
  bit          reorder = 1'b1;
  // Error injection: the next err_*_count bursts whose address lies in
  // [err_*_lo, err_*_hi) get err_resp
  longint err_wr_lo, err_wr_hi;
  int unsigned err_wr_count;
  longint err_rd_lo, err_rd_hi;
  int unsigned  err_rd_count;
  axi_resp_e    err_resp = RESP_SLVERR;
  // A failing read answers err_resp on beat err_rd_beat alone, OKAY before it
  // and err_rd_after after it. A negative beat fails every beat.
  int           err_rd_beat = -1;
  axi_resp_e    err_rd_after = RESP_OKAY;
  // Write bursts whose address lies in [hold_wr_lo, hold_wr_hi) get no
  // response while hold_wr is set
  longint       hold_wr_lo, hold_wr_hi;
  bit           hold_wr;
  // W is not accepted while hold_w is set, and AW and AR go on as before
  bit           hold_w;

  // Statistics
  int unsigned  writes;
  int unsigned  reads;
  int unsigned  write_beats;
  int unsigned  read_beats;
  int unsigned  errors_given;
  int unsigned  reordered;

  byte unsigned mem                    [longint];
  axi_ax_t      aw_q                   [$];
  axi_hp_w_t    w_q                    [$];
  burst_t       b_pend                 [$];
  burst_t       r_pend                 [$];
  burst_t       r_cur;
  bit           r_active;
  int unsigned  r_beat;
  int unsigned  now;
  longint       order_count;
  longint       last_b_order;
  int unsigned  rng_state;

  function automatic int unsigned rnd(int unsigned range);
    rng_state = rng_state * 32'd1103515245 + 32'd12345;
    return (range == 0) ? 0 : ((rng_state >> 8) % range);
  endfunction

  function automatic int unsigned latency();
    return lat_min + rnd(lat_max - lat_min + 1);
  endfunction

  function automatic byte unsigned read_byte(longint addr);
    return mem.exists(addr) ? mem[addr] : 8'h00;
  endfunction

  function automatic logic [31:0] read_word(longint addr);
    return {read_byte(addr + 3), read_byte(addr + 2), read_byte(addr + 1), read_byte(addr)};
  endfunction

  function automatic void write_word(longint addr, logic [31:0] value);
    for (int b = 0; b < 4; b++) mem[addr+b] = value[8*b+:8];
  endfunction

  function automatic bit hit(longint addr, longint lo, longint hi);
    return (addr >= lo) && (addr < hi);
  endfunction

  // Accepted write bursts in [lo, hi) without a response, and the highest address among them
  function automatic int unsigned pending_writes(longint lo, longint hi, output longint top);
    int unsigned count = 0;
    top = -1;
    foreach (b_pend[i]) begin
      if (hit(b_pend[i].ax.addr, lo, hi)) begin
        count++;
        if (b_pend[i].ax.addr > top) top = b_pend[i].ax.addr;
      end
    end
    return count;
  endfunction

  // Pick a due burst that is the oldest of its ID
  function automatic int pick(ref burst_t pend[$], input bit writes);
    int choice = -1;
    int count = 0;
    for (int i = 0; i < pend.size(); i++) begin
      bit older_same_id = 1'b0;
      for (int j = 0; j < i; j++) begin
        if (pend[j].ax.id == pend[i].ax.id) older_same_id = 1'b1;
      end
      if (!older_same_id && pend[i].due <= now && !(writes && hold_wr &&
          hit(pend[i].ax.addr, hold_wr_lo, hold_wr_hi))) begin
        count++;
        if (choice < 0 || (reorder && rnd(count) == 0)) choice = i;
        if (!reorder) break;
      end
    end
    return choice;
  endfunction

  initial begin
    rng_state    = SEED ^ $urandom;
    err_wr_count = 0;
    err_rd_count = 0;
    err_wr_lo    = 0;
    err_wr_hi    = 0;
    err_rd_lo    = 0;
    err_rd_hi    = 0;
    hold_wr      = 1'b0;
    hold_w       = 1'b0;
    hold_wr_lo   = 0;
    hold_wr_hi   = 0;
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_o <= '0;
      aw_q.delete();
      w_q.delete();
      b_pend.delete();
      r_pend.delete();
      r_active     = 1'b0;
      now          = 0;
      order_count  = 0;
      last_b_order = -1;
    end else begin
      now++;

      // Accepted requests
      if (req_i.aw_valid && rsp_o.aw_ready) aw_q.push_back(req_i.aw);
      if (req_i.w_valid && rsp_o.w_ready) w_q.push_back(req_i.w);
      if (req_i.ar_valid && rsp_o.ar_ready) begin
        burst_t burst;
        burst.ax         = req_i.ar;
        burst.due        = now + latency();
        burst.order      = order_count++;
        burst.resp       = RESP_OKAY;
        burst.err_beat   = -1;
        burst.resp_after = RESP_OKAY;
        if (err_rd_count != 0 && hit(req_i.ar.addr, err_rd_lo, err_rd_hi)) begin
          burst.resp       = err_resp;
          burst.err_beat   = err_rd_beat;
          burst.resp_after = err_rd_after;
          err_rd_count--;
          errors_given++;
        end
        r_pend.push_back(burst);
        reads++;
      end

      // Completed write bursts
      if (aw_q.size() != 0 && w_q.size() > aw_q[0].len) begin
        burst_t burst;
        burst.ax    = aw_q.pop_front();
        burst.due   = now + latency();
        burst.order = order_count++;
        burst.resp  = RESP_OKAY;
        if (err_wr_count != 0 && hit(burst.ax.addr, err_wr_lo, err_wr_hi)) begin
          burst.resp = err_resp;
          err_wr_count--;
          errors_given++;
        end
        if (burst.ax.len >= MAX_BEATS) $error("tb_hp_mem: burst longer than the model takes");
        for (int beat = 0; beat <= burst.ax.len; beat++) begin
          axi_hp_w_t w;
          w = w_q.pop_front();
          if (beat < MAX_BEATS) burst.beats[beat] = w;
          if (w.last != (beat == burst.ax.len)) $error("tb_hp_mem: WLAST misplaced");
        end
        b_pend.push_back(burst);
        writes++;
        write_beats += burst.ax.len + 1;
      end

      // Write responses
      if (rsp_o.b_valid && req_i.b_ready) rsp_o.b_valid <= 1'b0;
      if (!(rsp_o.b_valid && !req_i.b_ready)) begin
        int i;
        i = pick(b_pend, 1'b1);
        if (i >= 0 && rnd(100) < resp_pct) begin
          // Data lands when the response is given, so a read that overtakes
          // an unacknowledged write sees the old contents
          if (b_pend[i].resp == RESP_OKAY) begin
            for (int beat = 0; beat <= b_pend[i].ax.len && beat < MAX_BEATS; beat++) begin
              for (int b = 0; b < BYTES; b++) begin
                if (b_pend[i].beats[beat].strb[b])
                  mem[b_pend[i].ax.addr+beat*BYTES+b] = b_pend[i].beats[beat].data[8*b+:8];
              end
            end
          end
          rsp_o.b_valid <= 1'b1;
          rsp_o.b.id    <= b_pend[i].ax.id;
          rsp_o.b.resp  <= b_pend[i].resp;
          if (b_pend[i].order < last_b_order) reordered++;
          last_b_order = b_pend[i].order;
          b_pend.delete(i);
        end
      end

      // Read data
      if (rsp_o.r_valid && req_i.r_ready) rsp_o.r_valid <= 1'b0;
      if (!(rsp_o.r_valid && !req_i.r_ready)) begin
        if (!r_active) begin
          int i;
          i = pick(r_pend, 1'b0);
          if (i >= 0) begin
            r_cur    = r_pend[i];
            r_active = 1'b1;
            r_beat   = 0;
            r_pend.delete(i);
          end
        end
        if (r_active && rnd(100) < resp_pct) begin
          logic [HP_DATA_W-1:0] data;
          for (int b = 0; b < BYTES; b++)
          data[8*b+:8] = read_byte(r_cur.ax.addr + r_beat * BYTES + b);
          rsp_o.r_valid <= 1'b1;
          rsp_o.r.id    <= r_cur.ax.id;
          rsp_o.r.data  <= data;
          if (r_cur.err_beat < 0 || r_beat == r_cur.err_beat) begin
            rsp_o.r.resp <= r_cur.resp;
          end else begin
            rsp_o.r.resp <= (r_beat < r_cur.err_beat) ? RESP_OKAY : r_cur.resp_after;
          end
          rsp_o.r.last  <= (r_beat == r_cur.ax.len);
          read_beats++;
          if (r_beat == r_cur.ax.len) r_active = 1'b0;
          r_beat++;
        end
      end

      rsp_o.aw_ready <= (rnd(100) < ready_pct);
      rsp_o.w_ready  <= (rnd(100) < ready_pct) && !hold_w;
      rsp_o.ar_ready <= (rnd(100) < ready_pct);
    end
  end

  // Protocol checks
  always @(posedge clk_i) begin
    if (rst_ni) begin
      if (req_i.aw_valid && ((req_i.aw.addr & 12'hfff) + (req_i.aw.len + 1) * BYTES > 4096))
        $error("tb_hp_mem: write burst crosses 4 KB at %h", req_i.aw.addr);
      if (req_i.ar_valid && ((req_i.ar.addr & 12'hfff) + (req_i.ar.len + 1) * BYTES > 4096))
        $error("tb_hp_mem: read burst crosses 4 KB at %h", req_i.ar.addr);
      if (req_i.aw_valid && req_i.aw.addr[3:0] != 0) $error("tb_hp_mem: unaligned write burst");
      if (req_i.ar_valid && req_i.ar.addr[3:0] != 0) $error("tb_hp_mem: unaligned read burst");
    end
  end

endmodule
