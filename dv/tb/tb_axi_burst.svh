// =============================================================================
// tb_axi_burst.svh : one AXI burst inside the memory model
// =============================================================================
class tb_axi_burst;

  bit [5:0]    id;
  bit [39:0]   addr;
  int unsigned beats;
  int unsigned done_beats;
  bit [1:0]    resp;
  int          error_beat = -1;  // the one read beat that carries resp, or -1 for every beat
  longint      ready_cycle;
  longint      order;
  bit          held;

  // Write data, 32-bit words in address order
  bit [31:0]   data[$];
  bit [3:0]    strb[$];

  function bit [39:0] beat_addr(int unsigned beat, int unsigned bytes);
    return (addr & ~40'(bytes - 1)) + 40'(beat * bytes);
  endfunction

endclass
