.. ============================================================================
.. binning.rst : binning path from triangle input to the heap
.. ============================================================================

=================
3 Binning Path
=================

The binning path turns the triangle stream of the binning context into
per-tile lists in the heap. Setup accepts one beat per clock and keeps it in
the replay buffer until it is committed. The walker tests the triangle
against the tiles of its box, the list writer appends one entry per binned
tile to that tile's list, and the heap manager supplies the list pages. One
context bins at a time, so the replay buffer, the walker, the tail store and
the tail cache always belong to the binning context, while the heap manager serves both.
The arithmetic of setup and the tile test is given in chapter 7, and the
rules of each connection between the units in section 4.2.

3.1 Input and Replay Buffer
===========================

Setup takes a beat when ``bin_enable`` is high, the replay buffer has room
and its own pipeline can accept. Every accepted beat, end-of-pass markers
included, is written into the replay buffer (256 beats) and released in order
by the list writer's ``commit``. A culled triangle and a triangle that hits no
tile are committed like any other, and a marker is committed when its tail
flush is acknowledged. The buffer therefore holds every beat between setup's
input and the last stage of the list writer, and the oldest entry is the
fence point N of section 5.4.

After a marker has been accepted, setup takes no further beat until
``bin_enable`` has been low for a clock, so the next pass never joins the
current one. At a fence setup discards the beats in its own pipeline and the
replay buffer keeps them. A ``replay`` pulse sends every entry again from the
oldest, and new input is taken only after the last replayed entry. During an
abort the beats of the aborted pass are accepted and dropped up to and
including its marker.

The replay buffer also reports the oldest entry (``oldest_*``) and the last
committed triangle of the pass (``last_commit_*``). The sequencer takes N and
the kept vertex page from them, and the heap manager takes the anchor page of
the vertex cap (section 5.2).

3.2 Setup
=========

Setup orders the vertices, clips the pixel box to the frame and the scissor,
forms the three edge equations, culls zero-area and back-facing triangles and
converts the box to a tile range. It then expresses each edge in tile units
for the walker: the value at the test corner of the first tile, the change
per tile in x and y, and the offsets that take a block's first tile to the
largest and smallest corner of a 4x4-tile block. The edge-equation unit is
shared with the rasterizer. A beat inside that unit at a fence is counted and
dropped as it leaves.

Setup takes one beat per clock. A culled triangle and a marker pass through
as a primitive with ``culled`` or ``eop`` set, so that the walker can emit
their single item in order.

3.3 Tile Walker
===============

The walker walks the tile range in blocks of 4x4 tiles, in row-major order
of blocks and, within a block, in row-major order of tiles. Each block is
first tested at its corners. A block that fails an edge is skipped, and a
block inside all three edges is accepted whole. The other blocks are tested
tile by tile, 4 tiles per clock in the Base build (one row of a block) and 8
in the Wide build (two rows). Only the rows and columns of a block that lie
inside the range are tested. The edge values are carried in two 20-bit
halves with a deferred carry, so no add is wider than 21 bits.

Passing tiles leave as ``bin_entry_t`` items, one per clock, with the tile
index ``tile_y * tiles_x + tile_x``. A triangle whose range is a single block
takes one clock in the block walk, so the walker accepts one triangle per
clock when each falls inside one tile. The block and mask queues between the
stages hold four items each.

3.4 List Writer
===============

The list writer keeps each tile's list as a chain of 64-byte chunks and the
list's state in the tile table (section 2.9). The state of every tile with an
index below 8,192 is held on chip in the tail store for the whole pass, so
such a tile never reads or writes its table entry while the pass bins. Tiles
with a larger index share a tail cache of 128 lines that evicts and refills
through the table. The parts are listed in the table below with their sizes.

=========================  ====================================================
Part                       Size and function
=========================  ====================================================
input skid buffer          2 entries
tail store                 8,192 lines, indexed by the tile index, in 32
                           banks of one-port RAM and a head array
write buffer               4 lines waiting for their bank
store flags                three bits per store line (taken, filled, and
                           started by a primitive that has not committed)
                           and one summary bit per group of 64 lines
tail cache                 128 lines, fully associative on context and tile,
                           in a 1R1W RAM
look-ahead queue           256 entries, in a RAM
table reads in flight      64, each returned into the refill queue
eviction filter            4096 bits, indexed by the tile index modulo 4096
victim buffer              64 entries, at most one per tile
append loop                4 stages, one entry per clock
write tracking             256 writes awaiting response, with the context of
                           each and the line number of a fence flush's store
                           line
=========================  ====================================================

Lines
-----

A line holds the fields listed in the table below (``lw_line_t``, 286
bits). The last column gives where a store line keeps each field.

=============  ======  ===============================================  ==========
Field          Bits    Meaning                                          Store
=============  ======  ===============================================  ==========
empty          1       the list has no entry                            bank
head           26      first chunk, a page number of 20 bits and 6      head array
                       bits of chunk within the page
tail           26      chunk being filled                               bank
offset         6       next free byte of the tail chunk, 0 to 60        bank
first_seq      24      sequence number of the first entry               bank
last_seq       24      sequence number of the last entry                bank
last_rec       35      record index of the last entry                   bank
beat           128     bytes of the tail beat not yet written           bank
mask           16      byte mask of those bytes                         not kept
=============  ======  ===============================================  ==========

Chunk indices are 26 bits wide, so the list writer addresses heaps of up to
2^20 pages. A cache line keeps every field. A store line keeps 244 bits in
its bank and the head in the head array. The head is written once, by the
first entry of the list, and is read only by the tail flush, so the append
loop never reads it. The mask of a store line is not kept, because it always
covers the bytes below the offset within the beat (bytes 0 to
``offset[3:0] - 1``). A mask differs from that only after a refill from the
table, which a store line never has. The append loop checks this rule at
every write of a store line.

Tail store
----------

The store is built from one-port SRAM macros behind the one-port RAM wrapper.
Store line L sits in bank B at row R, where R is L divided by 32 and B is the
low five bits of L exclusive-ORed with the five-bit fold of R (its bits taken
five at a time and exclusive-ORed) rotated left by one bit. Tiles that follow
each other in a row, in a column, on a diagonal or at a power-of-two stride
therefore fall into different banks. Without the rotation, the diagonal of a
frame 32 tiles wide (tiles 33k) would map to one bank. Each bank is 256 rows of 244 bits and is one 256x256 macro. The head array
is one RAM of 8,192 rows of 26 bits, which the wrapper builds from four
2048x39 macros. The tail cache is a 1R1W RAM of 128 lines of 286 bits (ten
64x64 register files). The macros are counted in section 3.6.

A bank takes one access per clock, a read or a write. Reads come first, and
the write-back of S3 goes into a write buffer of four lines, from which one
line per clock is written into a bank that is not read in that clock. The
rules are as follows.

- A read of a line that the buffer holds takes the buffered data and does
  not use the bank. A read of a first entry (``FILL_EMPTY``) does not use
  the bank either.
- A write to a line that the buffer holds replaces the buffered data, so the
  buffer holds a line at most once and its order does not matter.
- A write to a line not in the buffer takes a free entry. With all four
  entries holding other lines, the append loop stalls for that clock. The
  loop then makes no read, so an entry is written into its bank in that
  clock, and the write enters in the next. A write is never dropped.
- Each clock the lowest buffer entry is written to its bank, leaving out
  the entry whose line S3 holds for write-back and every entry in the bank
  of the next read. The next read is the walk's line while a walk reads,
  and else the line of the entry at the queue head, when it is a store line
  that is read (``FILL_NONE``) and not held in the buffer. Both are left out
  whether or not the loop advances in that clock, except in a stall on the
  buffer itself, which makes no read. An entry can therefore wait through a
  stall on a page, a refill or a chunk beat, or while a walk holds the loop.
  Because neither rule waits for the loop's advance or the walk's hold, the
  drain choice starts from registers.

The read data of a bank appears in the clock after the read and is held in a
register until the next read, because a later write into the same bank may
change the macro's output. Data forwarded from the append loop (S2, S3 and
S4) takes precedence over the buffer, and the buffer over the bank. The S4
forward covers a read and a write-back of one line in one clock, as before,
because the write enters the buffer only at the end of that clock. S4 holds
the line of the last write-back and is loaded only in clocks in which the
loop advances, so an entry held in S1 through stall clocks still takes the
write-back made in the clock of its read.

Scattered triangles bin at one per clock, because a write leaves the buffer
in every clock in which any of its entries is outside the bank being read.
The loop stalls only when four writes in a row find every buffered line in
the bank being read. A stream of entries on distinct tiles that all map to
one bank, with no tile repeated within four entries, makes every read and
every write use that bank and bins at one entry in two clocks. Such a
stream takes one tile out of every 32 consecutive tiles, at a position that
changes from one group of 32 to the next, so it is not a row, a column or a
diagonal of the frame. Entries on one line, or on a few lines of one bank,
are served from the buffer and the loop forwards, so they keep the full
rate.

The head array is written at the write-back of a list's first entry and read
only by the walks, which run while the loop is empty, so its single port
never sees a read and a write in one clock. The walks read the banks through
the same path as the loop, buffer compare included, so a walk never waits
for the buffer to empty. The write buffer keeps draining while a walk runs.
The walks are the tail flush, which reads every filled line with its head,
and the lookup, which reads the oldest line. The table clear of section 5.8
is made by the sequencer in memory and does not touch the store, whose flags
are cleared in one clock at ``epoch_change``.

A store line is taken by the first entry of its tile after an
``epoch_change`` and is filled by that entry's write-back. Every later entry
of the tile reads the line. Both flags of every store line are cleared at
``epoch_change``, which the sequencer pulses when a pass enters BIN and after
the frees of every flush, so the store always belongs to the binning context.
A fence flush clears the taken flag of every line that is not filled,
because the first entry of such a line was discarded. A store tile is never
evicted, so within an epoch its table entry is written only by a tail flush,
and a first entry needs no table read. The capacity of 8,192 tiles covers a
3840x2160 frame in 32x32 tiles (8,160 tiles) and a 1440x3200 frame in 32x32
tiles (4,500 tiles). The store depth is the list writer's ``STORE_LINES``
parameter, 8,192 in both builds and a power of two from 64 up.

A buffered write is the write-back of an entry that has left the loop, so
it holds list state that the tail flush must write. A fence does not touch the buffer. The
line is filled, so the fence keeps its flags, and the tail flush reads it
through the buffer compare or from its bank once it has drained. An
``epoch_change`` does not touch the buffer either. The old write drains into
a line whose flags are now clear. A first entry of the new epoch on that
line ignores the stored data (``FILL_EMPTY``), and its own write-back
replaces the buffered data if that is still waiting, so the old write never
lands after the new one. ``idle`` is reported only with the buffer empty.

Look-ahead queue
----------------

An entry of a store tile enters the look-ahead queue in any clock in which
the queue has room, and records the line (the tile index) and whether it
starts an empty list. An entry of a cache tile looks up its tile in the tail
cache when it enters the queue. A hit takes the line. On a miss a victim line
is taken at once, its state is evicted, and the entry records where the
line's state will come from: an empty list, the victim buffer, or a table
read that is issued in the same clock. The append stage therefore finds every
line filled, and neither a first touch nor a re-touch stalls it while the
queue holds more entries than a memory round trip. A victim is chosen two
clocks ahead, and its tag and victim slot are looked up one clock ahead,
among the lines with no entry in the queue or the append loop, preferring
free lines and lines not hit since the last sweep of a rotating hand. An
entry counts against its line from the clock it enters the queue up to and
including the clock of its write-back, and a line hit in the clock between
the choice and its use is not taken. The victim's state is therefore read
from the eviction copy after its last write, and no two entries in the loop
that share a line number belong to different tiles, which the forwarding by
line number relies on. An entry of a cache tile
waits at the queue input when no line can be taken, when the table read has
no credit, or when the eviction path is full.

Eviction filter
---------------

A bit of the filter is set when a cache tile is evicted, and the whole
filter is cleared at ``epoch_change``. A miss on a tile whose bit is clear
starts an empty list without a table read, because that tile has not been
written to the table in this epoch. Tiles that share their low 12 index bits
share a bit, and such a tile reads its entry, which is then valid or empty by
its epoch. An ``epoch_change`` also invalidates every line, so the sequencer
pulses it only while no entry is queued or in the append loop.

Append loop and forwarding
--------------------------

The append loop has four stages. S0 reads the line, S1 forms the deltas and
the entry bytes, S2 places the entry in the tail chunk and S3 writes the line
back. The loop depth from read to write is therefore four clocks. The read in
S0 misses the writes of the three entries ahead of it, so S1 takes the full
state from S3 or from the line written back in the last clock in which the
loop advanced (S4), and the last sequence number and record from S2. S2 takes the full state from S3 again.
Two entries meet on one line only at S1 and S2, by equal line numbers, so an
entry of any tile, store or cache, is appended in one clock, including the
patterns A B A B and A B C A B C. A read misses a write-back of the same
clock, in the cache RAM and in the store, and S4 covers that clock.

A fence flush discards the entries in the queue and in the loop. The table
reads issued for discarded entries are counted at the flush, and their
responses are dropped as they return, so no later refill takes one. The list
writer reports ``idle`` only after the last of them has returned. An entry
that leaves S3 in the clock of the flush is still written back and may
commit its triangle, so its line stays valid and is written by the tail
flush. A line whose entries were all discarded holds no state and is dropped.

When an entry completes a beat of the tail chunk, the beat is written at once
with byte strobes. The bytes of entries that fall into one beat are gathered
in the line, so entries of one tile that follow each other share a write.
Appending never reads a chunk back.

Entries and chunks
------------------

Entries use the short and long forms of section 2.9, and the first entry of a
list is always long. An entry that does not fit the 60 payload bytes of the
tail chunk pads the rest of the payload with 0x00, writes the link to the
next chunk into bytes 60 to 63, and starts the next chunk. Chunks are carved
in order from the context's current list page, 64 per page. Pages are
requested on ``lpage_req`` at three points: the first page of an epoch at
once, a spare page when half of the current page is used, and the next page
when an entry needs a chunk and neither the page nor a spare has one. The
spare is requested only after a primitive of the epoch has committed, and one
clock later than that, because until then the sequencer keeps the low
watermark off after a flush (section 5.3) and a failed spare request would
abort a pass whose triangle still fits the current page. Before the first
commit the append loop waits for the answer, a few clocks once in 64 chunks.
A list page request that fails leaves the context overflowing (section 5.3),
and the list writer asks for no page for that context again until the
sequencer pulses ``resume``, a fence flushes the pipeline, the epoch changes,
or pages are freed while entries wait in the append loop. The sequencer
pulses ``resume`` when the context leaves WAIT_OLDER for BIN or ENDING
because the free count has reached the resume watermark (section 5.3). Frees
alone leave the request blocked while the append loop is empty, so the frees
of an aborted pass draw no page into a context that has nothing to bin. The
frees that let a context resume after waiting for an older pass (section 5.3)
therefore also let its list writer ask again.

Victim buffer
-------------

An evicted line's list state is written into the victim buffer and to the
tile table. The entry stays until the write response of the tile's last
table write and until no queued refill still reads it. A miss on a tile that
has a victim entry refills from it without a table read. A tile evicted again
while its entry is held reuses that entry, so a tile has at most one victim
entry.

Memory traffic
--------------

The list writer's transfers are listed in the table below. Every transfer is
of the ``LIST_WRITE`` class.

========================  ==========================  ==========================
Transfer                  Burst                       When
========================  ==========================  ==========================
table read                2 beats (32 bytes)          miss with its filter bit set
table write               2 beats (32 bytes)          eviction and tail flush
partial beat              1 beat, strobed             eviction and tail flush, when
                                                      the line holds unwritten bytes
chunk beat                1 beat, strobed             entry completes a beat, or
                                                      fills a chunk
========================  ==========================  ==========================

Every write of the list writer, table and chunk alike, uses one AXI ID, so
memory completes them and returns their responses in issue order. One
response count then tells which writes are in memory, and a list read that
waits for the response of a tile's last write also waits for every earlier
write of that tile. An eviction's partial beat is written right after its
table write. Write sources alternate between evictions and completed beats.
One write is loaded per clock into an address queue and a data queue of four
entries each, which drive the AW and W channels apart, so the address of a
write goes out while the data of the one before waits for the fabric. One
tracker holds up to 256 writes awaiting their responses, enough for one write
per clock at a 200-cycle response. The tracker keeps the address and
the context of each write, and an error response is reported with both
(section 5.7).

Tail flush and resident lookup
------------------------------

A tail flush writes back every filled line of the context, table entry first
and then the partial beat, and pulses ``tail_flush_done`` (``eop_done`` for a
marker) when every write of the list writer, including earlier evictions,
has its response. The walk reads the lines through the append loop's read
path, which the loop does not use while a walk runs, and visits the 8,320
lines in order, store lines first. A line takes one clock and a filled line
two, and a group of 64 lines none of which is filled is passed in one clock.
A walk over a pass of T tiles in the store therefore takes at most
130 + 2T + 64G clocks, where G is the number of groups that hold them.

Entries reach the write-back in sequence order, so the first line written
after an ``epoch_change`` holds the smallest first sequence number of the
epoch, and no list of the epoch starts below it. The list writer keeps that
line's number, its tile index and its first sequence number in the
oldest-tile register (60 bits), which is cleared at ``epoch_change``. A bit
of the register marks the line resident and is cleared when the line is
evicted from the tail cache. The tile index and the sequence number stay
valid after the eviction, because a list only grows within an epoch and an
eviction and a refill keep its first sequence number.

The resident lookup answers from this register and does not walk the lines.
Three clocks after ``res_start`` it shows the oldest tile with its first
sequence number on ``res``, whether its line is resident or not. If the
sequencer takes it, it is the chosen tile of the tail flush. If the
sequencer passes it, no list of the epoch starts below N, so the lookup ends
with ``res_done`` in the next clock. When no line has been written in the
epoch, the lookup shows nothing and pulses ``res_done`` three clocks after
``res_start``. A lookup therefore answers in at most 5 clocks in every pass,
within the tail store or above it.

The chosen line of a tail flush is the line that holds the chosen tile. A
resident oldest line is its own chosen line. When the oldest line has been
evicted, the chosen line is the line that holds the tile again after a
refill, found by the tag compare described below, and when no line holds it
there is no chosen line and the request acts as ``first_wait`` alone. The
tile's list state is then all in the table writes already queued or in
memory.

A walk always completes, also when its context is aborted or one of its
writes gets an error response, and ``idle`` stays low until the last write of
the walk has its response. Without an abort the context leaves ENDING and
FENCE only at the walk's pulse (sections 5.6 and 5.7). An aborted context
leaves them at once, and its drain waits for the list writer to go idle, so
the pages of an aborted pass are freed only after every write of the walk is
in memory. The other context can then enter BIN while those writes are still
in flight. The scene abort_marker_flush_next_bound places an error on a
write of a marker's walk over about 800 tiles while the next pass waits bound
in the other context, which enters BIN during the walk and renders cleanly
(``make test-long``, both builds).

At a fence the walk also reports the flush progress and one group of 64
store lines as it enters each group (section 5.5). A store line is flagged
when an entry of a primitive that has not committed gives it its first
entry, and every flag is cleared at a commit, because entries arrive in
sequence order. The group's mask is the filled flags of its lines without
these. The last write that the walk makes for each store line, the partial
beat or else the table entry, carries the line's number in write tracking,
and at its response the progress moves to the line above it. Once the walk
has left the store and every tracked write has its response, the progress
reaches the store size. After an error response it stops until the next
request.

A chosen line in the store is written ahead of the walk, so its writes are
tracked but carry no line number, and their response moves the progress past
no line. The progress passes it with the next line above it that the walk
writes, whose response also covers the chosen line's writes on the one write
ID, or when it reaches the store size. A chosen line above other filled
store lines therefore never moves the progress past a lower line before the
walk's own writes of that line have their responses.

A tail flush request ends a lookup under way. The signals that come with the
request are listed in the table below.

==================  =========================================================
Signal              Meaning
==================  =========================================================
``first_line``      write back the line that holds the chosen tile ahead of
                    the other lines, and behind every eviction already made.
                    The chosen tile is the one shown by the lookup in the
                    request's clock, or, with no lookup under way, the last
                    eligible evicted tile while ``evicted_resident`` is set.
                    Without such a line the request acts as ``first_wait``
                    alone
``first_wait``      after that line, or at once without it, wait until every
                    queued write, chunk beats included, has been issued, then
                    pulse ``first_ready`` when all of them have their
                    responses. The sequencer sets it with every request that
                    names a chosen tile
``first_ready``     every list-writer write made before the request, chunk
                    beats included, and the chosen line's table write and
                    partial beat have their responses
==================  =========================================================

A tail flush starts only when the look-ahead queue, the append loop and the
eviction stage are empty, and when every chunk beat made before the request
has left the chunk queue for the write queues. The chosen line and the walk
both wait for this. Evictions and the write-backs of a walk enter one write
queue in order, so every eviction made before the tail flush is issued ahead
of the chosen line's table write, and the chosen line ahead of the other
lines. A tile's table entry is therefore written in the order of its
evictions and write-backs. This matters when the chosen tile was evicted and
then refilled from its victim entry while that eviction was still queued,
because an older state written last would hide the tile's newer entries from
the list reader.

Chunk beats come from a queue of their own, which takes its turn with the
evictions. With W held by the fabric, a chunk beat of the chosen tile can
still wait in that queue at the request, behind beats of other tiles. The
chosen line is issued only after it, so every chunk write of the tile
precedes the tile's table write on the one write ID, and the response count
that ends ``first_ready`` covers it. Were the line issued first, the list
reader could read that chunk one round trip after ``first_ready`` while its
beat still waits for W.

The walk over the other lines starts once the chosen line and every write
queued before it have been issued, which takes a few clocks, and it skips
the chosen line. Because every write uses one ID, the count of writes in
flight at that point is the number of responses to wait for.

The marker's flush never starts in the clock of a fence. A marker flush under
way when a fence arrives ends with no pulse, and the tail flush that the
fence then asks for walks every line again.

The list writer also keeps, for the binning context, the last eligible
evicted tile: the index of the last cache tile it evicted whose first
sequence number is at or below that of the last committed primitive. Store
tiles are never evicted and are found by the lookup instead. The register is
cleared at ``epoch_change``, and so is the flag that marks the committed
sequence number valid. No tile is recorded until a primitive of the epoch
has committed. Without the flag, a first primitive with sequence number 0
that evicts its own tiles before it commits would have them recorded, and a
fence at N = 0 would start one of them ahead with nothing to render, adding
render-target traffic that the model does not have. A tile recorded in the
register has entries below any later fence point of the same epoch, because
N is above every committed primitive.

The list writer also reports whether that tile may be back in the tail
cache (``evicted_resident``). The flag is a register loaded in every clock
with the compare of the recorded tile against the tag of every valid cache
line, filled or only taken, and the number of the matching line (the
standby line) is loaded with it. At most one valid line holds a tile,
because the cache is fully associative and every valid line belongs to the
binning context. The flag follows each of the events below one clock late:

- the register records a new tile, which was evicted and is not resident
  unless a miss has already taken a line for it again;
- a miss takes a cache line for the recorded tile again, also in the clock in
  which that tile's eviction is recorded;
- a fence drops a taken line whose entries were all discarded.

While no tile is recorded, the same compare is made against the tile of the
oldest-tile register, and it gives the chosen line of an evicted oldest tile.

A set flag therefore means that the tile may be resident, and a clear flag
that no line holds it. The sequencer reads the flag in the clock in which it
asks for the tail flush or the lookup. No entry is allocated and no line is
evicted in that clock or the one before, because the fence pulse comes at
least two clocks earlier, so the flag and the standby line are then
current. With ``evicted_valid`` set the sequencer chooses the tile at the
fence without a lookup (section 5.5). With the flag clear, the tile's list
state is all in the table writes already queued or in memory, and the tail
flush is asked for without ``first_line``. With the flag set, the standby
line is filled, because the fence keeps only the lines that were written
back, and it holds the tile's list state after a refill from the victim
buffer or the table. That list still starts at a committed triangle below
N, so the standby line is eligible, and the tail flush is asked for with
``first_line`` and writes it first. A line that was only taken at the fence,
with its refill in flight or its entries discarded by the fence, is dropped
in the clock after the fence, and the flag is clear when the sequencer
reads it. The tile is then chosen without a chosen line, as above. The list
writer also checks the standby line in the request clock, and uses it as the
chosen line only while it is valid, holds the tile and is filled. Otherwise
the request acts as ``first_wait`` alone, so that a flag read before it
follows a dropped line never chooses a line without the tile's state.

Passes with more tiles
----------------------

Tiles at index 8,192 and above are kept in the tail cache, and each of them
that misses writes its old line's table entry and partial beat and may read
its own entry, as described above. The store tiles of such a pass keep their
rate, so scattered single-tile triangles bin at a rate between that of the
store and that of the cache, set by the share of triangles in tiles above
the capacity. Frames that exceed the capacity include 2560x1600 in 16x16
tiles (16,000 tiles) and 3840x2160 in 32x16 tiles (16,200 tiles). Section
3.6 gives the design and measured figures.

3.5 Heap Manager
================

The heap manager owns the free-page stack, the four page logs (a list-page
log and a vertex-page log per context) and the page port. Its sizes are
listed in the table below.

=========================  ====================================================
Part                       Size and function
=========================  ====================================================
stack cache                8 lines of 16 page numbers (128 pages)
stack fill and spill       fill below 32 cached pages, spill above 48,
                           up to 4 spills in flight
log line buffers           two 64-byte lines per log
log reads in flight        4 lines
freed-page slice           2 pages, between the logs and the stack
heap writes in flight      12, on one AXI ID
vertex-page window         256 grants per context
=========================  ====================================================

Free stack
----------

The stack holds one 32-bit page number per free page in memory, and its top
is cached on chip. One page is popped or pushed per clock, and a pop and a
push in the same clock hand the freed page straight to the requester.
Lines move between the cache and memory in 64-byte bursts. A spilled line
stays in the cache until its write response is OKAY. Initialization, started
by ``CTRL[0]``, writes every whole 64-byte line of the stack, so that page 0
is allocated first, and sets ``STATUS[3]`` when every write has its
response. The pages above the last whole line stay in the stack cache until
they are popped or spilled, so a heap of 1 to 15 pages writes nothing.

Page logs and freeing
---------------------

Every page granted to a context is appended to one of its two logs, and the
logs are written to memory in 64-byte lines. Each log is a ring of the whole
lines of its region (section 2.9), and its head and base carry a lap bit
that tells a full ring from an empty one. A log never holds more entries
than the heap has pages, so the ring never overruns its base. A log line is
read back only after its write response. Free requests are served one at a
time. A request reads its log in line bursts, four in flight, and pushes the
pages onto the stack, and ``free_done`` is pulsed when every page is on the
stack and every write of the request has its response. ``FREE_VERTEX_TO``
stops at the first log entry equal to the kept page. A list-page log is
freed before the vertex-page log when a request frees both.

Freed-page slice
----------------

Pages read back from a log pass a two-entry register slice on their way to
the stack. The log hands the slice one page per clock while it has a free
entry, and the slice offers its oldest page to the stack from the next
clock on, so a freed page reaches the stack one clock after the log read it.
Each entry holds the page and the index of its log. The slice is placed
there because the log's entry select, the stack cache write, the stack
count and the page counts would otherwise fall in one clock.

A page in the slice is still held. It stays in its log's page count, and
out of the free count, until the stack takes it, so ``HEAP_FREE``,
``CTXn_PAGES``, ``overflow`` and ``resume_ok`` see it as held. The stack
takes the oldest page of the slice when it has room or when a page is
granted in the same clock, and in that case the request gets the page from
the slice and the stack is left unchanged. A page is granted one clock after
its log read it at the earliest. While the stack cache is full and its
spills wait for their responses, the slice fills and the log waits behind
it. The slice lies ahead of the stack, so no spill carries a page of the
slice, and a fill meets it only once the stack has taken it.

A log is finished only when the slice is empty. ``free_done`` therefore
follows the last push of the request onto the stack, the second log of a
context free is read only after every page of the first is on the stack,
and the slice never holds pages of two logs. This adds one clock to every
log of a free, and more when its last pages wait on a full stack cache.

An abort changes nothing in the slice. A request of an aborted pass takes no
page, so a page that moves through the slice in the clock of an abort goes
to the stack or to another request as in any other clock, and the pages of
the aborted context return with the context free that follows. While the
heap is halted by an error, no page enters or leaves the slice, and the
rebuild empties it with the logs.

Accounting and watermarks
-------------------------

The manager keeps the free count and each context's count of list and vertex
pages, which ``HEAP_FREE`` and ``CTXn_PAGES`` show. While the heap is ready
and no free and no transfer is in progress, the free count plus the four
page counts equals the page count of the last initialization (section 2.7),
whatever ``HEAP_PAGES`` holds now, and a page in the freed-page slice counts
as held. ``overflow[ctx]`` is high while the free count is below
``LOW_MARK`` and ``low_mark_off`` is low, or after an allocation for that
context found the stack empty, until pages are next freed. The rules that
use these signals are those of section 5.3. The manager takes the heap
registers through a register of its own, one clock after they change, and
keeps the page count and stack base of each initialization in a second
register (section 2.7). A context's logs are empty whenever the context is
unbound, because every pass ends with a context free and a rebuild empties
every log, so a log base written then moves no entry.

Page port
---------

The page port serves one request per clock and answers in request order.
List-page requests of the list writer are served first, because they are
rare and stall binning. A vertex page is granted under the rules of section
5.2, and the grant is appended to the vertex-page log of the context bound
to the request's pass. Each context keeps a window of its recent vertex
grants, which the manager uses to count the pages held beyond the context's
anchor page, and a request waits while the window is full. The retry of a
request whose context is not binning is decided in the same clock as its
grant would be. Both are formed for each context ahead of the pass lookup,
which settles late, and the lookup only selects one.

An error on a heap transfer is fatal to the heap (section 5.7). Allocation
and freeing stop, and the manager rebuilds the stack with the page count and
stack base of the last initialization when the sequencer asks for it and
every transfer of the manager has completed.

3.6 Binning Budget
==================

The binning target is 0.9 triangles per clock for triangles that each fall
inside one tile, in any order of tiles, at a 200-cycle memory latency and on
the 128-bit heap port of either build. The rate is counted within a pass,
from its first beat to its marker. The cost of one such triangle in each part
of the path is listed in the table below, for a pass whose tiles are in the
store.

==============================  ==================================  ===========
Part                            Cost per triangle                   Bound
==============================  ==================================  ===========
setup                           1 clock                             1.0
walker                          1 clock                             1.0
list writer, look-ahead queue   1 clock, no table read              1.0
append loop                     1 clock                             1.0
tail store banks                one read and one buffered write,    1.0
                                in different banks or from the
                                write buffer
chunk writes, mesh order        about 0.13 beats (2-byte entries,   about 7
                                60 bytes per 4-beat chunk)
chunk writes, scattered order   about 0.57 beats (8-byte entries,   about 1.75
                                7 per 4-beat chunk)
table reads and writes          none                                none
list page request               a few clocks once in 64 chunks      above 0.98
==============================  ==================================  ===========

A scattered triangle meets its tile's previous entry many triangles back, so
its sequence delta is above 127 or its record lies in another vertex page,
and it takes the 8-byte long form. Seven such entries fill a chunk, so the
write channel carries 64 bytes per seven triangles and the read channel
nothing.

A pass with more tiles than the store bins its cache tiles through the
tail cache. Each such triangle whose tile misses writes a table entry (two
beats) and a partial beat, may complete one more beat, and reads a table
entry (two beats) when its filter bit is set, which limits a stream of cache
tiles to 0.25 to 0.33 triangles per clock. With a share f of scattered
triangles in cache tiles, about 3f beats per triangle are added to the write
channel, which gives about 0.7 triangles per clock for 10,240 tiles (f of
one fifth). Such passes miss the 0.9 target, and the miss is on the
known-issues list.

A tail flush writes three beats for every filled line, so a fence in a pass
of T store tiles puts 3T beats (24,576 at the capacity) on the write channel
before ``tail_flush_done``. The first partial-render tile is written ahead
of them (section 3.4), but the scan of the other tiles starts after the last
of them. The choice of that tile does not depend on T, because the lookup
answers from registers in at most 5 clocks (section 3.4).

Passes are binned one after another. The next pass's input is taken only
after the tail flush of the previous marker has been acknowledged (section
5.1), which costs the walk of section 3.4 (at least 130 clocks, and two per
tile written back), the flush beats (three per tile) and at least one write
round trip of 200 cycles, and the binning pipeline then refills. A pass of
T tiles therefore leaves a gap of about 130 + 3T + 200 clocks. The
acknowledgement is kept, because it is the point at which the pass's lists
may be read by its render.

The RAM of the tail store and the tail cache is listed in the table below,
for the store of 8,192 lines and for the line RAM of 4,096 store lines and
128 cache lines that it replaces. Footprints include the 2 um placement halo
on each side, as the RAM wrappers count them.

===============================  ===================  =====================
Array                            Macros               Footprint (mm2)
===============================  ===================  =====================
line RAM, 4,224 x 286, 1R1W      330 64x64 1R1W       0.131
store banks, 32 of 256 x 244     32 256x256 1RW       0.105
head array, 8,192 x 26           4 2048x39 1RW        0.017
cache lines, 128 x 286, 1R1W     10 64x64 1R1W        0.004
new total                        46                   0.125
===============================  ===================  =====================

The store flags grow to 16,384 registers with the store, and the write
buffer and the read-data registers add about 1,300.

The measured rates are given in the table below, from ``make rates`` at a
200-cycle memory latency, in triangles per clock. Each figure is the lower of
the rate over the whole pass and the rate over its last quarter, and the
whole-pass rate follows in parentheses where it is higher. Both builds give
the same figures.

=================================================  ===========  ==============
Stream                                             Target       Base and Wide
=================================================  ===========  ==============
one mesh (4,096 triangles, 128 tiles)              0.9          1.000
a second mesh over the first                       0.9          1.000
A B A B                                            0.9          1.000
A B C A B C                                        0.9          1.000
scattered, 8 rounds over 256 tiles                 0.9          1.000
scattered, 3 rounds over 2,040 tiles               0.9          1.000
scattered, 2 rounds over 4,080 tiles               0.9          1.000
scattered, 2 rounds over 5,120 tiles               0.9          1.000
scattered, 2 rounds over 8,160 tiles               0.9          1.000
stride 97, 2 rounds over 10,240 tiles              0.9          0.715 (0.735)
random order, 2 rounds over 10,240 tiles           0.9          0.718 (0.828)
distinct tiles of one bank, 4 rounds over 256      0.9          0.505 (0.786)
=================================================  ===========  ==============

The passes over 10,240 tiles miss by the tail-cache cost derived above. On
one bank, each entry's write-back waits for the bank that the next entry
reads (section 3.4).

The list-writer unit test measures the list writer alone, from its entry
input to the last commit, at a 200-cycle memory latency (``make test``, unit
list_writer). The figures are given in the table below, in entries per
clock.

=================================================  ===========
Stream                                             Base
=================================================  ===========
scattered, 2 rounds over 8,160 tiles               0.999
scattered, 2 rounds over 10,240 tiles              0.822
one tile                                           0.986
A B A B and A B C A B C in one bank                0.993, 0.995
diagonal and anti-diagonal, 32 tiles wide          0.996
read and write-back of one bank in one clock       0.991
distinct tiles of one bank, 4 rounds over 256      0.574
=================================================  ===========

Eight passes of 192 scattered triangles over 64 tiles, bound to the two
contexts in turn, bin at 1.000 triangles per clock within each pass. The
second pass takes its first triangle 434 clocks after the first pass's
marker was accepted, which is the tail flush, its acknowledgement and the
entry into BIN. Every later pass waits until the pass two ahead of it has
rendered and released its context, so across the eight passes the rate is
0.014 (Base) and 0.026 (Wide) triangles per clock, set by the back end.

3.7 Limits of This Release
==========================

The RTL of this release implements this chapter as written. The rates that
miss the binning target are listed in section 3.6.
