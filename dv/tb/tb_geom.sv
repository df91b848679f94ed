// =============================================================================
// tb_geom.sv : geometry source model, page port and triangle input
// =============================================================================
`include "tb_assert.svh"

module tb_geom
  import tpz_pkg::*;
  import tb_pkg::*;
#(
    parameter int unsigned SALT = 10
) (
    input  logic      clk_i,
    input  logic      rst_ni,
    output logic      tri_valid_o,
    input  logic      tri_ready_i,
    output tri_beat_t tri_o,
    output logic      page_req_valid_o,
    input  logic      page_req_ready_i,
    output page_req_t page_req_o,
    input  logic      page_rsp_valid_i,
    output logic      page_rsp_ready_o,
    input  page_rsp_t page_rsp_i,
    output logic      program_done_o
);

  localparam int unsigned STEPS_PER_CLOCK = 4;

  // A request unanswered this long counts as held on the port. It is well
  // above a grant that waits for a free-stack fill from memory.
  localparam longint HELD_CLOCKS = 1024;

  // A request answered PAGE_RETRY is asked again this many clocks later, to
  // keep the port free for the older pass meanwhile
  localparam longint RETRY_GAP = 16;

  typedef enum {
    CMD_PASS,
    CMD_TRIANGLE,
    CMD_EOP,
    CMD_GO,
    CMD_RECORDS,
    CMD_PAGES
  } command_e;

  // count is the records per page of RECORDS, the pages of PAGES (0 until a
  // request is held) and the marker hold of EOP (-1 for none)
  typedef struct {
    command_e             kind;
    logic [PASS_ID_W-1:0] pass;
    logic [SEQ_W-1:0]     seq;
    vertex_t [2:0]        v;
    longint               count;
  } command_t;

  typedef struct {
    tri_beat_t            beat;
    longint               page;
    logic [PASS_ID_W-1:0] pass;
    longint               hold;
    longint               hold_after;
    longint               released;
  } queued_t;

  typedef struct {
    logic [PASS_ID_W-1:0] pass;
    bit                   ahead;
    longint               serial;
    longint               sent;
  } request_t;

  typedef struct {
    logic [PASS_ID_W-1:0] pass;
    longint               due;
  } retried_t;

  // ---------------------------------------------------------------------------
  // Directed controls
  // ---------------------------------------------------------------------------
  typedef struct {
    logic [PASS_ID_W-1:0] pass;
    logic [ADDR_W-1:0]    addr;
  } banked_t;

  typedef struct {
    bit                open;
    bit                have_page;
    logic [ADDR_W-1:0] page_addr;
    int unsigned       page_used;
    int unsigned       per_page;
  } stream_t;

  longint                      request_serial;
  longint                      held_serial;
  longint                      refused_serial;
  longint                      refused_cycle;
  longint                      pages_first;
  int unsigned                 per_page;
  stream_t                     streams            [256];
  banked_t                     banked             [  $];
  logic        [PASS_ID_W-1:0] started            [  $];
  queued_t                     parked             [  $];
  bit                          finished           [256];
  longint                      retry_cycle        [256];
  retried_t                    retried            [  $];

  tb_random                    rng;
  command_t                    commands           [  $];
  bit                          program_ok;

  // Producer
  int                          pc;
  logic        [PASS_ID_W-1:0] pass;
  bit                          pass_open;
  bit                          have_page;
  logic        [   ADDR_W-1:0] page_addr;
  int unsigned                 page_used;
  longint                      pages_obtained;
  queued_t                     queue              [  $];

  // Page requests, and pages granted ahead of their pass
  request_t                    to_send            [  $];
  request_t                    sent               [  $];
  logic        [   ADDR_W-1:0] pool               [  $];
  logic        [   ADDR_W-1:0] next_pool          [  $];
  bit                          next_valid;
  logic        [PASS_ID_W-1:0] next_pass;
  bit                          next_aborted;

  logic        [PASS_ID_W-1:0] presented_pass;
  int                          page_fd = 0;

  longint                      stat_triangles = 0;
  longint                      stat_pages = 0;
  longint                      stat_aborted = 0;
  longint                      stat_retries = 0;
  bit                          retries_checked = 1'b0;
  longint                      beats_taken = 0;

  // ---------------------------------------------------------------------------
  // Program
  // ---------------------------------------------------------------------------
  // geom.txt: PASS id | T seq x0 y0 z0 x1 y1 z1 x2 y2 z2 | EOP, with the pass
  // identity in decimal and the triangle fields in hexadecimal
  function automatic bit load_program(string path);
    int              fd;
    int              line_number = 0;
    string           line;
    string           words           [ $];
    logic     [63:0] value           [10];
    longint          pass_id;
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
      command.kind  = CMD_EOP;
      command.pass  = '0;
      command.seq   = '0;
      command.v     = '0;
      command.count = -1;
      ok            = 1'b0;
      if (words[0] == "PASS" && words.size() == 2) begin
        ok = parse_decimal(words[1], pass_id) && pass_id < 256;
        command.kind = CMD_PASS;
        command.pass = PASS_ID_W'(pass_id);
      end else if (words[0] == "T" && words.size() == 11) begin
        ok = 1'b1;
        for (int i = 0; i < 10; i++) ok &= parse_hex(words[i+1], value[i]);
        ok &= value[0] < (1 << SEQ_W);
        for (int i = 0; i < 3; i++)
        ok &= value[1+3*i] < (1 << COORD_W) && value[2+3*i] < (1 << COORD_W) &&
                value[3+3*i] < (64'h1 << 32);
        command.kind = CMD_TRIANGLE;
        command.seq  = value[0][SEQ_W-1:0];
        for (int i = 0; i < 3; i++) begin
          command.v[i].x = value[1+3*i][COORD_W-1:0];
          command.v[i].y = value[2+3*i][COORD_W-1:0];
          command.v[i].z = value[3+3*i][31:0];
        end
      end else if (words[0] == "EOP" && words.size() == 1) begin
        ok = 1'b1;
        command.kind = CMD_EOP;
      end else if (words[0] == "EOP" && words.size() == 3 && words[1] == "HELD") begin
        ok = parse_decimal(words[2], command.count);
        command.kind = CMD_EOP;
      end else if (words[0] == "GO" && words.size() == 2) begin
        ok = parse_decimal(words[1], pass_id) && pass_id < 256;
        command.kind = CMD_GO;
        command.pass = PASS_ID_W'(pass_id);
      end else if (words[0] == "RECORDS" && words.size() == 2) begin
        ok = parse_decimal(words[1], command.count) && command.count >= 1 &&
            command.count <= PAGE_BYTES / 32;
        command.kind = CMD_RECORDS;
      end else if (words[0] == "PAGES" && words.size() == 2) begin
        command.kind = CMD_PAGES;
        if (words[1] == "HELD") begin
          ok = 1'b1;
          command.count = 0;
        end else begin
          ok = parse_decimal(words[1], command.count) && command.count >= 1;
        end
      end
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

  initial begin
    tb_config::load();
    rng = new(tb_config::seed, SALT);
    program_ok = load_program(join_path(tb_config::scene_dir, "geom.txt"));
    $display("geometry: %0d commands", commands.size());
  end

  // ---------------------------------------------------------------------------
  // Records
  // ---------------------------------------------------------------------------
  // Vertex i goes to xy[i][0] (x) and xy[i][1] (y), little-endian in memory
  function automatic void write_record(logic [ADDR_W-1:0] addr, vertex_t [2:0] v);
    vertex_rec_t record;
    record = '0;
    for (int i = 0; i < 3; i++) begin
      record.xy[i][0] = v[i].x;
      record.xy[i][1] = v[i].y;
      record.z[i]     = v[i].z;
    end
    for (int word = 0; word < 8; word++)
    memory.write_word(addr + ADDR_W'(4 * word), record[32*word+:32], 4'hf);
  endfunction

  function automatic void push_eop(longint hold = -1);
    queued_t entry;
    entry.beat       = '0;
    entry.beat.eop   = 1'b1;
    entry.page       = pages_obtained;
    entry.pass       = pass;
    entry.hold       = hold;
    entry.hold_after = request_serial;
    entry.released   = -1;
    finished[pass]   = 1'b1;
    push_beat(entry);
  endfunction

  // Beats go out pass by pass in the order of the PASS lines. A pass started
  // ahead of an older one parks its beats until the older marker is queued.
  function automatic void push_beat(queued_t entry);
    if (started.size() > 0 && started[0] == entry.pass) begin
      queue.push_back(entry);
      if (entry.beat.eop) void'(started.pop_front());
    end else begin
      parked.push_back(entry);
      return;
    end
    while (started.size() > 0) begin
      int index;
      index = -1;
      foreach (parked[i]) begin
        if (parked[i].pass == started[0]) begin
          index = i;
          break;
        end
      end
      if (index < 0) break;
      entry = parked[index];
      parked.delete(index);
      queue.push_back(entry);
      if (entry.beat.eop) void'(started.pop_front());
    end
  endfunction

  function automatic request_t new_request(logic [PASS_ID_W-1:0] for_pass, bit ahead);
    request_t request;
    request.pass   = for_pass;
    request.ahead  = ahead;
    request.serial = ++request_serial;
    request.sent   = -1;
    return request;
  endfunction

  // A marker with a hold waits until a later request has been held or
  // answered PAGE_RETRY, and then for its hold in clocks. A retried request
  // releases it because that request can only be granted after the marker.
  // The hold counts from the first such answer, as retries keep coming.
  function automatic bit marker_held();
    if (queue.size() == 0 || !queue[0].beat.eop || queue[0].hold < 0) return 1'b0;
    if (queue[0].released < 0 && refused_serial > queue[0].hold_after)
      queue[0].released = refused_cycle;
    return queue[0].released < 0 || cycle < queue[0].released + queue[0].hold;
  endfunction

  // Only a held marker may stay in the queue when a pass asks for pages ahead
  function automatic bit earlier_beats_taken();
    return !tri_valid_o && (queue.size() == 0 || queue.size() == 1 && marker_held());
  endfunction

  // Ahead pages of a pass that GO leaves are banked until it is current again
  function automatic void save_stream();
    streams[pass].open      = pass_open;
    streams[pass].have_page = have_page;
    streams[pass].page_addr = page_addr;
    streams[pass].page_used = page_used;
    streams[pass].per_page  = per_page;
    foreach (pool[i]) banked.push_back('{pass: pass, addr: pool[i]});
    pool.delete();
  endfunction

  function automatic void restore_stream(logic [PASS_ID_W-1:0] next);
    banked_t kept[$];
    pass      = next;
    pass_open = streams[next].open;
    have_page = streams[next].have_page;
    page_addr = streams[next].page_addr;
    page_used = streams[next].page_used;
    per_page  = streams[next].per_page;
    foreach (banked[i]) begin
      if (banked[i].pass == next) pool.push_back(banked[i].addr);
      else kept.push_back(banked[i]);
    end
    banked = kept;
  endfunction

  // ---------------------------------------------------------------------------
  // Page log
  // ---------------------------------------------------------------------------
  // geom_pages.txt, kept in scenes with a heap error for the rebuild check:
  // G cycle pass page (grant), A cycle pass (ABORTED), W cycle pass addr
  // (record written), E cycle pass (marker taken)
  function automatic void log_page(string line);
    if (tb_config::err_class != int'(CLS_HEAP)) return;
    if (page_fd == 0) begin
      page_fd = $fopen(join_path(tb_config::scene_dir, "geom_pages.txt"), "w");
      if (page_fd == 0) begin
        tb_error("geometry: cannot write geom_pages.txt");
        return;
      end
    end
    $fdisplay(page_fd, "%s", line);
  endfunction

  // A new page may be at most GEOM_AHEAD pages beyond the page of the oldest
  // beat not yet presented.
  function automatic bit may_request();
    longint front = queue.size() > 0 ? queue[0].page : pages_obtained;
    return pages_obtained - front <= longint'(tb_config::geom_ahead);
  endfunction

  // Requests of the current pass not yet answered, for its next page or ahead
  function automatic bit open_request(bit ahead);
    foreach (to_send[i]) if (to_send[i].ahead == ahead && to_send[i].pass == pass) return 1'b1;
    foreach (sent[i]) if (sent[i].ahead == ahead && sent[i].pass == pass) return 1'b1;
    if (ahead) foreach (retried[i]) if (retried[i].pass == pass) return 1'b1;
    return 1'b0;
  endfunction

  // A retried page is still needed until its pass has queued its marker or
  // was aborted ahead
  function automatic bit still_needed(logic [PASS_ID_W-1:0] for_pass);
    if (finished[for_pass]) return 1'b0;
    return !(next_valid && next_aborted && for_pass == next_pass);
  endfunction

  // Retried pages asked ahead go back on the port behind every earlier request
  function automatic void ask_retried();
    retried_t kept[$];
    foreach (retried[i]) begin
      if (!still_needed(retried[i].pass)) continue;
      if (cycle >= retried[i].due) to_send.push_back(new_request(retried[i].pass, 1'b1));
      else kept.push_back(retried[i]);
    end
    retried = kept;
  endfunction

  // With +GEOM_NEXT, a pass that starts asks that many pages for the next pass
  function automatic void ask_next_pass();
    next_valid   = 1'b0;
    next_aborted = 1'b0;
    next_pool.delete();
    if (tb_config::geom_next == 0) return;
    for (int i = pc; i < commands.size(); i++) begin
      if (commands[i].kind == CMD_PASS) begin
        next_valid = 1'b1;
        next_pass  = commands[i].pass;
        break;
      end
    end
    if (!next_valid) return;
    finished[next_pass] = 1'b0;
    repeat (tb_config::geom_next) to_send.push_back(new_request(next_pass, 1'b1));
  endfunction

  function automatic void skip_pass();
    push_eop();
    pass_open = 1'b0;
    pc++;
    while (pc < commands.size() && commands[pc].kind != CMD_PASS) pc++;
  endfunction

  // ---------------------------------------------------------------------------
  // Producer and presenter
  // ---------------------------------------------------------------------------
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tri_valid_o      <= 1'b0;
      tri_o            <= '0;
      page_req_valid_o <= 1'b0;
      page_req_o       <= '0;
      page_rsp_ready_o <= 1'b0;
      queue.delete();
      to_send.delete();
      sent.delete();
      pool.delete();
      next_pool.delete();
      next_valid     = 1'b0;
      next_aborted   = 1'b0;
      pc             = 0;
      pass           = '0;
      pass_open      = 1'b0;
      have_page      = 1'b0;
      page_used      = 0;
      pages_obtained = 0;
      per_page       = tb_config::geom_records;
      request_serial = 0;
      held_serial    = 0;
      refused_serial = 0;
      refused_cycle  = 0;
      pages_first    = 0;
      banked.delete();
      started.delete();
      parked.delete();
      retried.delete();
      foreach (finished[i]) finished[i] = 1'b0;
      foreach (retry_cycle[i]) retry_cycle[i] = -RETRY_GAP;
      foreach (streams[i]) streams[i] = '{default: 0};
    end else begin
      queued_t  entry;
      command_t command;
      request_t request;
      bit       aim_wait;
      bit       beat_ready;

      // Page responses, in request order
      if (page_rsp_valid_i && page_rsp_ready_o) begin
        if (sent.size() == 0) begin
          tb_error("geometry: page response without a request");
        end else begin
          request = sent.pop_front();
          if (page_rsp_i.status == PAGE_ABORTED) begin
            if (pass_open && request.pass == pass) begin
              $display("[%0d] geometry: pass %0d aborted at page request", cycle, pass);
              log_page($sformatf("A %0d %0d", cycle, pass));
              stat_aborted++;
              skip_pass();
            end else if (next_valid && request.pass == next_pass && !next_aborted) begin
              $display("[%0d] geometry: pass %0d aborted at a page request ahead", cycle,
                       next_pass);
              log_page($sformatf("A %0d %0d", cycle, next_pass));
              stat_aborted++;
              next_aborted = 1'b1;
            end
          end else if (page_rsp_i.status == PAGE_RETRY) begin
            // A page asked ahead is asked again after the gap. The producer
            // asks again for its next page itself once the gap has passed.
            stat_retries++;
            refused_serial            = request.serial;
            refused_cycle             = cycle;
            retry_cycle[request.pass] = cycle;
            if (request.ahead && still_needed(request.pass))
              retried.push_back('{pass: request.pass, due: cycle + RETRY_GAP});
          end else if (page_rsp_i.status == PAGE_OK) begin
            if (page_rsp_i.addr[11:0] != 0)
              tb_error($sformatf("geometry: page %010h is not 4 KB aligned", page_rsp_i.addr));
            log_page($sformatf("G %0d %0d %010h", cycle, request.pass, page_rsp_i.addr));
            stat_pages++;
            if (!request.ahead) begin
              have_page = 1'b1;
              page_addr = page_rsp_i.addr;
              page_used = 0;
              pages_obtained++;
            end else if (pass_open && request.pass == pass) begin
              pool.push_back(page_rsp_i.addr);
            end else if (next_valid && request.pass == next_pass) begin
              next_pool.push_back(page_rsp_i.addr);
            end else begin
              banked.push_back('{pass: request.pass, addr: page_rsp_i.addr});
            end
          end else begin
            tb_error($sformatf("geometry: page response status %0d", page_rsp_i.status));
          end
        end
      end

      if (sent.size() > 0 && sent[0].serial > held_serial &&
          cycle - sent[0].sent >= HELD_CLOCKS) begin
        held_serial    = sent[0].serial;
        refused_serial = sent[0].serial;
        refused_cycle  = cycle;
        $display("[%0d] geometry: page request for pass %0d held", cycle, sent[0].pass);
      end

      ask_retried();

      // Records ahead of the triangle input
      for (int step = 0; step < STEPS_PER_CLOCK; step++) begin
        if (!program_ok || pc >= commands.size() || (pass_open && open_request(1'b0))) break;
        command = commands[pc];
        if (command.kind == CMD_PASS) begin
          bit aborted_ahead;
          aborted_ahead = next_valid && next_aborted && command.pass == next_pass;
          if (pass_open) save_stream();
          pool.delete();
          if (next_valid && command.pass == next_pass) pool = next_pool;
          pass      = command.pass;
          pass_open = 1'b1;
          have_page = 1'b0;
          per_page  = tb_config::geom_records;
          finished[pass] = 1'b0;
          started.push_back(pass);
          pc++;
          ask_next_pass();
          if (aborted_ahead) skip_pass();
        end else if (command.kind == CMD_GO) begin
          if (!streams[command.pass].open)
            tb_error($sformatf("geometry: GO to pass %0d, which is not open", command.pass));
          save_stream();
          restore_stream(command.pass);
          pc++;
        end else if (command.kind == CMD_EOP) begin
          push_eop(command.count);
          pass_open = 1'b0;
          streams[pass].open = 1'b0;
          pc++;
        end else if (!pass_open) begin
          tb_error("geometry: triangle outside a pass");
          pc++;
        end else if (command.kind == CMD_RECORDS) begin
          per_page = int'(command.count);
          pc++;
        end else if (command.kind == CMD_PAGES) begin
          // PAGES HELD asks one page at a time until a request is held. A
          // retried request is asked again and does not count as held.
          if (!earlier_beats_taken()) break;
          if (command.count > 0) begin
            repeat (command.count) to_send.push_back(new_request(pass, 1'b1));
            pc++;
          end else if (pages_first > 0 && held_serial >= pages_first) begin
            pages_first = 0;
            pc++;
          end else begin
            if (!open_request(1'b1)) begin
              to_send.push_back(new_request(pass, 1'b1));
              if (pages_first == 0) pages_first = request_serial;
            end
            break;
          end
        end else if (have_page && page_used < per_page) begin
          entry.beat.eop  = 1'b0;
          entry.beat.seq  = command.seq;
          entry.beat.attr = page_addr + ADDR_W'(32 * page_used);
          entry.beat.v    = command.v;
          entry.page      = pages_obtained - 1;
          entry.pass      = pass;
          write_record(entry.beat.attr, command.v);
          log_page($sformatf("W %0d %0d %010h", cycle, pass, entry.beat.attr));
          entry.hold       = -1;
          entry.hold_after = 0;
          entry.released   = -1;
          push_beat(entry);
          page_used++;
          stat_triangles++;
          pc++;
        end else if (pool.size() != 0) begin
          have_page = 1'b1;
          page_addr = pool.pop_front();
          page_used = 0;
          pages_obtained++;
        end else begin
          // A page asked ahead and not yet answered comes first, so that the
          // pass's pages are used in grant order
          if (may_request() && !open_request(1'b1) && cycle >= retry_cycle[pass] + RETRY_GAP)
            to_send.push_back(new_request(pass, 1'b0));
          break;
        end
      end

      // Page requests, one a clock
      if (!page_req_valid_o || page_req_ready_i) begin
        if (to_send.size() != 0) begin
          request = to_send.pop_front();
          request.sent = cycle;
          sent.push_back(request);
          page_req_valid_o <= 1'b1;
          page_req_o.pass  <= request.pass;
        end else begin
          page_req_valid_o <= 1'b0;
        end
      end

      // Triangle input with random gaps
      if (tri_valid_o && tri_ready_i && tri_o.eop)
        log_page($sformatf("E %0d %0d", cycle, presented_pass));
      if (tri_valid_o && tri_ready_i) begin
        beats_taken++;
        if (aim_cycle < 0 && beats_taken == longint'(tb_config::aim_beat)) begin
          aim_cycle = cycle;
          $display("[%0d] geometry: aimed beat %0d taken, sequence %06h", cycle, beats_taken,
                   tri_o.seq);
        end
      end
      if (!tri_valid_o || tri_ready_i) begin
        // The aimed beat waits until the held burst awaits its response
        aim_wait = tb_config::hold_class >= 0 && !aim_armed &&
            beats_taken + 1 == longint'(tb_config::aim_beat);
        beat_ready = queue.size() > 0 && !marker_held();
        if (beat_ready && !rng.chance(tb_config::geom_gap) && !aim_wait) begin
          entry = queue.pop_front();
          presented_pass = entry.pass;
          tri_valid_o <= 1'b1;
          tri_o       <= entry.beat;
        end else begin
          tri_valid_o <= 1'b0;
        end
      end

      page_rsp_ready_o <= !rng.chance(tb_config::geom_gap);

      if (program_done_o && !retries_checked) begin
        retries_checked = 1'b1;
        if (stat_retries < longint'(tb_config::geom_retries))
          tb_error($sformatf("geometry: %0d retries, at least %0d expected", stat_retries,
                             tb_config::geom_retries));
      end
    end
  end

  assign program_done_o = program_ok && pc >= commands.size() && queue.size() == 0 &&
      parked.size() == 0 && !tri_valid_o;

  final begin
    if (page_fd != 0) $fclose(page_fd);
    $display("geometry: %0d triangles, %0d pages, %0d retries, %0d passes aborted", stat_triangles,
             stat_pages, stat_retries, stat_aborted);
  end

  // ---------------------------------------------------------------------------
  // Port checks
  // ---------------------------------------------------------------------------
  `TB_CORE_RESET

  `TB_ASSERT_LOW_IN_RESET(tri_ready_in_reset, tri_ready_i)
  `TB_ASSERT_LOW_IN_RESET(page_req_ready_in_reset, page_req_ready_i)
  `TB_ASSERT_LOW_IN_RESET(page_rsp_valid_in_reset, page_rsp_valid_i)

  `TB_ASSERT_KNOWN(tri_ready_known, tri_ready_i)
  `TB_ASSERT_KNOWN(page_req_ready_known, page_req_ready_i)
  `TB_ASSERT_KNOWN(page_rsp_valid_known, page_rsp_valid_i)
  `TB_ASSERT(page_rsp_known, page_rsp_valid_i |-> !$isunknown(page_rsp_i))

  `TB_ASSERT_HOLD(tri_hold, tri_valid_o, tri_ready_i, tri_o)
  `TB_ASSERT_HOLD(page_req_hold, page_req_valid_o, page_req_ready_i, page_req_o)
  `TB_ASSERT_HOLD(page_rsp_hold, page_rsp_valid_i, page_rsp_ready_o, page_rsp_i)

endmodule
