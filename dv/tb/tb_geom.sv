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

  localparam int unsigned RECORDS_PER_PAGE = PAGE_BYTES / 32;
  localparam int unsigned STEPS_PER_CLOCK = 4;

  // A request unanswered this long counts as held on the port. It is well
  // above a grant that waits for a free-stack fill from memory.
  localparam longint HELD_CLOCKS = 1024;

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
  } queued_t;

  // ---------------------------------------------------------------------------
  // Directed page requests
  // ---------------------------------------------------------------------------
  typedef struct {
    logic [PASS_ID_W-1:0] pass;
    longint               serial;
    longint               sent;
  } request_t;

  typedef struct {
    logic [PASS_ID_W-1:0] pass;
    logic [ADDR_W-1:0]    addr;
    longint               index;
  } granted_t;

  typedef struct {
    bit                open;
    bit                have_page;
    logic [ADDR_W-1:0] page_addr;
    int unsigned       page_used;
    longint            page_index;
    int unsigned       per_page;
  } stream_t;

  request_t                    requests           [$];
  int                          presented;
  longint                      request_serial;
  longint                      held_serial;
  longint                      held_cycle;
  granted_t                    granted            [$];
  stream_t                     streams            [256];
  bit                          aborted            [256];
  logic        [PASS_ID_W-1:0] started            [$];
  queued_t                     parked             [$];
  longint                      page_index;
  int unsigned                 per_page;

  tb_random                    rng;
  command_t                    commands           [$];
  bit                          program_ok;

  // Producer
  int                          pc;
  logic        [PASS_ID_W-1:0] pass;
  bit                          pass_open;
  bit                          have_page;
  logic        [   ADDR_W-1:0] page_addr;
  int unsigned                 page_used;
  longint                      pages_obtained;
  queued_t                     queue              [$];

  logic        [PASS_ID_W-1:0] presented_pass;
  int                          page_fd = 0;

  longint                      stat_triangles = 0;
  longint                      stat_pages = 0;
  longint                      stat_aborted = 0;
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
      command.kind = CMD_EOP;
      command.pass = '0;
      command.seq  = '0;
      command.v    = '0;
      command.count = -1;
      ok           = 1'b0;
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
            command.count <= RECORDS_PER_PAGE;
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

  function automatic void push_eop(longint hold);
    queued_t entry;
    entry.beat       = '0;
    entry.beat.eop   = 1'b1;
    entry.page       = pages_obtained;
    entry.pass       = pass;
    entry.hold       = hold;
    entry.hold_after = request_serial;
    push_beat(entry);
  endfunction

  // ---------------------------------------------------------------------------
  // Directed controls
  // ---------------------------------------------------------------------------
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

  function automatic void ask_page(logic [PASS_ID_W-1:0] for_pass);
    request_t request;
    request.pass   = for_pass;
    request.serial = ++request_serial;
    request.sent   = -1;
    requests.push_back(request);
  endfunction

  function automatic bit asking(logic [PASS_ID_W-1:0] for_pass);
    foreach (requests[i]) if (requests[i].pass == for_pass) return 1'b1;
    return 1'b0;
  endfunction

  // The newest request of the pass has been held on the port
  function automatic bit asked_until_held(logic [PASS_ID_W-1:0] for_pass);
    for (int i = requests.size() - 1; i >= 0; i--)
    if (requests[i].pass == for_pass) return requests[i].serial <= held_serial;
    return 1'b0;
  endfunction

  function automatic bit take_granted(logic [PASS_ID_W-1:0] for_pass);
    foreach (granted[i]) begin
      if (granted[i].pass == for_pass) begin
        have_page  = 1'b1;
        page_addr  = granted[i].addr;
        page_index = granted[i].index;
        page_used  = 0;
        granted.delete(i);
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // A marker with a hold waits until a later request has been held, and
  // then for its hold in clocks
  function automatic bit marker_held();
    if (queue.size() == 0 || !queue[0].beat.eop || queue[0].hold < 0) return 1'b0;
    return held_serial <= queue[0].hold_after || cycle < held_cycle + queue[0].hold;
  endfunction

  // Only a held marker may stay in the queue when a pass asks for pages ahead
  function automatic bit earlier_beats_taken();
    return !tri_valid_o && (queue.size() == 0 || queue.size() == 1 && marker_held());
  endfunction

  function automatic void save_stream();
    streams[pass].open       = pass_open;
    streams[pass].have_page  = have_page;
    streams[pass].page_addr  = page_addr;
    streams[pass].page_used  = page_used;
    streams[pass].page_index = page_index;
    streams[pass].per_page   = per_page;
  endfunction

  function automatic void restore_stream(logic [PASS_ID_W-1:0] next);
    pass       = next;
    pass_open  = streams[next].open;
    have_page  = streams[next].have_page;
    page_addr  = streams[next].page_addr;
    page_used  = streams[next].page_used;
    page_index = streams[next].page_index;
    per_page   = streams[next].per_page;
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
      pc             = 0;
      pass           = '0;
      pass_open      = 1'b0;
      have_page      = 1'b0;
      page_used      = 0;
      pages_obtained = 0;
      page_index     = 0;
      per_page       = RECORDS_PER_PAGE;
      requests.delete();
      presented      = 0;
      request_serial = 0;
      held_serial    = 0;
      held_cycle     = 0;
      granted.delete();
      started.delete();
      parked.delete();
      foreach (streams[i]) streams[i] = '{default: 0};
      foreach (aborted[i]) aborted[i] = 1'b0;
    end else begin
      queued_t  entry;
      command_t command;
      bit       aim_wait;

      // Page port
      if (page_rsp_valid_i && page_rsp_ready_o) begin
        if (presented == 0) begin
          tb_error("geometry: page response without a request");
        end else if (page_rsp_i.status == PAGE_ABORTED) begin
          request_t request;
          request = requests.pop_front();
          presented--;
          if (aborted[request.pass]) begin
            // Later requests of an aborted pass are answered ABORTED as well
          end else if (request.pass != pass || !pass_open) begin
            tb_error($sformatf("geometry: pass %0d aborted while another pass is produced",
                               request.pass));
          end else begin
            $display("[%0d] geometry: pass %0d aborted at page request", cycle, pass);
            log_page($sformatf("A %0d %0d", cycle, pass));
            stat_aborted++;
            aborted[pass] = 1'b1;
            push_eop(-1);
            pass_open = 1'b0;
            pc++;
            while (pc < commands.size() && commands[pc].kind != CMD_PASS) pc++;
          end
        end else begin
          granted_t grant;
          request_t request;
          request = requests.pop_front();
          presented--;
          if (page_rsp_i.addr[11:0] != 0)
            tb_error($sformatf("geometry: page %010h is not 4 KB aligned", page_rsp_i.addr));
          grant.pass  = request.pass;
          grant.addr  = page_rsp_i.addr;
          grant.index = pages_obtained;
          granted.push_back(grant);
          log_page($sformatf("G %0d %0d %010h", cycle, request.pass, page_rsp_i.addr));
          pages_obtained++;
          stat_pages++;
        end
      end

      if (presented > 0 && requests[0].serial > held_serial &&
          cycle - requests[0].sent >= HELD_CLOCKS) begin
        held_serial = requests[0].serial;
        held_cycle  = cycle;
        $display("[%0d] geometry: page request for pass %0d held", cycle, requests[0].pass);
      end

      // Records ahead of the triangle input
      for (int step = 0; step < STEPS_PER_CLOCK; step++) begin
        if (!program_ok || pc >= commands.size()) break;
        command = commands[pc];
        if (command.kind == CMD_PASS) begin
          if (pass_open) save_stream();
          pass      = command.pass;
          pass_open = 1'b1;
          have_page = 1'b0;
          per_page  = RECORDS_PER_PAGE;
          started.push_back(pass);
          pc++;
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
          if (!earlier_beats_taken()) break;
          if (command.count > 0) begin
            for (longint i = 0; i < command.count; i++) ask_page(pass);
            pc++;
          end else if (!asking(pass)) begin
            ask_page(pass);
            break;
          end else if (asked_until_held(pass)) begin
            pc++;
          end else begin
            break;
          end
        end else if ((have_page && page_used < per_page) || take_granted(pass)) begin
          entry.beat.eop   = 1'b0;
          entry.beat.seq   = command.seq;
          entry.beat.attr  = page_addr + ADDR_W'(32 * page_used);
          entry.beat.v     = command.v;
          entry.page       = page_index;
          entry.pass       = pass;
          entry.hold       = -1;
          entry.hold_after = 0;
          write_record(entry.beat.attr, command.v);
          log_page($sformatf("W %0d %0d %010h", cycle, pass, entry.beat.attr));
          push_beat(entry);
          page_used++;
          stat_triangles++;
          pc++;
        end else begin
          if (!asking(pass) && may_request()) ask_page(pass);
          break;
        end
      end

      // Requests go out one at a time, in order
      if (!page_req_valid_o || page_req_ready_i) begin
        if (presented < requests.size()) begin
          page_req_valid_o <= 1'b1;
          page_req_o.pass  <= requests[presented].pass;
          requests[presented].sent = cycle;
          presented++;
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
        if (queue.size() > 0 && !marker_held() && !rng.chance(tb_config::geom_gap) && !aim_wait) begin
          entry = queue.pop_front();
          presented_pass = entry.pass;
          tri_valid_o <= 1'b1;
          tri_o       <= entry.beat;
        end else begin
          tri_valid_o <= 1'b0;
        end
      end

      page_rsp_ready_o <= !rng.chance(tb_config::geom_gap);
    end
  end

  assign program_done_o = program_ok && pc >= commands.size() && queue.size() == 0 &&
      parked.size() == 0 && !tri_valid_o;

  final begin
    if (page_fd != 0) $fclose(page_fd);
    $display("geometry: %0d triangles, %0d pages, %0d passes aborted", stat_triangles, stat_pages,
             stat_aborted);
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
