.. ============================================================================
.. units.rst : unit interfaces inside tpz_core
.. ============================================================================

======================
4 Unit Interfaces
======================

The units inside ``tpz_core`` are connected by name, with the types of
``tpz_pkg`` and, for the binning path between setup and the walker,
``tpz_bin_pkg``. This chapter gives the rules of each connection. The ports
themselves are listed in each module and in ``tpz_core``.

4.1 Handshakes
==============

Every stream uses valid and ready. A transfer takes place in a clock where
both are high. Valid never depends on ready in the same clock, and once
valid is asserted the payload is held stable until the transfer. Signals
named as pulses (``commit``, ``fence``, ``replay``, ``free_done`` and the
like) are high for exactly one clock per event. Every unit holds its ready
outputs low while it is in reset.

4.2 Binning path
================

Setup and the sequencer
-----------------------

Setup takes input beats for the context on ``bin_ctx`` while ``bin_enable``
is high and the replay buffer has room. Every accepted beat is written into
the replay buffer. When setup accepts an end-of-pass marker it pulses
``eop_accepted`` and takes no further beat until ``bin_enable`` has been low
for at least one clock and is raised again, normally for the other context.

A ``fence`` pulse stops input at once. Setup discards every beat in its own
pipeline behind the replay buffer, and the sequencer pulses ``pipe_flush`` to
the walker and the list writer in the same clock, so nothing in flight is
written. ``drained`` is high while setup's pipeline is empty. A ``replay``
pulse sends every replay-buffer entry again from the oldest, after which
setup takes input again while ``bin_enable`` is high.

While an end-of-pass marker is uncommitted setup takes no further input beat.
``eop_accepted`` pulses only for a marker taken from the input, never for a
replayed one, and ``drained`` also covers replay reads. While ``bin_drop`` is
high, setup empties its replay buffer, flushes its pipeline, and takes and
drops input beats up to and including the pass's marker, pulsing
``eop_accepted`` on it. Triangle beats dropped this way still count in the
triangle counter.

``oldest_*`` describe the oldest replay-buffer entry (``oldest_valid`` low
when the buffer is empty). ``last_commit_*`` describe the last triangle of
the current pass that was committed. Each ``commit`` pulse from the list
writer releases the oldest entry.

Walker and list writer
----------------------

The walker sends ``bin_entry_t`` items in primitive order. A triangle gives
one item per binned tile, with ``last`` set on the final one. A triangle
that setup culled, or that hits no tile, gives one item with ``no_tile`` and
``last`` set. An end-of-pass marker gives one item with ``eop``,
``no_tile`` and ``last`` set.

The list writer pulses ``commit`` once per item with ``last`` set, when
every entry of that primitive is in the tail cache. For an ``eop`` item it
first writes back every tail-cache line of the context and waits for every
write response, then pulses ``eop_done`` and ``commit`` together.
``tail_flush`` asks for the same write-back without an end of pass, and
``tail_flush_done`` is pulsed when its responses are in. ``idle`` is high
when no item is in flight and no write is outstanding.

A table entry whose epoch differs from ``epoch[ctx]`` is an empty list. The
sequencer pulses ``epoch_change`` after it advances an epoch, which clears
the eviction filter.

``lpage_req`` is held with ``lpage_ctx`` until one clock of ``lpage_gnt``
(with the page on ``lpage``) or ``lpage_fail``.

Heap manager
------------

``overflow[ctx]`` is high while the free count is below the low watermark
(ignored while ``low_mark_off`` is high) or after an allocation for that
context found the stack empty, until pages are next freed. ``resume_ok`` is
high while the free count is at or above the resume watermark.

Free requests are taken one at a time. ``FREE_LIST_ALL`` frees the list-page
log, ``FREE_VERTEX_ALL`` the vertex-page log, ``FREE_VERTEX_TO`` the vertex
log entries logged before the first entry equal to ``keep_page``, and
``FREE_CONTEXT`` both logs. ``free_done`` is pulsed when every page of the
request is back on the stack and every memory write of it has been
acknowledged.

The page port grants a page for a request whose pass is bound to context
``c`` only while ``ctx_bound[c]`` is high and ``ctx_hold[c]`` is low. While
``ctx_abort[c]`` is high a request for that pass is answered with
``PAGE_ABORTED`` and no page. ``ctx_port_open[c]`` is high in BOUND, BIN
and a table clear before binning, and only such a context is granted a page.
``ctx_port_wait[c]`` is high in BIN, WAIT_OLDER, FENCE, PARTIAL, FREEING and
a table clear within a flush, and only a request of such a context waits at
the head of the port. Any other request that cannot be granted, including
one for a pass that is not bound, is answered with ``PAGE_RETRY`` and no
page.

4.3 Render path
===============

Scan and tile hand-off
----------------------

A render of context ``render_ctx`` starts with one ``scan_cmd_t``. The list
reader reads the tile table in increasing tile index (row-major, tile index
``tile_y * tiles_x + tile_x``) and sends one ``tile_found_t`` per tile to
visit, with ``last`` on the final one. A final render visits every tile of
the frame. A partial render visits only tiles with entries below
``fence_seq``. ``has_list`` is set when the tile's list holds at least one
entry that passes the fence filter.

The sequencer answers each found tile with one ``go`` in the same order,
carrying the tile's slot. After the ``go`` the list reader sends the tile's
primitives in sequence order, each with that slot, and then one item with
``tile_end`` set. A tile without a list gets a ``go`` too, and sends only its
``tile_end``. The list reader may read chunks and vertex records of found
tiles before their ``go``. ``scan_done`` is pulsed after the last found tile
is taken, or with no tile when a partial scan finds none.

``scan_cmd_t`` also carries ``first_valid``, ``first_tile`` with its
coordinates ``first_x`` and ``first_y``, ``skip_valid`` and ``skip_tile``. A command with ``first_valid`` set names the tile that a
partial render starts ahead of the scan, and the sequencer sends it only after
that tile's flush writes have their responses. The list reader then reads only
that entry and sends one ``tile_found_t`` with ``last`` clear. The next
command of the render has ``skip_valid`` set and follows the first at once.
The list reader sends no ``tile_found_t`` for ``skip_tile``, and it reads a
tile's entry only when the tile is ready, as given by the list writer's flush
progress and ``tail_flush_done`` (passes chapter, section 5.5). The
sequencer shows ``tail_flush_done`` to the list reader as ``scan_open``,
which is high during a final render and a plain partial scan, and for a
render started with a tile ahead from the clock after ``tail_flush_done``.
The list writer's ``flush_group`` and ``flush_progress`` go to the list
reader directly.

Rasterizer, depth and ordering buffer
-------------------------------------

The rasterizer sends quads that have any covered sample, ``cov[pixel]
[sample]``, pixel order (0,0), (1,0), (0,1), (1,1) inside the quad. In the
Wide build a beat holds up to two quads, which are always the two halves of
one aligned 4x2 block. A ``tile_end`` item passes through every stage as a
beat with ``valid[0]`` set and ``quad[0].tile_end`` set, in order with the
quads of its slot.

In early mode depth and stencil are tested and written before the ordering
buffer, and a quad whose coverage becomes empty is dropped. In late mode the
early stage only forwards quads.

The ordering buffer sends every quad to the shader cores with a tag and
accepts every result on arrival. It retires a quad only when its result is
complete and every older quad at the same position of the same slot has
completed its write-back (``wb_done``). A retired quad leaves as one beat
per colour target, ``target`` 0 upwards, with ``last`` on the final beat; a
pass with no colour target gives one beat. When a ``tile_end`` has been
issued and every quad of that slot before it has completed its write-back,
the ordering buffer pulses ``drained`` with the slot.

Late depth tests the first beat of each quad in late mode, and in either
mode clears the coverage of discarded pixels. Blend pulses ``wb_done`` with
the tag once the tile-buffer write of the quad's last beat has been issued.

Tile buffer
-----------

The tile buffer has ``NUM_SLICES`` slices of ``SLICE_ROWS`` rows, each row
one sample-lane group (``LANES`` words of 32 bits). Slices
``0 .. SLICES_PER_BANK-1`` form bank 0 and the rest bank 1. Slot ``s``
starts at slice ``(s mod 2) * SLICES_PER_BANK + (s div 2) * slot_slices``.
Attachment ``a`` (colour targets ``0 .. MAX_TARGETS-1``, depth and stencil
``MAX_TARGETS``) of a slot starts at the slot's first slice plus
``att_base[a]``.

Inside an attachment, the row of word ``e`` of sample ``s`` of quad group
``g`` is ``((g * S + s) * E + e)``, where ``S`` is the sample count, ``E`` is
one for 32-bit formats and two for RGBA16F (low word first), and the row
splits into slice ``row div SLICE_ROWS`` and address ``row mod SLICE_ROWS``.
A quad group is ``LANES`` pixels: one quad in the Base build and an aligned
4x2 block in the Wide build. Groups are numbered in raster order inside the
tile. Lane ``l`` holds pixel ``l`` of the group, in quad pixel order, with
the left quad's pixels in lanes 0 to 3 in the Wide build.

Every sample word holds the attachment's memory format for one sample:
RGBA8, RGB10A2, R32F and D32F as their 32-bit words, D16 in bits 15:0, S8 in
bits 7:0, and D24S8 with depth in bits 23:0 and stencil in bits 31:24.

Read data returns ``TB_RD_LAT`` clocks after the request. A read issued in
the clock after a write to the same row returns the new data. The
partitioning guarantees that depth, blend and load/store never use the same
slice in one clock, and the tile buffer asserts this.

Load, store and the sequencer
-----------------------------

A load job fills every attachment of its slot according to the pass's load
actions, or from memory with full samples when ``reload`` is set, and
``ld_done`` is pulsed with the slot when the slot is ready to render. A store
job writes every attachment according to the store actions, or full samples
when ``partial`` is set, and ``st_done`` is pulsed with the slot when every
row has been read out of the tile buffer, so the slot may be reloaded.
``jobs_idle`` is high when no job is active and every strip of every store
has left the staging RAM. ``idle`` is high when, in addition, no write burst
is unsent and no write response is outstanding, and ``ctx_idle[c]`` is high when no
store record of context ``c`` is held (render chapter, section 6.7). Only
pixels inside the frame are read or written.

The pass descriptor and partition must be stable from the clock before a job
is accepted until the job is done, because the tile shape and frame clip are
taken from a copy registered one clock ahead. The sequencer meets this
because ``render_ctx`` changes only when a render starts, a render starts
only on ``jobs_idle``, and the first job of a render waits for a found tile
from the list reader. A strip carries its context and burst addresses when
it leaves the staging RAM, so the write-out that continues after a render
start reads nothing from the descriptor.

4.4 Memory clients
==================

Each memory client drives the full AXI ID, ``{class, sub-ID}``, with its
own traffic class. Clients keep their bursts INCR, inside one 4 KB page, and
at the full data width of their port. The fabric routes each response by
the class field of its ID. Every client reports an ``SLVERR`` or ``DECERR``
on ``err_o`` for one clock, with the address of the burst.

A client presents each write address without waiting for its write data to
be accepted, because the fabric passes write data strictly in the order of
the addresses it has granted.
