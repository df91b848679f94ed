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
| `make pnr` | layout of one build unit by unit (`PNR_BUILD=base` by default, or `wide`), each unit's top from one config and SDC (`syn/pnr/config.mk` and `syn/constraints.sdc`), the list writer at a reduced tail store of 512 lines; report check and equivalence of each routed netlist |
| `make gatesim` | the synthesized Base netlist from unknown state through reset, and one scene on it |
| `make model` | the two Murphi protocol models (needs the `rumur` package) |

## Measured results

Every figure below names the make target that measured it. Rates are in the
event simulator with the memory model at a 200-cycle latency unless stated.
The rates, flush starts and the Base synthesis figures were measured on the
RTL of this release.

| Measure | Target | Base | Wide | Make target |
|---|---|---|---|---|
| Back end, full-screen opaque pass, 32x32 tiles, 1x, one RGBA8 target, clear load, shader latency 50 | 90% of peak | 95.6% | 92.0% | `make rates` |
| Back end, the same at shader latency 100 (recorded only) | none | 95.6% | 88.8% | `make rates` |
| Back end, short full-screen pass of 512x256 | 90% of peak | 95.2% | 90.3% | `make test` |
| Back end in tiles below 32x32, share of the blend bound (recorded only) | none | 32x16 29.6%, 16x16 49.0%, 16x8 56.1% | 32x16 49.1%, 16x16 68.4%, 16x8 85.9%, 8x8 92.5% | `make rates` |
| Back end, 4,096 one-quad triangles (recorded only) | none | 0.125 tri/clk | 0.126 tri/clk | `make rates` |
| Binning, one mesh, a second mesh over it, A B A B, A B C A B C | 0.9 tri/clk | 1.000 each | 1.000 each | `make rates` |
| Binning, scattered single-tile triangles over 256, 2,040 and 4,080 tiles | 0.9 tri/clk | 1.000 each | 1.000 each | `make rates` |
| Binning, scattered single-tile triangles over 5,120 tiles, above the tail store | 0.9 tri/clk | 0.714 (last quarter), 0.758 (pass) | 0.714, 0.758 | `make rates` |
| Binning, eight short passes back to back (recorded only) | none | 0.014 tri/clk | 0.026 tri/clk | `make rates` |
| Flush start with the back end idle, cycles from the fence to the first clear write or reload read (resident tiles, bottom row, a standby tile above the tail store, first and later flushes) | 300 | 18 to 230 | 18 to 230 | `make rates` |
| Flush start with the back end idle, short scenes, first and later flushes | 300 | 28 to 230 | 29 to 230 | `make test` |
| Flush start with the back end busy at the fence (recorded only) | none | 226 to 1,413 | 226 to 741 | `make rates` |
| List pages freed before the last store of every partial render | every flush | every flush | every flush | `make rates` |
| Render-target bytes across flushes equal to the model | exact | every scene of `make test` and `make test-long` | every Wide scene of those lists | `make test`, `make test-long` |
| Rejected quads on the per-tile depth bounds equal to the model | exact | 8 scenes | 8 scenes | `make test`, `make test-long` |
| Synthesis at the slow corner, 3.0 ns, slack by the layout estimate | 0 ps or more | +7 ps | not rerun | `make synth` |
| Synthesis, netlist worst slack without layout buffering | 0 ps or more | -313 ps | not rerun | `make synth` |
| Cells, registers and SRAM macros | none | 982,213, 228,140, 723 | not rerun | `make synth` |
| Layout by unit at 3.0 ns: every net routed, no router violation, no negative setup (WC) or hold (BC) slack | every unit | 14 of 14 units, the list writer at a 512-line tail store (worst setup +9.5 ps, worst hold +8.3 ps) | on the merged branches: regs, pass_seq, raster and tile_buffer pass, list_reader passed before its last change; order, depth and ldst fail; 6 units not run | `make pnr` |
| Routed netlists proved equal to their RTL | every unit laid out | 13 of 14, with unknown values free; list_writer no answer | regs, pass_seq, raster, list_reader; tile_buffer when rerun by hand | `make pnr` |
| Synthesized netlist from unknown state, 13 control outputs known through reset | all known | pass | not run | `make gatesim` |
| Synthesized netlist, scene frame_1x1 against the model | pass | pass | not run | `make gatesim` |

The Base layout figures were measured on the RTL of this release, each unit
from a clean checkout; the Wide figures were measured on the branches that
were merged into it, and the tools README gives each unit's slack and run
time. The Base synthesis run of `make gatesim` is the run of `make synth`,
so the netlist simulation was run on that netlist (`tools/gatesim.sh`).

Coverage, proofs and mutants:

| Measure | Target | Figure | Make target |
|---|---|---|---|
| RTL lines, after the exclusions of `dv/coverage/exclusions` | 90% | Base 98.1% (7,233 of 7,374), Wide 98.4% (7,260 of 7,375) | `make coverage` |
| RTL branches, after the exclusions | 90% | Base 96.6% (2,708 of 2,802), Wide 97.1% (2,721 of 2,803) | `make coverage` |
| Test-plan cover points | every one | 71 of 71 | `make coverage` |
| No page held twice or lost, including after an abort (heap, 6 pages) | proof | bounded, 20 steps, pass; induction without invariants fails its step | `make formal` |
| Each primitive-tile pair rasterized exactly once (2x2 tiles, 8 primitives, 6 pages) | proof | bounded, 31 steps, pass; end-of-render checks first reached at steps 34 and 36 in a cover task run outside CI | `make formal` |
| Retire order follows sequence at each sample (ordering buffer, 4 tags, 2 positions) | proof | unbounded (k-induction, depth 4), pass | `make formal` |
| A partial render never waits on the heap | proof | bounded, 28 steps, pass | `make formal` |
| The same properties as assertions in the unit testbenches | pass | pass | `make formal` |
| Mutants (deliberate test bugs on copies), 30 rows | 30, at most 2 waived | 29 killed, M12 waived | `make mutants` |

The Murphi protocol models (`make model`) are described with their results
in section 5 of the specification.

## Known issues

Failing tests, missed targets and features not built, one line each:

- Binning misses 0.9 triangles per clock for scattered single-tile triangles in a pass of more than 4,096 tiles: 0.714 over 5,120 tiles (`make rates`), because tiles above the tail store share the 128-line tail cache (sections 3.4 and 3.6).
- Flush start in a pass of more than 4,096 tiles whose oldest line was evicted, when the standby tile is absent or may be resident again (review findings S-1 and F-1, section 8 of the design review): the lookup walk runs before the first tile starts, over 8,192 cycles in a 16384x2048 frame of 32x32 tiles by the review's count. No scene measures it. A standby tile that is certainly not resident starts at once (18 to 26 cycles, `make rates`).
- A reloaded first tile waits for every render-target write response of the previous partial render, because the load and store unit gives no per-tile acknowledgement, so a flush with the back end busy starts its first tile 226 to 1,413 cycles after the fence (`make rates`, outside the target's condition).
- Review finding L-5 (medium, not fixed): a fence in a pass of T tiles in the tail store writes 3T beats (up to 12,288) before the scan of the partial render starts.
- Back-to-back short passes bin at 0.014 (Base) and 0.026 (Wide) triangles per clock over eight passes (`make rates`), because each pass waits for the render of the pass two ahead; the wait for the previous pass's tail-flush acknowledgement is kept (section 3.6).
- Timing: the synthesis estimate meets 3.0 ns by only 7 ps (Base), and the netlist worst slack before layout buffering is -313 ps (`make synth`), in the depth unit's plane evaluation (82 endpoints), the sequencer's table clear (-141 ps) and the heap's stack cache (-139 ps). Every Base unit meets timing in its own layout (`make pnr`). The Wide build was not synthesized on this release's RTL, because the run was stopped to free memory for the layout runs; its last run, before this release's timing changes, gave 0 ps by the estimate and -559 ps in the netlist.
- `make pnr` fails on the list writer, whose routed netlist is not proved equal to its RTL: the equivalence tool gave no answer within its 3,600 s budget (482 registers found no partner and 40,070 compare points were left undecided; 20,477 at best in two earlier runs), although the layout meets every other check.
- The list writer is laid out with a 512-line tail store (`STORE_LINES=512`), because its full line RAM alone is 330 register files; the full store is synthesized and timed by `make synth` only.
- Layout pads every input of a unit against its own clock tree, because the port budgets give inputs a minimum delay of 0: the depth unit needs some 31,600 hold buffers and the list writer some 36,500 (`make pnr`). A budget that counts the clock latency of the driving unit is not written.
- The Wide build is laid out for part of its units only (regs, pass_seq, raster and tile_buffer signed off, list_reader signed off on the RTL before its last two timing changes; order misses setup by 44.9 ps, depth fails global routing after hold repair reached its buffer limit, ldst leaves one router short at its output pins, and blend, heap, setup, walker, list_writer and axi_fabric were not run), from layout runs on the engineers' branches before the final merge (`make pnr PNR_BUILD=wide`); its synthesized netlist is not simulated at gate level.
- The `low_mark_off` clear at the exit from BIN is tested by the pass-sequencer unit test only; no top-level scene fails without it.
- The pass-sequencer unit testbench starts no tile ahead of the scan, so that path is simulated by the top-level flush scenes only.
- The specification does not state in which clock a bind frees a queue entry for a submission; `queue_full_at_bind` and `queue_room_at_bind` are set on the boundary seen in the RTL (Base).
- The clock-timed scenes (`queue_full_at_bind`, `bounds_counter_clear`, `abort_fence_heap_grant`) would pass without meeting their clock if the RTL's timing moved; `abort_fence_heap_grant` has no twin scene that would show it.
- The Wide back-end rate on the short scene of `make test` is 90.3%, so a small loss fails the test.
- The 16384x16384 range scene uses don't-care loads and stores, so its images are not compared; its byte count across two fences, completion and page return are (`make test-range`). The cover scene `cover_frame_16384` aborts its pass after the table clear.
- `cp_fence_marker_oldest` is reached only by the fence of a context aborted while its marker flushes (`abort_marker_flush_next_bound`); no scene reaches it after a wait for the older pass.
- Page ownership, exactly once and no heap wait are proved to 20, 31 and 28 steps only, because an inductive page-ownership proof needs invariants over the free stack and page logs in memory, which are not written. Within 31 steps the exactly-once proof reaches no end-of-render check; a cover task run by hand reaches the end of a partial and of a final render by step 36 and a tile started ahead of the scan, but no final render after a flush or second flush by step 70.
- Mutant M12 is waived as equivalent (`dv/mutants/accepted.tsv`).
- The pipeline model of the passes chapter holds a quad behind an older one at its position, while the RTL forwards the newest row (passes chapter, pipeline model); the model was not rerun with the forward.
- Release 1.0 is not stated, because the list writer's routed netlist is not proved equal to its RTL and the Wide build is not laid out in full.
