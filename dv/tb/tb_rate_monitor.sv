// =============================================================================
// tb_rate_monitor.sv : binning and render windows of each pass
// =============================================================================
module tb_rate_monitor
  import tpz_pkg::*;
  import tb_pkg::*;
(
    input logic                clk_i,
    input logic                rst_ni,
    input logic                tri_valid_i,
    input logic                tri_ready_i,
    input tri_beat_t           tri_i,
    input logic                quad_valid_i,
    input logic                quad_ready_i,
    input shader_issue_t       quad_i,
    input logic                awvalid_i,
    input logic                awready_i,
    input logic [AXI_ID_W-1:0] awid_i,
    input logic                wvalid_i,
    input logic                wready_i,
    input logic                wlast_i,
    input logic                bvalid_i,
    input logic                bready_i,
    input logic [AXI_ID_W-1:0] bid_i
);

  localparam logic [AXI_CLASS_W-1:0] STORE_CLASS = CLS_RT_STORE;

  typedef struct {
    longint cycle;
    int     pass;
  } burst_end_t;

  // ---------------------------------------------------------------------------
  // Per-pass records
  // ---------------------------------------------------------------------------
  // Binning side, indexed by the pass ordinal on the triangle input
  longint           bin_triangles [int];
  longint           bin_first     [int];
  longint           bin_last      [int];
  longint           bin_marker    [int];
  longint           bin_idle      [int];
  longint           bin_accepts   [int][$];
  longint           idle_count;
  int               input_pass;

  // Render side, indexed by the pass identity of the quads
  longint           render_pixels [int];
  longint           render_first  [int];
  longint           render_last   [int];
  longint           render_quads  [int];
  longint           render_beats  [int];
  longint           render_write  [int];
  longint           render_resp   [int];
  int               render_pass;

  // Write bursts, paired with their addresses in order
  logic [AXI_CLASS_W-1:0] aw_class   [$];
  burst_end_t             w_end      [$];
  logic [AXI_CLASS_W-1:0] burst_class;
  burst_end_t             burst_end;

  // ---------------------------------------------------------------------------
  // Triangle input
  // ---------------------------------------------------------------------------
  // A clock without a beat inside the window is counted, so a rate limited
  // by the geometry model is seen as such.
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bin_triangles.delete();
      bin_first.delete();
      bin_last.delete();
      bin_marker.delete();
      bin_idle.delete();
      bin_accepts.delete();
      idle_count = 0;
      input_pass = 0;
    end else begin
      if (bin_first.exists(input_pass) && !tri_valid_i) idle_count++;

      if (tri_valid_i && tri_ready_i) begin
        if (tri_i.eop) begin
          bin_marker[input_pass] = cycle;
          input_pass++;
        end else begin
          if (!bin_first.exists(input_pass)) begin
            bin_first[input_pass]     = cycle;
            bin_triangles[input_pass] = 0;
            idle_count                = 0;
          end
          bin_last[input_pass] = cycle;
          bin_idle[input_pass] = idle_count;
          bin_accepts[input_pass].push_back(cycle);
          bin_triangles[input_pass]++;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Quads and render-target writes
  // ---------------------------------------------------------------------------
  // Renders never overlap, so every store write belongs to the pass of the
  // latest quad issued.
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      render_pixels.delete();
      render_first.delete();
      render_last.delete();
      render_quads.delete();
      render_beats.delete();
      render_write.delete();
      render_resp.delete();
      render_pass = -1;
      aw_class.delete();
      w_end.delete();
    end else begin
      if (quad_valid_i && quad_ready_i) begin
        for (int lane = 0; lane < QUADS_PER_CLK; lane++) begin
          if (quad_i.valid[lane]) begin
            render_pass = int'(quad_i.quad[lane].pass);
            if (!render_first.exists(render_pass)) begin
              render_first[render_pass]  = cycle;
              render_pixels[render_pass] = 0;
              render_quads[render_pass]  = 0;
              render_beats[render_pass]  = 0;
            end
            render_last[render_pass] = cycle;
            render_quads[render_pass]++;
            render_pixels[render_pass] += $countones(quad_i.quad[lane].pix_mask);
          end
        end
        if (render_pass >= 0) render_beats[render_pass]++;
      end

      if (awvalid_i && awready_i) aw_class.push_back(awid_i[AXI_ID_W-1-:AXI_CLASS_W]);
      if (wvalid_i && wready_i && wlast_i) w_end.push_back('{cycle: cycle, pass: render_pass});
      while (aw_class.size() > 0 && w_end.size() > 0) begin
        burst_class = aw_class.pop_front();
        burst_end   = w_end.pop_front();
        if (burst_class == STORE_CLASS && burst_end.pass >= 0)
          render_write[burst_end.pass] = burst_end.cycle;
      end

      if (bvalid_i && bready_i && bid_i[AXI_ID_W-1-:AXI_CLASS_W] == STORE_CLASS && render_pass >= 0)
        render_resp[render_pass] = cycle;
    end
  end

  // ---------------------------------------------------------------------------
  // Report
  // ---------------------------------------------------------------------------
  // The replay buffer takes 256 beats ahead of the list writer, so the whole
  // window can hide a slower list writer. The accept cycle of the beat just
  // before the last quarter of the pass is printed, so that a steady-state
  // rate can be taken over that quarter.
  final begin
    longint count;
    longint quarter;

    foreach (bin_first[pass]) begin
      count   = bin_triangles[pass];
      quarter = bin_accepts[pass][count-count/4-1];
      $display("rate: bin pass %0d triangles %0d first %0d last %0d marker %0d idle %0d quarter %0d",
               pass, count, bin_first[pass], bin_last[pass],
               bin_marker.exists(pass) ? bin_marker[pass] : -1, bin_idle[pass], quarter);
    end
    foreach (render_first[pass])
      $display("rate: render pass %0d pixels %0d quads %0d beats %0d first %0d last %0d write %0d response %0d",
               pass, render_pixels[pass], render_quads[pass], render_beats[pass], render_first[pass],
               render_last[pass],
               render_write.exists(pass) ? render_write[pass] : -1,
               render_resp.exists(pass) ? render_resp[pass] : -1);
  end

endmodule
