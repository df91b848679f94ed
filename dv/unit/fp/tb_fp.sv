// =============================================================================
// tb_fp.sv : binary32 arithmetic and edge-function unit test
// =============================================================================
`timescale 1ns / 1ps

module tb_fp;

  import tb_fp_model_pkg::*;

  localparam int unsigned CONV_W = 51;
  localparam int CONV_SCALE = -8;
  localparam int unsigned WATCHDOG = 400000;

  logic clk;
  logic rst_n;
  logic en;
  logic in_valid;

  logic [31:0] add_a, add_b, mul_a, mul_b;
  logic [31:0] add_result, mul_result, conv_result, conv32_result;
  logic add_valid, mul_valid, conv_valid, conv32_valid;
  logic signed [CONV_W-1:0] conv_value;
  logic signed [      31:0] conv32_value;

  int unsigned              passed;
  int unsigned              failed;
  int unsigned              ops;
  int unsigned              cycles;

  // ---------------------------------------------------------------------------
  // Devices under test
  // ---------------------------------------------------------------------------
  tpz_fp_add u_add (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .en_i    (en),
      .valid_i (in_valid),
      .a_i     (add_a),
      .b_i     (add_b),
      .valid_o (add_valid),
      .result_o(add_result)
  );

  tpz_fp_mul u_mul (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .en_i    (en),
      .valid_i (in_valid),
      .a_i     (mul_a),
      .b_i     (mul_b),
      .valid_o (mul_valid),
      .result_o(mul_result)
  );

  tpz_fp_from_int #(
      .INT_W(CONV_W),
      .SCALE(CONV_SCALE)
  ) u_conv (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .en_i    (en),
      .valid_i (in_valid),
      .value_i (conv_value),
      .valid_o (conv_valid),
      .result_o(conv_result)
  );

  tpz_fp_from_int #(
      .INT_W(32),
      .SCALE(0)
  ) u_conv32 (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .en_i    (en),
      .valid_i (in_valid),
      .value_i (conv32_value),
      .valid_o (conv32_valid),
      .result_o(conv32_result)
  );

  logic signed [2:0][23:0] edge_x, edge_y;
  logic signed [23:0] edge_origin_x, edge_origin_y;
  logic                         edge_valid;
  tpz_bin_pkg::edge_eq_t [ 2:0] edge_result;
  logic signed           [50:0] edge_area;

  tpz_edge #(
      .USER_W(1)
  ) u_edge (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .en_i      (en),
      .valid_i   (in_valid),
      .x_i       (edge_x),
      .y_i       (edge_y),
      .origin_x_i(edge_origin_x),
      .origin_y_i(edge_origin_y),
      .user_i    (1'b0),
      .valid_o   (edge_valid),
      .edges_o   (edge_result),
      .area_o    (edge_area),
      .user_o    ()
  );

  // Edge functions straight from the coordinate rules, in 64-bit integers
  typedef struct {
    longint a[3];
    longint b[3];
    longint c[3];
    longint area;
  } edge_model_t;

  function automatic edge_model_t model_edges(
      logic signed [2:0][23:0] x, logic signed [2:0][23:0] y, longint origin_x, longint origin_y);
    edge_model_t result;
    longint xs[3], ys[3];
    longint sgn;
    for (int i = 0; i < 3; i++) begin
      xs[i] = longint'($signed(x[i]));
      ys[i] = longint'($signed(y[i]));
    end
    result.area = (xs[1] - xs[0]) * (ys[2] - ys[0]) - (xs[2] - xs[0]) * (ys[1] - ys[0]);
    sgn = (result.area < 0) ? -1 : 1;
    for (int k = 0; k < 3; k++) begin
      int va, vb;
      va = (k + 1) % 3;
      vb = (k + 2) % 3;
      result.a[k] = sgn * (ys[va] - ys[vb]);
      result.b[k] = sgn * (xs[vb] - xs[va]);
      result.c[k] = result.a[k] * (origin_x - xs[va]) + result.b[k] * (origin_y - ys[va]);
    end
    return result;
  endfunction

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  bit [31:0] specials[] = '{
      32'h0000_0000,
      32'h8000_0000,
      32'h7f80_0000,
      32'hff80_0000,
      32'h7fc0_0000,
      32'hffc0_0001,
      32'h7f80_0001,
      32'h0000_0001,
      32'h807f_ffff,
      32'h0080_0000,
      32'h8080_0000,
      32'h7f7f_ffff,
      32'hff7f_ffff,
      32'h3f80_0000,
      32'hbf80_0000,
      32'h3f7f_ffff,
      32'h0080_0001,
      32'h4000_0000,
      32'h3400_0000,
      32'h3380_0000
  };

  function automatic bit [31:0] random_operand();
    bit [31:0] value;
    value = $urandom();
    case ($urandom_range(
        0, 9
    ))
      0: value = specials[$urandom_range(0, specials.size()-1)];
      1: value[30:23] = 8'h00;
      2, 3: value[30:23] = 8'($urandom_range(118, 136));
      4:
      value[30:23] = ($urandom_range(0, 1) != 0) ? 8'($urandom_range(1, 6)) :
          8'($urandom_range(249, 254));
      default: ;
    endcase
    return value;
  endfunction

  function automatic bit [31:0] add_partner(bit [31:0] a);
    bit [31:0] b;
    b = random_operand();
    case ($urandom_range(
        0, 5
    ))
      0: b = {~a[31], a[30:0]};
      1: b = {~a[31], a[30:0] + 31'($urandom_range(0, 6)) - 31'd3};
      2: b = {$urandom_range(0, 1) != 0, 8'(int'(a[30:23]) - $urandom_range(0, 30)), b[22:0]};
      3: b = {~a[31], a[30:23], b[22:0]};
      default: ;
    endcase
    return b;
  endfunction

  function automatic bit [31:0] mul_partner(bit [31:0] a);
    bit [31:0] b;
    int        exponent;
    b = random_operand();
    case ($urandom_range(
        0, 4
    ))
      0: begin
        exponent = 127 - int'(a[30:23]) + 1 + $urandom_range(0, 4) - 2;
        if (exponent >= 1 && exponent <= 254) b[30:23] = 8'(exponent);
      end
      1: begin
        exponent = 127 - int'(a[30:23]) + 254 + $urandom_range(0, 4) - 2;
        if (exponent >= 1 && exponent <= 254) b[30:23] = 8'(exponent);
      end
      default: ;
    endcase
    return b;
  endfunction

  // ---------------------------------------------------------------------------
  // Scoreboard
  // ---------------------------------------------------------------------------
  bit [31:0] add_expect[$];
  bit [31:0] mul_expect[$];
  bit [31:0] conv_expect[$];
  bit [31:0] conv32_expect[$];
  bit [31:0] add_stim[$][2];

  task automatic check(string name, bit [31:0] seen, ref bit [31:0] queue[$], input string detail);
    bit [31:0] expected;
    if (queue.size() == 0) begin
      failed++;
      $display("FAIL %s: result %08h with nothing expected", name, seen);
      return;
    end
    expected = queue.pop_front();
    if (seen === expected) begin
      passed++;
    end else begin
      failed++;
      if (failed < 20)
        $display("FAIL %s %s: expected %08h seen %08h", name, detail, expected, seen);
    end
  endtask

  edge_model_t edge_expect[$];

  task automatic check_edges();
    edge_model_t expected;
    bit          match;
    if (edge_expect.size() == 0) begin
      failed++;
      $display("FAIL edge: result with nothing expected");
      return;
    end
    expected = edge_expect.pop_front();
    match = (longint'(edge_area) == expected.area);
    for (int k = 0; k < 3; k++) begin
      match &= (longint'($signed(edge_result[k].a)) == expected.a[k]);
      match &= (longint'($signed(edge_result[k].b)) == expected.b[k]);
      match &= (longint'($signed(edge_result[k].c)) == expected.c[k]);
    end
    if (match) begin
      passed++;
    end else begin
      failed++;
      if (failed < 20) begin
        $display("FAIL edge: area %0d/%0d c0 %0d/%0d c1 %0d/%0d c2 %0d/%0d", edge_area,
                 expected.area, edge_result[0].c, expected.c[0], edge_result[1].c, expected.c[1],
                 edge_result[2].c, expected.c[2]);
      end
    end
  endtask

  bit [31:0] add_in_q[$][2];
  bit [31:0] mul_in_q[$][2];

  always @(posedge clk) begin
    if (rst_n && en) begin
      if (add_valid) begin
        check("add", add_result, add_expect, $sformatf("%08h + %08h", add_in_q[0][0], add_in_q[0][1]
              ));
        void'(add_in_q.pop_front());
      end
      if (mul_valid) begin
        check("mul", mul_result, mul_expect, $sformatf("%08h * %08h", mul_in_q[0][0], mul_in_q[0][1]
              ));
        void'(mul_in_q.pop_front());
      end
      if (edge_valid) check_edges();
      if (conv_valid) check("conv51", conv_result, conv_expect, "");
      if (conv32_valid) check("conv32", conv32_result, conv32_expect, "");
    end
  end

  // ---------------------------------------------------------------------------
  // Directed cases, then random
  // ---------------------------------------------------------------------------
  bit [31:0] directed[][2] = '{
      '{32'h3f7f_ffff, 32'h0080_0001},
      '{32'h3f7f_ffff, 32'h0080_0000},
      '{32'h7f80_0000, 32'h0000_0000},
      '{32'h7f80_0000, 32'hff80_0000},
      '{32'h0080_0000, 32'h8080_0001},
      '{32'h3f80_0000, 32'hbf80_0000},
      '{32'h8000_0000, 32'h8000_0000},
      '{32'h8000_0000, 32'h0000_0000},
      '{32'h7f7f_ffff, 32'h7f7f_ffff},
      '{32'h4b80_0000, 32'h3f80_0000},
      '{32'h4b80_0000, 32'h3f80_0001},
      '{32'h0040_0000, 32'h3f80_0000}
  };

  // Full-range coordinates, clustered triangles, and shared extremes
  task automatic random_triangle();
    logic signed [2:0][23:0] x, y;
    logic signed [23:0] origin_x, origin_y;
    int spread;
    spread = $urandom_range(4, 23);
    for (int i = 0; i < 3; i++) begin
      x[i] = 24'($urandom()) >>> (23 - spread);
      y[i] = 24'($urandom()) >>> (23 - spread);
      if ($urandom_range(0, 15) == 0) x[i] = ($urandom_range(0, 1) != 0) ? 24'h7fffff : 24'h800000;
      if ($urandom_range(0, 15) == 0) y[i] = ($urandom_range(0, 1) != 0) ? 24'h7fffff : 24'h800000;
    end
    if ($urandom_range(0, 7) == 0) begin
      x[2] = x[0];
      y[2] = y[0];
    end
    origin_x = 24'($urandom_range(0, 1 << 22));
    origin_y = 24'($urandom_range(0, 1 << 22));
    if ($urandom_range(0, 3) == 0) begin
      origin_x = '0;
      origin_y = '0;
    end
    edge_x        <= x;
    edge_y        <= y;
    edge_origin_x <= origin_x;
    edge_origin_y <= origin_y;
    // Expected values are taken from the variables, not the driven signals
    edge_x_next  = x;
    edge_y_next  = y;
    edge_ox_next = origin_x;
    edge_oy_next = origin_y;
  endtask

  logic signed [2:0][23:0] edge_x_next, edge_y_next;
  logic signed [23:0] edge_ox_next, edge_oy_next;

  task automatic drive(bit [31:0] a, bit [31:0] b, bit [31:0] c, bit [31:0] d,
                       logic signed [CONV_W-1:0] value, logic signed [31:0] value32);
    in_valid     <= 1'b1;
    add_a        <= a;
    add_b        <= b;
    mul_a        <= c;
    mul_b        <= d;
    conv_value   <= value;
    conv32_value <= value32;
    random_triangle();
    do begin
      en <= ($urandom_range(0, 9) != 0);
      @(posedge clk);
    end while (!en);
    add_expect.push_back(model_add(a, b));
    mul_expect.push_back(model_mul(c, d));
    conv_expect.push_back(model_conv(longint'(value), CONV_SCALE));
    conv32_expect.push_back(model_conv(longint'(value32), 0));
    edge_expect.push_back(
        model_edges(edge_x_next, edge_y_next, longint'(edge_ox_next), longint'(edge_oy_next)));
    add_in_q.push_back('{a, b});
    mul_in_q.push_back('{c, d});
  endtask

  initial begin
    bit [31:0] a, c;
    logic signed [CONV_W-1:0] value;
    logic signed [31:0] value32;
    passed = 0;
    failed = 0;
    ops    = 20000;
    void'($value$plusargs("ops=%d", ops));
    rst_n    = 1'b0;
    en       = 1'b1;
    in_valid = 1'b0;
    repeat (3) @(posedge clk);
    #1;
    if (add_valid !== 1'b0 || mul_valid !== 1'b0 || conv_valid !== 1'b0 || conv32_valid !== 1'b0
        || edge_valid !== 1'b0) begin
      failed++;
      $display("FAIL valid outputs not low in reset");
    end
    rst_n = 1'b1;
    @(posedge clk);

    foreach (directed[i]) begin
      drive(directed[i][0], directed[i][1], directed[i][0], directed[i][1], CONV_W'(i) - CONV_W'(6),
            32'(i) - 6);
    end
    drive(32'h0, 32'h0, 32'h0, 32'h0, {1'b1, {(CONV_W - 1) {1'b0}}}, 32'h8000_0000);
    drive(32'h0, 32'h0, 32'h0, 32'h0, {1'b0, {(CONV_W - 1) {1'b1}}}, 32'h7fff_ffff);
    drive(32'h0, 32'h0, 32'h0, 32'h0, CONV_W'(24'hffffff) + 2, 32'h0100_0001);

    repeat (ops) begin
      a = random_operand();
      c = random_operand();
      value = CONV_W'({$urandom(), $urandom()}) >>> $urandom_range(0, CONV_W - 1);
      value32 = $urandom();
      if ($urandom_range(0, 3) == 0) value = CONV_W'($signed(16'($urandom())));
      if ($urandom_range(0, 3) == 0) value32 = value32 >>> $urandom_range(0, 31);
      drive(a, add_partner(a), c, mul_partner(c), value, value32);
      if ($urandom_range(0, 7) == 0) begin
        in_valid <= 1'b0;
        en <= 1'b1;
        repeat ($urandom_range(1, 3)) @(posedge clk);
      end
    end
    in_valid <= 1'b0;
    en <= 1'b1;
    repeat (20) @(posedge clk);

    if (add_expect.size() != 0 || mul_expect.size() != 0 || conv_expect.size() != 0
        || conv32_expect.size() != 0 || edge_expect.size() != 0) begin
      failed++;
      $display("FAIL results missing: add %0d mul %0d conv %0d conv32 %0d", add_expect.size(),
               mul_expect.size(), conv_expect.size(), conv32_expect.size());
    end
    $display("tb_fp: %0d passed, %0d failed", passed, failed);
    if (failed != 0 || passed == 0) $error("tb_fp failed");
    $finish;
  end

  // ---------------------------------------------------------------------------
  // Clock and watchdog
  // ---------------------------------------------------------------------------
  initial clk = 1'b0;
  always #1.5 clk = ~clk;

  always @(posedge clk) begin
    cycles++;
    if (cycles > WATCHDOG) begin
      $display("tb_fp: %0d passed, %0d failed", passed, failed + 1);
      $error("tb_fp watchdog expired");
      $finish;
    end
  end

endmodule
