# =============================================================================
# render.py : pass rendering, load, store, resolve and byte count
# =============================================================================
import numpy as np

from . import bounds
from . import formats as fm
from . import fp
from . import shade
from .scene import LOAD_CLEAR, LOAD_DONTCARE, LOAD_LOAD, STORE_DONTCARE, STORE_RESOLVE, STORE_STORE

D24_DEPTH_BYTES = np.array([True, True, True, False])
D24_STENCIL_BYTES = np.array([False, False, False, True])


class Memory:
    """Bytes of every surface with a defined flag per byte.

    The untouched tiles of a final render are kept as tile fills, so that a
    frame of 16384x16384 needs no surface-sized write. Reading ``data`` or
    ``defined`` applies the fills, and ``row`` applies them to one row only.
    """

    def __init__(self, scene):
        self._data = {}
        self._defined = {}
        self.fills = {}
        for name, surface in scene.surfaces.items():
            self._data[name], self._defined[name] = surface.initial()
            self.fills[name] = []

    @property
    def data(self):
        self.materialize()
        return self._data

    @property
    def defined(self):
        self.materialize()
        return self._defined

    def materialize(self, names=None):
        for name in self.fills if names is None else names:
            fills = self.fills[name]
            if not fills:
                continue
            data, defined = self._data[name], self._defined[name]
            for y in range(data.shape[0]):
                for fill in fills:
                    fill.apply_row(y, data[y], defined[y])
            fills.clear()

    def arrays(self, name):
        """Bytes and defined flags of one surface, with its fills applied."""
        self.materialize([name])
        return self._data[name], self._defined[name]

    def row(self, name, y):
        """Copies of one row's bytes and defined flags, with the fills applied."""
        data, defined = self._data[name][y].copy(), self._defined[name][y].copy()
        for fill in self.fills[name]:
            fill.apply_row(y, data, defined)
        return data, defined


class TileFill:
    """The same bytes stored into every sample of a set of tiles.

    ``write`` marks the bytes of a sample that take ``pattern`` and become
    defined, ``undefine`` those that become undefined, and every other byte
    keeps its value.
    """

    def __init__(self, render_pass, bpp, plain, pattern, write, undefine):
        p = render_pass
        self.width, self.height = p.width, p.height
        self.tile_w, self.tile_h = p.tile_w, p.tile_h
        self.pixel_bytes = p.samples * bpp
        self.plain = plain
        self.pattern = np.tile(pattern, self.width * p.samples)
        self.write = np.tile(write, self.width * p.samples)
        self.undefine = np.tile(undefine, self.width * p.samples)

    def apply_row(self, y, data, defined):
        if y >= self.height:
            return
        pixels = np.repeat(self.plain[y // self.tile_h], self.tile_w)[:self.width]
        if not pixels.any():
            return
        chosen = np.repeat(pixels, self.pixel_bytes)
        end = chosen.size
        write = chosen & self.write
        data[:end] = np.where(write, self.pattern, data[:end])
        defined[:end] |= write
        defined[:end] &= ~(chosen & self.undefine)


class Counters:
    def __init__(self):
        self.read_bytes = 0
        self.write_bytes = 0
        self.renders = 0
        self.flushes = 0
        self.depth_rejects = 0
        self.cleared_rejects = 0


def compare(func, new, stored):
    shape = np.broadcast(new, stored).shape
    if func == 0:
        return np.zeros(shape, dtype=bool)
    if func == 7:
        return np.ones(shape, dtype=bool)
    with np.errstate(invalid="ignore"):
        return {1: new < stored, 2: new == stored, 3: new <= stored,
                4: new > stored, 5: new != stored, 6: new >= stored}[func]


def stencil_op(op, stored, ref):
    stored = stored.astype(np.int64)
    return {0: stored, 1: np.zeros_like(stored), 2: np.full_like(stored, ref),
            3: np.minimum(stored + 1, 255), 4: np.maximum(stored - 1, 0), 5: 255 - stored,
            6: (stored + 1) & 0xFF, 7: (stored - 1) & 0xFF}[op]


# -----------------------------------------------------------------------------
# Blending
# -----------------------------------------------------------------------------
def _one_minus(value):
    return fp.fadd(fp.ONE, fp.neg(value))


def _factor(code, channel, src, dst, const):
    alpha = channel == 3
    shape = src.shape[:-1]

    def pick(values):
        return values[..., 3] if alpha else values[..., channel]

    if code == 0:
        return np.zeros(shape, np.uint32)
    if code == 1:
        return np.full(shape, fp.ONE, np.uint32)
    if code in (2, 3):
        value = pick(src)
    elif code in (4, 5):
        value = pick(dst)
    elif code in (6, 7):
        value = src[..., 3]
    elif code in (8, 9):
        value = dst[..., 3]
    elif code in (10, 11):
        value = np.full(shape, const[3] if alpha else const[channel], np.uint32)
    elif code in (12, 13):
        value = np.full(shape, const[3], np.uint32)
    elif code == 14:
        if alpha:
            return np.full(shape, fp.ONE, np.uint32)
        return fp.fmin(src[..., 3], _one_minus(dst[..., 3]))
    else:
        raise ValueError("blend factor %d" % code)
    return _one_minus(value) if code % 2 == 1 else value


def blend(target, src, dst, const):
    out = np.empty(src.shape, dtype=np.uint32)
    for c in range(4):
        if c < 3:
            sf, df, op = target.src_rgb, target.dst_rgb, target.op_rgb
        else:
            sf, df, op = target.src_alpha, target.dst_alpha, target.op_alpha
        s, d = src[..., c], dst[..., c]
        if op == 3:
            out[..., c] = fp.fmin(s, d)
        elif op == 4:
            out[..., c] = fp.fmax(s, d)
        else:
            ts = fp.fmul(s, _factor(sf, c, src, dst, const))
            td = fp.fmul(d, _factor(df, c, src, dst, const))
            if op == 0:
                out[..., c] = fp.fadd(ts, td)
            elif op == 1:
                out[..., c] = fp.fadd(ts, fp.neg(td))
            elif op == 2:
                out[..., c] = fp.fadd(td, fp.neg(ts))
            else:
                raise ValueError("blend op %d" % op)
    return out


def resolve_pixels(fmt, samples):
    """Box resolve of stored samples (h, w, S, bpp) to one word per pixel."""
    values = fm.decode(fmt, samples)
    level = [values[..., s, :] for s in range(values.shape[2])]
    while len(level) > 1:
        level = [fp.fadd(level[i], level[i + 1]) for i in range(0, len(level), 2)]
    scale = fp.bits(1.0 / values.shape[2])
    return fm.encode(fmt, fp.fmul(level[0], scale))


# -----------------------------------------------------------------------------
# Pass
# -----------------------------------------------------------------------------
class PassRenderer:
    """Renders one pass into memory, given the fence points reported for it.

    The frame-sized buffers stand in for the tile buffer: a render loads and
    stores only the tiles it visits, and conservative binning keeps every
    covered sample of a rendered triangle inside a visited tile.
    """

    def __init__(self, scene, render_pass, memory, counters):
        self.scene = scene
        self.p = render_pass
        self.memory = memory
        self.counters = counters
        p = render_pass
        self.buffers = []
        for att in p.attachments():
            shape = (p.height, p.width, p.samples, att.bpp)
            self.buffers.append([np.zeros(shape, np.uint8), np.zeros(shape, bool)])
        self.bins = []
        for tri in p.triangles:
            if tri.culled_by_mode(p.cull) or tri.pixel_box(p.clip) is None:
                self.bins.append(None)
                continue
            tx, ty = tri.tiles(p.clip, p.tile_w, p.tile_h)
            self.bins.append(set((ty * p.tiles_x + tx).tolist()))
        self.stored = set()

    # -------------------------------------------------------------------------
    # Tile load and store
    # -------------------------------------------------------------------------
    def _tile_rect(self, tile):
        p = self.p
        tx, ty = tile % p.tiles_x, tile // p.tiles_x
        x0, y0 = tx * p.tile_w, ty * p.tile_h
        return x0, y0, min(x0 + p.tile_w, p.width), min(y0 + p.tile_h, p.height)

    def _memory_view(self, surface, x0, y0, x1, y1, samples):
        """Views of a surface rectangle as (h, w, S, bpp)."""
        name = surface.name
        cols = slice(x0 * samples * surface.bpp, x1 * samples * surface.bpp)
        shape = (y1 - y0, x1 - x0, samples, surface.bpp)
        # Assigning shape refuses to copy, so writes always reach memory
        all_data, all_defined = self.memory.arrays(name)
        data = all_data[y0:y1, cols].view()
        defined = all_defined[y0:y1, cols].view()
        data.shape = shape
        defined.shape = shape
        return data, defined

    def _load_actions(self, att, reload):
        """Per-byte action masks (read, clear, undefined) and bytes read per sample."""
        n = att.bpp
        if reload:
            return np.ones(n, bool), np.zeros(n, bool), np.zeros(n, bool), n
        if att in self.p.targets:
            parts = [(np.ones(n, bool), att.load)]
        elif att.fmt == fm.DS_D24S8:
            parts = [(D24_DEPTH_BYTES, att.depth_load), (D24_STENCIL_BYTES, att.stencil_load)]
        elif att.fmt == fm.DS_S8:
            parts = [(np.ones(n, bool), att.stencil_load)]
        else:
            parts = [(np.ones(n, bool), att.depth_load)]
        read = any(action == LOAD_LOAD for _, action in parts)
        clear = np.zeros(n, bool)
        undefined = np.zeros(n, bool)
        for mask, action in parts:
            clear |= mask & (action == LOAD_CLEAR)
            undefined |= mask & (action == LOAD_DONTCARE)
        return np.full(n, read), clear, undefined, (n if read else 0)

    def _clear_bytes(self, att):
        if att in self.p.targets:
            return fm.from_word(np.uint64(att.clear), att.bpp)
        word = 0
        if att.has_depth:
            word = int(fm.depth_from_f32(att.fmt, att.clear_depth))
        if att.fmt == fm.DS_D24S8:
            word |= att.clear_stencil << 24
        elif att.fmt == fm.DS_S8:
            word = att.clear_stencil
        return fm.from_word(np.uint64(word), att.bpp)

    def load_tile(self, tile, reload):
        p = self.p
        x0, y0, x1, y1 = self._tile_rect(tile)
        pixels = (x1 - x0) * (y1 - y0)
        for att, (data, defined) in zip(p.attachments(), self.buffers):
            read, clear, undefined, read_bytes = self._load_actions(att, reload)
            region = (slice(y0, y1), slice(x0, x1))
            if read_bytes:
                mem_data, mem_defined = self._memory_view(att.surface, x0, y0, x1, y1, p.samples)
                data[region] = mem_data
                defined[region] = mem_defined
                self.counters.read_bytes += pixels * p.samples * read_bytes
            clear_value = self._clear_bytes(att)
            data[region] = np.where(clear, clear_value, data[region])
            defined[region] = np.where(clear, True, defined[region])
            defined[region] = np.where(undefined | ~(read | clear), False, defined[region])

    def store_tile(self, tile, final):
        p = self.p
        x0, y0, x1, y1 = self._tile_rect(tile)
        pixels = (x1 - x0) * (y1 - y0)
        for att, (data, defined) in zip(p.attachments(), self.buffers):
            region = (slice(y0, y1), slice(x0, x1))
            strobes = np.ones(att.bpp, bool)
            if final:
                if att in p.targets:
                    if att.store == STORE_RESOLVE:
                        self._resolve(att, region, x0, y0, x1, y1)
                        continue
                    strobes[:] = att.store == STORE_STORE
                elif att.fmt == fm.DS_D24S8:
                    strobes = ((D24_DEPTH_BYTES & (att.depth_store == STORE_STORE))
                               | (D24_STENCIL_BYTES & (att.stencil_store == STORE_STORE)))
                elif att.fmt == fm.DS_S8:
                    strobes[:] = att.stencil_store == STORE_STORE
                else:
                    strobes[:] = att.depth_store == STORE_STORE
            if not strobes.any():
                continue
            mem_data, mem_defined = self._memory_view(att.surface, x0, y0, x1, y1, p.samples)
            mem_data[...] = np.where(strobes, data[region], mem_data)
            mem_defined[...] = np.where(strobes, defined[region], mem_defined)
            self.counters.write_bytes += pixels * p.samples * int(strobes.sum())

    def _resolve(self, att, region, x0, y0, x1, y1):
        data, defined = self.buffers[self.p.targets.index(att)]
        word = resolve_pixels(att.fmt, data[region])
        target, target_defined = self._memory_view(att.resolve, x0, y0, x1, y1, 1)
        target[:, :, 0, :] = fm.from_word(word, att.bpp)
        target_defined[:, :, 0, :] = defined[region].all(axis=(2, 3))[..., None]
        self.counters.write_bytes += (x1 - x0) * (y1 - y0) * att.bpp

    # -------------------------------------------------------------------------
    # Triangles
    # -------------------------------------------------------------------------
    def draw(self, tri):
        p = self.p
        px0, py0, px1, py1 = tri.pixel_box(p.clip)
        big_x, big_y = tri.sample_grid(px0, py0, px1 + 1, py1 + 1, p.sample_pos)
        covered = tri.coverage(big_x, big_y)
        if not covered.any():
            return

        # Work on the covered samples only, as flat vectors
        iy, ix, isample = np.nonzero(covered)
        ys, xs = iy + py0, ix + px0
        where = (ys, xs, isample)
        discard = shade.discarded(p.pass_id, tri.seq, xs, ys, self.scene.shade_discard)
        late = p.ds is not None and p.ds.late
        active = ~discard if late else np.ones(xs.shape, bool)
        passed, unknown = self._depth_stencil(tri, where, active, big_x[iy, ix, isample], big_y[iy, ix, isample])
        colour_mask = active & passed & ~discard

        for index, target in enumerate(p.targets):
            self._write_colour(index, target, tri, where, colour_mask, active & unknown)

    def _depth_stencil(self, tri, where, active, big_x, big_y):
        p = self.p
        ds = p.ds
        shape = active.shape
        if ds is None or not ((ds.has_depth and ds.depth_test) or (ds.has_stencil and ds.stencil_test)):
            return np.ones(shape, bool), np.zeros(shape, bool)
        data, defined = self.buffers[-1]
        sample_data = data[where]
        sample_defined = defined[where]
        word = fm.to_word(sample_data)
        unknown = np.zeros(shape, bool)

        stencil_pass = np.ones(shape, bool)
        depth_pass = np.ones(shape, bool)
        use_stencil = ds.has_stencil and ds.stencil_test
        use_depth = ds.has_depth and ds.depth_test
        shift = 24 if ds.fmt == fm.DS_D24S8 else 0
        face = ds.back if tri.back_face(p.front_ccw) else ds.front
        if use_stencil:
            stencil = ((word >> np.uint64(shift)) & np.uint64(0xFF)).astype(np.int64)
            stencil_pass = compare(face.func, face.ref & face.read_mask, stencil & face.read_mask)
            unknown |= ~sample_defined[:, 3 if ds.fmt == fm.DS_D24S8 else 0]
        if use_depth:
            z = tri.depth(big_x, big_y)
            new = fm.depth_from_f32(ds.fmt, z)
            if ds.fmt == fm.DS_D32F:
                depth_pass = compare(ds.depth_func, fp.as_float(new.astype(np.uint32)),
                                     fp.as_float((word & np.uint64(0xFFFFFFFF)).astype(np.uint32)))
            else:
                stored_depth = word & np.uint64(0xFFFFFF if ds.fmt == fm.DS_D24S8 else 0xFFFF)
                depth_pass = compare(ds.depth_func, new, stored_depth)
            depth_bytes = 3 if ds.fmt == fm.DS_D24S8 else ds.bpp
            unknown |= ~sample_defined[:, :depth_bytes].all(axis=-1)

        new_word = word.copy()
        if use_depth and ds.depth_write:
            write = active & stencil_pass & depth_pass
            merged = (word & np.uint64(0xFF000000)) | new if ds.fmt == fm.DS_D24S8 else new
            new_word = np.where(write, merged, new_word)
        if use_stencil:
            results = [stencil_op(op, stencil, face.ref) for op in (face.fail, face.zfail, face.zpass)]
            result = np.where(~stencil_pass, results[0], np.where(~depth_pass, results[1], results[2]))
            updated = (stencil & ~face.write_mask & 0xFF) | (result & face.write_mask)
            cleared = new_word & ~np.uint64(0xFF << shift)
            new_word = np.where(active, cleared | (updated.astype(np.uint64) << np.uint64(shift)), new_word)

        unknown &= active
        data[where] = fm.from_word(new_word, ds.bpp)
        defined[where] = np.where(unknown[:, None], False, sample_defined)
        return stencil_pass & depth_pass, unknown

    def _write_colour(self, index, target, tri, where, mask, unknown):
        p = self.p
        data, defined = self.buffers[index]
        lanes = np.nonzero(mask | unknown)[0]
        if lanes.size == 0:
            return
        mask, unknown = mask[lanes], unknown[lanes]
        where = tuple(w[lanes] for w in where)
        ys, xs, _ = where
        sample_data = data[where]
        sample_defined = defined[where]
        src = shade.colour(p.pass_id, tri.seq, index, xs, ys, self.scene.shade_alpha)
        result_defined = np.ones(mask.shape, bool)
        if target.blend:
            dst = fm.decode(target.fmt, sample_data)
            result = blend(target, src, dst, p.blend_const)
            result_defined = sample_defined.all(axis=-1)
        else:
            result = src
        word = fm.encode(target.fmt, result)
        keep = np.uint64(((1 << (8 * target.bpp)) - 1) & ~fm.write_bits(target.fmt, target.write_mask))
        merged = (fm.to_word(sample_data) & keep) | (word & ~keep)
        data[where] = np.where(mask[:, None], fm.from_word(merged, target.bpp), sample_data)

        # A fully written byte takes the result's state, a partly written one keeps the worse
        written_bytes = fm.from_word(np.uint64(fm.write_bits(target.fmt, target.write_mask)), target.bpp)
        full = written_bytes == 0xFF
        partial = (written_bytes != 0) & ~full
        state = np.where(full, result_defined[:, None], sample_defined)
        state = np.where(partial, sample_defined & result_defined[:, None], state)
        state = np.where(mask[:, None], state, sample_defined)
        defined[where] = np.where(unknown[:, None] & (written_bytes != 0), False, state)

    # -------------------------------------------------------------------------
    # Renders
    # -------------------------------------------------------------------------
    def render(self, low, high, final):
        p = self.p
        chosen = [i for i, tri in enumerate(p.triangles)
                  if self.bins[i] is not None and low <= tri.seq < high]
        touched = set().union(*[self.bins[i] for i in chosen]) if chosen else set()
        plain = None
        if not final:
            visit = sorted(touched)
        elif self._final_moves_nothing():
            # A tile without primitives or a stored bit neither reads nor
            # writes, so only the others are worked through
            visit = sorted(touched | self.stored)
        elif self._plain_in_bulk():
            # A tile without primitives or a stored bit stores what its load
            # action gives, the same for every such tile
            visit = sorted(touched | self.stored)
            plain = np.ones((p.tiles_y, p.tiles_x), bool)
            for tile in visit:
                plain[tile // p.tiles_x, tile % p.tiles_x] = False
        else:
            visit = range(p.tiles_x * p.tiles_y)
        for tile in visit:
            self.load_tile(tile, tile in self.stored)
        self._depth_bounds(visit, chosen)
        for i in chosen:
            self.draw(p.triangles[i])
        for tile in visit:
            self.store_tile(tile, final)
            if not final:
                self.stored.add(tile)
        if plain is not None:
            self._plain_tiles(plain)
        self.counters.renders += 1
        # FLUSHES counts a partial render at its first tile
        if not final and visit:
            self.counters.flushes += 1

    def _plain_in_bulk(self):
        """No attachment of the pass resolves, so a plain tile's store needs no arithmetic."""
        return all(att not in self.p.targets or att.store != STORE_RESOLVE for att in self.p.attachments())

    def _plain_tiles(self, plain):
        """Load and final store of the tiles that no primitive touched and that were never stored."""
        p = self.p
        widths = np.minimum(p.tile_w, p.width - p.tile_w * np.arange(p.tiles_x))
        heights = np.minimum(p.tile_h, p.height - p.tile_h * np.arange(p.tiles_y))
        pixels = int((plain * np.outer(heights, widths)).sum())
        for att in p.attachments():
            read, clear, undefined, read_bytes = self._load_actions(att, False)
            strobes = self._final_strobes(att)
            self.counters.read_bytes += pixels * p.samples * read_bytes
            self.counters.write_bytes += pixels * p.samples * int(strobes.sum())
            # A loaded byte is stored back unchanged
            write = strobes & clear
            undefine = strobes & (undefined | ~(read | clear))
            if write.any() or undefine.any():
                self.memory.fills[att.surface.name].append(
                    TileFill(p, att.bpp, plain, self._clear_bytes(att), write, undefine))

    def _final_strobes(self, att):
        """Bytes of a sample that the final store writes, for every action but resolve."""
        p = self.p
        if att in p.targets:
            return np.full(att.bpp, att.store == STORE_STORE)
        if att.fmt == fm.DS_D24S8:
            return ((D24_DEPTH_BYTES & (att.depth_store == STORE_STORE))
                    | (D24_STENCIL_BYTES & (att.stencil_store == STORE_STORE)))
        if att.fmt == fm.DS_S8:
            return np.full(att.bpp, att.stencil_store == STORE_STORE)
        return np.full(att.bpp, att.depth_store == STORE_STORE)

    def _depth_bounds(self, visit, chosen):
        """Quads rejected on the per-tile depth bounds, counted from the loaded tiles.

        Only scenes that read the counter are counted, as the walk costs time.
        """
        p = self.p
        if not getattr(self.scene, "depth_rejects", None):
            return
        flags = {i: bounds.rejecting(p, p.triangles[i]) for i in chosen}
        if not any(flags.values()):
            return
        for tile in visit:
            tile_bounds = bounds.TileBounds(self, tile)
            reload = tile in self.stored
            tile_bounds.load(not reload and p.ds.depth_load == LOAD_DONTCARE)
            for i in chosen:
                if tile in self.bins[i]:
                    tile_bounds.primitive(p.triangles[i], flags[i])
            self.counters.depth_rejects += tile_bounds.rejected

    def _final_moves_nothing(self):
        """No attachment loads from memory or writes at the final store."""
        for att in self.p.attachments():
            if att in self.p.targets:
                if att.load == LOAD_LOAD or att.store != STORE_DONTCARE:
                    return False
            elif LOAD_LOAD in (att.depth_load, att.stencil_load) or \
                    STORE_STORE in (att.depth_store, att.stencil_store):
                return False
        return True

    def run(self, fences, conservative=True):
        low = 0
        for fence in fences:
            self.render(low, fence, final=False)
            low = fence
        self.render(low, 1 << 24, final=True)
        if conservative:
            self._mark_flush_writes()

    def _mark_flush_writes(self):
        """Leave undefined every byte that only a partial store may have written."""
        p = self.p
        for att in p.attachments():
            if att in p.targets:
                unwritten = np.full(att.bpp, att.store != STORE_STORE)
            elif att.fmt == fm.DS_D24S8:
                unwritten = ((D24_DEPTH_BYTES & (att.depth_store != STORE_STORE))
                             | (D24_STENCIL_BYTES & (att.stencil_store != STORE_STORE)))
            elif att.fmt == fm.DS_S8:
                unwritten = np.full(att.bpp, att.stencil_store != STORE_STORE)
            else:
                unwritten = np.full(att.bpp, att.depth_store != STORE_STORE)
            if unwritten.any() and att.surface.dump:
                _, mem_defined = self._memory_view(att.surface, 0, 0, p.width, p.height, p.samples)
                mem_defined[...] &= ~unwritten


def run_scene(scene, fences_by_pass=None, conservative=True):
    """Render every pass in order. Returns (memory, counters)."""
    memory = Memory(scene)
    counters = Counters()
    fences_by_pass = fences_by_pass or {}
    for render_pass in scene.passes:
        fences = fences_by_pass.get(render_pass.pass_id, [])
        PassRenderer(scene, render_pass, memory, counters).run(fences, conservative)
    return memory, counters
