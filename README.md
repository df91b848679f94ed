# Topazolite-TBR

Topazolite-TBR is the binner and ordered tile back end of a phone GPU, written
in SystemVerilog. It bins screen-space triangles into per-tile lists in a paged
parameter heap in memory, renders each tile in an on-chip tile buffer, and
writes the render targets. When the heap runs short in the middle of a pass it
fences its input, renders and stores every tile with entries below the fence,
frees the list pages, replays the fenced triangles and reloads the stored
tiles, so the final image is bit-identical to one rendered with an unlimited
heap.

The specification is in `doc/` (reStructuredText, start at `doc/index.rst`),
the register header for software is `sw/tpz_regs.h`, and the tools that run
each step of the flow are listed in `tools/README.rst`.

## Block diagram

```
 tri_i --> setup --> walker --> list writer --> heap manager <-- page port
             ^ replay               | tail store     | free-stack cache
             |                      v                 v
          pass sequencer <------ AXI fabric --------> m_axi (Base) / m_axi_hp + m_axi_rt (Wide)
             | tile jobs            ^      ^
             v                      |      |
   list reader --> rasterizer --> depth (early, tile bounds) --> ordering buffer --> quad_o
                                                                    ^ result_i
   load/store <--> tile buffer <-- blend <-- depth (late)
 APB4 --> registers and pass queue --> every unit, irq_o
```

## Features

- Two builds, chosen by file list:

  | Figure | Base (`rtl/tpz_base.f`) | Wide (`rtl/tpz_wide.f`) |
  |---|---|---|
  | Top | `tpz_top_base` | `tpz_top_wide` |
  | AXI4 managers | one of 128 bits | 128-bit heap, 256-bit render target |
  | Pixels and tile tests per clock | 4 and 4 | 8 and 8 |
  | Colour targets, samples | up to 4, up to 4x | up to 8, up to 8x |
  | Tile buffer | 2 x 32 KB | 2 x 64 KB |
  | Render-target reads outstanding | 32 | 64 |

- APB4 registers, a 4-entry pass descriptor queue, two binning contexts, error
  capture and an interrupt.
- Triangle setup with a replay buffer, scissor, exact integer edge equations,
  zero-area and back-face culling. Exact tile walker with a coarse 4x4-tile
  pass.
- List writer with a tail store that keeps the list state of the first 8,192
  tiles of a pass on chip in 32 one-port SRAM banks behind a write buffer, a
  128-line tail cache with a victim buffer for the
  tiles above it, a look-ahead queue, delta-coded entries in linked 64-byte
  chunks, an oldest-tile register that answers the flush start's lookup in at
  most 5 clocks, and the cache line of the standby tile reported at the fence.
- Heap manager with 4 KB pages, a free-page stack in memory behind an on-chip
  cache, per-context page logs, low and resume watermarks, a vertex cap and the
  page port with pass identity.
- Pass sequencer with the fence, partial render, free and replay, a stored
  bitmap per tile, the first partial-render tile started ahead of the table
  scan, context overlap, epoch management with table clears, and up to four
  tiles in flight in slots of the tile buffer.
- List reader, rasterizer (top-left fill rule, programmable sample positions,
  binary32 depth plane), early and late depth and two-sided stencil (D16,
  D24S8, D32F, S8) with per-tile minimum and maximum depth and early quad
  rejection, a 256-tag ordering buffer that retires in primitive order
  per sample position, binary32 blending (RGBA8, RGB10A2, RGBA16F, R32F) with
  write masks, and load, store and box resolve with an AXI burst engine,
  four resolve units that take the quad groups of a store in turn, and a
  store record per tile, so a render starts before the write responses of
  the one before it and a reload waits only for the stores of its own tile.
- RAMs behind one-read one-write and one-port wrappers, mapped to ASAP7
  register-file and SRAM macros under `TPZ_MACROS` (`syn/macros/`).

## Running

`make ci` is the test command. It runs the six targets below side by side,
each with its own share of the cores, and `.ci/run` installs what it needs and
calls it.

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both builds, waivers in `syn/lint/waivers.vlt` with their reasons |
| `make test` | the tests of `dv/tests/ci.list`: unit tests, top-level scenes checked against the Python model in both builds, and the model self-test |
| `make elab` | the synthesis tool's structural check of both builds (no latch, loop, undriven or multiply driven net) |
| `make mutants` | the deliberate one-line faults of `dv/mutants/table.tsv`, each applied to a copy of the RTL and run against its test, where a survivor fails unless `dv/mutants/accepted.tsv` waives it with a reason or names the proof of its equivalence, which is run again, and more than two waived rows fail |
| `make coverage` | line, branch and test-plan cover-point coverage in Verilator, both builds, failing below 90% of lines or branches in either build, on a cover point not hit and on an exclusion without a reason |
| `make formal` | the SymbiYosys proofs of `formal/`, and the same properties as concurrent assertions in the unit testbenches |

Outside CI:

| Target | What it does |
|---|---|
| `make test-long` | the longer scenes of `dv/tests/long.list` (overflow, context overlap, errors, reset) |
| `make test-range` | the parameter-range scenes of `dv/tests/range.list` |
| `make test-verilator` | the tests of `dv/tests/verilator.list` compiled with Verilator |
| `make test-known` | the failing tests of `dv/tests/known.list` |
| `make rates` | the binning rate, back-end rate and flush-start measurements |
| `make synth` | synthesis of both builds at the ASAP7 slow corner with the SRAM macros |
| `make pnr` | layout of one build unit by unit (`PNR_BUILD=base` by default, or `wide`), each unit's top from one config and SDC (`syn/pnr/config.mk` and `syn/constraints.sdc`), the list writer at a reduced tail store of 512 lines; report check and equivalence of each routed netlist |
| `make pnr-assembled` | after `make pnr` of a build, timing of its routed units joined by the build's top, with the block's own port budgets, at WC and BC (`syn/pnr/assembled.tcl`) |
| `make gatesim` | the synthesized netlist of each build from unknown state through reset, and one scene on it |
| `make model` | the two Murphi protocol models (needs the `rumur` package) |

## Measured results

Every figure below names the make target that measured it. Rates are in the
event simulator with the memory model at a 200-cycle latency unless stated.
The RTL column says which RTL a figure is of: this release's; this
release's before its defect mends (the list writer's page request after a
resume, the page port's retry, the page-log ring and the heap size taken at
initialization, the epoch and the flush count, and the response of the first
failing read beat); or the previous release's where the row was not measured
again.

| Measure | Target | Base | Wide | Make target | RTL |
|---|---|---|---|---|---|
| Back end, full-screen opaque pass, 32x32 tiles, 1x, one RGBA8 target, clear load, shader latency 50 | 90% of peak | 95.6% | 91.9% | `make rates` | this release |
| Back end, the same at shader latency 100 (recorded only) | none | 95.6% | 88.3% | `make rates` | this release |
| Back end, short full-screen pass of 512x256 | 90% of peak | 95.2% | 90.2% | `make test` | this release |
| Back end in tiles below 32x32, share of the blend bound (recorded only) | none | 32x16 72.2%, 16x16 75.3%, 16x8 77.6% | 32x16 77.8%, 16x16 74.0%, 16x8 87.9%, 8x8 88.2% | `make rates` | this release |
| Back end, 4,096 one-quad triangles (recorded only) | none | 0.248 tri/clk | 0.298 tri/clk | `make rates` | this release |
| Back end, 1,024 triangles of 8 pixels (recorded only) | none | 0.119 tri/clk | 0.183 tri/clk | `make rates` | this release |
| Binning, one mesh, a second mesh over it, A B A B, A B C A B C | 0.9 tri/clk | 1.000 each | 1.000 each | `make rates` | this release |
| Binning, one mesh and scattered single-tile triangles over 256 tiles, short scenes | 0.9 tri/clk | 1.000 each | 1.000 each | `make test` | this release |
| Binning, scattered single-tile triangles over 256, 2,040, 4,080, 5,120 and 8,160 tiles, within the tail store | 0.9 tri/clk | 1.000 each | 1.000 each | `make rates` | this release |
| Binning, two rounds of single-tile triangles over 10,240 tiles in the stride-97 order, above the tail store (lower of the whole pass and its last quarter) | 0.9 tri/clk | 0.715 (miss), 0.735 over the whole pass | 0.715 (miss), 0.735 over the whole pass | `make rates` | this release |
| Binning, two rounds of single-tile triangles over 10,240 tiles, each in a random order, above the tail store (lower of the whole pass and its last quarter) | 0.9 tri/clk | 0.718 (miss), 0.828 over the whole pass | 0.718 (miss), 0.828 over the whole pass | `make rates` | this release |
| Binning in the list writer alone, a stream on distinct tiles of one of the 32 store banks, and diagonals of a frame 32 tiles wide | 0.9 tri/clk | 0.574 (miss), 0.996 entries/clk | 0.574 (miss), 0.996 entries/clk | list-writer unit test in `make test` | this release |
| Binning, four rounds over the 256 tail-store tiles of one bank in a frame 32 tiles wide (lower of the whole pass and its last quarter) | 0.9 tri/clk | 0.505 (miss), 0.786 over the whole pass | 0.505 (miss), 0.786 over the whole pass | `make rates` | this release |
| Binning, eight short passes back to back | 0.9 tri/clk | 0.014 (miss) | 0.026 (miss) | `make rates` | this release |
| Flush start with the back end idle, cycles from the fence to the first clear write or reload read, short scenes, first and later flushes | 300 | 29 to 230 | 29 to 230 | `make test` | this release |
| Flush start with the back end idle, the flush scenes of `make rates` (standby, oldest and resident tiles, above and within the tail store) | 300 | 18 to 231 | 18 to 230 | `make rates` | this release |
| Flush start with the back end busy at the fence (recorded only) | none | 222 to 858 | 226 to 661 | `make rates` | this release |
| Partial render, cycles from the fence to the second, tenth and last tile of 256, 4,096 and 8,160 store tiles and of a 1920x1080 frame with ten touched tiles (recorded only) | none | 256 tiles: 651, 7,394, 72,830; 4,096: 652, 8,322, 1,100,323; 8,160: 652, 8,754, 2,192,929; 1920x1080: 675, 10,285, 10,285 | 256 tiles: 651, 7,072, 54,398; 4,096: 652, 7,093, 787,905; 8,160: 652, 7,436, 1,565,927; 1920x1080: 675, 10,126, 10,126 | `make rates` | this release |
| Render-target bytes across flushes equal to the model | exact | every scene of `make test` | every Wide scene of `make test` | `make test` | this release |
| Passes of 8,160 and 10,240 tiles fenced after every touched tile: image and bytes equal to the model | exact | pass | pass | `make test-long` (136 of 136 passed) | this release |
| Rejected quads on the per-tile depth bounds equal to the model | exact | every bounds scene of `make test` | every bounds scene of `make test` | `make test` | this release |
| Parameter-range scenes: every tile shape, sample count, format and target count of each build, 1x1 and frames that are not a multiple of the tile, images and bytes against the model | exact | pass | pass | `make test-range` without range_frame_16384_stored, 55 of 55 passed | this release |
| 16384x16384 frame, RGBA8 cleared and stored (1 GB compared), D16 cleared and tested, fenced inside full-width triangles: image and bytes equal to the model | exact | pass, 136,407,223 clocks | pass, 69,024,842 clocks | `make test-range` | previous |
| Synthesis at the slow corner, 3.0 ns, slack by the layout estimate | +100 ps | +24 ps (miss) | +6.6 ps (miss) | `make synth` | Base this release; Wide before its defect mends, because the Wide run on the final RTL reached the one-hour limit of the synthesis step on a loaded machine |
| Synthesis, netlist worst slack without layout buffering | no path within 100 ps of failing but unbuffered nets | -274.5 ps (miss) | -1,181.3 ps (miss) | `make synth` | Base this release; Wide before its defect mends |
| Cells, registers and SRAM or register-file macros | none | 1,151,013, 261,570, 469 | 1,701,489, 380,647, 768 | `make synth` | Base this release; Wide before its defect mends |
| Layout by unit at 3.0 ns: every net routed, no router violation, no negative setup (WC) or hold (BC and WC) slack, routed netlist proved equal to its RTL | every unit | 14 of 14 units sign off and are proved equal, the list writer at a 512-line store (table below) | 14 of 14 units sign off and 13 are proved equal; the list writer's proof was stopped (table below) | `make pnr` | this release |
| Routed units of a build joined by its top at 3.0 ns, unit trees balanced at each unit's reference register: no negative setup or hold slack at WC and BC | no negative slack | WC: setup +468.0 ps, hold +22.1 ps; BC: setup +1,230.0 ps, hold -1.3 ps (miss, 10 endpoints, total -11.3 ps) | not run | `make pnr-assembled` | this release |
| Synthesized netlist from unknown state, control outputs known through reset, and scene frame_1x1 against the model | pass | pass | pass | `make gatesim` | this release before its defect mends |

The layout of each unit at 3.0 ns is listed in the table below as the worst
setup slack at WC and hold slack at BC and WC, in ps. Every unit listed has
every net routed and no router violation. The port budgets count the unit's
own clock tree, as `syn/constraints.sdc` states. Each figure is of this
release's RTL, and `tools/README.rst` gives cells, layout times, proof times
and the joined timing of the Base units.

| Unit | Base setup WC, hold BC, hold WC | Base proof | Wide setup WC, hold BC, hold WC | Wide proof |
|---|---|---|---|---|
| registers | +885.4, +11.7, +35.9 | equal | +749.3, +8.0, +26.2 | equal |
| setup | +384.3, +7.8, +23.7 | equal | +354.5, +7.9, +19.0 | equal |
| walker | +451.6, +10.5, +28.2 | equal | +461.8, +7.7, +23.5 | equal |
| list writer (512-line store) | +316.6, +12.5, +25.4 | equal | +288.4, +5.8, +24.2 | not proved (stopped) |
| heap | +363.4, +7.7, +19.2 | equal | +363.4, +7.7, +19.2 | equal |
| pass sequencer | +70.6, +7.8, +18.6 | equal | +82.4, +11.7, +24.2 | equal |
| list reader | +135.6, +5.5, +20.8 | equal | +121.8, +2.5, +10.6 | equal |
| rasterizer | +316.1, +10.0, +25.8 | equal | +313.9, +7.2, +14.9 | equal |
| depth | +278.7, +1.9, +14.5 | equal | +276.7, +6.2, +9.7 | equal |
| ordering buffer | +782.3, +5.2, +9.9 | equal | +579.2, +10.9, +24.3 | equal |
| blend | +137.9, +5.0, +11.8 | equal | +76.3, +5.6, +12.9 | equal |
| tile buffer | +526.9, +7.9, +20.6 | equal | +588.5, +2.5, +15.2 | equal |
| load and store | +108.8, +4.9, +11.9 | equal | +143.4, +6.7, +19.0 | equal |
| AXI fabric | +69.9, +1.6, +11.1 | equal | +171.4, +2.4, +11.2 | equal |

Coverage, proofs and mutants:

| Measure | Target | Figure | Make target |
|---|---|---|---|
| RTL lines, after the exclusions of `dv/coverage/exclusions` | 90% | Base 98.2% (7,902 of 8,047), Wide 98.5% (7,934 of 8,056) | `make coverage` |
| RTL branches, after the exclusions | 90% | Base 97.4% (3,003 of 3,084), Wide 97.6% (3,014 of 3,087) | `make coverage` |
| Test-plan cover points | every one | 71 of 71 | `make coverage` |
| No page held twice or lost, including after an abort, and every heap burst inside the free stack or one page log (heap, 6 pages, with the freed-page slice) | proof | unbounded (k-induction, depth 2), pass | `make formal` |
| The same with a stack cache that spills at 6 pages (`FILL_BELOW` of 1), a stale spill dropped after an abort | proof | unbounded (k-induction, depth 2), pass; its cover task reaches a spill by step 14 and a stale spill dropped after an abort by step 19 | `make formal` |
| Each primitive-tile pair rasterized exactly once (2x2 tiles, 8 primitives, 6 pages) | proof | bounded, 34 steps, pass; no end of render is covered within that depth | `make formal` |
| The same in the short environment (one context, up to 3 primitives, every answer in the next clock) | proof | bounded, 38 steps, pass; holds the end of a partial render (step 35), a tile started ahead (36, 37) and the end of a final render (37); a second flush (49) and the end of a final render after a flush (54) lie beyond it | `make formal` |
| Retire order follows sequence at each sample (ordering buffer, 4 tags, 2 positions) | proof | unbounded (k-induction, depth 4), pass | `make formal` |
| A partial render never waits on the heap (two sequencers) | proof | bounded, 31 steps, pass | `make formal` |
| The same in the short environment | proof | bounded, 32 steps, pass; holds a whole partial render while the second copy sees overflow and no resume, free or heap ready (step 30) | `make formal` |
| The same properties as assertions in the unit testbenches, each reaching the cases it counts | pass | pass in both builds; the heap twin reaches one free of an aborted context holding pages, the order twin 5,439 (Base) and 5,205 (Wide) retires after an early result, the sequencer twin 24 tiles started ahead, 52 final render ends after a flush and 21 second flushes of a pass | `make formal` |
| Mutants (deliberate test bugs on copies), 41 rows | 30, at most 2 waived | 37 killed, M12 waived, M41 proved equivalent at a reduced tail store; M21 and M26 gone, their lines rewritten by this release's timing changes | `make mutants` |
| Time of `bash .ci/run` on a clean clone, 8 cores | about half an hour | 2,588 s (lint 117 s, elab 13 s, test 1,502 s, mutants 1,413 s, coverage 2,400 s and formal 2,588 s side by side), every target passing, with nothing else running on the machine (miss) | `.ci/run` |

The Murphi protocol models (`make model`) are described with their results
in section 5.10 of the specification. The pipeline model was rerun this
release with the newest depth row forwarded as the RTL does, at three
early-depth stages where the RTL has five (946,228 states, 154 s, no error);
the message model was not rerun.

## Known issues

Failing tests, missed targets and features not built, one line each:

- Binning above the tail store: two rounds of single-tile triangles over 10,240 tiles bin at 0.718 triangles per clock in a random order (0.828 over the whole pass) and at 0.715 in the stride-97 order (0.735 over the whole pass), against the 0.9 target (`make rates`), close to the 0.7 that section 3.6 derives, because tiles above 8,192 share the 128-line tail cache and each miss puts a table write, a partial beat and often a table read on the 128-bit heap port (sections 3.4 and 3.6).
- A stream of single-tile triangles on distinct tail-store tiles that all map to one of the 32 banks bins at 0.505 triangles per clock at the top level (four rounds over the 256 tiles of one bank, 0.786 over the whole pass, `make rates`) and at 0.574 in the list-writer unit stream (`make test`), near the one entry in two clocks that section 3.4 derives, because each entry's write-back waits for the bank that the next entry reads (review finding T-1). Diagonals of a frame 32 tiles wide bin at 0.996 in the unit stream.
- Back-to-back short passes bin at 0.014 (Base) and 0.026 (Wide) triangles per clock over eight passes against the 0.9 target (`make rates`), because each pass waits for the render of the pass two ahead before its context is free (section 3.6).
- Review finding L-5 (medium, partly fixed): the partial render takes each tail-store tile when the list writer's flush progress passes it, but a filled tile still costs a table read after that, and tiles above the store wait for the end of the tail flush (passes chapter, section 5.11).
- A flush with the back end busy starts its first tile about 215 cycles after the previous render completes, because the stored-bit word is read only then, so busy flushes start 222 to 858 (Base) and 226 to 661 (Wide) cycles after the fence (`make rates`, outside the target's condition of an idle back end).
- Full-screen passes in tiles below 32x32 reach 72.2% to 88.2% of their blend bound (`make rates`), below the 90% design goal of that work. The Base 32x16 pass is bound by its slot round trip, in which the clear writes one row per clock; a clear of every slice at once is not built. The loss of the other shapes beyond their trip account was not located, and the Wide 8x8 pass fell from 92.6% to 88.2% with the four resolve units.
- Small triangles: one-quad triangles render at 0.248 (Base) and 0.298 (Wide) triangles per clock and 8-pixel triangles at 0.119 and 0.183 (`make rates`). Every tile after the first is bounded by the rasterizer's walk (3.16 and 2.49 clocks per one-quad entry), and the first tile by its own list chain, one chunk per memory round trip, which cannot be shortened without a change of the chunk format (render chapter, sections 6.9 and 6.10).
- Timing: `make synth` at 3.0 ns gives +24 ps (Base, this release) and +6.6 ps (Wide, before this release's defect mends; the Wide run on the final RTL reached the one-hour limit of the synthesis step on a loaded machine) by the layout estimate, a miss of the +100 ps margin that the timing work aims at, after two attempts. The worst paths are the list reader scan's split of the next tile index into x and y (Base, also the latest path of this release's run), the walker's coarse busy flag to `tri_ready_o` through setup (Wide, +6.6 ps), the resolve unit's sample select (Wide, +31.4 ps), the list writer's read request into the fabric's read slice and its victim-slot valid bits (Wide, +51.3 and +53.8 ps) and the fabric's read slice into the list reader's list queue (Wide, +64.3 ps); per-unit figures and the paths cut this release are in `tools/README.rst`.
- In the netlist report before layout buffering the Base build misses by 274.5 ps on this release's RTL (load and store unit, store state into its next-row register `next0_q`, 8 endpoints, whose adder chain synthesis built as a ripple of full adders in this run, and the rasterizer walk's `e2_step_q`, 21.0 ps) and the Wide build by 1,181.3 ps, on the store side's drain queue head into the write address of the staging register files, which fans out to every macro of the group (the load side's command queue into the read address misses in the same way); a registered address with one copy per macro group is not built.
- `make pnr`: the list writer is laid out only at a reduced tail store of 512 lines, where its 32 store banks fall under the macro size and become flip-flops (582,065 cells in synthesis); the full store of 8,192 lines was laid out once on an earlier RTL, with hold missed by 1.4 ps at WC. The proof of the Wide list writer's routed netlist was stopped to free memory and has not been run again.
- `make pnr-assembled`: the joined Base units miss hold at BC by 1.3 ps on 10 endpoints (total -11.3 ps), on `result_i` bits into the ordering buffer, which meet +16.4 ps in the unit's own layout; the difference comes from the timer dropping the input wire's resistance (below), and the check fails. The Wide units were not joined (some 2.3 million cells). The joined timing has no top-level floorplan or clock tree: wires between units carry no parasitics, the timer drops the resistance of the wire from each unit's input pin to its first cell (the ordering buffer's input buffer on `result_i[342]` went from 36.4 ps alone to 15.6 ps), and the sign-off model assumes a tree that balances every unit's reference register exactly in each corner.
- With the raw unit trees from one ideal clock and no top-level tree, hold at WC misses by up to 332.9 ps on 4,542 endpoints (`make pnr-assembled`), from the block's inputs and the top's own slices into units whose trees are up to 471.2 ps deep; a top-level clock tree has to balance the units.
- Mutants M21 and M26 left the table because this release's timing changes rewrote their lines; no new rows were drawn for the rewritten lines of the heap's stack, the resolve units and the list writer's victim counts.
- Exactly once and no heap wait are proved to bounded depths only (34 and 31 steps, 38 and 32 in the short environment of one context and three primitives), with no invariants for the sequencer harness. No proof reaches a final render after a flush (step 54 in the short environment) or a second flush of one pass (step 49), the end-of-render checks are made only in the short environment, and no cover reached a tile of a skip command taken on the flush progress before the tail flush ends, so that path of the harness may be vacuous (section 8.9.5).
- The proof harness of the sequencer ties the load and store unit's `jobs_idle` to its old idle abstraction, so the proofs check the stricter render start of the previous release, not the start on `jobs_idle` of this one.
- At 6 pages the page-ownership proof with spills reaches only a spill of line 0 and never fills the freed-page slice or makes it wait on the stack. Those states are reached only by the heap unit testbench.
- The heap unit testbench's stack-fill and log-write error phases rely on its random traffic to reach a stack fill and a full log line before their errors are injected. The stack-spill phase takes half the heap before its frees, so it no longer depends on the seed.
- Review findings LS-3 (a pass found done on its own store records while the other context renders) and LS-4 (a store error returned after the next render of the other context has started) have no covering test, and a copy of the design that ignores the pass's own records was not caught by the pass-sequencer unit test.
- Review finding TF-2 is caught only by the list-writer unit test: the top-level scene flush_start_oldest_above passes on a copy of the design whose chosen line moves the flush progress. No test is known to reach the case of review finding TM-1 (a walk reading a bank while a line of it is buffered).
- Review finding P-2 is covered by an assertion and a list-writer unit phase, and no top-level scene holds a chunk beat at a fence with no chosen line.
- `low_mark_off_exit` passes whichever clear ends the `low_mark_off` flag, so it cannot show the clear at the exit from BIN; that clear is checked by the pass-sequencer unit test, which kills mutant M43.
- `bounds_counter_clear` and its early twin are timed by a delay from the last submission, because no port event falls a fixed number of clocks before the last rejected quad.
- `abort_fence_heap_grant` cannot show a move of its clock, because section 5.7 gives its error one outcome before the scan command, after it and in PARTIAL, so it checks only that such an abort completes.
- The Wide back-end rate on the short scene of `make test` is 90.2%, so a small loss fails the test.
- Mutant M41 is accepted as equivalent by a proof at a reduced tail store of 64 lines (`dv/mutants/m41_equiv.sh`), not at the full 8,192, and with the open synthesis tool's equivalence passes rather than eqy, whose partition step did not finish.
- `heap_pages_rewrite` (HEAP_PAGES rewritten on an idle heap) also passes on a design whose count check reads the live register, so only the heap unit test catches that fault.
- Found by reading and not tested: a `CTRL[0]` write in the same clock as the start of a heap rebuild is dropped, because the rebuild start clears the pending initialization.
- The heap ownership proof rounds each harness region to its own 16-byte line, not to 64 bytes, and its region assertions fail on the old log ring only as an induction counterexample; bounded runs stopped about 40 steps short of the overrun, which the heap unit test and `heap_vertex_log_bound` catch in simulation.
- `tb_ram` cannot catch a fault in the one-port wrapper's spare-row fill, because only an out-of-range address selects a spare row and the wrapper's assertion forbids it. `make coverage` compiles the flop form of the RAM wrappers only, so the macro form is checked by `tb_ram` alone.
- Page-port retry: no top-level scene puts a request for an unbound pass ahead of the binning pass's request (the heap unit test does), no scene holds a binning pass's request that is then answered `PAGE_ABORTED` (`abort_page_wait` now reaches `PAGE_ABORTED` after retries), and no test-plan cover point counts a retry.
- `make model`: the copy `overflow_watermark_on_first` (review finding M1-4) no longer shows its liveness failure since the message model was extended to the page port's retry, so `make model` fails that copy, and its five- and six-page runs took up to 510 s on a heavily loaded host against the five-minute limit (section 5.10).
- The mutant gate reruns the M41 proof under a 900 s wall-clock limit; on a heavily loaded host a standalone run reached that limit, and a timeout fails the gate.
- `.ci/run` aims at about half an hour, but took 2,588 s on a clean clone of this release, and lint, test and elab aim at about ten minutes, but `make test` took 1,502 s there, where it shares the cores with mutants, coverage and formal. A run on this machine before the D32F NaN bounds scene and mutant M44 were added took 1,539 s (test 810 s, lint 83 s against 117 s here, with no RTL change between them), so the host's speed varies between runs.
- `make gatesim` was last run before this release's defect mends and was not run on the final RTL. The scene range_frame_16384_stored of `make test-range`, which compares 1 GB, was last run in the previous release.
- `flush_count_no_tile` fails in both builds (`make test-known`). Its end-of-pass marker is taken in the clock the first of its 13 page requests is taken. That request is granted, the context then enters ENDING, and the other twelve are answered `PAGE_RETRY` as section 5.2 says. HEAP_FREE stays at 21, above the low watermark of 12, so the scene's stimulus never reaches its fence at N = 4 and does not show FLUSHES at 0 for it (the pass sequencer unit test checks that count). It passed before the page port's retry.
- `reset_mid_heap_init` fails in both builds (`make test-known`). No page request is open at the reset since the page port answers with retries, so the reset with page traffic open is no longer reached. It passed before the page port's retry.
- `fence_marker_after_wait` fails in both builds (`make test-known`). Its fence no longer falls after the last triangle with the retry's timing. It passed before the page port's retry.
- Release 1.0 is not stated, because the timing margin of +100 ps is missed in both builds, the Wide build is not fully proved and its units were not timed together, the joined Base timing misses hold at BC by 1.3 ps, the list writer is laid out only at a reduced store, and the proofs of exactly once and no heap wait stay bounded below a final render after a flush.
