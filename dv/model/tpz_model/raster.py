# =============================================================================
# raster.py : triangle setup, binning, coverage and depth plane
# =============================================================================

import numpy as np

from . import fp

CULL_NONE, CULL_CW, CULL_CCW = 0, 1, 2


class Triangle:
    """Setup of one input triangle: x, y in 1/256 pixel, z as binary32 bits."""

    def __init__(self, seq, xy, z):
        self.seq = int(seq)
        self.x = [int(v[0]) for v in xy]
        self.y = [int(v[1]) for v in xy]
        self.z = [int(v) & 0xFFFFFFFF for v in z]
        x, y = self.x, self.y
        self.area = (x[1] - x[0]) * (y[2] - y[0]) - (x[2] - x[0]) * (y[1] - y[0])
        sign = 1 if self.area > 0 else -1
        self.edges = []
        for a, b in ((1, 2), (2, 0), (0, 1)):
            coef_a = sign * (y[a] - y[b])
            coef_b = sign * (x[b] - x[a])
            inclusive = coef_a > 0 or (coef_a == 0 and coef_b > 0)
            self.edges.append((coef_a, coef_b, x[a], y[a], inclusive))
        self._plane = None

    def clockwise(self):
        return self.area > 0

    def culled_by_mode(self, cull):
        if self.area == 0:
            return True
        if cull == CULL_CW:
            return self.area > 0
        if cull == CULL_CCW:
            return self.area < 0
        return False

    def back_face(self, front_ccw):
        front = (self.area < 0) if front_ccw else (self.area > 0)
        return not front

    def pixel_box(self, clip):
        """Clipped inclusive pixel box, or None when it is empty."""
        cx0, cy0, cx1, cy1 = clip
        px0 = max(cx0, min(self.x) >> 8)
        px1 = min(cx1 - 1, max(self.x) >> 8)
        py0 = max(cy0, min(self.y) >> 8)
        py1 = min(cy1 - 1, max(self.y) >> 8)
        if px0 > px1 or py0 > py1:
            return None
        return px0, py0, px1, py1

    # -------------------------------------------------------------------------
    # Binning
    # -------------------------------------------------------------------------
    def tiles(self, clip, tile_w, tile_h):
        """Binned tiles as (tx, ty) arrays, in row-major order."""
        box = self.pixel_box(clip)
        if box is None:
            return np.zeros(0, np.int64), np.zeros(0, np.int64)
        px0, py0, px1, py1 = box
        tx = np.arange(px0 // tile_w, px1 // tile_w + 1, dtype=np.int64)
        ty = np.arange(py0 // tile_h, py1 // tile_h + 1, dtype=np.int64)
        grid_x, grid_y = np.meshgrid(tx, ty)
        passed = np.ones(grid_x.shape, dtype=bool)
        for coef_a, coef_b, xa, ya, _ in self.edges:
            corner_x = 256 * tile_w * (grid_x + (1 if coef_a > 0 else 0))
            corner_y = 256 * tile_h * (grid_y + (1 if coef_b > 0 else 0))
            passed &= coef_a * (corner_x - xa) + coef_b * (corner_y - ya) >= 0
        return grid_x[passed], grid_y[passed]

    # -------------------------------------------------------------------------
    # Coverage
    # -------------------------------------------------------------------------
    def sample_grid(self, x0, y0, x1, y1, sample_pos):
        """Sample coordinates of pixels [x0, x1) x [y0, y1), shape (h, w, S)."""
        offsets = np.asarray(sample_pos, dtype=np.int64).reshape(-1, 2)
        big_x = 256 * np.arange(x0, x1, dtype=np.int64)[None, :, None] + 16 * offsets[None, None, :, 0]
        big_y = 256 * np.arange(y0, y1, dtype=np.int64)[:, None, None] + 16 * offsets[None, None, :, 1]
        shape = (y1 - y0, x1 - x0, offsets.shape[0])
        return np.broadcast_to(big_x, shape), np.broadcast_to(big_y, shape)

    def coverage(self, big_x, big_y):
        covered = np.ones(big_x.shape, dtype=bool)
        for coef_a, coef_b, xa, ya, inclusive in self.edges:
            edge = coef_a * (big_x - xa) + coef_b * (big_y - ya)
            covered &= (edge >= 0) if inclusive else (edge > 0)
        return covered

    # -------------------------------------------------------------------------
    # Depth
    # -------------------------------------------------------------------------
    def plane(self):
        if self._plane is None:
            x, y, z = self.x, self.y, self.z
            dx1, dy1 = x[1] - x[0], y[1] - y[0]
            dx2, dy2 = x[2] - x[0], y[2] - y[0]
            dz1 = fp.fadd(z[1], fp.neg(z[0]))
            dz2 = fp.fadd(z[2], fp.neg(z[0]))
            na = fp.fadd(fp.fmul(dz1, fp.i2f(dy2)), fp.neg(fp.fmul(dz2, fp.i2f(dy1))))
            nb = fp.fadd(fp.fmul(dz2, fp.i2f(dx1)), fp.neg(fp.fmul(dz1, fp.i2f(dx2))))
            r = fp.recip(fp.i2f(self.area))
            dzdx = fp.fmul(fp.fmul(na, r), fp.F_256)
            dzdy = fp.fmul(fp.fmul(nb, r), fp.F_256)
            self._plane = (z[0], int(dzdx), int(dzdy), x[0], y[0])
        return self._plane

    def depth(self, big_x, big_y):
        z0, dzdx, dzdy, x0, y0 = self.plane()
        fx = fp.fmul(fp.i2f(big_x - x0), fp.F_INV_256)
        fy = fp.fmul(fp.i2f(big_y - y0), fp.F_INV_256)
        return fp.fadd(fp.fadd(z0, fp.fmul(dzdx, fx)), fp.fmul(dzdy, fy))
