// =============================================================================
// tb_partition.sv : exhaustive tile shape and slice partition test
// =============================================================================
`timescale 1ns / 1ps

module tb_partition;

  import tpz_pkg::*;
  import tb_partition_model_pkg::*;

  localparam int unsigned NUM_FORMATS   = 4;
  localparam int unsigned NUM_DS        = 5;
  localparam int unsigned NUM_SIZES     = 13;
  localparam int unsigned SIZE_PAIRS    = NUM_SIZES * NUM_SIZES;
  localparam int unsigned REPORT_LIMIT  = 20;

  localparam int unsigned SIZES[NUM_SIZES] = '{
    1, 7, 8, 15, 16, 17, 31, 32, 33, 1000, 1920, 16383, 16384
  };

  // Sum of 4^n for n = 0 .. MAX_TARGETS
  function automatic longint colour_sets();
    longint total = 0;
    longint power = 1;
    for (int n = 0; n <= MAX_TARGETS; n++) begin
      total += power;
      power *= NUM_FORMATS;
    end
    return total;
  endfunction

  localparam longint CONFIGS  = colour_sets() * NUM_DS * (MAX_SAMPLES_LOG + 1);
  localparam longint WATCHDOG = 2 * (CONFIGS + NUM_SHAPES * SIZE_PAIRS) + 1000;

  logic       clk;
  pass_desc_t desc;
  partition_t part;

  longint      cycle;
  longint      passed;
  longint      failed;
  longint      configs;
  longint      unfit;
  longint      shape_count[NUM_SHAPES];
  bit          shape_seen [NUM_SHAPES];
  pass_desc_t  shape_desc [NUM_SHAPES];
  longint      field_failed[string];

  // ---------------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------------
  tpz_regs_partition u_dut (
    .clk_i        (clk),
    .rst_ni       (1'b1),
    .shape_desc_i (desc),
    .desc_i       (desc),
    .part_o       (part)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $error("tb_partition: watchdog expired after %0d cycles", cycle);
      $display("tb_partition: %0d passed, %0d failed", passed, failed + 1);
      $finish;
    end
  end

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  function automatic string describe(pass_desc_t d);
    string text = $sformatf("samples_log2 %0d ds %0d targets %0d formats", d.samples_log2,
                            d.ds.fmt, d.num_targets);
    for (int t = 0; t < MAX_TARGETS; t++) text = {text, $sformatf(" %0d", d.rt[t].fmt)};
    return {text, $sformatf(" frame %0dx%0d", d.width, d.height)};
  endfunction

  // Failures are printed and counted, and $error is called once at the end,
  // because Verilator stops at the first $error.
  function automatic void fail(string message);
    failed++;
    if (failed <= REPORT_LIMIT) $display("tb_partition: FAIL %s", message);
  endfunction

  // The design's own partition must also place every slot inside its bank
  function automatic string placement_diff(partition_t p);
    int unsigned slots_per_bank = p.num_slots / 2;
    if (p.num_slots != 2 && p.num_slots != 4) return " slot count not 2 or 4";
    if (slots_per_bank * p.slot_slices > SLICES_PER_BANK) return " slots overrun the bank";
    for (int a = 0; a < NUM_ATT; a++)
      if (p.att_slices[a] != 0 && p.att_base[a] + p.att_slices[a] > p.slot_slices)
        return $sformatf(" attachment %0d overruns the slot", a);
    return "";
  endfunction

  function automatic void count_field(string field, bit differs);
    if (!differs) return;
    if (!field_failed.exists(field)) field_failed[field] = 0;
    field_failed[field]++;
  endfunction

  function automatic void tally(partition_t p, part_model_t model);
    bit att_differs = 1'b0;
    for (int a = 0; a < NUM_ATT; a++)
      att_differs |= p.att_slices[a] != model.att_slices[a] ||
                     (model.att_used[a] && p.att_base[a] != model.att_base[a]);
    count_field("shape", p.shape != model.shape || p.tile_w != model.tile_w ||
                p.tile_h != model.tile_h);
    count_field("tiles_x", p.tiles_x != model.tiles_x);
    count_field("tiles_y", p.tiles_y != model.tiles_y);
    count_field("num_slots", p.num_slots != model.num_slots);
    count_field("slot_slices", p.slot_slices != model.slot_slices);
    count_field("attachments", att_differs);
    count_field("placement", placement_diff(p) != "");
  endfunction

  task automatic apply_and_check(pass_desc_t d);
    part_model_t model;
    string       diff;

    // The shape is registered, so the partition is read a clock later
    @(negedge clk);
    desc = d;
    @(posedge clk);
    @(negedge clk);
    model = partition_model(d);
    configs++;
    if (!model.fits) begin
      unfit++;
      fail($sformatf("no tile shape fits one bank: %s", describe(d)));
    end
    diff = {partition_diff(part, model), placement_diff(part)};
    if (diff != "") begin
      fail($sformatf("%s: design/model%s", describe(d), diff));
      tally(part, model);
    end else begin
      passed++;
    end
    shape_count[model.shape]++;
    if (!shape_seen[model.shape]) begin
      shape_seen[model.shape] = 1'b1;
      shape_desc[model.shape] = d;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    pass_desc_t  d;
    longint      index;
    int unsigned combinations;
    int unsigned code;

    cycle   = 0;
    index   = 0;
    passed  = 0;
    failed  = 0;
    configs = 0;
    unfit   = 0;
    foreach (shape_count[s]) begin
      shape_count[s] = 0;
      shape_seen[s]  = 1'b0;
    end

    // Fields the partition must ignore carry random values
    for (int i = 0; i < $bits(pass_desc_t); i += 32) d[i+:32] = $urandom();

    // Every legal sample count, depth/stencil format and colour format set
    for (int samples_log2 = 0; samples_log2 <= MAX_SAMPLES_LOG; samples_log2++) begin
      for (int ds = 0; ds < NUM_DS; ds++) begin
        for (int targets = 0; targets <= MAX_TARGETS; targets++) begin
          combinations = 1;
          for (int t = 0; t < targets; t++) combinations *= NUM_FORMATS;
          for (int unsigned combination = 0; combination < combinations; combination++) begin
            d.samples_log2 = 2'(samples_log2);
            d.ds.fmt       = ds_fmt_e'(ds);
            d.num_targets  = 4'(targets);
            code           = combination;
            for (int t = 0; t < MAX_TARGETS; t++) begin
              if (t < targets) begin
                d.rt[t].fmt = color_fmt_e'(1 + code % NUM_FORMATS);
                code /= NUM_FORMATS;
              end else begin
                d.rt[t].fmt = color_fmt_e'($urandom_range(0, NUM_FORMATS));
              end
            end
            d.width  = FRAME_W'(SIZES[index % NUM_SIZES]);
            d.height = FRAME_W'(SIZES[(index / NUM_SIZES) % NUM_SIZES]);
            index++;
            apply_and_check(d);
          end
        end
      end
    end
    $display("tb_partition: %0d configurations of %0d expected, %0d with no fitting shape",
             configs, CONFIGS, unfit);
    if (configs != CONFIGS) fail("configuration count differs from the enumeration");

    // Every frame size pair on one configuration of each shape
    for (int s = 0; s < NUM_SHAPES; s++) begin
      if (!shape_seen[s]) begin
        $display("tb_partition: shape %0dx%0d is never chosen in this build",
                 shape_width(s), shape_height(s));
        continue;
      end
      d = shape_desc[s];
      for (int i = 0; i < SIZE_PAIRS; i++) begin
        d.width  = FRAME_W'(SIZES[i % NUM_SIZES]);
        d.height = FRAME_W'(SIZES[i / NUM_SIZES]);
        apply_and_check(d);
      end
    end

    for (int s = 0; s < NUM_SHAPES; s++)
      $display("tb_partition: shape %0dx%0d chosen by %0d checks", shape_width(s),
               shape_height(s), shape_count[s]);
    foreach (field_failed[field])
      $display("tb_partition: %0d checks with %s differing", field_failed[field], field);
    $display("tb_partition: %0d passed, %0d failed", passed, failed);
    if (failed != 0 || passed == 0) $error("tb_partition FAILED");
    $finish;
  end

endmodule
