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
- List writer with a tail store that keeps the list state of the first 4,096
  tiles of a pass on chip, a 128-line tail cache with a victim buffer for the
  tiles above it, a look-ahead queue, delta-coded entries in linked 64-byte
  chunks, and an oldest-line register that answers the flush start's lookup.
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
| `make pnr` | layout of the Base build unit by unit (each unit's top from one config and SDC, `syn/pnr/config.mk` and `syn/constraints.sdc`), report check and equivalence of each routed netlist |
| `make gatesim` | the synthesized Base netlist from unknown state through reset, and one scene on it |
| `make model` | the two Murphi protocol models (needs the `rumur` package) |

## Measured results

Every figure below names the make target that measured it. Rates are in the
event simulator with the memory model at a 200-cycle latency unless stated.
The rates, flush starts and synthesis figures were measured on the RTL of
this release.

| Measure | Target | Base | Wide | Make target |
|---|---|---|---|---|
| Back end, full-screen opaque pass, 32x32 tiles, 1x, one RGBA8 target, clear load, shader latency 50 | 90% of peak | 95.6% | 92.0% | `make rates` |
| Back end, the same at shader latency 100 (recorded only) | none | 95.6% | 88.8% | `make rates` |
| Back end, short full-screen pass of 512x256 | 90% of peak | 95.2% | 90.3% | `make test` |
| Back end in tiles below 32x32, share of the blend bound (recorded only) | none | 32x16 29.6%, 16x16 49.0%, 16x8 56.1% | 32x16 49.1%, 16x16 68.4%, 16x8 85.9%, 8x8 92.5% | `make rates` |
| Back end, 4,096 one-quad triangles (recorded only) | none | 0.126 tri/clk | 0.127 tri/clk | `make rates` |
| Binning, one mesh, a second mesh over it, A B A B, A B C A B C | 0.9 tri/clk | 1.000 each | 1.000 each | `make rates` |
| Binning, scattered single-tile triangles over 256, 2,040 and 4,080 tiles | 0.9 tri/clk | 1.000 each | 1.000 each | `make rates` |
| Binning, scattered single-tile triangles over 5,120 tiles, above the tail store | 0.9 tri/clk | 0.714 (last quarter), 0.758 (pass) | 0.714, 0.758 | `make rates` |
| Binning, eight short passes back to back (recorded only) | none | 0.014 tri/clk | 0.026 tri/clk | `make rates` |
| Flush start with the back end idle, cycles from the fence to the first clear write or reload read (resident tiles, bottom row, first and later flushes) | 300 | 29 to 230 | 29 to 230 | `make rates` |
| Flush start with the back end busy at the fence (recorded only) | none | 226 to 1,413 | 226 to 741 | `make rates` |
| List pages freed before the last store of every partial render | every flush | every flush | every flush | `make rates` |
| Render-target bytes across flushes equal to the model | exact | every scene of `make test` and `make test-long` | every Wide scene of those lists | `make test`, `make test-long` |
| Rejected quads on the per-tile depth bounds equal to the model | exact | 8 scenes | 8 scenes | `make test`, `make test-long` |
| Synthesis at the slow corner, 3.0 ns, slack by the layout estimate | 0 ps or more | +28 ps | 0 ps | `make synth` |
| Synthesis, netlist worst slack without layout buffering | 0 ps or more | -703 ps | -559 ps | `make synth` |
| Cells, registers and SRAM macros | none | 936,709, 218,709, 385 | 1,389,087, 320,180, 532 | `make synth` |
| Layout by unit at 3.0 ns: every net routed, no router violation, no negative setup (WC) or hold (BC) slack | every unit | 7 of 14 units (regs, walker, pass_seq, list_reader, raster, blend, axi_fabric) | not run | `make pnr` |
| Routed netlists proved equal to their RTL | every unit laid out | 7 of 7 | not run | `make pnr` |
| Synthesized netlist from unknown state, 13 control outputs known through reset | all known | pass | not run | `make gatesim` |
| Synthesized netlist, scene frame_1x1 against the model | pass | pass | not run | `make gatesim` |

The layout figures were measured unit by unit on the RTL before the tail
store, the depth bounds and the sequencer changes of this release were
merged; the tools README gives each unit's slack and run time.

Coverage, proofs and mutants:

| Measure | Target | Figure | Make target |
|---|---|---|---|
| RTL lines, after the exclusions of `dv/coverage/exclusions` | 90% | Base 97.9% (7,008 of 7,159), Wide 98.3% (7,038 of 7,160) | `make coverage` |
| RTL branches, after the exclusions | 90% | Base 96.4% (2,641 of 2,740), Wide 97.0% (2,658 of 2,741) | `make coverage` |
| Test-plan cover points | every one | 69 of 71 | `make coverage` |
| No page held twice or lost, including after an abort (heap, 6 pages) | proof | bounded, 20 steps, pass; unbounded (PDR) undecided after 2,400 s | `make formal` |
| Each primitive-tile pair rasterized exactly once (2x2 tiles, 8 primitives, 6 pages) | proof | bounded, 31 steps, pass; 37 steps pass in a task run outside CI | `make formal` |
| Retire order follows sequence at each sample (ordering buffer) | proof | bounded, 20 steps, pass; unbounded (PDR) undecided after 2,400 s | `make formal` |
| A partial render never waits on the heap | proof | bounded, 28 steps, pass | `make formal` |
| The same properties as assertions in the unit testbenches | pass | pass | `make formal` |
| Mutants (deliberate test bugs on copies), 31 rows | 30, at most 2 waived | 30 killed, M12 waived | `make mutants` |

The Murphi protocol models (`make model`) are described with their results
in section 5 of the specification.

## Known issues

Failing tests, missed targets and features not built, one line each:

- Binning misses 0.9 triangles per clock for scattered single-tile triangles in a pass of more than 4,096 tiles: 0.714 over 5,120 tiles (`make rates`), because tiles above the tail store share the 128-line tail cache (sections 3.4 and 3.6).
- Flush start in a pass of more than 4,096 tiles whose oldest line has been evicted from the tail cache: the lookup walks up to 12,738 cycles and the standby tile waits for it (review finding S-1, high). A list-writer output that says whether the standby tile is resident would remove the wait and is not built. No scene measures it.
- A reloaded first tile waits for every render-target write response of the previous partial render, because the load and store unit gives no per-tile acknowledgement, so a flush with the back end busy starts its first tile 226 to 1,413 cycles after the fence (`make rates`, outside the target's condition).
- Review finding L-5 (medium, not fixed): a fence in a pass of T tiles in the tail store writes 3T beats (up to 12,288) before the scan of the partial render starts.
- Back-to-back short passes bin at 0.014 (Base) and 0.026 (Wide) triangles per clock over eight passes (`make rates`), because each pass waits for the render of the pass two ahead; the wait for the previous pass's tail-flush acknowledgement is kept (section 3.6).
- `HEAP_PAGES` above 2^20 is not refused by the block, although list chunks hold 20-bit page numbers (finding L-7); no test.
- Timing: the synthesis estimate meets 3.0 ns with no margin for layout (+28 ps Base, 0 ps Wide), and the netlist worst slack is -703 ps (Base) and -559 ps (Wide) (`make synth`), led by the list writer's append-to-allocator paths (4,542 failing endpoints in Base), the depth unit's bound check (-288 ps and -311 ps) and the setup replay bypass. Paths and proposed fixes are in `tools/README.rst`. Two attempts at the clock have been made.
- `make pnr` fails: setup and heap do not route around the 128x64 register-file macros (1,713 and 143 router violations at best, after two attempts), depth does not close global routing at 40% or 25% utilization (two attempts), and list_writer, order, tile_buffer and ldst, which hold the same 128x64 macro, were not laid out. The Wide build is neither laid out nor simulated at gate level.
- Five of the seven equivalence proofs of routed units treat unknown values as free, because the RTL reads past the end of an array in those units (`make pnr`).
- The layout figures predate the merge of the tail store, the depth bounds and the sequencer changes, so they have not been rerun on this release's RTL.
- No test injects a HEAP-class error between the fence and the end of a tile started ahead of the scan (finding R-3); the abort scene abort_fence_first_tile uses an RT_LOAD error and also passed on the RTL before the fix.
- The `low_mark_off` clear at the exit from BIN is tested by the pass-sequencer unit test only; no top-level scene fails without it.
- The flush-start check of `make test` (flush_start_short) tests the 300-cycle target on the first flush only, because its later flushes find the back end busy.
- No test places an abort inside a marker's tail flush while the other context waits to bin (section 3.4).
- No test clears the performance counters in the clock of a depth-bounds rejection (finding D-4).
- The registers unit test does not reach a submission to a full queue in the clock a queued pass binds; only an assertion checks that case.
- The Wide back-end rate on the short scene of `make test` is 90.3%, so a small loss fails the test.
- The 16384x16384 range scene uses don't-care loads and stores, so its images are not compared; its byte count across two fences, completion and page return are (`make test-range`). It is not in the coverage run, so `cp_frame_16384` is not hit.
- Cover points not hit (`make coverage`): `cp_fence_marker_oldest`, reachable only in a one- or two-clock window that no scene produces, and `cp_frame_16384`, whose scene runs outside the coverage run.
- Every proof is bounded (depths in the table above). PDR was undecided after 2,400 s on page ownership and retire order, the proofs reach neither a final render after a flush nor a second flush in one pass, and the sequencer harness gives no resident or evicted tile, so those are covered by simulation only.
- Mutant M12 is waived as equivalent (`dv/mutants/accepted.tsv`).
- The pipeline model of the passes chapter assumes that early depth holds a quad behind an older one at its position, while the RTL forwards the row.
- Release 1.0 is not stated, because `make pnr` fails.
