// =============================================================================
// tb_memory.svh : sparse byte-addressed memory image
// =============================================================================
class tb_memory;

  localparam int unsigned PAGE_WORDS = 1024;

  // A 4 KB page whose every word was written with one value is held as that
  // value alone, so a render target of a 16384x16384 frame fits in memory.
  local bit [31:0]   words     [bit [37:0]];
  local bit [31:0]   uniform   [bit [27:0]];
  local int unsigned page_count[bit [27:0]];
  bit                fill_zero;

  // Bursts seen per traffic class, for error injection, and bursts whose
  // response the design has taken, for the program's WAIT_RESP
  int unsigned     class_bursts[8];
  int unsigned     class_answers[8];

  function new(bit zero);
    fill_zero = zero;
    foreach (class_bursts[i]) class_bursts[i] = 0;
    foreach (class_answers[i]) class_answers[i] = 0;
  endfunction

  // ---------------------------------------------------------------------------
  // Word access
  // ---------------------------------------------------------------------------
  // A word never written reads as a hash of its address, so that the design
  // cannot lean on memory that software did not initialize.
  function bit [31:0] fill_word(bit [39:0] addr);
    if (fill_zero) return 32'h0;
    return mix32(addr[31:0] ^ mix32({24'h0, addr[39:32]} ^ 32'h5a5a_0000));
  endfunction

  function bit [31:0] read_word(bit [39:0] addr);
    bit [37:0] index = addr[39:2];
    if (words.exists(index)) return words[index];
    if (uniform.exists(addr[39:12])) return uniform[addr[39:12]];
    return fill_word({index, 2'b00});
  endfunction

  function void write_word(bit [39:0] addr, bit [31:0] data, bit [3:0] strb);
    bit [31:0] word;
    bit [27:0] page = addr[39:12];
    if (strb == 4'h0) return;
    word = read_word(addr);
    for (int b = 0; b < 4; b++) if (strb[b]) word[8*b+:8] = data[8*b+:8];

    // Uniform page
    if (uniform.exists(page)) begin
      if (word == uniform[page]) return;
      expand(page);
    end

    if (!words.exists(addr[39:2])) begin
      if (!page_count.exists(page)) page_count[page] = 0;
      page_count[page]++;
    end
    words[addr[39:2]] = word;
    if (page_count[page] == PAGE_WORDS) compact(page);
  endfunction

  // ---------------------------------------------------------------------------
  // Uniform pages
  // ---------------------------------------------------------------------------
  // Checked on every write to a page whose words have all been written, and
  // the scan stops at the first word that differs
  local function void compact(bit [27:0] page);
    bit [31:0] value = words[{page, 10'd0}];
    for (int i = 1; i < PAGE_WORDS; i++) if (words[{page, 10'(i)}] != value) return;
    for (int i = 0; i < PAGE_WORDS; i++) words.delete({page, 10'(i)});
    page_count.delete(page);
    uniform[page] = value;
  endfunction

  local function void expand(bit [27:0] page);
    for (int i = 0; i < PAGE_WORDS; i++) words[{page, 10'(i)}] = uniform[page];
    page_count[page] = PAGE_WORDS;
    uniform.delete(page);
  endfunction

  // ---------------------------------------------------------------------------
  // Files
  // ---------------------------------------------------------------------------
  // mem_init.txt: "addr word32" per line
  function int load(string path);
    int          fd;
    int          line_number = 0;
    int          loaded = 0;
    string       line;
    string       words[$];
    logic [63:0] addr;
    logic [63:0] data;

    fd = $fopen(path, "r");
    if (fd == 0) begin
      tb_error($sformatf("cannot open %s", path));
      return -1;
    end
    while ($fgets(line, fd) > 0) begin
      line_number++;
      if (blank_line(line)) continue;
      split_words(line, words);
      if (words.size() != 2 || !parse_hex(words[0], addr) || !parse_hex(words[1], data) ||
          addr[1:0] != 0 || addr[63:40] != 0 || data[63:32] != 0) begin
        tb_error($sformatf("%s:%0d: cannot parse '%s'", path, line_number, trim(line)));
        $fclose(fd);
        return -1;
      end
      write_word(addr[39:0], data[31:0], 4'hf);
      loaded++;
    end
    $fclose(fd);
    return loaded;
  endfunction

  // dump.txt: "D addr bytes" per line. mem_out.txt gets "addr word32" for
  // every word that overlaps a region, or "addr word32 count" for a uniform
  // page inside the region, count words from addr.
  function int dump(string dump_path, string out_path);
    int          in_fd;
    int          out_fd;
    int          line_number = 0;
    int          dumped = 0;
    string       line;
    string       words[$];
    logic [63:0] addr;
    logic [63:0] bytes;
    logic [63:0] first;
    logic [63:0] last;

    in_fd = $fopen(dump_path, "r");
    if (in_fd == 0) begin
      tb_error($sformatf("cannot open %s", dump_path));
      return -1;
    end
    out_fd = $fopen(out_path, "w");
    if (out_fd == 0) begin
      tb_error($sformatf("cannot write %s", out_path));
      $fclose(in_fd);
      return -1;
    end
    while ($fgets(line, in_fd) > 0) begin
      line_number++;
      if (blank_line(line)) continue;
      split_words(line, words);
      if (words.size() != 3 || words[0] != "D" || !parse_hex(words[1], addr) ||
          !parse_hex(words[2], bytes) || addr[63:40] != 0) begin
        tb_error($sformatf("%s:%0d: cannot parse '%s'", dump_path, line_number, trim(line)));
        dumped = -1;
        break;
      end
      if (bytes == 0) continue;
      first = addr & ~64'h3;
      last  = (addr + bytes - 1) & ~64'h3;
      for (logic [63:0] word_addr = first; word_addr <= last; word_addr += 4) begin
        if (word_addr[11:0] == 12'h0 && word_addr + 4 * PAGE_WORDS - 4 <= last &&
            uniform.exists(word_addr[39:12])) begin
          $fdisplay(out_fd, "%010h %08h %0h", word_addr[39:0], uniform[word_addr[39:12]], PAGE_WORDS);
          dumped += PAGE_WORDS;
          word_addr += 4 * PAGE_WORDS - 4;
          continue;
        end
        $fdisplay(out_fd, "%010h %08h", word_addr[39:0], read_word(word_addr[39:0]));
        dumped++;
      end
    end
    $fclose(in_fd);
    $fclose(out_fd);
    return dumped;
  endfunction

endclass
