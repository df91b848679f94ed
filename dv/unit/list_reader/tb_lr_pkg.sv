// =============================================================================
// tb_lr_pkg.sv : byte memory shared by the testbench memory ports
// =============================================================================
package tb_lr_pkg;

  class tb_mem;
    byte unsigned data[longint unsigned];

    function byte unsigned rd(longint unsigned addr);
      if (data.exists(addr)) begin
        return data[addr];
      end
      return 8'hA5;
    endfunction

    function void wr(longint unsigned addr, byte unsigned value);
      data[addr] = value;
    endfunction

    function void wr32(longint unsigned addr, int unsigned value);
      for (int i = 0; i < 4; i++) begin
        data[addr+i] = value[8*i+:8];
      end
    endfunction

    function void wr64(longint unsigned addr, longint unsigned value);
      for (int i = 0; i < 8; i++) begin
        data[addr+i] = value[8*i+:8];
      end
    endfunction

    function void clear();
      data.delete();
    endfunction
  endclass

endpackage
