.. ============================================================================
.. passes.rst : pass life cycle, overflow, flush and contexts
.. ============================================================================

=================================
5 Passes, overflow and contexts
=================================

The block bins and renders render passes in submission order on two binning
contexts. A context holds one pass from binding to the return of its last
page. While pass k renders, pass k+1 bins in the other context, and pass k+2
waits for a context to become free. The heap is shared by both contexts, and
the back end never allocates from it.

5.1 Pass life cycle
===================

Software submits a descriptor into the 4-entry queue. The oldest unbound pass
is bound to a free context at once, without waiting for its first triangle,
so that the geometry stage can obtain vertex pages for it. A pass is known on
the page port and in every log by its pass identity, the 8-bit submission
number.

A context moves through the states listed in the table below. The code is
the value of ``STATE[3:0]`` in the context's register block.

====  ============  ==========================================================
Code  State         Meaning
====  ============  ==========================================================
0     IDLE          no pass
1     CLEAR         tile-table clear running (section 5.8)
2     BOUND         pass bound, page port open, input not yet at this pass
3     BIN           binning, input taken into the replay buffer
4     ENDING        end-of-pass marker taken, tail flush
5     QUEUED        final render waiting for the back end
6     FINAL         final render running
7     RELEASE       every page of the pass being freed
8     WAIT_OLDER    overflow raised, waiting for the older pass to finish
9     FENCE         fenced at N, pipeline emptied, tail flush running
10    PARTIAL       partial render running, up to the list reader's last read
11    FREEING       list pages and vertex pages below the kept page being
                    freed, epoch advance and replay
12    ABORT_DROP    error, input of the pass dropped up to its marker
13    ABORT_DRAIN   error, transfers of the pass draining
14    REBUILD       waiting for the free-stack rebuild after a heap error
15    DONE          pass finished, waiting to be reported in order
====  ============  ==========================================================

A bound pass enters BIN when it is the oldest pass that has not finished
binning, the other context has left ENDING and its table clear, if one is
due, has completed (section 5.8). The next beat on the input belongs to it.
The input of pass k+1 is therefore taken only after the tail flush of pass
k's marker has been acknowledged, and section 3.6 gives the cost of that gap.
Passes are rendered strictly in submission order, and every render is a
memory barrier. A render starts by the start rule of the memory system order
section of the render chapter (section 6.8), which waits for the render
before it to complete but not for its render-target write responses. A pass
is done when its final render has been stored, every write response of its
stores has returned (its store records have left, section 6.8 of the render
chapter) and all its pages are back on the free stack. The stores of the
render that follows it, of the other context, are not awaited.

5.2 Page port and binding
=========================

The page port has a request channel that carries the pass identity and a
response channel that carries a status and a page address. The response
fields are listed in the table below.

========  ===================================================
Field     Meaning
========  ===================================================
status    OK (0), ABORTED (1) or RETRY (2)
page      page address, valid with OK only
========  ===================================================

Requests are answered in request order, and the oldest request is answered
as follows:

- a request for a pass whose context is aborting is answered ABORTED at once,
  with no page;
- a request for a pass in BOUND, BIN or a table clear before binning (CLEAR
  entered from BOUND) is granted from the free stack when the heap is ready,
  the stack is not empty and the vertex cap allows it, and the page is
  written to that context's vertex-page log;
- any other request for a pass in BIN, WAIT_OLDER, FENCE, PARTIAL or
  FREEING, or in a table clear within its flush, waits;
- any other request is answered RETRY at once, with no page.

A request therefore waits only for the binning pass, until its marker is
taken, and after that only while its context is fenced or waits for the older
pass. A request for a pass that is not bound, is BOUND or CLEAR and at its
limit, or whose marker has been taken (ENDING and later) is answered RETRY,
after that wait where there is one, and so is a request in the clock between
a context's return to IDLE and the end of its binding.

A waiting request holds every request behind it. A request of the binning
pass is released by that pass's own beats, its own flush or the render of
the older pass, and none of these needs the page port. The limit of a BOUND
pass and the binding of a pass that is not yet bound can only move after the
binning pass has moved on, so such a request is answered RETRY and never
stands in front of a request of the binning pass. The geometry stage asks
again for a retried page later and keeps presenting the beats, taking the
responses and making the requests of the older pass meanwhile (section 2.4
of the interface specification).

The vertex cap counts a context's vertex pages from its anchor page, and the
limits are listed in the table below. A request is granted only if the
context stays within its limit after the grant.

=============================================  ====================  ==============
Replay buffer of the context                   Anchor page           Pages beyond
                                                                     the anchor
=============================================  ====================  ==============
holds a triangle                               page of the oldest    VERTEX_CAP
                                               triangle (N)
holds none, a triangle of the pass committed   page of the last      VERTEX_CAP + 1
                                               committed triangle
holds none, no triangle of the pass committed  none, every page      VERTEX_CAP + 1
                                               counts
=============================================  ====================  ==============

With the replay buffer empty the next triangle N has no record yet, and one
of the pages beyond the anchor is the page that will hold it. A BOUND pass
therefore holds at most VERTEX_CAP + 1 vertex pages, and a RETRY grants no
page, so this bound and the minimum heap of section 5.9 do not depend on how
often the geometry stage asks. For the binning pass the cap never stops a
geometry stage that has presented every record it wrote, and a BOUND pass at
its limit is answered RETRY until it is binning.

After an ABORTED response the geometry stage writes no more vertex data for
that pass and presents its end-of-pass marker next. Without the ABORTED
status the geometry stage waits on the port forever, its marker is never sent,
and the aborted pass can never return its pages (finding M1-2).

5.3 Overflow and watermarks
===========================

The binning context overflows when the free count is below the low watermark,
or when a list-page allocation finds the stack empty. A grant on the page port
can also take the free count below the low watermark, and the binning context
then overflows although its own input did not ask for a page. Input stops at
once.

The sequencer sets ``low_mark_off`` when the frees of a flush complete. It
clears it when the first triangle after the flush commits (a sequence number
at or above N), whether or not the replay buffer held a triangle at the
fence, and when the context leaves BIN for ENDING or ABORT_DROP. While
``low_mark_off`` is set the low watermark does not trigger, and an empty stack
aborts the pass with the heap-too-small error instead of fencing again.

The other watermark rules are as follows:

- RESUME_WATERMARK must be at least LOW_WATERMARK;
- the low watermark does not trigger while the end-of-pass marker is the
  oldest entry of the replay buffer, because the marker needs no page and its
  final render frees the whole pass;
- the resume watermark is consulted only after waiting for an older pass.

When the context overflows and an older pass is still queued, rendering,
releasing or aborting, the context waits for that pass to return its pages.
If the free count has then reached the resume watermark, binning continues
with no fence. Otherwise, or when no older pass was pending, the context
fences.

5.4 Fence
=========

N is the fence point. When the replay buffer holds a triangle, N is the
sequence number of its oldest entry, and the vertex pages from the page that
holds N's record onward are kept. When the replay buffer is empty, no
triangle is uncommitted and N has no record, so N is the last committed
sequence number plus one. The vertex pages from the page that holds the last
committed triangle's record onward are then kept, and all of them if no
triangle of the pass has committed. The heap does not know where the next
record will be written, and it can be in the last committed triangle's page
(finding M1-1b). The fence never waits for a triangle to arrive, because input
has stopped (finding M1-1). Sequence numbers only increase, so the filter
"below N" stays exact when they have gaps.

The steps of a fence are as follows.

1. The pipeline behind setup is emptied without writing. Beats from N on,
   end-of-pass markers included, stay in the replay buffer.
2. The tail cache is flushed, including any entries of N, in the order of
   section 5.5.
3. The partial render visits every tile whose first sequence number is below
   N, each as soon as its own list is in memory and in the order of section
   5.5, and the fence filter drops entries at or above N.
4. Every rendered tile stores full samples of every attachment and sets its
   stored bit.
5. When the list reader has read the last chunk and the last vertex record
   of the partial render, PARTIAL ends and the context's list pages, and its
   vertex pages below the kept page, are freed. The rest of the partial
   render continues in the back end. The render reports this point when the
   scan has ended, every tile it found has drained from the ordering buffer,
   and the list reader has no read outstanding. A drained tile has passed its
   ``tile_end``, so its whole list has been decoded. No read outstanding alone
   is not enough, because a list reader held by back-pressure can still have
   entries to decode.
6. When the frees are complete, the epoch advances (section 5.8),
   ``low_mark_off`` is set, the replay buffer is replayed from N and input
   resumes. The vertex cap then counts from N's page.

The list writer never starts the marker's flush in the clock of a fence, and
a marker flush under way when the fence reaches the list writer ends with no
``eop_done``. A marker flush can still end in the two clocks between the
fence decision and the fence pulse. The marker has then committed and left
the replay buffer, so the context does not fence. It queues the pass for its
final render as at ``eop_done`` in ENDING, and a replay pulse clears the fence
in setup when the fence pulse was already sent.

When the last committed sequence number is 2^24 - 1 and no triangle waits in
the replay buffer, an overflow takes no fence, because only the marker can
follow and N would wrap to 0 in the 24-bit width. A fence raised before that
triangle committed is dropped in the clock N would be taken, and a replay pulse
clears it in setup and sends the marker again if its flush was cut. The
context returns to BIN, or to ENDING when the marker is in.

A fence is entered in the fence log (``FENCE_LOG``) in the clock N is taken,
after that window has passed, and ``FLUSHES`` counts a partial render when
its first tile starts. The count is made when the sequencer hands that
tile's load job to the load and store unit, a few clocks ahead of the tile's
first clear write or reload read. A fence cancelled by the marker's flush or
dropped at the last sequence number therefore makes no log entry and no
count. The fence of a partial render with no tile below N is logged, and the
render is not counted. Nor is a partial render that an error aborts before
its first tile starts. A fence that an error aborts after N is taken keeps
its log entry.

The partial render needs no page, so it never waits on the heap. Entries of a
triangle that were partly written at the fence are dropped by the filter and
binned again from the replay buffer. The frees wait for the list reader
because the free stack returns the last freed page first, and a page still
to be read could otherwise be granted to the geometry stage at once.

5.5 Flush start
===============

At the fence the partial render starts one tile ahead of the table scan. The
steps are as follows.

1. When N is taken, the sequencer reads the last eligible evicted tile of the
   list writer and its resident flag (section 3.4). The pipeline is empty
   from then on, so neither changes. When the tile is valid, it is chosen at
   once as the standby tile, and no lookup is made. The tail flush is then
   asked for in the same clock with ``first_wait``, and also with
   ``first_line`` when the flag is set, so that the line that holds the tile
   again is written first. Otherwise the list writer shows the oldest tile of
   the epoch (section 3.4), and the sequencer takes it when its first
   sequence number is below N, by asking for the tail flush in the clock it
   is shown with ``first_line`` and ``first_wait``. Its list is then the
   oldest list of the epoch, and no other tile can be eligible when it is
   passed. Every request that names a chosen tile carries ``first_wait``,
   and the wait covers the chunk beats still queued at the request.
2. The tile index of the standby tile is split into x and y from the clock N
   is taken, and that of the oldest tile as soon as the lookup shows it. The
   split starts at the top bit of the y coordinate, because the index bits
   above it hold less than the tile count of a row, and produces two quotient
   bits per clock, so x and y are known 7 clocks after the split starts.
3. When the lookup's tile is passed, no tile has an entry below N, no tile
   is started ahead, and the render begins with the scan.
4. On a later flush of the pass the sequencer reads the stored-bitmap word of
   each candidate on its own, as soon as the candidate is known and the
   previous render has completed, because only then have its stored-bit
   writes their responses. The first flush of a pass reads no word, because no
   tile of the pass has been stored.
5. The partial render starts with the chosen tile once its x and y and its
   stored bit are known and the start rule of section 6.8 of the render
   chapter holds. The tile is given a slot at once and its load job follows.
   A tile whose stored bit is set is reloaded, and its load job waits in the
   load and store unit for the store record of the same tile, if the
   previous partial render stored it and its write responses are still
   outstanding. A tile whose stored bit is clear is cleared or loaded with
   the pass's load action, as any untouched tile.
6. The list writer writes the chosen tile's line back before every other
   line and after every eviction made before the tail flush (section 3.4),
   so an earlier eviction of the same tile never lands after it. A chosen
   tile that no line holds has no line to write.
7. The list reader reads the chosen tile's table entry and list once the
   tile's own flush writes, and every ``LIST_WRITE`` write issued before
   them, have their responses (``first_ready``). The chosen line is issued
   only after every chunk beat made before the request has left the list
   writer's chunk queue, also a beat held there behind other tiles' beats
   while W is stalled, so these writes include every chunk write of the
   tile. A chosen tile with no line has no flush writes, and its list is
   read once every write made before the tail flush, chunk beats included,
   has its response. Because every list-writer write uses one ID, one
   response count covers the earlier evictions and chunk writes of the tile
   (finding M1-3).
8. The scan of the other tiles starts once the list reader has taken the
   chosen tile's command, and it skips the chosen tile (section 4.3). It
   visits each tile when the tile is ready, as described below.

The render sends the list reader two scan commands. The first has
``first_valid`` set and names the chosen tile with its x and y, and the list
reader reads only that entry. The second has ``skip_valid`` set and scans the
table, and it is sent in the clock after the first is taken. The choice is
held until the tile starts or ``tail_flush_done``, whichever comes first, and
``tail_flush_done`` wins when both fall in one clock. A tile that has not started by ``tail_flush_done`` still had its line
flushed first, and the render then starts with one plain scan at the render
barrier, which visits the tile once.

Tile order and readiness
------------------------

After the chosen tile, a partial render visits its tiles in increasing tile
index. The tail flush writes the store lines back in the same order, so the
first tiles of the scan are rendered while later lines are still being
written. A tile is ready, and its table entry may be read, at the points
listed in the table below. The scan reads no entry before its tile is ready,
and it waits at the first tile that is not.

=====================================  ===================================================
Tile                                   Ready when
=====================================  ===================================================
chosen tile                            ``first_ready`` (step 7 above)
store tile, index below the flush      the flush progress has passed it, so its table
progress of the list writer            entry and partial beat, and every list-writer
                                       write issued before them, have their responses
any other tile                         ``tail_flush_done``
=====================================  ===================================================

A render started ahead can read the last list of its scan before
``tail_flush_done``, when every tile it visits is a store tile passed by the
flush progress. The context keeps that point and leaves PARTIAL in the clock
after it enters it, and it still frees nothing before the tail flush has
ended.

A tile above the store is ready only at ``tail_flush_done``, because its
state is either in a cache line, which the walk writes after every store
line, or in table writes queued before the flush. A store tile's list is
never in the table before the walk, because a store tile is never evicted
and the epoch advances after every flush (section 3.4). Every list-writer
write uses one ID, so one index tells which store lines are in memory.

The list writer also reports, for each group of 64 store lines that the walk
passes, which of its lines hold a list that starts below N. A line starts
below N exactly when its first sequence number is at or below that of the
last committed primitive, because N is above every committed primitive and
the first entry of any other line belongs to a primitive that has not
committed. A store tile whose bit is clear has no entry below N, so the scan
passes it without a table read. In one clock the scan moves to the next
tile whose bit is set, but never past the end of the group or of the tile
row, so the tile's x and y stay counts that only step forward. Such a tile's
entry is read from the table, and the fence filter applies to its entries
as for any other tile.

Flush progress
--------------

The list writer reports the flush progress on the two ports listed in the
table below. Both are outputs of the list writer with no ready signal, and
the list reader takes a group in every clock. The types are in
``tpz_bin_pkg``.

===================  ====================  ======================================================
Port                 Type                  Meaning
===================  ====================  ======================================================
``flush_group``      ``lw_flush_group_t``  valid for one clock per group of 64 store lines when the
                                           walk of a fence's tail flush enters it, before any
                                           write of its lines other than the chosen line, in
                                           increasing group order from group 0. ``filled[i]``
                                           is set when line ``64 * group + i`` is filled,
                                           written back by this flush or as the chosen line,
                                           and its list starts below N. A set bit for any
                                           other line costs only a table read
``flush_progress``   ``lw_flush_prog_t``   ``lines``: every store line below it has its table
                                           entry and partial beat, and every list-writer write
                                           issued before them, acknowledged. Zero from the
                                           clock after the tail-flush request, then never
                                           decreasing until the next request
===================  ====================  ======================================================

Each type carries the context of the flush in ``ctx``. The progress may
advance in steps, but must pass a filled line that the walk writes within
two clocks of the response to its last write. The list writer passes it in
the clock after that response, and passes the empty lines above the last
filled one two clocks after the last such response. A chosen line in the
store is written ahead of the walk, and its response moves the progress
past no line, because lower lines may not have been written yet. The
progress passes it together with the next line above it that the walk
writes, or with the empty lines above the last one. Its first group arrives
at least two clocks after the request. A marker's flush reports neither,
because the final render reads every entry. An abort does not stop either
report, because the walk always completes (section 3.4).

The chosen line and the walk, and with them the progress, start only after
every chunk beat made before the tail flush has been issued. The append loop
is empty during a tail flush, so no chunk beat is made later, and every
chunk write of a tile then precedes its table write on the one write ID. A
tile passed by the progress therefore has every chunk byte in memory, and
its chunk reads cannot overtake a chunk write.

The list reader keeps the filled masks of the latest fence flush in a
register file of 128 words of 64 bits, which covers a store of 8,192 lines.
It clears its count of received groups in the clock of the tail-flush
request (``tail_flush``), counts the groups received after it, and uses a
group's mask only when that group has been received for the context of the
scan. A second fence of the same pass therefore never uses a mask of the
first, even when its own group 0 arrives after its first tile is ready.

Without the flush progress
--------------------------

A list writer that does not drive these ports holds ``flush_progress.lines``
at zero and sends no group. The scan then treats every tile as ready only at
``tail_flush_done`` and reads every entry, which is the slower order of
earlier releases. A list writer whose store is smaller than 8,192 lines sends
only its own groups, and tiles above its store wait for ``tail_flush_done``
like any tile above the store. No mode needs to be set.

Stored bitmap
-------------

Every partial render writes every word of the stored bitmap, in increasing
word order as the scan passes each word. The first partial render of a pass
reads no word and writes each word with the stored bits of the tiles it
renders. A later partial render reads each word and writes it back with the
bits of its own tiles added. The word of a tile started ahead is written in
the same way, with that tile's bit merged in, because the scan does not
present the tile. The render barrier then keeps the next render of either
context from reading a word before these writes have their responses
(section 6.8). The final render reads the bitmap when the pass has flushed
and writes none.

The requirement asks that the first partial-render tile starts within 300
cycles of the fence. This specification reads "starts" as the issue of the
tile's first clear write into its slot, or of its first reload read. This
reading is an interpretation of the requirement. The flush-start measurement
reports that cycle, and also the cycle in which the tile's first primitive
reaches the rasterizer, both counted from the fence pulse, which follows the
context's entry into FENCE by one clock.

The design budget for a 200-cycle memory latency, a 128-bit heap port and a
pass of T filled lines in the list writer is given in the table below, in
cycles after the fence pulse.

=====================================================  =======  =======
Step                                                   Start    End
=====================================================  =======  =======
pipeline emptied, N taken                              0        3
standby tile chosen with no lookup                     3        3
standby tile split into x and y                        3        10
bitmap word of the standby tile (a later flush)        4        210
lookup shows the oldest tile                           3        6
lookup with no eligible tile                           3        7
oldest tile split into x and y                         6        13
first tile granted a slot, first clear write issued    13       23
bitmap word of the oldest tile (a later flush)         7        211
first reload read issued (stored bit set)              211      224
standby tile granted a slot, first clear write issued  10       25
chosen line's table entry and partial beat, 3 beats    8        11
their write responses                                  11       211
first tile's table entry read                          212      412
first tile's first chunk read                          413      613
first vertex record read                               614      814
first primitive at the rasterizer                               about 850
rest of the tail, 3T beats                             11       11 + 3T
``tail_flush_done``                                             about 211 + 3T
first filled store line after the chosen one, 3 beats  12       15
its write responses, flush progress passes it          15       217
its table entry read                                   218      418
second tile granted a slot, first clear write issued   418      430
=====================================================  =======  =======

The k-th filled store line after the chosen one is passed by the flush
progress one write round trip after the walk has issued its writes. The walk
takes three write beats per filled line, one clock per line of a group that
holds a filled line and one clock per empty group (section 3.4), so with
dense lines the k-th line is passed at about cycle 217 + 3k, and with one
filled line per group at about 217 + 65k. Its table read is issued then if
one of the 32 table reads is free, and its start then waits only for a free
slot. In both cases the tile waits for the walk up to its own line and not
for the whole tail flush. Without the flush progress the second tile's table
read is issued at ``tail_flush_done``, and its first clear write comes at
about 425 + 3T with dense lines.

The measured figures are given in the table below, in cycles after the
fence pulse. They were measured by ``make rates``, which runs each scene with
the flush monitor bound into the core, in both builds, on the list writer's
tail store. The first access is the first clear write or reload read of the
first partial-render tile. In the scenes within the tail store every first
tile was a resident line. flush_start_evicted and flush_start_store_at_fence
bin a frame of 80 by 115 tiles (9,200 tiles, with the store in rows 0 to
102) and start with triangles above the store only, so
the oldest line has been evicted at the fence. Their first tile was the
standby tile, chosen at the fence with no lookup. In flush_start_store_at_fence the fence falls
inside one triangle over every store tile, so every filled store line starts
at N. On the RTL before the resident flag, the same scene at its earlier
size of 5,120 tiles walked the lines and started its first tile 8,217 cycles
after the fence.

Two scenes bin a frame of 64 by 142 tiles, whose store lines are rows 0 to 127.
In flush_start_standby_resident one triangle over the whole frame evicts
the older cache lines, records the last of them as the standby tile, takes
it back into the tail cache and is fenced, so every filled store line starts
at N. Its first tile was the standby tile, chosen at the fence and written
first from its line. In flush_start_oldest_evicted the first triangle
evicts its own lines before it commits, so no tile is recorded, and the
fence falls inside a triangle over half of the store. Its first tile was the
oldest tile of the epoch, shown by the lookup with no line holding it. On
the RTL before the oldest-tile register, the two scenes, then in a frame of
64 by 78 tiles, started their first tile 8,213 and 2,106 cycles after the
fence (Base). The four scenes were enlarged when the store grew to 8,192
tiles, and their rows of the table below were measured on the enlarged
scenes with ``dv/rates/run.sh --flush``. Each took its first tile by the
path named above, and its image and render-target bytes matched the model.

In flush_start_oldest_above the first triangle of the pass falls in store
tile 100 of a frame of 16 by 8 tiles and one triangle follows in each other
tile, so the chosen line, a resident oldest line, lies above every other
filled store line. Its first tile was that tile, and the first partial
render visited all 128 tiles.

==============================  =======  ======  ============  ============
Scene                           Flushes  Load    Base          Wide
==============================  =======  ======  ============  ============
flush_start                     1        clear   29            29
overflow_heap_half              1, 2     both    33, 230       33, 230
flush_start_bottom_row          1        clear   29            29
overflow_wide_triangle          1, 2     clear   33, 231       33, 230
flush_start_standby_reload      1, 3     clear   33, 224       33, 223
flush_start_standby_reload      5        reload  223           222
flush_start_standby_reload      4        reload  busy          223
flush_first_tile                1        clear   32            33
flush_start_drain               1        clear   29            29
flush_start_evicted             1, 2     clear   26, 223       26, 223
flush_start_store_at_fence      1        clear   18            18
flush_start_standby_resident    1        clear   18            18
flush_start_oldest_evicted      1        clear   21            21
flush_start_oldest_above        1        clear   29            29
==============================  =======  ======  ============  ============

Every flush above found the back end idle at the fence. Flush 3 of
flush_start_bottom_row and flush 2 of flush_start_standby_reload had no tile
with entries below N, so no tile started. Flushes that found the back end
busy are outside the target's condition and are listed in the table below,
with the cycle at which the previous render completed. The last column gives
the range of first accesses of the same flushes on the RTL before the store
records, in which a render waited for every render-target write response.
The fences of the two runs fall at different points of the previous render,
so the ranges compare scenes and not single flushes.

==========================  =======  =====  ===============  =============  =============
Scene                       Flushes  Build  Render complete  First access   Before
==========================  =======  =====  ===============  =============  =============
flush_first_tile            2 to 6   Base   0 to 326         523 to 858     522 to 1,340
flush_first_tile            2 to 6   Wide   0 to 93          456 to 661     480 to 624
flush_start_drain           2 to 5   Base   67 to 403        283 to 645     399 to 1,197
flush_start_drain           2 to 5   Wide   0 to 75          230 to 292     230 to 292
flush_start                 2 to 6   Base   0 to 391         226 to 607     226 to 993
flush_start                 2 to 6   Wide   0                226 to 230     226 to 246
flush_start_bottom_row      2, 4     Base   0, 2             226, 222       226, 222
flush_start_bottom_row      2, 4     Wide   0, 10            226, 226       226, 225
flush_start_standby_reload  4        Base   48               283            501
==========================  =======  =====  ===============  =============  =============

A first tile now starts about 215 cycles after the previous render has
completed, which is the read of its stored-bit word (step 4 above), and a
reload may wait a little longer for the store record of its own tile. It no
longer waits for the write responses of other tiles. The gain is largest
where those responses came late, as in flush_first_tile, whose memory runs at
a 400-cycle latency with up to 200 cycles added at random and returns the
write responses of one ID in order. The later fences of flush_start and
flush_start_drain come soon after the frees of the previous flush, which
start at the list reader's last read, so the previous render often has not
completed at the fence, and its completion then sets the first access.

No step of the budget depends on the number of tiles or on which lines have
been evicted. The budget gives the first clear write by cycle 25 on a first
flush and the first reload read by cycle 224, in a pass within the tail
store or above it, with the back end idle at the fence as the target
requires. The idle flushes measured above run up to 8 cycles past the
budget on a first flush and up to 7 on a later flush.

5.6 End of pass
===============

The end-of-pass marker enters the replay buffer like a triangle. The context
enters ENDING in the second clock after setup takes the marker, and the list
writer flushes its tail cache when the marker reaches it. When every write
response is back, the marker leaves the replay buffer and
the final render is queued. The final render visits every tile of the frame,
with the loads and stores of the load and store selection table. When its
stores are acknowledged, every list page and every vertex page of the pass is
freed, and the context returns to IDLE.

The pipeline behind setup keeps running while a context waits for the older
pass in WAIT_OLDER. Setup takes no input, but the triangles already taken are
walked and committed, so the marker can reach the list writer during the wait.
A waiting context whose oldest replay entry becomes the marker enters ENDING
and stops waiting, because the marker needs no page. An ``eop_done`` that
arrives in WAIT_OLDER queues the pass for its final render as in ENDING.
Setup reports a taken marker one clock late, and a wait that ends in that
clock counts the marker as taken and resumes in ENDING. A context in BIN has
therefore never taken its marker, and ``eop_done`` never arrives in BIN.

5.7 Errors and abort
====================

An SLVERR or DECERR aborts the pass that owns the transfer. A render-target
store burst is owned by the context of its store job, which can differ from
the context now rendering, because a render starts before the write
responses of the render before it. The aborted
context does the following:

- drops the replay buffer and its tail cache, and waits for list writes
  already issued;
- abandons its render, waiting for stores already issued;
- answers ABORTED on the page port for its pass;
- drops input of its pass up to and including the end-of-pass marker;
- frees every page of its pass, only after the marker has arrived and every
  transfer has completed.

A context aborted in ENDING fences at once, because a triangle ahead of its
marker can be waiting for a page that an aborted pass is never granted, and a
marker flush already under way completes with no ``eop_done`` before the
pages are freed (section 3.4).

The other context continues. A HEAP-class error aborts every context that
holds a pass, including a BOUND pass, and stops allocation and freeing. The
heap-too-small error is the exception: it is reported in the HEAP class but
aborts only its own pass, which frees its pages as any aborted pass does,
because the heap is sound and is not rebuilt. The manager rebuilds the free
stack with the page count of the last initialization once every aborted
context has its marker and no transfer outstanding, and that returns every
page. A rebuild before the markers lets the geometry stage write vertex
records into pages that are free again (finding M1-6). The markers arrive
because the geometry stage keeps presenting written beats while a page
request is held (section 2.4). A queued pass can still be bound to an idle
context while the rebuild waits (``STATE[16]``, ``STATUS[6:5]`` and the
queue count change), but the context stays IDLE, takes no page and no beat,
and starts the pass after the rebuild.

The outcome of a HEAP-class error for a context depends on the state the
context is in when the error arrives, as listed in the table below. Input of
the pass is dropped only while its marker has not yet been taken. Every
context that holds a pass, DONE included, reports its pass aborted.

=================================  ==========================================
State at the error                 Outcome
=================================  ==========================================
IDLE                               a queued pass can be bound, but the
                                   context stays IDLE, takes no page and no
                                   beat, and starts the pass after the
                                   rebuild
CLEAR, BOUND, BIN, ENDING,         input is dropped up to the marker and list
WAIT_OLDER                         writes already issued complete, then
                                   REBUILD
FENCE                              as for BIN once the lookup of section 5.5
                                   has ended, and a render started with the
                                   tile ahead is ended first (below)
PARTIAL, QUEUED, FINAL             the render is abandoned after the stores
                                   already issued, input is dropped up to the
                                   marker, then REBUILD
FREEING, RELEASE                   the free under way is abandoned, input is
                                   dropped up to the marker, then REBUILD
ABORT_DROP, ABORT_DRAIN            the abort continues, then REBUILD
DONE                               every page is already back, and the pass
                                   is reported in order without waiting for
                                   the rebuild
=================================  ==========================================

An abort of any error class in FENCE drops a choice that has not started,
in the clock the abort is known. A render started with the tile ahead in
FENCE is ended as follows. When its
first scan command has not been sent, the command is withdrawn, and the
tile's slot is freed after its load job with no hand-off to the list reader.
When the command has been sent, the tile passes through the back end with no
load and no store, as the tiles of an aborted partial render do. The second
command follows it as usual. A scan of an aborted render issues no table
read once it waits at a tile that is not ready (section 5.5), so it ends with
the reads already in flight, and the tiles that they find pass through in
the same way. The render then completes when the scan has ended, every slot
is free and every stored-bit write has its response, so the slots, the list
reader and the ordering buffer are empty before the context releases its
pages. A scan that never waits, because every tile was ready, runs to the
end of the table as in PARTIAL.

A free that the manager has taken is never completed after a HEAP-class
error, because freeing stops. The rebuild returns the pages that the free had
not yet returned, and the request counts as ended when the heap is ready
again. A free request that the manager has not taken is withdrawn and never
runs. It also counts as ended when the heap is ready again, and the next
request is granted only after that. The rebuild empties the list and vertex
page logs of both contexts and sets every page count to zero.

When a write of the rebuild gets an error, the heap is faulted
(``STATUS[4]``), the error is captured, and the aborted passes stay in
REBUILD with allocation stopped. A page request for one of them is
answered ABORTED, and a request for a queued pass is answered RETRY. Software recovers by
initializing the heap with ``CTRL[0]``, which is allowed while ``STATUS[4]``
is set whatever the queue and the contexts hold. When the heap is ready the
aborted passes are reported done and aborted in submission order, their
contexts return to IDLE, and binding resumes.

5.8 Epochs, reset and the tile table
====================================

An entry whose epoch differs from the context's current epoch is an empty
list, and epoch zero is never a current epoch. A context's epoch advances,
with an ``epoch_change`` pulse, when a pass enters BIN and when the frees of
every flush are complete. The advance is made at BIN and not at binding,
because ``epoch_change`` clears the eviction filter and the tail cache,
which belong to the binning context and must not be cleared while the other
context bins.

The sequencer keeps, per context, the number of table entries cleared since
the reset or the last change of the table base (the clean count, zero after
either). Before a pass enters BIN, entries from the clean count up to the
pass's tile count are cleared to zero with ``BITMAP``-class writes. The clean
count becomes the tile count when every clear write has its response, and
only if each response is OKAY. A pass with no more tiles than the clean count
clears nothing. The pass takes no input until every clear write of its
context has an OKAY response, so no eviction of the pass can overtake a
clear write. A clear write that gets an error aborts the pass and sets the
clean count to zero, and the whole table is cleared before the next pass of
the context. A clear is never cut short. A pass that an error of any class
aborts during CLEAR stays in CLEAR until the last response is back, and the
clean count then follows the rules above.

When an advance is due at epoch 0xFFFFFFFF, the sequencer first clears
entries 0 up to the larger of the clean count and the tile count, and the
epoch becomes one. Software writes ``EPOCH`` only while the context is
unbound. A written value at or below the current epoch sets the clean count
to zero, so the table is cleared before the next pass. A larger value needs
no clear, because since the last clear no entry has been written with an
epoch above the current one. A written zero is never used, because the epoch
advances when the pass enters BIN.

Without these clears, a reset with memory kept restarts the epoch at a value
that stale entries still carry, and the final render follows freed chunks.
These rules are not in the message model.

5.9 Minimum heap
================

The minimum heap is given by the formula below, in 4 KB pages.

.. code-block:: text

   HEAP_MIN = ceil(T_MAX / 64) + 2 * VERTEX_CAP + 3

T_MAX is the number of tiles that one primitive can touch (the tiles of the
scissor rectangle), and a page holds 64 list chunks. After a fence the
binning context holds at most VERTEX_CAP + 2 vertex pages (the last committed
triangle's page and VERTEX_CAP + 1 pages beyond it, one of them N's), and the
other context, which can only hold a BOUND pass (or one in its table clear)
at that point, holds at most VERTEX_CAP + 1. The first primitive after the flush then finds
ceil(T_MAX / 64) pages on the stack. The watermarks are not part of the
minimum, because ``low_mark_off`` holds them off for the first primitive
after a flush. A heap below HEAP_MIN can abort a pass with the heap-too-small
error, and that pass still returns every page.

5.10 Protocol model results
===========================

Two Murphi models were checked with rumur, and `make model` builds and runs
both, together with the modified copies described below. The figures in this
section were measured by the runs that `make model` performs, on an 8-thread
host shared with other jobs, so the times are upper bounds, except where a
run below says otherwise. The models explore every interleaving at the sizes
given, and nothing is claimed outside those sizes.

Message model
-------------

The message model (tpz_overflow.m) contains two binning contexts, the heap
manager (free stack, list and vertex page logs, watermarks, the page port
with its two-entry request buffer, pass identity, the OK, ABORTED and RETRY
answers, and the vertex cap), the list writer (tail cache entries, evictions
and write responses, list-page allocation), the back end (partial and final
renders in submission order, render barrier, store responses), the geometry
source, and errors on a pass's transfers and on heap bookkeeping. The
geometry source writes vertex records in pass order, ahead into later passes,
and presents beats in order. In the runs that ask ahead it may ask for any
page its passes will need, up to one pass (two in the three-pass run) beyond
the oldest, in any order across passes, with up to two requests in the
buffer and one response in flight. It takes every response, asks again after
RETRY, and uses a pass's pages in grant order. Every message handler names
the states in which it is expected, and any other state is an error. The
sizes are listed in the table below.

=====================================  ===============================
Size                                   Value
=====================================  ===============================
contexts                               2
passes per run                         2, 3 in the three-pass run
triangles per pass                     3, 2 in the three-pass run
tiles                                  2, 1 with one record a page
pages                                  6, 5, and 4 with cap 0
vertex records per page                2, 1 with one record a page
list entries per page                  2
replay buffer entries                  2
page request buffer entries            2
vertex cap                             1, and 0 with 4 pages
low and resume watermarks              1, 2
errors per run                         1, 0 in the three-pass run
=====================================  ===============================

The properties checked are the following:

- every page is held exactly once across the free stack and the four logs,
  and the free count matches, including after an abort and a rebuild;
- the geometry stage writes a record only into a page held by its own pass,
  and that page is the one the port granted for that record's place in the
  pass's grant order;
- a render reads vertex records only from held pages;
- every primitive-tile pair is rendered at most once, and exactly once by the
  end of its final render, across any number of flushes;
- a partial render never waits on the heap, which holds by construction
  because no guard of the partial render or the tail flush reads the heap,
  and a partial render with the free stack empty is a cover point;
- no pass aborts as too small when the heap is at least HEAP_MIN, which is 6
  at cap 1 and 4 at cap 0;
- no deadlock, and from every state the run of passes can finish (liveness);
- cover points: a fence with an empty replay buffer, a fence mid-triangle, a
  fence with the marker in the replay buffer, an overflow that waits for the
  older render, a second flush in one pass, the geometry stage writing the
  next pass while one bins, an ABORTED response, a RETRY response, a request
  of the binning pass behind a request of a later pass, a partial render with
  the free stack empty and a pending rebuild.

The results are listed in the table below. The 5- and 6-page runs keep one
request outstanding in pass order, as the model did before the port buffer
was added, because asking ahead took them past five minutes. The figures come
from one run of `make model` at a host load of 14 to 26, which took 12 min
51 s in all and failed only the copy of finding M1-4 (see below).

============================================  ===========  ========  ==================================
Run                                           States       Time      Result
============================================  ===========  ========  ==================================
6 pages, cap 1, one request outstanding       1,746,674    143 s     no error, two covers not hit
5 pages, cap 1, one request outstanding       1,884,885    80 s      no error, one cover not hit
4 pages, cap 0, asking ahead                  482,584      14 s      no error, one cover not hit
one record a page, 1 tile, 6 pages, cap 1,    342,763      49 s      no error, one cover not hit
asking ahead
three passes, 4 pages, cap 0, asking ahead,   59,936       4 s       no error, four covers not hit
no errors
============================================  ===========  ========  ==================================

An earlier 6-page run of the same size took 510 s at a load of 60 to 100,
over the five-minute limit of `make model`, so the 5- and 6-page runs can
fail on a heavily loaded host. Every cover is hit in one of the runs. With three
triangles per pass and two records a page a cap of 1 never binds, so the cap
and HEAP_MIN (4 pages at cap 0) are checked in the 4-page run, and a cap of 1
binds in the one-record run.

The model leaves out the following: sequence-number gaps, the stored bitmap
and load and store selection, the contents of the tile table and victim
buffer (a tile's entries are tracked as unwritten, in flight or in memory),
the free-stack cache and its spills, the table clear (CLEAR), more than one
error per run, errors during a rebuild, reset, asking ahead at 5 and 6
pages, errors with three passes (so a retried request for pass k+2 around a
heap error and its rebuild is not checked), and a request after a pass's
marker, because the geometry source never asks for more pages than its pass
needs. Liveness is checked as reachability of the end from every state, so
a geometry stage that only ever retries is not shown to make progress.

Pipeline model
--------------

The pipeline model (tpz_order_pipe.m) steps the ordering buffer one clock at
a time. Quads enter through the early depth pipeline, take a tag, return
results in any order, retire one per clock through the per-position order
table, and pass through the late depth and blend write pipelines. Every stage
reads the state registered at the start of the clock, and a read in the clock
of a write to the same entry returns the old value. A quad retires when its
result is in and no older quad at its position is waiting or has a depth or
blend write in a pipeline, and the early depth pipeline holds as a whole when
its last row finds no free tag.

Early depth is a read-modify-write pipeline with a forward, as in the RTL
(Render Path, section 6.4). Quads at one position follow each other in
consecutive clocks. A row reads the depth row when it is in the read stage,
and at the compare it takes the newest row ahead of it at its position, from
the stages after the compare first and then from the row written in the
previous clock, or else the row it read. The model records the quad that
wrote each depth row and requires the compare to see the newest older quad at
its position. The pipeline depths assumed are listed in the table below. The
early depth pipeline is shorter than the RTL's five stages, with a forward
window of two rows in place of four, because the full depth took the run past
five minutes. The window is always the rows between a read and its compare,
so the rule that is checked is the same.

========================  ==================  ===============
Pipeline                  Read                Write
========================  ==================  ===============
early depth, 3 stages     stage 0, forwarded  stage 2
                          at the compare in
                          stage 1
late depth, 2 stages      clock of retire     stage 1
blend, 3 stages           clock of retire     stage 2
========================  ==================  ===============

The retire rule holds for any depth because it waits for the write itself,
and the RTL must count a write as pending up to and including its write
clock.

The sizes are 2 positions, 3 tags, 6 quads and 2 slots of 3 quads, in early
and late depth mode. The properties are retire order per position, no
destination or late depth read before every older write at its position, an
early depth compare that sees the newest older quad at its position, a slot
reported drained only when none of its writes is pending, agreement of the
order table with the tags, no deadlock, and liveness. The run explored
946,228 states in 154 s with no error and every cover hit, on two cores of a
host shared with other jobs, and the seven pipeline-model runs of `make
model` took 95 s of processor time in all. The model
leaves out coverage masks (two quads at one position always overlap), shader
discards, more than one retire per clock, the store itself, and the early
depth pipeline running on while the ordering buffer has no free tag.

Findings and counterexamples
----------------------------

Each finding below was shown by removing one rule from a copy of a model.
`make model` reruns every copy and fails if a copy no longer reports its
error. Every counterexample must become the directed test named in the table.

.. list-table::
   :header-rows: 1
   :widths: 6 24 30 40

   * - #
     - Rule removed (copy)
     - Counterexample
     - Directed test: stimulus and expected outcome
   * - M1-1
     - The fence waits for an entry when the replay buffer is empty (overflow_fence_waits_for_entry).
     - Deadlock. Every triangle of the pass is committed and the marker is not yet presented when a grant takes the free count below the low watermark. Input has stopped, so no entry arrives.
     - dv/tests/cases/fence_empty_replay: the geometry source writes records ahead into two pages and is granted a third with nothing presented, taking the free count below the low watermark. The fence completes with N equal to the last committed sequence number plus one, and the images match the model.
   * - M1-1b
     - Vertex pages are kept from the page after the last committed triangle's page (overflow_no_empty_fence_rule, 5 pages).
     - Triangle 0 is committed and triangle 1's record is written into the same page but not presented. The fence with an empty buffer frees that page, and the next partial render reads triangle 1's record from a freed page.
     - dv/tests/cases/fence_empty_replay_shared_page: as above, with the next record in the last committed triangle's page. The images match the model.
   * - M1-2
     - No ABORTED status on the page port (overflow_no_aborted_status).
     - Deadlock in three steps. The geometry source requests a page for pass 0, the pass is bound, and a HEAP error aborts it. The request waits forever, so the marker is never sent.
     - dv/tests/cases/abort_page_wait: a HEAP error aborts the pass while the geometry source asks for its first page, which is answered RETRY until the abort and then ABORTED. The marker follows, every page returns, and the next pass is clean. A waiting request of the binning pass that is then answered ABORTED is shown by the model copy, and was not checked at the top level with the RETRY answer in place.
   * - M1-3
     - A tile's list is read when its tail is written but before its write responses (overflow_list_read_before_ack).
     - The partial render reads a list while the tile's write is in flight and misses its entries. The epoch advance then drops them, and the pair is never rendered.
     - dv/tests/cases/flush_first_tile: a fence with a full tail cache while the memory model delays write responses. The images match the model and the first tile starts within 300 cycles.
   * - M1-4
     - The low watermark is active for the first primitive after a flush (overflow_watermark_on_first, 5 pages).
     - Liveness fails. Every replayed first triangle crosses the watermark again and fences with nothing below N. The copy of the present model at 5 pages, with one request outstanding, no longer reports this (1,923,155 states, no liveness failure), and the copy is a known failure of `make model`.
     - dv/tests/cases/overflow_first_after_flush: a heap of HEAP_MIN pages with the geometry source at its cap. The pass finishes and the images match the model.
   * - M1-5
     - No vertex cap (overflow_no_vertex_cap, 4 pages, cap 0).
     - A pass aborts as too small at HEAP_MIN pages while the geometry source runs ahead in both contexts.
     - dv/tests/cases/heap_min_geometry_ahead: a heap of HEAP_MIN pages with the geometry source running ahead into the next pass. No heap-too-small error is reported.
   * - M1-6
     - The free stack is rebuilt before the aborted passes' markers (overflow_rebuild_before_marker).
     - The rebuild returns the aborted pass's pages and frees its context before its marker, after which the geometry source can write a record of that pass into a returned page or present a marker that no context takes. The present model reports the second first (deadlock, 57 states).
     - dv/tests/cases/heap_error_geometry_ahead: a HEAP error while the geometry source writes ahead into the next pass. No write lands in a rebuilt page and every page is free afterwards.
   * - M1-7
     - A request of a pass that is not binning waits at the head of the port instead of being answered RETRY (overflow_bound_request_holds, one record a page, no errors).
     - Deadlock. Pass 1 is BOUND and holds VERTEX_CAP + 1 pages, and its next request waits for the cap at the head of the port. The request of pass 0, which is binning and has presented every record it wrote, waits behind it.
     - dv/tests/cases/page_port_bound_cap: the geometry source asks VERTEX_CAP + 2 pages for the BOUND second pass ahead of the first pass's first page, one record a page. Every pass finishes, at least one RETRY is answered, and the images match the model. The heap unit testbench has the same case with VERTEX_CAP 2.
   * - M1-8
     - A request for a pass that is not bound waits (overflow_unbound_request_holds, three passes).
     - Deadlock. The geometry source asks for pass 2 before pass 0's next page. Pass 2 is bound only after pass 0 is done, and pass 0 waits behind the request.
     - The heap unit testbench asks for an unbound pass ahead of a request of the binning context, which must be granted. No top-level scene has this order of requests.
   * - M2-1
     - Retire ignores pending writes at the position (order_retire_ignores_writes).
     - A newer quad reads the destination while the older quad's blend write is still in the pipeline.
     - dv/tests/cases/order_translucent_newest_first: one-quad translucent triangles at one position, results returned newest first and back to back, in early and late depth mode. The images match the model.
   * - M2-2
     - The write stage is not counted as pending in the clock of its write (order_same_cycle_write).
     - The read and the older write fall in one clock, and the read returns the old value.
     - dv/tests/cases/order_translucent_back_to_back: two quads at one position whose results return one clock apart, the newer exactly when the older reaches the blend write stage.
   * - M2-3
     - The early depth compare takes no forward (order_early_depth_no_forward).
     - Back-to-back quads at one position, and the newer compares against the depth row read before the older has written it.
     - dv/tests/cases/order_early_depth_back_to_back: opaque triangles covering one quad, presented back to back in early depth mode. Depth and color match the model.
   * - M2-5
     - The forward takes the oldest row ahead instead of the newest (order_early_depth_oldest_forward).
     - Three quads at one position in consecutive clocks. The third compares against the first quad's row, while the second quad's row is one stage ahead.
     - dv/tests/cases/order_early_depth_back_to_back, whose 60 triangles cover one quad in consecutive clocks.
   * - M2-6
     - The forward leaves out the row written in the previous clock (order_early_depth_no_written_forward).
     - Two quads at one position one clock apart. The older writes in the clock of the newer's read, which returns the old row.
     - dv/tests/cases/order_early_depth_back_to_back.
   * - M2-4
     - The slot count drops at retire instead of at the blend write (order_drain_at_retire).
     - The slot is reported drained while its last blend write is still in the pipeline.
     - dv/tests/cases/order_store_after_last_retire: a tile whose last quad retires as the slot's store becomes ready. The stored image contains that quad's blend.

Decisions
---------

The models needed the following decisions, which the sections above make
rules: N and the kept page for an empty replay buffer (section 5.4), no
overflow while the marker is the oldest entry (section 5.3), the ABORTED
status and the marker-first release of an aborted pass (sections 5.2 and
5.7), a BOUND pass aborting on a HEAP error (section 5.7), the RETRY answer
for every request that only a later pass's progress can release and the
states in which a request is granted or waits (section 5.2), the geometry
stage taking every response (section 2.4 of the interface specification),
the next pass's input taken after the previous marker's flush (section 5.1),
per-tile flush ordering at the fence (section 5.5), the write stage counting
as pending in the clock of its write, and an early depth forward that covers
every row between a read and its compare, newest first (Render Path, section
6.4).

5.11 Limits of this release
===========================

The measured limits of this release are listed below.

- On a later flush the first tile's stored bit is read when the previous
  render has completed. When the fence finds that render still running, the
  first tile starts one memory round trip after its completion, and a
  reloaded tile also waits for the store record of its own tile. Because
  PARTIAL ends at the list reader's last read, the next fence of a pass with
  little heap often comes while the previous partial render is still
  storing.
- The cycles from the fence pulse to the load job of the second and of the
  tenth partial-render tile are listed in the table below for Base, with the
  flush progress held at zero as in the previous release and with the list
  writer's flush progress (flush monitor, ``bash dv/rates/run.sh --flush
  --build base``).

  ==========================  =======  ===============  ===============  ===============  ===============
  Scene                       Flushes  Second tile,     Second tile      Tenth tile,      Tenth tile
                                       held at zero                      held at zero
  ==========================  =======  ===============  ===============  ===============  ===============
  flush_start                 1 to 6   927 to 1,361     647 to 1,275     3,177 to 3,825   2,904 to 3,831
  overflow_heap_half          1, 2     735, 743         739, 742         7,229, 7,639     6,714, 7,011
  flush_start_store_at_fence  1        39,883           13,212           42,062           15,359
  ==========================  =======  ===============  ===============  ===============  ===============

  The figures with the flush progress of flush_start and overflow_heap_half
  are of this release's RTL. Those of flush_start_store_at_fence were
  measured with the flush progress before the load and store unit of the
  previous release was restored, and were not run again.
  The frame of flush_start_store_at_fence (5,120 tiles) now lies within the
  store, so its first tile takes the resident path and the scene fails its
  check of the standby path, as for the other flush-start scenes sized for
  the earlier store. The third flush of flush_start finds the previous
  partial render still running, and its second tile follows that render's
  end.
- A filled store tile still costs one table read, a memory round trip, after
  the flush progress has passed it. Tiles above the store are read one entry
  each after ``tail_flush_done``, with 32 table reads in flight, which is
  about 0.16 entries per clock at a 200-cycle latency.
