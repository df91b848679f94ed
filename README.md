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
| `make gatesim` | the synthesized Base netlist from unknown state through reset, and one scene on it |
| `make model` | the two Murphi protocol models (needs the `rumur` package) |

## Measured results

Every figure below names the make target that measured it. Rates are in the
event simulator with the memory model at a 200-cycle latency unless stated.
Figures were measured on the RTL of this release, except where the notes
below the tables say otherwise.

| Measure | Target | Base | Wide | Make target |
|---|---|---|---|---|
| Back end, full-screen opaque pass, 32x32 tiles, 1x, one RGBA8 target, clear load, shader latency 50 | 90% of peak | 95.6% | 92.0% | `make rates` |
| Back end, the same at shader latency 100 (recorded only) | none | 95.6% | 88.6% | `make rates` |
| Back end, short full-screen pass of 512x256 | 90% of peak | 95.2% | 90.2% | `make test` |
| Back end in tiles below 32x32, share of the blend bound (recorded only) | none | 32x16 29.6%, 16x16 49.0%, 16x8 56.1% | 32x16 49.1%, 16x16 68.4%, 16x8 85.9%, 8x8 92.5% | `make rates` |
| Back end, 4,096 one-quad triangles (recorded only) | none | 0.125 tri/clk | 0.126 tri/clk | `make rates` |
| Binning, one mesh, a second mesh over it, A B A B, A B C A B C | 0.9 tri/clk | 1.000 each | 1.000 each | `make rates` |
| Binning, scattered single-tile triangles over 256, 2,040 and 4,080 tiles | 0.9 tri/clk | 1.000 each | 1.000 each | `make rates` |
| Binning, scattered single-tile triangles over 5,120 tiles, above the tail store | 0.9 tri/clk | 0.714 (last quarter), 0.758 (pass) | 0.714, 0.758 | `make rates` |
| Binning, eight short passes back to back (recorded only) | none | 0.014 tri/clk | 0.026 tri/clk | `make rates` |
| Flush start with the back end idle, cycles from the fence to the first clear write or reload read (resident tiles, bottom row, a standby tile above the tail store with and without its line in the tail cache, an evicted oldest tile, first and later flushes) | 300 | 18 to 230 | 18 to 230 | `make rates` |
| Flush start with the back end idle, short scenes, first and later flushes | 300 | 29 to 230 | 29 to 230 | `make test` |
| Flush start with the back end busy at the fence (recorded only) | none | 226 to 1,413 | 226 to 741 | `make rates` |
| List pages freed before the last store of every partial render | every flush | every flush | every flush | `make rates` |
| Render-target bytes across flushes equal to the model | exact | every scene of `make test` and `make test-long` | every Wide scene of those lists | `make test`, `make test-long` |
| Rejected quads on the per-tile depth bounds equal to the model | exact | 8 scenes | 8 scenes | `make test`, `make test-long` |
| 16384x16384 frame, RGBA8 cleared and stored (1 GB compared), D16 cleared and tested, fenced inside full-width triangles: image and bytes equal to the model | exact | pass, 136,407,223 clocks | pass, 69,024,842 clocks | `make test-range` |
| Synthesis at the slow corner, 3.0 ns, slack by the layout estimate | 0 ps or more | +15 ps | 0 ps | `make synth` |
| Synthesis, netlist worst slack without layout buffering | 0 ps or more | -93 ps | -1,283 ps | `make synth` |
| Cells, registers and SRAM macros | none | 975,316, 225,828, 723 | 1,377,493, 317,972, 1,022 | `make synth` |
| Layout by unit at 3.0 ns: every net routed, no router violation, no negative setup (WC) or hold (BC) slack | every unit | 12 of 14 units; the list writer (512-line tail store) misses hold at WC by 0.2 ps and the depth unit hold at BC by 227.2 ps | 12 of 14 units; the depth unit misses hold at BC by 27.8 ps and the blend unit setup at WC by 13.3 ps | `make pnr` |
| Routed netlists proved equal to their RTL | every unit laid out | 14 of 14, with unknown values free (the list writer on its second run) | 13 of 14, with unknown values free; blend no answer (disk full) | `make pnr` |
| Synthesized netlist from unknown state, 13 control outputs known through reset | all known | pass | not run | `make gatesim` |
| Synthesized netlist, scene frame_1x1 against the model | pass | pass | not run | `make gatesim` |

The back-end rows at 32x32 tiles, the 4,080 and 5,120-tile binning rows and
every `make test` row were measured on this release's RTL. The other rate
rows (smaller tiles, one-quad triangles, the binning of meshes and of 256
and 2,040 tiles, the short passes, the busy flush start and the list-page
frees) were measured on the previous release's RTL, and the flush-start row
of `make rates` on the flush-start change before the final merge. The layout
rows count the units of each build laid out on this release's RTL, or on the
previous release's where the unit's RTL has not changed since; the tools
README gives each unit's slack and run time. The Base netlist of
`make synth` was simulated with `tools/gatesim.sh`, the simulation step of
`make gatesim`.

Coverage, proofs and mutants:

| Measure | Target | Figure | Make target |
|---|---|---|---|
| RTL lines, after the exclusions of `dv/coverage/exclusions` | 90% | Base 98.2% (7,308 of 7,443), Wide 98.5% (7,335 of 7,444) | `make coverage` |
| RTL branches, after the exclusions | 90% | Base 96.8% (2,740 of 2,830), Wide 97.2% (2,753 of 2,831) | `make coverage` |
| Test-plan cover points | every one | 71 of 71 | `make coverage` |
| No page held twice or lost, including after an abort (heap, 6 pages) | proof | unbounded (k-induction, depth 2), pass | `make formal` |
| Each primitive-tile pair rasterized exactly once (2x2 tiles, 8 primitives, 6 pages) | proof | bounded, 31 steps, pass; an evicted oldest tile and a resident standby line are reached by steps 25 and 27; end-of-render checks are reached only in the deep cover tasks run by hand (section 8.9) | `make formal` |
| Retire order follows sequence at each sample (ordering buffer, 4 tags, 2 positions) | proof | unbounded (k-induction, depth 4), pass | `make formal` |
| A partial render never waits on the heap | proof | bounded, 28 steps, pass | `make formal` |
| The same properties as assertions in the unit testbenches | pass | pass | `make formal` |
| Mutants (deliberate test bugs on copies), 30 rows | 30, at most 2 waived | 29 killed, M12 waived | `make mutants` |

Every row of this table was measured on this release's RTL. The coverage
run took 1,665 s with 97 tests, and the longest task of `make formal`, no
heap wait, took 550 s of wall time.

The Murphi protocol models (`make model`) are described with their results
in section 5 of the specification.

## Known issues

Failing tests, missed targets and features not built, one line each:

- Binning misses 0.9 triangles per clock for scattered single-tile triangles in a pass of more than 4,096 tiles: 0.714 over 5,120 tiles (`make rates`), because tiles above the tail store share the 128-line tail cache and each miss puts a table write, a partial beat and often a table read on the 128-bit heap port (sections 3.4 and 3.6).
- A reloaded first tile waits for every render-target write response of the previous partial render, because the load and store unit gives no per-tile acknowledgement, so a flush with the back end busy starts its first tile 226 to 1,413 cycles after the fence (`make rates`, outside the target's condition).
- Review finding L-5 (medium, not fixed): a fence in a pass of T tiles in the tail store writes 3T beats (up to 12,288) before the scan of the partial render starts.
- Back-to-back short passes bin at 0.014 (Base) and 0.026 (Wide) triangles per clock over eight passes (`make rates`), because each pass waits for the render of the pass two ahead; the wait for the previous pass's tail-flush acknowledgement is kept (section 3.6).
- Timing: the synthesized netlist before layout buffering fails 3.0 ns by 93 ps in Base (heap stack cache, rasterizer walk, 64-bit byte counter, table clear) and by 1,283 ps in Wide (an unbuffered read address of the load side's register files, the registers' bind copy, the table clear), and the Wide estimate meets it with 0 ps to spare (`make synth`). The tools README lists the paths.
- `make pnr` fails on three units: the Base list writer misses hold at WC by 0.2 ps (a second run with a hold margin missed setup by 57.1 ps); the depth unit misses hold in both builds (Base -227.2 ps at BC, Wide -27.8 ps at BC) because hold repair of its input paths reaches its buffer limit; the Wide blend misses setup by 13.3 ps and its proof gave no answer when the disk filled. Every other unit of both builds signs off (`make pnr`, `make pnr PNR_BUILD=wide`).
- The list writer is laid out with a 512-line tail store (`STORE_LINES=512`), because its full line RAM alone is 330 register files; the full store is synthesized and timed by `make synth` only.
- Layout pads every input of a unit against its own clock tree, because the port budgets give inputs a minimum delay of 0, which is what runs the depth unit's hold repair into its buffer limit (`make pnr`). A budget that counts the clock latency of the driving unit is not written.
- The Wide synthesized netlist is not simulated at gate level.
- `fence_marker_after_wait` fails in both builds (`make test-known`): its submission delay was set on the RTL before the last timing changes, and on this RTL the fence falls below the last triangle instead of in the clock in which it commits. `cp_fence_marker_oldest` is reached in CI only by the fence of a context aborted while its marker flushes.
- The `low_mark_off` clear at the exit from BIN is tested by the pass-sequencer unit test only; no top-level scene fails without it.
- The specification does not state in which clock a bind frees a queue entry for a submission; `queue_full_at_bind` and `queue_room_at_bind` are set on the boundary seen in the RTL (Base).
- `abort_fence_heap_grant` cannot show a move of its clock, because section 5.7 gives its error one outcome before the scan command, after it and in PARTIAL, so it checks only that such an abort completes. The other clock-timed scenes have twins one clock apart.
- The Wide back-end rate on the short scene of `make test` is 90.2%, so a small loss fails the test.
- Exactly once and no heap wait are proved to 31 and 28 steps only, because no invariants are written for the sequencer harness. Within 31 steps the exactly-once proof reaches no end-of-render check and, since the oldest-tile lookup, no partial-render tile hand-over by the cover depth of 30; the deep cover tasks run by hand reached the end of a partial and of a final render by step 36 on the previous harness, and no final render after a flush or second flush by step 70 (section 8.9).
- The page-ownership proof runs at 6 pages, where the free stack never spills a line, so the spill path and the dropping of a stale spill are not proved (section 8.9).
- No test reaches the list writer's fallback that ignores a standby line which is not filled in the request's clock (review finding G-1), and no directed test returns a table read after the flush that dropped its entry (G-3).
- Mutant M12 is waived as equivalent (`dv/mutants/accepted.tsv`).
- The pipeline model of the passes chapter holds a quad behind an older one at its position, while the RTL forwards the newest row (passes chapter, pipeline model); the model was not rerun with the forward.
- Release 1.0 is not stated, because `make pnr` fails on the list writer (Base), the depth unit (both builds) and the blend unit (Wide), the synthesized netlists have negative slack, and the Wide netlist is not simulated at gate level.
