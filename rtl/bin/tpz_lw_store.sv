// =============================================================================
// tpz_lw_store.sv : banked tail store with its write buffer
// =============================================================================
`include "tpz_assert.svh"

module tpz_lw_store
  import tpz_pkg::*;
  import tpz_lw_pkg::*;
#(
    parameter int unsigned STORE_LINES = LW_STORE_LINES,
    localparam int unsigned STORE_W = $clog2(STORE_LINES)
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    // Reads, with the head for the walks
    input  logic                   rd_en_i,
    input  logic                   rd_want_i,
    input  logic                   rd_walk_i,
    input  logic     [STORE_W-1:0] rd_walk_line_i,
    input  logic     [STORE_W-1:0] rd_queue_line_i,
    input  logic                   rd_head_i,
    input  logic     [STORE_W-1:0] rd_line_i,
    output lw_line_t               rd_data_o,
    // Write-backs
    input  logic     [STORE_W-1:0] wr_line_i,
    input  logic                   wr_next_load_i,
    input  logic     [STORE_W-1:0] wr_next_line_i,
    output logic                   wr_room_o,
    input  logic                   wr_en_i,
    input  logic                   wr_held_i,
    input  logic                   wr_first_i,
    input  lw_line_t               wr_data_i,
    output logic                   empty_o
);

  localparam int unsigned ROWS = STORE_LINES / LW_BANKS;
  localparam int unsigned ROW_W = STORE_W - LW_BANK_W;
  localparam int unsigned WORD_W = $bits(lw_store_word_t);
  localparam int unsigned WB_SLOT_W = $clog2(LW_WB_DEPTH);

  // Bank of a line: the low bits, exclusive-ORed with the row folded to the
  // bank width and rotated by one, so that diagonals spread over the banks
  function automatic logic [LW_BANK_W-1:0] bank_of(logic [STORE_W-1:0] line);
    logic [LW_BANK_W-1:0] fold;
    fold = '0;
    for (int index = 0; index < ROW_W; index++) begin
      fold[index%LW_BANK_W] ^= line[LW_BANK_W+index];
    end
    bank_of = line[LW_BANK_W-1:0] ^ {fold[LW_BANK_W-2:0], fold[LW_BANK_W-1]};
  endfunction

  // ---------------------------------------------------------------------------
  // Write buffer
  // ---------------------------------------------------------------------------
  logic           [LW_WB_DEPTH-1:0]              wb_valid_q;
  logic           [LW_WB_DEPTH-1:0][STORE_W-1:0] wb_line_q;
  lw_store_word_t [LW_WB_DEPTH-1:0]              wb_data_q;
  logic           [LW_WB_DEPTH-1:0]              rd_match;
  logic           [LW_WB_DEPTH-1:0]              wr_match;
  logic           [LW_WB_DEPTH-1:0]              wr_same_q;
  logic           [LW_WB_DEPTH-1:0]              wr_same_d;
  logic           [LW_WB_DEPTH-1:0]              insert;
  logic           [LW_WB_DEPTH-1:0]              drainable;
  logic                                          rd_hit;
  logic           [  WB_SLOT_W-1:0]              rd_slot;
  logic           [  WB_SLOT_W-1:0]              wr_slot;
  logic           [  WB_SLOT_W-1:0]              free_slot;
  logic           [  WB_SLOT_W-1:0]              drain_slot;
  logic                                          drain;
  logic                                          bank_read;
  logic                                          bank_wanted;
  logic           [  LW_BANK_W-1:0]              rd_bank;
  lw_store_word_t                                wr_word;

  assign rd_bank = bank_of(rd_line_i);

  always_comb begin
    wr_word.empty     = wr_data_i.list.empty;
    wr_word.tail      = wr_data_i.list.tail;
    wr_word.offset    = wr_data_i.list.offset;
    wr_word.first_seq = wr_data_i.list.first_seq;
    wr_word.last_seq  = wr_data_i.list.last_seq;
    wr_word.last_rec  = wr_data_i.list.last_rec;
    wr_word.beat      = wr_data_i.beat;
  end

  // A line is buffered at most once, so at most one entry matches. The write
  // compare is registered from the line that the write port will show in the
  // next clock, so the room test and the drain choice start from flops.
  always_comb begin
    rd_slot   = '0;
    wr_slot   = '0;
    free_slot = '0;
    for (int slot = LW_WB_DEPTH - 1; slot >= 0; slot--) begin
      rd_match[slot] = wb_valid_q[slot] && (wb_line_q[slot] == rd_line_i);
      wr_match[slot] = wb_valid_q[slot] && wr_same_q[slot];
      if (rd_match[slot]) begin
        rd_slot = WB_SLOT_W'(slot);
      end
      if (wr_match[slot]) begin
        wr_slot = WB_SLOT_W'(slot);
      end
      if (!wb_valid_q[slot]) begin
        free_slot = WB_SLOT_W'(slot);
      end
    end
  end

  assign rd_hit    = rd_en_i && (rd_match != '0);
  assign bank_read = rd_en_i && !rd_hit;

  // The drain keeps off the bank of any read that the loop may make in this
  // clock, whether or not the loop advances, so the drain choice does not
  // wait for the advance. A stall on the write buffer itself makes no read.
  // The buffer and bank compares are made against the walk's line and the
  // queue head's line apart, both registers, and only then selected, so the
  // drain choice does not wait for the read-line select.
  logic [LW_WB_DEPTH-1:0] walk_match;
  logic [LW_WB_DEPTH-1:0] queue_match;
  logic [LW_WB_DEPTH-1:0] walk_same_bank;
  logic [LW_WB_DEPTH-1:0] queue_same_bank;
  logic [LW_WB_DEPTH-1:0] want_match;
  logic [LW_WB_DEPTH-1:0] want_same_bank;
  logic [  LW_BANK_W-1:0] walk_bank;
  logic [  LW_BANK_W-1:0] queue_bank;

  assign walk_bank  = bank_of(rd_walk_line_i);
  assign queue_bank = bank_of(rd_queue_line_i);

  always_comb begin
    for (int slot = 0; slot < LW_WB_DEPTH; slot++) begin
      walk_match[slot]      = wb_valid_q[slot] && (wb_line_q[slot] == rd_walk_line_i);
      queue_match[slot]     = wb_valid_q[slot] && (wb_line_q[slot] == rd_queue_line_i);
      walk_same_bank[slot]  = (bank_of(wb_line_q[slot]) == walk_bank);
      queue_same_bank[slot] = (bank_of(wb_line_q[slot]) == queue_bank);
    end
  end

  assign want_match     = rd_walk_i ? walk_match : queue_match;
  assign want_same_bank = rd_walk_i ? walk_same_bank : queue_same_bank;
  assign bank_wanted    = rd_want_i && (want_match == '0);
  assign wr_room_o      = (wr_match != '0) || !(&wb_valid_q);
  assign empty_o        = (wb_valid_q == '0);

  // Drain the lowest entry whose bank is free and whose line is not held for
  // write-back. The held line is also tested whether or not the loop
  // advances.
  always_comb begin
    drain      = 1'b0;
    drain_slot = '0;
    for (int slot = LW_WB_DEPTH - 1; slot >= 0; slot--) begin
      drainable[slot] = wb_valid_q[slot] && !(wr_held_i && wr_match[slot]) &&
          !(bank_wanted && want_same_bank[slot]);
      if (drainable[slot]) begin
        drain      = 1'b1;
        drain_slot = WB_SLOT_W'(slot);
      end
    end
  end

  // Next write compare: an entry that takes the write line in this clock
  // holds the current line, and the write port moves on only when the loop
  // loads S3
  logic wr_next_new;
  assign wr_next_new = (wr_next_line_i == wr_line_i);

  always_comb begin
    for (int slot = 0; slot < LW_WB_DEPTH; slot++) begin
      insert[slot] = wr_en_i && (wr_match == '0) && (free_slot == WB_SLOT_W'(slot));
      if (insert[slot]) begin
        wr_same_d[slot] = wr_next_load_i ? wr_next_new : 1'b1;
      end else begin
        wr_same_d[slot] = wr_next_load_i ? (wr_next_line_i == wb_line_q[slot]) : wr_same_q[slot];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wb_valid_q <= '0;
      wb_line_q  <= '0;
      wr_same_q  <= '1;
    end else begin
      if (drain) begin
        wb_valid_q[drain_slot] <= 1'b0;
      end
      if (wr_en_i && (wr_match == '0)) begin
        wb_valid_q[free_slot] <= 1'b1;
        wb_line_q[free_slot]  <= wr_line_i;
      end
      wr_same_q <= wr_same_d;
    end
  end

  // Buffered data has no reset, like the RAM behind it
  always_ff @(posedge clk_i) begin
    if (wr_en_i) begin
      wb_data_q[(wr_match!='0)?wr_slot : free_slot] <= wr_word;
    end
  end

  // ---------------------------------------------------------------------------
  // Banks
  // ---------------------------------------------------------------------------
  logic           [ LW_BANKS-1:0] bank_rd_en;
  logic           [ LW_BANKS-1:0] bank_wr_en;
  lw_store_word_t [ LW_BANKS-1:0] bank_data;
  logic           [LW_BANK_W-1:0] drain_bank;
  logic           [    ROW_W-1:0] drain_row;
  lw_store_word_t                 drain_word;

  assign drain_bank = bank_of(wb_line_q[drain_slot]);
  assign drain_row  = wb_line_q[drain_slot][STORE_W-1:LW_BANK_W];
  assign drain_word = wb_data_q[drain_slot];

  for (genvar bank = 0; bank < LW_BANKS; bank++) begin : g_bank
    assign bank_rd_en[bank] = bank_read && (rd_bank == LW_BANK_W'(bank));
    assign bank_wr_en[bank] = drain && (drain_bank == LW_BANK_W'(bank));

    tpz_ram_1rw #(
        .WIDTH(WORD_W),
        .DEPTH(ROWS)
    ) u_bank (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .en_i     (bank_rd_en[bank] || bank_wr_en[bank]),
        .we_i     (bank_wr_en[bank]),
        .addr_i   (bank_wr_en[bank] ? drain_row : rd_line_i[STORE_W-1:LW_BANK_W]),
        .wr_data_i(drain_word),
        .rd_data_o(bank_data[bank])
    );
  end

  // ---------------------------------------------------------------------------
  // Head array
  // ---------------------------------------------------------------------------
  logic               head_wr;
  logic               head_rd;
  logic [CHUNK_W-1:0] head_data;

  assign head_wr = wr_en_i && wr_first_i;
  assign head_rd = rd_en_i && rd_head_i;

  tpz_ram_1rw #(
      .WIDTH(CHUNK_W),
      .DEPTH(STORE_LINES)
  ) u_heads (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .en_i     (head_wr || head_rd),
      .we_i     (head_wr),
      .addr_i   (head_wr ? wr_line_i : rd_line_i),
      .wr_data_i(wr_data_i.list.head),
      .rd_data_o(head_data)
  );

  // ---------------------------------------------------------------------------
  // Read data
  // ---------------------------------------------------------------------------
  // A drain into the bank just read may change the macro's output, so the
  // read data is held in a register from the clock after the read.
  logic                          rd_fresh_q;
  logic                          forward_sel_q;
  logic           [LW_BANKS-1:0] bank_sel_q;
  logic                          head_fresh_q;
  lw_store_word_t                forward_q;
  logic           [ CHUNK_W-1:0] head_hold_q;
  lw_store_word_t                word;
  logic           [ CHUNK_W-1:0] head;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_fresh_q    <= 1'b0;
      forward_sel_q <= 1'b1;
      bank_sel_q    <= '0;
      head_fresh_q  <= 1'b0;
      head_hold_q   <= '0;
    end else begin
      rd_fresh_q    <= rd_en_i;
      forward_sel_q <= !bank_read;
      bank_sel_q    <= bank_read ? LW_BANKS'(1) << rd_bank : '0;
      head_fresh_q  <= head_rd;
      if (head_fresh_q) begin
        head_hold_q <= head_data;
      end
    end
  end

  // One register holds either the forwarded word of a buffer hit or the word
  // last read, and the output is an AND-OR of it and the banks under one-hot
  // registered selects, to keep the select fan-out off the append stage.
  always_ff @(posedge clk_i) begin
    if (rd_hit) begin
      forward_q <= wb_data_q[rd_slot];
    end else if (rd_fresh_q) begin
      forward_q <= word;
    end
  end

  always_comb begin
    word = forward_sel_q ? forward_q : '0;
    for (int bank = 0; bank < LW_BANKS; bank++) begin
      word |= bank_sel_q[bank] ? bank_data[bank] : '0;
    end
  end

  assign head = head_fresh_q ? head_data : head_hold_q;

  always_comb begin
    rd_data_o                = '0;
    rd_data_o.list.empty     = word.empty;
    rd_data_o.list.head      = head;
    rd_data_o.list.tail      = word.tail;
    rd_data_o.list.offset    = word.offset;
    rd_data_o.list.first_seq = word.first_seq;
    rd_data_o.list.last_seq  = word.last_seq;
    rd_data_o.list.last_rec  = word.last_rec;
    rd_data_o.beat           = word.beat;
    rd_data_o.mask           = store_mask(word.offset[3:0]);
  end

  // The mask is rebuilt from the offset, and is not kept
  logic unused_mask;
  assign unused_mask = ^wr_data_i.mask;

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  if (STORE_LINES % LW_BANKS != 0 || ROW_W < 1) begin : g_size_check
    $error("tpz_lw_store: STORE_LINES must be a multiple of LW_BANKS above it");
  end

  `TPZ_ASSERT(a_store_room, wr_en_i |-> wr_room_o)
  `TPZ_ASSERT(a_store_held, wr_en_i |-> wr_held_i)
  `TPZ_ASSERT(a_store_want, rd_en_i |-> rd_want_i)
  `TPZ_ASSERT(a_store_want_line,
              rd_want_i |-> rd_line_i == (rd_walk_i ? rd_walk_line_i : rd_queue_line_i))
  for (genvar slot = 0; slot < LW_WB_DEPTH; slot++) begin : g_same_check
    `TPZ_ASSERT(a_store_wr_same, wr_same_q[slot] == (wb_line_q[slot] == wr_line_i))
  end
  `TPZ_ASSERT(a_store_one_port, (bank_rd_en & bank_wr_en) == '0)
  `TPZ_ASSERT(a_store_one_match, $onehot0(rd_match) && $onehot0(wr_match))
  `TPZ_ASSERT(a_store_head_port, !(head_wr && head_rd))
  // A stalled write always finds room in the next clock, because the loop
  // then wants no read
  `TPZ_ASSERT(a_store_stall_no_read, wr_held_i && !wr_room_o |-> !rd_want_i)
  `TPZ_ASSERT(a_store_stall_drains, (&wb_valid_q) && !rd_want_i |-> drain)
  // The mask kept in the loop is the one the offset gives
  `TPZ_ASSERT(a_store_mask_rule, wr_en_i && !wr_data_i.list.empty |-> wr_data_i.mask == store_mask(
                                 wr_data_i.list.offset[3:0]))
  `TPZ_ASSERT_KNOWN(a_store_ctrl_known, {wr_room_o, empty_o, drain, bank_rd_en})
  `TPZ_ASSERT(a_store_read_select, $onehot({forward_sel_q, bank_sel_q}))

endmodule
