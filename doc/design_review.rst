.. ============================================================================
.. design_review.rst : design review findings and their coverage
.. ============================================================================

================
Design Review
================

The architecture was reviewed before design work by reviewers who had no
part in it. They worked concrete cases through it and recomputed its
budgets, and reported only faults they could show with a failing case. A
second review of the revised plan followed. Each finding is listed below with
its failing case, severity, fix and the test or run that covers it. A
coverage entry reads "not yet run" until that test exists and passes.

1 First review
==============

The findings of the first review are listed in the table below.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 28 24

   * - Ref
     - Failing case
     - Severity
     - Fix
     - Coverage
   * - DR-1
     - Translucent quads A (older) and B cover one quad position. B's result
       returns first, A retires, and B retires one clock later and reads the
       destination before A's blend write lands, so A is lost. Late depth,
       early depth on back-to-back quads and a store that starts after the
       last retire but before its write have the same race.
     - high
     - A quad retires only when every older quad at its position has retired
       and completed its depth and blend writes. Early depth applies the
       rule inside its own pipeline. A slot is drained only when no write of
       it is pending.
     - not yet run
   * - DR-2
     - A tile is evicted, re-touched, refilled from the victim entry and
       evicted again before the first write is acknowledged. A third touch
       forwards from the stale victim entry, or memory takes the writes out
       of order, and primitives vanish from the tile.
     - high
     - At most one victim entry per tile, and every tile-table write on one
       AXI ID.
     - not yet run
   * - DR-3
     - With two banks a tile's shader drain sits between its render and its
       store, and at a 100-cycle shader latency the back end reaches 81%
       (Base) and 68% (Wide) of peak.
     - high
     - Slots of whole slices, up to four tiles in flight, lists and records
       fetched a tile ahead of the slot grant.
     - not yet run
   * - DR-4
     - A second mesh over the first re-touches evicted tiles, and each
       re-touch waits a memory round trip for its table entry, which drops
       binning to 0.04 triangles per clock.
     - high
     - A look-ahead queue at least one memory latency deep, where the line is
       allocated and the table read issued on entry.
     - not yet run
   * - DR-5
     - With a short epoch field an untouched tile matches again after the
       counter wraps, and the final render follows freed chunks.
     - high
     - 32-byte entries with a 32-bit epoch, the table cleared before the
       counter wraps, and a writable epoch register.
     - not yet run
   * - DR-6
     - A pass flushes and stores tile 7, and a later pass in the same context
       with a clear load finds bit 7 still set and reloads.
     - high
     - A pass that has not flushed reads no bitmap, and its first flush
       writes every bitmap word.
     - not yet run
   * - DR-7
     - The fence falls on the last triangle after the end-of-pass marker was
       accepted, the flush drops the marker, and the pass never finishes.
     - high
     - Markers enter the replay buffer and are replayed.
     - not yet run
   * - DR-8
     - Geometry shades pass k+1 while pass k bins, its page is logged as pass
       k's, freed at pass k's end and reused while pass k+1 reads it.
     - high
     - Page requests carry the pass identity, grants are logged in that
       pass's context, and a request for an unbound pass waits.
     - not yet run
   * - DR-9
     - A DECERR on a free-stack spill repeats on every retry and belongs to no
       pass, and an error on a page-log read during an abort leaks pages.
     - high
     - A HEAP-class error is fatal to the heap. Both contexts abort and the
       stack is rebuilt from the configured page count once both have
       drained.
     - not yet run
   * - DR-10
     - Near the minimum heap, vertex pages beyond N hold the free count under
       the resume watermark with nothing left to free, or the replayed N
       trips the low watermark again with no tile below N.
     - high
     - Input resumes when the frees complete, vertex pages ahead are capped,
       the low watermark is off for the first triangle after a flush, and an
       empty stack there aborts the pass.
     - not yet run
   * - DR-11
     - Every triangle below N lies in the bottom tile row of a 1080p frame,
       and a scan from tile 0 finds the first eligible tile after about 2,180
       cycles.
     - high
     - The partial render starts with tiles resident in the tail cache or
       victim buffer, then scans the table for the rest.
     - not yet run
   * - DR-12
     - On Wide, 32 reads outstanding cover 20.5 bytes per clock at a
       200-cycle latency against 32 needed.
     - medium
     - Wide keeps 64 render-target reads outstanding.
     - not yet run
   * - DR-13
     - On Base's single port the store alone fills the write channel, and
       binning the next pass leaves the render at 75% of peak.
     - medium
     - Render-target priority with a guaranteed heap share. The target is
       measured with no concurrent binning, and the overlapped rates are
       listed as limits.
     - not yet run
   * - DR-14
     - The append loop forwards only back to back, so alternating tiles
       A B A B bin at 0.5 triangles per clock.
     - medium
     - The append loop forwards from every stage between its state read and
       write, and the specification states the loop depth.
     - not yet run
