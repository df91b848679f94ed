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
free. The store's write responses are tracked by the load/store engine, and
the next render starts only after they are all in (section 5.1).

6.2 List Reader
===============

The list reader scans the tile table of ``render_ctx`` in increasing tile
index. It reads the first 16 bytes of each entry (epoch, head and tail chunk,
first sequence number and tail offset), with 16 table reads in flight. A tile
is visited in a final render whatever its entry holds, and in a partial
render only when the entry's epoch is current and its first sequence number
is below ``fence_seq``. Up to 16 visited tiles wait for their slot grant.

Four lists are fetched in parallel, each with two chunk buffers, so a tile's
lists are read ahead of its ``go``. A chunk is read as one 64-byte burst, and
its link is known only when it arrives, so each list advances by one chunk
per memory round trip. The decoder takes entries one per clock, stops a chunk
at a 0x00 pad byte, at the payload end or at the tail offset, and in a
partial render drops entries at or above ``fence_seq``. Each remaining entry
starts a 32-byte position record read, with 32 records in flight. Chunk
reads and record reads each use one ID, so they return in issue order. Each
primitive leaves as a ``raster_prim_t`` with its slot, followed by one
``tile_end`` per tile.

A failed read is reported on ``err_o`` and aborts the pass (section 5.7). A
primitive whose record read failed is dropped, and its tile still ends
normally.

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
per sample. The read-modify-write pipeline has four stages (R0 read, R1 wait,
R2 test, R3 write), and a read takes the newest of the three rows ahead of it
that wrote the same row. Early depth holds a quad while an older quad at the
same position is still in this pipeline.

6.5 Ordering Buffer
===================

The ordering buffer issues each quad to the shader cores with an 8-bit tag,
256 tags in all, through a 3-entry issue queue. It keeps, per tag, the quad's
position, coverage, depth plane and primitive data, and per quad position
and slot the youngest quad in flight there. A new quad is linked behind that
youngest quad. Every result beat is accepted on arrival into a result store
that holds one output per tag and colour target. A quad retires under the
rule of section 4.3, one group per clock (one quad in Base, two in Wide), and
leaves as one beat per colour target. In the Wide build lane l holds the
quads at positions with ``pos mod 2 = l``, and a group whose quads are all
ready is preferred, so the two halves of a 4x2 block retire together.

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
been read, and ``idle`` stays low until every write response has returned.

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
tile stores, stored bits        next render's reloads and bitmap  render barrier
                                reads
pass k stores                   pass k+1 loads                    render barrier
==============================  ================================  ==============================================

A render starts only at the render barrier. The render before it, of either
context, must have completed, and a render completes only when the store of
every tile has freed its slot and every stored-bit write has its response.
The back end must also be idle, with no job in the load and store unit, no
render-target write awaiting its response, no read in the list reader and no
quad in the ordering buffer. The one exception is a partial render that
starts with a tile ahead of the scan whose stored bit is clear, which does
not wait for render-target write responses (section 5.5). Every bitmap read
of a render, and the read of the stored bit of a tile started ahead, is
issued after the render before it has completed, so it sees every stored bit
of the renders before it.

6.9 Back-end Budget
===================

The back-end target is 90% of peak pixels per clock on a full-screen opaque
pass at one sample, with one RGBA8 target, a clear load action and a 200-cycle
memory latency. It is measured on one pass with no other pass binning, with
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
- A tile's list advances by one chunk per memory round trip, at most 30
  short entries per 200 cycles, so a tile with many small primitives is
  bounded by the list reader.

The figures above are design figures. The rates that ``make rates`` measured
on this pass are listed in the table below, in percent of peak pixels per
clock.

==========================  ============  ============
Shader latency              Base          Wide
==========================  ============  ============
50 clocks (target 90%)      95.6          92.0
100 clocks (recorded only)  95.6          88.8
==========================  ============  ============

In the Wide build the store of a tile takes longer than its render, because
the store engine spends a few clocks setting up each job besides its 128 row
reads, so at a 50-clock shader latency the store bounds the rate. At a
100-clock latency the slot round trip of clear, render, drain and store is
longer than four render times, so the walk waits for a loaded slot.

6.10 Limits of This Release
===========================

The RTL of this release differs from this chapter in the points listed
below.

- The per-tile minimum and maximum depth is not kept, so no quad is rejected
  by it.
- The scan keeps 16 table reads in flight, which allows about 0.08 tiles per
  clock at a 200-cycle latency. Tiles that render in fewer than about 12
  clocks (8x8 tiles in the Wide build) are then bounded by the scan. This
  figure is derived from the queue sizes and has not been measured.
- Vertex fetch keeps 32 record reads in flight, which allows about 0.16
  primitives per clock at a 200-cycle latency. This figure is derived from
  the queue sizes and has not been measured.
