#!/usr/bin/env python3
# =============================================================================
# rates.py : binning and back-end rates from the rate scenes
# =============================================================================
import argparse
import json
import os
import re
import sys

PEAK_PIXELS = {"base": 4, "wide": 8}

# scene: (kind, target, note)
SCENES = {
    "rate_backend":        ("render", 0.90, "shader latency 50"),
    "rate_backend_lat100": ("render", None, "shader latency 100, recorded only"),
    "rate_backend_short":  ("render", 0.90, "shader latency 50, 512x256 frame"),
    "rate_bin_mesh":       ("bin",    0.90, "one mesh"),
    "rate_bin_overdraw":   ("bin",    0.90, "second mesh over the first"),
    "rate_bin_abab":       ("bin",    0.90, "A B A B"),
    "rate_bin_abcabc":     ("bin",    0.90, "A B C A B C"),
    "rate_bin_scattered":  ("bin",    0.90, "scattered over 256 tiles"),
    "rate_bin_scattered_2040": ("bin", 0.90, "scattered over 2,040 tiles"),
    "rate_bin_scattered_4080": ("bin", 0.90, "scattered over 4,080 tiles"),
    "rate_bin_scattered_5120": ("bin", 0.90, "scattered over 5,120 tiles, within the store"),
    "rate_bin_scattered_8160": ("bin", 0.90, "scattered over 8,160 tiles, within the store"),
    "rate_bin_scattered_10240": ("bin", 0.90, "scattered over 10,240 tiles, above the store, a listed miss"),
    "rate_bin_random_10240": ("bin", 0.90, "10,240 tiles in a random order, above the store, a listed miss"),
    "rate_bin_one_bank":   ("bin",    0.90, "256 store tiles of one bank, a listed miss"),
    "rate_bin_passes":     ("passes", 0.90, "eight short passes back to back, a listed miss"),
    # Tile shapes below 32x32 take more bytes per pixel, and the blend cost of
    # those bytes bounds them, so they are recorded against that bound
    "rate_shape_base_32x16": ("shape", None, "32x16 tiles, recorded only"),
    "rate_shape_base_16x16": ("shape", None, "16x16 tiles, recorded only"),
    "rate_shape_base_16x8":  ("shape", None, "16x8 tiles, recorded only"),
    "rate_shape_wide_32x16": ("shape", None, "32x16 tiles, recorded only"),
    "rate_shape_wide_16x16": ("shape", None, "16x16 tiles, recorded only"),
    "rate_shape_wide_16x8":  ("shape", None, "16x8 tiles, recorded only"),
    "rate_shape_wide_8x8":   ("shape", None, "8x8 tiles, recorded only"),
    "rate_one_quad":         ("prims", None, "one-quad triangles, recorded only"),
    "rate_eight_pixel":      ("prims8", None, "8-pixel triangles, recorded only"),
}

BIN_LINE = re.compile(r"^rate: bin pass (\d+) triangles (\d+) first (\d+) last (\d+) marker (-?\d+) "
                      r"idle (\d+) quarter (\d+)$")
FLUSH_LINE = re.compile(r"^flush: (\d+) fence (\d+) tile (-?\d+) (-?\d+) job (\d+|none) start (\d+|none) kind (clear|reload|none) "
                        r"quad (\d+|none) done (\d+|none) idle (\d+|none) path (resident|oldest|standby_line|standby|none)$")
FLUSH_END_LINE = re.compile(r"^flush-end: (\d+) free (\d+|none) stored (\d+|none)$")
FLUSH_TILES_LINE = re.compile(r"^flush-tiles: (\d+) tiles (\d+) second (\d+|none) tenth (\d+|none) last (\d+|none)$")
FLUSH_TARGET = 300
FLUSH_NOTES = {
    "flush_start":            "memory latency 200",
    "flush_start_short":      "memory latency 200",
    "flush_first_tile":       "memory latency 400, write responses reordered",
    "overflow_heap_half":     "heap of half the pass",
    "flush_start_bottom_row": "first tile in the bottom row",
    "overflow_wide_triangle": "fence inside a 512-tile sliver",
    "flush_start_standby_reload": "later fence inside a second sliver",
    "flush_start_drain":      "back end busy at the fence",
    "flush_start_evicted":    "9,200 tiles, oldest line evicted",
    "flush_start_store_at_fence": "9,200 tiles, oldest line evicted, store lines start at N",
    "flush_start_standby_resident": "9,088 tiles, standby tile back in the tail cache",
    "flush_start_oldest_evicted": "9,088 tiles, no standby tile, oldest line evicted",
    "flush_start_oldest_above": "128 store tiles, oldest line above the other lines",
    "flush_tiles_256":        "256 store tiles with entries",
    "flush_tiles_4096":       "4,096 store tiles with entries",
    "flush_tiles_8160":       "8,160 store tiles with entries",
    "flush_tiles_10240":      "10,240 tiles with entries, above the store",
    "flush_tiles_1080p":      "1920x1080 frame, ten tiles with entries",
}
# Scenes whose first flush must render every touched tile
FLUSH_TILES = {"flush_tiles_256": 256, "flush_tiles_4096": 4096, "flush_tiles_8160": 8160,
               "flush_tiles_10240": 10240, "flush_tiles_1080p": 10, "flush_start_oldest_above": 128}
# Scenes built so that the first flush takes its first tile by one path
FLUSH_FIRST_PATH = {
    "flush_start_evicted": "standby",
    "flush_start_store_at_fence": "standby",
    "flush_start_standby_resident": "standby_line",
    "flush_start_oldest_evicted": "oldest",
    "flush_start_oldest_above": "resident",
}
RENDER_LINE = re.compile(r"^rate: render pass (\d+) pixels (\d+) quads (\d+) beats (\d+) first (\d+) last (\d+) "
                         r"write (-?\d+) response (-?\d+)$")


class NotMeasured(Exception):
    pass


def scene_failure(runner_log):
    try:
        with open(runner_log) as handle:
            lines = handle.read().splitlines()
    except OSError:
        return "no runner log"
    for line in reversed(lines):
        if ": FAIL" in line:
            return line.split(": FAIL", 1)[1].strip() or "FAIL"
        if line.endswith(": PASS"):
            return None
    return "runner gave no result"


def monitor_lines(sim_log, pattern):
    try:
        with open(sim_log) as handle:
            lines = handle.read().splitlines()
    except OSError:
        raise NotMeasured("no simulator log")
    matched = []
    for line in lines:
        if line.startswith("rate:"):
            found = pattern.match(line)
            if found:
                matched.append([int(value) for value in found.groups()])
            elif not (BIN_LINE.match(line) or RENDER_LINE.match(line)):
                raise NotMeasured("unparsed monitor line: %s" % line)
    return matched


def measure(kind, build, scene_dir):
    with open(os.path.join(scene_dir, "scene.json")) as handle:
        spec = json.load(handle)
    first_pass = spec["passes"][0]
    sim_log = os.path.join(scene_dir, "sim.log")

    if kind == "bin":
        records = [r for r in monitor_lines(sim_log, BIN_LINE) if r[0] == 0]
        if not records:
            raise NotMeasured("no binning window of pass 0")
        _, triangles, first, last, marker, idle, quarter = records[0]
        expected = len(first_pass["triangles"])
        if triangles != expected:
            raise NotMeasured("%d triangles accepted of %d" % (triangles, expected))
        if triangles < 8:
            raise NotMeasured("too few triangles for a steady-state window")
        # The pass must bin with the back end idle
        renders = [r for r in monitor_lines(sim_log, RENDER_LINE) if r[4] <= last]
        if renders:
            raise NotMeasured("quads of pass %d issued inside the binning window" % renders[0][0])
        rate = triangles / (last - first + 1)
        steady = (triangles // 4) / (last - quarter)
        return min(rate, steady), "%.3f tri/clk, last quarter %.3f (%d in %d clocks, input idle %d)" % (
            rate, steady, triangles, last - first + 1, idle)

    # Triangles of every pass over the window from the first pass's first beat
    # to the last pass's last triangle, pass gaps included
    if kind == "passes":
        records = monitor_lines(sim_log, BIN_LINE)
        if len(records) != len(spec["passes"]):
            raise NotMeasured("%d binning windows for %d passes" % (len(records), len(spec["passes"])))
        triangles = sum(r[1] for r in records)
        expected = sum(len(p["triangles"]) for p in spec["passes"])
        if triangles != expected:
            raise NotMeasured("%d triangles accepted of %d" % (triangles, expected))
        first = min(r[2] for r in records)
        last = max(r[3] for r in records)
        within = sum(r[1] / (r[3] - r[2] + 1) for r in records) / len(records)
        rate = triangles / (last - first + 1)
        return rate, "%.3f tri/clk across %d passes (%d in %d clocks), %.3f within a pass on average" % (
            rate, len(records), triangles, last - first + 1, within)

    records = [r for r in monitor_lines(sim_log, RENDER_LINE) if r[0] == 0]
    if not records:
        raise NotMeasured("no render window of pass 0")
    _, pixels, quads, beats, first, last, write, _ = records[0]
    width, height = first_pass["frame"]
    # With several samples a pixel on the shared edge is shaded by both
    # triangles, so the shape scenes count the frame's pixels
    if kind == "shape" and pixels >= width * height:
        pixels = width * height
    if pixels != width * height:
        raise NotMeasured("%d pixels shaded of %d" % (pixels, width * height))
    if write < first:
        raise NotMeasured("no render-target write after the first quad")
    clocks = write - first + 1
    if kind in ("prims", "prims8"):
        triangles = len(first_pass["triangles"])
        if kind == "prims" and quads != triangles:
            raise NotMeasured("%d quads for %d one-quad triangles" % (quads, triangles))
        rate = triangles / clocks
        return rate, "%.3f tri/clk (%d triangles in %d clocks, %.3f px/clk)" % (
            rate, triangles, clocks, pixels / clocks)
    if kind == "shape":
        # Blend takes a clock per sample and 32-bit word of every target for
        # each quad group (render chapter, section 6.6)
        surfaces = spec["surfaces"]
        words = sum(2 if surfaces[t["surface"]]["format"].upper() == "RGBA16F" else 1
                    for t in first_pass["targets"])
        bound = PEAK_PIXELS[build] / (first_pass.get("samples", 1) * words)
        rate = pixels / clocks / bound
        return rate, "%.1f%% of the blend bound of %.3f px/clk (%.3f px/clk, %d px in %d clocks)" % (
            100 * rate, bound, pixels / clocks, pixels, clocks)
    rate = pixels / clocks / PEAK_PIXELS[build]
    return rate, "%.1f%% of peak (%.3f px/clk, %d px in %d clocks, %d quads in %d issue beats, " \
        "last quad %d clocks before the last write)" % (100 * rate, pixels / clocks, pixels, clocks, quads,
                                                        beats, write - last)


# Flush start: cycles from the fence pulse to the first clear write or reload
# read of the first partial-render tile, and to its first primitive at the
# rasterizer. A fence that finds the back end busy is outside the target's
# condition, so its figure is recorded with the cycle the back end went idle.
def flush_records(sim_log):
    try:
        with open(sim_log) as handle:
            lines = handle.read().splitlines()
    except OSError:
        raise NotMeasured("no simulator log")
    records = []
    ends = []
    tiles = []
    for line in lines:
        if line.startswith("flush-tiles:"):
            found = FLUSH_TILES_LINE.match(line)
            if not found:
                raise NotMeasured("unparsed monitor line: %s" % line)
            tiles.append(found.groups())
        elif line.startswith("flush-end:"):
            found = FLUSH_END_LINE.match(line)
            if not found:
                raise NotMeasured("unparsed monitor line: %s" % line)
            ends.append(found.groups())
        elif line.startswith("flush:"):
            found = FLUSH_LINE.match(line)
            if not found:
                raise NotMeasured("unparsed monitor line: %s" % line)
            records.append(found.groups())
    if not records:
        raise NotMeasured("no fence")
    return records, ends, tiles


# Misses on the known-issues list: SCENE BUILD FLUSH REASON
def known_misses(path):
    known = {}
    if not path:
        return known
    with open(path) as handle:
        for line in handle:
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            scene, build, index, reason = line.split(None, 3)
            known[(scene, build, index)] = reason
    return known


def flush_main(args):
    known = known_misses(args.known)
    failed = 0
    total = 0
    for run in args.runs:
        scene, build = run.split(":")
        note = FLUSH_NOTES.get(scene, "")
        failure = scene_failure(os.path.join(args.logs, "%s.%s.flush.log" % (scene, build)))
        try:
            if failure:
                raise NotMeasured("scene fails: %s" % failure)
            records, ends, tiles = flush_records(os.path.join(args.root, "build", "scenes", scene, build + "-flush",
                                                       "sim.log"))
        except NotMeasured as reason:
            print("%-22s %-4s FAIL   flush start not measured (%s), target %d, %s" % (
                scene, build, reason, FLUSH_TARGET, note))
            failed += 1
            total += 1
            continue
        for index, fence, tile_x, tile_y, job, start, kind, quad, done, idle, path in records:
            total += 1
            busy = ""
            want_path = FLUSH_FIRST_PATH.get(scene)
            if index == "1" and want_path and path != want_path:
                verdict = "FAIL"
                busy = ", first tile taken by the %s path, the scene expects %s" % (path, want_path)
                failed += 1
            elif job == "none" and path == "none":
                verdict = "EMPTY"
                busy = ", no tile has entries below N"
            elif start == "none":
                verdict = "FAIL"
                failed += 1
            elif idle != "0":
                verdict = "BUSY"
                busy = ", back end busy at the fence: previous render done at %s, write responses back at %s" % (
                    done, idle)
            elif int(start) <= FLUSH_TARGET:
                verdict = "PASS"
            elif (scene, build, index) in known:
                verdict = "KNOWN"
                busy = ", listed: %s" % known[(scene, build, index)]
            else:
                verdict = "MISS"
                failed += 1
            print("%-22s %-4s %-6s flush %s at cycle %s, %s tile (%s, %s): start %s (%s), job %s, "
                  "first primitive %s%s, target %d, %s" % (scene, build, verdict, index, fence, path, tile_x,
                                                           tile_y, start, kind, job, quad, busy, FLUSH_TARGET,
                                                           note))
        # PARTIAL ends at the list reader's last read, before the last store
        for index, free, stored in ends:
            total += 1
            if free == "none" or stored == "none":
                verdict = "FAIL"
                failed += 1
            elif int(free) < int(stored):
                verdict = "PASS"
            else:
                verdict = "FAIL"
                failed += 1
            print("%-22s %-4s %-6s flush %s: list pages freed at %s, last tile stored at %s" % (
                scene, build, verdict, index, free, stored))
        # Load-job acceptances of the second, tenth and last tile of each
        # partial render, recorded against no target
        for index, count, second, tenth, last in tiles:
            want = FLUSH_TILES.get(scene)
            verdict = "RECORD"
            if index == "1" and want is not None:
                total += 1
                if int(count) != want:
                    verdict = "FAIL"
                    failed += 1
            print("%-22s %-4s %-6s flush %s: %s tiles, jobs of the second at %s, tenth at %s, last at %s" % (
                scene, build, verdict, index, count, second, tenth, last))
    print("flush start: %d of %d checks failed, missed or not measured" % (failed, total))
    return 1 if failed else 0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--root", required=True)
    parser.add_argument("--logs", required=True)
    parser.add_argument("--flush", action="store_true", help="flush-start figures")
    parser.add_argument("--known", help="flush-start misses on the known-issues list")
    parser.add_argument("runs", nargs="+", help="SCENE:BUILD")
    args = parser.parse_args()
    if args.flush:
        return flush_main(args)

    failed = 0
    for run in args.runs:
        scene, build = run.split(":")
        kind, target, note = SCENES[scene]
        failure = scene_failure(os.path.join(args.logs, "%s.%s.log" % (scene, build)))
        try:
            if failure:
                raise NotMeasured("scene fails: %s" % failure)
            rate, text = measure(kind, build, os.path.join(args.root, "build", "scenes", scene, build))
            if target is None:
                verdict = "RECORD"
            elif rate >= target:
                verdict = "PASS"
            else:
                verdict = "MISS"
                failed += 1
            target_text = "target %.2f" % target if target is not None else "no target"
        except NotMeasured as reason:
            text = "not measured (%s)" % reason
            verdict = "FAIL"
            target_text = "target %.2f" % target if target is not None else "no target"
            failed += 1
        print("%-20s %-4s %-6s %s, %s, %s" % (scene, build, verdict, text, target_text, note))

    print("rates: %d of %d runs missed or not measured" % (failed, len(args.runs)))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
