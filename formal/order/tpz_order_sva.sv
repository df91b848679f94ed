// =============================================================================
// tpz_order_sva.sv : ordering buffer retire order for simulation
// =============================================================================
module tpz_order_sva
  import tpz_pkg::*;
#(
    parameter int unsigned TAGS      = NUM_TAGS,
    parameter int unsigned POSITIONS = 1 << QUAD_POS_W
) (
    input logic                                          clk_i,
    input logic                                          rst_ni,
    input logic                                          issue_valid_i,
    input logic                                          issue_ready_o,
    input quad_beat_t                                    issue_i,
    input logic                                          quad_valid_o,
    input logic                                          quad_ready_i,
    input shader_issue_t                                 quad_o,
    input logic                                          result_valid_i,
    input logic                                          result_ready_o,
    input shader_return_t                                result_i,
    input logic                                          retire_valid_o,
    input logic                                          retire_ready_i,
    input retire_beat_t                                  retire_o,
    input logic           [QUADS_PER_CLK-1:0]            wb_done_i,
    input logic           [QUADS_PER_CLK-1:0][TAG_W-1:0] wb_done_tag_i
);

  localparam int unsigned L = QUADS_PER_CLK;

  // ---------------------------------------------------------------------------
  // Bookkeeping
  // ---------------------------------------------------------------------------
  // Every quad gets a ticket, its index among the quads issued at its slot and
  // position. The shader issue names its tag, and the quad is found again by
  // sequence number and pixel address, which one tile never repeats.
  typedef struct {
    int slot;
    int pos;
    int ticket;
  } entry_t;

  entry_t          waiting[logic [SEQ_W+2*FRAME_W-1:0]];
  int              issued   [NUM_SLOTS][POSITIONS];
  int              done     [NUM_SLOTS][POSITIONS];
  int              tag_slot [TAGS];
  int              tag_pos  [TAGS];
  int              tag_ticket[TAGS];
  bit              tag_known[TAGS];
  bit              tag_result[TAGS];
  bit              tag_retired[TAGS];
  bit              tag_early[TAGS];
  int unsigned     retires = 0;
  int unsigned     early_retires = 0;

  function automatic logic [SEQ_W+2*FRAME_W-1:0] key_of(logic [SEQ_W-1:0] seq,
                                                        logic [FRAME_W-1:0] x,
                                                        logic [FRAME_W-1:0] y);
    return {seq, x, y};
  endfunction

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      waiting.delete();
      for (int s = 0; s < NUM_SLOTS; s++) begin
        for (int p = 0; p < POSITIONS; p++) begin
          issued[s][p] = 0;
          done[s][p]   = 0;
        end
      end
      for (int t = 0; t < TAGS; t++) begin
        tag_known[t]   = 1'b0;
        tag_result[t]  = 1'b0;
        tag_retired[t] = 1'b0;
      end
    end else begin
      // Write-back
      for (int w = 0; w < L; w++) begin
        if (wb_done_i[w] && tag_known[wb_done_tag_i[w]]) begin
          done[tag_slot[wb_done_tag_i[w]]][tag_pos[wb_done_tag_i[w]]]++;
          tag_known[wb_done_tag_i[w]]   = 1'b0;
          tag_result[wb_done_tag_i[w]]  = 1'b0;
          tag_retired[wb_done_tag_i[w]] = 1'b0;
        end
      end

      // Issue from early depth
      if (issue_valid_i && issue_ready_o && !(issue_i.valid[0] && issue_i.quad[0].tile_end)) begin
        for (int q = 0; q < L; q++) begin
          if (issue_i.valid[q]) begin
            entry_t e;
            e.slot   = int'(issue_i.quad[q].slot);
            e.pos    = int'(issue_i.quad[q].pos) % POSITIONS;
            e.ticket = issued[e.slot][e.pos];
            issued[e.slot][e.pos]++;
            waiting[key_of(issue_i.quad[q].seq, issue_i.quad[q].x, issue_i.quad[q].y)] = e;
          end
        end
      end

      // Issue to the shader, which names the tag
      if (quad_valid_o && quad_ready_i) begin
        for (int l = 0; l < L; l++) begin
          if (quad_o.valid[l]) begin
            logic [SEQ_W+2*FRAME_W-1:0] key;
            int                         tag;
            key = key_of(quad_o.quad[l].seq, quad_o.quad[l].x, quad_o.quad[l].y);
            tag = int'(quad_o.quad[l].tag) % TAGS;
            if (waiting.exists(key)) begin
              tag_slot[tag]   = waiting[key].slot;
              tag_pos[tag]    = waiting[key].pos;
              tag_ticket[tag] = waiting[key].ticket;
              tag_known[tag]  = 1'b1;
              waiting.delete(key);
            end else begin
              $error("%m: tag %0d issued to the shader was never accepted", tag);
            end
          end
        end
      end

      // Last result beat of a quad, and its last retire beat
      if (result_valid_i && result_ready_o) begin
        for (int l = 0; l < L; l++) begin
          if (result_i.valid[l] && result_i.res[l].last) begin
            int tag;
            tag             = int'(result_i.res[l].tag) % TAGS;
            tag_result[tag] = 1'b1;
            tag_early[tag]  = tag_known[tag] && tag_ticket[tag] > done[tag_slot[tag]][tag_pos[tag]];
          end
        end
      end
      for (int l = 0; l < L; l++) begin
        if (retire_valid_o && retire_ready_i && retire_o.valid[l]) begin
          retires++;
          if (retire_o.quad[l].last) begin
            tag_retired[int'(retire_o.quad[l].tag) % TAGS] = 1'b1;
            if (tag_early[int'(retire_o.quad[l].tag) % TAGS]) early_retires++;
          end
        end
      end
    end
  end

  // Settled before the clock edge, from the state of the last one
  logic [L-1:0] order_ok;
  logic [L-1:0] place_ok;
  logic [L-1:0] state_ok;

  always_comb begin
    for (int l = 0; l < L; l++) begin
      int tag;
      tag         = int'(retire_o.quad[l].tag) % TAGS;
      order_ok[l] = tag_known[tag] && tag_ticket[tag] == done[tag_slot[tag]][tag_pos[tag]];
      place_ok[l] = tag_known[tag] && tag_slot[tag] == int'(retire_o.quad[l].slot)
                 && tag_pos[tag] == int'(retire_o.quad[l].pos) % POSITIONS;
      state_ok[l] = tag_result[tag] && !tag_retired[tag];
    end
  end

  // ---------------------------------------------------------------------------
  // Retire order at each position follows issue order
  // ---------------------------------------------------------------------------
  // A quad retires only while every older quad at its slot and position has
  // written back. Quads at one position cover the same samples, so this is
  // sequence order at each sample.
  for (genvar l = 0; l < L; l++) begin : g_lane
    a_retire_order : assert property (@(posedge clk_i) disable iff (!rst_ni)
        retire_valid_o && retire_ready_i && retire_o.valid[l] |-> order_ok[l])
      else $error("%m: tag %0d retired ahead of an older quad at its position",
                  retire_o.quad[l].tag);

    a_retire_place : assert property (@(posedge clk_i) disable iff (!rst_ni)
        retire_valid_o && retire_ready_i && retire_o.valid[l] |-> place_ok[l])
      else $error("%m: tag %0d retired at another slot or position", retire_o.quad[l].tag);

    a_retire_state : assert property (@(posedge clk_i) disable iff (!rst_ni)
        retire_valid_o && retire_ready_i && retire_o.valid[l] |-> state_ok[l])
      else $error("%m: tag %0d retired before its result or twice", retire_o.quad[l].tag);
  end

  final begin
    $display("tpz_order_sva: checked %0d retire beats", retires);
    $display("tpz_order_sva: reached %0d retires of a quad whose result returned before an %s",
             early_retires, "older quad at its position wrote back");
  end

endmodule

bind tpz_order tpz_order_sva #(
    .TAGS     (TAGS),
    .POSITIONS(POSITIONS)
) u_order_sva (
    .*
);
