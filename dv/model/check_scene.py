#!/usr/bin/env python3
# =============================================================================
# check_scene.py : compare a testbench run with the reference model
# =============================================================================
import argparse
import json
import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from tpz_model import image, program, scene as scene_mod  # noqa: E402
from tpz_model.regs import (CTX_EPOCH, ERR_BUS, ERR_HEAP_TOO_SMALL, REG_CTX_BASE, REG_CTX_STRIDE,  # noqa: E402
                            REG_DEPTH_REJECTS, REG_DONE_PASS,
                            REG_ERR_ADDR_HI, REG_ERR_ADDR_LO, REG_ERR_INFO, REG_FENCE_COUNT, REG_FENCE_LOG,
                            REG_FLUSHES, REG_HEAP_FREE, REG_RT_RD_HI, REG_RT_RD_LO, REG_RT_WR_HI, REG_RT_WR_LO,
                            REG_TILES)

MAX_REPORTED = 8


class Report:
    def __init__(self, name):
        self.name = name
        self.passed = 0
        self.failed = 0

    def check(self, ok, what, detail=""):
        if ok:
            self.passed += 1
        else:
            self.failed += 1
            print("FAIL %s%s" % (what, (": " + detail) if detail else ""))
        return ok


def read_pairs(path):
    """Lines of 'addr value' in hex. Raises ValueError on a line that does not parse."""
    pairs = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            fields = line.split()
            if not fields:
                continue
            if len(fields) != 2:
                raise ValueError("%s line %d: '%s'" % (os.path.basename(path), number, line.strip()))
            pairs.append((int(fields[0], 16), int(fields[1], 16)))
    return pairs


def check_status(report, directory):
    path = os.path.join(directory, "tb_status.txt")
    if not os.path.exists(path):
        return report.check(False, "testbench status", "tb_status.txt missing")
    with open(path) as handle:
        text = handle.read().strip()
    return report.check(text.split()[:1] == ["PASS"], "testbench status", text.splitlines()[0] if text else "empty")


def read_expected(directory):
    """Expected words as runs, ``addr word mask`` with an optional count."""
    return image.RunImage(image.read_runs(os.path.join(directory, "expect.txt"), 3))


def word_at(runs, addr):
    return next(values for _, _, values in runs.pieces(addr, addr + 4))


def check_memory(report, directory, meta, expected):
    out_path = os.path.join(directory, "mem_out.txt")
    if not os.path.exists(out_path):
        report.check(False, "memory image", "mem_out.txt missing")
        return
    try:
        seen = image.RunImage(image.read_runs(out_path, 2))
    except ValueError as error:
        report.check(False, "memory image", "mem_out.txt: %s" % error)
        return
    for name, surface in meta["surfaces"].items():
        base, size, pitch = surface["base"], surface["size"], surface["pitch"]
        missing = seen.covers(base, base + size)
        if missing is not None:
            report.check(False, "surface %s" % name, "dumped words missing, first %010x" % missing)
            continue
        bad = image.differences(expected, seen, base, base + size)
        for addr in bad[:MAX_REPORTED]:
            offset = addr - base
            word, mask = word_at(expected, addr)
            print("  %s row %d byte %d: %08x expected %08x mask %08x"
                  % (name, offset // pitch, offset % pitch, word_at(seen, addr)[0], word, mask))
        report.check(not bad, "surface %s" % name, "%d words differ" % len(bad) if bad else "")


def parse_log(directory):
    """Last read of each register, and the fence entries by pass."""
    pairs = read_pairs(os.path.join(directory, "apb_log.txt"))
    last = {}
    for addr, data in pairs:
        last[addr] = data
    counts = [i for i, (addr, _) in enumerate(pairs) if addr == REG_FENCE_COUNT]
    if not counts:
        raise ValueError("no read of the fence count")
    fences = {}
    for start, end in zip(counts, counts[1:] + [len(pairs)]):
        count = pairs[start][1] & 0x1F
        entries = [data for addr, data in pairs[start + 1:end] if addr == REG_FENCE_LOG]
        if count > len(entries):
            raise ValueError("%d fence entries but only %d reads of the log" % (count, len(entries)))
        # A fence logged after the count was read is taken too. An empty log reads zero, which
        # is also pass 0 fenced at 0, so such an entry is lost and the completeness check fails.
        for data in entries[:count] + [d for d in entries[count:] if d]:
            fences.setdefault(data >> 24, []).append(data & 0xFFFFFF)
    return last, fences


def check_fence_cover(report, scene, fences):
    """The fence cases that the scene was written to reach."""
    hits = {"any": bool(fences), "first": False, "last": False, "after_last": False, "multi_tile": False,
            "both_contexts": len({p % 2 for p in fences}) == 2,
            "repeat": any(len(points) > 1 for points in fences.values())}
    for pass_id, points in fences.items():
        p = scene.passes[pass_id]
        by_seq = {tri.seq: tri for tri in p.triangles}
        own = {"any": True, "repeat": len(points) > 1}
        for point in points:
            own["first"] = own.get("first", False) or bool(p.triangles) and point == p.triangles[0].seq
            own["last"] = own.get("last", False) or bool(p.triangles) and point == p.triangles[-1].seq
            # Every triangle committed, so only the marker can be left to replay
            own["after_last"] = own.get("after_last", False) or bool(p.triangles) and point > p.triangles[-1].seq
            tri = by_seq.get(point)
            if tri is not None and not tri.culled_by_mode(p.cull) and tri.pixel_box(p.clip) is not None:
                own["multi_tile"] = own.get("multi_tile", False) or len(tri.tiles(p.clip, p.tile_w, p.tile_h)[0]) > 1
        for name, hit in own.items():
            hits["%s@%d" % (name, pass_id)] = hit
            if name not in ("any", "repeat"):
                hits[name] |= hit
    for name in scene.fence_cover:
        hits.setdefault(name, False)
        report.check(hits[name], "fence cover %s" % name, "not reached" if not hits[name] else "")


def stores_something(p):
    if any(t.store in (scene_mod.STORE_STORE, scene_mod.STORE_RESOLVE) for t in p.targets):
        return True
    ds = p.ds
    return bool(ds) and (ds.has_depth and ds.depth_store == scene_mod.STORE_STORE
                         or ds.has_stencil and ds.stencil_store == scene_mod.STORE_STORE)


def check_tiles(report, scene, fences, last):
    """Tiles stored, which shows the tile shape of each pass.

    A final render stores every tile of the frame. The count is compared only
    when no pass fenced, none was aborted or reset, and every pass stores an
    attachment, as the counter's rule for a pass that stores nothing is open.
    """
    if REG_TILES not in last or fences or scene.abort or scene.reset:
        return
    if not all(stores_something(p) for p in scene.passes):
        return
    expected = sum(p.tiles_x * p.tiles_y for p in scene.passes)
    shapes = ", ".join("%dx%d" % (p.tile_w, p.tile_h) for p in scene.passes)
    report.check(last[REG_TILES] == expected, "tiles stored",
                 "design %d, model %d (tiles %s)" % (last[REG_TILES], expected, shapes))


def check_rejects(report, scene, last, counters):
    """Quads rejected on the per-tile depth bounds, exactly as the model counts them."""
    if not report.check(REG_DEPTH_REJECTS in last, "register log", "no read of DEPTH_REJECTS"):
        return
    seen = last[REG_DEPTH_REJECTS]
    print("depth bounds: design rejected %d quads, model %d" % (seen, counters.depth_rejects))
    clear = scene.counter_clear
    if clear and clear.before_last:
        # Between one and all of the cleared pass's rejections count after the clear
        report.check(counters.depth_rejects < seen <= counters.depth_rejects + counters.cleared_rejects,
                     "quads rejected on the depth bounds after a clear before the last rejection",
                     "design %d, model %d later and %d in the cleared pass"
                     % (seen, counters.depth_rejects, counters.cleared_rejects))
    else:
        report.check(seen == counters.depth_rejects, "quads rejected on the depth bounds",
                     "design %d, model %d" % (seen, counters.depth_rejects))
    if scene.depth_rejects == "nonzero":
        report.check(counters.depth_rejects > 0, "scene rejects quads", "the model rejects none")
    if scene.counter_clear:
        # The clear is timed to the last rejection of its pass, so only the
        # later passes count, and the cleared pass must have rejected quads
        print("depth bounds: %d quads rejected before the counter clear in pass %d"
              % (counters.cleared_rejects, scene.counter_clear.pass_id))
        report.check(counters.cleared_rejects > 0, "rejections before the counter clear",
                     "the model rejects none in pass %d" % scene.counter_clear.pass_id)


def check_flushes(report, scene, flushes, logged, modelled):
    """FLUSHES against the logged fences and the model's partial renders that start a tile.

    Fences past the log's depth are dropped, and the byte count needs all of
    them. A fence is logged before its partial render starts, so the count
    exceeds the log only when fences were dropped. A partial render with no
    tile below N is not counted. The model renders no pass that an error or
    the heap-too-small abort ends, so with such a pass the model's count is
    only a lower bound.
    """
    if scene.error or scene.too_small:
        complete = modelled <= flushes <= logged
    else:
        complete = modelled == flushes <= logged
    if not complete or flushes != logged or scene.fence_cover:
        report.check(complete, "fence log complete",
                     "%d partial renders started, %d in the model, %d fences logged"
                     % (flushes, modelled, logged))


def check_traffic(report, directory, scene, expected):
    try:
        last, fences = parse_log(directory)
    except (OSError, ValueError) as error:
        report.check(False, "register log", str(error))
        return
    for needed in (REG_RT_RD_LO, REG_RT_RD_HI, REG_RT_WR_LO, REG_RT_WR_HI):
        if needed not in last:
            report.check(False, "register log", "no read of %03x" % needed)
            return
    unknown = [p for p in fences if not scene.first_counted() <= p < len(scene.passes)]
    if not report.check(not unknown, "fence log", "fence for unknown pass %s" % unknown if unknown else ""):
        return
    logged = sum(len(points) for points in fences.values())
    check_fence_cover(report, scene, fences)
    memory, counters = program.run(scene, fences)
    flushes = last.get(REG_FLUSHES)
    if flushes is not None:
        check_flushes(report, scene, flushes, logged, counters.flushes)
    read_bytes = last[REG_RT_RD_HI] << 32 | last[REG_RT_RD_LO]
    write_bytes = last[REG_RT_WR_HI] << 32 | last[REG_RT_WR_LO]
    summary = ", ".join("pass %d at %s" % (p, fences[p]) for p in sorted(fences)) or "no fence"
    print("fences: %s" % summary)
    report.check(read_bytes == counters.read_bytes, "render-target bytes read",
                 "design %d, model %d" % (read_bytes, counters.read_bytes))
    report.check(write_bytes == counters.write_bytes, "render-target bytes written",
                 "design %d, model %d" % (write_bytes, counters.write_bytes))
    # Equal counts of zero would pass whatever the design moved, so a scene
    # whose model moves no byte must declare it
    moved = counters.read_bytes + counters.write_bytes
    if scene.no_rt_traffic:
        report.check(moved == 0, "no render-target traffic",
                     "scene declares none, model moves %d bytes" % moved)
    else:
        report.check(moved > 0, "render-target byte count compared",
                     "model moves no byte, and the scene does not declare no_rt_traffic")
    check_tiles(report, scene, fences, last)
    if scene.depth_rejects:
        check_rejects(report, scene, last, counters)
    if fences:
        # The expected image was made without fences, so the two must agree
        differ = []
        for name, surface in scene.surfaces.items():
            if not surface.dump:
                continue
            fenced = ((addr, count, (word, mask)) for addr, count, word, mask in image.surface_runs(memory, surface))
            pieces = expected.pieces(surface.base, surface.base + surface.size)
            if any((word ^ values[0]) & mask & values[1]
                   for _, _, (word, mask), values in image.overlaps(fenced, pieces)):
                differ.append(name)
        report.check(not differ, "model image independent of fences", ", ".join(differ))
    return fences


# -----------------------------------------------------------------------------
# Epochs
# -----------------------------------------------------------------------------
EPOCH_MAX = 0xFFFFFFFF


def expected_epochs(scene, fences):
    """EPOCH of each pass's context once it is done, by the rules of passes section 5.8.

    The epoch advances when the pass enters BIN and when the frees of each
    flush complete, and an advance due at 0xFFFFFFFF makes it one.
    """
    epoch = [0, 0]
    after = {}
    for p in scene.passes:
        ctx = p.pass_id % 2
        if p.epoch is not None:
            epoch[ctx] = p.epoch
        for _ in range(1 + len(fences.get(p.pass_id, []))):
            epoch[ctx] = 1 if epoch[ctx] == EPOCH_MAX else epoch[ctx] + 1
        after[p.pass_id] = epoch[ctx]
    return after


def check_epochs(report, directory, scene, meta, fences):
    reads = meta.get("epoch_reads", [])
    if not reads:
        return
    pairs = read_pairs(os.path.join(directory, "apb_log.txt"))
    addresses = {REG_CTX_BASE + ctx * REG_CTX_STRIDE + CTX_EPOCH: ctx for ctx in (0, 1)}
    seen = [(addresses[addr], data) for addr, data in pairs if addr in addresses]
    if not report.check(len(seen) == len(reads), "EPOCH reads", "%d logged, %d in the program"
                        % (len(seen), len(reads))):
        return
    expected = expected_epochs(scene, fences)
    for (pass_id, ctx), (seen_ctx, data) in zip(reads, seen):
        report.check(seen_ctx == ctx and data == expected[pass_id], "EPOCH of context %d after pass %d" % (ctx, pass_id),
                     "read %08x, expected %08x with fences at %s" % (data, expected[pass_id],
                                                                      fences.get(pass_id, [])))


# -----------------------------------------------------------------------------
# Error capture and rebuild
# -----------------------------------------------------------------------------
TRAFFIC_HEAP = scene_mod.TRAFFIC_CLASSES["heap"]


def read_records(path):
    """Lines of a testbench log as lists of words, or None when the file is missing."""
    if not os.path.exists(path):
        return None
    with open(path) as handle:
        return [line.split() for line in handle if line.split()]


def read_injection(report, directory):
    """The burst that the memory model failed, its response cycle and later heap writes."""
    records = read_records(os.path.join(directory, "axi_error.txt"))
    if records is None:
        report.check(False, "error injection", "axi_error.txt missing, no burst got the error")
        return None
    injection = {"response": None, "writes": []}
    try:
        for words in records:
            if words[0] == "INJECT" and len(words) == 7 and "cycle" not in injection:
                injection.update(cycle=int(words[1]), write=words[2] == "W", id=int(words[3], 16),
                                 addr=int(words[4], 16), beats=int(words[5]), resp=int(words[6]))
            elif words[0] == "RESPONSE" and len(words) == 2:
                injection["response"] = int(words[1])
            elif words[0] == "AW" and len(words) == 5:
                injection["writes"].append((int(words[1]), int(words[3], 16), int(words[4])))
            else:
                raise ValueError(" ".join(words))
    except ValueError as error:
        report.check(False, "error injection", "axi_error.txt: cannot parse '%s'" % error)
        return None
    if not report.check("cycle" in injection, "error injection", "no INJECT line"):
        return None
    return injection


def heap_region(meta, addr):
    """('stack', None) or (log name, context) for an address in the heap's own regions."""
    heap = meta["heap"]
    if heap["stack_base"] <= addr < heap["stack_base"] + 4 * heap["pages"]:
        return "stack", None
    for ctx, regions in enumerate(meta["contexts"]):
        for name in ("list_log", "vertex_log"):
            if regions[name] <= addr < regions[name] + 4 * heap["pages"]:
                return name, ctx
    return None, None


def check_error_capture(report, directory, scene, meta):
    """ERR_INFO and ERR_ADDR against the burst that got the error response."""
    error = scene.error
    injection = read_injection(report, directory)
    if injection is None:
        return None
    report.check(injection["id"] >> 3 == error.traffic_class and injection["resp"] == error.resp,
                 "error injection", "class %d response %d, scene asks class %d response %d"
                 % (injection["id"] >> 3, injection["resp"], error.traffic_class, error.resp))
    if not report.check(injection["response"] is not None, "error response delivered",
                        "the failed burst's response was never taken"):
        return injection

    # First report read while valid, and the address read after it
    try:
        pairs = read_pairs(os.path.join(directory, "apb_log.txt"))
    except (OSError, ValueError) as error_text:
        report.check(False, "register log", str(error_text))
        return injection
    first = next((i for i, (addr, data) in enumerate(pairs) if addr == REG_ERR_INFO and data & 1), None)
    if not report.check(first is not None, "error report", "ERR_INFO never read valid"):
        return injection
    info = pairs[first][1]
    after = dict(reversed(pairs[first:]))
    if not report.check(REG_ERR_ADDR_LO in after and REG_ERR_ADDR_HI in after, "error address",
                        "ERR_ADDR not read after ERR_INFO"):
        return injection

    # Owner of the failed transfer
    owner_pass, owner_ctx, owner_text = error.pass_id, error.pass_id % 2, "the aborted pass"
    if error.traffic_class == TRAFFIC_HEAP:
        region, ctx = heap_region(meta, injection["addr"])
        if not report.check(region is not None, "error injection",
                            "heap burst at %010x is outside the stack and the logs" % injection["addr"]):
            return injection
        owners = [p for p in error.passes if p % 2 == ctx]
        if region == "stack" or not owners:
            # The free stack belongs to no pass, and the register map gives no owner for it
            owner_pass = owner_ctx = None
            print("error capture: heap burst at %010x in the free stack, pass and context not compared"
                  % injection["addr"])
        else:
            owner_pass, owner_ctx = owners[0], ctx
            owner_text = "the pass of context %d's %s" % (ctx, region.replace("_", " "))

    fields = [("valid", info & 1, 1), ("code", info >> 1 & 7, ERR_BUS),
              ("class", info >> 4 & 7, injection["id"] >> 3), ("response", info >> 7 & 3, injection["resp"])]
    if owner_pass is not None:
        fields += [("pass", info >> 16 & 0xFF, owner_pass & 0xFF), ("context", info >> 24 & 1, owner_ctx)]
    for name, seen, expected in fields:
        report.check(seen == expected, "ERR_INFO %s" % name, "read %d, expected %d" % (seen, expected))
    if owner_pass is not None:
        print("error capture: pass %d context %d, %s" % (owner_pass, owner_ctx, owner_text))
    seen_addr = (after[REG_ERR_ADDR_HI] & 0xFF) << 32 | after[REG_ERR_ADDR_LO]
    report.check(seen_addr == injection["addr"], "ERR_ADDR", "read %010x, failed %s burst at %010x"
                 % (seen_addr, "write" if injection["write"] else "read", injection["addr"]))
    return injection


def check_rebuild(report, directory, scene, meta, injection):
    """After a heap error: the rebuild waits for the markers, and no record lands in a returned page."""
    heap = meta["heap"]
    stack_end = heap["stack_base"] + 4 * heap["pages"]
    rebuild = [cycle for cycle, addr, _ in injection["writes"] if heap["stack_base"] <= addr < stack_end]
    if not report.check(bool(rebuild), "free-stack rebuild", "no free-stack write after the heap error"):
        return
    start = rebuild[0]

    records = read_records(os.path.join(directory, "geom_pages.txt"))
    if not report.check(records is not None, "geometry page log", "geom_pages.txt missing"):
        return
    markers = {}
    granted = {}
    late = []
    try:
        for words in records:
            kind, cycle, pass_id = words[0], int(words[1]), int(words[2])
            if kind == "G" and len(words) == 4:
                granted[int(words[3], 16)] = cycle
            elif kind == "W" and len(words) == 4:
                page = int(words[3], 16) & ~0xFFF
                grant = granted.get(page)
                if grant is None:
                    raise ValueError(" ".join(words))
                if grant < start < cycle:
                    late.append((cycle, pass_id, int(words[3], 16)))
            elif kind == "E" and len(words) == 3:
                markers.setdefault(pass_id, cycle)
            elif kind != "A" or len(words) != 3:
                raise ValueError(" ".join(words))
    except ValueError as error_text:
        report.check(False, "geometry page log", "cannot parse '%s'" % error_text)
        return
    print("rebuild: error response at %d, first free-stack write at %d, markers %s"
          % (injection["response"], start, ", ".join("pass %d at %s" % (p, markers.get(p))
                                                     for p in scene.error.passes)))
    for pass_id in scene.error.passes:
        taken = markers.get(pass_id)
        report.check(taken is not None and taken < start, "rebuild after the marker of pass %d" % pass_id,
                     "marker %s, rebuild from %d" % ("never taken" if taken is None else "at %d" % taken, start))
    for cycle, pass_id, addr in late[:MAX_REPORTED]:
        print("  record of pass %d at %010x written at %d" % (pass_id, addr, cycle))
    report.check(not late, "no record in a returned page",
                 "%d records written after the rebuild began at %d" % (len(late), start) if late else "")


def check_too_small(report, directory, scene, meta):
    """The heap-too-small report, the aborted pass's DONE_PASS and every page back, from the register log."""
    try:
        pairs = read_pairs(os.path.join(directory, "apb_log.txt"))
    except (OSError, ValueError) as error_text:
        report.check(False, "register log", str(error_text))
        return
    aborted = scene.too_small.pass_id
    first = next((data for addr, data in pairs if addr == REG_ERR_INFO and data & 1), None)
    if not report.check(first is not None, "heap-too-small report", "ERR_INFO never read valid"):
        return
    # Passes section 5.7: the HEAP class, for the aborted pass and its context
    fields = [("code", first >> 1 & 7, ERR_HEAP_TOO_SMALL), ("class", first >> 4 & 7, TRAFFIC_HEAP),
              ("pass", first >> 16 & 0xFF, aborted & 0xFF), ("context", first >> 24 & 1, aborted % 2)]
    for name, seen, expected in fields:
        report.check(seen == expected, "ERR_INFO %s" % name, "read %d, expected %d" % (seen, expected))
    reported = [data for addr, data in pairs if addr == REG_DONE_PASS and data >> 16 == aborted + 1]
    report.check(any(data & 0x1FF == 1 << 8 | aborted for data in reported), "pass %d reported aborted" % aborted,
                 "DONE_PASS read %s" % ", ".join("%08x" % d for d in reported) if reported else "never read")
    free = [data & 0x1FFFFF for addr, data in pairs if addr == REG_HEAP_FREE]
    pages = meta["heap"]["pages"]
    report.check(len(free) >= 2 and all(count == pages for count in free), "every page returned",
                 "HEAP_FREE read %s, heap of %d pages" % (free, pages))


# -----------------------------------------------------------------------------
# Reset in mid-traffic
# -----------------------------------------------------------------------------
def check_reset(report, directory, scene):
    """Ports with a transfer open at the reset, and inputs presented in the first clock after it."""
    reset = scene.reset
    if not (reset.busy or reset.first):
        return
    records = read_records(os.path.join(directory, "reset_log.txt"))
    if not report.check(records is not None, "reset log", "reset_log.txt missing"):
        return
    resets = [w for w in records if w[0] == "RESET" and len(w) == 2 + len(scene_mod.RESET_PORTS)]
    firsts = [w for w in records if w[0] == "FIRST" and len(w) == 2 + len(scene_mod.FIRST_PORTS)]
    bad = [w for w in records if w not in resets and w not in firsts]
    if not report.check(not bad, "reset log", "cannot parse '%s'" % " ".join(bad[0]) if bad else ""):
        return
    if not report.check(len(resets) == 1 and len(firsts) == 2, "reset log",
                        "%d resets and %d first clocks logged, expected 1 and 2" % (len(resets), len(firsts))):
        return
    # The second first clock is the one after the reset of the scene
    busy = dict(zip(scene_mod.RESET_PORTS, resets[0][2:]))
    first = dict(zip(scene_mod.FIRST_PORTS, firsts[1][2:]))
    print("reset at %s: open %s, first clock at %s: %s" % (
        resets[0][1], " ".join(p for p in scene_mod.RESET_PORTS if busy[p] == "1") or "none",
        firsts[1][1], " ".join(p for p in scene_mod.FIRST_PORTS if first[p] == "1") or "none"))
    for port in reset.busy:
        report.check(busy[port] == "1", "reset with %s traffic open" % port, "nothing open on %s" % port)
    for port in reset.first:
        report.check(first[port] == "1", "%s access in the first clock after reset" % port,
                     "no %s transfer presented" % port)


def main():
    parser = argparse.ArgumentParser(description="Check a testbench run of a scene against the model.")
    parser.add_argument("directory")
    args = parser.parse_args()
    directory = args.directory
    try:
        with open(os.path.join(directory, "meta.json")) as handle:
            meta = json.load(handle)
    except (OSError, ValueError) as error:
        print("FAIL stimulus: %s" % error)
        print("%s: 0 passed, 1 failed" % os.path.basename(os.path.normpath(directory)))
        return 1
    report = Report(meta["scene"])
    scene = scene_mod.load(os.path.join(directory, "scene.json"), meta["build"])
    try:
        scene.settle_heap(meta["heap"]["pages"], meta["heap"]["vertex_cap"])
    except scene_mod.SceneError as error:
        report.check(False, "heap-too-small verdict", str(error))
        print("%s: %d passed, %d failed" % (report.name, report.passed, report.failed))
        return 1
    for name, surface in scene.surfaces.items():
        if surface.dump:
            surface.base = meta["surfaces"][name]["base"]

    expected = read_expected(directory)
    check_status(report, directory)
    check_memory(report, directory, meta, expected)
    fences = check_traffic(report, directory, scene, expected)
    if fences is not None:
        check_epochs(report, directory, scene, meta, fences)
    if scene.reset:
        check_reset(report, directory, scene)
    if scene.too_small:
        check_too_small(report, directory, scene, meta)
    if scene.error:
        injection = check_error_capture(report, directory, scene, meta)
        if injection is not None and scene.error.traffic_class == TRAFFIC_HEAP:
            check_rebuild(report, directory, scene, meta, injection)
    print("%s: %d passed, %d failed" % (report.name, report.passed, report.failed))
    return 1 if report.failed else 0


if __name__ == "__main__":
    sys.exit(main())
