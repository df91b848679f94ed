.. ============================================================================
.. interface.rst : ports, registers and memory formats
.. ============================================================================

=============
2 Interface
=============

Topazolite-TBR is delivered as two tops, ``tpz_top_base`` and
``tpz_top_wide``, around one core. Every port is synchronous to the rising
edge of ``clk_i``. Struct ports use the packed types of ``tpz_pkg``, whose
bit layout is given with each port below (the first field listed is the most
significant).

2.1 Ports
=========

The ports common to both tops are listed in the table below.

=====================  =====  ========================  ==================================================
Port                   Dir    Width                     Function
=====================  =====  ========================  ==================================================
clk_i                  in     1                         clock, 333 MHz
rst_ni                 in     1                         asynchronous reset, active low
apb_psel_i             in     1                         APB4 select
apb_penable_i          in     1                         APB4 enable
apb_pwrite_i           in     1                         APB4 write
apb_paddr_i            in     12                        APB4 byte address
apb_pwdata_i           in     32                        APB4 write data
apb_pstrb_i            in     4                         APB4 write strobes
apb_pprot_i            in     3                         APB4 protection, ignored
apb_pready_o           out    1                         APB4 ready
apb_prdata_o           out    32                        APB4 read data
apb_pslverr_o          out    1                         APB4 error
irq_o                  out    1                         interrupt, level, active high
tri_valid_i            in     1                         triangle beat valid
tri_ready_o            out    1                         triangle beat ready
tri_i                  in     305 (tri_beat_t)          triangle or end-of-pass marker
page_req_valid_i       in     1                         page request valid
page_req_ready_o       out    1                         page request ready
page_req_i             in     8 (page_req_t)            pass identity of the request
page_rsp_valid_o       out    1                         page response valid
page_rsp_ready_i       in     1                         page response ready
page_rsp_o             out    42 (page_rsp_t)           status and page address
quad_valid_o           out    1                         quad issue valid
quad_ready_i           in     1                         quad issue ready
quad_o                 out    115 / 230                 quads to the shader cores (shader_issue_t)
result_valid_i         in     1                         shader result valid
result_ready_o         out    1                         high except in reset and in the first clock after it
result_i               in     529 / 1058                shader results (shader_return_t)
=====================  =====  ========================  ==================================================

``tpz_top_base`` has one AXI4 manager with the prefix ``m_axi_`` and 128-bit
data, which carries every traffic class. ``tpz_top_wide`` has two, ``m_axi_hp_``
(128-bit) for the heap-side classes and ``m_axi_rt_`` (256-bit) for
``RT_LOAD`` and ``RT_STORE``. Each manager has the full AXI4 signal set listed
in the table below, with the direction suffix ``_o`` or ``_i``.

==================================================  ========================================
Signals                                             Values driven by the block
==================================================  ========================================
awid, awaddr (40), awlen, awsize, awvalid, awready  ID of section 2.6, INCR bursts
awburst, arburst                                    always INCR (01)
awlock, arlock                                      always 0
awcache, arcache                                    always 0011
awprot, arprot                                      always 000
awqos, arqos                                        8 for render-target classes, 0 otherwise
wdata, wstrb, wlast, wvalid, wready                 write data in address order
bid, bresp, bvalid, bready                          any order across IDs
arid, araddr, arlen, arsize, arvalid, arready       ID of section 2.6
rid, rdata, rresp, rlast, rvalid, rready            any order across IDs
==================================================  ========================================

2.2 Timing and reset
====================

Inputs are sampled on the rising edge of ``clk_i``. A synthesis constraint
allows 40% of the 3.0 ns period for the external input delay and 40% for
the external output delay on every port except the clock and reset.

``rst_ni`` is asserted asynchronously and released through a two-stage
synchronizer, so the core leaves reset on the second rising edge after
``rst_ni`` rises. While the core is in reset every ready output
(``apb_pready_o``, ``tri_ready_o``, ``page_req_ready_o``, ``result_ready_o``,
``awready`` and ``arready`` are inputs) is low and every valid output
(``page_rsp_valid_o``, ``quad_valid_o``, ``awvalid``, ``wvalid``, ``arvalid``)
is low, so no transfer completes into logic in reset. The block has one
clock domain, and a reset returns every register, queue, context and counter
to its reset value. Every register of section 2.7 resets to zero, so the
heap reads as not initialized (``HEAP_FREE`` 0, ``STATUS`` 0x80), both contexts
are idle and unbound with epoch 0, the queue and fence log are empty, and no
interrupt is enabled. Memory keeps its contents across a reset, and section
5 gives the table clear that makes stale tile-table entries harmless.
Transfers that were in flight on the AXI ports when the reset was asserted
are abandoned, and the memory subsystem must be reset with the block. A page
request or a quad in flight at a reset is abandoned in the same way: the
request gets no response, and a result of a quad issued before the reset
could complete a new quad that reuses its tag. The geometry stage and the
shader cores must therefore be reset with the block.

2.3 Triangle input
==================

A beat is transferred when ``tri_valid_i`` and ``tri_ready_o`` are both high.
The fields of ``tri_beat_t`` are listed in the table below.

=========  ========  ==============================================================
Field      Bits      Meaning
=========  ========  ==============================================================
eop        304       end-of-pass marker, every other field ignored
seq        303:280   sequence number within the pass
attr       279:240   byte address of the 32-byte position record, 32-byte aligned
v[2]       239:160   vertex 2
v[1]       159:80    vertex 1
v[0]       79:0      vertex 0: x 79:56, y 55:32 (16.8 signed fixed point), z 31:0 binary32
=========  ========  ==============================================================

Beats belong to the bound passes in submission order, and each pass ends
with exactly one marker. Sequence numbers start at zero in each pass and
strictly increase, with gaps allowed, up to 2^24 - 1. The position record of
a triangle must be in memory before the triangle is presented, in a vertex
page granted for the same pass, and a triangle's page must have been granted
no later than the page of any later triangle of the pass. The block never
writes vertex pages.

``tri_ready_o`` is low while no pass is binning, so a beat presented before
the first pass is bound waits on the port.

2.4 Page port
=============

The geometry stage asks for a 4 KB vertex page with ``page_req_i.pass``, the
identity of the pass that will use it (the value read from
``REG_SUBMIT_STATUS`` after its submission). Responses come in request order,
one per request. The fields of ``page_rsp_t`` are listed in the table below.

==========  ======  ==========================================================
Field       Bits    Meaning
==========  ======  ==========================================================
status      41:40   ``PAGE_OK`` (0), ``PAGE_ABORTED`` (1) or ``PAGE_RETRY`` (2)
addr        39:0    page address, 4 KB aligned, valid with ``PAGE_OK``, zero
                    otherwise
==========  ======  ==========================================================

Requests enter a two-entry buffer, so ``page_req_ready_o`` depends on no
input in the same clock. It is low while the buffer is full and in the first
clock after reset. The oldest buffered request is answered by the rules of
section 5.2. Only a request of the binning pass waits in the buffer. It
waits while its context is fenced or waiting
for pages, while the context holds its limit under the vertex cap of section
5.2 (``REG_VERTEX_CAP``), and while the free stack is empty. A request for
any other pass that cannot be granted at once is answered ``PAGE_RETRY`` with
no page. This is the case for a pass that is not yet bound, for a pass that
is bound but not binning while its context holds its limit, the free stack
is empty or the heap is not ready, and for a pass whose end-of-pass marker
has been taken.

The geometry stage must take every response, of any pass and status, without
waiting for a beat to be taken, for another response or for a pass to move
on, because the port answers nothing behind a response that is not taken.
After ``PAGE_RETRY`` the geometry stage asks for that page again later, as a
new request behind every request it has already made. It must not make a
beat, a marker, a response or a page request of an older pass wait for that
page, because the retried request can only be granted once the older pass
has moved on. The pages of a pass are granted in the order of the requests
that are granted, and the geometry stage must use them in that order
(section 2.3).

A request is answered from the state of its pass when it leaves the buffer,
and a pass stops binning in the second clock after its end-of-pass marker is
taken. A request taken in the same clock as the marker or earlier can
therefore still be granted, and that page is returned with the other pages of
the pass at its release. A request taken after the marker gets no page. It is
answered ``PAGE_RETRY``, after a wait while its context is fenced or waiting
for pages, and is not asked again.

When the pass has been aborted the response is ``PAGE_ABORTED`` with no page.
The geometry stage must then stop writing records for that pass and present
the pass's end-of-pass marker, after which the block returns every page of
the pass. A later response to a request for that pass is ``PAGE_ABORTED`` or,
once the pass has been released, ``PAGE_RETRY``, and the geometry stage asks
no more for it.

While a page request is held, the geometry stage must keep presenting, in
order, every beat whose position record it has already written, and the
end-of-pass marker of any pass whose records are complete. A held request can
be waiting for exactly those beats (section 5.7).

2.5 Shader ports
================

Quads leave on ``quad_o`` when ``quad_valid_o`` and ``quad_ready_i`` are both
high. A beat holds one quad in the Base build and up to two in the Wide build,
each with its own valid bit (``shader_issue_t``: ``valid`` in the top bits,
then ``quad[QUADS_PER_CLK-1:0]``). The fields of ``shader_quad_t`` are listed
in the table below.

==========  =========  ======================================================
Field       Bits       Meaning
==========  =========  ======================================================
tag         113:106    tag, unique among quads in flight
pass        105:98     pass identity
seq         97:74      sequence number of the triangle
attr        73:34      position record address of the triangle
x           33:19      pixel x of the quad's top-left pixel
y           18:4       pixel y of the quad's top-left pixel
pix_mask    3:0        pixels with a covered sample, bit p for pixel p
==========  =========  ======================================================

Pixels are numbered (0,0), (1,0), (0,1), (1,1) inside the quad. In the Wide
build a quad at an even position inside its tile is issued on lane 0 and one
at an odd position on lane 1, and every result beat of a quad must return on
the lane on which the quad was issued (the lane is also bit 0 of the tag). The shader
returns, for every quad, one result beat per colour target of the pass
(``target`` 0 upwards) or one beat when the pass has none, in any order across
quads and with any latency. Results are never refused: ``result_ready_o`` is
high except in reset and in the first clock after it, like
``page_req_ready_o``. The fields of ``shader_result_t`` are
listed in the table below.

==========  =========  ======================================================
Field       Bits       Meaning
==========  =========  ======================================================
tag         527:520    tag of the quad
target      519:517    colour target of this beat
last        516        final beat of the quad
discard     515:512    pixels discarded by the shader, equal on every beat
color       511:0      binary32 RGBA per pixel, pixel p channel c at bits
                       p*128 + c*32 (c = 0 red to 3 alpha)
==========  =========  ======================================================

2.6 AXI traffic classes and IDs
===============================

Every transfer carries a 6-bit ID whose top three bits are its traffic class
and whose low three bits are a sub-ID chosen by the unit. The classes are
listed in the table below.

=====  ============  ================  =====================================================
Code   Class         Source            Transfers
=====  ============  ================  =====================================================
0      LIST_WRITE    list writer       chunk writes, tile-table reads and writes
1      HEAP          heap manager      free-stack fills and spills, page-log reads and writes
2      LIST_READ     list reader       tile-table and chunk reads
3      VERTEX        list reader       position record reads
4      BITMAP        pass sequencer    stored-bitmap reads and writes, table clear
5      RT_LOAD       load/store        render-target reads
6      RT_STORE      load/store        render-target writes
=====  ============  ================  =====================================================

Bursts are INCR, at the full data width of the port, and never cross a 4 KB
boundary. Write data is sent in the order of the write addresses. Every
write of the list writer, chunk and tile-table writes alike, uses one ID, so
they complete and are acknowledged in issue order. On the
Base build's single port render-target requests win arbitration, except that
after three render-target grants in a row a waiting heap-side request is
served, which leaves heap traffic at least a quarter of the address slots.

In the Wide build the read data channel of ``m_axi_rt_`` passes a two-beat
register slice before the load and store unit. ``m_axi_rt_rready_o`` is
therefore driven from a register and never depends on ``m_axi_rt_rvalid_i``
in the same clock. It is high whenever the slice has room for a beat, and low
while the core is in reset and in the first clock after reset. Each read beat
reaches the load and store unit one clock after it is accepted on the port.

An ``SLVERR`` or ``DECERR`` response aborts the pass that owns the transfer
(section 5). The block keeps at most 8 write bursts granted and waiting for
their data in the fabric, 32 render-target reads outstanding in the Base build
and 64 in the Wide build. The list reader keeps at most 32 tile-table reads,
16 chunk reads and 128 position record reads outstanding.

2.7 Register map
================

The registers are 32 bits wide and word aligned. The slave registers each
request in the setup phase and completes every transfer after one wait state. A write to an address not
marked writable, or an access to an unmapped address, completes with
``PSLVERR``. A read of the write-only registers ``CTRL`` and ``SUBMIT``
completes with OKAY and reads zero. The registers are listed in the table below.

=======  =================  ======  ==========================================================
Offset   Name               Access  Contents
=======  =================  ======  ==========================================================
0x000    ID                 RO      0x54505A01
0x004    BUILD              RO      [0] Wide build, [7:4] colour targets, [11:8] log2 of the
                                    sample limit, [15:12] quads per clock
0x008    CTRL               WO      [0] start heap initialization, [1] clear counters and fence log
0x00C    STATUS             RO      [2:0] queued passes, [3] heap ready, [4] heap faulted,
                                    [6:5] contexts bound, [7] idle, [8] heap size refused
0x010    IRQ_STATUS         W1C     [0] pass done, [1] error, [2] submission refused, [3] heap ready
0x014    IRQ_ENABLE         RW      enables of IRQ_STATUS, same bits
0x018    SUBMIT             WO      [0] submit the staged descriptor
0x01C    SUBMIT_STATUS      RO      [7:0] identity of the last accepted pass, [8] last submission
                                    refused, [11:9] refusal code, [23:16] next pass identity
0x020    ERR_INFO           RO      [0] valid, [3:1] code, [6:4] class, [8:7] response,
                                    [23:16] pass, [24] context
0x024    ERR_ADDR_LO        RO      address of the failed burst, bits 31:0
0x028    ERR_ADDR_HI        RO      bits 39:32
0x02C    DONE_PASS          RO      [7:0] last finished pass, [8] it was aborted, [31:16] passes
                                    finished since reset. Only the last pass is held, so the
                                    status of a pass that finishes in the clock before another
                                    is not kept (aborted passes after a heap error can finish
                                    in consecutive clocks).
0x040    HEAP_BASE_LO       RW      heap base bits 31:12 (bits 11:0 read zero)
0x044    HEAP_BASE_HI       RW      heap base bits 39:32
0x048    HEAP_PAGES         RW      [20:0] pages in the heap, at most 2^20, because list
                                    chunks hold 20-bit page numbers (section 3.4)
0x04C    STACK_BASE_LO      RW      free-stack base bits 31:6
0x050    STACK_BASE_HI      RW      bits 39:32
0x054    LOW_MARK           RW      [20:0] low watermark in pages
0x058    RESUME_MARK        RW      [20:0] resume watermark in pages
0x05C    VERTEX_CAP         RW      [7:0] vertex pages a context may hold beyond its anchor
                                    page (section 5.2)
0x060    HEAP_FREE          RO      [20:0] free pages
0x064    CTX0_PAGES         RO      [15:0] list pages, [31:16] vertex pages held by context 0
                                    (saturating)
0x068    CTX1_PAGES         RO      the same for context 1
0x080    CTX0 block         RW      context 0 registers, below
0x0C0    CTX1 block         RW      context 1 registers, below
0x100    CYCLES_LO / HI     RO      clocks since reset or clear (0x100, 0x104)
0x108    TRIANGLES          RO      triangle beats accepted
0x10C    TILES              RO      tiles stored
0x110    QUADS              RO      quads issued to the shader cores
0x114    RT_RD_LO / HI      RO      render-target bytes read (0x114, 0x118)
0x11C    RT_WR_LO / HI      RO      render-target bytes written (0x11C, 0x120)
0x124    FLUSHES            RO      partial renders started, each counted when its first
                                    tile starts (section 5.4)
0x128    FENCE_LOG          RO      a read removes the oldest fence, [31:24] pass, [23:0] N.
                                    A fence is logged when N is taken, and a cancelled
                                    fence is never logged (section 5.4).
0x12C    FENCE_COUNT        RO      [4:0] fences in the log, at most 16
0x130    DEPTH_REJECTS      RO      quads rejected on the per-tile depth bounds, wrapping
                                    (section 6.4)
0x400    descriptor         RW      staging registers, section 2.8
=======  =================  ======  ==========================================================

Each context block holds the registers listed in the table below, at the
block's offset plus the offset shown.

=======  ==============  ======  =================================================
Offset   Name            Access  Contents
=======  ==============  ======  =================================================
0x00     TABLE_LO / HI   RW      tile-table base, 64-byte aligned (0x00, 0x04)
0x08     BITMAP_LO / HI  RW      stored-bitmap base, 64-byte aligned (0x08, 0x0C)
0x10     LIST_LOG_LO/HI  RW      list-page log base, 64-byte aligned (0x10, 0x14)
0x18     VTX_LOG_LO/HI   RW      vertex-page log base, 64-byte aligned (0x18, 0x1C)
0x20     EPOCH           RW      current epoch; a write takes effect only with all four
                                 strobes
0x24     STATE           RO      [3:0] sequencer state, [15:8] pass, [16] bound
=======  ==============  ======  =================================================

Software initializes the heap by writing the heap registers and then
``CTRL[0]``, and waits for ``STATUS[3]``, before its first submission. A ``CTRL[0]`` write while
``HEAP_PAGES`` is above 2^20 starts no initialization and sets ``STATUS[8]``,
which is cleared by the next ``CTRL[0]`` write that starts one. An
initialization takes ``HEAP_PAGES`` and ``STACK_BASE`` as they are when it
starts, and the heap keeps that page count and stack base, through a rebuild
after a heap error too, until the next initialization. A write of either
register to an initialized heap therefore takes effect only with the next
``CTRL[0]``. ``HEAP_BASE``, ``LOW_MARK``, ``RESUME_MARK`` and ``VERTEX_CAP``
are used from one clock after they are written. A pass is staged in the descriptor
registers and submitted by writing ``SUBMIT[0]``. A submission is refused when
the queue already holds four passes (code 4) or when the descriptor is not
legal (code 5), and ``IRQ_STATUS[2]`` is set. The oldest queued pass is bound
to the next context in strict alternation (context 0, then 1, then 0) as soon
as that context is free. Refusal codes and error codes use the values of
``err_code_e``.

A context becomes free in the clock after the one in which its pass is
reported done, which is the clock at whose end ``DONE_PASS`` and
``IRQ_STATUS[0]`` change (clock R). A bind takes the oldest queued pass out
of the queue in the first clock in which the queue is not empty, the next
context in alternation is free and no other bind is under way. A bind is
under way in its first clock and the three clocks that follow, and the pass
reads as bound in ``STATE[16]`` from the clock after those four. With the
binder idle the pass therefore leaves the queue in clock R+1, and
``STATUS[2:0]`` shows the lower count from clock R+2, the first clock in
which ``irq_o`` can be high for the pass done. A submission is checked
against the queue in the first clock of its access phase (``PSEL`` and
``PENABLE`` high, ``PREADY`` low). Its check sees the entry that a bind frees
in that same clock, so with a full queue a submission whose access phase
starts in clock R+1 or later is accepted, and one whose access phase starts
in clock R or earlier is refused with code 4.

The first error report is held in ``ERR_INFO`` and the address registers
until software clears ``IRQ_STATUS[1]``. For a HEAP-class error while no
context holds a pass (a free-stack fill that fails with both contexts idle)
the pass and context fields of ``ERR_INFO`` are undefined. When two units report in the same
clock the lowest-numbered source wins, in the order list writer, heap
manager, pass sequencer, list reader and load/store.

For a read, ``ERR_INFO[8:7]`` holds the response of the first beat of the
burst that returned ``SLVERR`` or ``DECERR``, whatever the later beats return.
A burst answered ``DECERR`` on beat 0 and ``OKAY`` on the others is therefore
reported as ``DECERR`` (3).

2.8 Descriptor
==============

The staging registers hold one pass descriptor. A submission copies them, so
they can be rewritten at once for the next pass. The fields are listed in the
table below.

=======  ==================  ==================================================================
Offset   Name                Fields
=======  ==================  ==================================================================
0x400    FRAME               [14:0] width, [30:16] height, 1 to 16384 pixels each
0x404    MODE                [1:0] log2 of samples, [7:4] colour targets, [9:8] cull mode
                             (0 none, 1 clockwise, 2 counter-clockwise), [10] front face is
                             counter-clockwise, [11] scissor enable
0x408    SCISSOR_X           [14:0] first column, [30:16] column after the last
0x40C    SCISSOR_Y           [14:0] first row, [30:16] row after the last
0x410    SAMPLE_POS_LO       byte s = sample s position, [3:0] x and [7:4] y in 1/16 pixel
0x414    SAMPLE_POS_HI       samples 4 to 7
0x418    BLEND_CONST         red, green, blue, alpha binary32 at 0x418 to 0x424
0x440    DS_BASE_LO / HI     depth/stencil base (0x440, 0x444), 64-byte aligned
0x448    DS_PITCH            [23:0] bytes per row, multiple of 64
0x44C    DS_FORMAT           [2:0] format (``ds_fmt_e``), [5:4] depth load, [7:6] stencil load,
                             [9:8] depth store, [11:10] stencil store
0x450    DS_CLEAR            clear depth, binary32
0x454    DS_CONTROL          [7:0] clear stencil, [8] depth test, [11:9] depth function,
                             [12] depth write, [13] late mode, [14] stencil test
0x458    STENCIL_FRONT       [2:0] function, [6:4] fail, [10:8] depth fail, [14:12] pass
0x45C    STENCIL_FRONT_MASK  [7:0] reference, [15:8] read mask, [23:16] write mask
0x460    STENCIL_BACK        as STENCIL_FRONT
0x464    STENCIL_BACK_MASK   as STENCIL_FRONT_MASK
0x480    target 0            colour target block, below. Target t is at 0x480 + 0x40*t for t
                             below the build's target limit. In the Base build the blocks of
                             targets 4 to 7 are unmapped and answer ``PSLVERR``.
=======  ==================  ==================================================================

Each colour target block holds the fields listed in the table below.

=======  ===============  ===================================================================
Offset   Name             Fields
=======  ===============  ===================================================================
0x00     BASE_LO / HI     base (0x00, 0x04), 64-byte aligned
0x08     PITCH            [23:0] bytes per row, multiple of 64
0x0C     FORMAT           [2:0] format (``color_fmt_e``), [5:4] load, [9:8] store,
                          [15:12] write mask (red to alpha), [16] blend enable
0x10     BLEND            [3:0] source colour factor, [7:4] destination colour factor,
                          [11:8] source alpha factor, [15:12] destination alpha factor,
                          [18:16] colour operation, [22:20] alpha operation
0x14     CLEAR_LO / HI    clear value in the target's memory format (0x14, 0x18)
0x1C     RESOLVE_LO / HI  resolved image base (0x1C, 0x20), 64-byte aligned
0x24     RESOLVE_PITCH    [23:0] bytes per row of the resolved image
=======  ===============  ===================================================================

The enumerations are those of ``tpz_pkg`` and of the C header
``sw/tpz_regs.h``. A descriptor is legal when the width and height are 1 to
16384, the sample count and target count are within the build's limits, every
target below the target count has a format, depth and stencil stores are not
``STORE_RESOLVE``, and an enabled scissor is not empty.

2.9 Memory formats
==================

Software provides the regions listed in the table below. All multi-byte
values are little-endian.

================  ===================================  ============  ==========================
Region            Size                                 Alignment     Written by
================  ===================================  ============  ==========================
heap              4096 bytes per page                  4 KB          list writer, geometry
free stack        4 bytes per heap page                64 bytes      heap manager
tile table        32 bytes per tile, per context       64 bytes      list writer, sequencer
stored bitmap     one bit per tile, rounded up to      64 bytes      pass sequencer
                  64 bytes, per context
list-page log     4 bytes per heap page, rounded up    64 bytes      heap manager
                  to 64 bytes, per context
vertex-page log   4 bytes per heap page, rounded up    64 bytes      heap manager
                  to 64 bytes, per context
render targets    pitch times height                   64 bytes      load/store
================  ===================================  ============  ==========================

**Tile-table entry.** Tile ``t = tile_y * tiles_x + tile_x`` has a 32-byte
entry at ``table_base + 32*t`` with the fields listed in the table below
(``table_entry_t``, byte offsets).

=======  ===========  ==============================================================
Bytes    Field        Meaning
=======  ===========  ==============================================================
0-3      epoch        the entry is valid only when it equals the context's epoch
4-7      head_chunk   heap-relative index of the first chunk
8-11     tail_chunk   index of the chunk being filled
12-14    first_seq    sequence number of the first entry
15       tail_offset  next free byte in the tail chunk, 0 to 60
16-18    last_seq     sequence number of the last entry
19       reserved     zero
20-24    last_rec     record index (address divided by 32) of the last entry
25-31    reserved     zero
=======  ===========  ==============================================================

**Chunks.** Chunk ``c`` is the 64 bytes at ``heap_base + 64*c``, so list page
``p`` holds chunks ``64p`` to ``64p+63``. Bytes 0 to 59 hold entries and
bytes 60 to 63 the index of the next chunk of the list. An entry never
straddles two chunks, and a byte 0x00 where an entry would start pads the
rest of the chunk. The list ends at the tail chunk and offset of its table
entry.

**Entries.** Each entry is coded against the previous entry of the same list.
The short form (2 bytes) has byte 0 bit 7 clear, byte 0 bits 6:0 the
sequence delta (1 to 127) and byte 1 the record delta (0 to 127, in 32-byte
records). It is used only when the record is in the same 4 KB page as the
previous entry's record. Otherwise, and for the first entry of a list, the
long form (8 bytes, one little-endian 64-bit word ``L``) is used, with
``L[7]`` set, ``L[6:0]`` record index bits 34:28, ``L[31:8]`` the sequence
number, ``L[59:32]`` record index bits 27:0 and ``L[63:60]`` zero.

**Position record.** The 32-byte record of a triangle (``vertex_rec_t``)
holds x0, y0, x1, y1, x2, y2 as 24-bit fields from byte 0 (16.8 signed fixed
point), then z0, z1, z2 as binary32 from byte 18, and two reserved bytes.

**Page logs and free stack.** A log is a ring of 32-bit heap-relative page
numbers in allocation order. It is written and read in whole 64-byte lines,
so a heap whose page count is not a multiple of 16 also uses the last,
partly filled line of its log region. The free stack is an array of 32-bit
page numbers that grows upward from ``stack_base``. Only whole lines of it
are written, so it stays within 4 bytes per heap page. Heap initialization
pushes pages from ``HEAP_PAGES - 1`` down to 0, so page 0 is allocated
first. Every page-log and free-stack access lies inside its region for the
page count of the last initialization (section 2.7).

**Stored bitmap.** Bit ``t mod 8`` of byte ``t div 8`` is the stored bit of
tile ``t``.

**Render targets.** Sample ``s`` of pixel ``(x, y)`` of an attachment with
``S`` samples is at ``base + y*pitch + (x*S + s)*b``, where ``b`` is 4 bytes
for RGBA8, RGB10A2, R32F, D24S8 and D32F, 8 for RGBA16F, 2 for D16 and 1 for
S8. RGBA8 holds red in the lowest byte, RGB10A2 red in bits 9:0 and alpha in
bits 31:30, RGBA16F red in the lowest half word, and D24S8 depth in bits 23:0
and stencil in bits 31:24. A resolved image has one sample per pixel at
``resolve_base + y*resolve_pitch + x*b``. Only pixels inside the frame are
read or written. Memory under a don't-care store, and the multisample image of
a resolved target after the final render, is undefined after the pass.

2.10 Requests that meet
=======================

The outcome where two requests meet on one address or resource is listed in
the table below.

===================================================  ================================================
Case                                                 Outcome
===================================================  ================================================
staging write in the same clock as SUBMIT            impossible on APB; a submission copies the
                                                     staging registers as they are in that clock
SUBMIT to a full queue in the clock of a bind        accepted when the bind takes its pass out of
                                                     the queue in the first clock of the
                                                     submission's access phase (section 2.7)
context register written while the context is bound  undefined; software writes a context only
                                                     while STATUS shows it unbound
EPOCH written while the context is bound             undefined, as above
heap register or CTRL[0] while a pass is bound and   undefined; initialize only while STATUS[7] is set
STATUS[4] is clear
heap register or CTRL[0] while STATUS[4] is set      allowed whatever the queue and contexts hold; the
                                                     aborted passes finish once the heap is ready
                                                     (section 5.7)
IRQ_STATUS cleared in the clock of a new event       the new event's bit stays set
two error reports in one clock                       the lowest-numbered source is captured
FENCE_LOG read while empty                           reads zero; fences past 16 unread are dropped
two page requests                                    served in request order
page request for a pass of the other context         granted from the same stack in request order
render targets overlapping each other or a region    undefined
of section 2.9
pass k store and pass k+1 load of one address        pass k+1 reads pass k's data, because its load
                                                     waits for the store records of pass k
                                                     (render chapter, section 6.7)
partial-render store of a tile and a later render's  the reload reads the stored data, because it
reload of it                                         waits for the tile's store record
pass k store and pass k+1 store to one address       pass k+1's data is left, because the bursts are
                                                     issued in order on one write ID
tail-flush write and partial-render read of one      the read is issued only after the write's
tile-table entry                                     response (passes chapter, section 5.5)
list-writer chunk write and partial-render read of   the read is issued only after the write's
one chunk                                            response (passes chapter, section 5.5)
shader result with a tag not in flight, or twice     protocol violation, undefined
reads and writes of different classes to one         order free, except the orders of the memory
address                                              system section of the specification
===================================================  ================================================
