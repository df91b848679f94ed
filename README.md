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
             ^ replay               |  tail cache     | free-stack cache
             |                      v                 v
          pass sequencer <------ AXI fabric --------> m_axi (Base) / m_axi_hp + m_axi_rt (Wide)
             | tile jobs            ^      ^
             v                      |      |
   list reader --> rasterizer --> depth (early) --> ordering buffer --> quad_o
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
- List writer with a look-ahead queue, tail cache, victim buffer, delta-coded
  entries in linked 64-byte chunks, and a resident lookup for the flush start.
- Heap manager with 4 KB pages, a free-page stack in memory behind an on-chip
  cache, per-context page logs, low and resume watermarks, a vertex cap and the
  page port with pass identity.
- Pass sequencer with the fence, partial render, free and replay, a stored
  bitmap per tile, the first partial-render tile started ahead of the table
  scan, context overlap, epoch management with table clears, and up to four
  tiles in flight in slots of the tile buffer.
- List reader, rasterizer (top-left fill rule, programmable sample positions,
  binary32 depth plane), early and late depth and two-sided stencil (D16,
  D24S8, D32F, S8), a 256-tag ordering buffer that retires in primitive order
  per sample position, binary32 blending (RGBA8, RGB10A2, RGBA16F, R32F) with
  write masks, and load, store and box resolve with an AXI burst engine.
- RAMs behind 1R1W and 1RW wrappers, mapped to ASAP7 SRAM macros under
  `TPZ_MACROS` (`syn/macros/`).

## Running

`make ci` is the test command. It runs the targets below in this order, and
`.ci/run` installs what it needs and calls it.

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both builds, waivers in `syn/lint/waivers.vlt` with their reasons |
| `make test` | the tests of `dv/tests/ci.list`: unit tests, top-level scenes checked against the Python model in both builds, and the model self-test |
| `make elab` | the synthesis tool's structural check of both builds (no latch, loop, undriven or multiply driven net) |
| `make mutants` | 30 deliberate one-line faults of `dv/mutants/table.tsv`, each applied to a copy of the RTL and run against its test |
| `make coverage` | line, branch and test-plan cover-point coverage in Verilator (Base) |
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
| `make model` | the two Murphi protocol models (needs the `rumur` package) |

## Measured results

Every figure below names the make target that measured it. Rates are in the
event simulator with the memory model at a 200-cycle latency unless stated.

| Measure | Target | Base | Wide | Make target |
|---|---|---|---|---|
| Back end, full-screen opaque pass, 1x, one RGBA8 target, clear load, shader latency 50 | 90% of peak | 95.6% | 92.0% | `make rates` |
| Back end, the same at shader latency 100 (recorded only) | none | 95.6% | 88.8% | `make rates` |
| Binning, one mesh of single-tile triangles | 0.9 tri/clk | 1.000 | 1.000 | `make rates` |
| Binning, a second mesh over the first | 0.9 tri/clk | 1.000 | 1.000 | `make rates` |
| Binning, A B A B and A B C A B C one-tile patterns | 0.9 tri/clk | 1.000, 1.000 | 1.000, 1.000 | `make rates` |
| Binning, scattered single-tile triangles (a limit of the design) | none | 0.228 | 0.228 | `make rates` |
| Flush start, cycles from the fence to the first clear write or reload read | 300 | 44 to 293 in the 8 flushes of flush_start and overflow_heap_half, 48 on the first flush of flush_first_tile, 656 to 964 on its five later flushes | not measured | `make rates` |
| Render-target bytes across flushes equal to the model | exact | every scene of `make test` and `make test-long` | every Wide scene of those lists | `make test`, `make test-long` |
| Synthesis at the slow corner, 3.0 ns, slack by the layout estimate | 0 ps or more | +62 ps | +3 ps | `make synth` |
| Synthesis, netlist worst slack without layout buffering | 0 ps or more | -193 ps | -1,044 ps | `make synth` |
| Cells (SRAM macros in) | none | 788,034 | 1,229,168 | `make synth` |

Coverage, proofs and mutants:

| Measure | Target | Figure | Make target |
|---|---|---|---|
| RTL lines, Base, after the exclusions of `dv/coverage/exclusions` | 90% | 98.7% (6064 of 6145) | `make coverage` |
| RTL branches, Base, after the exclusions | 90% | 97.2% (2398 of 2467) | `make coverage` |
| Test-plan cover points | every one | 49 of 64 | `make coverage` |
| No page held twice or lost, including after an abort (heap, 6 pages) | proof | bounded, 20 steps, pass | `make formal` |
| Each primitive-tile pair rasterized exactly once (2x2 tiles, 8 primitives, 6 pages) | proof | bounded, 31 steps, pass | `make formal` |
| Retire order follows sequence at each sample (ordering buffer) | proof | bounded, 20 steps, pass | `make formal` |
| A partial render never waits on the heap | proof | bounded, 28 steps, pass | `make formal` |
| The same properties as assertions in the unit testbenches | pass | pass | `make formal` |
| Mutants (deliberate test bugs on copies) | 30, at most 2 waived | 28 killed, M12 waived, M13 survives | `make mutants` |

The Murphi protocol models (`make model`) are described with their results
in section 5 of the specification.

## Known issues

Failing tests, missed targets and features not built, one line each:

- Flush start misses 300 cycles on the later flushes of flush_first_tile (656 to 964 cycles, `make rates`), because render-target write responses of the previous partial render are still outstanding at the fence and the first tile waits for the render barrier. Why the memory model holds them so long is not found.
- Flush start when no resident line is eligible and the last evicted tile is reloaded: about 490 cycles by the design figures of section 5.5, not measured by any scene.
- Flush start of the Wide build is not measured (`make rates` runs the flush scenes in Base only).
- Review finding R-3 (high, not fixed): a HEAP-class error while a context is in FENCE with a tile started ahead leaves that render half started.
- Review finding R-6 (medium, not fixed): the 23-clock split of the tile index leaves no margin in the worst-case flush start.
- Review finding R-8 (medium, not fixed): at HEAP_MIN a failed spare list-page request can abort a pass whose triangle still fits the current page.
- Scattered single-tile triangles bin at 0.228 triangles per clock (`make rates`), a limit of the design stated in section 3.6, below the 0.9 of the other patterns.
- Timing: the netlist worst slack is -193 ps (Base) and -1,044 ps (Wide) before layout buffering (`make synth`), and the estimate meets 3.0 ns with no margin. The failing paths and proposed fixes are listed in `tools/README.rst`.
- `make pnr` is not built: no layout, no equivalence check of a routed netlist, and no gate-level test.
- The per-tile minimum and maximum depth is not built (section 6.10).
- PARTIAL ends when the last tile of the partial render is stored, later than section 5.4 allows, and `low_mark_off` is not cleared at the exit from BIN (section 5.11).
- A write error of the list writer is reported with context 0, whichever context owns the write (section 3.7).
- The scan keeps 16 table reads and vertex fetch 32 record reads in flight, which bounds sparse partial renders and 8x8 tiles on Wide (section 6.10, derived, not measured).
- Coverage is measured on the Base build only, and 15 of the 64 test-plan cover points are not hit (`make coverage`): a fence with the marker oldest, a partial render with the heap empty, a resolve after a flush, heap too small, a 16384-pixel frame, 2 samples, 2 or 3 targets, every tile shape but 32x32, don't-care load and store, and a list-write bus error. The coverage scenes are Base scenes of `make test` and `make test-long`, not the range scenes.
- Verilator counts no block that ends in `return`, so 343 lines and 95 branches are excluded from the coverage figures with that reason (`dv/coverage/exclusions`).
- Every proof is bounded (depths in the table above). The exactly-once end-of-render checks are not reached within depth 31, a pass reaches at most one flush within the depth, and the harness gives the sequencer no resident or evicted tile, so repeated flushes and a tile started ahead of the scan are covered by simulation only.
- Mutant M13 (free-stack spill bookkeeping) survives the heap test's held-spill case, and no equivalence proof finished. M12 is waived as equivalent (`dv/mutants/accepted.tsv`).
- The 16384x16384 range scene has no attachment, so only its completion, page return and byte count are checked (`make test-range`).

