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
  write masks, and load, store and box resolve with an AXI burst engine.
- RAMs behind a 1R1W wrapper, mapped to ASAP7 register-file macros under
  `TPZ_MACROS` (`syn/macros/`).

## Running

`make ci` is the test command. It runs the targets below in this order, and
`.ci/run` installs what it needs and calls it.

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both builds, waivers in `syn/lint/waivers.vlt` with their reasons |
| `make test` | the tests of `dv/tests/ci.list`: unit tests, top-level scenes checked against the Python model in both builds, and the model self-test |
| `make elab` | the synthesis tool's structural check of both builds (no latch, loop, undriven or multiply driven net) |
| `make mutants` | the deliberate one-line faults of `dv/mutants/table.tsv`, each applied to a copy of the RTL and run against its test |
| `make coverage` | line, branch and test-plan cover-point coverage in Verilator, both builds |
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
| `make gatesim` | the synthesized netlist of each build from unknown state through reset, and one scene on it |
| `make model` | the two Murphi protocol models (needs the `rumur` package) |

## Measured results

Every figure below names the make target that measured it. Rates are in the
event simulator with the memory model at a 200-cycle latency unless stated.
The RTL column says which RTL a figure is of: this release's, the previous
release's (the row was not measured again), or this release's change on its
own before the changes of this release were put together.

| Measure | Target | Base | Wide | Make target | RTL |
|---|---|---|---|---|---|
| Back end, full-screen opaque pass, 32x32 tiles, 1x, one RGBA8 target, clear load, shader latency 50 | 90% of peak | 95.6% | 92.0% | `make rates` | previous |
| Back end, the same at shader latency 100 (recorded only) | none | 95.6% | 88.6% | `make rates` | previous |
| Back end, short full-screen pass of 512x256 | 90% of peak | 95.2% | 90.2% | `make test` | this release |
| Back end in tiles below 32x32, share of the blend bound (recorded only) | none | 32x16 29.6%, 16x16 49.0%, 16x8 56.1% | 32x16 49.1%, 16x16 68.4%, 16x8 85.9%, 8x8 92.5% | `make rates` | previous |
| Back end, 4,096 one-quad triangles (recorded only) | none | 0.248 tri/clk | 0.298 tri/clk | `make rates` | this release with the load and store change that was later withdrawn |
| Back end, 1,024 triangles of 8 pixels (recorded only) | none | 0.119 tri/clk | 0.183 tri/clk | `make rates` | this release with the load and store change that was later withdrawn |
| Binning, one mesh, a second mesh over it, A B A B, A B C A B C | 0.9 tri/clk | 1.000 each | 1.000 each | `make rates` | previous |
| Binning, one mesh and scattered single-tile triangles over 256 tiles, short scenes | 0.9 tri/clk | 1.000 each | 1.000 each | `make test` | this release |
| Binning, scattered single-tile triangles over 256, 2,040 and 4,080 tiles | 0.9 tri/clk | 1.000 each | 1.000 each | `make rates` | previous |
| Binning, scattered single-tile triangles over 8,160 tiles, within the tail store | 0.9 tri/clk | 1.000 | 1.000 | `make rates` | this release |
| Binning, scattered single-tile triangles over 10,240 tiles, above the tail store (recorded only) | none | 0.735 | 0.735 | `make rates` | this release (Base); Wide with the withdrawn load and store change |
| Binning, distinct tiles of one of the 32 store banks, diagonals of a frame 32 tiles wide (recorded only) | none | 0.574, 0.996 entries/clk | not run | list-writer unit test in `make test` | this release's change |
| Binning, eight short passes back to back (recorded only) | none | 0.014 tri/clk | 0.026 tri/clk | `make rates` | previous |
| Flush start with the back end idle, cycles from the fence to the first clear write or reload read, short scenes, first and later flushes | 300 | 29 to 230 | 29 to 230 | `make test` | this release |
| Flush start with the back end idle, the scenes of `make rates` | 300 | 18 to 230 | 18 to 230 | `make rates` | previous |
| Flush start with the back end busy at the fence (recorded only) | none | 226 to 1,413 | 226 to 741 | `make rates` | previous |
| Partial render, cycles from the fence to the second and tenth tile's load job, flush_start and overflow_heap_half (recorded only) | none | flush_start: second 647 to 1,275, tenth 2,904 to 3,831; overflow_heap_half: 739 and 742, 6,714 and 7,011 | not run | `make rates` | this release |
| Partial render, cycles from the fence to the second, tenth and last tile, 256 tiles and a 1920x1080 frame with ten touched tiles (recorded only) | none | 256 tiles: 651, 7,394, 72,830; 1920x1080: 675, 10,285, 10,285 | 256 tiles: 651, 7,072, 54,398; 1920x1080: 675, 10,126, 10,126 | `make rates` | this release |
| Render-target bytes across flushes equal to the model | exact | every scene of `make test` | every Wide scene of `make test` | `make test` | this release |
| A pass of 8,160 tiles fenced after every touched tile: image and bytes equal to the model | exact | pass | pass | `make test-long` | this release (Wide); Base before the flush progress was merged |
| Rejected quads on the per-tile depth bounds equal to the model | exact | every bounds scene of `make test` | every bounds scene of `make test` | `make test` | this release |
| 16384x16384 frame, RGBA8 cleared and stored (1 GB compared), D16 cleared and tested, fenced inside full-width triangles: image and bytes equal to the model | exact | pass, 136,407,223 clocks | pass, 69,024,842 clocks | `make test-range` | previous |
| Synthesis at the slow corner, 3.0 ns, slack by the layout estimate | 0 ps or more | +15 ps | 0 ps | `make synth` | previous |
| Synthesis, netlist worst slack without layout buffering | 0 ps or more | -93 ps | -1,283 ps | `make synth` | previous |
| Cells, registers and SRAM macros | none | 975,316, 225,828, 723 | 1,377,493, 317,972, 1,022 | `make synth` | previous |
| Layout by unit at 3.0 ns with the port budgets counted from the unit's clock tree: every net routed, no router violation, no negative setup (WC) or hold (BC) slack | every unit | depth (+231.0 ps, +7.4 ps) and list writer at a 512-line tail store of 4,224-line RAM (+303.8 ps, +18.1 ps) sign off | depth (+284.3 ps, +4.0 ps) and blend (+128.0 ps, +9.4 ps) sign off | `make pnr` | previous |
| Routed netlists proved equal to their RTL | every unit laid out | depth and list writer of the row above | depth; blend not run | `make pnr` | previous |
| Synthesized netlist from unknown state, control outputs known through reset | all known | pass (13 outputs) | not run | `make gatesim` | previous |
| Synthesized netlist, scene frame_1x1 against the model | pass | pass | not run | `make gatesim` | previous |

The other units of both builds were laid out on the previous release's RTL
with the earlier port budgets, and signed off there except the three above
(tools README). The list writer's tail store of 8,192 lines in one-port banks
was laid out once at full size (Base, 279,178 cells, 74 macros): every net
routed with no router violation, setup met by 44.6 ps at WC, hold missed by
1.4 ps at WC, and the run stopped at its time limit before the GDS merge and
the proof.

Coverage, proofs and mutants:

| Measure | Target | Figure | Make target |
|---|---|---|---|
| RTL lines, after the exclusions of `dv/coverage/exclusions` | 90% | not measured on this release's RTL; previous release Base 98.2%, Wide 98.5% | `make coverage` |
| RTL branches, after the exclusions | 90% | not measured on this release's RTL; previous release Base 96.8%, Wide 97.2% | `make coverage` |
| Test-plan cover points | every one | not measured on this release's RTL; previous release 71 of 71 | `make coverage` |
| No page held twice or lost, including after an abort (heap, 6 pages) | proof | unbounded (k-induction, depth 2), pass | `make formal` |
| The same with a stack cache that spills at 6 pages (`FILL_BELOW` of 1), a stale spill dropped after an abort | proof | unbounded (k-induction, depth 2), pass; its cover task reaches a spill by step 13 and a stale spill dropped after an abort by step 18 | `make formal` |
| Each primitive-tile pair rasterized exactly once (2x2 tiles, 8 primitives, 6 pages) | proof | bounded, 31 steps, pass; no end-of-render check is reached within that depth | `make formal` |
| Retire order follows sequence at each sample (ordering buffer, 4 tags, 2 positions) | proof | unbounded (k-induction, depth 4), pass | `make formal` |
| A partial render never waits on the heap | proof | bounded, 28 steps, pass | `make formal` |
| The same properties as assertions in the unit testbenches, each reaching the cases it counts | pass | pass on the branch of the proofs before the merge; the heap twin reaches one free of an aborted context holding pages, the order twin 5,439 (Base) and 5,205 (Wide) retires after an early result | `make formal` |
| Mutants (deliberate test bugs on copies), 30 rows | 30, at most 2 waived | 29 killed, M12 waived, on the branch of the proofs before the merge; not run on this release's RTL | `make mutants` |

The proof rows were measured on the branch of the proofs before the changes
of this release were put together. On the merged RTL the two heap proofs
failed their induction against the heap's new push slice, which was then
withdrawn. On this release's RTL all ten proof tasks pass with the depths
of the table (`formal/run.sh`, the heap proofs 997 s and 449 s of wall time
beside other jobs); the simulation twins were not run again. On
this release's RTL `make test` gave 114 passed, 0 failed, and `make lint`
and `make elab` pass. The time of `make ci` with its six targets side by
side has not been measured: its one run in the session, on the merged RTL
before the withdrawals, shared the machine with other jobs and was stopped
after lint, elab and 89 tests had passed and the heap induction had
failed.

The Murphi protocol models (`make model`) are described with their results
in section 5 of the specification. The pipeline model was rerun this release
with the newest depth row forwarded as the RTL does, at three early-depth
stages where the RTL has five (946,228 states, 154 s, no error); the message
model was not rerun.

## Known issues

Failing tests, missed targets and features not built, one line each:

- Binning above the tail store: scattered single-tile triangles over 10,240 tiles bin at 0.735 triangles per clock (`make rates`), because tiles above 8,192 share the 128-line tail cache and each miss puts a table write, a partial beat and often a table read on the 128-bit heap port (sections 3.4 and 3.6).
- A stream of single-tile triangles on distinct tail-store tiles that all map to one of the 32 banks bins at one triangle in two clocks (0.574 in the list-writer unit test), and one diagonal of frames 29, 31, 33 and 35 tiles wide at 0.74 to 0.79 by the review's cycle model (review finding T-1, section 3.4); no rate scene of `make rates` takes such a stream.
- Review finding L-5 (medium, partly fixed): the partial render now takes each tail-store tile when the list writer's flush progress passes it, but a filled tile still costs a table read after that, and tiles above the store wait for the end of the tail flush (passes chapter, section 5.11).
- Review finding P-2 is covered by an assertion and a list-writer unit phase, and no top-level scene holds a chunk beat at a fence with no chosen line.
- The flush-start scenes of `make rates` that check a standby tile above the tail store (flush_start_evicted, flush_start_standby_resident, flush_start_store_at_fence, flush_start_oldest_evicted) were sized for the earlier store of 4,096 tiles. With 8,192 store lines they take the resident path and fail their path check, though their first tiles start 21 to 29 cycles after the fence (`dv/rates/run.sh --flush`). The standby path above the store is reached in CI by unit tests only.
- A reloaded first tile waits for every render-target write response of the previous partial render, because the load and store unit gives no per-tile acknowledgement, so a flush with the back end busy starts its first tile 226 to 1,413 cycles after the fence (`make rates`, outside the target's condition). A per-tile store record was built this release and withdrawn, with its resolve units and slice clear, because it cost the Wide full-screen pass 90.2% to 73.3% of peak (`make test`).
- Full-screen passes in tiles below 32x32 reach 29.6% to 92.5% of their blend bound (`make rates`). The resolve, at about 41 clocks per quad group, bounds every Base scene with a resolve.
- Small triangles: one-quad triangles render at 0.248 (Base) and 0.298 (Wide) triangles per clock (`make rates`), because the first tile of a render advances by one chunk per memory round trip and the chunk format names no chunk ahead of its link other than the tail (render chapter, section 6.10).
- Review finding LR-1 (medium, open): the specification gives no outcome for a failed read of a tail chunk fetched ahead, or for a tail read that returns after its tile ended on an earlier error (section 12 of the design review). Review findings LS-1 and LS-2 (low) are on the withdrawn load and store change.
- Back-to-back short passes bin at 0.014 (Base) and 0.026 (Wide) triangles per clock over eight passes (`make rates`), because each pass waits for the render of the pass two ahead (section 3.6).
- Timing: neither build was synthesized in full on this release's RTL (two Wide runs ended at a time-out and at the kernel's out-of-memory handler on a loaded machine), so the +100 ps estimate is not shown. The depth compare, the render-stream ready chain, the byte counters, the bind copy and the rasterizer walk were cut in the RTL and synthesized unit by unit (tools README); alone, the rasterizer and depth units miss by 397.7 and 222.2 ps from an input port that a register drives in the assembled core. The heap's page accounting path is not cut: a register slice between the log and the stack was built and withdrawn, because the induction invariants of the page-ownership proof do not cover pages held in it and `make formal` failed on it. The list writer's same-line compares and victim choice, the sequencer's stored-bitmap adds and the Wide load side's read address are not cut.
- `make pnr` was not run on this release's RTL. On the previous release's RTL, with the port budgets counted from the unit's clock tree, the depth unit of both builds, the Base list writer and the Wide blend unit sign off; the Wide blend's routed netlist is not proved, and the other units were not laid out again with the new budgets.
- The list writer is laid out with a 512-line tail store (`STORE_LINES=512`); the full store of 8,192 lines missed hold by 1.4 ps at WC in its one layout, which stopped before the GDS merge and the proof.
- The list reader's eight list slots and chunk pool, and the list writer's one-port banks and flush progress, have no synthesis or layout figures of their own beyond the list writer's unit synthesis (180,475 cells, +56 ps by the estimate).
- The Wide synthesized netlist is not simulated at gate level: `make gatesim` covers it, but its synthesis did not finish.
- `fence_marker_after_wait` fails in both builds (`make test-known`): aimed from an event at the ports, a wait for the older pass that ends one clock before the last triangle commits fences at that triangle, and one clock later takes no fence, so no clock gives the fence with the marker oldest that section 5.4 allows. `cp_fence_marker_oldest` is reached in CI only by the fence of a context aborted while its marker flushes.
- `low_mark_off_exit` is written to fail without the `low_mark_off` clear at the exit from BIN, but it has not been run against a copy of the design without that clear.
- `bounds_counter_clear` and its early twin are timed by a delay from the last submission, because no port event falls a fixed number of clocks before the last rejected quad; the delay was set again on this release's RTL.
- `abort_fence_heap_grant` cannot show a move of its clock, because section 5.7 gives its error one outcome before the scan command, after it and in PARTIAL, so it checks only that such an abort completes.
- The Wide back-end rate on the short scene of `make test` is 90.2%, so a small loss fails the test.
- Exactly once and no heap wait are proved to 31 and 28 steps only, with no invariants for the sequencer harness, so no task of `make formal` reaches an end-of-render check, a final render after a flush, two flushes in one pass, or a partial render that would stall on the heap (section 8.9). The sequencer harness does not drive the flush progress or the group masks.
- The page-ownership proof with spills reaches only a spill of line 0 at 6 pages; a second spill in flight is never reached.
- No mutant rows were drawn for the lines of this release (the list writer's store and flush progress, the list reader, the sequencer's scan, the timing slices).
- Mutant M12 is waived as equivalent (`dv/mutants/accepted.tsv`). On this release's RTL the text of M01's line stands twice in the list writer, so `make mutants` reports the row as gone; the twelve rows whose lines moved in the changed units (M01, M07 to M11, M13, M15, M24, M26, M30, M31) were run one by one: eleven were killed and M01 is gone. The full `make mutants` was not run on this RTL.
- Release 1.0 is not stated, because `make synth` and `make pnr` were not run on this release's RTL, the synthesized netlists of the previous release have negative slack, the Wide netlist is not simulated at gate level, and the proofs of exactly once and no heap wait stay bounded below their checks.
