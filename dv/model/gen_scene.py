#!/usr/bin/env python3
# =============================================================================
# gen_scene.py : scene stimulus and expected images for the testbench
# =============================================================================
import argparse
import json
import os
import shutil
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from tpz_model import image, program as program_mod, render, scene as scene_mod  # noqa: E402
from tpz_model.regs import *  # noqa: E402,F401,F403

HEAP_REGION = 0x10_0000_0000
TRAFFIC_HEAP = scene_mod.TRAFFIC_CLASSES["heap"]
TRAFFIC_BITMAP = scene_mod.TRAFFIC_CLASSES["bitmap"]
SURFACE_REGION = 0x20_0000_0000
PAGE = 4096
REG_IRQ_ENABLE = 0x014
REG_SUBMIT_STATUS = 0x01C
REG_CYCLES_LO = 0x100
REG_CYCLES_HI = 0x104
REG_TRIANGLES = 0x108
REG_QUADS = 0x110
CTX_STATE = 0x24
CTX_STATE_BOUND = 1 << 16
CTX_FINAL = 6
STATUS_HEAP_FAULTED = 1 << 4
STATUS_IDLE = 1 << 7
STATUS_HEAP_REFUSED = 1 << 8
IRQ_SUBMIT_REFUSED = 1 << 2
ERR_QUEUE_FULL = 4


def align(value, step=PAGE):
    return -(-value // step) * step


# -----------------------------------------------------------------------------
# Memory layout
# -----------------------------------------------------------------------------
def heap_pages(scene):
    """Heap pages for a heap that never runs low: every pass's lists and vertices at once."""
    total = 0
    for p in scene.passes:
        bins = [tri.tiles(p.clip, p.tile_w, p.tile_h) if not tri.culled_by_mode(p.cull)
                and tri.pixel_box(p.clip) is not None else None for tri in p.triangles]
        entries = sum(len(b[0]) for b in bins if b is not None)
        tiles = len({(int(x), int(y)) for b in bins if b is not None for x, y in zip(*b)})
        list_bytes = 2 * tiles * 64 + entries * 8 * 64 // 60
        total += -(-list_bytes // PAGE) + 2 + -(-len(p.triangles) // 128) + 1
    return 2 * total + 64


def pass_pages(p):
    """List and vertex pages one pass needs when it never fences."""
    chunks = 0
    for tile_entries in tile_lists(p).values():
        size = 0
        last_page = None
        for index in tile_entries:
            page = index // 128
            size += 2 if last_page == page else 8
            last_page = page
        chunks += -(-size // 60)
    return -(-chunks // 64) + -(-len(p.triangles) // 128)


def tile_lists(p):
    lists = {}
    for index, tri in enumerate(p.triangles):
        if tri.culled_by_mode(p.cull) or tri.pixel_box(p.clip) is None:
            continue
        tx, ty = tri.tiles(p.clip, p.tile_w, p.tile_h)
        for tile in (ty * p.tiles_x + tx).tolist():
            lists.setdefault(tile, []).append(index)
    return lists


def heap_need(scene):
    """Pages of the two adjacent passes that need the most, as both contexts can hold a pass."""
    pages = [pass_pages(p) for p in scene.passes]
    return max(a + b for a, b in zip(pages, pages[1:] + [0]))


def heap_min(scene, vertex_cap):
    return max(scene_mod.heap_min(p, vertex_cap) for p in scene.passes)


def heap_size(scene, spec, vertex_cap):
    """A page count, "unlimited", a fraction of the need ("1/8") or "min+k"."""
    if spec == "unlimited":
        return heap_pages(scene)
    if isinstance(spec, int):
        return spec
    text = str(spec).replace(" ", "")
    minimum = heap_min(scene, vertex_cap)
    if text.startswith("min+"):
        return minimum + int(text[4:])
    if "/" in text:
        numerator, denominator = (int(v) for v in text.split("/"))
        pages = -(-heap_need(scene) * numerator // denominator)
        if pages <= minimum:
            raise scene_mod.SceneError("heap of %s is %d pages, not above the minimum of %d"
                                       % (text, pages, minimum))
        return pages
    return int(text)


def layout(scene):
    heap = scene.heap
    vertex_cap = int(heap.get("vertex_cap", 4))
    pages = heap_size(scene, heap.get("pages", "unlimited"), vertex_cap)
    cfg = {
        "pages": pages,
        "low_mark": int(heap.get("low_mark", 4)),
        "resume_mark": int(heap.get("resume_mark", 8)),
        "vertex_cap": vertex_cap,
        "heap_base": HEAP_REGION,
    }
    # Packed regions start on the next 64-byte line, and each page log is
    # followed by a table or bitmap, so a log access past its four bytes per
    # page lands in another region
    packed = scene.heap.get("packed", False)
    step = 64 if packed else PAGE
    cursor = align(HEAP_REGION + pages * PAGE)
    cfg["stack_base"] = cursor
    cursor = align(cursor + 4 * pages, step)
    max_tiles = max(p.tiles_x * p.tiles_y for p in scene.passes)
    sizes = {"table": 32 * max_tiles, "bitmap": align(-(-max_tiles // 8), 64),
             "list_log": 4 * pages, "vertex_log": 4 * pages}
    order = ("table", "list_log", "bitmap", "vertex_log") if packed else \
        ("table", "bitmap", "list_log", "vertex_log")
    cfg["contexts"] = []
    for _ in range(2):
        ctx = {}
        for name in order:
            ctx[name] = cursor
            cursor = align(cursor + sizes[name], step)
        cfg["contexts"].append(ctx)
    # A second table for each pass that moves its context's table
    cfg["moved_tables"] = {}
    for p in scene.passes:
        if p.table_moved:
            cfg["moved_tables"][p.pass_id] = cursor
            cursor = align(cursor + sizes["table"], step)
    cfg["table_bytes"] = sizes["table"]
    cursor = SURFACE_REGION
    for surface in scene.surfaces.values():
        surface.base = cursor
        cursor = align(cursor + surface.size) + PAGE
    return cfg


# -----------------------------------------------------------------------------
# Software program
# -----------------------------------------------------------------------------
class Program:
    def __init__(self):
        self.lines = []

    def write(self, addr, data):
        self.lines.append("W %03x %08x" % (addr, data & 0xFFFFFFFF))

    def write64(self, addr_lo, addr_hi, value):
        self.write(addr_lo, value & 0xFFFFFFFF)
        self.write(addr_hi, value >> 32)

    def read(self, addr, expect=0, mask=0):
        self.lines.append("R %03x %08x %08x" % (addr, expect, mask))

    def poll(self, addr, value, mask):
        self.lines.append("POLL %03x %08x %08x" % (addr, value, mask))


def descriptor(program, p):
    program.write(DESC_FRAME, p.width | p.height << 16)
    program.write(DESC_MODE, p.samples_log2 | len(p.targets) << 4 | p.cull << 8
                  | int(p.front_ccw) << 10 | int(p.scissor_en) << 11)
    sx0, sy0, sx1, sy1 = p.scissor
    program.write(DESC_SCISSOR_X, sx0 | sx1 << 16)
    program.write(DESC_SCISSOR_Y, sy0 | sy1 << 16)
    positions = [(y << 4) | x for x, y in p.sample_pos] + [0] * (8 - p.samples)
    program.write(DESC_SAMPLE_POS_LO, sum(v << (8 * i) for i, v in enumerate(positions[:4])))
    program.write(DESC_SAMPLE_POS_HI, sum(v << (8 * i) for i, v in enumerate(positions[4:])))
    for i, value in enumerate(p.blend_const):
        program.write(DESC_BLEND_CONST + 4 * i, value)

    ds = p.ds
    if ds:
        program.write64(DESC_DS_BASE_LO, DESC_DS_BASE_HI, ds.surface.base)
        program.write(DESC_DS_PITCH, ds.surface.pitch)
        program.write(DESC_DS_FORMAT, ds.format_word())
        program.write(DESC_DS_CLEAR, ds.clear_depth)
        program.write(DESC_DS_CONTROL, ds.control_word())
        program.write(DESC_STENCIL_FRONT, ds.front.ops_word())
        program.write(DESC_STENCIL_FRONT_MASK, ds.front.mask_word())
        program.write(DESC_STENCIL_BACK, ds.back.ops_word())
        program.write(DESC_STENCIL_BACK_MASK, ds.back.mask_word())
    else:
        program.write(DESC_DS_FORMAT, 0)
        program.write(DESC_DS_CONTROL, 0)

    for i, t in enumerate(p.targets):
        base = DESC_RT_BASE + i * DESC_RT_STRIDE
        program.write64(base + RT_BASE_LO, base + RT_BASE_HI, t.surface.base)
        program.write(base + RT_PITCH, t.surface.pitch)
        program.write(base + RT_FORMAT, t.format_word())
        program.write(base + RT_BLEND, t.blend_word())
        program.write64(base + RT_CLEAR_LO, base + RT_CLEAR_HI, t.clear)
        resolve = t.resolve
        program.write64(base + RT_RESOLVE_LO, base + RT_RESOLVE_HI, resolve.base if resolve else 0)
        program.write(base + RT_RESOLVE_PITCH, resolve.pitch if resolve else 0)


def heap_setup(program, cfg, wait_ready=True, pages=None):
    program.read(REG_ID, TPZ_ID_VALUE, 0xFFFFFFFF)

    program.write64(REG_HEAP_BASE_LO, REG_HEAP_BASE_HI, cfg["heap_base"])
    program.write(REG_HEAP_PAGES, cfg["pages"] if pages is None else pages)
    program.write64(REG_STACK_BASE_LO, REG_STACK_BASE_HI, cfg["stack_base"])
    program.write(REG_LOW_MARK, cfg["low_mark"])
    program.write(REG_RESUME_MARK, cfg["resume_mark"])
    program.write(REG_VERTEX_CAP, cfg["vertex_cap"])
    for c, ctx in enumerate(cfg["contexts"]):
        base = REG_CTX_BASE + c * REG_CTX_STRIDE
        program.write64(base + CTX_TABLE_LO, base + CTX_TABLE_HI, ctx["table"])
        program.write64(base + CTX_BITMAP_LO, base + CTX_BITMAP_HI, ctx["bitmap"])
        program.write64(base + CTX_LIST_LOG_LO, base + CTX_LIST_LOG_HI, ctx["list_log"])
        program.write64(base + CTX_VERTEX_LOG_LO, base + CTX_VERTEX_LOG_HI, ctx["vertex_log"])
    program.write(REG_CTRL, 1)
    if wait_ready:
        program.poll(REG_STATUS, STATUS_HEAP_READY, STATUS_HEAP_READY)


def submit(program, scene, cfg, p):
    error = scene.abort
    next_bound = scene.error is not None and scene.error.next_bound
    waits = () if error is None else (error.pass_id,) if next_bound else (error.pass_id, error.last + 1)
    alone = p.epoch is not None or p.table_moved or p.check_epoch or p.table_clear or p.pass_id in waits
    if alone:
        # Every earlier pass finished, so the count cannot step past the polled value
        program.poll(REG_DONE_PASS, p.pass_id << 16, 0xFFFF0000)
    elif p.pass_id >= QUEUE_DEPTH:
        # Keep the queue from overflowing: wait for the pass four places back
        program.poll(REG_DONE_PASS, (p.pass_id - QUEUE_DEPTH + 1) << 16, 0xFFFF0000)
    if p.submit_idle:
        program.lines.append("IDLE %d" % p.submit_idle)
    ctx_base = REG_CTX_BASE + (p.pass_id % 2) * REG_CTX_STRIDE
    if p.epoch is not None:
        program.write(ctx_base + CTX_EPOCH, p.epoch)
    if p.table_moved:
        cfg["contexts"][p.pass_id % 2]["table"] = cfg["moved_tables"][p.pass_id]
        program.write64(ctx_base + CTX_TABLE_LO, ctx_base + CTX_TABLE_HI, cfg["moved_tables"][p.pass_id])
    if error is not None and p.pass_id == error.last + 1 and not next_bound:
        aborted_report(program, scene, cfg)
    descriptor(program, p)
    if p.table_clear:
        # Only a table clear writes the table in the BITMAP class (passes section 5.8)
        program.lines.append("COUNT %d %x %x" % (TRAFFIC_BITMAP, cfg["contexts"][p.pass_id % 2]["table"],
                                                 cfg["table_bytes"]))
    program.write(REG_SUBMIT, 1)
    if p.table_clear or p.check_epoch:
        program.poll(REG_DONE_PASS, (p.pass_id + 1) << 16, 0xFFFF0000)
    if p.table_clear:
        program.lines.append("COUNTED %s" % ("0 0" if p.table_clear == "none" else "1 1000000"))
    if p.check_epoch:
        # Compared by check_scene.py, from the fences of the pass
        program.read(ctx_base + CTX_EPOCH)
        cfg["epoch_reads"].append([p.pass_id, p.pass_id % 2])


def aborted_report(program, scene, cfg, next_bound=False):
    """Check the aborted pass's report, then clear the error and the counters.

    With the next pass already bound, the heap is in use and the counters
    already count that pass, so the free count is read only at the end and
    the counters are not cleared. The aborted pass moves no render-target
    byte then, because it is aborted before its render.
    """
    error = scene.abort
    done = error.last + 1
    program.read(REG_DONE_PASS, done << 16 | 1 << 8 | error.last, 0xFFFF01FF)
    if scene.too_small:
        # Reported in the HEAP class for the aborted pass and its context (passes
        # section 5.7). No burst failed, so the response and ERR_ADDR are not compared.
        info = 1 | ERR_HEAP_TOO_SMALL << 1 | TRAFFIC_HEAP << 4 | error.pass_id << 16 | (error.pass_id % 2) << 24
        mask = 0x01FF007F
    else:
        info = (1 | ERR_BUS << 1 | error.traffic_class << 4 | error.resp << 7
                | error.pass_id << 16 | (error.pass_id % 2) << 24)
        # The owner of a heap transfer and the failed address are known only after the run, so
        # check_scene.py compares them with the burst that the memory model failed
        mask = 0x000001FF if error.traffic_class == TRAFFIC_HEAP else 0x01FF01FF
    program.read(REG_ERR_INFO, info, mask)
    program.read(REG_ERR_ADDR_LO)
    program.read(REG_ERR_ADDR_HI)
    if not next_bound:
        program.read(REG_HEAP_FREE, cfg["pages"], 0x001FFFFF)
    program.read(REG_STATUS, STATUS_HEAP_READY, STATUS_HEAP_READY | STATUS_HEAP_FAULTED)

    # Error interrupt, then the report is released
    program.read(REG_IRQ_STATUS, IRQ_ERROR, IRQ_ERROR)
    program.write(REG_IRQ_ENABLE, IRQ_ERROR)
    program.lines.append("WAIT_IRQ")
    program.write(REG_IRQ_STATUS, IRQ_ERROR)
    program.write(REG_IRQ_ENABLE, 0)
    program.read(REG_IRQ_STATUS, 0, IRQ_ERROR)
    program.read(REG_ERR_INFO, 0, 1)
    if not next_bound:
        program.write(REG_CTRL, CTRL_CLEAR_COUNTERS)


def queue_race(program, scene):
    """Six passes at once, so two are bound and four fill the queue, then the
    seventh is submitted next to the clock that the third is bound.

    A submission while the queue still holds four passes is refused with code
    4 and IRQ_STATUS[2] (interface section 2.7), and is then submitted again.
    One made once the third pass has left the queue takes identity 6. Either
    way the seventh pass runs exactly once.
    """
    for p in scene.passes[:6]:
        descriptor(program, p)
        program.write(REG_SUBMIT, 1)
    if scene.queue_race_after:
        # Staged first, so the submission follows the response by the idle clocks alone
        descriptor(program, scene.passes[6])
        program.lines.append("WAIT_RESP %d %d" % scene.queue_race_after)
        program.lines.append("IDLE %d" % scene.queue_race)
    else:
        program.lines.append("IDLE %d" % scene.queue_race)
        descriptor(program, scene.passes[6])
    program.write(REG_SUBMIT, 1)
    if scene.queue_race_refused:
        program.read(REG_SUBMIT_STATUS, 6 << 16 | ERR_QUEUE_FULL << 9 | 1 << 8 | 5, 0x00FF0FFF)
        program.read(REG_IRQ_STATUS, IRQ_SUBMIT_REFUSED, IRQ_SUBMIT_REFUSED)
        program.write(REG_IRQ_STATUS, IRQ_SUBMIT_REFUSED)
        program.poll(REG_STATUS, 3, 0x7)
        program.write(REG_SUBMIT, 1)
    program.read(REG_SUBMIT_STATUS, 7 << 16 | 6, 0x00FF01FF)
    program.read(REG_IRQ_STATUS, 0, IRQ_SUBMIT_REFUSED)


# Register values that interface section 2.2 implies after a reset: no pass
# queued, bound or finished, the heap not ready, every counter, the fence log
# and the error report empty, identities from zero, both contexts IDLE
def reset_state(program):
    program.read(REG_STATUS, STATUS_IDLE, 0xFF)
    program.read(REG_IRQ_STATUS, 0, 0xF)
    program.read(REG_SUBMIT_STATUS, 0, 0x00FF0100)
    program.read(REG_ERR_INFO, 0, 1)
    program.read(REG_DONE_PASS, 0, 0xFFFF0000)
    program.read(REG_CYCLES_LO, 0, 0xFFFFF000)
    program.read(REG_CYCLES_HI, 0, 0xFFFFFFFF)
    for addr in (REG_TRIANGLES, REG_TILES, REG_QUADS, REG_RT_RD_LO, REG_RT_RD_HI, REG_RT_WR_LO,
                 REG_RT_WR_HI, REG_FLUSHES):
        program.read(addr, 0, 0xFFFFFFFF)
    program.read(REG_FENCE_COUNT, 0, 0x1F)
    for c in range(2):
        program.read(REG_CTX_BASE + c * REG_CTX_STRIDE + CTX_STATE, 0, CTX_STATE_BOUND | 0xF)


# Every register of the register map resets to zero (interface section 2.2):
# the heap and context registers, the interrupt enables, the error report and
# the descriptor staging registers of every target of the build
RESET_ZERO = (0x014, 0x01C, 0x020, 0x024, 0x028, 0x02C, 0x040, 0x044, 0x048, 0x04C, 0x050, 0x054,
              0x058, 0x05C, 0x060, 0x064, 0x068)
CTX_REGS = (0x00, 0x04, 0x08, 0x0C, 0x10, 0x14, 0x18, 0x1C, 0x20, 0x24)
DESC_REGS = (0x400, 0x404, 0x408, 0x40C, 0x410, 0x414, 0x418, 0x41C, 0x420, 0x424, 0x440, 0x444,
             0x448, 0x44C, 0x450, 0x454, 0x458, 0x45C, 0x460, 0x464)
TARGET_REGS = (0x00, 0x04, 0x08, 0x0C, 0x10, 0x14, 0x18, 0x1C, 0x20, 0x24)


def reset_zero(program, build):
    for addr in RESET_ZERO:
        program.read(addr, 0, 0xFFFFFFFF)
    for c in range(2):
        for offset in CTX_REGS:
            program.read(REG_CTX_BASE + c * REG_CTX_STRIDE + offset, 0, 0xFFFFFFFF)
    for addr in DESC_REGS:
        program.read(addr, 0, 0xFFFFFFFF)
    for target in range(scene_mod.BUILDS[build]["max_targets"]):
        for offset in TARGET_REGS:
            program.read(DESC_RT_BASE + target * DESC_RT_STRIDE + offset, 0, 0xFFFFFFFF)


def apb_program(scene, cfg):
    program = Program()
    reset = scene.reset
    if reset:
        heap_setup(program, cfg, wait_ready=reset.wait != "init")
        for index in reset.submitted:
            submit(program, scene, cfg, scene.passes[index])
        if reset.wait == "done":
            program.poll(REG_DONE_PASS, (reset.after_pass + 1) << 16, 0xFFFF0000)
        if reset.wait == "flush":
            program.poll(REG_FLUSHES, 1, 0xFFFFFFFF)
        if reset.final_of is not None:
            final = int(reset.final_of)
            program.poll(REG_CTX_BASE + (final % 2) * REG_CTX_STRIDE + CTX_STATE, CTX_FINAL, 0xF)
        if reset.idle:
            program.lines.append("IDLE %d" % reset.idle)
        program.lines.append("%s %d" % ("RESET_ACCESS" if reset.in_access else "RESET", reset.cycles))
        if reset.check_state:
            reset_state(program)
        if reset.check_state == "zero":
            reset_zero(program, scene.build)

    # An initialization above 2^20 pages starts nothing and is reported in
    # STATUS[8] until an initialization starts (interface section 2.7)
    if scene.heap_refused:
        heap_setup(program, cfg, wait_ready=False, pages=int(scene.heap_refused))
        program.lines.append("IDLE 64")
        program.read(REG_STATUS, STATUS_HEAP_REFUSED, STATUS_HEAP_REFUSED | STATUS_HEAP_READY | STATUS_HEAP_FAULTED)
        program.read(REG_HEAP_FREE, 0, 0x001FFFFF)

    # A ready, idle heap whose HEAP_PAGES is rewritten and initialized again
    # (interface sections 2.7 and 2.10), polled until every page is free
    if scene.heap_reinit:
        heap_setup(program, cfg, pages=int(scene.heap_reinit))
        program.poll(REG_STATUS, STATUS_IDLE | STATUS_HEAP_READY, 0x1FF)
        program.read(REG_HEAP_FREE, int(scene.heap_reinit), 0x001FFFFF)
        program.write(REG_HEAP_PAGES, cfg["pages"])
        program.write(REG_CTRL, 1)
        program.poll(REG_HEAP_FREE, cfg["pages"], 0x001FFFFF)
        program.read(REG_STATUS, STATUS_IDLE | STATUS_HEAP_READY, 0x1FF)
    else:
        heap_setup(program, cfg)
    if scene.heap_refused:
        program.read(REG_STATUS, STATUS_HEAP_READY, STATUS_HEAP_REFUSED | STATUS_HEAP_READY)
    if scene.queue_race is not None:
        queue_race(program, scene)
    else:
        for p in scene.passes:
            submit(program, scene, cfg, p)

    # Report of a pass aborted while the next one was bound
    if scene.error and scene.error.next_bound:
        program.poll(REG_DONE_PASS, (scene.error.last + 1) << 16, 0xFFFF0000)
        aborted_report(program, scene, cfg, next_bound=True)

    # Counter clear timed from the last submission into the render of one pass
    if scene.counter_clear:
        program.lines.append("IDLE %d" % scene.counter_clear.idle)
        program.write(REG_CTRL, CTRL_CLEAR_COUNTERS)

    # Empty the fence log while the passes run, as it holds only 16 entries
    for _ in range(scene.drain_times):
        program.lines.append("IDLE %d" % scene.drain_every)
        program.read(REG_FENCE_COUNT)
        for _ in range(16):
            program.read(REG_FENCE_LOG)

    count = len(scene.passes)
    program.poll(REG_DONE_PASS, count << 16, 0xFFFF0000)
    program.read(REG_DONE_PASS, (count << 16) | ((count - 1) & 0xFF), 0xFFFF01FF)
    program.read(REG_HEAP_FREE, cfg["pages"], 0x001FFFFF)
    for addr in (REG_ERR_INFO, REG_RT_RD_LO, REG_RT_RD_HI, REG_RT_WR_LO, REG_RT_WR_HI,
                 REG_FLUSHES, REG_TILES, REG_FENCE_COUNT):
        program.read(addr)
    for _ in range(scene.fence_log_reads):
        program.read(REG_FENCE_LOG)
    if scene.depth_rejects:
        program.read(REG_DEPTH_REJECTS)
    if scene.abort or scene.no_error:
        program.read(REG_ERR_INFO, 0, 1)
    program.lines.append("END")
    return program.lines


# -----------------------------------------------------------------------------
# Files
# -----------------------------------------------------------------------------
def pass_geometry(p):
    """The lines of one pass: its head, one line per triangle, and its marker."""
    g = p.geometry
    head = ["PASS %d" % p.pass_id]
    if g.records_per_page != 128:
        head.append("RECORDS %d" % g.records_per_page)
    if g.pages_ahead is not None:
        head.append("PAGES %s" % ("HELD" if g.pages_ahead == "held" else g.pages_ahead))
    body = []
    for tri in p.triangles:
        fields = ["T", "%06x" % tri.seq]
        for x, y, z in zip(tri.x, tri.y, tri.z):
            fields += ["%06x" % (x & 0xFFFFFF), "%06x" % (y & 0xFFFFFF), "%08x" % z]
        body.append(" ".join(fields))
    if g.pages_after is not None:
        body.insert(g.pages_after[0], "PAGES %d" % g.pages_after[1])
    marker = "EOP" if g.hold_marker is None else "EOP HELD %d" % int(g.hold_marker)
    return head, body, marker


def geometry(scene):
    lines = []
    passes = scene.passes
    index = 0
    while index < len(passes):
        head, body, marker = pass_geometry(passes[index])
        later = passes[index + 1] if index + 1 < len(passes) else None
        if later is not None and later.geometry.start_after is not None:
            # The later pass runs ahead inside this one, whose own lines go on after GO
            cut = int(later.geometry.start_after)
            later_head, later_body, later_marker = pass_geometry(later)
            lines += head + body[:cut] + later_head + later_body + [later_marker]
            lines += ["GO %d" % passes[index].pass_id] + body[cut:] + [marker]
            index += 2
        else:
            lines += head + body + [marker]
            index += 1
    return lines


def surface_words(data):
    return data.reshape(-1, 4).view("<u4")[:, 0]


def write_lines(path, lines):
    with open(path, "w") as handle:
        handle.write("".join(line + "\n" for line in lines))


def generate(scene_path, build, out):
    scene = scene_mod.load(scene_path, build)
    cfg = layout(scene)
    scene.settle_heap(cfg["pages"], cfg["vertex_cap"])
    memory, counters = program_mod.run(scene)
    os.makedirs(out, exist_ok=True)
    cfg["epoch_reads"] = []

    write_lines(os.path.join(out, "apb.txt"), apb_program(scene, cfg))
    write_lines(os.path.join(out, "geom.txt"), geometry(scene))

    init_lines, dump_lines, expect_lines = [], [], []
    initial = render.Memory(scene)
    for name, surface in scene.surfaces.items():
        if not surface.dump:
            continue
        if surface.init is not None:
            words = surface_words(initial.data[name])
            init_lines += ["%010x %08x" % (surface.base + 4 * i, w) for i, w in enumerate(words.tolist())]
        dump_lines.append("D %010x %x" % (surface.base, surface.size))
        expect_lines += [image.format_run(*run) for run in image.surface_runs(memory, surface)]
    write_lines(os.path.join(out, "mem_init.txt"), init_lines)
    write_lines(os.path.join(out, "dump.txt"), dump_lines)
    write_lines(os.path.join(out, "expect.txt"), expect_lines)

    plusargs = dict(scene.plusargs)
    plusargs.setdefault("SHADE_ALPHA", int(scene.shade_alpha))
    plusargs.setdefault("SHADE_DISCARD", int(scene.shade_discard))
    if scene.error:
        error = scene.error
        nth = error.nth
        if error.after_heap_init:
            # Initialization writes the whole free stack in 64-byte bursts
            nth += -(-cfg["pages"] * 4 // 64)
        plusargs.update({"ERR_CLASS": error.traffic_class, "ERR_NTH": nth, "ERR_RESP": error.resp})
        if error.beat is not None:
            plusargs["ERR_BEAT"] = error.beat
    if scene.aim:
        aim = scene.aim
        plusargs.update({"HOLD_CLASS": aim.traffic_class, "HOLD_NTH": aim.nth, "AIM_BEAT": aim.beat,
                         "AIM_DELAY": aim.delay})
        if aim.quads:
            plusargs["HOLD_QUADS"] = aim.quads
    write_lines(os.path.join(out, "plusargs.txt"), ["+%s=%s" % (k, v) for k, v in plusargs.items()])

    shutil.copyfile(scene_path, os.path.join(out, "scene.json"))
    meta = {
        "scene": scene.name,
        "build": build,
        "heap": {k: cfg[k] for k in ("pages", "low_mark", "resume_mark", "vertex_cap", "heap_base", "stack_base")},
        "contexts": cfg["contexts"],
        "epoch_reads": cfg["epoch_reads"],
        "surfaces": {name: {"base": s.base, "pitch": s.pitch, "size": s.size} for name, s in scene.surfaces.items()
                     if s.dump},
        "tiles": [[p.tile_w, p.tile_h] for p in scene.passes],
        "unfenced_bytes": {"read": counters.read_bytes, "write": counters.write_bytes},
    }
    with open(os.path.join(out, "meta.json"), "w") as handle:
        json.dump(meta, handle, indent=1)
    return scene, counters


def main():
    parser = argparse.ArgumentParser(description="Write the stimulus and expected images of a scene.")
    parser.add_argument("scene")
    parser.add_argument("--build", choices=("base", "wide"), default="base")
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    try:
        scene, counters = generate(args.scene, args.build, args.out)
    except scene_mod.SceneError as error:
        print("%s: %s" % (args.scene, error), file=sys.stderr)
        return 2
    print("%s: %d passes, %d triangles, %d bytes read and %d written without a fence"
          % (scene.name, len(scene.passes), sum(len(p.triangles) for p in scene.passes),
             counters.read_bytes, counters.write_bytes))
    return 0


if __name__ == "__main__":
    sys.exit(main())
