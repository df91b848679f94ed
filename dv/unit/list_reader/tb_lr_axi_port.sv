// =============================================================================
// tb_lr_axi_port.sv : AXI read memory model with latency and errors
// =============================================================================
module tb_lr_axi_port
  import tpz_pkg::*;
  import tb_lr_pkg::*;
(
    input  logic        clk_i,
    input  logic        rst_ni,
    input  axi_hp_req_t req_i,
    output axi_hp_rsp_t rsp_o
);

  typedef struct {
    int              id;
    longint unsigned addr;
    int              len;
    int              beat;
    longint          due;
    bit              err;
    bit              failed;
  } burst_t;

  // ---------------------------------------------------------------------------
  // Settings from the test
  // ---------------------------------------------------------------------------
  tb_mem           mem;
  int              min_lat = 1;
  int              max_lat = 40;
  int              ar_ready_pct = 70;
  int              r_bubble_pct = 20;
  bit              err_addr_en = 0;
  longint unsigned err_addr = 0;
  bit              err_index_en = 0;
  int              err_index = 0;
  int              ar_count = 0;
  int              err_count = 0;
  int              rule_errors = 0;
  longint unsigned last_err_addr = 0;
  // A failing burst answers a random error on every beat, or, with err_beat
  // set, err_resp on that beat alone and OKAY on the others. last_err_resp
  // is the response of its first failing beat.
  int              err_beat = -1;
  axi_resp_e       err_resp = RESP_DECERR;
  axi_resp_e       last_err_resp = RESP_OKAY;

  // A held burst is answered hold_delay clocks after the last beat of the
  // burst at ref_addr is taken, and never earlier
  bit              hold_en = 0;
  longint unsigned hold_addr = 0;
  longint unsigned ref_addr = 0;
  int              hold_delay = 0;
  longint          ref_cycle = -1;

  burst_t          pend                      [$];
  longint          cycle = 0;
  int              cur;

  function automatic bit is_head_of_id(int k);
    for (int j = 0; j < k; j++) begin
      if (pend[j].id == pend[k].id) begin
        return 0;
      end
    end
    return 1;
  endfunction

  function automatic bit released(int k);
    if (!hold_en || pend[k].addr != hold_addr) begin
      return 1;
    end
    return (ref_cycle >= 0) && (cycle >= ref_cycle + longint'(hold_delay));
  endfunction

  function automatic void present(int k);
    logic            [HP_DATA_W-1:0] data;
    longint unsigned                 base;
    axi_resp_e                       resp;
    base = pend[k].addr + longint'(pend[k].beat) * (HP_DATA_W / 8);
    for (int i = 0; i < HP_DATA_W / 8; i++) begin
      data[8*i+:8] = mem.rd(base + longint'(i));
    end
    rsp_o.r_valid <= 1'b1;
    rsp_o.r.id <= AXI_ID_W'(pend[k].id);
    rsp_o.r.data <= data;
    resp = RESP_OKAY;
    if (pend[k].err && err_beat < 0) begin
      resp = ($urandom_range(1) != 0) ? RESP_SLVERR : RESP_DECERR;
    end else if (pend[k].err && pend[k].beat == err_beat) begin
      resp = err_resp;
    end
    if (resp != RESP_OKAY && !pend[k].failed) begin
      pend[k].failed = 1'b1;
      last_err_resp  = resp;
    end
    rsp_o.r.resp <= resp;
    rsp_o.r.last <= (pend[k].beat == pend[k].len);
    cur = k;
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_o <= '0;
      pend.delete();
      cur = -1;
    end else begin
      cycle++;

      // Address channel
      if (req_i.ar_valid && rsp_o.ar_ready) begin
        automatic burst_t b;
        b.id   = int'(req_i.ar.id);
        b.addr = longint'(req_i.ar.addr);
        b.len  = int'(req_i.ar.len);
        b.beat = 0;
        b.due  = cycle + longint'($urandom_range(max_lat, min_lat));
        b.err  = (err_addr_en && (b.addr == err_addr)) || (err_index_en && (ar_count == err_index));
        if (b.err) begin
          err_count++;
          last_err_addr = b.addr;
        end
        if (req_i.ar.size != 3'($clog2(HP_DATA_W / 8))) begin
          rule_errors++;
          $error("%m: read size %0d is not the full width", req_i.ar.size);
        end
        if ((b.addr % (HP_DATA_W / 8)) != 0) begin
          rule_errors++;
          $error("%m: unaligned read at %h", b.addr);
        end
        if ((b.addr / 4096) != ((b.addr + longint'(b.len + 1) * (HP_DATA_W / 8) - 1) / 4096)) begin
          rule_errors++;
          $error("%m: read at %h crosses 4 KB", b.addr);
        end
        b.failed = 1'b0;
        pend.push_back(b);
        ar_count++;
      end
      rsp_o.ar_ready <= ($urandom_range(99) < ar_ready_pct);

      // Data channel
      if (rsp_o.r_valid && req_i.r_ready) begin
        if (pend[cur].beat == pend[cur].len) begin
          if (hold_en && pend[cur].addr == ref_addr) begin
            ref_cycle = cycle;
          end
          pend.delete(cur);
        end else begin
          pend[cur].beat++;
        end
        rsp_o.r_valid <= 1'b0;
        cur = -1;
      end
      if (!rsp_o.r_valid || req_i.r_ready) begin
        int choices[$];
        choices.delete();
        for (int k = 0; k < pend.size(); k++) begin
          if (pend[k].due <= cycle && is_head_of_id(k) && released(k)) begin
            choices.push_back(k);
          end
        end
        if (choices.size() > 0 && $urandom_range(99) >= r_bubble_pct) begin
          present(choices[$urandom_range(choices.size()-1)]);
        end
      end
    end
  end

  // Reads only
  always @(posedge clk_i) begin
    if (rst_ni && (req_i.aw_valid || req_i.w_valid)) begin
      rule_errors++;
      $error("%m: write on a read-only client");
    end
  end

endmodule
