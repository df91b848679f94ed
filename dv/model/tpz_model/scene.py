# =============================================================================
# scene.py : scene files and pass descriptors
# =============================================================================
import json
from fractions import Fraction

import numpy as np

from . import formats as fm
from . import fp
from .raster import Triangle


class SceneError(ValueError):
    pass


BUILDS = {
    "base": {"max_targets": 4, "max_samples": 4, "bank_bytes": 32768},
    "wide": {"max_targets": 8, "max_samples": 8, "bank_bytes": 65536},
}

# List chunks hold 20-bit page numbers (interface section 2.7)
MAX_HEAP_PAGES = 1 << 20

TILE_SHAPES = ((32, 32), (32, 16), (16, 16), (16, 8), (8, 8))

COLOUR_FORMATS = {"rgba8": fm.FMT_RGBA8, "rgb10a2": fm.FMT_RGB10A2,
                  "rgba16f": fm.FMT_RGBA16F, "r32f": fm.FMT_R32F}
DS_FORMATS = {"d16": fm.DS_D16, "d24s8": fm.DS_D24S8, "d32f": fm.DS_D32F, "s8": fm.DS_S8}
LOAD_ACTIONS = {"clear": 0, "load": 1, "dontcare": 2}
STORE_ACTIONS = {"store": 0, "resolve": 1, "dontcare": 2}
CULL_MODES = {"none": 0, "cw": 1, "ccw": 2}
COMPARE = {"never": 0, "less": 1, "equal": 2, "lequal": 3,
           "greater": 4, "notequal": 5, "gequal": 6, "always": 7}
STENCIL_OPS = {"keep": 0, "zero": 1, "replace": 2, "incr_sat": 3,
               "decr_sat": 4, "invert": 5, "incr_wrap": 6, "decr_wrap": 7}
BLEND_FACTORS = {name: code for code, name in enumerate((
    "zero", "one", "src_color", "one_minus_src_color", "dst_color", "one_minus_dst_color",
    "src_alpha", "one_minus_src_alpha", "dst_alpha", "one_minus_dst_alpha",
    "const_color", "one_minus_const_color", "const_alpha", "one_minus_const_alpha",
    "src_alpha_saturate"))}
BLEND_OPS = {"add": 0, "sub": 1, "rev_sub": 2, "min": 3, "max": 4}

LOAD_CLEAR, LOAD_LOAD, LOAD_DONTCARE = 0, 1, 2
STORE_STORE, STORE_RESOLVE, STORE_DONTCARE = 0, 1, 2


def _pick(table, name, what):
    key = str(name).lower()
    if key not in table:
        raise SceneError("unknown %s '%s'" % (what, name))
    return table[key]


def _known(obj, allowed, where):
    extra = set(obj) - set(allowed)
    if extra:
        raise SceneError("%s: unknown field(s) %s" % (where, ", ".join(sorted(extra))))


def fixed_coord(value):
    """Pixels to 16.8 fixed point, rounded to nearest even."""
    scaled = Fraction(str(value)) * 256 if isinstance(value, float) else Fraction(value) * 256
    result = round(scaled)
    if not -(1 << 23) <= result < (1 << 23):
        raise SceneError("coordinate %s outside 16.8 range" % value)
    return result


def float_bits(value):
    if isinstance(value, str):
        return int(value, 16) & 0xFFFFFFFF
    return fp.bits(value)


# -----------------------------------------------------------------------------
# Surfaces
# -----------------------------------------------------------------------------
class Surface:
    def __init__(self, name, spec):
        _known(spec, ("format", "width", "height", "samples", "init", "pitch_pad", "dump"), "surface " + name)
        self.name = name
        fmt_name = str(spec["format"]).lower()
        if fmt_name in COLOUR_FORMATS:
            self.colour = True
            self.fmt = COLOUR_FORMATS[fmt_name]
            self.bpp = fm.COLOUR_BYTES[self.fmt]
        elif fmt_name in DS_FORMATS:
            self.colour = False
            self.fmt = DS_FORMATS[fmt_name]
            self.bpp = fm.DS_BYTES[self.fmt]
        else:
            raise SceneError("surface %s: unknown format %s" % (name, spec["format"]))
        self.width = int(spec["width"])
        self.height = int(spec["height"])
        self.samples = int(spec.get("samples", 1))
        pad = int(spec.get("pitch_pad", 0))
        if pad % 64:
            raise SceneError("surface %s: pitch_pad must be a multiple of 64" % name)
        self.pitch = -(-self.width * self.samples * self.bpp // 64) * 64 + pad
        self.size = self.pitch * self.height
        self.init = spec.get("init")
        self.dump = bool(spec.get("dump", True))
        if not self.dump and self.init is not None:
            raise SceneError("surface %s: a surface that is not dumped has no init" % name)
        self.base = None

    def initial(self):
        """Initial bytes and their defined flags."""
        data = np.zeros((self.height, self.pitch), dtype=np.uint8)
        if self.init is None:
            return data, np.zeros(data.shape, dtype=bool)
        if "seed" in self.init:
            rng = np.random.default_rng(int(self.init["seed"]))
            data[:] = rng.integers(0, 256, size=data.shape, dtype=np.uint8)
        elif "fill" in self.init:
            word = int(self.init["fill"], 16)
            pattern = fm.from_word(np.uint64(word), self.bpp)
            data[:] = np.resize(pattern, self.pitch)[None, :]
        else:
            raise SceneError("surface %s: init needs seed or fill" % self.name)
        return data, np.ones(data.shape, dtype=bool)


# -----------------------------------------------------------------------------
# Passes
# -----------------------------------------------------------------------------
class Face:
    def __init__(self, spec):
        spec = spec or {}
        _known(spec, ("func", "fail", "zfail", "zpass", "ref", "read_mask", "write_mask"), "stencil face")
        self.func = _pick(COMPARE, spec.get("func", "always"), "compare function")
        self.fail = _pick(STENCIL_OPS, spec.get("fail", "keep"), "stencil op")
        self.zfail = _pick(STENCIL_OPS, spec.get("zfail", "keep"), "stencil op")
        self.zpass = _pick(STENCIL_OPS, spec.get("zpass", "keep"), "stencil op")
        self.ref = int(spec.get("ref", 0)) & 0xFF
        self.read_mask = int(spec.get("read_mask", 0xFF)) & 0xFF
        self.write_mask = int(spec.get("write_mask", 0xFF)) & 0xFF

    def ops_word(self):
        return self.func | self.fail << 4 | self.zfail << 8 | self.zpass << 12

    def mask_word(self):
        return self.ref | self.read_mask << 8 | self.write_mask << 16


class Target:
    def __init__(self, spec, surfaces, samples, index):
        where = "target %d" % index
        _known(spec, ("surface", "load", "store", "clear", "write_mask", "blend", "resolve"), where)
        self.surface = surfaces[spec["surface"]]
        if not self.surface.colour:
            raise SceneError("%s: surface %s is not a colour format" % (where, self.surface.name))
        if self.surface.samples != samples:
            raise SceneError("%s: surface sample count differs from the pass" % where)
        self.fmt = self.surface.fmt
        self.bpp = self.surface.bpp
        self.load = _pick(LOAD_ACTIONS, spec.get("load", "clear"), "load action")
        self.store = _pick(STORE_ACTIONS, spec.get("store", "store"), "store action")
        clear = spec.get("clear", "0")
        if isinstance(clear, str):
            self.clear = int(clear, 16) & ((1 << (8 * self.bpp)) - 1)
        else:
            self.clear = int(fm.encode(self.fmt, np.array([float_bits(c) for c in clear], dtype=np.uint32)))
        mask = spec.get("write_mask", "rgba")
        if isinstance(mask, str):
            self.write_mask = sum(1 << "rgba".index(ch) for ch in mask.lower())
        else:
            self.write_mask = int(mask) & 0xF
        blend = spec.get("blend")
        self.blend = blend is not None
        blend = blend or {}
        _known(blend, ("src_rgb", "dst_rgb", "src_alpha", "dst_alpha", "op_rgb", "op_alpha"), where + " blend")
        self.src_rgb = _pick(BLEND_FACTORS, blend.get("src_rgb", "one"), "blend factor")
        self.dst_rgb = _pick(BLEND_FACTORS, blend.get("dst_rgb", "zero"), "blend factor")
        self.src_alpha = _pick(BLEND_FACTORS, blend.get("src_alpha", "one"), "blend factor")
        self.dst_alpha = _pick(BLEND_FACTORS, blend.get("dst_alpha", "zero"), "blend factor")
        self.op_rgb = _pick(BLEND_OPS, blend.get("op_rgb", "add"), "blend op")
        self.op_alpha = _pick(BLEND_OPS, blend.get("op_alpha", "add"), "blend op")
        self.resolve = None
        if self.store == STORE_RESOLVE:
            if "resolve" not in spec:
                raise SceneError("%s: resolve store needs a resolve surface" % where)
            self.resolve = surfaces[spec["resolve"]]
            if self.resolve.fmt != self.fmt or self.resolve.samples != 1 or not self.resolve.colour:
                raise SceneError("%s: resolve surface must be single-sample and of the same format" % where)

    def format_word(self):
        return self.fmt | self.load << 4 | self.store << 8 | self.write_mask << 12 | int(self.blend) << 16

    def blend_word(self):
        return (self.src_rgb | self.dst_rgb << 4 | self.src_alpha << 8 | self.dst_alpha << 12
                | self.op_rgb << 16 | self.op_alpha << 20)


class DepthStencil:
    def __init__(self, spec, surfaces, samples):
        _known(spec, ("surface", "load", "stencil_load", "store", "stencil_store", "clear", "clear_stencil",
                      "test", "func", "write", "mode", "stencil_test", "front", "back"), "depth")
        self.surface = surfaces[spec["surface"]]
        if self.surface.colour:
            raise SceneError("depth: surface %s is a colour format" % self.surface.name)
        if self.surface.samples != samples:
            raise SceneError("depth: surface sample count differs from the pass")
        self.fmt = self.surface.fmt
        self.bpp = self.surface.bpp
        self.depth_load = _pick(LOAD_ACTIONS, spec.get("load", "clear"), "load action")
        self.stencil_load = _pick(LOAD_ACTIONS, spec.get("stencil_load", "clear"), "load action")
        self.depth_store = _pick(STORE_ACTIONS, spec.get("store", "store"), "store action")
        self.stencil_store = _pick(STORE_ACTIONS, spec.get("stencil_store", "store"), "store action")
        if STORE_RESOLVE in (self.depth_store, self.stencil_store):
            raise SceneError("depth: depth and stencil have no resolve")
        self.clear_depth = float_bits(spec.get("clear", 1.0))
        self.clear_stencil = int(spec.get("clear_stencil", 0)) & 0xFF
        self.depth_test = bool(spec.get("test", False))
        self.depth_func = _pick(COMPARE, spec.get("func", "less"), "compare function")
        self.depth_write = bool(spec.get("write", True))
        mode = str(spec.get("mode", "early")).lower()
        if mode not in ("early", "late"):
            raise SceneError("depth: mode must be early or late")
        self.late = mode == "late"
        self.stencil_test = bool(spec.get("stencil_test", False))
        self.front = Face(spec.get("front"))
        self.back = Face(spec.get("back", spec.get("front")))

    @property
    def has_depth(self):
        return self.fmt in fm.HAS_DEPTH

    @property
    def has_stencil(self):
        return self.fmt in fm.HAS_STENCIL

    def format_word(self):
        return (self.fmt | self.depth_load << 4 | self.stencil_load << 6
                | self.depth_store << 8 | self.stencil_store << 10)

    def control_word(self):
        return (self.clear_stencil | int(self.depth_test) << 8 | self.depth_func << 9
                | int(self.depth_write) << 12 | int(self.late) << 13 | int(self.stencil_test) << 14)


class Pass:
    def __init__(self, spec, surfaces, build, pass_id):
        where = "pass %d" % pass_id
        _known(spec, ("frame", "samples", "cull", "front_ccw", "scissor", "sample_pos", "blend_const",
                      "targets", "depth", "triangles", "random_triangles", "seq_start", "seq_step",
                      "epoch", "submit_idle", "table_moved", "check_epoch", "table_clear", "geometry"), where)
        limits = BUILDS[build]
        self.pass_id = pass_id
        self.width, self.height = (int(v) for v in spec["frame"])
        if not (1 <= self.width <= 16384 and 1 <= self.height <= 16384):
            raise SceneError("%s: frame outside 1 to 16384" % where)
        self.samples = int(spec.get("samples", 1))
        if self.samples not in (1, 2, 4, 8) or self.samples > limits["max_samples"]:
            raise SceneError("%s: %d samples not supported in the %s build" % (where, self.samples, build))
        self.samples_log2 = self.samples.bit_length() - 1
        self.cull = _pick(CULL_MODES, spec.get("cull", "none"), "cull mode")
        self.front_ccw = bool(spec.get("front_ccw", False))
        scissor = spec.get("scissor")
        self.scissor_en = scissor is not None
        self.scissor = tuple(int(v) for v in (scissor or (0, 0, 0, 0)))
        if self.scissor_en:
            sx0, sy0, sx1, sy1 = self.scissor
            if sx0 >= sx1 or sy0 >= sy1 or max(self.scissor) > 16384 or min(self.scissor) < 0:
                raise SceneError("%s: the scissor must be a non-empty rectangle of 0 to 16384" % where)
            self.clip = (max(0, sx0), max(0, sy0), min(self.width, sx1), min(self.height, sy1))
        else:
            self.clip = (0, 0, self.width, self.height)
        default_pos = {1: [[8, 8]], 2: [[4, 4], [12, 12]], 4: [[6, 2], [14, 6], [2, 10], [10, 14]],
                       8: [[9, 5], [7, 11], [13, 9], [5, 3], [3, 13], [1, 7], [11, 15], [15, 1]]}
        self.sample_pos = [tuple(int(c) & 0xF for c in p) for p in spec.get("sample_pos", default_pos[self.samples])]
        if len(self.sample_pos) < self.samples:
            raise SceneError("%s: fewer sample positions than samples" % where)
        self.sample_pos = self.sample_pos[:self.samples]
        self.blend_const = [float_bits(c) for c in spec.get("blend_const", [0.0, 0.0, 0.0, 0.0])]

        self.targets = [Target(t, surfaces, self.samples, i) for i, t in enumerate(spec.get("targets", []))]
        if len(self.targets) > limits["max_targets"]:
            raise SceneError("%s: more targets than the %s build has" % (where, build))
        self.ds = DepthStencil(spec["depth"], surfaces, self.samples) if spec.get("depth") else None
        for att in self.attachments():
            if att.surface.width < self.width or att.surface.height < self.height:
                raise SceneError("%s: surface %s smaller than the frame" % (where, att.surface.name))
        for att in self.attachments():
            loads = [att.load] if att in self.targets else [att.depth_load, att.stencil_load]
            if not att.surface.dump and (LOAD_LOAD in loads or att in self.targets and att.resolve):
                raise SceneError("%s: surface %s is not dumped, so it cannot be loaded or resolved"
                                 % (where, att.surface.name))
        if self.ds and (self.ds.depth_load == LOAD_DONTCARE and self.ds.has_depth and self.ds.depth_test
                        or self.ds.stencil_load == LOAD_DONTCARE and self.ds.has_stencil and self.ds.stencil_test):
            raise SceneError("%s: a test on a don't-care load has no defined result" % where)

        self.tile_w, self.tile_h = self._tile_shape(limits["bank_bytes"], where)
        self.tiles_x = -(-self.width // self.tile_w)
        self.tiles_y = -(-self.height // self.tile_h)
        self.triangles = self._triangles(spec, where)
        # Idle clocks of the software program before this pass is submitted
        idle = spec.get("submit_idle", 0)
        self.submit_idle = int(idle[build] if isinstance(idle, dict) else idle)
        self.epoch = None
        if "epoch" in spec:
            self.epoch = int(str(spec["epoch"]), 16)
            if not 0 < self.epoch < (1 << 32):
                raise SceneError("%s: epoch must be 1 to ffffffff" % where)
        # A new tile-table base written before submission, a read of EPOCH once
        # the pass is done, and the BITMAP-class writes into its context's
        # table while it runs: "none" or "some"
        self.table_moved = bool(spec.get("table_moved", False))
        self.check_epoch = bool(spec.get("check_epoch", False))
        self.table_clear = spec.get("table_clear")
        if self.table_clear not in (None, "none", "some"):
            raise SceneError("%s: table_clear is none or some" % where)
        self.geometry = Geometry(spec.get("geometry", {}), pass_id, len(self.triangles), where)

    def attachments(self):
        return self.targets + ([self.ds] if self.ds else [])

    def _tile_shape(self, bank_bytes, where):
        # Every tile-buffer word is 32 bits, two for RGBA16F
        words = sum(2 if t.fmt == fm.FMT_RGBA16F else 1 for t in self.targets) + (1 if self.ds else 0)
        per_pixel = 4 * words * self.samples
        for tile_w, tile_h in TILE_SHAPES:
            if tile_w * tile_h * per_pixel <= bank_bytes:
                return tile_w, tile_h
        raise SceneError("%s: %d bytes per pixel fit no tile" % (where, per_pixel))

    def _triangles(self, spec, where):
        start = int(spec.get("seq_start", 0))
        step = int(spec.get("seq_step", 1))
        raw = list(spec.get("triangles", []))
        random_spec = spec.get("random_triangles")
        for group in (random_spec if isinstance(random_spec, list) else [random_spec] if random_spec else []):
            raw += random_triangles(group, self.width, self.height)
        triangles = []
        last = -1
        for i, item in enumerate(raw):
            if isinstance(item, dict):
                seq = int(item.get("seq", start + i * step))
                verts = item["v"]
            else:
                seq = start + i * step
                verts = item
            verts = list(verts)
            if len(verts) == 9:
                verts = [verts[0:3], verts[3:6], verts[6:9]]
            if len(verts) != 3 or any(len(v) != 3 for v in verts):
                raise SceneError("%s: triangle %d needs three (x, y, z) vertices" % (where, i))
            if not last < seq < (1 << 24):
                raise SceneError("%s: sequence numbers must increase below 2^24" % where)
            last = seq
            xy = [(fixed_coord(v[0]), fixed_coord(v[1])) for v in verts]
            z = [float_bits(v[2]) for v in verts]
            triangles.append(Triangle(seq, xy, z))
        return triangles


def random_triangles(spec, width, height):
    _known(spec, ("count", "seed", "size", "z", "area"), "random_triangles")
    rng = np.random.default_rng(int(spec.get("seed", 1)))
    count = int(spec["count"])
    low, high = spec.get("size", [1, 32])
    z_low, z_high = spec.get("z", [0.0, 1.0])
    x0, y0, x1, y1 = spec.get("area", [0, 0, width, height])
    result = []
    for _ in range(count):
        cx = rng.uniform(x0, x1)
        cy = rng.uniform(y0, y1)
        size = rng.uniform(low, high)
        verts = []
        for _ in range(3):
            x = round((cx + rng.uniform(-size, size)) * 256) / 256
            y = round((cy + rng.uniform(-size, size)) * 256) / 256
            verts.append([x, y, float(np.float32(rng.uniform(z_low, z_high)))])
        result.append(verts)
    return result


class Geometry:
    """How the geometry stage produces one pass on the page port.

    records_per_page caps the position records in each vertex page.
    pages_ahead asks for that many pages before the first record, or with
    "held" keeps asking one at a time until a request is held on the port.
    pages_after asks for pages in the same way after the first triangles.
    start_after starts the pass once that many triangles of the pass before
    it are written, and the older pass continues after this one's marker.
    hold_marker keeps the marker back until a later request is held or
    retried, and then for that many clocks. The page port's rules still apply, so every
    request is answered in request order.
    """

    def __init__(self, spec, pass_id, triangles, where):
        _known(spec, ("records_per_page", "pages_ahead", "pages_after", "start_after", "hold_marker"),
               where + " geometry")
        self.records_per_page = int(spec.get("records_per_page", 128))
        if not 1 <= self.records_per_page <= 128:
            raise SceneError("%s: records_per_page must be 1 to 128" % where)
        ahead = spec.get("pages_ahead")
        if ahead is not None and ahead != "held" and not (isinstance(ahead, int) and ahead >= 1):
            raise SceneError("%s: pages_ahead is a page count or held" % where)
        self.pages_ahead = ahead
        # [k, n]: n pages asked back to back once the first k triangles are taken
        self.pages_after = spec.get("pages_after")
        if self.pages_after is not None:
            self.pages_after = [int(v) for v in self.pages_after]
            if len(self.pages_after) != 2 or not 0 < self.pages_after[0] <= triangles or self.pages_after[1] < 1:
                raise SceneError("%s: pages_after is a triangle count within the pass and a page count" % where)
        self.start_after = spec.get("start_after")
        if self.start_after is not None and (pass_id == 0 or int(self.start_after) < 0):
            raise SceneError("%s: start_after needs a pass before it and a triangle count" % where)
        self.hold_marker = spec.get("hold_marker")
        if self.hold_marker is not None and int(self.hold_marker) < 0:
            raise SceneError("%s: hold_marker is a clock count" % where)


# -----------------------------------------------------------------------------
# Scene
# -----------------------------------------------------------------------------
class Scene:
    def __init__(self, spec, build):
        _known(spec, ("name", "description", "builds", "heap", "plusargs", "shade_alpha", "shade_discard",
                      "surfaces", "passes", "fence_log_reads", "error", "reset", "fence_cover",
                      "fence_drain", "no_error", "no_rt_traffic", "depth_rejects", "too_small", "counter_clear",
                      "heap_refused", "heap_reinit", "queue_race", "aim"), "scene")
        if build not in BUILDS:
            raise SceneError("unknown build %s" % build)
        self.name = spec["name"]
        self.build = build
        self.builds = spec.get("builds", ["base", "wide"])
        if build not in self.builds:
            raise SceneError("scene %s does not run in the %s build" % (self.name, build))
        self.heap = dict(spec.get("heap", {}))
        _known(self.heap, ("pages", "low_mark", "resume_mark", "vertex_cap", "packed"), "heap")
        self.plusargs = dict(spec.get("plusargs", {}))
        self.shade_alpha = bool(spec.get("shade_alpha", True))
        self.shade_discard = bool(spec.get("shade_discard", False))
        self.fence_log_reads = int(spec.get("fence_log_reads", 16))
        self.surfaces = {name: Surface(name, s) for name, s in spec["surfaces"].items()}
        self.passes = [Pass(p, self.surfaces, build, i) for i, p in enumerate(spec["passes"])]
        if not self.passes:
            raise SceneError("scene has no pass")
        for before, p in zip(self.passes, self.passes[1:]):
            start = p.geometry.start_after
            if start is not None and (before.geometry.start_after is not None or
                                      int(start) > len(before.triangles)):
                raise SceneError("pass %d: start_after must fall within a pass that starts in order"
                                 % p.pass_id)
        self.error = BusError(spec["error"], len(self.passes)) if "error" in spec else None
        self.reset = MidReset(spec["reset"], len(self.passes)) if "reset" in spec else None
        self.too_small = HeapTooSmall(spec["too_small"], len(self.passes)) if "too_small" in spec else None
        self.counter_clear = (CounterClear(spec["counter_clear"], len(self.passes), build)
                              if "counter_clear" in spec else None)
        if sum(item is not None for item in (self.error, self.reset, self.too_small, self.counter_clear)) > 1:
            raise SceneError("a scene has at most one of an error, a reset, a heap-too-small abort and a "
                             "counter clear")
        # The passes aborted, by a bus error or as too small
        self.abort = self.error or self.too_small
        # Clocks from the sixth submission to the first submission of the
        # seventh pass, which meets the bind of the third pass
        self.queue_race = None
        if "queue_race" in spec:
            race = spec["queue_race"]
            _known(race, ("idle", "refused", "after"), "queue_race")
            idle = race["idle"]
            self.queue_race = int(idle[build] if isinstance(idle, dict) else idle)
            # The idle clocks count from the response of one burst instead
            self.queue_race_after = None
            if "after" in race:
                after = race["after"]
                _known(after, ("class", "nth"), "queue_race after")
                self.queue_race_after = (_pick(TRAFFIC_CLASSES, after["class"], "traffic class"),
                                         int(after["nth"]))
            self.queue_race_refused = bool(race.get("refused", True))
            if len(self.passes) != 7 or self.error or self.reset or self.too_small or self.counter_clear:
                raise SceneError("queue_race needs exactly seven passes and no error, reset or counter clear")

        self.aim = Aim(spec["aim"], self.passes, build) if "aim" in spec else None
        if self.aim and self.error:
            raise SceneError("aim: a scene with an injected error has no aimed response")

        # HEAP_PAGES of a first initialization that the block must refuse
        self.heap_refused = spec.get("heap_refused")
        if self.heap_refused is not None and not MAX_HEAP_PAGES < int(self.heap_refused) < 2 * MAX_HEAP_PAGES:
            raise SceneError("heap_refused must be above 2^20 and fit the 21 bits of HEAP_PAGES")
        # HEAP_PAGES of a first initialization, rewritten once the heap is idle
        # and ready, before the initialization that is used
        self.heap_reinit = spec.get("heap_reinit")
        if self.heap_reinit is not None and not 0 < int(self.heap_reinit) <= MAX_HEAP_PAGES:
            raise SceneError("heap_reinit must be 1 to 2^20 pages")
        if self.heap_reinit is not None and self.heap_refused is not None:
            raise SceneError("a scene has at most one of heap_refused and heap_reinit")
        self.fence_cover = list(spec.get("fence_cover", []))
        self.no_error = bool(spec.get("no_error", False))
        self.no_rt_traffic = bool(spec.get("no_rt_traffic", False))
        self.depth_rejects = spec.get("depth_rejects")
        if self.depth_rejects not in (None, "exact", "nonzero"):
            raise SceneError("depth_rejects is exact or nonzero")
        drain = spec.get("fence_drain", {})
        _known(drain, ("every", "times"), "fence_drain")
        self.drain_every = int(drain.get("every", 0))
        self.drain_times = int(drain.get("times", 0))
        # NAME@PASS asks for the case in that pass alone
        for name in self.fence_cover:
            if "@" in name and not (name.split("@")[1].isdigit() and int(name.split("@")[1]) < len(self.passes)):
                raise SceneError("fence cover %s names no pass of the scene" % name)
        unknown = {name.split("@")[0] for name in self.fence_cover} - set(FENCE_COVERS)
        if unknown:
            raise SceneError("unknown fence cover(s) %s" % ", ".join(sorted(unknown)))

    def first_counted(self):
        """First pass whose render-target bytes the counters hold at the end."""
        if self.abort:
            return self.abort.last + 1
        if self.counter_clear:
            return self.counter_clear.pass_id + 1
        return 0

    def settle_heap(self, pages, vertex_cap):
        """Decide from the heap accounting which passes abort as too small, and check the scene's declaration.

        Raises SceneError when the model decides differently from the
        scene, or cannot decide a pass that the scene declares.
        """
        verdicts = [too_small_verdict(p, pages, vertex_cap) for p in self.passes]
        declared = self.too_small.passes if self.too_small else []
        for p, (verdict, cut) in zip(self.passes, verdicts):
            if p.pass_id in declared:
                if verdict != "abort":
                    raise SceneError("too_small: pass %d %s at %d pages" % (p.pass_id, {
                        "complete": "cannot abort as too small, as the heap is at least HEAP_MIN",
                        "open": "may or may not abort as too small, which the model cannot decide"}[verdict],
                        pages))
                self.too_small.cut = cut
            elif verdict == "abort":
                raise SceneError("pass %d must abort as too small at %d pages, and the scene does not "
                                 "declare it" % (p.pass_id, pages))
            elif self.too_small and verdict != "complete":
                raise SceneError("too_small: pass %d is below HEAP_MIN, so the model cannot decide whether "
                                 "it renders" % p.pass_id)


# -----------------------------------------------------------------------------
# Errors, resets and fence covers
# -----------------------------------------------------------------------------
TRAFFIC_CLASSES = {"list_write": 0, "heap": 1, "list_read": 2, "vertex": 3,
                   "bitmap": 4, "rt_load": 5, "rt_store": 6}
RESPONSES = {"slverr": 2, "decerr": 3}
FENCE_COVERS = ("any", "first", "last", "after_last", "multi_tile", "both_contexts", "repeat")


class BusError:
    """One error response that aborts the passes listed, which run without earlier passes."""

    def __init__(self, spec, passes):
        _known(spec, ("class", "nth", "after_heap_init", "resp", "beat", "pass", "next_bound"), "error")
        self.traffic_class = _pick(TRAFFIC_CLASSES, spec["class"], "traffic class")
        self.nth = int(spec.get("nth", 1))
        self.after_heap_init = bool(spec.get("after_heap_init", False))
        self.resp = _pick(RESPONSES, spec.get("resp", "slverr"), "error response")
        # The one read beat that carries the error, the others OKAY, or every beat
        self.beat = int(spec["beat"]) if "beat" in spec else None
        if self.beat is not None and self.beat < 0:
            raise SceneError("error: beat counts from 0")
        aborted = spec.get("pass", 0)
        self.passes = sorted(int(v) for v in (aborted if isinstance(aborted, list) else [aborted]))
        # The clean pass is submitted with the aborted ones, so it waits bound in the other context
        self.next_bound = bool(spec.get("next_bound", False))
        self.pass_id = self.passes[0]
        self.last = self.passes[-1]
        if self.passes != list(range(self.pass_id, self.last + 1)):
            raise SceneError("error: the aborted passes must be consecutive")
        if self.nth < 1 or not 0 <= self.pass_id <= self.last < passes - 1:
            raise SceneError("error: nth from 1, and a clean pass must follow the aborted ones")
        if self.next_bound and (self.traffic_class == TRAFFIC_CLASSES["heap"] or self.pass_id != self.last):
            raise SceneError("error: next_bound needs one aborted pass and an error that aborts only its owner")


class Aim:
    """A response held until a chosen clock after one triangle beat is taken.

    The memory model holds the response of the nth burst of a class, the
    geometry model presents the triangle only once that burst awaits its
    response, and the response is sent exactly delay clocks after the
    triangle input takes the beat. The delay may be given per build.
    """

    def __init__(self, spec, passes, build):
        _known(spec, ("class", "nth", "pass", "triangle", "delay", "quads"), "aim")
        self.traffic_class = _pick(TRAFFIC_CLASSES, spec["class"], "traffic class")
        self.nth = int(spec["nth"])
        pass_id = int(spec["pass"])
        if not 0 <= pass_id < len(passes) or self.nth < 1:
            raise SceneError("aim: pass outside the scene or nth below 1")
        count = len(passes[pass_id].triangles)
        index = int(spec.get("triangle", -1))
        index = index + count if index < 0 else index
        if not 0 <= index < count:
            raise SceneError("aim: pass %d has no triangle %s" % (pass_id, spec.get("triangle")))
        # Beats taken before it, each pass ending in its marker
        self.beat = sum(len(p.triangles) + 1 for p in passes[:pass_id]) + index + 1
        delay = spec["delay"]
        self.delay = int(delay[build] if isinstance(delay, dict) else delay)
        if self.delay < 0:
            raise SceneError("aim: negative delay")
        # Quads that must be issued while the response is held
        self.quads = int(spec.get("quads", 0))


class CounterClear:
    """A counter clear written in the render of one pass, after the last submission and idle clocks.

    The clear must move no render-target byte of that pass out of the count,
    so the pass moves none at all, and its own rejections are all counted
    before the clear. The idle count may be given per build.
    """

    def __init__(self, spec, passes, build):
        _known(spec, ("pass", "idle", "before_last"), "counter_clear")
        self.pass_id = int(spec.get("pass", 0))
        # The clear falls before the pass's last rejection, so some of its
        # rejections count after it, which the model cannot say how many
        self.before_last = bool(spec.get("before_last", False))
        idle = spec["idle"]
        self.idle = int(idle[build] if isinstance(idle, dict) else idle)
        if not 0 <= self.pass_id < passes - 1 or self.idle < 0:
            raise SceneError("counter_clear: a counted pass must follow the cleared one, and idle is not negative")


class HeapTooSmall:
    """A pass that the model decides must abort with the heap-too-small error, followed by a clean pass."""

    def __init__(self, spec, passes):
        _known(spec, ("pass",), "too_small")
        self.pass_id = int(spec.get("pass", 0))
        self.passes = [self.pass_id]
        self.last = self.pass_id
        # Sequence number of the first triangle that cannot fit, set by Scene.settle_heap
        self.cut = None
        if not 0 <= self.pass_id < passes - 1:
            raise SceneError("too_small: a clean pass must follow the aborted one")


def heap_min(p, vertex_cap):
    """HEAP_MIN of passes section 5.9 for one pass, from the tiles of its scissor rectangle."""
    x0, y0, x1, y1 = p.clip
    tiles = (-(-x1 // p.tile_w) - x0 // p.tile_w) * (-(-y1 // p.tile_h) - y0 // p.tile_h)
    return -(-tiles // 64) + 2 * vertex_cap + 3


def too_small_verdict(p, pages, vertex_cap):
    """("abort", seq), ("complete", None) or ("open", None) for a pass on a heap of pages.

    Every tile a triangle touches takes a chunk of its own after a flush,
    because the epoch advances, and a page holds 64 chunks. The binning
    context keeps at least the page that holds N's record. A triangle that
    needs more list pages than the rest of the heap never commits, so every
    fence of its pass has N at or below it, and its replay after the flush
    empties the stack while low_mark_off is set: the pass aborts as too
    small (passes sections 5.3 and 5.4). At HEAP_MIN or above no pass aborts
    (section 5.9). Between the two the outcome depends on the vertex pages
    that the geometry stage holds, which the model does not know.
    """
    for tri in p.triangles:
        if tri.culled_by_mode(p.cull) or tri.pixel_box(p.clip) is None:
            continue
        tiles = len(tri.tiles(p.clip, p.tile_w, p.tile_h)[0])
        if -(-tiles // 64) > pages - 1:
            return "abort", tri.seq
    if pages >= heap_min(p, vertex_cap):
        return "complete", None
    return "open", None


RESET_PORTS = ("apb", "tri", "page", "shader", "axi_read", "axi_write", "every_read", "every_write")
FIRST_PORTS = ("apb", "tri", "page", "shader")


class MidReset:
    """A reset after pass after_pass is done, or idle clocks after it is submitted.

    With final_of the idle clocks count from the start of that pass's final
    render instead, and with wait flush from the start of the first partial
    render. With wait init the reset falls during heap initialization, before
    any pass is submitted.

    With in_access the reset falls inside an APB read of STATUS. busy names
    the ports that must have a transfer open at the reset, and first those
    that must present a transfer in the first clock out of reset. With
    check_state the program reads the reset values of the status, counter and
    context registers before it initializes the heap again.
    """

    def __init__(self, spec, passes):
        spec = dict(spec)
        if spec.get("wait") == "init":
            spec.setdefault("after_pass", 0)
        _known(spec, ("after_pass", "wait", "idle", "cycles", "in_access", "check_state", "busy", "first",
                      "final_of"), "reset")
        self.after_pass = int(spec["after_pass"])
        self.submitted = [] if str(spec.get("wait", "done")).lower() == "init" else list(range(self.after_pass + 1))
        self.wait = str(spec.get("wait", "done")).lower()
        self.idle = int(spec.get("idle", 0))
        self.cycles = int(spec.get("cycles", 16))
        self.in_access = bool(spec.get("in_access", False))
        self.check_state = spec.get("check_state", False)
        if self.check_state not in (False, True, "zero"):
            raise SceneError("reset: check_state is true, false or zero")
        self.busy = [str(v) for v in spec.get("busy", [])]
        self.first = [str(v) for v in spec.get("first", [])]
        self.final_of = spec.get("final_of")
        if self.final_of is not None and not 0 <= int(self.final_of) <= self.after_pass:
            raise SceneError("reset: final_of names a pass submitted before the reset")
        unknown = set(self.busy) - set(RESET_PORTS) | set(self.first) - set(FIRST_PORTS)
        if unknown:
            raise SceneError("reset: unknown port(s) %s" % ", ".join(sorted(unknown)))
        if self.wait not in ("done", "submitted", "flush", "init") or not 0 <= self.after_pass < passes:
            raise SceneError("reset: wait is done, submitted, flush or init, after a pass of the scene")
        if self.wait != "done" and self.after_pass >= 4:
            raise SceneError("reset: at most four passes can be in flight at the reset")
        if self.cycles < 1:
            raise SceneError("reset: at least one cycle")


def load(path, build):
    with open(path) as handle:
        spec = json.load(handle)
    return Scene(spec, build)
