.. ============================================================================
.. overview.rst : design overview and builds
.. ============================================================================

============
1 Overview
============

Topazolite-TBR bins screen-space triangles into per-tile lists in a paged
parameter heap in memory, then renders the frame one tile at a time in an
on-chip tile buffer and writes the result to the render targets. The geometry
stage supplies triangles and writes their vertex position records into heap
pages that it obtains from the block's page port. The shader cores receive
quads and return colours. When the heap runs short in the middle of a pass the
block fences the input, renders and stores every tile that has entries below
the fence, frees the list pages and replays the fenced triangles, and the
final image is bit-identical to one rendered with an unlimited heap.

1.1 Block diagram
=================

The units and the main data paths are shown below.

.. code-block:: text

    tri_i ──> setup ──> walker ──> list writer ──> heap manager <── page port
                ^ replay               │ tail store     │ free-stack cache
                │                      v                v
             pass sequencer <────── AXI fabric ───────> m_axi (Base) / m_axi_hp, m_axi_rt (Wide)
                │ tile jobs            ^        ^
                v                      │        │
      list reader ──> rasterizer ──> depth (early) ──> ordering buffer ──> quad_o
                                                            ^ result_i
      load/store <──> tile buffer <── blend <── depth (late)
    APB4 ──> registers and pass queue ──> every unit, irq_o

1.2 Builds
==========

A build is chosen by its file list (``rtl/tpz_base.f`` or ``rtl/tpz_wide.f``),
which names one of two configuration packages, both called ``tpz_cfg_pkg``.
The figures of the two builds are listed in the table below.

===================================  ======================  ===========================
Figure                               Base                    Wide
===================================  ======================  ===========================
AXI4 managers                        one of 128 bits         128-bit heap, 256-bit render
                                                             target
Pixels per clock at one sample       4 (one quad)            8 (two quads, a 4x2 block)
Tile tests per clock                 4                       8
Colour targets                       0 to 4                  0 to 8
Samples per pixel                    1, 2, 4                 1, 2, 4, 8
Tile buffer                          2 banks of 32 KB        2 banks of 64 KB
Slices per bank                      16 of 128 x 128 bits    16 of 128 x 256 bits
Quads in flight to the shaders       256                     256
Render-target reads outstanding      32                      64
Tiles in flight in the tile buffer   up to 4                 up to 4
===================================  ======================  ===========================

1.3 Units
=========

The units of ``tpz_core`` are listed in the table below.

=====================  ==========================================================
Module                 Function
=====================  ==========================================================
tpz_regs               APB4 slave, descriptor staging, 4-entry pass queue,
                       context binding, tile shape and slice partition, error
                       capture, interrupt, counters
tpz_setup              triangle input, replay buffer, scissor and frame clip,
                       edge equations, bounding box, culling
tpz_walker             exact edge-versus-tile tests, coarse 4x4-tile pass
tpz_list_writer        tail store, look-ahead queue, tail cache, victim buffer,
                       delta-coded entries, 64-byte chunks, tile table
tpz_heap               free-page stack and its cache, page logs, accounting,
                       watermarks, page port
tpz_pass_seq           pass life cycle, fence, partial flush and replay, stored
                       bitmap, load and store selection, tile and slot scheduling
tpz_list_reader        tile scan, list prefetch and decoding, fence filter,
                       vertex fetch
tpz_raster             edge and depth-plane setup, fill rule, sample positions,
                       quad generation
tpz_depth              early and late depth and stencil tests
tpz_order              256 tags, result store, per-position retire order
tpz_blend              binary32 blending, format conversion, write masks
tpz_tile_buffer        two banks of 1R1W slices
tpz_ldst               clear, load, store and resolve burst engine
tpz_axi_fabric         arbitration onto the AXI ports, response routing
=====================  ==========================================================

1.4 Clock, reset and timing budget
==================================

The block has one clock at 333 MHz (3.0 ns) on ASAP7 and one asynchronous
active-low reset, released through a synchronizer. A pipeline stage holds at
most one 32-bit add with its multiplexers, or one 16x16 multiply. Wider
multiplies and binary32 operations are split over several stages.
