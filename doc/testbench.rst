.. ============================================================================
.. testbench.rst : top-level testbench and its models
.. ============================================================================

=============
9 Testbench
=============

The top-level testbench ``tb_top`` holds one top of the block and models of
everything around it: the software on the APB port, the geometry stage, the
shader cores and the memory behind each AXI4 manager port. The Base top is
built by default and the Wide top when ``TPZ_WIDE`` is defined, from the file
lists ``dv/tb/tb_base.f`` and ``dv/tb/tb_wide.f``. A run executes one scene,
a folder of stimulus files written by the scene generator, and writes the
memory regions named by the scene back into that folder, where the scene
checker compares them with the reference model. The same sources run in the
event simulator and in Verilator. Every model draws its random choices from
its own generator, seeded from ``+SEED`` and a fixed salt, so a seed gives the
same stimulus in both simulators.

9.1 Structure
=============

The instances of ``tb_top`` are listed in the table below. Shared state (the
plusargs, the memory image, the colour targets of each pass and the error
count) is kept in the package ``tb_pkg``.

=====================  ================  ==================================================
Instance               Module            Function
=====================  ================  ==================================================
u_dut                  tpz_top_base      design under test, or ``tpz_top_wide``
u_apb                  tb_apb_driver     runs ``apb.txt``, drives ``rst_ni``, APB checks
u_geom                 tb_geom           runs ``geom.txt`` on the page port and triangle input
u_shader               tb_shader         accepts quads and returns results
u_reset                tb_reset_monitor  traffic at each reset, ``reset_log.txt``
u_mem                  tb_axi_mem        memory of the Base build's 128-bit port
u_mem_hp, u_mem_rt     tb_axi_mem        memories of the Wide build's 128-bit and 256-bit ports
=====================  ================  ==================================================

The memory models of one build share a single sparse image, so both Wide
ports see the same address space. A 4 KB page whose every word has been
written with one value is held as that value, so a stored render target of
a 16384x16384 frame fits in the simulator's memory.

9.2 Scene Files
===============

The files of a scene folder are listed in the table below. Addresses and data
are hexadecimal without a prefix. Pass identities in ``geom.txt`` and the
cycle counts of ``IDLE`` and ``RESET`` are decimal. Blank lines and lines
starting with ``#`` are skipped, and any other line that does not parse fails
the test.

==============  ==========  =====================================================
File            Written by  Content
==============  ==========  =====================================================
apb.txt         generator   software program, section 9.4
geom.txt        generator   ``PASS id``, ``T seq x0 y0 z0 x1 y1 z1 x2 y2 z2``, ``EOP``,
                            and the directed lines of section 9.5
mem_init.txt    generator   ``addr word32``, initial memory
dump.txt        generator   ``D addr bytes``, regions read back at the end
plusargs.txt    generator   one plusarg per line, section 9.3
expect.txt      generator   expected bytes, read only by the checker
mem_out.txt     testbench   ``addr word32`` for every word overlapping a region,
                            or ``addr word32 count`` for a page of equal words
apb_log.txt     testbench   ``addr data`` for every logged read
tb_status.txt   testbench   ``PASS`` or ``FAIL reason``, then ``cycles N``
shade_log.txt   self-test   shader results, section 9.11
axi_error.txt   testbench   the failed burst (direction, ID, address, beats,
                            response), the cycle of its response and, after a
                            HEAP-class error, every later heap write
geom_pages.txt  testbench   heap-error scenes only: page grants, ``ABORTED``
                            answers, record writes and accepted markers
reset_log.txt   testbench   per reset, the ports with a transfer open or waiting
                            when ``rst_ni`` fell, and per release, the inputs
                            presented in the first clock out of reset
==============  ==========  =====================================================

9.3 Plusargs
============

The plusargs are listed in the table below. A percentage is the share of
clocks in which a ready is low or a valid is withheld. The scene runner
refuses a plusarg name that is not in this table.

==================  =========  =================================================================
Plusarg             Default    Function
==================  =========  =================================================================
+SCENE_DIR=path     ``.``      scene folder
+SEED=n             1          seed of every model's generator
+WATCHDOG=n         2000000    clocks after which the test fails
+MEM_LAT=n          200        clocks from a burst's acceptance to its response
+MEM_BP=p           10         AWREADY, WREADY, ARREADY low and BVALID, RVALID gaps
+MEM_REORDER=1      0          responses of different IDs in random order, latency up to 1.5 times
+MEM_INTERLEAVE=1   0          read beats of different IDs interleaved
+MEM_FILL=zero      hash       value of words never written, section 9.6
+LIST_ORDER=1       0          a list read that overlaps an unanswered list write fails the test
+ERR_CLASS=c        none       traffic class that gets one error response
+ERR_NTH=k          1          the k-th burst of class ``c``, counted from 1, gets the error
+ERR_RESP=r         2          error response, 2 (SLVERR) or 3 (DECERR)
+ERR_BEAT=b         none       the failed burst is a read with the error on beat b alone
+SHADER_MIN=a       1          shortest result latency in clocks
+SHADER_MAX=b       400        longest result latency in clocks
+SHADER_ORDER=o     random     ``random`` or ``newest``, section 9.7
+SHADER_BP=p        10         ``quad_ready_i`` low
+SHADE_ALPHA=0      1          alpha forced to 1.0
+SHADE_DISCARD=1    0          shader discards enabled
+GEOM_AHEAD=n       2          vertex pages the geometry stage may hold ahead, section 9.5
+GEOM_GAP=p         10         ``tri_valid_i`` withheld and ``page_rsp_ready_i`` low
+GEOM_NEXT=n        0          pages asked for the next pass when a pass starts, section 9.5
+GEOM_RECORDS=n     128        position records written to a vertex page, 1 to 128
+GEOM_RETRIES=n     0          ``PAGE_RETRY`` answers the geometry stage must have received
+HOLD_CLASS=c       none       traffic class of the burst whose response is aimed, section 9.10
+HOLD_NTH=k         1          the k-th burst of class ``c``, counted as for ``+ERR_NTH``
+AIM_BEAT=n         none       the n-th beat taken on the triangle input, markers included
+AIM_DELAY=d        0          clocks from that beat to the held response
+HOLD_QUADS=n       0          quads that must be issued while the response is held
==================  =========  =================================================================

9.4 Reset and the Software Program
==================================

``rst_ni`` is high at time zero and falls one time unit later, so the design
sees an edge on its asynchronous reset whatever its initial state. It stays
low for 16 rising edges and is released two time units after the last of
them, together with the setup phase of a read of ``ID``, so the first clock
out of reset carries an APB access. That read must return 0x54505A01 and is not
logged.

The commands of ``apb.txt`` run in order and are listed in the table below.

======================  ==========================================================================
Command                 Action
======================  ==========================================================================
W addr data             APB write with all strobes set
R addr expect mask      APB read, logged, which fails when ``(data & mask) != (expect & mask)``
POLL addr value mask    APB reads 8 clocks apart until ``(data & mask) == value``, the last logged
WAIT_IRQ                wait until ``irq_o`` is high
WAIT_RESP c k           wait until the design has taken the response of k bursts of class c
                        (decimal), counted from the start of the test
IDLE n                  wait n clocks
COUNT c addr bytes      start counting the write bursts of class c (decimal) whose address is in
                        the window of ``bytes`` from ``addr``
COUNTED min max         fail unless the count since ``COUNT`` is min to max (decimal)
RESET n                 ``rst_ni`` asserted in mid-clock for n rising edges and released as above
RESET_ACCESS n          a read of ``STATUS`` started, and ``RESET n`` in the clock after its first
                        access-phase edge, which fails if ``PREADY`` was already high
END                     end of the test
======================  ==========================================================================

The driver samples its inputs on the rising edge and drives its outputs one
time unit later. After each write of ``SUBMIT[0]`` it reads ``SUBMIT_STATUS``
(not logged) and records the colour-target count of the accepted pass under
its identity, which the shader model needs to know how many beats to return.
A refused submission is printed. ``PSLVERR`` is counted and printed but is
not a failure, because the register map refuses some accesses by design. A
program without ``END`` fails.

At a ``RESET`` every model drops its in-flight state. The geometry source
restarts ``geom.txt`` from its first line, the shader model forgets its quads,
and the memory models abandon their bursts, including writes whose response
was not yet taken. Memory contents are kept.

9.5 Geometry Source
===================

The geometry model walks ``geom.txt`` ahead of the triangle input. For each
triangle it writes the 32-byte position record (``vertex_rec_t``, section
2.9) into its current vertex page through a back door and queues the beat,
with ``attr`` set to the record address. Records fill a page from offset 0,
``+GEOM_RECORDS`` to a page. A new page is requested with the pass identity
when a pass starts a triangle without a page or the page is full. Without the
directed lines below at most one such request is open, and it is made only
while the new page would be at most ``+GEOM_AHEAD`` pages beyond the page of
the oldest queued beat. Up to four records are written per clock, so the
queue runs ahead of the design and into the next pass.

With ``+GEOM_NEXT=n`` a pass that starts first asks for n pages for the next
pass in ``geom.txt``, ahead of its own first request. Those pages are used
first when the next pass starts, and its own request waits until they are
answered, so that its pages are used in grant order. Requests leave one per
clock, and responses are matched to them in order. Every response is taken
whatever the state of the passes. With ``+GEOM_RETRIES=n`` the test fails
when fewer than n responses were ``PAGE_RETRY`` by the end of ``geom.txt``.

A page answered ``PAGE_RETRY`` is asked for again 16 clocks later, as a new
request behind every request already made. A page asked ahead is asked for
again while its pass has not queued its marker, and the page a pass needs
for its next record is asked for again by the pass itself. Beats and markers
already queued, and requests already made, do not wait for a retried page.
The model walks ``geom.txt`` in order, however, so the records of an older
pass after a ``GO`` line wait while the pass started inside it waits for a
retried page. Such a scene would end at the watchdog, so a pass started
inside another must fit in the pages granted to it ahead.

An end-of-pass marker is a beat with ``eop`` set and every other field zero.
On a ``PAGE_ABORTED`` response the model queues the marker of that pass and
skips to the next ``PASS`` line, and a pass aborted on a page asked ahead is
skipped when it starts. Beats of that pass that were already queued are
still presented before the marker.

The directed lines of ``geom.txt`` are listed in the table below. Requests
wait in the model in request order and go out one per accepted transfer, so
several can be outstanding, and each response belongs to the oldest one. A
request that has had no response for 1,024 clocks counts as held.

==============  ================================================================
Line            Effect
==============  ================================================================
``RECORDS n``   the current pass writes ``n`` records to a page instead of
                ``+GEOM_RECORDS``
``PAGES n``     once every queued beat has been taken, ``n`` requests for the
                current pass are queued at once, ahead of its records
``PAGES HELD``  as ``PAGES``, one request at a time until one is held, where
                a request answered ``PAGE_RETRY`` is not held
``GO id``       production continues with the open pass ``id``
``EOP HELD d``  the marker is presented ``d`` clocks after a request made
                later than it is held or answered ``PAGE_RETRY``
==============  ================================================================

Beats are presented pass by pass in the order of the ``PASS`` lines. A pass
started inside an older one, as ``GO`` allows, keeps its beats back until the
older pass's marker is queued. A record needs a granted page of its own pass,
and pages asked ahead are used in grant order before a new request is made.
A held marker waits for one of the model's own later requests to be held or
retried and then for a fixed number of clocks. A retried request releases it
because that request can only be granted once the marker has been presented.
The marker is therefore presented in bounded time, as section 2.4 of the
interface specification requires.

Before each beat is presented ``tri_valid_i`` is withheld for a clock with
the probability ``+GEOM_GAP``, and ``page_rsp_ready_i`` is low with the same
probability. A page address that is not 4 KB aligned, a response without a
request or an unknown status fails the test.

9.6 Memory Model
================

Each ``tb_axi_mem`` instance serves one manager port with unlimited bursts
outstanding. A burst's response becomes due ``+MEM_LAT`` clocks after it is
accepted (after its last data beat for a write). Without ``+MEM_REORDER`` the
responses of each channel leave in acceptance order. With it, each due burst
that is the oldest of its ID may go next, chosen at random, and each latency
is lengthened by up to half of ``+MEM_LAT``. Responses of one ID always keep
their order. Read bursts are sent whole unless ``+MEM_INTERLEAVE`` is set.
Write data is matched to write addresses in order and may arrive first.

A write lands in memory in the clock its response is taken, and read data is
taken from memory as each beat is sent. A read that does not wait for an
overlapping write's response can therefore see either value, as on a real
interconnect. A word never written reads as
``mix32(a[31:0] ^ mix32(a[39:32] ^ 0x5a5a0000))`` for its byte address ``a``
(``mix32`` of section 7.11), or as zero with ``+MEM_FILL=zero``, so that
reliance on uninitialized memory shows.

With ``+LIST_ORDER=1`` a read of the ``LIST_READ`` class that overlaps a
``LIST_WRITE`` write whose response has not been taken fails the test,
because the list reader may read a table entry or chunk only after the list
writer's write of it has its response. The check is made as the read address
is accepted.

For error injection the bursts of each traffic class (ID bits 5:3) are
counted in acceptance order, write addresses before read addresses in one
clock, across both ports of the Wide build and across resets. The
``+ERR_NTH``-th burst of class ``+ERR_CLASS`` gets ``+ERR_RESP`` on its write
response or on every read beat, and an erroneous write is not applied. With
``+ERR_BEAT`` only that read beat carries the error and the others are OKAY,
and the test fails when the chosen burst is a write or has no such beat.

Every ``HEAP``-class burst must lie inside the free stack or one of the four
page logs (interface section 2.9). The log bases are those of the last
register writes of the software program, and ``HEAP_PAGES`` and
``STACK_BASE`` those of the last ``CTRL[0]`` write that started an
initialization, all zero after a reset. The free stack is four bytes per
page, and each log four bytes per page rounded up to 64. A burst outside
them fails the test, naming the nearest region below it and the offset. The
self-test runs without this check, because it has no software program.

9.7 Shader Model
================

The shader model takes quads while its ready is high and gives each a
latency drawn evenly from ``+SHADER_MIN`` to ``+SHADER_MAX``. With
``random`` order, each free result lane takes a random quad among those whose
latency has passed. With ``newest``, results are held until no quad has been
issued for ``+SHADER_MIN`` clocks, and then the most recent quad goes first,
so neighbouring quads come back reversed. In that mode a quad that has waited
``+SHADER_MAX`` clocks goes first.

A quad returns one beat per colour target of its pass (one beat when the pass
has none), target 0 upwards, with ``last`` on the final beat. All beats of a
quad use one lane in consecutive transfers of that lane. In the Wide build
the two lanes return different quads independently. Colours and discard bits
follow section 7.11 for every pixel of the quad, whatever ``pix_mask`` says.

9.8 Checks
==========

Every check reports the clock, the instance and its name. A model check that
fails, or a read that does not match, counts as an error. The checks are
listed in the table below. "In reset" means a rising edge that samples
``rst_ni`` low or is one of the first two after its release, while the core
is held by its synchronizer (section 2.2).

=================  ==========================================================================
Port               Check
=================  ==========================================================================
APB                ``PREADY`` low in reset
APB                setup phase before every access phase, ``PENABLE`` only with ``PSEL``
APB                address, control and data stable while ``PREADY`` is low
APB                ``PRDATA`` and ``PSLVERR`` known when a transfer completes
APB                ``ID`` read right after each reset, and every ``R`` command
irq_o              known out of reset
Triangle input     ``tri_ready_o`` low in reset and known, beat held while not ready
Page port          ``page_req_ready_o`` and ``page_rsp_valid_o`` low in reset
Page port          response held stable while not ready, with known fields
Page port          page address 4 KB aligned, one response per request
Shader ports       ``quad_valid_o`` and ``result_ready_o`` low in reset
Shader ports       ``result_ready_o`` high from the fourth edge after release
Shader ports       issue beat held stable while not ready, with at least one quad
Shader ports       fields of valid quads known, tags distinct within a beat
Shader ports       no tag issued while it is in flight, no result sent in reset
AXI address        valid low in reset and known, payload held stable while not ready
AXI address        INCR, full data width, no lock, cache 0011, prot 000
AXI address        QoS 8 for ``RT_LOAD`` and ``RT_STORE`` and 0 for the other classes
AXI address        class allowed on the port (Wide: 0 to 4 on ``m_axi_hp``, 5 and 6 on
                   ``m_axi_rt``)
AXI address        burst inside one 4 KB page
AXI write data     valid low in reset and known, payload held stable while not ready
AXI write data     strobes and ``WLAST`` known, strobed bytes known
AXI write data     ``WLAST`` exactly on the last beat of each burst
AXI responses      ``BREADY`` and ``RREADY`` known
=================  ==========================================================================

The ``result_ready_o`` check allows one clock of slack after the core leaves
reset, for a registered ready.

A test ends at ``END``, at the watchdog (``+WATCHDOG`` clocks) or at the
twentieth error. The regions of ``dump.txt`` are then written to
``mem_out.txt`` and the status to ``tb_status.txt``. A failed test finishes
with ``$fatal``, so the simulator exits non-zero.

9.10 Aimed Responses
====================

A scene that must place one event in a chosen clock times it from an event
at the ports rather than from the software program. The memory model holds
the response of burst ``+HOLD_NTH`` of class ``+HOLD_CLASS``. The geometry
model presents beat ``+AIM_BEAT`` only once that burst awaits its response,
and the memory model sends the response exactly ``+AIM_DELAY`` clocks after
the triangle input takes the beat. A response that cannot be sent in that
clock (its latency has not passed, or the response channel is busy or held
by the design) fails the test, so a scene that misses the clock it was
written for fails rather than testing another case. Scenes that use it set
``+MEM_BP=0`` and ``+GEOM_GAP=0``. The generator takes the burst, the pass
and triangle of the beat and the delay of each build from the scene's
``aim`` entry and counts the beat from the start of ``geom.txt``.

With ``+HOLD_QUADS`` the memory model also counts the quads issued to the
shader cores from the clock the held burst awaits its response to the clock
it is answered, and fails the test when they are fewer. The generator takes
the count from the ``quads`` field of the ``aim`` entry.

fence_marker_after_wait holds the last render-target store of pass 0 and
aims it from the first triangle of pass 1, so the older pass completes a
fixed number of clocks before the last triangle of pass 1 commits. The delay
still spans that pass's walk and list writes, and a change of their timing
moves the clock it needs. The scene then fails its fence cover and must be
aimed again.

render_start_store_pending holds the last store burst of the first of two
partial renders and asks for at least one quad while it waits, so the second
render must start and shade while a store of the first awaits its response.
A reload of the held tile in the second render must read the stored bytes,
because the memory model writes a burst into the image only when it answers
it. The scene runs in the Wide build only. With the single port of the Base build
and no reordering, the held response also holds every later write response
of that port, those of the stored bits included, so the second render could
not start whatever its start rule.

An event of the software program is timed in the same way with
``WAIT_RESP``, which returns in the clock after the design takes the chosen
response, so that the idle clocks that follow count from it.

9.11 Running
============

``dv/run_scene.sh SCENE`` runs one scene, given as ``dv/tests/cases/NAME.json``,
as a folder of stimulus files, or by name. The options ``--build base|wide``,
``--sim event|verilator`` and ``--seed n`` select the build, the simulator and
a seed that overrides the scene's ``+SEED``. A JSON scene is generated into
``build/scenes/NAME/BUILD/``, run, and then compared by the scene checker. A
run fails when the generator fails, a plusarg is unknown, the simulator exits
non-zero, the status is not ``PASS``, or the checker reports a mismatch. A
hand-written folder without ``expect.txt`` is run and its status checked, and
the runner says that the memory image was not compared. Verilator builds
with ``--x-assign unique --x-initial unique`` and runs with
``+verilator+rand+reset+2``, and the event simulator starts from a random
two-state initial state, so every run leaves reset from random state.

``dv/run_scene.sh --selftest`` checks the memory and shader models against
drivers in ``dv/tb/selftest/``, without the design. Two AXI4 managers (128
and 256 bits) issue random bursts with random strobes and random valid and
ready gaps into preloaded windows, keep a shadow copy of memory, and compare
every read beat, each response code, ``RLAST``, the order of responses per
ID and the minimum latency. A quad driver issues random quads and checks each
result's tag, target order, ``last`` flag, discard bits and minimum latency.
``check_shade.py`` recomputes every logged result with its own Python version
of section 7.11. One reset is applied in mid-traffic. The runs are listed in
the table below.

===========  =========================================================  ========================
Run          Settings                                                   Passes when
===========  =========================================================  ========================
reorder      reordering, DECERR on burst 5 of class 3, discards         clean, one error seen,
                                                                        responses reordered
in_order     in order, 30% backpressure, newest-first shader,           clean, none reordered,
             alpha forced, SLVERR on burst 3 of class 5                 most quads reversed
interleave   reordering and interleaving, zero fill, short latencies    clean
fault_4k     one burst crosses a 4 KB boundary                          ``*_inside_4k`` reported
fault_wlast  ``WLAST`` on the first beat of longer bursts               WLAST error reported
fault_hold   one ``AWVALID`` dropped before ``AWREADY``                 ``aw_hold`` reported
fault_tag    one quad reuses a tag in flight                            tag error reported
===========  =========================================================  ========================

The four ``fault_*`` runs apply deliberate stimulus faults in the self-test
drivers, never in the design, to show that the model checks can fail.

9.12 Limitations
================

The testbench does not check the following, and the items are open:

* Page ownership. A page granted twice while held, or a page never returned,
  is seen only through ``HEAP_FREE`` and the context page counts that the
  software program reads.
* Addresses of AXI bursts against the regions of the scene, except the
  ``HEAP`` class (section 9.6).
* Exclusive accesses. The model has none and flags ``AWLOCK`` or ``ARLOCK``.
* Performance. Throughput figures come from the block's own counters read by
  the software program, and the testbench measures none itself.
* Coverage points. The testbench collects none itself. The cover properties
  of the test plan are bound into the core by the coverage build (section
  8.10) and counted only there.
* Strobed write data that is unknown, and other unknown values, are seen only
  in the four-state event simulator.
* Results for pixels outside ``pix_mask`` are returned like the others, and
  no test returns beats of one quad on different lanes.
* No result is presented in the first clock after a reset, because no quad
  is then in flight and a result for a tag not in flight is a protocol
  violation. On the shader ports that clock carries ``quad_ready_i`` alone.
* The triangle input carries a beat in the first clock after a reset only
  when the scene's first pass is empty, because every triangle needs a page
  granted after the reset. ``reset_every_port`` is written that way.
