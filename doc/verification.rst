.. ============================================================================
.. verification.rst : reference model, scene files and checks
.. ============================================================================

================
8 Verification
================

The top-level testbench is checked against a transaction-level reference
model written in Python and NumPy (``dv/model/tpz_model``). The model is
written from the numerics chapter and the register map alone. It renders
every pass of a scene into memory images and computes the render-target
byte count, and the checker compares both with what the testbench dumps.

8.1 Flow
========

A scene is a JSON file in ``dv/tests/cases``. The generator runs the model
and writes the stimulus and the expected images into an output folder, the
testbench runs the stimulus with ``+SCENE_DIR`` set to that folder, and the
checker compares the results.

.. code-block:: text

   python3 dv/model/gen_scene.py dv/tests/cases/NAME.json --build base --out DIR
   (testbench run with +SCENE_DIR=DIR)
   python3 dv/model/check_scene.py DIR

The checker prints ``NAME: N passed, M failed`` and exits with 1 on any
failure, including a missing or unparsable file. The files in the folder
are listed in the table below. Addresses and data are hexadecimal without a
prefix.

.. table:: Scene folder

   =============  ==========  ==================================================
   File           Written by  Contents
   =============  ==========  ==================================================
   apb.txt        generator   software program (``W``, ``R``, ``POLL``, ``END``)
   geom.txt       generator   triangles per pass (``PASS``, ``T``, ``EOP``)
   mem_init.txt   generator   initial surface contents, ``addr word32``
   dump.txt       generator   regions to dump, ``D addr bytes``
   plusargs.txt   generator   testbench plusargs, one per line
   expect.txt     generator   expected words, ``addr word32 mask32``, with
                              a count after it for a run of equal words
   scene.json     generator   copy of the scene
   meta.json      generator   build, addresses and the unfenced byte count
   mem_out.txt    testbench   every dumped word, ``addr word32``, or
                              ``addr word32 count`` for a 4 KB page of equal
                              words
   apb_log.txt    testbench   every register read, ``addr data``
   tb_status.txt  testbench   ``PASS`` or ``FAIL reason``, and the cycle count
   =============  ==========  ==================================================

8.2 Scene Format
================

A scene names its surfaces (render targets in memory) and its passes. The
top-level fields are listed in the table below. Every field other than
``name``, ``surfaces`` and ``passes`` is optional, and an unknown field is an
error.

.. table:: Scene fields

   ===============  ===========================================================
   Field            Meaning
   ===============  ===========================================================
   name             short scene name, used in the checker's summary line
   description      one line of text
   builds           builds the scene runs in (default ``["base", "wide"]``)
   heap             ``pages`` (a count or ``"unlimited"``), ``low_mark``,
                    ``resume_mark`` and ``vertex_cap`` (defaults 4, 8 and 4),
                    and ``packed``, which places the bookkeeping regions on
                    64-byte lines with a table or bitmap after each page log
   plusargs         testbench plusargs by name, for example ``{"MEM_LAT": 200}``
   shade_alpha      ``false`` forces the shader's alpha to 1.0 (default true)
   shade_discard    ``true`` enables shader discards (default false)
   fence_log_reads  reads of ``REG_FENCE_LOG`` at the end (default 16)
   depth_rejects    ``exact`` compares ``DEPTH_REJECTS`` with the model's
                    count, and ``nonzero`` also requires that count to be
                    above zero
   error            one bus error: ``class``, ``nth`` burst of that class
                    (counted after heap initialization with
                    ``after_heap_init``), ``resp``, the read ``beat`` that
                    alone carries it (default every beat) and the aborted
                    ``pass`` or passes, followed by a clean pass that is
                    submitted once they are done, or at once with
                    ``next_bound``
   counter_clear    a ``CTRL[1]`` write ``idle`` clocks after the last
                    submission (a count, or one per build), in the render of
                    ``pass``, which must move no render-target byte. Only
                    the rejections of later passes are compared, or with
                    ``before_last`` at least one and at most all of that
                    pass's own are expected on top of them.
   heap_refused     ``HEAP_PAGES`` of a first initialization that must be
                    refused (above 2^20), before the one that is used
   heap_reinit      ``HEAP_PAGES`` of a first initialization. Once it is
                    ready and the block idle (``STATUS`` 0x88),
                    ``HEAP_PAGES`` is rewritten with the scene's page count
                    and the heap initialized again
   queue_race       seven passes: six submitted at once, then the seventh
                    ``idle`` clocks later (a count, or one per build), which
                    must be ``refused`` (default) and is submitted again, or
                    accepted. With ``after`` (a ``class`` and ``nth``) the
                    seventh descriptor is staged first, and the idle clocks
                    count from the design's taking of that burst's response
   aim              a response sent in a chosen clock (testbench section
                    9.10): the ``class`` and ``nth`` burst whose response is
                    held, the ``pass`` and ``triangle`` (an index, negative
                    from the end) whose beat times it, and the ``delay`` in
                    clocks (a count, or one per build)
   fence_cover      fence cases the fence log must show, each of ``any``,
                    ``first``, ``last``, ``after_last``, ``multi_tile``,
                    ``both_contexts`` and ``repeat``, or ``CASE@P`` for the
                    case in pass P alone
   no_rt_traffic    ``true`` when the model moves no render-target byte in
                    the whole scene, which the checker otherwise refuses
   reset            a reset in mid-traffic: ``after_pass``, ``wait``
                    (``done``, ``submitted``, ``flush`` for the start
                    of the first partial render, or ``init`` for heap
                    initialization before any submission), ``final_of`` (idle
                    clocks count from that pass's final render), ``idle``,
                    ``cycles``, ``in_access`` (reset inside an APB read),
                    ``check_state`` (read the reset values of section 2.2,
                    and with ``zero`` every register of section 2.7 as
                    zero), ``busy`` and ``first`` (ports that must carry
                    traffic at the reset and in the first clock after it)
   surfaces         surfaces by name, see below
   passes           passes in submission order, see below
   ===============  ===========================================================

An unlimited heap is sized by the generator to hold the lists and vertex
records of every pass of the scene at once, with a margin, so no pass should
fence.

Surfaces
--------

The fields of a surface are listed in the table below. The pitch is the
row's bytes rounded up to 64, plus ``pitch_pad``.

.. table:: Surface fields

   =========  ==============================================================
   Field      Meaning
   =========  ==============================================================
   format     RGBA8, RGB10A2, RGBA16F, R32F, D16, D24S8, D32F or S8
   width      pixels per row
   height     rows
   samples    samples per pixel (default 1)
   init       ``{"seed": n}`` random bytes, or ``{"fill": "hex"}`` one
              pixel value repeated. Without it the surface is not written
              to memory and its bytes are undefined.
   pitch_pad  extra bytes per row, a multiple of 64 (default 0)
   dump       ``false`` leaves the surface out of the dump and the image
              check, for frames too large to dump. Such a surface has no
              ``init`` and is never loaded or resolved.
   =========  ==============================================================

Passes
------

The fields of a pass are listed in the table below. The pass identity is its
index in ``passes``, which matches the order of submission from reset.

.. table:: Pass fields

   ================  ==========================================================
   Field             Meaning
   ================  ==========================================================
   frame             ``[width, height]`` in pixels
   samples           1, 2, 4 or 8 (default 1)
   cull              ``none``, ``cw`` or ``ccw`` (default ``none``)
   front_ccw         counter-clockwise triangles are front-facing
   scissor           ``[x0, y0, x1, y1]``, maxima exclusive (default off)
   sample_pos        ``[[sx, sy], ...]`` in 1/16 pixel (default table below)
   blend_const       four numbers, or binary32 bits as hex strings
   targets           colour targets, in order
   depth             depth and stencil attachment
   triangles         list of three ``[x, y, z]`` vertices, or objects with
                     ``v`` and ``seq``
   random_triangles  ``count``, ``seed``, ``size`` range, ``z`` range and
                     ``area`` rectangle, appended after ``triangles``
   seq_start         first sequence number (default 0)
   seq_step          sequence step (default 1)
   submit_idle       idle clocks of the program before the pass is submitted,
                     a count or one per build (default 0)
   epoch             ``EPOCH`` of the pass's context, hex, written before
                     submission
   table_moved       a new tile-table base for the pass's context, written
                     before submission
   check_epoch       ``EPOCH`` of the context read once the pass is done
   table_clear       ``none`` or ``some``: ``BITMAP``-class write bursts into
                     the context's tile table while the pass runs
   geometry          how the geometry stage produces the pass on the page
                     port, see below (default one request before each full
                     page)
   ================  ==========================================================

The fields of ``geometry`` are listed in the table below. They change only
the order and time of page requests, records and markers, which stay within
section 2.4 of the interface specification, so the expected images do not
depend on them.

.. table:: Geometry fields of a pass

   ================  ==========================================================
   Field             Meaning
   ================  ==========================================================
   records_per_page  position records written to each vertex page, 1 to 128
                     (default 128)
   pages_ahead       pages asked for the pass before its first record, back
                     to back, or ``"held"`` to ask one at a time until a
                     request is held on the port. A request answered
                     ``PAGE_RETRY`` is asked again and is not held. Records
                     fill these pages in grant order.
   pages_after       ``[k, n]``: n pages asked back to back once the first k
                     triangles of the pass are taken, ahead of the next
                     record
   start_after       the pass starts once this many triangles of the pass
                     before it are written, and that pass goes on after this
                     pass's marker is queued. Its beats are still presented
                     after the older marker.
   hold_marker       the marker waits until a later page request is held or
                     answered ``PAGE_RETRY``, then this many clocks
   ================  ==========================================================

Coordinates are in pixels and are rounded to the nearest 1/256 pixel (ties
to even). A depth is a number, rounded to binary32, or exact bits as a hex
string (``"3f000000"``). Sequence numbers must increase.

The default sample positions are listed in the table below.

.. table:: Default sample positions

   =======  ==================================================================
   Samples  Positions ``(sx, sy)``
   =======  ==================================================================
   1        (8, 8)
   2        (4, 4) (12, 12)
   4        (6, 2) (14, 6) (2, 10) (10, 14)
   8        (9, 5) (7, 11) (13, 9) (5, 3) (3, 13) (1, 7) (11, 15) (15, 1)
   =======  ==================================================================

The fields of a colour target are listed in the table below.

.. table:: Target fields

   ==========  ===============================================================
   Field       Meaning
   ==========  ===============================================================
   surface     surface name, with the pass's sample count
   load        ``clear``, ``load`` or ``dontcare`` (default ``clear``)
   store       ``store``, ``resolve`` or ``dontcare`` (default ``store``)
   resolve     single-sample surface of the same format, for ``resolve``
   clear       memory-format bits as hex, or four channel values
   write_mask  letters of ``rgba`` or a 4-bit number (default ``rgba``)
   blend       ``src_rgb``, ``dst_rgb``, ``src_alpha``, ``dst_alpha``,
               ``op_rgb``, ``op_alpha``, by the lower-case enumeration name
               without its prefix (``one_minus_src_alpha``, ``rev_sub``).
               Without it blending is off.
   ==========  ===============================================================

The fields of the depth and stencil attachment are listed in the table
below. Stencil faces take ``func``, ``fail``, ``zfail``, ``zpass``, ``ref``,
``read_mask`` and ``write_mask``, and ``back`` defaults to ``front``.

.. table:: Depth fields

   ==============  ===========================================================
   Field           Meaning
   ==============  ===========================================================
   surface         surface name, with the pass's sample count
   load            depth load action (default ``clear``)
   stencil_load    stencil load action (default ``clear``)
   store           depth store action (default ``store``)
   stencil_store   stencil store action (default ``store``)
   clear           clear depth, a number or hex bits (default 1.0)
   clear_stencil   clear stencil (default 0)
   test            depth test enable (default false)
   func            depth function, ``never`` to ``always`` (default ``less``)
   write           depth write enable (default true)
   mode            ``early`` or ``late`` (default ``early``)
   stencil_test    stencil test enable (default false)
   front, back     stencil faces
   ==============  ===========================================================

A scene is rejected when a depth or stencil test reads a don't-care load,
because its outcome is undefined, and when a pass exceeds the build's
targets or samples.

8.3 Stimulus
============

The generator places the heap and its bookkeeping at ``10_0000_0000`` and
the surfaces from ``20_0000_0000``, each region 4 KB aligned with one spare
page between surfaces. Both contexts get a tile table and a stored bitmap
sized for the largest pass of the scene, and page logs of four bytes per
heap page. The addresses are recorded in ``meta.json``.

The software program reads ``REG_ID``, writes the heap and context
registers, starts heap initialization and polls for heap ready. For each
pass it writes the descriptor staging registers and ``REG_SUBMIT``. From the
fifth pass on it first polls ``REG_DONE_PASS`` until the pass four places
back is done. It then polls until every pass is done, checks the last pass
identity and the aborted bit, and checks that ``REG_HEAP_FREE`` equals the
heap's page count, so a leaked page fails the run. It reads the error and
traffic registers and ``REG_FENCE_COUNT``, reads the fence log
``fence_log_reads`` times and ends.

8.4 Model Scope
===============

The model follows the numerics chapter for binning, coverage, the depth
plane, depth and stencil, blending, format conversion, clear, load, store,
resolve and the byte count. Each pass is rendered as its partial renders and
its final render, given the fence points of the pass. Every render loads and
stores only the tiles it visits and keeps the stored bit of each tile, so
the byte count follows the visits exactly. Triangles are drawn in sequence
order, sample by sample, which is the order that the ordering buffer and the
depth unit must reproduce. In a final render without a resolve, the tiles
that no primitive of the render touches and that were never stored are
loaded and stored together, as one fill of each attachment, because their
bytes follow from the load and store actions alone. A model test compares
the fill with the tile-by-tile render under each action.

The model does not model the heap, the tile lists, the page logs, the
interrupt, bus errors, aborts, resets or any timing.
The tile shape is taken as the largest shape whose tile
fits one bank at four bytes per sample word (eight for RGBA16F), for every
attachment.

Depth bounds
------------

For a scene that sets ``depth_rejects``, the model also walks every visited
tile of every render in the order of the per-tile depth bounds of section
6.4: primitives in sequence order, quad groups (2x2 pixels in the Base
build, 4x2 in the Wide build) in raster order over the primitive's box
clipped to the tile, frame and scissor, and rows by sample index. It keeps
the bounds from the tile's load, widens and tightens them, and counts the
quads whose covered samples all fail on them. Rejection never changes an
image, so the images are rendered as before, and the count is compared with
``DEPTH_REJECTS``. Other scenes skip the walk, because it is slow.

Expected images
---------------

Every expected byte carries a defined flag. A byte is undefined when its
surface has no ``init``, after a don't-care load that no later write
overwrites, or after a blend whose destination was undefined. At the end of
a pass, every in-frame byte of an attachment that the final store does not
write is marked undefined, because a partial store may have written it.
That covers don't-care stores, the multisample image of a resolved target
and the stencil byte of a depth-only D24S8 store. Undefined bytes are masked
out of ``expect.txt``.

8.5 Checks
==========

The checks made for a scene are listed in the table below.

.. table:: Scene checks

   ==================================  ========================================
   Check                               Passes when
   ==================================  ========================================
   testbench status                    ``tb_status.txt`` starts with ``PASS``
   one check per surface               every dumped word is present and equals
                                       the expected word under its mask
   fence log                           every entry names a pass of the scene
   render-target bytes read            ``REG_RT_RD`` equals the model's count
                                       for the logged fence points
   render-target bytes written         ``REG_RT_WR`` equals the model's count
   render-target byte count compared   the model moves at least one byte, or
                                       the scene sets ``no_rt_traffic``
   model image independent of fences   with fences logged, the model's image
                                       for them equals the unfenced image on
                                       every byte defined in both
   tiles stored                        ``TILES`` equals the sum over passes of
                                       the frame's tiles at the model's tile
                                       shape, for scenes without fences,
                                       errors or resets in which every pass
                                       stores an attachment
   error capture                       ``ERR_INFO`` code, class and response,
                                       its pass and context where the owner
                                       of the transfer is defined, and
                                       ``ERR_ADDR`` equal the failed burst
                                       of ``axi_error.txt``
   aborted pass report                 ``STATUS`` shows the heap ready and not
                                       faulted, the error interrupt is raised
                                       and ``IRQ_STATUS[1]`` clears on write
   quads rejected on the depth bounds  ``DEPTH_REJECTS`` equals the model's
                                       count, for scenes with
                                       ``depth_rejects``
   reset traffic                       every port named in ``busy`` had a
                                       transfer open or waiting when
                                       ``rst_ni`` fell, and every port named
                                       in ``first`` presented a transfer in
                                       the first clock out of reset.
                                       ``every_read`` and ``every_write``
                                       need a transfer open on each manager
                                       port of the build
   fence log complete                  ``FLUSHES`` equals the model's partial
                                       renders that visit a tile, for the
                                       logged fence points, and is at most
                                       the number of logged fences (with an
                                       aborted pass, at least the model's
                                       count)
   EPOCH after a pass                  each ``check_epoch`` read equals the
                                       epoch of passes section 5.8, one
                                       advance at BIN and one per logged
                                       fence, 0xFFFFFFFF advancing to one
   heap rebuild                        the first free-stack write after a
                                       HEAP-class error follows the marker of
                                       every aborted pass, and no record is
                                       written after it into a page granted
                                       before it
   ==================================  ========================================

The fence points are taken from the fence log, ``{pass[31:24], seq[23:0]}``
per entry, in the order read. The number of entries is the last value read
from ``REG_FENCE_COUNT``, and fewer log reads than entries fail the check.

8.6 Scenes
==========

The feature scenes are listed in the table below.

.. table:: Scenes

   ======================  =======================================================
   Scene                   Contents
   ======================  =======================================================
   first_light             one pass, 64x64 RGBA8, three opaque triangles, clear
                           load and store
   depth_d24s8             interpenetrating triangles, D24S8 less test and write
   translucent_overlap     128 overlapping translucent triangles over a loaded
                           target, four of them one-quad triangles at one position
   two_pass_reload         pass 1 loads the colour and D32F depth of pass 0
   frame_1x1               a one-pixel frame with hits, edge touches and misses
   odd_frame               77x45 RGBA16F and D16, triangles across the edges
   scissor                 large triangles under a scissor over loaded contents
   cull_faces              clockwise and counter-clockwise culling, zero area
   blend_modes             four formats, most factors, every operation, masks
   stencil_ops             two-sided stencil on D24S8, then S8 with masks
   depth_modes             the same discarding triangles in early and late mode
   msaa_resolve            4x samples at programmed positions, box resolve
   full_hd                 1920x1080, depth and blending, 1002 triangles
   backend_*               one scene per tile shape and build (Base 32x32 to
                           16x8, Wide 32x32 to 8x8), 2x to 8x, with a cleared
                           target, a loaded and blended one and a cleared one
                           that is resolved, over a frame two and a half tiles
                           wide, from ``dv/tests/make_backend.py``
   cleared_tile_*          a tile under clear load actions stored untouched,
                           touched by one small triangle, and fully covered,
                           with a masked target and D24S8, in both builds
   low_mark_off_exit       a fence above the last triangle, so that no
                           triangle clears ``low_mark_off`` after the flush,
                           then a pass in the same context whose sequence
                           numbers are below that fence point and which the low
                           watermark must fence (passes sections 5.3 and 5.4).
                           A flag carried into that pass would let its stack
                           run empty and abort it as too small. The scene
                           passes whichever clear in BIN or ENDING ends the
                           flag, and the pass sequencer testbench checks the
                           clear on the exit from BIN
   flush_tiles_*           one single-tile triangle in each of 256, 4,096, 8,160
                           and 10,240 tiles, and in ten tiles of a 1920x1080
                           frame, then triangles in the first tile whose vertex
                           pages cross the low watermark, so the first partial
                           render visits every touched tile. Images and
                           render-target bytes against the model
   range_*                 the parameter range: every tile shape that each build
                           can reach, 1 to 8 samples, 0 to 8 targets, every
                           colour and depth format, 1x1, 16384x16384 and frames
                           that are not a multiple of the tile
   bounds_*                per-tile depth bounds: a near occluder, every depth
                           function, D16, D24S8 and D32F cleared, reloaded after
                           a fence and loaded, a stencil test that must not
                           reject, fences in an occluded pass, layers in
                           which a rejected half must not tighten the bounds,
                           and D32F NaN from a clear, a sample ``z`` and a
                           load, each of which must leave the bounds of its
                           tiles unknown
   reset_every_port        a reset inside an APB read while one pass renders and
                           the next bins, then the reset values and the program
                           again
   reset_mid_*             the same after a reset inside heap initialization
                           and inside the first partial render
   error_*_beat*           ``DECERR`` on one early beat of a free-stack fill, a
                           position-record read, a chunk read and a
                           render-target read, the other beats OKAY
   heap_vertex_log_bound   70 vertex pages over five flushes of a 16-page heap,
                           with the page logs packed against other regions
   heap_pages_rewrite      ``HEAP_PAGES`` raised from 64 to 100 on an idle
                           heap and initialized again, then a pass that holds
                           more than 64 pages
   epoch_table_moved       ``EPOCH`` 500 and a new table base before a pass, so
                           the table is cleared and the epoch ends at 501
   epoch_raise_no_clear    ``EPOCH`` raised by 1000 on a context whose table is
                           clean, so the next pass clears nothing
   flush_count_no_tile     fences with no tile below N after four zero-area
                           triangles, which ``FLUSHES`` must not count
   ======================  =======================================================

The ``range_*`` scenes are generated by ``dv/tests/make_range.py`` and listed
in ``dv/tests/range.list`` (``make test-range``), and the ``bounds_*`` scenes
by ``dv/tests/make_bounds.py``. Two scenes bin a 16384x16384 frame, and the
heap of each fences the pass inside triangles 16384 pixels wide.
range_frame_16384 carries a colour target and D24S8 under don't-care loads
and stores, so its surfaces are not dumped and the byte count checks the
partial stores and the reloads of the touched tiles against the model.
range_frame_16384_stored clears its RGBA8 target and stores it, so every
byte of the 1 GB image is defined and compared. Its D16 depth is cleared and
tested, and its don't-care store leaves it undefined after the pass. Its
triangles touch the corner tiles, the centre and three full-width bands.
The final render stores every one of the 262,144 tiles, and each tile
takes at least its colour and depth clear rows at one row per clock, 384
clocks in the Base build and 192 in the Wide build. A 2048x2048 copy of the scene with
D24S8 depth (512 clear rows a tile) ran the same 2,112,381 clocks in both
simulators, in 97 s of wall time in the event simulator and in 523 s (253 s
of processor time) in Verilator, each with the generator and the checker,
on the shared machine. The scene therefore runs in the event simulator.
The scene passed in both builds, as ``make test-range`` runs it, with the
generator and the checker. The results are listed in the table below.

.. table:: range_frame_16384_stored

   =====  ===========  =========  ===========  ==============  ===========
   Build  Clocks       Wall time  Fences at    Bytes written   Bytes read
   =====  ===========  =========  ===========  ==============  ===========
   Base   136,407,223  2,677 s    8, 9         1,080,082,432   6,340,608
   Wide   69,024,842   3,272 s    8, 9         1,080,082,432   6,340,608
   =====  ===========  =========  ===========  ==============  ===========

The fences fall inside the bands at rows 9000 and 16000, and both byte
counts equal the model's. The wall times were taken on a shared machine
while other jobs ran.
The Base build has no 8x8 tile, because its most demanding legal pass (4x,
four RGBA16F targets and depth) still fits 16x8. The overflow, fence, error, ordering and reset scenes
are described in the passes and render chapters next to the rules that they
check. ``dv/tests/ci.list`` holds the tests of ``make test``,
``dv/tests/long.list`` the longer scenes of ``make test-long`` and
``dv/tests/known.list`` the failing tests of the known-issues list.

Partial-render tile starts
--------------------------

The ``flush_tiles_*`` scenes bin one single-tile triangle in each touched
tile and then triangles in the first tile whose vertex pages cross the low
watermark, so the first partial render visits every touched tile. ``make
rates`` runs them with the flush monitor bound into the core, and reports
for each partial render its tile count and the cycles from the fence pulse
to the acceptance of the load jobs of its second, tenth and last tile. A job
is accepted a few clocks before its tile's first clear write (5 in the first
tiles below). With the list writer's flush progress a store tile is taken
once the progress passes it, and every later tile stores 4 KB, which bounds
the rest. The runs are listed in the table below, and the rates script fails
a scene whose first partial render does not visit every touched tile. The
rows of 256 tiles and of the 1920x1080 frame were run on this release's RTL.
The others were run on the previous release's RTL, with its store of 4,096
tiles and no flush progress, and were not run again.

.. table:: Partial-render tile starts (``make rates``)

   =================  =====  ======  =====  ======  ======  =========
   Scene              Build  Tiles   First  Second  Tenth   Last
   =================  =====  ======  =====  ======  ======  =========
   flush_tiles_256    Base   256     23     651     7,394   72,830
   flush_tiles_256    Wide   256     23     651     7,072   54,398
   flush_tiles_4096   Base   4,096   24     12,981  15,184  1,102,060
   flush_tiles_8160   Base   8,160   21     13,359  20,484  2,188,384
   flush_tiles_8160   Wide   8,160   21     13,103  20,097  1,574,849
   flush_tiles_10240  Wide   10,240  21     13,103  19,650  1,972,533
   flush_tiles_1080p  Base   10      24     675     10,285  10,285
   flush_tiles_1080p  Wide   10      24     675     10,126  10,126
   =================  =====  ======  =====  ======  ======  =========

The first column is the job of the first tile, whose first clear write
followed 5 clocks later in each run, within the 300-cycle target with the
back end idle. In flush_tiles_1080p the ten tiles are spread over the 2,040
tiles of the frame, and the scan reaches the last of them 10,285 cycles
after the fence (14,563 on the previous release), against the 13,000 clocks
that the render chapter derives for a scan of the table (section 6.10). In the passes of 8,160 and 10,240 tiles the first tile was the
standby tile, chosen at the fence. The image and render-target byte checks
passed in every run of the table. flush_tiles_10240 was run again on this
release's RTL as ``make test-long`` runs it, without the flush monitor, and
its image and byte checks passed in both builds (5,514,734 clocks in the
Base build and 3,420,191 in the Wide build). flush_tiles_4096 in the Wide
build and flush_tiles_10240 in the Base build were not run for this table.

flush_tiles_above_store, in ``make test`` in both builds, keeps a pass above
the store short. Its frame of 8,640 tiles has 24 store tiles and 160 cache
tiles touched, the cache tiles twice so that the second round refills
evicted lists, and the fence falls after all of them. The target is
neither loaded nor stored by the pass's own actions, so only the partial
render's stores and the final render's reloads move bytes, and those and the
tile count are compared with the model. Its image is not compared. Run once
with the flush monitor, its first partial render visited all 185 touched
tiles in both builds, starting with the standby tile, whose load job was
accepted 21 cycles after the fence. The scene has no clear write or reload
read to time the flush start by, so it is not among the flush-start scenes
of ``make rates``, and a cleared target would make its final render take
more than 2 million clocks in the Base build.

The scene flush_start_oldest_above bins one triangle in store tile 100 of a
frame of 16 by 8 tiles and then one in each other tile, so the first partial
render starts the oldest tile ahead from a store line above every other
filled line, and the scan reads the lower tiles as the walk writes their
lines. It runs in ``make test`` in both builds with ``+LIST_ORDER=1``, and its
images are checked against the model. ``make rates`` fails it when the first
flush takes its first tile by another path or does not visit all 128 tiles.

Rate scenes of this release
---------------------------

``make rates`` also runs the scenes below, in both builds. The figures were
measured on this release's RTL with the command given.

.. table:: Rate scenes added (``make rates``)

   ========================  =====  =================================================
   Scene                     Build  Result
   ========================  =====  =================================================
   rate_bin_scattered_8160   Wide   1.000 triangles per clock (16,320 in 16,320
                                    clocks), 1.000 over the last quarter, against
                                    the target of 0.9
   rate_bin_scattered_8160   Base   1.000 triangles per clock, the same binning
                                    window as Wide, against the target of 0.9
   rate_bin_scattered_10240  Wide   0.715 triangles per clock over the last
                                    quarter, 0.735 over the whole pass (20,480 in
                                    27,851 clocks), against the target of 0.9
   rate_bin_scattered_10240  Base   0.715 triangles per clock, the same binning
                                    window as Wide, against the target of 0.9
   rate_bin_random_10240     Wide   0.718 triangles per clock over the last
                                    quarter, 0.828 over the whole pass (20,480 in
                                    24,727 clocks), against the target of 0.9
   rate_bin_random_10240     Base   0.718 triangles per clock, the same binning
                                    window as Wide, against the target of 0.9
   rate_bin_one_bank         Wide   0.505 triangles per clock over the last
                                    quarter, 0.786 over the whole pass (1,024 in
                                    1,302 clocks), against the target of 0.9
   rate_bin_one_bank         Base   0.505 triangles per clock, the same binning
                                    window as Wide, against the target of 0.9
   rate_eight_pixel          Base   0.119 triangles per clock (1,024 in 8,571 clocks)
   rate_eight_pixel          Wide   0.183 triangles per clock (1,024 in 5,592 clocks)
   rate_one_quad             Base   0.248 triangles per clock (4,096 in 16,547 clocks)
   rate_one_quad             Wide   0.298 triangles per clock (4,096 in 13,742 clocks)
   ========================  =====  =================================================

The binning scenes over 8,160 and 10,240 tiles clear their target and store
nothing, because their final render reads one chunk per tile per memory
round trip and a stored render of that many tiles adds 33 MB or more of
writes. Their images are therefore not compared, and they check only the
tile count and that no render-target byte moves. The lists of a pass above
the store are checked against the model by flush_tiles_10240 (image and
bytes, ``make test-long``) and flush_tiles_above_store (bytes, ``make
test``). The causes of the one-quad and 8-pixel rates are given in
render section 6.10.

Clock-timed scenes
------------------

Six scenes place one event in a chosen clock: two pairs, fence_marker_after_wait
and abort_fence_heap_grant. queue_full_at_bind and
queue_room_at_bind submit the seventh pass one clock apart, and
bounds_counter_clear and bounds_counter_clear_early write ``CTRL[1]`` one
clock apart. The outcomes of each pair differ, so a move of either clock
fails one scene of its pair.

The queue pair is timed from an event at the ports. The seventh descriptor
is staged while the queue is full, the program waits for the design to take
the response of pass 0's last render-target store (``WAIT_RESP``, testbench
section 9.4), and ``SUBMIT`` follows after 1 idle clock (Base) or none (Wide)
in queue_full_at_bind and one clock later in queue_room_at_bind. Memory
backpressure and geometry gaps are off, so the clocks from that response to
the done report of pass 0 are fixed. The interface chapter (section 2.7)
states the outcome. With four passes queued, a submission whose access phase
starts in the clock a pass is reported done is refused with code 4, and one
that starts in the clock after it is accepted. A pass that is reported done
one clock earlier or later than the statement makes one of the two scenes
fail. The counter-clear pair is still timed by idle clocks from the last
submission, because no event at the ports falls a fixed number of clocks
before the last rejected quad.

fence_marker_after_wait is timed by an aimed response (testbench section
9.10). The last render-target store of pass 0 answers 202 clocks after the
first triangle of pass 1 is taken, so pass 0 completes, and the wait of pass
1 ends in a fence, just before the last triangle of pass 1 commits. The
triangle commits before N is taken, and the fence log must then show a fence
of pass 1 above that triangle (``after_last``). On this release's RTL, in
the event simulator with the scene's seed, the response at 201 clocks gives
a fence with N at the last triangle, and the response at 202 clocks gives
the fence above it in both builds, so the scene passes at 202 and fails
when that clock moves.

abort_fence_heap_grant has no such twin, because no clock near its own gives
a different outcome at the ports. Its HEAP-class error is set to arrive in
FENCE after the tile started ahead has sent its scan command and before the
tail flush ends. An error moved out of that window arrives before the
command, or after the tail flush in PARTIAL. Section 5.7 ends the render in
each of these cases and gives them one outcome: both passes are reported
aborted, the error is captured, every page returns and the next pass
renders as the model does. The counters and the fence log are cleared
before that pass, and the targets of the aborted passes are undefined. The
scene therefore checks that an abort in or next to that window completes,
and nothing at the ports shows which of these clocks it met.

8.7 Model Tests
===============

``dv/model/test_model.py`` checks the model against values worked out by
hand: binary32 rounding and flushing at the 2^-126 boundary, integer
conversion, the reciprocal seed, normalized and binary16 conversions, the
fill rule on both windings, shared edges, culling and facing, binning on
8-pixel tiles, the depth plane of a known ramp, blend factors and
operations, stencil operations, resolve, the shading function, the byte
count with and without fences, the rejected-quad count of the depth bounds
on one tile with and without tightening, and the checker's failure on a
corrupted image, a wrong byte count, a missing status file and a byte count
that the model leaves at zero. It runs with
``python3 dv/model/test_model.py`` and ends with a ``N passed, M failed``
line.

8.8 Known Limitations
=====================

The limitations of the model and the flow are listed in the table below.

.. table:: Known limitations

   =========================================  ====================================
   Limitation                                 Reason
   =========================================  ====================================
   queue wait polls for an exact done count   ``POLL`` tests equality only, so a
                                              scene of more than four passes can
                                              miss the value if two passes finish
                                              between reads
   triangles over much of a 16384x16384       the model allocates a frame's
   frame                                      buffers as they are written, and a
                                              triangle writes its whole bounding
                                              box, so the scenes of that size
                                              use triangles a few rows high
   no heap-size fractions                     ``pages`` is a count, and fractions of
                                              an unlimited heap must be given as
                                              counts
   =========================================  ====================================

8.9 Formal Proofs
=================

The properties that simulation finds hardest to break are proved with
SymbiYosys on the units that hold them, at 4 tiles, 8 primitives and 6
pages. Each unit is wrapped in a harness (``formal/*/tpz_*_formal.sv``)
that drives its inputs freely within the rules of its interfaces and keeps
the shadow state that the properties need. ``make formal`` runs the proof
tasks, at most ``JOBS`` at a time and all at once when ``JOBS`` is not set,
each under a wall-clock limit of 1,800 s counted from its own start, and
then runs the same properties in simulation (section 8.9.4). A failed,
timed-out or undecided task fails the target, and so does a failed
simulation run.

The figures in this section were measured on the RTL of this release with
``make formal``, which started all ten tasks together on two, and later four,
cores of a host shared with other jobs at a load of 50 to 90, with the limit
raised to 7,200 s for that run. Every task passed, and the whole target took
3,930 s of wall time and 3,176 s of processor time. On that host most tasks
took longer than 1,800 s of wall time, so the wall times say little about a
machine with free cores. The processor time is therefore given for each task,
and the longest was 602 s (the heap proof, before the freed-page slice of
section 3.5 was added). The heap tasks were rerun after that change, as
section 8.9.1 describes. ``make ci`` runs the target beside
the other five.

The eight tasks of the pass sequencer were changed after that run and were
measured again on their own, by ``formal/run.sh`` with ``JOBS=2`` on a host
shared with other jobs at a load of about 15 to 25, and the eight took
1,705 s of wall time. Seven passed. ``wait_cover`` failed on its new cover
of a starved heap, which lies beyond its depth, and passed when run again
with ``wait_short_cover`` after that cover was moved to the short
environment. The figures given for the pass sequencer below come from these
runs. The whole of ``make formal`` was not run again, so its wall time with
the new tasks was not measured.

8.9.1 Properties
----------------

The requirement names four properties:

- no page is ever held twice or lost, including after an abort (page
  ownership);
- each primitive-tile pair is rasterized exactly once across any number of
  flushes (exactly once);
- retire order at each sample follows sequence (retire order);
- a partial render never waits on the heap (no heap wait).

The proofs are listed in the table below. An unbounded proof holds in every
reachable state. A bounded proof holds for every input sequence up to the
stated depth in clock steps, counted from the first step of reset, and says
nothing past it.

.. table:: Proofs

   ==============  ====================  ======  =====  =====================================
   Property        Kind                  Result  CPU s  Unit and size
   ==============  ====================  ======  =====  =====================================
   page ownership  unbounded, induction  PASS    157    heap manager, 6 pages, two contexts,
                   of depth 2                           a 64-word memory with one bus error,
                                                        every burst inside its region
   page ownership  unbounded, induction  PASS    161    as above, with a fill watermark of
   with spills     of depth 2                           one page, so that the stack spills
   exactly once    bounded, 34 steps     PASS    131    pass sequencer, 2x2 tiles, up to 8
                                                        primitives a pass, 6 pages, one bus
                                                        error
   exactly once,   bounded, 38 steps     PASS    350    as above, short environment (one
   short                                                context, up to 3 primitives, every
                                                        answer in the next clock)
   retire order    unbounded, induction  PASS    455    ordering buffer, 4 tags, 2 positions,
                   of depth 4                           one quad a clock
   no heap wait    bounded, 31 steps     PASS    103    two pass sequencers, 2x2 tiles, as
                                                        the first exactly-once row
   no heap wait,   bounded, 32 steps     PASS    45     two pass sequencers, short
   short                                                environment
   ==============  ====================  ======  =====  =====================================

Retire order is proved by k-induction (``smtbmc`` with yices) in the
``prove`` task of ``formal/order/order.sby``. The property alone is not
inductive, so the harness asserts invariants on the design's own state that
make it so, and every invariant is proved with the property and never
assumed:

- every busy tag is in exactly one stage: issue stage 1, the shader queue,
  awaiting its result, the result register, complete, the pick register,
  the beat sequencer, the read stage, the retire queue, or retired and
  awaiting its write-back, and a free tag is in none;
- the tickets of the tags at one position are distinct and run from the
  position's write-back count to its issue count, the head flag marks the
  oldest, each next link names the tag with the following ticket, the tag
  with no next link is the one in the tail RAM, and a tail flag is set
  exactly when its position holds a tag;
- the entries of the shader queue and the retire queue, the meta RAM, the
  read stage and the tail forward carry the ticket and position of their
  tag, the issue register holds the quad whose ticket follows those of
  issue stage 1, and the queue pointers, head copies, pick summaries and
  busy group count agree with the state they were formed from.

Induction passes at depth 4. The same task run against a copy of the RTL
with the deliberate test bug of section 8.9.4 (retire ignores the head of
its position) ends with no proof, because the invariant that a picked tag
is the head of its position fails in the induction step. The bounded task
(20 steps) is kept in ``order.sby`` and is no longer run by ``make formal``.

Page ownership is proved by k-induction (``smtbmc`` with bitwuzla) in the
``prove`` task of ``formal/heap/heap.sby``. The harness keeps a ghost place
for every page: its position in the free stack while it is free, and its
line and slot in its own log while it is held. It is set at each rebuild,
where page p lies at stack position 5 - p, and moved by every grant and
return. The following invariants tie the design state to these places, and
each is asserted and proved with the properties, never assumed:

- while the heap runs, every free page lies at its own position below the
  free count, and every position below the free count holds a free page
  whose ghost position it is. A position within a stack line in memory is
  read from the harness memory and every other one from the stack cache;
- every held page lies in a live slot of its own log or in the freed-page
  slice, and every live slot holds a held page of that log whose ghost slot
  it is. A slot is live between the log's base and head, counted round the
  ring of two lines with the lap bits of both, and above the slot being
  consumed while a free runs on that log. A slot below the head offset of
  the open line, or of a line whose write is not yet acknowledged, is read
  from the line buffer and every other one from the harness memory, so the
  old lap of a head line that has come round to its base line is read from
  memory;
- the free count, the live slots and the slice together count every page;
- the slice holds distinct held pages of the log being freed, none of them
  in a live slot, and is empty while no log is being read. Its pointers and
  head copy agree with its count;
- every log line write in flight belongs to a line buffer marked busy, at
  that line's address, carries the buffer's pages while it waits in the
  bus unit and, once the memory has accepted it without error, has
  written them there;
- a stack fill in flight reads the one whole stack line, and a log read in
  flight or waiting in the free engine's FIFO holds the line being
  consumed, whose words match memory;
- the free engine's counters (lines issued, consumed and in flight, the
  read line and address, the consumer's lap, the stop slot and lap of a
  drain) agree with the log ring, the log being freed is neither written
  nor appended, a drain only follows a kept page of a vertex free, and the
  second half of a context free finds its list log empty;
- the trackers of the bus unit and the harness memory queues agree entry
  by entry;
- while the heap is initialized, no page is held, the logs are empty, and
  the stack line and the two cached pages hold pages 5 to 0 once written;
- in the first clock after reset every unit is idle, and once the heap has
  started, the stack and the properties hold the page count and stack base
  of the initialization.

The harness places the free stack and the four logs in memory regions of
4 bytes per page rounded up to one harness line of 16 bytes, 32 bytes each
at 6 pages, with a 16-byte gap after each region. Every AW and AR burst of
the heap, its whole length included, is asserted to lie inside one region.
The bound is proved with the properties and never assumed. The heap unit
testbench checks the same bound as concurrent assertions, at 64-byte lines
and the page count of its own initializations.

Induction passes at depth 2. The heap rows of the two tables in this
section come from ``formal/run.sh`` with the four heap tasks alone, the
``prove`` task first and the other three two at a time, on this release's
heap RTL on a host at a load of about 60. The ``prove`` task took 517 s of
wall time and 157 s of processor time, ``prove_spill`` 598 s and 161 s,
``cover`` 649 s and 182 s, and ``cover_spill`` 241 s and 73 s. The other
tasks of ``make formal`` were not rerun.

The same task ends with no proof on three copies of the RTL with the
slice. In a copy with the deliberate test bug of section 8.9.4 (a context
free ends after the list log) and in a copy whose log finishes while the
slice still holds pages, the free-complete property fails in the induction
step. In a copy whose stack hands out the page below the top, the
property that a granted page lies in range fails there, with invariants of
the free stack. A copy whose log ring has one line more than its region (a
deliberate test bug), run with the ring invariants rewritten for three
lines, also ends with no proof: the region assertion fails in the induction
step on a read of the third line of a list-page log, 32 bytes past its
base. That line is written only after twelve grants to one vertex-page log
and at least two fence frees, and bounded runs of the copy restricted to
vertex grants and frees of one context stopped without reaching it, at step
23 with ``smtbmc`` after 9 minutes and at step 20 with ``abc bmc3`` after 5
minutes. The bounded task (20 steps)
is kept in ``heap.sby`` and is no longer run by ``make formal``.

At 6 pages the free stack of the ``prove`` task never spills a line. Its
lines hold four pages, the least that fills one 128-bit beat of a stack
fill, and its cache holds two lines, the least the cache indexing allows. A
line is spilled when more than the fill watermark plus one line of pages lie
above the last line in memory, and the default watermark of a quarter of the
cache makes that 7 pages. The ``prove_spill`` and ``cover_spill`` tasks
therefore set the heap's ``FILL_BELOW`` parameter to one page, so that 6
free pages spill line 0, a grant from that line makes the spill stale, and a
fill reads the line back. The design keeps its default of a quarter of the
cache. The invariants above hold in both configurations, with the following
ones added for the spill, each proved and never assumed:

- at most one spill is in flight, only while no stack line is in memory,
  and the stack writes in the bus unit's tracker are exactly the spills in
  flight, each at the address of line 0;
- while the spill is clean the free count covers line 0, and the spill
  carries the cached line, in the write register of the bus unit or, once
  the memory has accepted it without error, in memory.

The first invariant also shows that a second spill cannot be in flight at 6
pages. Line 1 would need 8 free pages above the memory lines, so the spill
task cannot reach two spills at once, and a harness with more pages or
shorter lines would be needed for that.

Induction passes at depth 2 in the ``prove_spill`` task as well, and its
cover task reaches a spill kept, a stale spill dropped after the free
of an aborted context holding pages, and a line filled again (section
8.9.3). The same task run against a copy of the RTL with a deliberate test
bug (a spill response that returns without error keeps the line even when
the spill is stale) ends with no proof, because the invariant that the lines
in memory lie below the free count fails in the induction step.

Exactly once and no heap wait stay bounded, and no invariants have been
written for the sequencer harness. Both are checked by bounded model
checking with ``abc bmc3`` on the bit-level model, which reached the depths
of the table in less processor time than ``smtbmc`` needed for the earlier
31 and 28 steps. Each property has two tasks. ``once_bmc`` and ``wait_bmc``
keep the free environment of section 8.9.2, with slow and random answers
and one bus error. ``short_bmc`` and ``wait_short_bmc`` use the short
environment of section 8.9.2, which keeps only the quickest answers, so that
the checks are reached within a depth the solver can search.

Within its 38 steps ``short_bmc`` holds the end of a partial render with a
pair below N (reached at step 35), a tile started ahead of the scan and
found with entries below the fence (steps 36 and 37), a flushed pass binning
again (step 36) and the end of a final render with a binned pair (step 37),
so both end-of-render checks are made there. A final render after a flush
and a second flush of one pass lie deeper (section 8.9.3), and no task of
``make formal`` checks them. In the free environment the 34 steps of
``once_bmc`` hold the per-tile check of final-render and partial-render
tiles and the flush start with a standby or evicted tile. No task covers an
end of render in the free environment within 34 steps, so there the
end-of-render checks may hold vacuously. Within its 32 steps ``wait_short_bmc`` holds a whole partial render,
from the clock it enters PARTIAL to the clock it leaves it (step 30),
during which the second copy saw an overflow in both contexts and no resume,
no free handshake and no heap ready. That partial render would stall if it
waited on the heap.

Page ownership is checked against a shadow owner for every page, set by a
grant and cleared by a return. A grant must take a page in range that no log
holds, and a return must give back a page held by the log that returns it.
While the heap runs, the free count plus the pages held must equal the page
count of the last initialization. When a free of a whole list log, vertex log or context completes, no
page of the named logs may still be held. This includes a context that was
aborted when its free was accepted. A rebuild clears the shadow.

Exactly-once rendering is checked against a scoreboard of the pairs handed
to the list reader. The harness models the replay buffer (two entries), the
tail cache with evictions at any time, the epochs of the table entries and a
list reader that applies the fence filter. Every tile handed over must list
exactly the pairs still due, below N in a partial render and all the rest in
the final render, and no pair twice. At the end of a partial render every
pair below N must have been rendered, and at the end of the final render
every binned pair.

Retire order is checked per quad position, which holds every sample of the
quad. A quad must retire only after its own result, at its own position, and
only when every older quad at that position has written back.

The partial render is shown not to wait on the heap by running two copies of
the sequencer on the same inputs. From the clock in which a context enters
PARTIAL, the second copy gets heap inputs of its own (overflow, resume, free
handshake and heap ready). Its context state, render commands, list-reader,
load and store commands and memory requests must equal those of the first
copy up to the clock in which PARTIAL is left. Heap errors stay shared,
because they abort the pass.

8.9.2 Flush-Start Stand-in
--------------------------

The list-writer stand-in of the exactly-once harness answers the flush
start as sections 3.4 and 5.5 describe. A tile is resident while the tail
cache holds entries of its list in the current epoch. The lookup shows one
tile, the oldest of the epoch, with the first sequence number of its list,
whether the tile is resident or not. The oldest tile is the one with the
smallest first sequence number and, among equal ones, the lowest index,
which is the first tile the stand-in writes in the epoch. It is shown one
to three clocks after ``res_start``, at a time of the solver's choice, and
``res_done`` follows in the next clock when the sequencer passes it. With
no list in the epoch, ``res_done`` is pulsed in its place. The list writer
always takes three clocks, so the earlier answers only add traces.

The stand-in keeps the last tile evicted while binning whose list starts at
a committed triangle as the standby tile, clears it at an epoch change or a
new pass, and reports it only for its own context. It sets
``evicted_resident`` exactly when its tail cache holds that tile again,
which a later entry of the tile brings about at a time of the solver's
choice. The chosen tile of a tail flush is the tile shown by the lookup in
the request's clock, and the standby tile when none is shown. The chosen
line is the one that holds the chosen tile, and a request with
``first_line`` when no line holds it acts as ``first_wait`` alone. After a
tail flush with ``first_wait`` the stand-in pulses ``first_ready`` at a time
of the solver's choice, writes the chosen line back at that pulse if there
is one, and ends the tail flush in the clock of that pulse or later. The
list reader visits only the named tile on a first command and passes
over the named tile on a skip command. The twin proof keeps a lookup that
answers with no line one clock after ``res_start``, so in it no tile is
started ahead.

The stand-in also drives the flush progress and the filled mask of a
fence's tail flush, as the list writer does (section 5.5). The progress is
zero from the tail-flush request and then passes one line a clock at the
solver's choice, in tile order, and each line is written back to memory in
the clock it is passed. The one group of four lines is reported at least two
clocks after the request. Its mask holds every line whose list in the
current epoch has an entry of a committed triangle, and any other line the
solver adds. The list reader reads a tile of a skip command once the
progress has passed it or at ``scan_open``, and passes a tile whose mask bit
is clear at once. A found tile is presented only when every later tile is
ready or passed, so that it carries ``last``. An aborted scan ends at the
first tile that is not ready when ``scan_stop`` comes.

In the short environment the memory, the heap, the list reader, the load
and store unit and the ordering buffer answer in the clock after each
request, every load, render and store ends in the clock after it starts,
and no error is injected. Only context 0 is bound, with up to 3 triangles.
The tail flush, its progress and the lookup still answer at a time of the
solver's choice. The free handshake and the write data channel are ready at
once only where the rules of the harness allow it. The prompt environment of
the previous release forced them, which left no trace in which a free
completes, so no flushed pass could bind again there. These assumptions only
remove traces, and none of the design's own sizes is reduced.

A resident standby tile chosen without ``first_line`` reaches the list
reader without its newest entries, but the scoreboard sees this only when
the tile is started ahead of the scan, which in the free environment lies
beyond the depth of ``once_bmc``. A copy of the sequencer that never asks
for ``first_line`` with a standby tile (a deliberate test bug) passed the
31-step proof of the previous release with the scoreboard alone. The
harness therefore also asserts that a tail flush whose chosen tile still
has committed entries in the tail cache is asked for with ``first_line``. With it the same copy fails the proof at step 27, on that
assertion, and the RTL passes (section 8.9.1).

8.9.3 Reachability
------------------

Each proof has cover statements that show its checks are reached. They are
listed in the table below, with the step in which the cover task of
``make formal`` reached each one. A cover that is not reached is listed
with the depth searched.

.. table:: Cover statements

   =====  ====  ==========================================================
   Unit   Step  Cover
   =====  ====  ==========================================================
   heap   16    heap ready with no free page (overflow)
   heap   10    a free completes
   heap   11    a page granted straight from the freed-page slice
   heap   15    an aborted context holding pages is freed
   heap   17    an aborted context is freed, then the heap cleared
   heap   18    heap ready again after a bookkeeping error
   heap   14    spill: a stack line spilled
   heap   16    spill: a clean spill kept, the line now in memory
   heap   19    spill: a stale spill dropped, after the free of an aborted
                context holding pages
   heap   17    spill: a line filled again after a kept spill
   heap   15    spill: an aborted context holding pages is freed
   order  18    a quad retires whose result returned before the older quad
                at its position wrote back (out-of-order return)
   pass   26    a final-render tile handed over
   pass   24    the oldest tile shown by the lookup
   pass   25    a tail flush asked for with ``first_line``
   pass   25    a standby (evicted) tile chosen with no line
   pass   25    an evicted oldest tile taken by the lookup with no chosen
                line
   pass   27    a resident standby tile whose line is written first at
                ``first_ready``
   pass   27    a partial render issues its scan after the heap inputs of
                the two copies have differed
   =====  ====  ==========================================================

The spill rows come from the ``cover_spill`` task, which reached every
cover by step 19 in 224 s of wall time and 34 s of processor time. The pass
rows were measured by ``formal/run.sh`` with the ``once_cover`` task (depth
30) in 494 s of wall time and 169 s of processor time, and the
``wait_cover`` task (depth 28) in 172 s and 93 s.

The covers of the short environment are listed in the table below. The
``short_cover`` and ``wait_short_cover`` tasks of ``make formal`` search them
to steps 38 and 31. The covers that lie deeper are in the ``short_reach``
task, run by hand to step 80. A step reached there is reachable in the free
environment, because the short one only removes traces.

.. table:: Covers of the short environment

   ====  ============================================================
   Step  Cover
   ====  ============================================================
   32    a partial-render tile handed over
   35    end of a partial render with a pair below N, where its
         check of every pair below N is made
   36    a flushed pass binning again after its replay
   36    a tile started ahead of the scan, its own scan command
         taken
   37    that tile found with entries below the fence
   37    end of a final render with a binned pair, where its check
         of every binned pair is made
   30    twin: a whole partial render while the second copy sees an
         overflow and no resume, free handshake or heap ready
   38    a flushed pass entering its final render
   38    a second fence of one pass
   54    end of the final render of a pass that flushed
   49    end of a second partial render of one pass
   none  a tile found on the flush progress before the tail flush
         ends
   ====  ============================================================

The first six rows and the twin row were measured by ``short_cover`` and
``wait_short_cover``, in 516 s and 91 s of wall time and
217 s and 48 s of processor time. The last five come from one
cover run of the same statements to step 62, before they were moved
from ``short_cover`` into ``short_reach``, which took 2,700 s of wall
time. ``short_reach`` itself has not been run. A row marked "none" was not
reached by that step.

8.9.4 Properties in Simulation
------------------------------

Each property is also written as concurrent assertions and bound into the
unit testbenches of the heap manager, the ordering buffer and the pass
sequencer. ``formal/sim.sh`` adds the files of ``formal/*/sim.f`` to each
testbench's own file list and runs it in both builds with seed 1. The heap
and ordering checks keep the proof's shadow state at full size. The
sequencer check states the same two properties at the sequencer's ports: the
fence lies above every committed triangle and at the oldest uncommitted one,
the partial scan filters at the fence, the replay follows the epoch advance,
every tile found by a partial render is handed over before PARTIAL ends, and
every tile found by a final render is rendered and stored before RELEASE. A
partial render must make no free request, keep the page port closed, and
start and end within five clocks once the back end is idle, whatever the
heap does. A run passes when the simulator reports no error and every
checker has seen at least one event of each kind it counts or reaches. The
heap check reaches the free of an aborted context that holds pages, which
the heap testbench makes once with no bus error, and the retire-order check
reaches quads whose result returned before an older quad at their position
wrote back. The sequencer check also counts the tiles started ahead of the
scan, the final render ends of a pass that flushed, where the render
check is made after a flush, and the fences of a pass that has already
flushed. A run in which any of these counts is zero fails. The sequencer
rows below were measured again after these counts were added, and the
other rows were not. The induction invariants of the retire-order and
page-ownership proofs are stated on the 4-tag and 6-page harnesses and
are not run in simulation.

The runs are listed in the table below, as measured by ``formal/sim.sh``.
The tb_heap rows were measured again on this release's heap RTL and heap
testbench, and the other rows were not rerun.

.. table:: Simulation runs

   ===========  =====  ===================================================================  ======
   Testbench    Build  Checked and reached                                                  Result
   ===========  =====  ===================================================================  ======
   tb_heap      base   6858 grants, 6578 returns, 128 free requests, 1 free of an aborted   PASS
                       context holding pages
   tb_heap      wide   6858 grants, 6578 returns, 128 free requests, 1 free of an aborted   PASS
                       context holding pages
   tb_order     base   16236 retire beats, 5439 retires after an early result               PASS
   tb_order     wide   22530 retire beats, 5205 retires after an early result               PASS
   tb_pass_seq  base   64 fences, 90 partial scans, 57 partial ends, 28 started ahead,      PASS
                       36 final render ends after a flush, 12 second flushes of a pass
   tb_pass_seq  wide   64 fences, 90 partial scans, 57 partial ends, 28 started ahead,      PASS
                       36 final render ends after a flush, 12 second flushes of a pass
   ===========  =====  ===================================================================  ======

Each checker was run once against a copy of the RTL with a deliberate test
bug, and failed the run. The bugs are listed in the table below.

.. table:: Deliberate test bugs

   ======================  =======================================  =========================
   Copy of                 Bug                                      Failing assertion
   ======================  =======================================  =========================
   ``tpz_order.sv``        retire ignores the head of its position  ``a_retire_order``
   ``tpz_heap_log.sv``     a context free ends after the list log   ``a_free_complete``
   ``tpz_pass_render.sv``  partial scan filters at N + 1            ``a_once_partial_filter``
   ``tpz_pass_ctx.sv``     partial render starts only on resume     ``a_nowait_start``
   ======================  =======================================  =========================

8.9.5 Limits
------------

The proofs leave the following out:

- Exactly once and no heap wait are proved to a bounded depth only. No
  invariants have been written for the sequencer harness.
- The spill path and the dropping of a stale spill are proved only with a
  fill watermark of one page instead of the default quarter of the cache,
  because at the default a spill needs 7 pages. Only line 0 can spill at
  6 pages, so a second spill in flight is not reached.
- At 6 pages the stack cache always has room, so the freed-page slice never
  holds two pages and never waits on the stack in the proofs. Those states
  are reached only by the heap unit testbench, one of whose phases frees
  every page with the stack writes held until a freed page waits on the
  full stack cache.
- No proof checks exactly-once rendering through a final render after a
  flush or through two flushes of one pass. The short environment reaches
  them at steps 54 and 49, far beyond the 38 steps of ``short_bmc``, whose
  time roughly doubled with each step past 34. Both are exercised in
  simulation (section 8.9.4).
- The end-of-render checks are made only in the short environment, with one
  context and up to 3 triangles. In the 34 steps of the free environment
  no task covers an end of render.
- No cover run reached a tile of a skip command taken on the flush progress
  before the tail flush ends, by step 62 of the short environment. A
  separate cover run found such a tile offered at step 41, while its
  context was still in FENCE and ``found_ready`` was low (no bitmap word
  ready and no slot granted), and no trace to step 51 had it taken before
  the tail flush ended. Whether the sequencer is meant to take it there was
  not worked out, and the scoreboard has not been shown to check such a
  tile.
- The ``short_reach`` task has not been run in its committed form. Its
  figures come from one run of the same cover statements before they were
  split from ``short_cover``.
- The twin proof reaches a whole partial render only in the short
  environment and with a lookup that answers with no line, so no tile is
  started ahead inside its window.
- A free of the vertex pages below a kept page is checked by the page count
  alone, not against the pages it should return.
- The heap proof runs the free-stack cache at a reduced size (two lines of
  four pages instead of eight of sixteen, and a spill limit of two instead
  of four) and allows one bus error in a run.
- The ordering proof has one colour target, so one beat a quad, and the
  Base build's one quad a clock, at 4 tags and 2 positions.

8.10 Coverage
=============

Line and branch coverage is measured on both builds with Verilator,
because the event simulator counts neither. ``make coverage`` builds every
unit testbench and the top-level testbench of each build with
``--coverage-line`` and ``--coverage-user``, runs the tests of
``dv/coverage/tests.list`` in parallel (``JOBS`` sets how many at once, by
default one per core), merges the data of each build with
``verilator_coverage`` and prints the figures of each unit and of the whole
RTL, build by build. Each line of the list names the builds a test runs in.
Only points in ``rtl/`` count, summed over every instance of a module, and
the testbench is not measured. The target is 90% of lines and 90% of
branches after exclusions, in each build.

``make ci`` runs coverage beside the tests, the mutants and the proofs, with a
job per core. The two top-level testbench builds are the longest single steps
of ``make ci``, and the scenes wait for them. Each compiles on half of the
jobs and counts a quarter of them against ``JOBS``, because its Verilator
step and its link run on one core. Verilator is allowed four output groups
per job (``--output-groups``). With its default of one group per job, the
Wide testbench's C++ was compiled as two files of 27.7 MB and 23.1 MB, and
the first of them took 25 minutes of wall time and the second 6 (the run of
``make ci`` in the run-time table below). With 16 groups, Verilator 5.052
compiled each of the 104 files on its own.

``dv/coverage/run.sh --build base`` (or ``wide``) measures one build, and
``--report`` merges and reports the data that earlier runs left in
``build/coverage`` without running a test.

The terms are used as follows:

- A line is a source line inside a block or an arm that Verilator
  instruments. It is hit when every point whose block contains it has
  counted at least once. Declarations, continuous assignments and
  structural files (``tpz_top_base``, ``tpz_walker``) carry no line point,
  though a conditional operator in an assignment is counted as branches.
- A branch is one arm of an ``if`` (an implicit ``else`` counts as an arm),
  one item of a ``case`` including ``default``, or one side of a conditional
  operator. Loop conditions, expression terms and toggles are not counted.

The run fails (exit status 1) when a build, a test, the merge or the report
fails, including a line of the data that the report cannot parse, a cover
point missing from the data, an exclusion that matches no point and an
exclusion without a written reason. A test
marked ``known`` in the list is on the known-issues list, and its failure
leaves its data out without failing the run. A figure below the target in
either build or a cover point that was not hit is printed on a ``coverage
SHORTFALL`` line and fails the run with exit status 3. The missed lines and
branches of each file are written to
``build/coverage/missed.base`` and ``build/coverage/missed.wide``.

Figures
-------

The figures are listed in the table below. They come from ``make
coverage`` within ``make ci`` on a clean clone of this release (97 test
runs, every one passed), which took 990 s of wall time with 8 jobs on a
machine of 8 cores, beside the other CI targets and layout runs at low
priority. Every test-plan cover point was hit in both builds (71 of 71).

.. table:: Line and branch coverage

   ================  ===============  ======  ===============  ======  ===============  ======  ===============  ======
   Unit              Base lines       %       Base branches    %       Wide lines       %       Wide branches    %
   ================  ===============  ======  ===============  ======  ===============  ======  ===============  ======
   registers         418 / 418        100.0   182 / 182        100.0   418 / 418        100.0   182 / 182        100.0
   setup             319 / 319        100.0   132 / 132        100.0   319 / 319        100.0   132 / 132        100.0
   walker            271 / 271        100.0   79 / 80          98.8    271 / 271        100.0   80 / 80          100.0
   list writer       927 / 940        98.6    365 / 376        97.1    927 / 940        98.6    365 / 376        97.1
   heap manager      601 / 609        98.7    224 / 230        97.4    601 / 609        98.7    224 / 230        97.4
   pass sequencer    1073 / 1130      95.0    430 / 462        93.1    1068 / 1130      94.5    427 / 462        92.4
   list reader       523 / 523        100.0   208 / 210        99.0    523 / 523        100.0   208 / 210        99.0
   rasterizer        606 / 606        100.0   277 / 278        99.6    606 / 606        100.0   277 / 278        99.6
   depth             770 / 794        97.0    229 / 238        96.2    787 / 794        99.1    234 / 238        98.3
   ordering buffer   343 / 345        99.4    101 / 104        97.1    345 / 345        100.0   104 / 104        100.0
   blend             427 / 441        96.8    145 / 152        95.4    437 / 441        99.1    148 / 152        97.4
   tile buffer       34 / 36          94.4    7 / 8            87.5    34 / 36          94.4    7 / 8            87.5
   load and store    1024 / 1033      99.1    455 / 465        97.8    1030 / 1034      99.6    460 / 466        98.7
   memory fabric     57 / 57          100.0   21 / 22          95.5    59 / 65          90.8    19 / 24          79.2
   common            399 / 423        94.3    109 / 117        93.2    399 / 423        94.3    109 / 117        93.2
   top               25 / 25          100.0   2 / 2            100.0   25 / 25          100.0   2 / 2            100.0
   total             7817 / 7970      98.1    2966 / 3058      97.0    7849 / 7979      98.4    2978 / 3061      97.3
   ================  ===============  ======  ===============  ======  ===============  ======  ===============  ======

Both builds meet the 90% target in total and in the lines of every unit.
On their own, the branches of the tile buffer (87.5%, one of 8 missed) and
the Wide memory fabric (79.2%) are below 90%.

Run time
--------

With the changed testbench builds, ``make coverage`` took 990 s within
``make ci`` on a clean clone of this release (above). The figures taken
before the change, during this release, are listed in the table below.
The 8 cores were shared with other jobs throughout, at a load average of 40
to 50, so each wall time mostly shows the share of the machine that the
step got, and the CPU time shows its work.

.. table:: Coverage run time

   ===================================  ====================  =============================  ===========
   Step                                 Testbench compile     Wall time                      CPU time
   ===================================  ====================  =============================  ===========
   ``make coverage`` in ``make ci``     2 jobs, 2 groups      2,013 s, with 18 unit builds   not taken
                                                              failed for lack of disk space
   Base testbench build in that run     2 jobs, 2 groups      639 s                          not taken
   Wide testbench build in that run     2 jobs, 2 groups      1,522 s                        not taken
   Wide testbench build, before         2 jobs, 2 groups      2,005 s                        635 s
   Wide testbench build, after          4 jobs, 16 groups     1,674 s                        711 s
   ===================================  ====================  =============================  ===========

The run within ``make ci`` had 8 jobs. The last two builds were started
together, with the script's Verilator flags, and the one after the change
ended 331 s sooner for 76 s more CPU time. A run of ``make coverage`` with 8
jobs before the change was stopped after 23 minutes, with neither testbench
built, and no run was made after the change, so no figure of the whole step
before and after is given. The Wide testbench built with 16 groups ran the
scene ``frame_1x1`` and passed its image check.

Exclusions
----------

Every exclusion is one line of ``dv/coverage/exclusions`` with its reason,
and a line can be limited to one build. The report prints how many lines
and branches each one removed. The exclusions are listed in the table below.

.. table:: Coverage exclusions

   ================================  ========================================
   Excluded                          Reason
   ================================  ========================================
   macro shape functions of          evaluated only at elaboration
   ``tpz_ram_1r1w``
   ``ifndef SYNTHESIS`` code in      checking code for assertions, not
   ``tpz_lw_alloc`` and              synthesized
   ``tpz_conv_to_f32``
   ``default`` arms of the state     every state encoding, or every named
   machines of ``tpz_list_writer``,  state with unused encodings only left
   ``tpz_regs``, ``tpz_lr_scan``     over, has an arm of its own
   and ``tpz_pass_ctx``
   ``default`` arm of the resolve    8 samples, which the Base build never
   scale in ``tpz_ldst_resolve``,    takes
   Base only
   ================================  ========================================

Verilator 5.052 counts no block whose last statement is a ``return``, even
when the block runs. Such blocks are no longer excluded. They are measured,
read as missed, and the report prints their lines and branches on a line of
their own in each build, so the figures rise as the functions are written
without a ``return``. In the runs of the table above they came to 355 lines and 95 branches in
each build.

Cover points
------------

The cover points are SystemVerilog cover properties in
``dv/coverage/tb_cover_plan.sv``, bound into ``tpz_core`` and observing its
unit interfaces (chapter 4). They cover the overflow use case and its corner
cases, overlapped contexts, ordered shading, the parameter range and bus
errors, and the cover points of the protocol model (section 5.10). Only the
top-level scenes contribute. A point of the parameter range is sampled when
a context is bound and must be hit in every build that declares it. Each
build declares the sample counts, target counts and tile shapes that it can
reach: 8 samples, 5 to 8 targets and the 8x8 tile exist in Wide only,
because the most demanding Base pass still fits a 16x8 tile. Every other
point must be hit in one build. The points are listed in the table below.

.. table:: Cover points

   ========================================  ====================================================
   Cover point                               Event
   ========================================  ====================================================
   ``cp_fence``                              a fence
   ``cp_fence_mid_triangle``                 a fence after some but not all tile entries of a
                                             triangle were taken by the list writer
   ``cp_fence_empty_replay``                 a fence with the replay buffer empty
   ``cp_fence_marker_oldest``                a fence with the end-of-pass marker oldest in the
                                             replay buffer
   ``cp_fence_second_in_pass``               a second fence before the pass's marker
   ``cp_fence_full_width``                   a fence in a pass 16384 pixels wide
   ``cp_replay``                             a replay
   ``cp_list_page_fail``                     a failed list-page allocation
   ``cp_partial_render``                     a partial render starts
   ``cp_partial_render_heap_empty``          a partial render running with no free page
   ``cp_partial_store``                      a partial store job
   ``cp_reload``                             a reload job
   ``cp_clear_after_flush``                  a tile first loaded after a flush, under a clear
                                             action
   ``cp_reload_stencil_only``                a reload of D24S8 in a pass with only the stencil
                                             test
   ``cp_resolve_after_flush``                a final store that resolves the largest sample count
                                             after a flush
   ``cp_free_vertex_to``                     vertex pages freed up to the kept page
   ``cp_free_list_all``                      every list page of a context freed
   ``cp_rebuild``                            a free-stack rebuild
   ``cp_page_aborted``                       an ABORTED answer on the page port
   ``cp_heap_too_small``                     a heap-too-small error
   ``cp_bin_during_render``                  a triangle taken while the other context renders
   ``cp_overflow_waits_render``              overflow raised while the other context renders
                                             (clocks)
   ``cp_bin_context_1``                      a triangle binned in context 1
   ``cp_page_next_pass``                     a page request for a pass other than the one binning
   ``cp_pass_aborted``                       a pass reported aborted
   ``cp_result_out_of_order``                a result returned while an older quad is in flight
   ``cp_frame_1x1``                          a 1x1 frame
   ``cp_frame_16384``                        a 16384x16384 frame
   ``cp_frame_partial_tile``                 a frame width that is not a multiple of the tile
                                             width
   ``cp_samples_1, _2, _4, _8``              1, 2, 4 and 8 samples (8 in Wide only)
   ``cp_targets_1 to _8``                    1 to 8 colour targets (5 to 8 in Wide only)
   ``cp_shape_32x32 to _8x8``                each tile shape (8x8 in Wide only)
   ``cp_color_rgba8 to _r32f``               each colour format on a target in use
   ``cp_ds_d16 to _s8``                      each depth and stencil format
   ``cp_load_clear, _load, _dontcare``       each colour load action on a target in use
   ``cp_store_store, _resolve, _dontcare``   each colour store action on a target in use
   ``cp_depth_early, _late``                 each depth mode with a depth attachment
   ``cp_depth_bounds_reject``                a quad rejected on the per-tile depth bounds
   ``cp_depth_bounds_kept``                  a quad checked on known depth bounds and kept
   ``cp_bus_error_list_write to _rt_store``  a bus error in each of the seven traffic classes
   ========================================  ====================================================

The counts are printed by ``make coverage``. The scenes written for the
points that no feature scene reached are listed in the table below. Each is
checked against the model like every other scene.

.. table:: Cover scenes

   =======================  =====  ==============================================
   Scene                    Build  Points
   =======================  =====  ==============================================
   cover_range              both   2 and 3 targets, 2 samples, don't-care loads
                                   and stores, 32x16, 16x16 and 16x8 tiles in
                                   Base, 32x16 and 16x16 in Wide
   cover_range_wide         Wide   8 samples, 5 to 8 targets, 16x8 and 8x8
                                   tiles
   cover_flush_heap_empty   both   a partial render with no free page (the low
                                   watermark is 0, so only a failed allocation
                                   fences), a 4x resolve after a flush in Base
   cover_heap_too_small     Base   a heap of 6 pages, below HEAP_MIN, under a
                                   triangle over 512 tiles, which the model
                                   decides must abort as too small. The check
                                   asks for the error in ``ERR_INFO``, the pass
                                   reported aborted, every page back, the
                                   target unwritten, and the next pass equal
                                   to the model
   cover_frame_16384        both   a 16384x16384 frame with no attachment. An
                                   error on its first list-writer burst, a
                                   write of its marker's tail flush, aborts it
                                   after its table clear of 262,144 entries, so
                                   the run takes about 585,000 clocks instead
                                   of 3.6 million with its final render. The
                                   abort in ENDING also fences with the marker
                                   oldest
   fence_marker_after_wait  both   a fence with the marker oldest after a wait
                                   for the older pass. Pass 1 overflows before
                                   pass 0 has returned its pages, and the last
                                   store response of pass 0 is aimed from the
                                   first triangle of pass 1 so that the wait
                                   ends in a fence in the clock its last
                                   triangle commits. The fence log must hold a
                                   fence above that triangle (``after_last``).
                                   It passes with the response 202 clocks
                                   after that first triangle (section 8.6)
   =======================  =====  ==============================================

The list-write bus error is reached by error_list_write, which now passes
and is in the list. The cover points that no test hit are listed in the
table below, each with the reason.

.. table:: Cover points not hit

   ==========================  =====================================================
   Cover point                 Reason
   ==========================  =====================================================
   ``cp_fence_marker_oldest``  A fence is not started while the marker is the
                               oldest replay entry (section 5.3), so the point
                               can only be met in the clock or two between a
                               wait for the older pass ending in a fence and the
                               fence pulse, or by the fence of a context aborted
                               in ENDING (section 5.7). The runs above had no
                               scene aborted in ENDING. abort_marker_flush_next_bound
                               and cover_frame_16384 are, and they hit it (below).
                               fence_marker_after_wait reached the clock after a
                               wait in both builds on the RTL before the last
                               timing changes, as a bound probe of the fence
                               showed. Aimed 202 clocks after the first
                               triangle of pass 1, it reaches the fence in
                               both builds, and coverage has not been run
                               again since.
   ``cp_heap_too_small``       cover_heap_too_small failed in the runs above,
                               because the pass never finished, and a failing
                               test adds no data. It passes now, and coverage
                               has not been run again since.
   ``cp_frame_16384``          range_frame_16384 runs about 7 million clocks, and
                               its generator took more than 6 GB before it was
                               stopped, so it runs in ``make test-range`` only,
                               in the event simulator, which counts no cover
                               point. cover_frame_16384 now reaches the point in
                               the coverage list (below).
   ==========================  =====================================================

66 of the 69 cover points were hit in the runs above, every parameter-range
point in each build that declares it except ``cp_frame_16384``. ``make
coverage`` reports the 3 misses as a shortfall. The two cover points of the
per-tile depth bounds (``cp_depth_bounds_reject`` and ``cp_depth_bounds_kept``)
joined the plan after those runs, and their figure is the one of the last
``make coverage`` in the README.

The scenes added to the list since were measured on their own, with
``dv/coverage/run.sh --list`` on a list of the ``fp`` unit test and the scenes
cover_frame_16384 and abort_marker_flush_next_bound in both builds, at
``JOBS=2`` on the shared machine. Every test passed, and ``cp_frame_16384``,
``cp_fence_marker_oldest`` and ``cp_fence_full_width`` were hit in each build.
cover_frame_16384 took 88 s (Base) and 130 s (Wide) of processor time. The
line and branch figures of that run cover only those tests and are not
figures of the RTL, and ``make coverage`` has not been run again with the
whole list.
