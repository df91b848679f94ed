# =============================================================================
# program.py : whole software program, with resets and aborts
# =============================================================================
from . import render
from . import scene as scene_mod
from .scene import STORE_RESOLVE


def forget_pass(memory, render_pass):
    """Mark every in-frame byte that an unfinished pass may have written as undefined."""
    p = render_pass
    surfaces = [(att.surface, p.samples) for att in p.attachments()]
    surfaces += [(t.resolve, 1) for t in p.targets if t.store == STORE_RESOLVE]
    for surface, samples in surfaces:
        memory.arrays(surface.name)[1][:p.height, :p.width * samples * surface.bpp] = False


def run(scene, fences_by_pass=None, conservative=True):
    """Render the scene as its software program runs it. Returns (memory, counters).

    The counters hold only the bytes that the block's counters hold at the end:
    those after the reset, or after the counter clear that follows an aborted
    pass or falls in the render of a pass. The fence points apply to the same
    passes. The quads rejected by a pass rendered before a counter clear are
    kept apart in ``cleared_rejects``.
    """
    memory = render.Memory(scene)
    fences_by_pass = fences_by_pass or {}
    discarded = render.Counters()

    # Before the reset
    reset = scene.reset
    if reset:
        before = [scene.passes[i] for i in reset.submitted]
        for render_pass in before:
            if reset.wait == "done":
                render.PassRenderer(scene, render_pass, memory, discarded).run([], conservative)
            else:
                forget_pass(memory, render_pass)

    # Passes counted from the start, or again from the first line after a reset
    counters = render.Counters()
    first = scene.first_counted()
    for render_pass in scene.passes:
        if scene.error and render_pass.pass_id in scene.error.passes:
            forget_pass(memory, render_pass)
            continue
        if scene.too_small and render_pass.pass_id in scene.too_small.passes:
            # Partial renders visit only tiles with entries below N, which is at or
            # below the triangle that cannot fit. A pass with no entry before it
            # renders and stores no tile, and the abort leaves its targets as they were.
            cut = scene.too_small.cut
            if cut is None:
                raise ValueError("the heap-too-small verdict was not settled (Scene.settle_heap)")
            p = render_pass
            if any(tri.seq < cut and not tri.culled_by_mode(p.cull) and tri.pixel_box(p.clip) is not None
                   for tri in p.triangles):
                forget_pass(memory, render_pass)
            continue
        counted = render_pass.pass_id >= first
        fences = fences_by_pass.get(render_pass.pass_id, []) if counted else []
        render.PassRenderer(scene, render_pass, memory, counters if counted else discarded).run(
            fences, conservative)
    counters.cleared_rejects = discarded.depth_rejects
    if scene.counter_clear and discarded.read_bytes + discarded.write_bytes:
        raise scene_mod.SceneError("counter_clear: pass %d moves render-target bytes, so the count "
                                   "across the clear is not defined" % scene.counter_clear.pass_id)
    return memory, counters
