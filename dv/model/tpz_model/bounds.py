# =============================================================================
# bounds.py : per-tile depth bounds and the rejected-quad count
# =============================================================================
import numpy as np

from . import formats as fm
from . import fp

CMP_NEVER, CMP_LESS, CMP_EQUAL, CMP_LEQUAL, CMP_GREATER, CMP_NOTEQUAL, CMP_GEQUAL, CMP_ALWAYS = range(8)
SOP_KEEP = 0

DEPTH_MASK = {fm.DS_D16: 0xFFFF, fm.DS_D24S8: 0xFFFFFF, fm.DS_D32F: 0xFFFFFFFF}

# Quad group in pixels, by build
GROUP = {"base": (2, 2), "wide": (4, 2)}

WIDENS_MIN = (CMP_LESS, CMP_LEQUAL, CMP_NOTEQUAL, CMP_ALWAYS)
WIDENS_MAX = (CMP_GREATER, CMP_GEQUAL, CMP_NOTEQUAL, CMP_ALWAYS)
TIGHTENS_MAX = (CMP_LESS, CMP_LEQUAL)
TIGHTENS_MIN = (CMP_GREATER, CMP_GEQUAL)


def depth_values(fmt, words):
    """Stored depth words as comparable numbers: integers, or flushed binary32 as float64."""
    words = np.asarray(words, dtype=np.uint64) & np.uint64(DEPTH_MASK[fmt])
    if fmt == fm.DS_D32F:
        return fp.as_float(words.astype(np.uint32)).astype(np.float64)
    return words.astype(np.float64)


def fails_on_bounds(func, z, low, high):
    """Samples that would fail the depth test against every value from low to high."""
    with np.errstate(invalid="ignore"):
        if func == CMP_LESS:
            return ~(z < high)
        if func == CMP_LEQUAL:
            return ~(z <= high)
        if func == CMP_GREATER:
            return ~(z > low)
        if func == CMP_GEQUAL:
            return ~(z >= low)
        if func == CMP_EQUAL:
            return ~(z >= low) | ~(z <= high)
        if func == CMP_NOTEQUAL:
            return np.full(z.shape, low == high) & (z == low)
    return np.zeros(z.shape, bool)


class TileBounds:
    """Bounds of one tile in one render, from its load to its last primitive."""

    def __init__(self, renderer, tile):
        self.r = renderer
        p = renderer.p
        ds = p.ds
        self.fmt = ds.fmt
        self.func = ds.depth_func
        self.writes = ds.depth_test and ds.depth_write
        self.stencil = ds.has_stencil and ds.stencil_test
        x0, y0, x1, y1 = renderer._tile_rect(tile)
        self.rect = (x0, y0, x1, y1)
        group_w, group_h = GROUP[renderer.scene.build]
        self.group_w, self.group_h = group_w, group_h
        self.groups_total = -(-(x1 - x0) // group_w) * -(-(y1 - y0) // group_h)
        self.covered_groups = set()
        self.candidate = None
        self.known = False
        self.low = self.high = None
        self.rejected = 0

    # -------------------------------------------------------------------------
    # Load
    # -------------------------------------------------------------------------
    def load(self, action_undefined):
        """Bounds from the depth bytes that the load left in the tile."""
        if action_undefined:
            return
        x0, y0, x1, y1 = self.rect
        data = self.r.buffers[-1][0]
        region = data[y0:y1, x0:x1]
        values = depth_values(self.fmt, fm.to_word(region))
        if np.isnan(values).any():
            return
        self.known = True
        self.low = float(values.min())
        self.high = float(values.max())

    # -------------------------------------------------------------------------
    # Primitive
    # -------------------------------------------------------------------------
    def primitive(self, tri, rejecting):
        """Walk one primitive over the tile by quad group, row by row."""
        p = self.r.p
        box = tri.pixel_box(p.clip)
        if box is None:
            return
        x0, y0, x1, y1 = self.rect
        bx0, by0 = max(box[0], x0), max(box[1], y0)
        bx1, by1 = min(box[2] + 1, x1), min(box[3] + 1, y1)
        if bx0 >= bx1 or by0 >= by1:
            return
        group_w, group_h = self.group_w, self.group_h

        # Aligned groups over the clipped box, in raster order
        gx0 = x0 + (bx0 - x0) // group_w * group_w
        gy0 = y0 + (by0 - y0) // group_h * group_h
        for gy in range(gy0, by1, group_h):
            for gx in range(gx0, bx1, group_w):
                self._group(tri, gx, gy, rejecting)

    def _group(self, tri, gx, gy, rejecting):
        p = self.r.p
        x0, y0, x1, y1 = self.rect
        cx0, cy0, cx1, cy1 = p.clip
        gw, gh = self.group_w, self.group_h
        big_x, big_y = tri.sample_grid(gx, gy, gx + gw, gy + gh, p.sample_pos)
        covered = tri.coverage(big_x, big_y)

        # Pixels outside the tile, the frame or the scissor hold no covered sample
        xs = np.arange(gx, gx + gw)[None, :]
        ys = np.arange(gy, gy + gh)[:, None]
        inside = (xs >= max(x0, cx0)) & (xs < min(x1, cx1)) & (ys >= max(y0, cy0)) & (ys < min(y1, cy1))
        covered &= inside[:, :, None]
        if not covered.any():
            return
        in_frame = (xs < p.width) & (ys < p.height)

        z = depth_values(self.fmt, fm.depth_from_f32(self.fmt, tri.depth(big_x, big_y)))

        # Quads of the group: columns 0-1 and 2-3
        quad_of = (np.arange(gw) // 2)[None, :, None].repeat(gh, axis=0).repeat(p.samples, axis=2)
        quads = sorted(set(quad_of[covered].tolist()))
        quad_ok = {q: False for q in quads}

        for sample in range(p.samples):
            row = covered[:, :, sample]
            if not row.any():
                continue
            row_z = z[:, :, sample][row]
            if rejecting and self.known:
                failing = fails_on_bounds(self.func, row_z, self.low, self.high)
            else:
                failing = np.zeros(row_z.shape, bool)
            for q in set(quad_of[:, :, sample][row][~failing].tolist()):
                quad_ok[q] = True
            self._widen(row_z)

        rejected = [q for q in quads if rejecting and not quad_ok[q]]
        self.rejected += len(rejected)

        # After the last row, the quads that were kept raise the candidate with
        # every covered sample, and the group joins only if none was rejected
        if self._tightening():
            for q in quads:
                if q not in rejected:
                    self._candidate(z[covered & (quad_of == q)])
            if not rejected and covered[in_frame].all():
                self.covered_groups.add((gx, gy))
                if len(self.covered_groups) == self.groups_total:
                    self._tighten()

    # -------------------------------------------------------------------------
    # Updates
    # -------------------------------------------------------------------------
    def _widen(self, row_z):
        if not self.writes or not self.known:
            return
        if self.fmt == fm.DS_D32F and np.isnan(row_z).any():
            self.known = False
            return
        if self.func in WIDENS_MIN:
            self.low = min(self.low, float(row_z.min()))
        if self.func in WIDENS_MAX:
            self.high = max(self.high, float(row_z.max()))

    def _tightening(self):
        return self.writes and not self.stencil and self.func in TIGHTENS_MAX + TIGHTENS_MIN

    def _candidate(self, row_z):
        if not self._tightening():
            return
        values = row_z[~np.isnan(row_z)]
        if values.size == 0:
            return
        if self.func in TIGHTENS_MAX:
            top = float(values.max())
            self.candidate = top if self.candidate is None else max(self.candidate, top)
        else:
            bottom = float(values.min())
            self.candidate = bottom if self.candidate is None else min(self.candidate, bottom)

    def _tighten(self):
        if self.known and self.candidate is not None:
            if self.func in TIGHTENS_MAX and self.candidate < self.high:
                self.high = self.candidate
            elif self.func in TIGHTENS_MIN and self.candidate > self.low:
                self.low = self.candidate
        self.covered_groups = set()
        self.candidate = None


def rejecting(p, tri):
    """Conditions of a rejection that do not depend on the bounds."""
    ds = p.ds
    if ds is None or ds.late or not (ds.has_depth and ds.depth_test):
        return False
    if ds.depth_func in (CMP_NEVER, CMP_ALWAYS):
        return False
    if ds.has_stencil and ds.stencil_test:
        face = ds.back if tri.back_face(p.front_ccw) else ds.front
        return (face.fail == SOP_KEEP and face.zfail == SOP_KEEP) or face.write_mask == 0
    return True
