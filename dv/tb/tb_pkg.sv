// =============================================================================
// tb_pkg.sv : shared testbench state, shading function, helpers
// =============================================================================
package tb_pkg;

  import tpz_pkg::*;

  typedef class tb_memory;

  // ---------------------------------------------------------------------------
  // Failure reporting
  // ---------------------------------------------------------------------------
  int unsigned error_count = 0;
  string first_error = "";
  longint cycle = 0;

  // Aim of a held response: set when the held burst awaits its response,
  // and the clock in which the triangle input took beat +AIM_BEAT, or -1
  bit aim_armed = 1'b0;
  longint aim_cycle = -1;

  // Quads issued to the shader cores while the held burst awaits its
  // response, and whether it has been answered
  longint held_quads = 0;
  bit aim_released = 1'b0;

  function automatic void tb_error(string message);
    if (error_count == 0) first_error = message;
    error_count++;
    $display("[%0d] ERROR %s", cycle, message);
  endfunction

  // ---------------------------------------------------------------------------
  // Shared model state
  // ---------------------------------------------------------------------------
  tb_memory memory;

  // Colour targets of each pass, taken from the APB program at submission
  int pass_targets[256];

  function automatic void clear_passes();
    foreach (pass_targets[i]) pass_targets[i] = -1;
  endfunction

  // Write bursts of one class that start in one address window, counted from
  // the program's COUNT command for its COUNTED check
  int          count_class = -1;
  longint      count_lo;
  longint      count_hi;
  longint      count_writes = 0;

  // ---------------------------------------------------------------------------
  // Heap-side regions
  // ---------------------------------------------------------------------------
  // The free stack and the four page logs as the register writes of the APB
  // program place them. HEAP_PAGES and STACK_BASE count from the CTRL[0]
  // write that starts an initialization. Only tb_top's APB driver sets
  // region_check, so the model self-test, which has no program, runs without
  // the check.
  bit          region_check = 1'b0;
  logic [39:0] region_stack = '0;
  logic [20:0] region_pages = '0;
  logic [39:0] staged_stack = '0;
  logic [31:0] staged_pages = '0;
  logic [39:0] region_logs  [2][2];  // [context][0 list-page, 1 vertex-page]

  function automatic void region_clear();
    region_stack = '0;
    region_pages = '0;
    staged_stack = '0;
    staged_pages = '0;
    foreach (region_logs[c, k]) region_logs[c][k] = '0;
  endfunction

  function automatic void region_note(logic [APB_ADDR_W-1:0] addr, logic [31:0] data);
    int unsigned offset;
    int unsigned ctx;
    int unsigned log;
    case (addr)
      REG_HEAP_PAGES:    staged_pages = 32'(data[20:0]);
      REG_STACK_BASE_LO: staged_stack[31:6] = data[31:6];
      REG_STACK_BASE_HI: staged_stack[39:32] = data[7:0];
      REG_CTRL: begin
        // A size above 2^20 starts no initialization
        if (data[0] && staged_pages <= 32'h10_0000) begin
          region_pages = staged_pages[20:0];
          region_stack = staged_stack;
        end
      end
      default: begin
        if (addr < REG_CTX_BASE || addr >= REG_CTX_BASE + 2 * REG_CTX_STRIDE) return;
        ctx    = (addr - REG_CTX_BASE) / REG_CTX_STRIDE;
        offset = (addr - REG_CTX_BASE) % REG_CTX_STRIDE;
        case (offset)
          CTX_LIST_LOG_LO, CTX_LIST_LOG_HI:     log = 0;
          CTX_VERTEX_LOG_LO, CTX_VERTEX_LOG_HI: log = 1;
          default: return;
        endcase
        if (offset == CTX_LIST_LOG_LO || offset == CTX_VERTEX_LOG_LO)
          region_logs[ctx][log][31:6] = data[31:6];
        else region_logs[ctx][log][39:32] = data[7:0];
      end
    endcase
  endfunction

  // Four bytes per heap page, and for a page log a partial last line
  // rounded up to 64
  function automatic longint region_bytes(int index);
    if (index == 0) return 4 * longint'(region_pages);
    return (4 * longint'(region_pages) + 63) / 64 * 64;
  endfunction

  function automatic string region_name(int index);
    case (index)
      0: return "free stack";
      1: return "list-page log 0";
      2: return "vertex-page log 0";
      3: return "list-page log 1";
      default: return "vertex-page log 1";
    endcase
  endfunction

  function automatic longint region_base(int index);
    if (index == 0) return longint'(region_stack);
    return longint'(region_logs[(index-1)/2][(index-1)%2]);
  endfunction

  // Empty when bytes lo to hi - 1 lie inside one region, else the burst
  // placed against the nearest region base below it
  function automatic string region_miss(longint lo, longint hi);
    int nearest = -1;
    for (int index = 0; index < 5; index++) begin
      longint base = region_base(index);
      if (lo >= base && hi <= base + region_bytes(index)) return "";
      if (lo >= base && (nearest < 0 || base > region_base(nearest))) nearest = index;
    end
    if (nearest < 0) return "below every heap region";
    return $sformatf("at %s base + %0d, region of %0d bytes", region_name(nearest),
                     lo - region_base(nearest), region_bytes(nearest));
  endfunction

  // ---------------------------------------------------------------------------
  // Text helpers
  // ---------------------------------------------------------------------------
  function automatic string trim(string text);
    int first = 0;
    int last = text.len() - 1;
    while (first <= last && (text[first] == " " || text[first] == "\t")) first++;
    while (last >= first && (text[last] == " " || text[last] == "\t" || text[last] == "\n" ||
                             text[last] == 8'h0d))
    last--;
    if (last < first) return "";
    return text.substr(first, last);
  endfunction

  // Empty or comment line
  function automatic bit blank_line(string line);
    string text = trim(line);
    return text.len() == 0 || text[0] == "#";
  endfunction

  // Whitespace-separated words of a line
  function automatic void split_words(string line, ref string words[$]);
    int start = -1;
    words.delete();
    for (int i = 0; i <= line.len(); i++) begin
      bit space = i == line.len() || line[i] == " " || line[i] == "\t" || line[i] == "\n" ||
                  line[i] == 8'h0d;
      if (!space && start < 0) start = i;
      if (space && start >= 0) begin
        words.push_back(line.substr(start, i - 1));
        start = -1;
      end
    end
  endfunction

  // Hexadecimal word of up to 16 digits, without prefix
  function automatic bit parse_hex(string word, output logic [63:0] value);
    value = '0;
    if (word.len() == 0 || word.len() > 16) return 1'b0;
    for (int i = 0; i < word.len(); i++) begin
      byte c = word[i];
      value = value << 4;
      if (c >= "0" && c <= "9") value[3:0] = 4'(c - "0");
      else if (c >= "a" && c <= "f") value[3:0] = 4'(c - "a" + 10);
      else if (c >= "A" && c <= "F") value[3:0] = 4'(c - "A" + 10);
      else return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic bit parse_decimal(string word, output longint value);
    value = 0;
    if (word.len() == 0 || word.len() > 18) return 1'b0;
    for (int i = 0; i < word.len(); i++) begin
      if (word[i] < "0" || word[i] > "9") return 1'b0;
      value = value * 10 + longint'(word[i] - "0");
    end
    return 1'b1;
  endfunction

  function automatic string join_path(string dir, string name);
    return {dir, "/", name};
  endfunction

  // ---------------------------------------------------------------------------
  // Shading function
  // ---------------------------------------------------------------------------
  function automatic logic [31:0] mix32(logic [31:0] value);
    logic [31:0] h = value;
    h = h ^ (h >> 16);
    h = h * 32'h7feb_352d;
    h = h ^ (h >> 15);
    h = h * 32'h846c_a68b;
    h = h ^ (h >> 16);
    return h;
  endfunction

  // Exact binary32 of code / 256 for code 0 to 255
  function automatic logic [31:0] unit_fraction(logic [7:0] code);
    int msb = 7;
    if (code == 0) return 32'h0;
    while (!code[msb]) msb--;
    return {1'b0, 8'(127 + msb - 8), 23'((32'(code) << (23 - msb)) & 32'h007f_ffff)};
  endfunction

  localparam logic [31:0] ONE_F32 = 32'h3f80_0000;

  typedef struct packed {
    logic [3:0]            discard;
    logic [3:0][3:0][31:0] color;
  } shade_t;

  // Pixel p of the quad at (x, y) is (x + p[0], y + p[1]); color[p][c] with
  // channel c = 0 R, 1 G, 2 B, 3 A.
  function automatic shade_t shade_quad(logic [PASS_ID_W-1:0] pass, logic [SEQ_W-1:0] seq,
                                        logic [FRAME_W-1:0] x, logic [FRAME_W-1:0] y,
                                        int unsigned target, bit alpha, bit discard);
    shade_t        result;
    logic   [31:0] h1;
    logic   [31:0] h2;
    logic   [31:0] h3;
    logic   [31:0] px;
    logic   [31:0] py;

    h1 = mix32((32'(pass) << 24) ^ 32'(seq));
    for (int p = 0; p < 4; p++) begin
      px = 32'(x) + 32'(p & 1);
      py = 32'(y) + 32'(p >> 1);
      h2 = mix32(h1 ^ ((py << 16) | px));
      h3 = mix32(h2 ^ (32'(target) * 32'h9e37_79b9));
      for (int c = 0; c < 4; c++) result.color[p][c] = unit_fraction(h3[8*c+:8]);
      if (!alpha) result.color[p][3] = ONE_F32;
      result.discard[p] = discard && (mix32(h2 ^ 32'h0d15_ca4d) & 32'hf) == 0;
    end
    return result;
  endfunction

  `include "tb_random.svh"
  `include "tb_config.svh"
  `include "tb_memory.svh"
  `include "tb_axi_burst.svh"

endpackage
