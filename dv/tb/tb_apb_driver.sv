// =============================================================================
// tb_apb_driver.sv : APB4 program runner and reset control
// =============================================================================
`include "tb_assert.svh"

module tb_apb_driver
  import tpz_pkg::*;
  import tb_pkg::*;
(
    input  logic                  clk_i,
    output logic                  rst_no,
    output logic                  psel_o,
    output logic                  penable_o,
    output logic                  pwrite_o,
    output logic [APB_ADDR_W-1:0] paddr_o,
    output logic [          31:0] pwdata_o,
    output logic [           3:0] pstrb_o,
    output logic [           2:0] pprot_o,
    input  logic                  pready_i,
    input  logic [          31:0] prdata_i,
    input  logic                  pslverr_i,
    input  logic                  irq_i,
    output logic                  done_o
);

  localparam int unsigned POWER_ON_RESET = 16;
  localparam int unsigned POLL_GAP = 8;

  // The checks below use rst_ni like every other model
  logic rst_ni;
  assign rst_ni = rst_no;

  typedef enum {
    OP_WRITE,
    OP_READ,
    OP_POLL,
    OP_WAIT_IRQ,
    OP_WAIT_RESP,
    OP_IDLE,
    OP_RESET,
    OP_RESET_ACCESS,
    OP_COUNT,
    OP_COUNTED,
    OP_END
  } op_e;

  typedef struct {
    op_e         op;
    logic [31:0] addr;
    logic [31:0] data;
    logic [31:0] mask;
    int          line;
    int          cls;
    logic [39:0] window_base;
    logic [39:0] window_bytes;
  } command_t;

  command_t commands          [$];
  int       log_fd;
  int       staged_targets;
  longint   stat_accesses = 0;
  longint   stat_slverr = 0;
  bit       last_slverr;

  // ---------------------------------------------------------------------------
  // Program
  // ---------------------------------------------------------------------------
  // Addresses and data are hexadecimal, cycle counts decimal
  function automatic bit load_program(string path);
    int              fd;
    int              line_number = 0;
    string           line;
    string           words           [$];
    logic     [63:0] value           [3];
    longint          count;
    bit              ok;
    command_t        command;

    fd = $fopen(path, "r");
    if (fd == 0) begin
      tb_error($sformatf("cannot open %s", path));
      return 1'b0;
    end
    while ($fgets(
        line, fd
    ) > 0) begin
      line_number++;
      if (blank_line(line)) continue;
      split_words(line, words);
      value[0] = '0;
      value[1] = '0;
      value[2] = '0;
      ok = 1'b1;
      for (int i = 1; i < words.size() && i <= 3; i++) ok &= parse_hex(words[i], value[i-1]);
      command.addr = value[0][31:0];
      command.data = value[1][31:0];
      command.mask = value[2][31:0];
      command.line = line_number;
      if (words[0] == "W" && words.size() == 3) command.op = OP_WRITE;
      else if (words[0] == "R" && words.size() == 4) command.op = OP_READ;
      else if (words[0] == "POLL" && words.size() == 4) command.op = OP_POLL;
      else if (words[0] == "WAIT_IRQ" && words.size() == 1) command.op = OP_WAIT_IRQ;
      else if (words[0] == "END" && words.size() == 1) command.op = OP_END;
      else if (words[0] == "WAIT_RESP" && words.size() == 3) begin
        ok = parse_decimal(words[1], count) && count < 8;
        command.addr = 32'(count);
        ok &= parse_decimal(words[2], count) && count > 0 && count < (64'h1 << 31);
        command.data = 32'(count);
        command.op   = OP_WAIT_RESP;
      end
      else if ((words[0] == "IDLE" || words[0] == "RESET" || words[0] == "RESET_ACCESS") &&
               words.size() == 2) begin
        ok = parse_decimal(words[1], count) && count < (64'h1 << 31);
        command.op = words[0] == "IDLE" ? OP_IDLE : words[0] == "RESET" ? OP_RESET : OP_RESET_ACCESS;
        command.addr = 32'(count);
      end else if (words[0] == "COUNT" && words.size() == 4) begin
        // COUNT class addr bytes, with the class in decimal
        ok = parse_decimal(words[1], count) && count < 8 && parse_hex(words[2], value[1]) &&
            parse_hex(words[3], value[2]) && value[1] < (64'h1 << 40) && value[2] < (64'h1 << 40);
        command.op           = OP_COUNT;
        command.cls          = int'(count);
        command.window_base  = value[1][39:0];
        command.window_bytes = value[2][39:0];
      end else if (words[0] == "COUNTED" && words.size() == 3) begin
        // COUNTED min max, in decimal
        ok = parse_decimal(words[1], count) && count < (64'h1 << 31);
        command.addr = 32'(count);
        ok &= parse_decimal(words[2], count) && count < (64'h1 << 31) && count >= command.addr;
        command.data = 32'(count);
        command.op   = OP_COUNTED;
      end else ok = 1'b0;
      if (command.op inside {OP_WRITE, OP_READ, OP_POLL} &&
          (value[0] >= (1 << APB_ADDR_W) || value[0][1:0] != 0 || value[1][63:32] != 0 ||
           value[2][63:32] != 0))
        ok = 1'b0;
      if (!ok) begin
        tb_error($sformatf("%s:%0d: cannot parse '%s'", path, line_number, trim(line)));
        $fclose(fd);
        return 1'b0;
      end
      commands.push_back(command);
    end
    $fclose(fd);
    return 1'b1;
  endfunction

  // ---------------------------------------------------------------------------
  // Bus
  // ---------------------------------------------------------------------------
  // Inputs are sampled on the rising edge and outputs driven one time unit
  // later, with blocking assignments, so no update races the design's flops.
  task automatic wait_cycles(longint count);
    repeat (count) @(posedge clk_i);
    #1;
  endtask

  task automatic access (input bit write, input logic [APB_ADDR_W-1:0] addr,
                         input logic [31:0] wdata, output logic [31:0] rdata);
    psel_o    = 1'b1;
    penable_o = 1'b0;
    pwrite_o  = write;
    paddr_o   = addr;
    pwdata_o  = write ? wdata : 32'h0;
    pstrb_o   = write ? 4'hf : 4'h0;
    pprot_o   = 3'b000;
    wait_cycles(1);
    penable_o = 1'b1;
    forever begin
      @(posedge clk_i);
      if (pready_i === 1'b1) break;
    end
    rdata = prdata_i;
    last_slverr = pslverr_i === 1'b1;
    if (last_slverr) begin
      stat_slverr++;
      $display("[%0d] apb: PSLVERR on %s of %03h", cycle, write ? "write" : "read", addr);
    end
    stat_accesses++;
    #1;
    psel_o    = 1'b0;
    penable_o = 1'b0;
  endtask

  // The shader model needs the colour targets of every pass. The staged mode
  // word is noted, and after each submission SUBMIT_STATUS is read (not
  // logged) for the identity the block gave the pass.
  task automatic note_write(logic [APB_ADDR_W-1:0] addr, logic [31:0] data);
    logic [31:0] status;
    if (addr == DESC_MODE) staged_targets = int'(data[7:4]);
    if (addr == REG_SUBMIT && data[0]) begin
      access (1'b0, REG_SUBMIT_STATUS, 32'h0, status);
      if (status[8]) $display("[%0d] apb: submission refused, code %0d", cycle, status[11:9]);
      else pass_targets[status[7:0]] = staged_targets;
    end
  endtask

  // Reset is released two time units after the next rising edge, together
  // with the setup phase of a read of REG_ID, so the first cycle out of reset
  // carries an access.
  task automatic leave_reset();
    logic [31:0] data;
    staged_targets = 0;
    clear_passes();
    region_clear();
    @(posedge clk_i);
    #2;
    rst_no = 1'b1;
    access (1'b0, REG_ID, 32'h0, data);
    if (data !== TPZ_ID_VALUE)
      tb_error($sformatf(
               "apb: REG_ID read %08h right after reset, expected %08h", data, TPZ_ID_VALUE));
  endtask

  // A read of STATUS is started, and rst_no falls in the clock after its
  // first access-phase edge, while the slave still holds PREADY low.
  task automatic reset_in_access(longint cycles);
    psel_o    = 1'b1;
    penable_o = 1'b0;
    pwrite_o  = 1'b0;
    paddr_o   = REG_STATUS;
    pwdata_o  = 32'h0;
    pstrb_o   = 4'h0;
    pprot_o   = 3'b000;
    wait_cycles(1);
    penable_o = 1'b1;
    @(posedge clk_i);
    if (pready_i === 1'b1) tb_error("apb: STATUS read completed before the reset meant to cut it");
    $display("[%0d] apb: reset in an access phase for %0d cycles", cycle, cycles);
    #1;
    rst_no    = 1'b0;
    psel_o    = 1'b0;
    penable_o = 1'b0;
    repeat (cycles > 1 ? cycles - 1 : 0) @(posedge clk_i);
    leave_reset();
  endtask

  task automatic run_program();
    logic [31:0] data;
    foreach (commands[i]) begin
      command_t command = commands[i];
      case (command.op)
        OP_WRITE: begin
          access (1'b1, command.addr[APB_ADDR_W-1:0], command.data, data);
          if (!last_slverr) region_note(command.addr[APB_ADDR_W-1:0], command.data);
          note_write(command.addr[APB_ADDR_W-1:0], command.data);
        end
        OP_READ: begin
          access (1'b0, command.addr[APB_ADDR_W-1:0], 32'h0, data);
          $fdisplay(log_fd, "%03h %08h", command.addr[APB_ADDR_W-1:0], data);
          if (((data ^ command.data) & command.mask) !== 32'h0)
            tb_error($sformatf(
                     "apb.txt:%0d: read %03h gave %08h, expected %08h under mask %08h",
                     command.line,
                     command.addr,
                     data,
                     command.data,
                     command.mask
                     ));
        end
        OP_POLL: begin
          forever begin
            access (1'b0, command.addr[APB_ADDR_W-1:0], 32'h0, data);
            if ((data & command.mask) === command.data) break;
            wait_cycles(POLL_GAP);
          end
          $fdisplay(log_fd, "%03h %08h", command.addr[APB_ADDR_W-1:0], data);
        end
        OP_WAIT_IRQ: begin
          while (irq_i !== 1'b1) @(posedge clk_i);
          #1;
        end
        OP_WAIT_RESP: begin
          // Sampled one time unit after each edge, so the count of that edge is in
          while (memory.class_answers[command.addr] < command.data) begin
            @(posedge clk_i);
            #1;
          end
          $display("[%0d] apb: response %0d of class %0d taken", cycle, command.data, command.addr);
        end
        OP_IDLE: begin
          wait_cycles(command.addr);
        end
        OP_COUNT: begin
          count_class  = command.cls;
          count_lo     = longint'(command.window_base);
          count_hi     = longint'(command.window_base) + longint'(command.window_bytes);
          count_writes = 0;
        end
        OP_COUNTED: begin
          $display("[%0d] apb: %0d class %0d writes counted from %010h", cycle, count_writes,
                   count_class, count_lo);
          if (count_writes < longint'(command.addr) || count_writes > longint'(command.data))
            tb_error($sformatf(
                     "apb.txt:%0d: %0d class %0d write bursts in %010h to %010h, expected %0d to %0d",
                     command.line,
                     count_writes,
                     count_class,
                     count_lo,
                     count_hi - 1,
                     command.addr,
                     command.data
                     ));
          count_class = -1;
        end
        OP_RESET: begin
          $display("[%0d] apb: reset for %0d cycles", cycle, command.addr);
          #1;
          rst_no = 1'b0;
          repeat (command.addr > 1 ? command.addr - 1 : 0) @(posedge clk_i);
          leave_reset();
        end
        OP_RESET_ACCESS: begin
          reset_in_access(command.addr);
        end
        OP_END: begin
          return;
        end
        default: tb_error("apb: bad command");
      endcase
    end
    tb_error("apb.txt has no END");
  endtask

  // Reset starts high and falls at time 1, so that the design sees an edge
  // on its asynchronous reset whatever its random initial state.
  initial begin
    bit loaded;
    rst_no    = 1'b1;
    psel_o    = 1'b0;
    penable_o = 1'b0;
    pwrite_o  = 1'b0;
    paddr_o   = '0;
    pwdata_o  = '0;
    pstrb_o   = '0;
    pprot_o   = '0;
    done_o    = 1'b0;
    tb_config::load();
    clear_passes();
    region_check = 1'b1;
    loaded = load_program(join_path(tb_config::scene_dir, "apb.txt"));
    log_fd = $fopen(join_path(tb_config::scene_dir, "apb_log.txt"), "w");
    if (log_fd == 0) tb_error("cannot write apb_log.txt");
    $display("apb: %0d commands", commands.size());
    #1;
    rst_no = 1'b0;
    repeat (POWER_ON_RESET - 1) @(posedge clk_i);
    leave_reset();
    if (loaded && log_fd != 0) run_program();
    if (log_fd != 0) $fclose(log_fd);
    done_o = 1'b1;
  end

  final begin
    $display("apb: %0d accesses, %0d with PSLVERR", stat_accesses, stat_slverr);
  end

  // ---------------------------------------------------------------------------
  // Protocol checks
  // ---------------------------------------------------------------------------
  `TB_CORE_RESET

  `TB_ASSERT_LOW_IN_RESET(pready_in_reset, pready_i)
  `TB_ASSERT(pready_known, psel_o |-> !$isunknown(pready_i))
  `TB_ASSERT_KNOWN(irq_known, irq_i)
  `TB_ASSERT(enable_needs_select, penable_o |-> psel_o)
  `TB_ASSERT(setup_first, $rose(psel_o) |-> !penable_o)
  `TB_ASSERT(setup_then_access, psel_o && !penable_o |=> psel_o && penable_o)
  `TB_ASSERT(access_hold, psel_o && penable_o && !pready_i |=> psel_o && penable_o && $stable
                          ({pwrite_o, paddr_o, pwdata_o, pstrb_o, pprot_o}))
  `TB_ASSERT(read_data_known, psel_o && penable_o && pready_i && !pwrite_o |-> !$isunknown(prdata_i
                                                                                              ))
  `TB_ASSERT(slverr_known, psel_o && penable_o && pready_i |-> !$isunknown(pslverr_i))

endmodule
