// =============================================================================
// tb_selftest_op.svh : one burst issued by the self-test manager
// =============================================================================
class tb_selftest_op;

  bit          write;
  bit [5:0]    id;
  bit [39:0]   addr;
  int unsigned beats;
  int unsigned done_beats;
  longint      index;
  longint      accepted;
  bit          error_expected;
  bit [31:0]   data[];
  bit [3:0]    strb[];

  // Index of the last 64-byte line the burst touches
  function bit [33:0] beat_addr_last(int unsigned bytes);
    return 34'((addr + 40'(beats * bytes) - 1) >> 6);
  endfunction

endclass
