.. ============================================================================
.. design_review.rst : design review findings and their coverage
.. ============================================================================

================
Design Review
================

The architecture was reviewed before design work by reviewers who had no
part in it. They worked concrete cases through it and recomputed its
budgets, and reported only faults they could show with a failing case. A
second review of the revised plan followed. Each finding is listed below with
its failing case, severity, fix and the test or run that covers it. A
coverage entry reads "not yet run" until that test exists and has run.

1 First review
==============

The findings of the first review are listed in the table below.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 28 24

   * - Ref
     - Failing case
     - Severity
     - Fix
     - Coverage
   * - DR-1
     - Translucent quads A (older) and B cover one quad position. B's result
       returns first, A retires, and B retires one clock later and reads the
       destination before A's blend write lands, so A is lost. Late depth,
       early depth on back-to-back quads and a store that starts after the
       last retire but before its write have the same race.
     - high
     - A quad retires only when every older quad at its position has retired
       and completed its depth and blend writes. Early depth applies the
       rule inside its own pipeline. A slot is drained only when no write of
       it is pending.
     - order_translucent_newest_first, order_translucent_back_to_back,
       order_early_depth_back_to_back and order_store_after_last_retire pass
       (``make test``). The retire-order proof is listed under ``make
       formal``.
   * - DR-2
     - A tile is evicted, re-touched, refilled from the victim entry and
       evicted again before the first write is acknowledged. A third touch
       forwards from the stale victim entry, or memory takes the writes out
       of order, and primitives vanish from the tile.
     - high
     - At most one victim entry per tile, and every tile-table write on one
       AXI ID.
     - The list-writer unit test repeats a double eviction of one tile within
       a 250 to 450 cycle latency, with responses reordered across IDs, and
       decodes every list against its model (``make test``).
   * - DR-3
     - With two banks a tile's shader drain sits between its render and its
       store, and at a 100-cycle shader latency the back end reaches 81%
       (Base) and 68% (Wide) of peak.
     - high
     - Slots of whole slices, up to four tiles in flight, lists and records
       fetched a tile ahead of the slot grant.
     - rate_backend_lat100 (``make rates``) measures Base and Wide at a
       100-cycle shader latency. The figures are in the README.
   * - DR-4
     - A second mesh over the first re-touches evicted tiles, and each
       re-touch waits a memory round trip for its table entry, which drops
       binning to 0.04 triangles per clock.
     - high
     - A look-ahead queue at least one memory latency deep, where the line is
       allocated and the table read issued on entry.
     - rate_bin_overdraw (``make rates``) bins a second mesh over the first.
       The figure is in the README.
   * - DR-5
     - With a short epoch field an untouched tile matches again after the
       counter wraps, and the final render follows freed chunks.
     - high
     - 32-byte entries with a 32-bit epoch, the table cleared before the
       counter wraps, and a writable epoch register.
     - epoch_wrap passes (``make test-long``).
   * - DR-6
     - A pass flushes and stores tile 7, and a later pass in the same context
       with a clear load finds bit 7 still set and reloads.
     - high
     - A pass that has not flushed reads no bitmap, and its first flush
       writes every bitmap word.
     - bitmap_stale_clear passes (``make test-long``).
   * - DR-7
     - The fence falls on the last triangle after the end-of-pass marker was
       accepted, the flush drops the marker, and the pass never finishes.
     - high
     - Markers enter the replay buffer and are replayed.
     - fence_last_marker passes (``make test``).
   * - DR-8
     - Geometry shades pass k+1 while pass k bins, its page is logged as pass
       k's, freed at pass k's end and reused while pass k+1 reads it.
     - high
     - Page requests carry the pass identity, grants are logged in that
       pass's context, and a request for an unbound pass waits.
     - overlap_16_passes and heap_error_geometry_ahead pass (``make test-
       long``), with the geometry source running ahead into the next pass.
   * - DR-9
     - A DECERR on a free-stack spill repeats on every retry and belongs to no
       pass, and an error on a page-log read during an abort leaks pages.
     - high
     - A HEAP-class error is fatal to the heap. Both contexts abort and the
       stack is rebuilt from the configured page count once both have
       drained.
     - error_heap and the heap error scenes pass (``make test-long``). The
       heap ownership proof includes the abort (``make formal``).
   * - DR-10
     - Near the minimum heap, vertex pages beyond N hold the free count under
       the resume watermark with nothing left to free, or the replayed N
       trips the low watermark again with no tile below N.
     - high
     - Input resumes when the frees complete, vertex pages ahead are capped,
       the low watermark is off for the first triangle after a flush, and an
       empty stack there aborts the pass.
     - overflow_heap_min and overflow_first_after_flush pass (``make test-
       long``). heap_min_geometry_ahead fails and is on the known-issues
       list.
   * - DR-11
     - Every triangle below N lies in the bottom tile row of a 1080p frame,
       and a scan from tile 0 finds the first eligible tile after about 2,180
       cycles.
     - high
     - The partial render starts with tiles resident in the tail cache or
       victim buffer, then scans the table for the rest.
     - flush_start_bottom_row passes its image checks (``make test-long``).
       The flush-start figure is given in the README under ``make rates``.
   * - DR-12
     - On Wide, 32 reads outstanding cover 20.5 bytes per clock at a
       200-cycle latency against 32 needed.
     - medium
     - Wide keeps 64 render-target reads outstanding.
     - The load/store unit test runs its load at one beat per clock with 200
       cycles of latency (``make test``), and rate_backend covers Wide
       (``make rates``).
   * - DR-13
     - On Base's single port the store alone fills the write channel, and
       binning the next pass leaves the render at 75% of peak.
     - medium
     - Render-target priority with a guaranteed heap share. The target is
       measured with no concurrent binning, and the overlapped rates are
       listed as limits.
     - The fabric unit test checks the heap share under saturation on Base
       (``make test``).
   * - DR-14
     - The append loop forwards only back to back, so alternating tiles
       A B A B bin at 0.5 triangles per clock.
     - medium
     - The append loop forwards from every stage between its state read and
       write, and the specification states the loop depth.
     - rate_bin_abab and rate_bin_abcabc (``make rates``). The figures are in
       the README.

2 Second review
===============

A second review worked five further cases through the revised plan without
running anything. Every case showed a fault of the plan, and each is listed
in the table below.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 28 24

   * - Ref
     - Failing case
     - Severity
     - Fix
     - Coverage
   * - SR-1
     - Geometry is slower than the binner. Every presented triangle has been
       committed, so the replay buffer is empty, while records of later
       triangles already sit in vertex pages. A fence then has no oldest
       uncommitted triangle to call N. Freeing the whole vertex log destroys
       records still to be presented, and waiting for the next triangle
       hangs because input is stopped. A marker as the oldest entry has no
       sequence number either.
     - high
     - With no uncommitted triangle, N is the last committed sequence number
       plus one, and the vertex pages from the last committed triangle's page
       onward are kept (all of them if none has committed). A marker as the
       oldest entry is handled as in section 5.
     - fence_empty_replay passes (``make test``) and
       fence_empty_replay_shared_page passes (``make test-long``).
   * - SR-2
     - A pass is aborted while geometry still has triangles to send. Geometry
       must write a record before presenting a triangle and waits at the page
       port, which grants nothing, so the end-of-pass marker never arrives and
       the aborted context never drains.
     - high
     - The page port answers an aborted pass with ``PAGE_ABORTED``. Geometry
       then stops writing records for the pass and presents its marker, and
       the pass's pages are returned only after the marker.
     - abort_page_wait passes (``make test``) and abort_page_wait_list_write
       passes (``make test-long``).
   * - SR-3
     - The block is reset while memory keeps its contents. The epoch counter
       restarts, an old tile-table entry matches the restarted epoch, and the
       final render follows a stale list into freed pages.
     - high
     - The sequencer clears a context's tile table before its first pass after
       reset or after a change of table base, and epoch zero is never used.
       Section 5.8 keeps a clean count per context, so a later pass with more
       tiles also clears the rest of the table (CR-9).
     - reset_stale_table passes (``make test-long``).
   * - SR-4
     - At a fence with a full tail cache the flush needs about 600 write beats
       and the list reads wait for its acknowledgement, so the first partial
       tile starts after about 1,200 cycles against the 300 required.
     - high
     - At the fence one eligible tile, resident or the last eligible evicted
       one, is given a slot and its load action starts at once. Its line is
       flushed first, its list is read after its own write responses, and the
       rest of the tail drains behind it (section 5.5).
     - flush_first_tile passes its image checks (``make test-long``). The
       flush-start figure is given in the README under ``make rates``.
   * - SR-5
     - Single-tile triangles that visit more tiles than the tail cache holds
       evict a line each. An eviction writes the 32-byte table entry and a
       partial chunk, three write beats on the 128-bit port, which limits
       binning to about 0.33 triangles per clock against 0.9.
     - high
     - Section 3.6 counts the eviction and refill beats, and states the 0.25 to
       0.33 triangles per clock of scattered single-tile triangles as a limit
       of the design.
     - rate_bin_scattered (``make rates``). The figure is in the README and
       on the known-issues list.

3 Review of the changes
=======================

The changes that answer SR-1 to SR-5, with the pass life cycle, context
alternation, minimum heap and watermark rules of section 5, were reviewed
from the specification alone and without running anything, and the cases
that failed are listed in the table below.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 28 24

   * - Ref
     - Failing case
     - Severity
     - Fix
     - Coverage
   * - CR-1
     - Base, a 64x64 frame in 32x32 tiles (T_MAX of 4), VERTEX_CAP 4,
       watermarks 4 and 8 and a heap of HEAP_MIN (12 pages). The geometry
       stage holds five pages for the bound next pass and runs ahead in the
       binning one, and a page grant takes the free count below the low
       watermark while every presented triangle has committed. After the
       flush at most two pages are free and no primitive is being binned, so
       the watermark of section 5.3 is still on. The context overflows again
       at once with nothing to render or free, and input is stopped in every
       clock in which it could resume.
     - high
     - ``low_mark_off`` is set when the frees of a flush complete and is
       cleared when the first triangle after the flush commits, whether or not
       the replay buffer held one, or when the context leaves BIN (section
       5.3). Section 5.9 then holds as written. The clear at the exit from BIN
       was added so that the flag never reaches the next pass.
     - overflow_first_after_flush and overflow_heap_min pass (``make test-
       long``).
   * - CR-2
     - VERTEX_CAP 0. Every record in page P has been presented and
       committed, so the replay buffer is empty, and the geometry stage asks
       for page P+1 for its next record. Section 5.2 counts the cap from N's
       page, which N does not have here. Counted from the last committed
       triangle's page, the page that section 5.4 keeps, P+1 exceeds the cap
       and the request is held, so no triangle can be presented and the pass
       hangs.
     - medium
     - With the replay buffer empty the cap is counted from the last committed
       triangle's page and allows VERTEX_CAP + 1 pages, one of them for N
       (section 5.2). This is the count that section 5.9 already uses.
     - heap_min_geometry_ahead fails and is on the known-issues list. The
       heap applies VERTEX_CAP without the extra page for an empty replay
       buffer.
   * - CR-3
     - Step 5 of section 5.4 frees the list pages and the vertex pages below
       N once every list write is acknowledged, about 800 cycles after a
       fence with a full tail cache, while a partial render of 500 tiles is
       still reading chunks and vertex records. The free stack returns the
       last freed page first, so the next grant to the bound pass of the
       other context gives the geometry stage a list page whose chunks are
       still to be read. The state table puts FREEING after PARTIAL but does
       not say when PARTIAL ends.
     - medium
     - The frees start when the list reader has read the last chunk and vertex
       record of the partial render, and PARTIAL ends there (section 5.4). The
       order is also listed in section 6.8.
     - overflow_heap_eighth and overflow_heap_half pass (``make test-long``).
       No test forces the grant of a just-freed list page while partial-
       render reads are outstanding.
   * - CR-4
     - 1080p in 32x32 tiles (2,040 tiles) with a tail cache of about 100
       lines, as the 600-beat flush of section 5.5 implies. Triangles 0 to 99
       lie in tile 2,039. Triangle 100 touches the 600 tiles of rows 0 to 9,
       and a list-page allocation at its 400th entry crosses the low
       watermark. Tile 2,039 was evicted as triangle 100 filled the cache and
       its write was acknowledged long before the fence, and every resident
       line has a first sequence number of 100, so no eligible tile is
       resident. The scan reaches tile 2,039 after 4,080 read beats, and the
       first tile starts after about 4,300 cycles against 300. Overflow
       during a 16384-pixel-wide triangle gives the same.
     - high
     - The list writer keeps the last eligible evicted tile of the binning
       context and clears it at an epoch change (section 3.4). When no eligible
       tile is resident, the sequencer starts that tile first and reads its
       list after the responses of every list write issued before the fence
       (section 5.5). The stored-bitmap word of the tile is read when the
       render starts, at the render barrier (finding R-4).
     - Built. No scene has been traced through the evicted-tile path, and its
       worst case of about 490 cycles to a reload is not measured.
   * - CR-5
     - Tiles 10 and 20 are resident and eligible, and tile 10 is started
       first. Section 4.3 has the list reader scan from tile 0 with no wait
       on flush writes, so tile 20's entry is read at about cycle 50 and its
       flush write is acknowledged near cycle 220. A tile first touched in
       this epoch then reads as empty, is never visited and loses its
       entries at the epoch advance. If tile 10 had been evicted earlier in
       the epoch, the scan finds it again and renders it twice, and a
       translucent triangle is blended twice.
     - high
     - The first tile is handed to the list reader on its own, and the scan of
       the other tiles starts after ``tail_flush_done`` and skips it (section
       5.5). The ``scan_cmd_t`` fields are given in section 4.3.
     - Built. flush_start, overflow_heap_half and flush_first_tile pass their
       image checks with the first tile started ahead (``make rates``, ``make
       test-long``).
   * - CR-6
     - Tile 10's chunk c fills three clocks before the fence, and its write
       uses a sub-ID other than the flush ID, whose response memory returns
       at cycle 400. Tile 10 is started first, its flush writes are
       acknowledged at 214, and its chunk read at 215 may return the old
       bytes of chunk c with a stale link. Section 5.5 waits only for the
       first tile's flush beats and puts only flush writes on one ID, and
       section 2.6 adds only the table writes.
     - high
     - Every write of the list writer, table and chunk alike, uses one ID, so
       one response count covers every earlier list write of the tile (sections
       3.4 and 5.5).
     - Built. The list-writer unit test checks that no list-writer write is
       reordered (``make test``).
   * - CR-7
     - Section 5.5 counts a tile as started at its first clear write or
       reload read. By the section's own table the first chunk returns at
       about cycle 420 and the vertex record at about 620, so the first quad
       reaches the rasterizer at about cycle 650 under a clear action, and
       later after a reload. The requirement's "starts" is given this reading
       without saying so.
     - medium
     - Section 5.5 states the reading as an interpretation of the requirement,
       and the flush-start measurement also reports the cycle of the first quad
       at the rasterizer (about 830 by the budget).
     - The flush-start measurement reports both cycles (``make rates``). The
       figures are in the README.
   * - CR-8
     - Pass k in context 0 bins tiles 0 to 99 at epoch e with no flush, is
       rendered and frees its pages. Pass k+2 in context 0 bins at epoch e
       as well, because section 5 advances the epoch only at a flush. Its
       final render finds valid entries for tiles 0 to 99 and follows chunks
       in reused pages. The eviction filter is not cleared either, so a tile
       that pass k evicted is refilled from its stale entry. After an abort
       the refill can even forward from the other context's victim entry.
     - high
     - A context's epoch advances, with ``epoch_change``, when a pass enters
       BIN and after the frees of every flush (section 5.8). An advance at
       binding would clear the eviction filter while the other context still
       bins.
     - overlap_16_passes passes (``make test-long``), with each context
       running several passes.
   * - CR-9
     - Before a reset, context 0 ran 1080p passes in 32x32 tiles up to epoch
       57, and memory is kept. The first pass after the reset is 64x64, so
       the clear covers four entries and the epoch restarts at one. After 56
       further passes and flushes a 1080p pass runs at epoch 57, and tiles 4
       to 2,039 still hold entries of epoch 57. A later pass with a smaller
       tile shape reaches uncleared entries in the same way.
     - high
     - The sequencer keeps per context the number of entries cleared since the
       reset or the last base change, and clears the entries beyond it before a
       pass with more tiles enters BIN (section 5.8).
     - reset_stale_table passes (``make test-long``). No test runs a smaller
       pass first after the reset and a larger one later.
   * - CR-10
     - The clear writes are of the BITMAP class and the list writer's table
       writes of the LIST_WRITE class, so the one-ID rule of section 2.6
       does not order them. If the first pass takes input while clear writes
       are outstanding, an early eviction of tile t can complete before the
       clear write of entry t, which then erases the list. If a clear write
       returns SLVERR the pass aborts, and the next pass of the context is no
       longer the first after the reset, so entry t is never cleared.
     - high
     - A pass takes no input until every clear write of its context has an OKAY
       response. A clear error aborts the pass and sets the clean count to
       zero, so the whole table is cleared before the next pass of the context
       (section 5.8).
     - reset_stale_table passes (``make test-long``) and error_bitmap passes
       (``make test``). Whether the injected error falls on a clear write is
       not checked.
   * - CR-11
     - Software writes EPOCH with 0xFFFFFFFE while the context is unbound,
       and a pass flushes twice. Section 5.8 forbids epoch zero but gives no
       rule for the wrap, so the counter moves to one, and entries written at
       epoch one by the first pass after the reset match again. A written
       zero makes every cleared entry valid.
     - medium
     - An advance due at 0xFFFFFFFF clears the table and the epoch becomes one,
       and a written EPOCH at or below the current epoch causes a clear before
       the next pass (section 5.8). A larger written value needs no clear, and
       a written zero is never used because the epoch advances when the pass
       enters BIN, so storing zero as one is not needed.
     - epoch_wrap passes (``make test-long``). The pass sequencer unit test
       writes EPOCH above, at and below the current epoch and wraps each
       context.
   * - CR-12
     - A HEAP error aborts pass k, which is binning in context 0, and the
       bound pass k+1 in context 1. The geometry stage has already asked for
       a page for pass k+2, which waits because binding stops until the
       rebuild, and the rebuild waits for the marker of pass k+1. A geometry
       stage that presents nothing while a page request is held never sends
       that marker, and section 2.4 does not forbid it.
     - medium
     - Section 2.4 requires the geometry stage to keep presenting the beats
       whose records are written, markers included, while a page request is
       held. The testbench's geometry model must hold a request while it
       presents.
     - abort_page_wait passes (``make test``) and heap_error_geometry_ahead
       passes (``make test-long``). The geometry model presents written beats
       while its page request is held.
   * - CR-13
     - A DECERR on a HEAP-class write of the free-stack rebuild. Section 5.7
       gives no outcome. A retry repeats the error and binding waits for the
       rebuild, so queued passes and held page requests wait forever, and
       section 2.10 allows a heap initialization only while STATUS[7] is
       set, which a non-empty queue may prevent.
     - medium
     - A failed rebuild leaves the heap faulted (``STATUS[4]``) with the error
       captured and the aborted passes waiting in REBUILD. ``CTRL[0]`` is
       allowed while ``STATUS[4]`` is set, whatever the queue and the contexts
       hold, and the aborted passes then finish (section 5.7). The passes stay
       bound rather than being released, so that each is still reported done
       and aborted.
     - No test yet fails a write of the free-stack rebuild.
   * - CR-14
     - The fix of SR-5 refers to a binning budget with eviction and refill
       beats and to a known issue, and neither is in the specification. On
       scattered single-tile triangles an eviction writes the table entry
       (two beats) and the new bytes of the partial chunk (one beat, or two
       when the entry crosses a 16-byte boundary, as a long entry at offset
       10 does), so the write channel limits binning to 0.25 to 0.33
       triangles per clock. The two refill read beats bind only at 0.5.
       Section 5.1 also holds the next pass's input until the marker's flush
       is acknowledged, at least one 200-cycle round trip, so a pass of
       1,000 triangles in one tile averages 1,000 / (1,111 + 200), or 0.76.
     - medium
     - Section 3.6 gives the binning budget with these beats and the pass gap,
       and states the scattered rate of 0.25 to 0.33 triangles per clock and
       the pass gap as limits of the design. No binning-rate test exists yet,
       so no measured figure is given.
     - rate_bin_scattered and rate_bin_mesh (``make rates``). The figures are
       in the README.

Twenty-eight cases were worked through the changed chapters, and the
thirteen that are not listed above held.

4 Review of this release's changes
==================================

The changes of this release to the marker and fence rules (section 5.4), the
list writer (section 3.4), the flush start (section 5.5), heap errors in every
context state (section 5.7) and the vertex cap (section 5.2) were reviewed from
the specification alone and without running anything. The cases that failed
are listed in the table below. Thirty-nine cases were worked through, and the
twenty-eight that are not listed held.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 28 24

   * - Ref
     - Failing case
     - Severity
     - Fix
     - Coverage
   * - R-1
     - Pass k binds in context 0 while pass k-1 renders in context 1. The
       spare list page of the last triangle takes the free count below the
       low watermark and the context waits for the older pass, while the
       walker and list writer keep running. The marker reaches the list
       writer and its flush ends, but an end-of-pass flush is honoured only
       in ENDING, so the marker is consumed and the context waits for it
       forever.
     - high
     - The RTL already leaves WAIT_OLDER for ENDING when the marker becomes
       oldest, and an end-of-pass flush there queues the pass. A narrower
       race was found and fixed: a marker taken in the clock the wait starts
       now counts when the wait ends (section 5.6).
     - wait_older_marker passes (``make test``). The one-clock race was shown
       only by a testbench probe, and no committed test reaches it.
   * - R-2
     - Tile X is evicted and its table write waits behind earlier evictions.
       Primitive N-1 touches X again, which refills from its victim entry,
       and the fence chooses X first. If the chosen line is written before
       the queued writes, memory applies the older eviction last, the list
       reader reads the stale entry, and the skip scan does not visit X
       again, so N-1 is never rendered in X.
     - high
     - The RTL already writes every eviction queued before the tail flush
       ahead of the chosen line, through one in-order queue, and pulses
       first_ready only after both write queues are empty. Sections 3.4 and
       5.5 now state the order.
     - The list-writer unit test phase with a queued eviction at the fence
       (``make test``).
   * - R-3
     - A later flush has started a tile ahead, with its slot granted and its
       first scan command sent, when a HEAP-class error arrives in FENCE. The
       error table abandons a render only in PARTIAL, QUEUED and FINAL, so
       the slot and the list reader keep a half-started render that meets the
       next pass.
     - high
     - A context aborted in FENCE leaves as from BIN once the lookup has asked
       for the tail flush. The render started with the tile ahead sends no
       further scan command, counts its scan as ended, and frees a tile whose
       command was never sent without a hand-off (section 5.7).
     - abort_fence_first_tile (``make test-long``): an SLVERR on the first
       load read of the tile started ahead aborts the pass in FENCE, then a
       clean pass. It passes on the previous RTL too, because the list writer
       completes its walk after an abort, so the commands of the started
       render still go out. abort_fence_heap_fill (``make test``, and Wide in
       ``make test-long``) fails the stack fill read issued in the clock of
       the fence, whose response arrives after the tile started ahead has its
       slot and before its scan command is sent, so the command is withdrawn.
       abort_fence_heap_grant (the same lists) submits pass 1 during the
       fence, so its page grant issues a fill read whose SLVERR arrives after
       the scan command and before the tail flush ends, the failing case
       above. Both pass in both builds.
   * - R-4
     - The stored-bitmap word of the last eligible evicted tile is read at
       the fence, while the store and bitmap writes of the previous partial
       render may still be outstanding. The word shows the tile unstored, the
       tile is started ahead with the clear action, and what the previous
       flush rendered into it is lost.
     - high
     - The RTL reads the chosen tile's bitmap word only when the render
       starts, and a render starts only at the render barrier, after every
       stored-bit and store write has its response. Section 5.5 now states
       the rule and section 6.8 defines the barrier. A related RTL fault was
       fixed: the choice of the tile started ahead was lost when the back end
       was busy in the clock it was made, and it is now held until the render
       starts.
     - flush_start_drain passes (``make test-long``), with the back end busy
       at the fence and the tile started ahead with its stored bit set.
   * - R-5
     - Section 5 does not say which bitmap words a later flush writes. A tile
       chosen ahead whose word holds no scanned tile keeps its stored bit
       only if that word is written, so an implementation that writes only
       scanned words loses the tile at the final render.
     - medium
     - The RTL writes every bitmap word in every partial render. Section 5.5
       now states which words each render reads and writes.
     - No test reaches a tile started ahead whose word the scan never visits.
   * - R-6
     - With no eligible resident line the lookup ends at cycle 259, and the
       split of the tile index into x and y takes 23 clocks, so the first
       clear write comes at 282 to 292 and a reload at about 297, with no
       margin against the 300 cycles.
     - medium
     - The split now produces two quotient bits per clock from the top bit of
       y, 7 clocks in all, and the evicted tile is taken as a standby tile at
       the start of the lookup, so its split and its stored-bit read run
       while the lookup does (section 5.5).
     - overflow_wide_triangle and flush_start_standby_reload (``make
       rates``) take the standby tile after a lookup with no eligible line:
       first clear write at cycle 281, and first reload read at 274 (Base)
       and 275 (Wide).
   * - R-7
     - The epoch change clears the last committed sequence number to zero, so
       tiles evicted by triangle 0 before it commits count as eligible. A
       fence at N of zero then starts such a tile ahead and stores it, and
       the render-target byte count exceeds the model.
     - medium
     - The RTL already records no evicted tile until a primitive of the epoch
       has committed. Section 3.4 now states the rule.
     - The list-writer unit test phase with a wide first triangle (``make
       test``).
   * - R-8
     - At HEAP_MIN the first triangle after a flush needs exactly the one
       free page, but the list writer asks for its spare page at chunk 32,
       gets a failure, and the pass aborts as too small although the triangle
       fits.
     - medium
     - The list writer asks for a spare list page only after a primitive of
       the epoch has committed, when the low watermark is back on, so a
       failed spare request fences instead of aborting (section 3.4).
     - The list-writer unit test phase with one page left (``make test``).
   * - R-9
     - A HEAP-class error during CLEAR. If the clean count becomes the tile
       count without waiting for the clear responses, entries beyond the last
       cleared one keep contents from before the reset.
     - medium
     - The clean count changes only when every clear write has an OKAY
       response, and a pass aborted in CLEAR waits for the last response
       (section 5.8). The RTL already did this.
     - No test aborts a pass during CLEAR.
   * - R-10
     - A free request still waiting at the manager when a HEAP-class error
       arrives has no defined outcome. Taken after the rebuild it pushes the
       aborted context pages a second time, and never taken it leaves the
       context waiting.
     - medium
     - Every free request, taken or not, ends with the rebuild, and the
       rebuild empties every page log and count (section 5.7). The RTL
       already did this.
     - error_heap_final_free passes (``make test-long``). No test holds a
       second free request at the error.
   * - R-11
     - A fence cancelled because the marker flush ended in the two clocks
       before the pulse. The specification does not say whether it is logged
       in FENCE_LOG and counted in FLUSHES, and a logged entry makes the
       model add a partial render.
     - low
     - The RTL logs the fence when N is taken and counts FLUSHES when the
       partial render's first tile starts, and a cancelled fence reaches
       neither. Section 5.4 and the register table now say so.
     - No test reaches the cancel window.

5 Review of the per-tile depth bounds
=====================================

The per-tile depth bounds of section 6.4 were reviewed from their
specification alone. No case was found in which rejection changes the image.
The findings concern the exactness of ``DEPTH_REJECTS`` and are listed in the
table below.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 28 24

   * - Ref
     - Failing case
     - Severity
     - Fix
     - Coverage
   * - D-1
     - An 8x8 tile is cleared to 1.0 under CMP_LESS. A full layer at 0.5
       tightens ``max`` to 0.5, the left half at 0.7 is rejected, and full
       layers at 0.3 and 0.4 follow. Whether the rejected quads raise the
       candidate and join the set was not stated, and the two readings give
       8 or 24 rejected quads.
     - low
     - A rejected quad leaves the candidate and the set unchanged, and a
       group joins only from a test without a rejected quad. The RTL and
       section 6.4 now follow this rule, which tightens more.
     - The tightening phase of the depth unit test, in both builds and each
       depth format, runs the same four layers over a 16x16 tile and checks
       its 96 rejections against the rule and the model (``make test``).
   * - D-2
     - A tile drawn in two renders because a fence fell between its
       primitives is reloaded, which restarts its bounds, so the count
       depends on the fence points, and those depend on memory timing. A
       pass aborted by an error counts up to the abort.
     - low
     - Section 6.4 states that the count is exact given the fence points,
       that a test must take them from ``FENCE_LOG`` before the log fills,
       and that the count of an aborted pass is not defined.
     - No top-level test compares the count across a flush yet.
   * - D-3
     - At the frame edge, lanes outside the frame could carry stale data
       from the staging RAM into the bounds at a load. A D24S8 pass with a
       don't-care depth load and a stencil load writes whole words, which
       read as known depth.
     - low
     - Only depth-part writes to samples inside the frame widen the bounds,
       and a don't-care depth part leaves them unknown. The RTL takes a lane
       only when its write mask covers the depth part. A load writes no lane
       outside the frame, and a clear writes the clear value there.
     - The edge-tile phases of the depth unit test load only in-frame lanes,
       and its stencil-only load phase writes the stencil part alone and
       checks that nothing is rejected (``make test``).
   * - D-4
     - ``DEPTH_REJECTS`` had no rule for overflow, or for a clear in the
       clock of a rejection.
     - low
     - The counter wraps modulo 2^32, and a clear in the clock of a
       rejection leaves zero, as for the other counters.
     - The register unit test checks the counter with the others after
       events and after a clear (``make test``). bounds_counter_clear writes
       ``CTRL[1]`` in the clock of the last rejection of a pass that moves no
       render-target byte, and reads zero (``make test``, both builds). The
       clock was set from the register unit's inputs in a probe run.
       bounds_counter_clear_early writes it one clock earlier, between the
       last two rejections, and must read a count above zero, so a shift of
       the rejection clocks fails one of the two.

6 Review of the list-writer tail store
======================================

The tail store of section 3.4 and the budget of section 3.6 were reviewed
from the requirements and the specification before the RTL was written. The
findings are listed in the table below.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 28 24

   * - Ref
     - Failing case
     - Severity
     - Fix
     - Coverage
   * - L-1
     - 2560x1600 in 32x32 tiles. The bottom tile row is filled first, then a
       full-frame triangle fences after about 2,000 tiles. The lookup walks
       4,224 lines in order and reaches the first eligible line after about
       4,300 clocks, against a flush start of 300 cycles.
     - high
     - The oldest-line register holds the first line written in the epoch,
       which has the smallest first sequence number. The lookup shows it
       first, and ends when the sequencer passes it. The walk is left only
       for an oldest line that the tail cache has evicted.
     - The list-writer unit test checks that a lookup that ends after one
       line shows it within 5 clocks and that it is the oldest, and that a
       lookup that walks shows every store tile (``make test``). No scene
       measures the flush start of a pass of 4,000 tiles.
   * - L-2
     - An error response or an abort in the middle of a long tail-flush walk.
       Nothing ends the walk, the aborted pass's pages may be freed while it
       still writes, and the next pass may enter BIN under it.
     - high
     - A walk always completes and ``idle`` stays low until its last
       response. The context leaves ENDING and FENCE only at the walk's
       pulse, which the RTL already did. Section 3.4 now says so.
     - error_list_walk (``make test-long``): an error on an early write of a
       marker walk over about 800 tiles, then a clean pass in the other
       context.
   * - L-3
     - A cache line chosen as victim while an entry that hit it is still in
       the append loop. The eviction reads the state without that entry, and
       the next tile's entry is forwarded the old tile's state.
     - high
     - No change. An entry counts against its line up to its write-back, and
       a line hit between the choice and its use is not taken, which the RTL
       already did. Section 3.4 now states the rule.
     - Assertion that a victim line has no pending entry, in every run. The
       list-writer phases over the capacity (``make test``). No test forces
       the exact clock of the failing case.
   * - L-4
     - The 1R1W line RAM cannot serve the eviction read and the refill write
       of a cache miss beside the loop's own read and write.
     - medium
     - Evictions read an eviction copy of the 128 cache lines, and a refill
       enters the loop at S1 and is written by the loop's own write-back, so
       the line RAM serves only the loop. Section 3.4 now says so.
     - rate_bin_scattered_5120 (``make rates``), recorded.
   * - L-5
     - A fence with 4,000 filled store lines puts 12,000 beats on the write
       channel before ``tail_flush_done``, and the scan of the partial render
       waits for all of them.
     - medium
     - Not fixed. Section 3.6 states the cost. The first partial-render tile
       is still written ahead of the other lines.
     - Not measured.
   * - L-6
     - 1920x1080 in 16x16 tiles (8,160 tiles): scattered triangles bin near
       0.57 per clock, below the target.
     - medium
     - Section 3.4 states the capacity and the frames above it, and section
       3.6 the rate. The miss is on the known-issues list.
     - rate_bin_scattered_5120 and the list-writer rate over 8,160 tiles,
       recorded.
   * - L-7
     - The list state was given as 137 bits, which cannot hold the fields.
     - low
     - Section 3.4 lists the fields and widths of the 286-bit line. Chunk
       indices of 26 bits limit the heap to 2^20 pages, while ``HEAP_PAGES``
       is 21 bits wide, so a heap initialization with more than 2^20 pages
       is refused and flagged in ``STATUS[8]`` (section 2.7).
     - The heap-control section of the registers unit test, at 2^20 and
       2^20 + 1 pages and above. No top-level scene.

7 Review of the flush-start and abort changes
=============================================

The changes to the end of PARTIAL (section 5.4), the flush start (section
5.5) and the abort in FENCE (section 5.7) were reviewed from the
specification alone. The cases that failed are listed in the table below,
and five other cases held.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 28 24

   * - Ref
     - Failing case
     - Severity
     - Fix
     - Coverage
   * - S-1
     - With a list writer whose lookup walks every filled line of a tail
       store, a pass over the store's capacity whose oldest line was evicted
       and whose store lines all start at N walks about 4,100 lines before
       the lookup ends, and the standby tile waits for it (about 8,450 cycles
       for a 16384x2048 frame of 32x32 tiles).
     - high
     - The list writer flags whether the last eligible evicted tile may be
       back in the tail cache (``evicted_resident``, section 3.4). The flag
       is the registered compare of that tile with the tag of every valid
       cache line, because a flag set and cleared by events misses a tile
       that is evicted and taken again in consecutive clocks. With the tile
       recorded and the flag clear, the sequencer chooses it at the fence
       with no lookup (section 5.5). The walk that remained for a standby
       tile that is absent or may be resident was removed with the fix of
       finding F-1 (section 8).
     - flush_start_store_at_fence (``make rates``): the first tile started
       18 cycles after the fence in both builds, and 8,217 cycles after it
       on the RTL before the flag (Base). flush_start_evicted: 26 and 223
       cycles in both builds. The list-writer unit test takes the recorded
       tile back and checks the flag, and checks the recorded tile's list in
       memory at ``first_ready`` after a fence. The pass-sequencer unit test
       checks that no lookup starts for a standby tile that is not resident.
   * - S-2
     - PARTIAL ended when the list reader had no read outstanding for two
       clocks after the last hand-off. A list reader held by back-pressure
       with undecoded entries of its last tile then lets the frees start,
       and a freed vertex page can be granted and written before its records
       are read.
     - high
     - PARTIAL ends when every tile found has drained from the ordering
       buffer and the list reader has no read outstanding (section 5.4).
     - The pass-sequencer unit test checks every list-page free against the
       list reader model's last read. The flush monitor of ``make rates``
       checks that the frees start before the last store.
   * - S-3
     - An abort in FENCE while a chosen tile waits for the previous render.
       The held choice starts the tile in the aborted pass once the back end
       drains, and a render with no table scan never ends.
     - high
     - An abort of any class drops a choice that has not started, and a
       render whose scan command is withdrawn counts its scan as ended
       (section 5.7).
     - abort_fence_first_tile (``make test-long``) for a started tile.
       abort_fence_choice_waits (``make test``, and Wide in ``make
       test-long``) fails the table write of the line chosen at a second
       fence while the previous partial render still runs, so the abort
       drops a choice that has not started. It passes in both builds.
   * - S-4
     - The previous render completes in the clock of ``tail_flush_done``
       while a choice is held. If the tile starts ahead and the plain scan
       also runs, the tile is rendered twice.
     - medium
     - ``tail_flush_done`` wins and the render starts with one plain scan
       (section 5.5). An assertion checks that no tile starts ahead in that
       clock.
     - Assertion ``a_seq_first_not_at_flush_end`` in every top-level scene.
       No test drives the two events into one clock.

8 Review of the standby-tile resident flag
==========================================

The change that chooses the standby tile at the fence when the list writer
reports it not resident (``evicted_resident``, sections 3.4 and 5.5, and the
first limit of section 5.11) was reviewed from the specification text alone.
The cases worked through were a fence racing an allocation of the recorded
tile's line, the register moving during the lookup, an abort in FENCE, a
second flush of one pass and a pass of exactly 4,096 tiles. One case failed
and is listed in the table below.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 28 24

   * - Ref
     - Failing case
     - Severity
     - Fix
     - Coverage
   * - F-1
     - A 16384x2048 frame in 32x32 tiles. Earlier triangles fill the tail
       cache with lines of tiles in rows 8 and below, and none touches the
       tail store. Triangle M then covers the whole frame. Its misses in
       rows 8 and below evict every older line, and the last of them, tile
       T, is recorded as the last eligible evicted tile. Every later
       victim holds entries of M alone, which has not committed, so the
       register stays at T. M then reaches T, refills it and writes an
       entry back, and the heap overflows, which fences at N = M. The flag
       is set, so a lookup is made. The oldest line was evicted, so the
       lookup walks the lines in order, and the 4,096 store lines all start
       at N. T's line is shown only after the store lines, two clocks each,
       so the first tile starts more than 8,192 cycles after the fence with
       the back end idle, against a target of 300.
     - medium
     - Fixed. A recorded standby tile is chosen at the fence also when it
       is back in the tail cache. The list writer reports the line that
       holds it with the flag, and the tail flush is asked for with
       ``first_line`` and no lookup, so that line is written first
       (sections 3.4 and 5.5). The lookup that remains when no tile is
       recorded shows the oldest tile of the epoch from a register, in at
       most 5 clocks, and no longer walks the lines.
     - flush_start_standby_resident (``make rates``) takes this case in a
       2048x2496 frame of 32x32 tiles, whose rows of 64 tiles put the store
       in rows 0 to 63. Its first tile started 18 cycles after the fence
       in both builds, against 8,213 cycles on the RTL before the fix
       (Base). flush_start_oldest_evicted takes a pass with no standby tile
       and the oldest line evicted: 21 cycles in both builds, against 2,106
       (Base). The list-writer
       unit test checks the list of a resident standby tile at
       ``first_ready`` and the lookup's tile and bound, and the
       pass-sequencer unit test checks ``first_line`` against the flag.

9 Review of the oldest-tile lookup
==================================

The change that answers the lookup from the oldest-tile register and flushes
a resident standby tile first (sections 3.4, 3.6, 5.5 and 5.11) was reviewed
from the requirements and the specification text alone, without running
anything. The cases worked were a fence racing an allocation, an eviction or
a refill of the standby tile's line, a line taken but not filled at the
fence, the oldest-tile register at an epoch change, after an eviction, after
a refill and at a second flush of one pass, an oldest tile evicted and taken
by the lookup with no chosen line, an abort in FENCE, a marker flush under
way at the fence, passes of 4,096 and 4,097 tiles, and N at 0 and after the
last primitive. The budget of section 5.5 was recomputed, and it gives a
first clear write by cycle 25 and a first reload read by cycle 224 with the
back end idle, within the 300 cycles of the target. The other cases held.
Those that failed are listed in the table below.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 28 24

   * - Ref
     - Failing case
     - Severity
     - Fix
     - Coverage
   * - G-1
     - A pass above the tail store records tile T as the last eligible
       evicted tile, and a miss of the triangle at N takes a line for T
       again. The fence pulse comes in clock P with that entry still in the
       loop, so the line is only taken and is dropped in clock P+1. Section
       3.4 lets the sequencer read the flag in clock P+2, and by its own rule
       the flag is current only when no event falls in the clock before the
       read. The flag is still set, the tail flush is asked for with
       ``first_line``, and the standby line holds no state of T. Written
       after T's eviction, it hides T's list from the partial render, and
       the frees then lose T's pairs below N.
     - high
     - Fixed. The list writer takes the standby line as the chosen line
       only when the line is valid, holds T and is filled in the request's
       clock, and otherwise acts as ``first_wait`` alone (section 3.4).
     - The list-writer unit test (phase "standby line not filled") reads
       the flag one clock after the fence, while the line is still
       counted, asks for the tail flush with ``first_line``, reaches the
       fallback and checks the tile's list at ``first_ready``. Read two
       clocks after the fence, as the sequencer reads it, the flag is
       clear. The assertion that the fallback never fires is now the cover
       point ``c_lw_standby_fallback``.
   * - G-2
     - A pass whose last triangle has sequence number 2^24 - 1, which gaps
       allow. It commits, and its marker has not yet been presented, so the
       replay buffer is empty. A vertex page granted for the next pass takes
       the free count below the low watermark, and the context fences with
       N equal to the last committed sequence number plus one (section 5.4).
       In the 24 bits given for sequence numbers and for N in ``FENCE_LOG``,
       N is 0. The lookup passes the oldest tile, a standby tile is rendered
       with every entry filtered, the scan finds nothing, and the list pages
       are freed. The final render then finds an empty table, and every pair
       of the pass is lost.
     - high
     - Fixed. No fence is taken when the last committed sequence number is
       2^24 - 1 and no triangle waits in the replay buffer. A fence raised
       before that triangle committed is dropped in the clock in which N
       would be taken, with a replay and a return to BIN, or to ENDING when
       the marker is in (section 5.4).
     - fence_last_sequence passes in both builds (``make test``), and on
       the RTL before the fix it fences at 0 and loses the pass's pairs.
       The pass-sequencer unit test overflows after the last triangle
       commits and as it commits, with the marker in and not, in both
       builds.
   * - G-3
     - A miss on T issues a table read, the fence discards its entry, and
       the line is dropped in the clock after the fence. The tail flush does
       not wait for table reads in flight, and the read returns into the
       refill queue about 200 cycles later. What becomes of that response is
       not stated, and a refill queue served in order would hand it to the
       first refill after the replay.
     - low
     - Fixed in the text. Section 3.4 states that the list writer counts
       the table reads in flight at the flush, drops their responses and
       stays busy until they have returned.
     - The list-writer unit test (phase "table read after the flush")
       re-touches an evicted tile with reads held for 4,000 cycles, fences
       while its table read is in flight, checks that ``idle`` stays low
       until the response, and issues a table read of the next epoch
       behind it. The lists match the model. A copy of the list writer
       that keeps the stale response fails it.
   * - G-4
     - Section 5.5 states that the first tile starts by cycle 25 on a first
       flush and by cycle 224 on a reload. Its own table of measured figures
       gives up to 33 on first flushes (overflow_heap_half and
       flush_first_tile), 26 for the standby tile of flush_start_evicted,
       whose budget row ends at 25, and up to 230 on later flushes.
     - low
     - Fixed in the text. Section 5.5 gives the budget (25 and 224 cycles)
       and the measured maxima of ``make rates`` (33 and 230) apart.
     - The measured figures are those of ``make rates`` in section 5.5.
   * - G-5
     - The change removes the walk limit from section 5.11, and section 3.7
       says the RTL implements the chapter as written. The branch at the
       reviewed commit changes only the specification, and the flush-start
       figures of section 5.5 come from the RTL before it. No scene takes the
       case of finding F-1 with the standby tile resident, or an evicted
       oldest tile taken by the lookup with no chosen line.
     - low
     - Resolved. The RTL follows the change, and the scenes
       flush_start_standby_resident and flush_start_oldest_evicted of
       ``make rates`` measure both cases.
     - 18 and 21 cycles in both builds (``make rates``).
   * - G-6
     - The flush-start stand-in of the exactly-once proof (section 8.9.2)
       still shows every resident tile in tile order and never chooses a
       line for a standby tile. The proof therefore does not check the
       oldest tile taken when not resident, or a resident standby tile
       flushed first with ``first_line``.
     - low
     - Fixed. The stand-in shows only the oldest tile of the epoch,
       resident or not, chooses a valid standby tile at once with a chosen
       line exactly when its tail cache holds the tile, and treats a
       ``first_line`` request with no line as ``first_wait`` alone. An
       assertion requires ``first_line`` when the chosen tile still has
       committed entries in the tail cache.
     - ``make formal``: the exactly-once proof passes to 31 steps. Its
       covers reach an evicted oldest tile taken with no chosen line at
       step 25 and a resident standby line written first at step 27. A
       copy of the sequencer that omits ``first_line`` for a standby tile
       fails at step 27.

10 Review of the tail store on one-port banks
=============================================

The tail store of 8,192 lines in 32 one-port banks with a write buffer
(sections 3.4 and 3.6) was reviewed from the requirements and the
specification text, without the RTL. The cases worked were streams in one
bank and in many, a tile repeated at distances 1 to 4 with the write buffer
full, a fence and an epoch change with lines still buffered, a walk with
lines buffered, an abort in a marker walk, and the mask rule of store lines.
The bank rules were also run in a small cycle model of the loop, the buffer
and its drain and stall rules as written. The footprints and the walk bound
were recomputed, and they agree with section 3.6. The cases that failed are
listed in the table below.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 28 24

   * - Ref
     - Failing case
     - Severity
     - Fix
     - Coverage
   * - T-1
     - A frame 32 tiles wide (1024 pixels in 32x32 tiles), one triangle in
       each tile of the main diagonal, in rounds. Tile (k, k) is line 33k,
       in row k with low bits k, and its bank is k xor k, so every diagonal
       tile is in bank 0 (the other diagonal in bank 31). Every read and
       every write-back uses bank 0, the buffer never drains while the loop
       reads, and each write-back stalls the loop for one clock. The
       diagonal bins at 0.50 triangles per clock, against 0.9 in any order
       of tiles.
     - medium
     - The row fold is rotated left by one bit before the exclusive-OR with
       the low five bits, so the diagonal of a frame 32 tiles wide takes
       every bank. A stream of distinct tiles in one bank still bins at one
       entry in two clocks, and section 3.4 names the streams that do.
     - The list-writer unit test bins the diagonal and the other diagonal
       of a frame 32 tiles wide at 0.996 (Base), and one bank at 0.574 with
       the stall checked. No rate scene takes a diagonal. The review's cycle
       model of the rotated fold gives 0.998 on those diagonals, and 0.74 to
       0.79 on one diagonal of frames 29, 31, 33 and 35 tiles wide.
   * - T-2
     - Tiles A, B and C of one bank, in the order A B C A, with the write
       buffer full of four other lines. In clock t-1 the first A writes back
       and the second A reads its line, which misses that write. In clock t
       B finds the buffer full and the loop stalls. In clock t+1 the second A
       is still in S1, but S4, the line written in the clock before, is
       empty, because nothing was written in clock t. The second A appends
       to the state before the first A, and the first A's entry is
       overwritten.
     - high
     - Section 3.4 defines S4 as the line of the last write-back, loaded
       only in clocks in which the loop advances, which the RTL already did.
       An assertion holds S4 stable through every clock with no advance.
     - The list-writer unit test puts 600 entries on one bank with the
       buffer full and tiles repeated 1 to 4 entries later, and compares
       every list with the model (both builds, and the 512-line store).

11 Review of the partial render behind the tail flush
=====================================================

The partial render that visits tiles in increasing index as the tail flush
writes them, with the flush progress and the filled masks of the list
writer (sections 5.4, 5.5, 5.7 and 5.11 of the passes chapter, section 4.3 of
the units chapter and sections 2.7 and 2.10 of the interface), was reviewed
from the requirements and the specification text, without the RTL. The cases
worked were two fences of one pass in one context, fences of both contexts,
a flush with and without a chosen line, a chunk beat pending at the fence,
an abort in FENCE and during the scan, an error in the walk, a marker flush,
and sparse and dense frames. Nothing was run. A later change, in which a
mask bit is set only for a filled line whose list starts below N, and the
hold of the started-ahead tile's read point from FENCE into PARTIAL were
not reviewed. The cases that failed are listed in the table below.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 28 24

   * - Ref
     - Failing case
     - Severity
     - Fix
     - Coverage
   * - P-1
     - Two fences of one pass in the Base build. Tile 0 has no list at the
       first fence, so its mask bit is clear, and is eligible at the second.
       The second fence comes while the first partial render still stores,
       and the walk issues the 192 beats of a full group 0 at about half
       rate. Progress passes tile 0 near cycle 217, before the walk leaves
       group 0. The received-group count restarts only at the new group 0,
       so it still shows group 0 received for the context, and the scan uses
       the first fence's mask and passes tile 0 unread. Its primitives below
       the second fence are never rendered, and its list pages are freed.
     - high
     - The list reader clears its received-group count and its held mask
       word in the clock of the tail-flush request, which the RTL already
       did. A group is sent when the walk enters it, before any write of its
       lines, and never in the clock of the request (section 5.5).
     - The list-reader unit test sends an earlier fence's groups of the same
       context before each of its 15 flush scans, and a copy of the scan
       without the clear fails it. No top-level scene, because the list
       writer does not yet drive the flush progress.
   * - P-2
     - A fence with no chosen line (the oldest tile evicted and not
       resident). A chunk beat of store tile 5 waits in the chunk queue at
       the fence. The walk starts at once and issues line 5's table write,
       and the alternating sources issue the chunk beat after it, with its
       data held by a stalled write channel. Progress passes tile 5 at its
       partial beat's response, and the scan reads tile 5's entry and then
       its chunk before the chunk write is acknowledged, which AXI does not
       order. The interface lists no outcome for a chunk written by the
       list writer and read by a partial render.
     - high
     - The walk, and so the progress, starts only after every chunk beat
       made before the tail flush has been issued. Section 2.10 of the
       interface lists the chunk write and partial-render read.
     - The assertion ``a_lw_walk_after_chunks`` checks that no chunk beat
       is issued after the first walk write of a fence flush, and a
       list-writer unit phase holds a chunk beat at a fence with no chosen
       line and checks the progress against the write responses. No
       top-level scene holds a chunk beat at such a fence.
   * - P-3
     - One filled line per group of 64 store lines, as in one tile column
       of a 2048x2048 frame in 32x32 tiles. The walk takes 65 clocks per
       filled line, so the k-th tile is ready near cycle 217 + 65k and
       ``tail_flush_done`` comes near cycle 4,230, where the budget gives
       217 + 3k and 403.
     - low
     - Section 5.5 bounds the ready time by the walk as well, about
       217 + 3k with dense lines and 217 + 65k with one filled line per
       group.
     - Not measured.
   * - P-4
     - The suggested progress queue of the list writer is sized at 86
       entries, from three writes per line. A filled line makes two writes,
       or one without unwritten bytes, so 256 writes in flight are 128 to
       256 lines, and a walk of lines without partial beats stalls on the
       queue at 0.43 lines per clock against 0.5 allowed by the write
       channel.
     - low
     - The interface of the flush progress gives one or two writes per
       filled line and a queue of 256 entries, one per tracked write.
     - Not applicable.

12 Review of the list reader with eight list slots
==================================================

The list reader that follows eight lists at once in tile order, with a shared
pool of 128 chunk buffers, the tail chunk read beside the chain, chunks
copied out in tile order and a record ring of 128 entries (section 6.2 of the
render chapter, the list reader's limits in sections 6.9 and 6.10, and its
outstanding reads in section 2.6 of the interface), was reviewed from the
requirements and the specification text, without the RTL. Nothing was run.
The cases worked were lists of one, two and three chunks, a tail chunk with a
tail offset of 0, the front tile taking the last free buffer with its tail
not yet read, a tile reaching the front while the tiles ahead of it held 127
buffers, a tile behind the front with a chain longer than the pool, a fence
filter cut inside a chain chunk and inside the tail, the end of PARTIAL with
lists read ahead, the first tile of a partial render, and a failed head,
chain, tail and record read. The pool rule, the priority to the slot nearest
the read-out pointer and the in-order return of chunk reads keep the front
tile advancing in every pool case worked, because the front's tail read is
issued before any later tile takes a buffer. The budgets were recomputed
and agree with the text: 16 chunk reads (8 chain and 8 tail reads), 127
buffers over seven tiles (about 18 each), 119 chunks for the one-quad scene,
30 short entries per chunk and 128 ring entries over 200 clocks (0.64
records per clock). The case that failed is listed in the table below.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 28 24

   * - Ref
     - Failing case
     - Severity
     - Fix
     - Coverage
   * - LR-1
     - Tile t has a list of head H, chunk C and tail T. The chain read of H
       is issued in one clock and the tail read of T in the next, on the
       same ID. In the first case H and C arrive and T returns ``SLVERR``.
       The text gives an outcome for a failed chain chunk and for a fetched
       tail, but none for a failed tail. If the slot waits for T before it
       copies its tail, as section 6.2 orders, tile t never sends its
       ``tile_end``, and the text does not say how the render that the
       abort abandons ends without it. In the second case H returns
       ``SLVERR`` while T is still in flight. The tile ends at once with no
       entries and its slot is given back, and the eighth visited tile after
       t, already waiting, takes the slot and issues its own reads. T then
       returns for that slot, and the text does not say whether it is
       dropped, linked as the tail of the new tile, or leaves a pool buffer
       held into the next pass.
     - medium
     - Section 6.2 gives the outcome of every failed read. A failed tail
       ends its tile after the entries of every chain chunk. After a failed
       chain the tile ends at once, and its slot is given back only when the
       tail read has returned and been dropped, so tile t+8 waits and the
       tail is never linked to it. The RTL was not changed.
     - The list-reader unit phase "tail races" sweeps the tail response
       across the end of the head chunk for both cases, in both builds, and
       checks the lists, the error report, the slot release and a free pool,
       followed by a clean scan that fills the pool. The scenes
       error_list_tail and error_list_head_tail_pending, each followed by a
       clean pass, are checked against the model. These runs are as stated
       by the designer and were not repeated by the review.

13 Review of the load and store changes for the back-end rate
=============================================================

The load and store changes for the back-end rate (the tile account of the
back-end budget in section 6.9, resolve over several units and the clear of
every slice of an attachment at once in section 6.7, the per-tile store
records, the memory system order of section 6.8, the first tile of a partial
render in step 5 of section 5.5 of the passes chapter, and the two new rows
of section 2.10 of the interface) were reviewed from the requirements and the
specification text, without the RTL. Nothing was run. The cases worked were a
reload of the tile ahead whose store in the previous partial render still
awaits its write responses, two partial renders back to back with the tile
ahead stored and not stored in the first, a tile stored in the first of
three partial renders and reloaded in the third, a tile ahead with its stored
bit clear under a load action after the final render of the other context's
pass, a ninth store job waiting for a record, a record of the other context
with the same tile index, an abort in FENCE with the reload of the tile ahead
held, a store and a load of neighbouring tiles (the pitch is a multiple of 64
bytes, and every tile row segment is a whole number of beats at the shapes
that can be chosen), and the clear rows, ``R`` and blend bounds of all seven
rate scenes with the tile shape each would choose. The reload is held by the
records in every case worked. A tile ahead with its stored bit clear cannot
read a store in flight, because an overflowing context waits for every older
pass to return its pages, and a pass frees its pages only after its stores
are acknowledged (sections 5.3 and 5.6). The clear rows, ``R`` and the blend
bounds of the table agree with the shapes. The cases that failed are listed
in the table below. The change was withdrawn from this release after the
review, because it lowered the Wide full-screen back-end rate from 90.2% to
73.3% of peak, so the findings stand against the text of that change and
not against the RTL of this release.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 28 24

   * - Ref
     - Failing case
     - Severity
     - Fix
     - Coverage
   * - LS-1
     - The first partial render of a pass stores tile 40 last. Its slot is
       freed when its rows have been read, and the render completes with the
       last write responses of tile 40 outstanding. The second fence chooses
       tile 40 again, with its stored bit set. By step 5 of section 5.5 the
       render starts at once, the tile is given a slot, and the load and
       store unit holds its reload until the record of tile 40 is released.
       Section 5.1 says that a render starts only after every render-target
       write of the render before it has been acknowledged, section 6.1 that
       the next render starts only after the store responses are all in, and
       the table of section 6.8 still names the render barrier as the order
       of a tile store and the next render's reload. A checker written from
       section 5.1 flags the correct start, and a design built to section
       5.1 loses the earlier start.
     - low
     - A later change states one start rule. A render starts when the load
       and store unit reports ``jobs_idle``, without waiting for
       render-target write responses, and a reload waits in that unit for
       the store record of its own context and tile (sections 6.1, 6.7 and
       6.8, sections 5.1 and step 5 of 5.5 of the passes chapter, and
       section 2.10 of the interface). Section 15 reviews that change.
     - The pass-sequencer unit test checks the start against ``jobs_idle``
       with write responses outstanding, and the load and store unit test
       holds a reload of a stored tile while its responses are held. The
       Wide scene render_start_store_pending (``make test``) holds the last
       store burst of the first of two partial renders for 2,500 clocks and
       fails unless the second issues quads meanwhile. It failed on the RTL
       before the change and passes on this release's RTL. Flushes 4
       and 5 of flush_start_standby_reload and flush 4 of
       flush_start_bottom_row reload the first tile and pass. These runs
       are as stated by the designer.
   * - LS-2
     - The account of section 6.9 makes a two-slot pass render-bound when
       the drain, the resolve and store of one tile, the clear of the next
       tile in the same slot and the 90 clocks to its first quad take no
       more than ``R``. With the figures of the table for the Base 32x16
       scene this is 80 + 1,243 + 133 + 90 = 1,546 clocks against an ``R``
       of 1,536. The text says that the remaining loss is in the drain, but
       by its own account this scene also loses about 10 clocks per tile in
       the slot round trip. The loss is 0.6% of ``R``, small beside the
       measured 77.8%.
     - low
     - A later change counts the two-slot trip of every shape in section
       6.9, drain, store with resolve, clear and the 90 clocks to the first
       quad, against ``R``. The Base 32x16 trip is 1,994 clocks against an
       ``R`` of 1,536, so that scene is bound by its trip at about 77% of
       its blend bound, mostly by its 512 clear rows.
     - The shape scenes of ``make rates``, whose figures are in section 6.9
       (72.2% of the bound for Base 32x16), as stated by the designer.

14 Review of the tail flush and flush start of this release
===========================================================

The tail store and the tail flush (section 3.4 of the binning chapter) and
the flush start with its limits (sections 5.5 and 5.11 of the passes
chapter), as they stand after the reviews of sections 10 and 11, were
reviewed again from the requirements and the specification text, without the
RTL. Nothing was run. The cases worked were a chosen store line above lower
filled store lines, a chunk beat of the chosen tile still in the chunk queue
at the tail-flush request (for a resident oldest line, a resident standby
line and a standby tile with no line), a commit that falls between the first
entries of two uncommitted primitives, a fence inside the first triangle of
an epoch, a chosen tile that has not started by ``tail_flush_done``, the
stored-bit read of a later flush with the bit clear, and the abort of a scan
waiting at a tile that the progress has not passed. The walk bound, the
split of the tile index into x and y (11 quotient bits at 2 per clock) and
the scan rate above the store (32 reads per 200 cycles) were recomputed and
agree with the text. The exact walk time is 130 + 63G + T clocks, within the
stated bound. A commit between two first entries can leave a set mask bit
on a line that starts at N, which the text allows because it costs only a
table read. The cases that failed are listed in the table below.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 28 24

   * - Ref
     - Failing case
     - Severity
     - Fix
     - Coverage
   * - TF-1
     - Tile 7 is the oldest tile of the epoch and a resident store line,
       and the lookup shows it, so it is the chosen tile. Three clocks
       before the fence an entry of a committed triangle completes beat 2
       of tile 7's tail chunk C, and that chunk beat waits in the chunk
       queue behind two beats of other tiles while the memory holds the
       write data channel. The walk waits for the chunk queue, but the
       chosen line does not, and the write sources alternate, so line 7's
       table write and partial beat (beat 3 of C) are issued before beat 2.
       Section 3.4 says that chunk beats may go on either side of the
       chosen line, and ``first_ready`` covers the writes queued up to the
       chosen line. Step 1 of section 5.5 names ``first_wait`` only for a
       standby tile, and the text does not say whether ``first_wait`` waits
       for the chunk queue. The list reader reads tile 7's entry at
       ``first_ready`` and C one round trip later. If the memory still
       holds beat 2's data then, which AXI allows, C returns the old bytes
       of beat 2, and the decoder stops at a 0x00 byte or decodes stale
       entries. Step 7, which says that one response count covers the
       earlier chunk writes of the tile, does not hold here.
     - medium
     - Fixed in the text. The RTL already started the chosen line and the
       walk only after the chunk queue had emptied, and took the barrier of
       ``first_ready`` only after every queued write had been issued, as
       stated in the answer. Section 3.4 now issues the chosen line after
       every chunk beat made before the request, ``first_wait`` covers the
       chunk beats and comes with every request that names a chosen tile,
       and ``first_ready`` covers every write made before the request.
       Steps 1 and 7 of section 5.5 say the same.
     - List-writer unit phases hold W while the chosen tile's chunk beat
       waits behind other tiles' beats, for a lookup tile and a standby
       tile, in both builds and the small store. They check that
       ``first_ready`` follows that beat's response and that the list in
       memory matches the model. A copy without the chunk-queue condition
       fails them. These runs are as stated in the answer.
   * - TF-2
     - A pass of 5,120 tiles within the store. The first triangle of the
       epoch covers tile 3,000 alone and commits, and later committed
       triangles fill lines 0 to 2,999. At the fence the lookup shows tile
       3,000, and its line is written first, at cycles 8 to 11. Section 3.4
       says that the last write of each store line carries the line's
       number and that the progress moves past the line at its response.
       Read so, the response near cycle 211 moves the progress to 3,001,
       while the walk has issued the writes of only the first lines. The
       scan then reads the entries of tiles 0 to 2,999 before their table
       writes, finds entries of the old epoch, passes the tiles as empty,
       and their pairs below N are lost when the list pages are freed. The
       port table of section 5.5 defines the progress correctly, so the
       two descriptions disagree only for a chosen store line.
     - low
     - Fixed in the text. The RTL already tracked the chosen line's writes
       without a line number, as stated in the answer. Section 3.4 now says
       that only the walk's writes carry line numbers, and that a chosen
       store line is passed with the next line above it that the walk
       writes, or when the progress reaches the store size.
     - A list-writer unit phase with the oldest tile above the other filled
       store lines checks that the progress passes each line only after the
       response to its last write, and a copy whose chosen line moves the
       progress fails it. The scene flush_start_oldest_above, with a check
       that no list read overlaps an unanswered list write, passes in both
       builds but does not expose the fault, because its scan starts after
       the chosen tile's entry returns. These runs are as stated in the
       answer.

15 Review of the store records and the one start rule
=====================================================

The change that frees a slot before its store's write responses, keeps a
store record per tile until them, holds a load only on the records it
conflicts with, starts every render by one rule that does not wait for
render-target write responses, resolves over four units and accounts for
the two-slot round trip of each tile shape (sections 6.1 and 6.7 to 6.10 of
the render chapter, sections 5.1 and 5.5 of the passes chapter and section
2.10 of the interface) was reviewed from the requirements and the
specification text of that change, without the RTL. Nothing was run. The
cases worked were the case of finding LS-1, a ninth store job with eight
records held, a store job that writes no burst, a final render of the
other context with a load action on the surface just stored or on its
resolved image, the next pass of the same context, a store error returned
after the next render has started, a tile of a later partial render
loaded under its load action while records of other tiles of its context
are held, and the mark width. The round trip of section 6.9 was recomputed
for all seven shape scenes, and every R, clear count, group count, trip and
bound agrees with the text. With C doubled for eight samples, every scene
but Base 32x16 still has a trip below R. At most about 576 bursts fall in
one job, so a 10-bit mark never aliases. The case of finding LS-1 now holds,
because sections 5.1, 6.1 and 6.8, step 5 of section 5.5 and the interface
state one start rule and hold the reload on its own record. The cases that
failed are listed in the table below.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 28 24

   * - Ref
     - Failing case
     - Severity
     - Fix
     - Coverage
   * - LS-3
     - Back-to-back 1080p passes in 32x32 tiles (Base). Pass k+1, in
       context 1, starts its final render as soon as pass k's render has
       completed. Section 6.8 ends with a pass done only when the load and
       store unit is ``idle``, which no record of either context allows,
       while its table asks only that every record of the pass's own
       context has left. The store engine is busy about 256 of every 284
       clocks and each record lives about 200 clocks more, so a job or a
       record is in the unit from pass k+1's first store to its last. Read
       as written, pass k is done and context 0 is free only when pass
       k+1's render ends, so pass k+2 no longer bins while pass k+1
       renders, which the earlier barrier allowed.
     - medium
     - A pass is done when its final render has completed, its pages have
       been freed and no store record of its own context is held. While
       the other context renders, only those records are awaited (section
       6.8, and section 5.1 of the passes chapter). The unit reports a
       per-context ``ctx_idle``.
     - Not shown. The pass-sequencer unit test models store responses per
       context and checks that no pass is done with its own responses
       outstanding, but a probe that ignores the records of the pass's own
       context was not caught, so the path is not shown to be exercised.
       The scene of three back-to-back passes was not written and is listed
       as missing by the designer.
   * - LS-4
     - The last store burst of pass k returns ``SLVERR`` after pass k+1
       of the other context has started its render, which the new rule
       allows. Section 5.7 aborts the pass that owns the transfer, but
       ``err_o`` of the load and store unit carries only the address, and
       until this change every render-target write belonged to the
       rendering context. Charged to that context, pass k+1 is aborted
       with sound data and pass k is reported done without an error and
       with a hole in its image.
     - medium
     - Sections 6.7 and 5.7 now state that a store burst belongs to the
       context of its job, which every strip carries, and that the pass is
       still held when the error arrives. The designer states that the RTL
       already reported the burst's context, and it was not changed.
     - Not covered. The scene with a late store error was not written and
       is listed as missing by the designer.
   * - LS-5
     - Section 6.7 gives a job with no burst the mark of the job before
       it, and removes the oldest record in the clock after the response
       count equals its mark. Records A (mark M), B (no burst, mark M) and
       C (with bursts) are held. A's last response arrives in clock c, so
       the count is M in c+1 and A leaves in c+2. C's first response
       arrives in c+1, so the count is M+1 in c+2, when B is the oldest
       record. B's mark is never met, a ninth store job waits for a record
       forever, and ``idle`` never rises. Section 6.7 provides for such
       jobs, and a store with every attachment don't-care makes one. It is
       reached when a job with bursts follows while the earlier responses
       are held, for example behind the pass-through tiles of an aborted
       partial render if they are given store jobs.
     - medium
     - The RTL had the fault. The oldest record now leaves once the
       response count has reached or passed its mark, by the sign of a
       10-bit difference with fewer than 512 bursts in flight, and section
       6.7 states the rule.
     - The load and store unit test runs three store jobs, the middle one
       with no burst, with the responses held and then returned back to
       back. As stated by the designer, the RTL before the fix ends in the
       watchdog and the fixed RTL passes in both builds.
   * - LS-6
     - Text of the earlier rule remains. Section 5.5 still says, below its
       table of busy flushes, that a reload waits for the last write
       response because the unit reports no per-tile acknowledgement, and
       the first limit of section 5.11 says the same. Section 4.3 of the
       units chapter defines only ``idle``, not ``jobs_idle``, and still
       holds the descriptor stable until a job is done because
       ``render_ctx`` changes only at a render start, which now falls
       while the bursts of the last job may be unsent. Section 6.9
       announces a table of measured rates that it no longer holds, and
       section 6.10 still quotes 29.6% to 92.3%. Section 2.10 of the
       interface has no row for stores of two passes to one address,
       which are now in flight together.
     - low
     - Section 4.3 of the units chapter now defines ``jobs_idle``,
       ``idle`` and ``ctx_idle`` and states that a strip carries its
       context and burst addresses. Section 2.10 of the interface and
       section 6.8 have a row for the stores of two passes to one address,
       in issue order on one ID. Section 6.9 again holds its measured
       table, section 6.10 quotes the new figures, and section 5.5 and the
       first limit of section 5.11 follow the store records.
     - The text was read by the review. Its figures are those of ``make
       rates``, as stated by the designer.

16 Review of the list reader's failed reads
===========================================

The outcome of each failed read of the list reader, with a tail read that is
never abandoned and a slot held until its tail has returned (section 6.2 of
the render chapter), and the account of the small-primitive rates (sections
6.9 and 6.10), were reviewed from the requirements and the specification
text, without the RTL. Nothing was run. The cases worked were the two cases
of finding LR-1, a failed chain with its tail not yet issued at the front
and behind it with one buffer free, a failed middle chunk after the tail has
arrived, a failed chunk of a tile behind the front, a failed tail of a
two-chunk list and with a tail offset of 0, a chain and a tail of one list
that both fail, a failed table entry in a partial and in a final render, a
failed record read, and a tile end that leaves before its tail returns, at
the end of PARTIAL and at the next render start. A tail is left unissued
only while fewer than two buffers are free, and no tile behind it can then
take a buffer, so a tile that reaches the front with a failed chain always
finds a buffer for its tail, and the pool never deadlocks. PARTIAL and the
next render both wait for the list reader to have no read outstanding, so a
tail in flight after its tile end holds them. The account was recomputed.
The later tiles hold 3,907 of the 4,419 one-quad entries, which gives 3.16
(Base) and 2.49 (Wide) clocks per entry, and 0.63 record beats per clock.
Seventeen chain round trips of about 210 clocks, with the record latency of
the last chunk, give the 3,676 clocks of the first tile, which is 22.9%
and 27.4% of the window, and the estimates without its excess are 0.28 and
0.36. No case failed, and finding LR-1 is answered in section 12.

17 Review of the freed-page slice of the heap
=============================================

The two-entry register slice between the page logs and the free stack, in
which a page stays held until the stack or a request takes it (section 3.5
of the binning chapter), and the proof invariants for pages held in it, as
described in the designer's notes, were reviewed from the requirements and
the specification text, without the RTL or the proof harness. Nothing was
run. The cases worked were a page pushed in the clock of an abort of its own
context with that context's request at the head of the port, and with a list
page request of the other context, a full stack cache with its spills held
and the slice full, a spill and a fill in the clock of a push, a grant of a
page one clock after its log read it, a heap error with pages in the slice
and the rebuild, a request for the log being freed, an allocation that
finds the stack empty in the clock the log reads the first page of a free,
the two logs of a context free, the kept page of a vertex free, the vertex
cap window and the accounting identity. The empty-stack allocation now
fails one clock before the page would have been handed over, so the context
waits or fences where it did not before. Its images are unchanged, and the
heap-too-small abort cannot meet it, because no older pass frees pages after
a fence and a context's own frees complete before ``low_mark_off`` is set.
At 6 pages and a cache of 8 the proof never sees the stack refuse a push,
so the slice never holds two pages there, and only the unit testbench
reaches that state. The case that failed is listed in the table below.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 28 24

   * - Ref
     - Failing case
     - Severity
     - Fix
     - Coverage
   * - HS-1
     - A free of a list log reads page P in clock t, and P sits in the
       slice in clock t+1. P is held and in its log's count but in no live
       slot of the log, because its slot has been consumed. Section 8.9.1
       of the verification chapter still states that every held page lies
       in a live slot of its own log and that the free count and the live
       slots count every page, which P breaks, and it does not list the
       invariants for the slice or say that the proof never holds two
       pages in it.
     - low
     - Section 8.9.1 now places a held page in a live slot of its own log
       or in the slice, counts the slice with the free count and the live
       slots, and lists the slice invariants. Section 8.9.5 states that the
       proofs never hold two pages in the slice or see it wait on the stack,
       and the cover table gains a grant taken straight from the slice.
     - The heap proofs were rerun with the slice and pass by induction at
       depth 2, and the heap unit testbench's last phase frees every page
       with the stack writes held, as stated by the designer. The review
       read the text and did not repeat the runs.

18 Review of the timing changes of the list writer
==================================================

The timing work on the list writer and the sequencer was reviewed from the
requirements and the specification text of that work, without the RTL.
Nothing was run. Its one change of the specification is the drain rule of
the tail store's write buffer (section 3.4 of the binning chapter), which
now leaves out the entry whose line S3 holds and every entry in the bank
that the entry at the loop's input would read, whether or not the loop
advances, except in a stall on the buffer itself. The other changes are
stated to keep the behaviour at every port of the list writer and the
sequencer, and the text gives no rule that they alter. The cases worked
were a full buffer with a page wait at the same time, a stall on a page, a
refill and a chunk beat with entries in the bank of the waiting read, a
stream of distinct tiles in one bank, a line written back by S3 in two
consecutive clocks, a read served from the buffer, a fence and an epoch
change with lines buffered, and the walks. A stall on the buffer still
drains an entry in its own clock, because S3 then holds a line that the
buffer does not. No stall that holds the drain waits on the store, so no
case deadlocks. No rule of sections 3.4 and 5.5 at a port of the list
writer or the sequencer was found that the change alters, although an entry
that waits through a stall can raise ``idle`` later. The case that failed is
listed in the table below.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 28 24

   * - Ref
     - Failing case
     - Severity
     - Fix
     - Coverage
   * - TM-1
     - A fence with the write-back of line 40 still in the buffer. The
       append loop is empty, and the tail-flush walk reads a filled line
       of the same bank in clock t. The earlier rule left out every entry
       whose bank is read in the clock, by the loop or a walk. The new rule
       leaves out only the bank that the entry at the loop's input would
       read, and during a walk there is no such entry, so line 40 drains
       into the bank that the walk reads in the same clock. A one-port bank
       takes only one of the two, and either the walk writes a wrong table
       entry or line 40's state is lost. The designer's notes state that
       the real read is always part of the wanted read, which holds only
       if the walks' reads are counted, and section 3.4 says that the
       buffer keeps draining while a walk runs.
     - low
     - A later commit of the same work names the walk's line as the next
       read while a walk reads, and else the line of the entry at the queue
       head (section 3.4). This comes from the revised design notes, and
       no separate answer to the finding was received.
     - The notes name the assertions ``a_store_want`` and
       ``a_store_want_line``, and the designer states that the list-writer
       unit tests and ``make test`` pass on the final RTL. No unit phase
       named there walks while lines of the walked banks are buffered, so
       whether the case is reached is not stated.

19 Review of the render-target read slice and the second timing changes
=======================================================================

The second timing work, whose one change at a port is a two-beat register
slice on the render-target read data channel of the Wide build, with
``m_axi_rt_rready_o`` driven from registers (section 2.6 of the
interface), was reviewed from the requirements, the specification text and
the designer's notes, without the RTL. Nothing was run. The notes state
that the blend state read a clock ahead, the scan's empty-tile step, the
separate fence registers and the tail store's read select keep every port
and clock, and the text gives no rule that they alter. The cases worked
were a slice that fills while the load and store unit is not ready, 64
reads outstanding with the slice full, an error response behind a good
beat, a reset in mid-traffic and the first clock after it, an aborted
render with reads in flight, the Wide load budget of section 6.9 with one
clock more of latency, the blend state at the first quad of a render that
starts under the one start rule of section 15, and a scan whose partition
is held from its command. The slice holds at most two beats and the load
and store unit counts the 64 reads, so no beat is refused or lost. The
memory subsystem is reset with the block (section 2.2), so no beat of an
abandoned read reaches the slice after a reset. At 201 cycles the 64 reads
still cover about 40.8 bytes per clock against the 32 that Wide needs. The
previous render has completed, with its blend writes done, before a render
starts, and a partition is fixed while its pass is bound, so neither the
earlier blend read nor the held scan command can see another pass. No case
failed.

20 Review of the page-port retry
================================

The page port change answers a request that cannot be granted with
``PAGE_RETRY`` unless its pass is binning, so that a capped request of a
BOUND pass, or a request for a pass not yet bound, no longer holds the
requests of the binning pass (section 2.4 of the interface, sections 5.2 and
5.7, section 3.5 of the binning chapter). It was reviewed from the
requirements, the proposal, the RTL and testbench changes, the specification
text as revised for the change, and the revised message model with its run
logs. The RTL was not changed for the review. Two top-level scenes were run
in the simulator on copies of the geometry model, one that asks for a page
after the pass's marker and asks again after every retry, and one that
prints every page response. The message model, the formal proofs, the unit
testbench and synthesis were not run by the review.

The cases worked were a retry answered in the clock a pass is bound and in
the clock it enters BIN, a retry outstanding for a pass that a heap error
aborts and the rebuild that follows, requests of a BOUND pass and of pass
k+2 behind and ahead of the binning pass, the binning pass at its own cap,
WAIT_OLDER, FENCE and ENDING of the binning pass with a request of the next
pass behind it, a reset in mid-request, the two-entry buffer full of
requests of a pass that is not binning, the minimum heap of section 5.9 with
both contexts at their caps, progress of a geometry stage under the rules of
section 2.4, and one answer per clock. A retry grants nothing and changes no
count, so a retry in the clock of a bind or a BIN entry only costs a second
request. An aborted pass keeps its context, and so answers ``PAGE_ABORTED``,
until its marker has arrived. The geometry stage holds back that marker only
while it still needs a page of the pass, and its next request for the page
is then answered ``PAGE_ABORTED``, so the rebuild never waits on a retried
request. Apart from the cases of PP-2, a held request is the binning pass's,
and what releases it (its own beats, its own flush, the older pass's render)
needs no page, so the port keeps moving, and a retried request is granted
once its pass bins. The vertex counts of section 5.9 are unchanged at
2 * VERTEX_CAP + 3 pages for the two contexts. Only one request leaves the
buffer per clock and only one of grant, abort and retry is taken. These
cases did not fail. The cases that failed are listed in the table below.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 28 24

   * - Ref
     - Failing case
     - Severity
     - Fix
     - Coverage
   * - PP-1
     - The RTL and testbench commits of the change leave section 2.4 of the
       interface with a one-bit status and a 41-bit ``page_rsp_t``, section
       5.2 with a request for an unbound pass that waits, and the message
       model without a retry. Every scene then answers with a status code
       that the committed text does not define (the branch's first_light log
       shows 123 retries). The revised text and model were not committed,
       and section 5.10 still gives the sizes, runs and omissions of the
       model before the change.
     - medium
     - The specification and the model land with the RTL, and section 5.10
       lists the runs with the page buffer, one record a page and three
       passes, the two copies without the retry, and what they leave out
       (PP-5).
     - Section 5.10 gives the runs of ``make model`` with the retry, and
       the two copies without it each end in a deadlock.
   * - PP-2
     - The port grants a vertex page to any bound context that is not held
       and is under its cap, whatever its state, while section 5.2 grants
       only in BOUND or BIN and answers RETRY otherwise. In CLEAR the RTL
       grants, as the proposal and section 4.2 of the units chapter intend.
       In ENDING, QUEUED, FINAL, DONE and in the clock after the release,
       before ``ctx_bound`` drops, it grants too. With no context binning
       ``bin_ctx`` is 0, so context 0 then takes the binning cap and not the
       count cap. A geometry stage asks a page for the last pass of
       page_port_bound_cap after its marker and asks again after every
       retry, as section 2.4 allows and asks. It gets two pages in QUEUED
       with 20 pages held at VERTEX_CAP 1, 1,564 retries, and two pages in
       DONE after the release has freed the log. The context goes idle
       holding two pages, and the scene fails on ``HEAP_FREE`` (0x76 read,
       0x78 expected). A request waits at the head while its context frees
       in RELEASE, and a flush whose epoch advance clears the table puts the
       binning pass in CLEAR, where its request is retried or granted by the
       rule for passes that are not binning.
     - medium
     - The port must grant only to a context in BOUND, CLEAR or BIN, or
       binning, and answer RETRY in every other state, including the clock
       between the release and the drop of ``ctx_bound``. Section 5.2 names
       CLEAR, states whether a request in ENDING is granted and whether a
       clear inside a flush is binning, and section 2.4 says that a request
       for a pass whose marker was sent is answered RETRY and need not be
       made again. The heap takes a port-open and a port-wait signal per
       context from the context unit. BOUND, BIN and a clear entered from
       BOUND are open, BIN, WAIT_OLDER, FENCE, PARTIAL, FREEING and a clear
       inside a flush wait, and every other request that cannot be granted
       is retried. An assertion checks that every grant goes to an open
       context.
     - The copy of the geometry model that asks after the marker reproduces
       the lost pages on the design before the fix (simulator, Base, seed
       1), and after it gets only RETRY after the marker (1,567 answers)
       with every page free. A phase of the heap unit test asks for a bound
       context that may not be granted (``make test``).
   * - PP-3
     - After a rebuild write error, section 5.7 still says that a request
       for a queued pass waits, while the RTL and section 5.2 answer it
       RETRY.
     - low
     - Section 5.7 says RETRY.
     - Text only. No test reaches a request for a queued pass after a
       failed rebuild.
   * - PP-4
     - The rule that the geometry stage takes every response, which the
       proposal and the message model assume, is not in section 2.4. The
       response register is single. A geometry stage that takes responses in
       the order of the passes it writes leaves a RETRY of BOUND pass B
       untaken while it waits for a page of the binning pass A, whose
       request is next in the buffer and is never answered. Both passes
       hang.
     - medium
     - Section 2.4 requires every response to be taken, whatever its pass
       and status, without waiting for a beat to be taken or a page to be
       granted, and a retried page that is still needed to be asked for
       again within a bounded time, which the bound of use case 2 needs.
     - Text only. The testbench's geometry model takes every response in
       the clock it is offered, apart from its random ready gaps.
   * - PP-5
     - A retried request is granted after a later request of its pass. With
       VERTEX_CAP 1 and pass B BOUND with two pages, B1 is answered RETRY, B
       enters BIN, B2 waits at the head and is granted, and the new B1
       follows it, while section 2.4 says the pages of a pass are granted in
       the order of its requests. No top-level cover point counts a retry,
       page_port_bound_cap does not check that one occurred, and
       abort_page_wait now reaches ``PAGE_ABORTED`` after 124 retries, with
       its context in CLEAR and no request held (shown by a copy of the
       geometry model that prints every response), not through a held
       request as row M1-2 of section 5.10 says. The model run with three
       passes has no error, its geometry never asks more pages than its pass
       uses, and its liveness check cannot show a retry loop.
     - low
     - Section 2.4 says that a retried request is a new request and that the
       pages of a pass are used in grant order. Cover points count a retry
       of a bound pass at its cap and of an unbound pass, the scene checks
       its retry count, the test of row M1-2 is named again, and section
       5.10 states what the runs leave out.
     - Partly. Section 2.4 and row M1-2 are reworded, section 5.10 lists
       what the runs leave out, and page_port_bound_cap fails with no retry
       (``make test``). No cover point counts a retry, which the known-issues
       list of the README carries.
