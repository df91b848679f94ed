# =============================================================================
# program.py : whole software program, with resets and aborts
# =============================================================================
from . import render
from .scene import STORE_RESOLVE


def forget_pass(memory, render_pass):
    """Mark every in-frame byte that an unfinished pass may have written as undefined."""
    p = render_pass
    surfaces = [(att.surface, p.samples) for att in p.attachments()]
    surfaces += [(t.resolve, 1) for t in p.targets if t.store == STORE_RESOLVE]
    for surface, samples in surfaces:
        memory.defined[surface.name][:p.height, :p.width * samples * surface.bpp] = False


def run(scene, fences_by_pass=None, conservative=True):
    """Render the scene as its software program runs it. Returns (memory, counters).

    The counters hold only the bytes that the block's counters hold at the end:
    those after the reset, or after the counter clear that follows an aborted
    pass. The fence points apply to the same passes.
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
        counted = render_pass.pass_id >= first
        fences = fences_by_pass.get(render_pass.pass_id, []) if counted else []
        render.PassRenderer(scene, render_pass, memory, counters if counted else discarded).run(
            fences, conservative)
    return memory, counters
