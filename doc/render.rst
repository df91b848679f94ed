.. ============================================================================
.. render.rst : render path from tile lists to render targets
.. ============================================================================

================
6 Render Path
================

The back end renders one pass at a time, tile by tile, in the on-chip tile
buffer. The sequencer gives each tile to visit a slot of the tile buffer,
load and store fill and empty the slot, and the list reader, rasterizer,
depth unit, ordering buffer and blend render the tile's primitives into it.
Up to four tiles are in flight, so one tile can load while another renders,
a third waits for its last shader results and a fourth is stored. The
arithmetic of every stage is given in chapter 7, and the hand-off rules
between the units in section 4.3.

A two-entry register slice is placed between the rasterizer and the depth
unit and between the depth unit and blend. The ready of each of these units
therefore stops at the slice in front of it. Each slice adds one clock from
one unit to the next and still passes one beat per clock.

6.1 Tiles, Slots and the Tile Buffer
====================================

Each pass takes the largest tile shape of 32x32, 32x16, 16x16, 16x8 and 8x8
whose attachments fit one bank, and the shape and slice partition are fixed
when the pass is bound. A bank is 16 slices of 128 rows, and a row is one
sample-lane group (4 words of 32 bits in the Base build, 8 in the Wide build).
Every attachment is given whole slices, and a slot is the slices of one tile.
When a slot needs at most half a bank, each bank holds two slots and four
tiles can be in flight. Otherwise each bank holds one slot and two tiles can
be in flight. The placement of slots and attachments in the slices is given
in section 4.3.

The tile buffer registers every request before the slices. Read data returns
two clocks after the request, and a write lands one clock after it is issued.
The partition keeps depth, blend and load/store on different slices in every
clock, so each slice serves one read and one write per clock without
arbitration.

A slot moves through the states listed in the table below. Tiles are granted
slots in tile order, are handed to the list reader (``go``) in the same
order, and are stored in the order in which the ordering buffer reports them
drained.

==========  =====================================================  =================
State       Meaning                                                Left on
==========  =====================================================  =================
FREE        no tile                                                slot grant
LOADING     clear, load or reload into the slot                    ``ld_done``
LOADED      ready, waiting for its ``go`` in tile order            ``go``
RENDER      primitives flowing, quads at the shader cores          ``drained``
DRAINED     every write-back done, waiting for the store engine    store job taken
STORING     rows being read out of the slot                        ``st_done``
==========  =====================================================  =================

A render ends when the scan has reported its last tile and every slot is
free. A slot is freed when its rows have been read, so the write responses
of its store can still be outstanding. The load and store unit keeps a store
record for each such tile (section 6.7), and the next render starts by the
start rule of section 6.8, which does not wait for these responses.

6.2 List Reader
===============

The list reader scans the tile table of ``render_ctx`` in increasing tile
index. It reads the first 16 bytes of each entry (epoch, head and tail chunk,
first sequence number and tail offset), with 32 table reads in flight. A tile
is visited in a final render whatever its entry holds, and in a partial
render only when the entry's epoch is current and its first sequence number
is below ``fence_seq``. Up to 32 visited tiles wait for their slot grant.

Eight lists are fetched at once, in the tile order of the scan, so the lists
of the next tiles are read while the current tile is decoded. A visited tile
takes the next of eight list slots in turn and gives it back when its last
chunk leaves for the decoder. A chunk is read as one 64-byte burst, and its
link is known only when it arrives, so each slot follows its chain with one
read in flight and advances by one chunk per memory round trip. The table
entry also names the tail chunk, so a list of more than one chunk reads its
tail at once, beside the chain, and the chain stops at the chunk whose link
names the tail. A list of two chunks therefore takes one round trip. The
chunk format allows no other read ahead, because chunks are carved from the
list page in binning order and the link of every other chunk is known only
from the chunk before it.

The slots share a pool of 128 chunk buffers in a RAM of 512 rows of 128
bits. A read is issued only into a free buffer. The chain read of the slot
at the read-out pointer may take the last free buffer, and every other read
leaves one, so the front tile always advances while the tiles behind it and
the fetched tails hold the rest of the pool. Among the slots that can read,
the one nearest the read-out pointer wins, and its chain goes before its
tail. Chunk reads use one ID, so they return in issue order, and each
arrived chain chunk is linked behind the earlier chunks of its slot.

Chunks leave the pool in tile order. The chunks of the slot at the read-out
pointer are copied in chain order, its tail last, one row per clock, into a
fill register, which passes the chunk to the decoder when the decoder's
chunk is done. It takes at most one chunk every six clocks, and a tile
without a list passes as an empty chunk. The decoder takes entries one per
clock, stops a chunk at a 0x00 pad byte, at the payload end or at the tail
offset, and in a partial render drops entries at or above ``fence_seq``.
Each remaining entry takes one of the 128 entries of the record ring, which
it holds until its primitive leaves, and starts a 32-byte position record
read. Up to 16 reads wait for the port, and record reads use one ID, so they
return in issue order. Each primitive leaves as a ``raster_prim_t`` with its
slot, followed by one ``tile_end`` per tile.

The list reader's storage is listed in the table below.

=========================  ====================================================
Part                       Size and function
=========================  ====================================================
list slots                 8, each with the tile's list, its chain read, its
                           tail read and its arrived chunks
chunk pool                 128 chunk buffers, 512 x 128 bits, 1R1W
chunk reads in flight      up to 16, one chain and one tail read per slot
fill and decode registers  one chunk each
record ring                128 entries with their records, 1R1W
record reads waiting       16, in front of the port
=========================  ====================================================

A failed read is reported on ``err_o`` with its address and class and aborts
the pass (section 5.7). The list reader itself carries on. Every visited tile
still sends its ``tile_end``, every list slot is given back, and every chunk
buffer and ring entry is free once the list reader is idle, so the abandoned
render ends as section 5.7 describes. The outcome of each kind of failed read
is listed in the table below.

=========================  ====================================================
Failed read                Outcome
=========================  ====================================================
tile-table entry           the entry counts as not matching, so the tile is
                           visited without a list in a final render and not
                           visited in a partial render
chain chunk                the tile ends after the entries of the chunks
                           before the failed one
tail chunk                 the tile ends after the entries of every chain
                           chunk
position record            the primitive is dropped and its tile ends normally
=========================  ====================================================

A tail read is never abandoned. When the chain of a list fails, the slot
still issues its tail read if it has not done so, and it is given back only
after the tail has arrived and been copied out and dropped in the tail's
usual place. The tile's ``tile_end`` does not wait for the tail and can leave
before the tail read returns. The next visited tile takes the slot only after
the tail, so a tail that returns late is never linked to another tile and its
buffer is freed by the normal read-out. A failed tail takes its usual place
behind the chain chunks, and the decoder ends the tile at the start of that
chunk. When the chain and the tail of one list both fail, both are reported,
and ``ERR_INFO`` keeps the first (section 2.7 of the interface).

6.3 Rasterizer
==============

The rasterizer repeats the edge setup for the tile, computes the primitive's
depth plane in binary32 and clips its box to the tile, the frame and the
scissor. The plane's reciprocal takes its seed from a generated constant
table (``tpz_recip_table``) and applies two Newton-Raphson steps. The walk
then visits the box in raster order, one quad per clock in the Base build and
one aligned 4x2 block per clock in the Wide build, and evaluates every sample
of the block at the pass's sample positions with the top-left rule. A quad
leaves only when one of its samples is covered.

Before a row of the box is walked, each edge is evaluated, for every block
in the row, at the block corner where that edge is largest. A block whose
value is negative on any edge holds no covered sample and is skipped, so
only the remaining blocks of the row take a clock, and a row with none takes
one clock. The test drops the low eight bits of the edge value at the tile
origin, which cannot change the sign of a corner value, so it never skips a
covered sample. A tile therefore costs, per primitive, the blocks of its box
that the edges do not exclude plus one clock for each row without any, and
at least one clock.

The depth plane depends on the three vertices alone, and the plane pipeline
is about 50 clocks long. A cache of four planes, keyed by all three vertices,
therefore serves a primitive that was set up for an earlier tile, and only a
miss enters the plane pipeline. A miss takes the next entry in turn and fills
it when the primitive leaves setup, unless a later miss has taken the entry
in the meantime. Tile ends need no plane. Each primitive then waits in a
56-entry queue until its plane is known, and primitives leave in input
order. The edge and box stages stall only when this queue is full, so the
primitives of the next tile are set up while the walk is still busy with the
current tile, and a cache hit passes setup without waiting for the plane
pipeline.

6.4 Depth and Stencil
=====================

In early mode the depth and stencil tests run between the rasterizer and the
ordering buffer, in raster order. A quad whose coverage becomes empty is not
shaded. In late mode the early stage only forwards quads, and the tests run
on the first retired beat of each quad, after shader discards. In both modes
the depth at a sample is the plane evaluated there and converted to the
stored format (section 7.5).

The test reads, tests and writes one tile-buffer row per clock, which is one
sample of every lane of a quad group. A quad group therefore takes one clock
per sample. The read-modify-write pipeline has five stages (R0 read, R1 wait,
R2 compare, R3 stencil operation and the new row, R4 write). Every tested row
is written, with the lanes that keep their value masked off, and a read takes
the newest of the four rows ahead of it at the same address. The row in R3 is
not compared as a whole while it is formed. R2 compares its depth against
the new depth of R3 and against the word R3 started from, and its stencil
against each of the three stencil results R3 can write, and the pass bits of
R3 select the outcome. Quads at the same position can therefore follow each
other in consecutive clocks.

The rates in the table below were measured by the depth unit test (``bash
dv/run_unit.sh depth BUILD event 1``) on 300 early quads of one sample with
the depth and stencil tests and writes on and no backpressure. They count
the clocks from the first accepted quad to the last.

=========================  ========================  ========================
Traffic                    Base (quads in clocks)    Wide (quads in clocks)
=========================  ========================  ========================
one row, back to back      300 in 300                300 in 300
two rows in turn           299 in 299                300 in 300
=========================  ========================  ========================

One random quad of the Base run had no covered sample and was not sent.

Per-tile depth bounds
---------------------

Every tile in flight keeps a minimum ``min`` and a maximum ``max`` of the
depth held by its depth attachment, over every sample inside the frame. In
early mode a quad whose covered samples all fail the depth function against
these bounds is rejected before its depth is read. The bounds are held in the
stored format of section 7.5 and are compared with the comparisons of the
per-sample test, so D16 and D24 values compare as unsigned integers and D32F
values as binary32 numbers, with subnormals taken as zero and ``-0`` equal to
``+0``. The bounds are either known or unknown, and a tile with unknown bounds
rejects nothing.

The bounds are set by the tile's load job. When the job is accepted the
bounds become unknown. Every depth value that the job then writes into a
sample inside the frame, from a clear or from memory, widens them, and the
first one makes them known with ``min = max`` equal to that value. The depth
value is bits 15:0 of D16, bits 23:0 of D24S8 and bits 31:0 of D32F. Only
writes of the depth part count, so a depth part under a don't-care load leaves
the bounds unknown whatever the job writes into the stencil part. The bounds
after the load are therefore those listed in the table below.

=====================================  =========================================================
Depth load of the tile                 Bounds after the load
=====================================  =========================================================
clear                                  ``min = max =`` the clear depth in the stored format
load, or reload after a partial        lowest and highest loaded sample inside the frame
render
don't-care, or a format without depth  unknown until the next load of the slot
=====================================  =========================================================

A D32F NaN that is loaded or cleared makes the bounds unknown until the next
load of the slot.

The bounds are checked and updated in the order of the test, one row at a
time. A row is one sample index of every pixel of a quad group, where a quad
group is one quad in the Base build and the aligned 4x2 block of two quads in
the Wide build. In early mode the rows of a tile arrive by primitive in list
order, within a primitive by quad group in the walk order of section 6.3, and
within a quad group by increasing sample index. In late mode they arrive in
retire order, and the samples of a pixel discarded by the shader count as not
covered. Each row is checked against the bounds left by every earlier row of
its tile, and the row then updates them.

Rejection
~~~~~~~~~

A covered sample with new depth ``z`` fails on the bounds under the rule of
its depth function listed in the table below. The comparisons are those of
the depth test (section 7.5), so a NaN ``z`` fails every ordered comparison.
Under each rule the sample would fail the depth test against every stored
value from ``min`` to ``max``.

==============  ============================================
Function        The sample fails on the bounds when
==============  ============================================
CMP_LESS        ``z < max`` fails
CMP_LEQUAL      ``z <= max`` fails
CMP_GREATER     ``z > min`` fails
CMP_GEQUAL      ``z >= min`` fails
CMP_EQUAL       ``z >= min`` fails or ``z <= max`` fails
CMP_NOTEQUAL    ``min = max`` and ``z = min``
CMP_NEVER       never, the bounds decide nothing
CMP_ALWAYS      never, the bounds decide nothing
==============  ============================================

A quad is rejected on the bounds when every covered sample of it fails on the
bounds and every condition below holds:

- the pass is in early mode;
- the bounds of its tile are known;
- the depth test is performed (``depth_test`` is set and the format holds
  depth) and the function is neither CMP_NEVER nor CMP_ALWAYS;
- the stencil test is not performed, or the quad's face has ``fail_op`` and
  ``zfail_op`` both SOP_KEEP, or the face's ``write_mask`` is zero.

A rejected quad loses its coverage, is not shaded and is counted in
``DEPTH_REJECTS``. The per-sample test would have failed every one of its
samples and written neither depth nor stencil, so rejection never changes the
image. Under the same conditions a row in which every covered sample fails
on the bounds is neither read nor written, whether or not its quads are
rejected. A row that holds a sample that does not fail is read and tested as
usual, and in the Wide build a rejected quad in such a row is still counted.
In late mode the bounds are kept but nothing is rejected.

Widening
~~~~~~~~

When depth writes are on (``depth_test`` and ``depth_write`` set and the
format holds depth), every covered sample of the row widens the bounds with
its new depth ``z`` on the sides listed in the table below. A side is widened
by ``min = z`` when ``z < min`` and by ``max = z`` when ``z > max``. A sample
that fails on the bounds cannot move the side that its function widens, so
the bounds contain every value that a depth write can leave in the tile.

===========================  ====================
Function                     Sides widened
===========================  ====================
CMP_LESS, CMP_LEQUAL         ``min``
CMP_GREATER, CMP_GEQUAL      ``max``
CMP_NOTEQUAL, CMP_ALWAYS     ``min`` and ``max``
CMP_EQUAL, CMP_NEVER         none
===========================  ====================

A D32F NaN ``z`` at a covered sample while depth writes are on makes the
bounds unknown until the next load of the slot.

Tightening
~~~~~~~~~~

Widening alone never lowers ``max`` under CMP_LESS, so a near occluder drawn
over a cleared tile would reject nothing. The bounds are therefore tightened
when every quad group of the tile has been covered. Tightening applies when
depth writes are on, the stencil test is not performed and the function is
one of CMP_LESS, CMP_LEQUAL (tightening ``max``), CMP_GREATER and CMP_GEQUAL
(tightening ``min``). Under these functions a covered sample holds at most
(at least) its own ``z`` after its test, whether it passed or not, and later
writes only lower (raise) it.

Each tile keeps a set of covered quad groups and a candidate ``c``, which are
both empty when the load job is accepted. Under the functions above:

- after the last row of a test, every covered sample of each of its quads
  that is not rejected raises ``c`` to its ``z`` when ``z > c`` (CMP_LESS,
  CMP_LEQUAL) or lowers it when ``z < c`` (CMP_GREATER, CMP_GEQUAL), and an
  empty ``c`` takes the first ``z``;
- the quad group then joins the set when no quad of the test was rejected
  and every sample of every pixel of the group inside the frame was covered,
  whatever the outcome of the per-sample test;
- when that makes the set hold every quad group of the tile with a pixel
  inside the frame, ``max`` becomes ``c`` if ``c < max`` (or ``min``
  becomes ``c`` if ``c > min``), and the set and ``c`` are emptied.

A rejected quad leaves ``c`` and the set unchanged, because the values under
it are bounded by ``max`` (``min``) and not by its own depth. A quad that is
not rejected counts with every covered sample, including the samples of rows
that were skipped.

A tile whose in-frame part is ``w`` by ``h`` pixels has ``ceil(w/2) *
ceil(h/2)`` quad groups in the Base build and ``ceil(w/4) * ceil(h/2)`` in
the Wide build. A group that a scissor keeps from being covered, or that is
covered only in parts by different primitives, never joins the set, so the
bounds of its tile are then only widened.

Counter
~~~~~~~

``DEPTH_REJECTS`` counts the quads rejected on the bounds, modulo 2^32. The
rules above fix the bounds against which every row is checked, given the
renders in which each tile is drawn. The count is therefore exact for a pass
whose fence points are known, and it does not depend on memory or shader
timing otherwise. Because every render reloads its tiles, the fence points
change the count, so a test that compares it with a model must take every
fence of the pass from ``FENCE_LOG`` and read the log before it fills. The
count of a pass that is aborted by an error is not defined. ``CTRL[1]``
clears the counter with the others, and a clear in the clock of a rejection
leaves zero.

6.5 Ordering Buffer
===================

The ordering buffer issues each quad to the shader cores with an 8-bit tag,
256 tags in all, through a 3-entry issue queue. An issue beat is registered
as it arrives and takes its tag group one clock later. A beat is accepted
only while a tag group is free for it after the beat already held, so at
most 256 quads are accepted and not yet written back. The buffer keeps, per
tag, the quad's position, coverage, depth plane and primitive data, and per
quad position and slot the youngest quad in flight there. A new quad is
linked behind that youngest quad. Every result beat is accepted on arrival
into a result store that holds one output per tag and colour target. A quad
retires under the rule of section 4.3, one group per clock (one quad in
Base, two in Wide), and leaves as one beat per colour target. In the Wide
build lane l holds the quads at positions with ``pos mod 2 = l``, and a
group whose quads are all ready is preferred, so the two halves of a 4x2
block retire together.

6.6 Blend
=========

Blend turns each retired beat into tile-buffer row operations, one per clock.
A beat of one colour target takes one row per sample, and two per sample for
RGBA16F (low word first). The destination is read, converted to binary32,
blended with separate multiply and add (section 7.7), converted back and
written under the write mask, 25 clocks after the operation is issued. An
operation never reads a row that an older operation has still to write. The
ordering buffer already keeps quads at one position apart, so this check
stalls only on traffic that breaks that rule. ``wb_done`` is pulsed with the
last operation of each quad.

A pixel rate of 4 (Base) or 8 (Wide) pixels per clock is therefore reached
only at one sample and one 32-bit colour target. Each further sample, target
or RGBA16F word adds one clock per quad group in depth or blend.

6.7 Load, Store and Resolve
===========================

A load job fills every attachment of its slot with the pass's load action, or
with full samples from memory when ``reload`` is set. Clear values are
written one row per clock. A load reads each row segment of the tile as one
or two bursts (a segment that crosses a 4 KB boundary is split there), with
up to 32 (Base) or 64 (Wide) reads outstanding, into a 256-beat staging RAM,
and the rows are then written into the slot through a transpose buffer.
Formats of one and two bytes per sample are unpacked one row per clock.

A store job reads the slot's rows, transposes them back to the pixel-major
memory layout and writes them in bursts, with up to 32 (Base) or 64 (Wide)
write bursts awaiting response. A partial render stores full samples of
every attachment. A resolve averages the samples of each quad group in
binary32 and writes the single-sample image. Only pixels inside the frame
are read or written. ``st_done`` is pulsed when every row of the slot has
been read.

Four resolve units work on consecutive quad groups. The store reads the
sample rows of a group into the next unit in turn, and it waits only when
that unit still holds the rows of its previous group. The resolved rows are
taken from the units in the same turn, so they enter the transpose buffer
in group order. One unit needs about 37 clocks for a 4-sample RGBA8 group,
because its sums, average and scale each wait for the adder or multiplier
before them, and four units therefore resolve a group in about 9 clocks.

Store records
-------------

Every store job leaves a store record in the unit until the last write
response of its bursts. The fields of a record are listed in the table
below.

===========  ========  ===============================================================
Field        Bits      Meaning
===========  ========  ===============================================================
``ctx``      1         context of the job
``tile_x``   11        tile column
``tile_y``   11        tile row
``mark``     10        write bursts queued by the store up to and including this job
===========  ========  ===============================================================

The unit holds 8 records in a queue in job order. A store job is taken only
when a record is free. The record is written in the clock after the job has
queued its last strip for write-out, with the count of write bursts queued
so far as its mark, so a job that writes no burst gets the mark of the job
before it. The unit counts the write responses. Because every render-target
write uses one ID, the responses return in burst order, and the oldest record
is removed in the clock after the response count has reached or passed its
mark. The count can pass the mark of a job with no burst while an older
record is still at the head, and the record then leaves in the next clock.
A record therefore leaves at the rate of the write responses but never waits
for a later job. The bursts in flight stay below 512, so a 10-bit count and
mark compare without ambiguity.

A write error of a store burst is reported with the context of that burst,
which each strip carries from its job, and it aborts that context's pass
(passes chapter, section 5.7). The pass is still held when the error
arrives, because a pass is done only after its records have left.

A load job that reads memory is held until no record conflicts with it. A
reload conflicts with a record of its own context and tile. A load of the
pass's load action conflicts with every record of the other context, whose
pass may have stored the surface that it reads. A clear reads no memory and
is never held. Tiles of one context never share a byte of any surface, so a
load is never held by the stores of other tiles of its own pass.

The unit reports two levels of idle. ``jobs_idle`` is high when no load or
store job is in the unit, no resolve is in progress and every strip of every
store has left the staging RAM, so every store record has been written.
``idle`` is high when ``jobs_idle`` is high, every write burst has been sent
and every write response has returned. Every store record is then complete
and leaves within one clock per record, and ``idle`` does not wait for that,
so that it rises at the same clock as the last response in the previous
release.
``ctx_idle`` has one bit per context, high when no store record of that
context is held.

6.8 Memory System Order
=======================

The fabric arbitrates the units' requests onto the AXI ports and routes
responses by the class field of the ID. Memory may reorder transfers of
different IDs. The write-to-read orders that the design relies on are listed
in the table below.

==============================  ================================  ==============================================
Write                           Later access                      Guarantee
==============================  ================================  ==============================================
tail flush and evictions        list reader's table and chunk     the scan starts after ``tail_flush_done``, and
                                reads                             the first tile of a partial render reads its
                                                                  list after its own flush responses, with every
                                                                  list-writer write on one ID (section 5.5)
tile-table eviction             tail-cache refill of the tile     the victim buffer forwards until the write
                                                                  response
tile-table eviction             later eviction of the same tile   one victim entry per tile, one ID
table clear                     list writer's table reads and     the pass takes no input until every clear write
                                writes                            has its response (section 5.8)
stack spill, log writes         stack fill, log reads             entries stay on chip until the write response
list and vertex pages of a      new records and chunks written    the frees start after the list reader's last
partial render                  into the freed pages              read of the partial render (section 5.4)
stored bits                     next render's bitmap reads        render barrier
tile store of a partial render  later render's reload of the      the reload job waits for the store record of
                                tile                              its own context and tile (section 6.7)
pass k stores                   pass k+1 loads                    the load job waits for every store record of
                                                                  the other context (section 6.7)
final render's stores           software, the next pass of the    the pass is done only when every record of
                                same context                      its context has left
pass k stores                   pass k+1 stores to one address    in issue order, on the one render-target
                                                                  write ID
==============================  ================================  ==============================================

A render starts at the render barrier, and one start rule holds for every
render, final or partial, with or without a tile started ahead. A render
starts when all of the following hold:

- the render before it, of either context, has completed, so the store job
  of every tile has been taken and every stored-bit write has its response;
- the list reader has no read in flight and the ordering buffer holds no
  quad;
- the load and store unit reports ``jobs_idle`` (section 6.7).

Render-target write responses are not part of the rule. The stores that
still await them are covered by their store records, and every load job
that could read their bytes waits in the load and store unit for the
records that it conflicts with. The next render can therefore clear and
render its tiles while the previous stores complete. Every bitmap read of a
render, and the read of the stored bit of a tile started ahead, is issued
after the render before it has completed, so it sees every stored bit of
the renders before it.

A pass is done when its final render has completed, its pages have been
freed and every write response of its stores has returned, so its images are
complete when it is reported. When no render of the other context is
running, this is read from the whole back end being idle (``idle`` of the
load and store unit, the list reader and the ordering buffer). When the other
context is rendering, only the store records of the pass's own context are
awaited (``ctx_idle``), because that render started after every job of the
pass had left the unit. A pass is therefore
not held by the stores of the render that follows it (section 5.1 of the
passes chapter).

6.9 Back-end Budget
===================

The back-end target is 90% of peak pixels per clock on a full-screen opaque
pass at one sample, with one RGBA8 target, a clear load action and a 200-cycle
memory latency. The rate is the frame's pixels over the clocks from the first
quad issued to the last render-target write, on a 1920x1080 frame. It is
measured on one pass with no other pass binning, with
the shader model returning every quad 50 clocks after issue, which is the
shader latency of this specification. The figure at a 100-clock shader
latency is recorded beside it. The random latency of 1 to 400 clocks belongs
to the ordering tests. The figures of a
32x32 tile in such a pass are listed in the table below.

===============================  ============  ============
Figure                           Base          Wide
===============================  ============  ============
peak pixels per clock            4             8
slices per tile                  2             1
slots                            4             4
render clocks per tile           256           128
clocks per tile at 90%           284           142
per-tile overhead allowed        28            14
clear rows per tile              256           128
store beats per tile             256 of 16 B   128 of 32 B
===============================  ============  ============

The store of a tile fills the write channel for as many clocks as the tile
renders, so the store engine must keep the channel about 90% busy. With four
slots a tile's shader drain overlaps the next tile's render and the previous
tile's store. With two slots the drain would sit between render and store,
and at a 100-clock shader latency the back end would reach about 81% (Base)
and 68% (Wide) of peak. The list reader fetches each tile's list and records
while earlier tiles render, and with two primitives per tile it supplies
them well within the 256 (128) clocks of a tile.

A load action reads the same bytes that the store writes. A row of a 32x32
RGBA8 tile is 128 bytes, so 32 reads outstanding cover 20.5 bytes per clock
at a 200-cycle latency against the 16 that Base needs, and 64 cover 41
against the 32 that Wide needs.

The following rates are limits of the design and are not part of the
target:

- On the Base build's single port, render-target requests win arbitration
  and heap-side requests get every fourth grant when they wait. A render
  overlapped with binning at 0.9 triangles per clock can then fall to about
  75% of peak.
- On the Base build a pass with a load action shares the read channel with
  the list and vertex reads.
- Every primitive reads a 32-byte position record, two beats of the 128-bit
  heap read channel in either build, so the list reader delivers at most 0.5
  primitives per clock, and less on the Base build while render-target reads
  share the channel. The 128 entries of the record ring cover a 200-cycle
  latency at about 0.6 records per clock.
- A list advances by one chunk per memory round trip, at most 30 short
  entries per 200 cycles. The eight slots read eight lists at once, and the
  pool keeps about 18 chunks for each of the seven tiles behind the front,
  so a tile reaches the front with its list read ahead when its list is
  shorter than that and its turn comes at least its chain length in round
  trips after its slot was taken. The first tile of a render, and a tile of
  longer lists, is bounded by its own chain.

The figures above are design figures. The rates that ``make rates`` measured
on this pass are listed in the table below, in percent of peak pixels per
clock.

==========================  ============  ============
Shader latency              Base          Wide
==========================  ============  ============
50 clocks (target 90%)      95.6          91.9
100 clocks (recorded only)  95.6          88.3
==========================  ============  ============

In the Wide build the store of a tile takes longer than its render, because
the store engine spends a few clocks setting up each job besides its 128 row
reads, so at a 50-clock shader latency the store bounds the rate. At a
100-clock latency the slot round trip of clear, render, drain and store is
longer than four render times, so the walk waits for a loaded slot.

A tile shape below 32x32 is taken only when a 32x32 tile does not fit the
bank, so it needs more than half a bank and the pass has two slots. Such a
pass also blends more words per pixel. Blend takes one clock per sample and
32-bit word of every colour target for each quad group (section 6.6), which
bounds the pass at the peak pixel rate divided by that product. The rate
scenes of each smaller shape run a full-screen opaque pass with the memory at
a 200-cycle latency and the shader at 50 clocks. Target 0 (RGBA8, or RGBA16F
where noted) is cleared and resolved, and the other targets and a D24S8
attachment only add bytes, with don't-care actions.

With two slots, one tile renders in one slot while the other slot goes once
round its own trip. The trip of one tile, clock by clock from the end of its
render, is as follows:

1. The last quads return from the shader and the ordering buffer reports the
   tile drained, about 80 clocks after its last quad was issued at a 50-clock
   shader latency.
2. The store job is taken in the next clock. Every resolved group needs the
   sample rows of its words, one tile-buffer read per clock, and a resolve
   unit then needs 37 to 41 clocks for a 4-sample RGBA8 group. With four
   units a group leaves every ``max(rows, C / 4)`` clocks, where ``rows`` is
   samples times words and ``C`` the clocks of one unit. The resolved beats
   leave on the write channel while later groups are resolved, and
   ``st_done`` follows the last read.
3. The load job of the next tile is given the slot in the clock after
   ``st_done`` and writes one clear row per clock.
4. The list reader is given the tile (``go``) when its clear is done, and the
   first quad reaches blend about 90 clocks later.

The pass is bound by blend when the trip, drain plus store plus clear plus 90,
takes no more clocks than one render time ``R`` of the other slot. The figures
of each scene are listed in the table below. ``R`` is the blend clocks of one
tile, clear rows are those of target 0, groups are the resolve groups of one
tile (4 pixels in the Base build, 8 in the Wide build), and the trip uses
``C`` = 41 for every format, the 4-sample RGBA8 figure of the unit testbench.

=======  =====  =======  ==================  =====  =====  ======  ======  ============
Build    Tile   Samples  Colour targets      R      Clear  Groups  Trip    Bound px/clk
=======  =====  =======  ==================  =====  =====  ======  ======  ============
Base     32x16  4        RGBA8, RGBA16F      1,536  512    128     1,994   0.333
Base     16x16  4        RGBA8, 2 x RGBA16F  1,280  256    64      1,082   0.200
Base     16x8   4        4 x RGBA16F         1,024  256    32      754     0.125
Wide     32x16  4        RGBA8, 2 x RGBA16F  1,280  256    64      1,082   0.400
Wide     16x16  8        RGBA8, 2 x RGBA16F  1,280  256    32      754     0.200
Wide     16x8   8        RGBA8, 3 x RGBA16F, 1,024  128    16      462     0.125
                         RGBA8
Wide     8x8    8        8 x RGBA16F         1,024  128    8       426     0.062
=======  =====  =======  ==================  =====  =====  ======  ======  ============

By this account only the Base 32x16 scene is bound by its slot round trip,
at about 1,536 / 1,994 (77%) of its blend bound, because its 512 clear rows are
written one per clock. A clear of every slice of the attachment at once would
take 128 clocks and is not part of this release. The other scenes should
reach their blend bound less the drain of the ordering buffer between tiles.
The rates that ``make rates`` measured are listed in the table below.

=======  =====  ============  ==========  =========
Build    Tile   Bound px/clk  px/clk      Of bound
=======  =====  ============  ==========  =========
Base     32x16  0.333         0.241       72.2%
Base     16x16  0.200         0.151       75.3%
Base     16x8   0.125         0.097       77.6%
Wide     32x16  0.400         0.311       77.8%
Wide     16x16  0.200         0.148       74.0%
Wide     16x8   0.125         0.110       87.9%
Wide     8x8    0.062         0.055       88.2%
=======  =====  ============  ==========  =========

With one resolve unit the same scenes reached 29.6%, 48.9% and 56.3% (Base)
and 49.0%, 68.4%, 84.1% and 92.6% (Wide) of their bound. The Base 32x16
scene is within 5 points of its trip account. The other scenes fall 12 to 26
points below their bound although their trips are shorter than ``R``, so the
account misses a loss of about 150 to 400 clocks per tile that was not
located. The Wide 8x8 scene lost 4.4 points with the four resolve units. The
same RTL built with one resolve unit measured 92.6% on it, so the loss comes
with the faster store, but its mechanism was not located either. The unit testbench resolves a 32x32
4-sample RGBA8 tile in 2,815 clocks (Base) and 1,531 clocks (Wide) from job
to idle, against 10,482 and 5,358 with one unit.

The 8x8 shape occurs only in the Wide build, because the Base build holds at
most 144 bytes per pixel and an 8x8 tile is taken above 256. These passes
consume one tile per 1,100 to 2,200 clocks, far below what the scan supplies,
and their rates did not change when the scan went from 16 to 32 table reads
and vertex fetch from 32 to 64 record reads. With two slots the store and
clear of one tile overlap only the render of the other (section 6.1).

Small primitives were measured by ``make rates`` on two scenes, each with
the memory at a 200-cycle latency and the shader at 50 clocks. The first
holds 4,096 triangles of one quad each, two in every quad of a 128x64 frame,
so each of its eight 32x32 tiles holds 512 entries in about 19 chunks. The
second holds 1,024 triangles of 8 pixels, two in every 8x2 block of a 128x64
frame, so each of its eight tiles holds 128 entries. The design
goal for such scenes is a rate set by the rasterizer's cost per primitive.
It is not a target of the specification. The measured rates are listed in
the table below, in triangles per clock.

=========================  ======  ======
Scene                      Base    Wide
=========================  ======  ======
one-quad triangles         0.248   0.298
8-pixel triangles          0.119   0.183
=========================  ======  ======

Where the clocks of these scenes go was found from a trace of the list
reader's and the rasterizer's handshakes, taken on the same scenes and
settings. The window runs from the first primitive that leaves the list
reader to the last ``tile_end``, which is about 500 clocks shorter than the
window of ``make rates`` because it leaves out the shading, blend and store
of the last tile. A triangle on a tile border is binned into both tiles, so
the one-quad scene holds 4,419 entries and the 8-pixel scene 1,251. The
account is listed in the table below.

=====================  ======  ============  ============  ==================
Scene                  Build   First tile,   Later tiles,  Later tiles,
                               clocks        clocks        clocks per entry
=====================  ======  ============  ============  ==================
one-quad triangles     Base    3,676         12,360        3.16
one-quad triangles     Wide    3,674         9,727         2.49
8-pixel triangles      Base    729           7,110         6.33
8-pixel triangles      Wide    732           4,404         3.92
=====================  ======  ============  ============  ==================

The seven later tiles are bounded by the rasterizer's walk. The walk had a
primitive in every clock of them except 2 (Base) and 20 (Wide) clocks at the
start of the second tile, the list reader's output waited on
the rasterizer's ready for 8,357 of the 12,360 clocks (one-quad, Base), and
setup was held only because the plane queue waited behind the walk. The walk
costs the blocks of a primitive's box that its edges do not exclude, plus a
clock for each row without any (section 6.3), and the figures above are that
cost for these triangles. The walk's own output was never held in either
scene, so depth, blend and the ordering buffer take no part in the bound.
The position record reads take two beats of the heap read channel per
entry, 0.63 beats per clock at the one-quad rate of the later tiles. The
ring head waited for a record in only 66 (Base) and 135 (Wide) clocks, all at
the start of the second tile, whose chain completed about 170 clocks after it
reached the front. Every tile from the third on had its whole list in the
pool when it reached the front.

The first tile is bounded by its own chain. In the one-quad scene its list
is 19 chunk reads, the head and the tail in the first round trip and 17
chain chunks after it, at about 210 clocks per round trip. The walk waited
for its entries for 2,051 (Base) and 2,401 (Wide) of its 3,676 clocks, which
is 13% and 18% of the window. In the 8-pixel scene the first tile reads 5
chunks, and the walk waited for it for 113 (Base) and 320 (Wide) clocks. The
first tile's list cannot be read earlier inside the list reader. Its table
entry is complete only when binning of the pass has ended, the scan starts
with the render, and every chain chunk's address is known only from the
chunk before it. Following more lists at once or reading records earlier
changes nothing for the first tile, and the later tiles are already read
ahead. No list-reader change was therefore made for these scenes. Removing
the clocks in which the walk waited for the first tile from the window would
give about 0.28 (Base) and
0.36 (Wide) one-quad triangles per clock, an estimate from this account that
was not measured.

6.10 Limits of This Release
===========================

The RTL of this release follows this chapter. The limits of this release
that were found by measurement or by its design figures are listed below.

- A list advances by one chunk per memory round trip, and the chunk format
  names no chunk ahead of its link other than the tail. The first tile of a
  render, and a tile whose list is longer than the pool keeps for it, is
  bounded by its chain (section 6.9). One-quad triangles render at 0.248
  (Base) and 0.298 (Wide) triangles per clock, and 8-pixel triangles at 0.119
  and 0.183 (``make rates``). Every tile after the first is bounded by the
  rasterizer's walk, at 3.16 (Base) and 2.49 (Wide) clocks per one-quad
  entry. The walk waits for the first tile's chain for 13% (Base) and 18%
  (Wide) of the one-quad window, and the list reader cannot shorten that
  chain without a change of the chunk format.
- Full-screen passes in tiles smaller than 32x32 reach 72.2% to 88.2% of
  their blend bound (section 6.9, ``make rates``). The Base 32x16 pass is
  bound by its slot round trip, in which the clear writes one row per clock.
  A clear of every slice of an attachment at once is not built. The loss of
  the other shapes beyond their trip account was not located.
- The scan passes over tile-table entries of tiles above the tail store at
  up to 32 per memory round trip, about 0.15 per clock at a 200-cycle
  latency. Store tiles are taken as the flush progress passes them, and a
  partial render that visits ten tiles of a 1920x1080 frame in 32x32 tiles
  reached its last tile 10,285 cycles after the fence (``make rates``).
