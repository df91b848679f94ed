#!/usr/bin/env python3
# =============================================================================
# test_model.py : hand-computed checks of the reference model
# =============================================================================
import json
import os
import struct
import subprocess
import sys
import tempfile

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)

from tpz_model import image  # noqa: E402
from tpz_model import formats as fm  # noqa: E402
from tpz_model import fp, render, scene as scene_mod, shade  # noqa: E402
from tpz_model.raster import Triangle  # noqa: E402


def f32(value):
    return struct.unpack("<I", struct.pack("<f", value))[0]


def px(x, y):
    return (int(x * 256), int(y * 256))


# -----------------------------------------------------------------------------
# Binary32 and binary16
# -----------------------------------------------------------------------------
def test_fadd_rounding():
    assert int(fp.fadd(0x3F800000, 0x33800000)) == 0x3F800000       # 1 + 2^-24 ties to even
    assert int(fp.fadd(0x3F800001, 0x33800000)) == 0x3F800002       # odd mantissa rounds up
    assert int(fp.fadd(0x3F800000, 0xBF800000)) == 0x00000000       # x - x is +0
    assert int(fp.fadd(0x80000000, 0x80000000)) == 0x80000000
    assert int(fp.fadd(0x00C00000, 0x80800000)) == 0x00000000       # 2^-127 result flushed
    assert int(fp.fadd(0x80C00000, 0x00800000)) == 0x80000000       # flushed keeps its sign
    assert int(fp.fadd(0x7F800000, 0xFF800000)) == 0x7FC00000       # inf - inf
    assert int(fp.fadd(0x7F7FFFFF, 0x7F7FFFFF)) == 0x7F800000       # overflow
    assert int(fp.fadd(0x00400000, 0x3F800000)) == 0x3F800000       # subnormal input is zero
    assert int(fp.fadd(0xFFC12345, 0x3F800000)) == 0x7FC00000       # any NaN gives the canonical one


def test_fmul_flush_boundary():
    assert int(fp.fmul(0x20000000, 0x20000000)) == 0x00800000       # 2^-63 * 2^-63 = 2^-126
    assert int(fp.fmul(0x1F800000, 0x20000000)) == 0x00000000       # 2^-127 flushed
    assert int(fp.fmul(0x9F800000, 0x20000000)) == 0x80000000
    # (1 - 2^-24) * 2^-126 is exact at 24 bits and below 2^-126
    assert int(fp.fmul(0x3F7FFFFF, 0x00800000)) == 0x00000000
    # 18631 * 2^-15 times 1801 * 2^-136 is 2^-126 - 2^-151, a tie that rounds up to 2^-126
    assert int(fp.fmul(f32(18631 / 32768), f32(1801 / 1024 * 2.0 ** -126))) == 0x00800000
    assert int(fp.fmul(0x7F800000, 0x00000000)) == 0x7FC00000       # inf * 0
    assert int(fp.fmul(0x7F800000, 0x00400000)) == 0x7FC00000       # subnormal is zero first
    assert int(fp.fmul(0xFF800000, 0x3F800000)) == 0xFF800000
    assert int(fp.fmul(0x7F000000, 0x40000000)) == 0x7F800000       # 2^127 * 2 overflows
    assert int(fp.fmul(0x3FC00000, 0x3FC00000)) == 0x40100000       # 1.5 * 1.5 = 2.25


def test_int_conversion():
    assert int(fp.i2f(16777217)) == 0x4B800000                      # 2^24 + 1 ties to even
    assert int(fp.i2f(16777219)) == 0x4B800002                      # 2^24 + 3 rounds up
    assert int(fp.i2f(-16777219)) == 0xCB800002
    assert int(fp.i2f((1 << 49) + (1 << 25) + 1)) == 0x58000001
    assert fp.rint(f32(2.5)) == 2 and fp.rint(f32(3.5)) == 4 and fp.rint(f32(-0.5)) == 0


def test_min_max():
    assert int(fp.fmin(0x00000000, 0x80000000)) == 0x80000000
    assert int(fp.fmax(0x80000000, 0x00000000)) == 0x00000000
    assert int(fp.fmin(0x7FC00001, 0x3F800000)) == 0x7FC00000
    assert int(fp.fmax(0xBF800000, 0xC0000000)) == 0xBF800000


def test_reciprocal():
    assert fp.SEED_TABLE[0] == 1020 and fp.SEED_TABLE[64] == 681 and fp.SEED_TABLE[127] == 513
    # 1.5: index 64, seed 681/1024 at exponent -1
    assert fp.recip_seed(0x3FC00000) == (126 << 23) | ((681 - 512) << 14)
    assert int(fp.recip(f32(2.0 ** 20))) == f32(2.0 ** -20)
    assert int(fp.recip(f32(-4.0))) == f32(-0.25)
    third = fp.value(fp.recip(f32(3.0)))
    assert abs(third * 3.0 - 1.0) < 2.0 ** -22


def test_unorm():
    assert int(fp.unorm_to_f32(1, 8)) == 0x3B808081                 # 1/255
    assert int(fp.unorm_to_f32(255, 8)) == 0x3F800000
    assert int(fp.unorm_to_f32(1023, 10)) == 0x3F800000
    assert int(fp.unorm_to_f32(1, 2)) == 0x3EAAAAAB                 # 1/3
    assert fp.f32_to_unorm(f32(0.5), 8) == 128                      # 127.5 to even
    assert fp.f32_to_unorm(f32(1.5), 8) == 255
    assert fp.f32_to_unorm(0x80000000, 8) == 0
    assert fp.f32_to_unorm(0x7FC00000, 8) == 0
    assert fp.f32_to_unorm(f32(0.5), 10) == 512                     # 511.5 to even
    for v in range(256):
        assert fp.f32_to_unorm(fp.unorm_to_f32(v, 8), 8) == v


def test_half():
    assert int(fp.f32_to_f16(f32(65504.0))) == 0x7BFF
    assert int(fp.f32_to_f16(f32(65520.0))) == 0x7C00               # rounds to 2^16
    assert int(fp.f32_to_f16(f32(-1.0))) == 0xBC00
    assert int(fp.f32_to_f16(f32(2.0 ** -14))) == 0x0400
    assert int(fp.f32_to_f16(f32(2.0 ** -15))) == 0x0000
    assert int(fp.f32_to_f16(f32(-(2.0 ** -15)))) == 0x8000
    # 2^-14 - 2^-26 is a tie at 11 bits and rounds up to 2^-14
    assert int(fp.f32_to_f16(f32(2.0 ** -14 - 2.0 ** -26))) == 0x0400
    # 2^-14 - 2^-25 is exact at 11 bits, so it is below 2^-14 and flushed
    assert int(fp.f32_to_f16(f32(2.0 ** -14 - 2.0 ** -25))) == 0x0000
    assert int(fp.f32_to_f16(0x7FC00000)) == 0x7E00
    assert int(fp.f16_to_f32(0x3C00)) == 0x3F800000
    assert int(fp.f16_to_f32(0x0001)) == 0x00000000
    assert int(fp.f16_to_f32(0x8200)) == 0x80000000
    assert int(fp.f16_to_f32(0x7E01)) == 0x7FC00000
    assert int(fp.f16_to_f32(0xFC00)) == 0xFF800000


# -----------------------------------------------------------------------------
# Coverage, binning and depth
# -----------------------------------------------------------------------------
def covered_pixels(tri, width, height, pos):
    big_x, big_y = tri.sample_grid(0, 0, width, height, [pos])
    cov = tri.coverage(big_x, big_y)[:, :, 0]
    return {(int(x), int(y)) for y, x in zip(*np.nonzero(cov))}


def test_fill_rule_centres():
    # Centres inside x + y < 4; the hypotenuse is neither top nor left
    cw = Triangle(0, [px(0, 0), px(4, 0), px(0, 4)], [0, 0, 0])
    ccw = Triangle(0, [px(0, 0), px(0, 4), px(4, 0)], [0, 0, 0])
    expect = {(0, 0), (1, 0), (2, 0), (0, 1), (1, 1), (0, 2)}
    assert cw.area > 0 and ccw.area < 0
    assert covered_pixels(cw, 8, 8, (8, 8)) == expect
    assert covered_pixels(ccw, 8, 8, (8, 8)) == expect


def test_fill_rule_edges():
    for tri in (Triangle(0, [px(0, 0), px(4, 0), px(0, 4)], [0, 0, 0]),
                Triangle(0, [px(0, 0), px(0, 4), px(4, 0)], [0, 0, 0])):
        # Sample at the pixel corner: top edge y = 0 and left edge x = 0 are inclusive
        corner = covered_pixels(tri, 8, 8, (0, 0))
        assert (0, 0) in corner and (1, 0) in corner and (0, 1) in corner
        assert (2, 2) not in corner and (4, 0) not in corner and (0, 4) not in corner
        assert (3, 0) in corner and (1, 2) in corner


def test_bottom_right_edges_excluded():
    # Square from two triangles: right edge x = 4 and bottom edge y = 4 are excluded
    upper = Triangle(0, [px(0, 0), px(4, 0), px(4, 4)], [0, 0, 0])
    lower = Triangle(1, [px(0, 0), px(4, 4), px(0, 4)], [0, 0, 0])
    both = covered_pixels(upper, 8, 8, (0, 0)) | covered_pixels(lower, 8, 8, (0, 0))
    assert both == {(x, y) for x in range(4) for y in range(4)}
    assert not covered_pixels(upper, 8, 8, (0, 0)) & covered_pixels(lower, 8, 8, (0, 0))


def test_shared_edges_cover_once():
    rng = np.random.default_rng(7)
    for _ in range(20):
        a, b, c, d = (px(*(rng.integers(0, 16 * 256, 2) / 256.0)) for _ in range(4))
        first = Triangle(0, [a, b, c], [0, 0, 0])
        second = Triangle(1, [a, c, d], [0, 0, 0])
        if first.area == 0 or second.area == 0 or (first.area > 0) != (second.area > 0):
            continue
        big_x, big_y = first.sample_grid(0, 0, 16, 16, [(s % 16, (s * 7) % 16) for s in range(16)])
        overlap = first.coverage(big_x, big_y) & second.coverage(big_x, big_y)
        assert not overlap.any()


def test_culling_and_facing():
    cw = Triangle(0, [px(0, 0), px(4, 0), px(0, 4)], [0, 0, 0])
    ccw = Triangle(0, [px(0, 0), px(0, 4), px(4, 0)], [0, 0, 0])
    flat = Triangle(0, [px(0, 0), px(2, 2), px(4, 4)], [0, 0, 0])
    assert cw.culled_by_mode(1) and not cw.culled_by_mode(2) and not cw.culled_by_mode(0)
    assert ccw.culled_by_mode(2) and not ccw.culled_by_mode(1)
    assert flat.culled_by_mode(0)
    assert not cw.back_face(False) and cw.back_face(True)
    assert ccw.back_face(False) and not ccw.back_face(True)


def test_binning():
    # Tiles of 8 pixels meet the closed triangle x + y <= 31 when tx + ty <= 3
    tri = Triangle(0, [px(1, 1), px(30, 1), px(1, 30)], [0, 0, 0])
    tx, ty = tri.tiles((0, 0, 64, 64), 8, 8)
    assert set(zip(tx.tolist(), ty.tolist())) == {(x, y) for x in range(4) for y in range(4) if x + y <= 3}
    # Corner contact counts: x + y <= 32 touches tiles with tx + ty = 4
    tri = Triangle(0, [px(0, 0), px(32, 0), px(0, 32)], [0, 0, 0])
    tx, ty = tri.tiles((0, 0, 64, 64), 8, 8)
    assert set(zip(tx.tolist(), ty.tolist())) == {(x, y) for x in range(5) for y in range(5) if x + y <= 4}
    # Scissor trims the tile range
    tx, ty = tri.tiles((9, 0, 17, 64), 8, 8)
    assert set(zip(tx.tolist(), ty.tolist())) == {(1, 0), (1, 1), (1, 2), (1, 3), (2, 0), (2, 1), (2, 2)}
    # Outside the frame
    tri = Triangle(0, [px(-9, -9), px(-1, -9), px(-9, -1)], [0, 0, 0])
    assert tri.pixel_box((0, 0, 64, 64)) is None


def test_depth_plane():
    # z = X / 4 in pixels, so the centre of pixel (1, 0) has z = 0.375
    tri = Triangle(0, [px(0, 0), px(4, 0), px(0, 4)], [f32(0.0), f32(1.0), f32(0.0)])
    z0, dzdx, dzdy, x0, y0 = tri.plane()
    assert (z0, dzdx, dzdy, x0, y0) == (0, f32(0.25), 0, 0, 0)
    big_x, big_y = tri.sample_grid(1, 0, 2, 1, [(8, 8)])
    z = tri.depth(big_x, big_y)
    assert int(z.ravel()[0]) == f32(0.375)
    assert int(fm.depth_from_f32(fm.DS_D24S8, z).ravel()[0]) == 6291456   # 6291455.625 rounded
    assert int(fm.depth_from_f32(fm.DS_D16, z).ravel()[0]) == 24576       # 24575.625 rounded
    assert int(fm.depth_from_f32(fm.DS_D16, f32(1.5))) == 65535
    assert int(fm.depth_from_f32(fm.DS_D16, f32(-2.0))) == 0
    flat = Triangle(0, [px(0, 0), px(4, 0), px(0, 4)], [f32(0.5)] * 3)
    assert flat.plane()[:3] == (f32(0.5), 0, 0)


# -----------------------------------------------------------------------------
# Blending, stencil and resolve
# -----------------------------------------------------------------------------
class _Target:
    def __init__(self, **fields):
        self.__dict__.update(dict(src_rgb=1, dst_rgb=0, src_alpha=1, dst_alpha=0, op_rgb=0, op_alpha=0))
        self.__dict__.update(fields)


def test_blend_over():
    src = np.array([[f32(0.5), f32(0.25), f32(1.0), f32(0.5)]], np.uint32)
    dst = fm.decode(fm.FMT_RGBA8, np.array([[255, 0, 128, 255]], np.uint8))
    over = _Target(src_rgb=6, dst_rgb=7, src_alpha=1, dst_alpha=7)
    out = render.blend(over, src, dst, [0, 0, 0, 0])
    word = int(fm.encode(fm.FMT_RGBA8, out)[0])
    # R 0.25 + 0.5 = 0.75 -> 191; G 0.125 -> 32; B 0.5 + 0.5*128/255 -> 192; A 0.5 + 0.5 -> 255
    assert word == 0xFFC020BF


def test_blend_ops():
    src = np.array([[f32(0.25), f32(0.75), f32(0.5), f32(1.0)]], np.uint32)
    dst = np.array([[f32(0.5), f32(0.5), f32(0.5), f32(0.5)]], np.uint32)
    assert list(render.blend(_Target(op_rgb=3, op_alpha=4), src, dst, [0] * 4)[0]) == \
        [f32(0.25), f32(0.5), f32(0.5), f32(1.0)]
    sub = _Target(src_rgb=1, dst_rgb=1, src_alpha=1, dst_alpha=1, op_rgb=1, op_alpha=2)
    assert list(render.blend(sub, src, dst, [0] * 4)[0]) == [f32(-0.25), f32(0.25), 0, f32(-0.5)]
    saturate = _Target(src_rgb=14, dst_rgb=0, src_alpha=14, dst_alpha=0)
    assert list(render.blend(saturate, src, dst, [0] * 4)[0]) == [f32(0.125), f32(0.375), f32(0.25), f32(1.0)]
    const = _Target(src_rgb=10, dst_rgb=13, src_alpha=12, dst_alpha=0)
    k = [f32(0.5), f32(1.0), f32(0.0), f32(0.25)]
    assert list(render.blend(const, src, dst, k)[0]) == [f32(0.5), f32(1.125), f32(0.375), f32(0.25)]


def test_write_bits():
    assert fm.write_bits(fm.FMT_RGBA8, 0b0101) == 0x00FF00FF
    assert fm.write_bits(fm.FMT_RGB10A2, 0b1010) == 0xC00FFC00
    assert fm.write_bits(fm.FMT_R32F, 0b1110) == 0


def test_stencil_ops():
    stored = np.array([0, 255, 15])
    assert list(render.stencil_op(3, stored, 9)) == [1, 255, 16]
    assert list(render.stencil_op(4, stored, 9)) == [0, 254, 14]
    assert list(render.stencil_op(6, stored, 9)) == [1, 0, 16]
    assert list(render.stencil_op(7, stored, 9)) == [255, 254, 14]
    assert list(render.stencil_op(5, stored, 9)) == [255, 0, 240]
    assert list(render.stencil_op(2, stored, 9)) == [9, 9, 9]


def test_resolve():
    samples = np.zeros((1, 1, 4, 4), np.uint8)
    samples[0, 0, 1:, 0] = 255
    samples[0, 0, :, 3] = [255, 255, 0, 0]
    word = int(resolve_word(fm.FMT_RGBA8, samples))
    assert word == 0x80000000 | 191                                   # R 0.75 -> 191, A 0.5 -> 128


def resolve_word(fmt, samples):
    return render.resolve_pixels(fmt, samples)[0, 0]


# -----------------------------------------------------------------------------
# Shading function
# -----------------------------------------------------------------------------
def mix32_scalar(h):
    h ^= h >> 16
    h = (h * 0x7FEB352D) & 0xFFFFFFFF
    h ^= h >> 15
    h = (h * 0x846CA68B) & 0xFFFFFFFF
    h ^= h >> 16
    return h


def test_shading():
    p, s, t, x, y = 3, 0x123456, 2, 17, 40
    h1 = mix32_scalar((p << 24) ^ s)
    h2 = mix32_scalar(h1 ^ ((y << 16) | x))
    h3 = mix32_scalar(h2 ^ ((t * 0x9E3779B9) & 0xFFFFFFFF))
    expect = [f32(((h3 >> (8 * c)) & 0xFF) / 256.0) for c in range(4)]
    got = shade.colour(p, s, t, np.array([x]), np.array([y]))[0]
    assert list(got) == expect
    assert shade.colour(p, s, t, np.array([x]), np.array([y]), shade_alpha=False)[0][3] == 0x3F800000
    drop = (mix32_scalar(h2 ^ 0x0D15CA4D) & 0xF) == 0
    assert bool(shade.discarded(p, s, np.array([x]), np.array([y]), True)[0]) == drop
    assert mix32_scalar(0) == 0 and int(shade.mix32(0)) == 0


# -----------------------------------------------------------------------------
# Passes, fences and byte count
# -----------------------------------------------------------------------------
def two_tile_scene(extra=None):
    spec = {
        "name": "unit",
        "surfaces": {"c": {"format": "RGBA8", "width": 40, "height": 40, "init": {"seed": 3}}},
        "passes": [{
            "frame": [40, 40],
            "targets": [{"surface": "c", "load": "clear", "store": "store", "clear": "11223344"}],
            "triangles": [[[1, 1, 0.5], [9, 1, 0.5], [1, 9, 0.5]],
                          [[33, 33, 0.5], [39, 33, 0.5], [33, 39, 0.5]],
                          [[2, 2, 0.5], [6, 2, 0.5], [2, 6, 0.5]]],
        }],
    }
    if extra:
        extra(spec)
    return scene_mod.Scene(spec, "base")


def test_byte_count_without_fence():
    scene = two_tile_scene()
    memory, counters = render.run_scene(scene)
    assert scene.passes[0].tile_w == 32 and scene.passes[0].tiles_x == 2
    assert (counters.read_bytes, counters.write_bytes) == (0, 40 * 40 * 4)
    # Padding beyond the 160 bytes of a row keeps its initial bytes
    initial, _ = scene.surfaces["c"].initial()
    assert np.array_equal(memory.data["c"][:, 160:], initial[:, 160:])


def test_byte_count_with_fences():
    scene = two_tile_scene()
    # Fence at 1: tile 0 (32x32) stored and reloaded. Fence at 2: tile 3 (8x8 in frame) stored and reloaded.
    _, counters = render.run_scene(scene, {0: [1, 2]})
    assert counters.read_bytes == 32 * 32 * 4 + 8 * 8 * 4
    assert counters.write_bytes == 32 * 32 * 4 + 8 * 8 * 4 + 40 * 40 * 4


def test_fences_do_not_change_image():
    def depth_blend(spec):
        spec["surfaces"]["d"] = {"format": "D24S8", "width": 40, "height": 40, "samples": 4}
        spec["passes"][0]["samples"] = 4
        spec["surfaces"]["c"]["samples"] = 4
        spec["surfaces"]["r"] = {"format": "RGBA8", "width": 40, "height": 40}
        spec["passes"][0]["depth"] = {"surface": "d", "test": True, "func": "lequal"}
        spec["passes"][0]["targets"][0]["blend"] = {"src_rgb": "src_alpha", "dst_rgb": "one_minus_src_alpha"}
        spec["passes"][0]["targets"][0]["store"] = "resolve"
        spec["passes"][0]["targets"][0]["resolve"] = "r"
        spec["passes"][0]["random_triangles"] = {"count": 60, "seed": 11, "size": [2, 14]}
    scene = two_tile_scene(depth_blend)
    reference, _ = render.run_scene(scene)
    for fences in ([1], [2, 2], [3, 30, 50], [60]):
        memory, _ = render.run_scene(scene, {0: fences})
        for name in reference.data:
            both = reference.defined[name] & memory.defined[name]
            assert np.array_equal(reference.data[name][both], memory.data[name][both]), (fences, name)
            assert np.array_equal(reference.defined[name], memory.defined[name]), (fences, name)


def test_case_scenes_fence_independent():
    cases = os.path.join(HERE, "..", "tests", "cases")
    rng = np.random.default_rng(5)
    # The feature scenes; the overflow, rate and full-frame scenes are too
    # large to render several times here and are left out.
    feature_scenes = ("first_light", "depth_d24s8", "translucent_overlap", "two_pass_reload",
                      "frame_1x1", "odd_frame", "scissor", "cull_faces", "blend_modes",
                      "stencil_ops", "depth_modes", "msaa_resolve")
    for name in (scene + ".json" for scene in feature_scenes):
        for build in ("base", "wide"):
            scene = scene_mod.load(os.path.join(cases, name), build)
            reference, plain = render.run_scene(scene)
            fences = {}
            for p in scene.passes:
                seqs = [t.seq for t in p.triangles] + [p.triangles[-1].seq + 1]
                fences[p.pass_id] = sorted(rng.choice(seqs, size=min(3, len(seqs))).tolist())
            memory, fenced = render.run_scene(scene, fences)
            assert fenced.write_bytes >= plain.write_bytes, name
            for surface in reference.data:
                both = reference.defined[surface] & memory.defined[surface]
                assert np.array_equal(reference.data[surface][both], memory.data[surface][both]), (name, fences)
                assert np.array_equal(reference.defined[surface], memory.defined[surface]), (name, fences)


def test_dontcare_load():
    def dontcare(spec):
        target = spec["passes"][0]["targets"][0]
        target["load"] = "dontcare"
        target["write_mask"] = "rg"
    scene = two_tile_scene(dontcare)
    memory, counters = render.run_scene(scene)
    defined = memory.defined["c"].reshape(40, -1, 4)
    # Written bytes R and G of covered pixels are defined, B and A and untouched pixels are not
    assert defined[2, 2, 0] and defined[2, 2, 1] and not defined[2, 2, 2] and not defined[2, 2, 3]
    assert not defined[20, 20].any()
    assert defined[:, 40:].all()                                      # row padding keeps its seed
    assert counters.read_bytes == 0


def test_plain_tiles_in_bulk():
    """The untouched tiles of a final render, taken together, match the tile-by-tile render."""
    def actions(load, store, depth_load, stencil_load):
        def change(spec):
            spec["surfaces"]["c"]["width"] = spec["surfaces"]["c"]["height"] = 100
            spec["surfaces"]["d"] = {"format": "D24S8", "width": 100, "height": 100, "init": {"seed": 8}}
            p = spec["passes"][0]
            p["frame"] = [100, 70]
            p["targets"][0].update(load=load, store=store)
            p["depth"] = {"surface": "d", "load": depth_load, "stencil_load": stencil_load,
                          "store": "store", "stencil_store": "dontcare"}
        return change
    cases = [("clear", "store", "clear", "load"), ("load", "store", "dontcare", "clear"),
             ("dontcare", "store", "load", "dontcare"), ("clear", "dontcare", "clear", "clear")]
    for case in cases:
        scene = two_tile_scene(actions(*case))
        bulk, bulk_counts = render.run_scene(scene, {0: [1]})
        original = render.PassRenderer._plain_in_bulk
        render.PassRenderer._plain_in_bulk = lambda self: False
        try:
            tiled, tiled_counts = render.run_scene(scene, {0: [1]})
        finally:
            render.PassRenderer._plain_in_bulk = original
        assert (bulk_counts.read_bytes, bulk_counts.write_bytes) == (tiled_counts.read_bytes,
                                                                     tiled_counts.write_bytes), case
        for name in ("c", "d"):
            assert np.array_equal(bulk.defined[name], tiled.defined[name]), (case, name)
            both = tiled.defined[name]
            assert np.array_equal(bulk.data[name][both], tiled.data[name][both]), (case, name)


def test_image_runs():
    """Runs of equal words round-trip, and a run in the dump is compared word by word."""
    scene = two_tile_scene()
    memory, _ = render.run_scene(scene)
    surface = scene.surfaces["c"]
    surface.base = 0x1000
    runs = list(image.surface_runs(memory, surface))
    assert any(count > 1 for _, count, _, _ in runs)
    words = memory.data["c"].reshape(-1, 4).view("<u4")[:, 0]
    for addr, count, word, mask in runs:
        index = (addr - surface.base) // 4
        assert mask == 0xFFFFFFFF and all(int(w) == word for w in words[index:index + count])
    expected = image.RunImage([(a, n, w, m) for a, n, w, m in runs])
    seen = image.RunImage([(0x1000, surface.size // 4, 0x11223344)])
    bad = image.differences(expected, seen, 0x1000, 0x1000 + surface.size)
    assert bad and all(int(words[(a - 0x1000) // 4]) != 0x11223344 for a in bad)
    assert seen.covers(0x1000, 0x1000 + surface.size) is None
    assert seen.covers(0x1000, 0x1004 + surface.size) == 0x1000 + surface.size


def test_depth_bounds_by_hand():
    def bounds_scene(triangles, build):
        spec = {
            "name": "unit",
            "depth_rejects": "exact",
            "surfaces": {"c": {"format": "RGBA8", "width": 8, "height": 8},
                         "z": {"format": "D32F", "width": 8, "height": 8}},
            "passes": [{
                "frame": [8, 8],
                "targets": [{"surface": "c", "load": "clear", "store": "store"}],
                "depth": {"surface": "z", "load": "clear", "clear": 1.0, "test": True, "func": "less"},
                "triangles": triangles,
            }],
        }
        return scene_mod.Scene(spec, build)

    def layer(z):
        return [[-1, -1, z], [20, -1, z], [-1, 20, z]]

    probes = [
        [[0, 0, 0.5], [2, 0, 0.5], [0, 2, 0.5]],          # behind, one quad
        [[4, 4, 0.125], [6, 4, 0.125], [4, 6, 0.125]],    # in front, kept
        [[4, 0, 0.3], [6, 0, 0.3], [4, 2, 0.3]],          # behind the tightened max
    ]
    # Two triangles split the diagonal groups, so the tile is only widened
    halves = [[[0, 0, 0.25], [8, 0, 0.25], [0, 8, 0.25]], [[8, 0, 0.25], [8, 8, 0.25], [0, 8, 0.25]]]
    # The rejected left half leaves the candidate and the covered set alone,
    # so the layer at 0.3 tightens max and the layer at 0.4 is rejected
    left_half = [[4, -20, 0.7], [4, 40, 0.7], [-30, 10, 0.7]]
    cases = [([layer(0.25)] + probes, 2), (halves + probes, 0),
             ([layer(0.5), left_half, layer(0.3), layer(0.4)], 8 + 16)]
    for build in ("base", "wide"):
        for triangles, expected in cases:
            _, counters = render.run_scene(bounds_scene(triangles, build))
            assert counters.depth_rejects == expected, (build, expected, counters.depth_rejects)


def test_checker_catches_faults():
    scene_path = os.path.join(HERE, "..", "tests", "cases", "first_light.json")
    with tempfile.TemporaryDirectory() as out:
        subprocess.run([sys.executable, os.path.join(HERE, "gen_scene.py"), scene_path, "--out", out],
                       check=True, capture_output=True)
        with open(os.path.join(out, "meta.json")) as handle:
            meta = json.load(handle)
        scene = scene_mod.load(scene_path, "base")
        for name, surface in scene.surfaces.items():
            surface.base = meta["surfaces"][name]["base"]
        memory, counters = render.run_scene(scene, {0: [1]})

        def write_outputs(corrupt_byte=False, extra_write=0):
            lines = []
            for name, surface in scene.surfaces.items():
                data = memory.data[name].copy()
                if corrupt_byte:
                    data[5, 9] ^= 0x40
                words = data.reshape(-1, 4).view("<u4")[:, 0]
                lines += ["%010x %08x" % (surface.base + 4 * i, w) for i, w in enumerate(words.tolist())]
            with open(os.path.join(out, "mem_out.txt"), "w") as handle:
                handle.write("\n".join(lines) + "\n")
            log = ["114 %08x" % counters.read_bytes, "118 00000000",
                   "11c %08x" % (counters.write_bytes + extra_write), "120 00000000",
                   "12c 00000001", "128 00000001", "128 00000000"]
            with open(os.path.join(out, "apb_log.txt"), "w") as handle:
                handle.write("\n".join(log) + "\n")
            with open(os.path.join(out, "tb_status.txt"), "w") as handle:
                handle.write("PASS 1000\n")

        def run_checker():
            return subprocess.run([sys.executable, os.path.join(HERE, "check_scene.py"), out],
                                  capture_output=True, text=True)

        write_outputs()
        result = run_checker()
        assert result.returncode == 0, result.stdout
        assert "first_light: 7 passed, 0 failed" in result.stdout, result.stdout
        write_outputs(corrupt_byte=True)
        assert run_checker().returncode == 1
        write_outputs(extra_write=4)
        assert run_checker().returncode == 1
        os.remove(os.path.join(out, "tb_status.txt"))
        assert run_checker().returncode == 1


def test_checker_refuses_empty_byte_count():
    source = os.path.join(HERE, "..", "tests", "cases", "first_light.json")
    with open(source) as handle:
        spec = json.load(handle)
    for target in spec["passes"][0]["targets"]:
        target["store"] = "dontcare"
    with tempfile.TemporaryDirectory() as out:
        def check(declared):
            spec["no_rt_traffic"] = declared
            scene_path = os.path.join(out, "scene_in.json")
            with open(scene_path, "w") as handle:
                json.dump(spec, handle)
            subprocess.run([sys.executable, os.path.join(HERE, "gen_scene.py"), scene_path, "--out", out],
                           check=True, capture_output=True)
            with open(os.path.join(out, "mem_out.txt"), "w") as handle:
                handle.write("")
            log = ["114 00000000", "118 00000000", "11c 00000000", "120 00000000", "12c 00000000"]
            with open(os.path.join(out, "apb_log.txt"), "w") as handle:
                handle.write("\n".join(log) + "\n")
            with open(os.path.join(out, "tb_status.txt"), "w") as handle:
                handle.write("PASS\n")
            return subprocess.run([sys.executable, os.path.join(HERE, "check_scene.py"), out],
                                  capture_output=True, text=True)

        undeclared = check(False)
        assert undeclared.returncode == 1 and "render-target byte count compared" in undeclared.stdout, \
            undeclared.stdout
        declared = check(True)
        assert "FAIL no render-target traffic" not in declared.stdout, declared.stdout
        assert "FAIL render-target byte count" not in declared.stdout, declared.stdout


def too_small_scene(declare=True, pages=6):
    spec = {
        "name": "unit",
        "heap": {"pages": pages, "vertex_cap": 1},
        "surfaces": {"big": {"format": "RGBA8", "width": 1024, "height": 512, "init": {"seed": 4}},
                     "small": {"format": "RGBA8", "width": 32, "height": 32}},
        "passes": [{"frame": [1024, 512],
                    "targets": [{"surface": "big", "load": "clear", "store": "store"}],
                    "triangles": [[[-16, -16, 0.5], [2100, -16, 0.5], [-16, 1100, 0.5]]]},
                   {"frame": [32, 32],
                    "targets": [{"surface": "small", "load": "clear", "store": "store"}],
                    "triangles": [[[1, 1, 0.5], [9, 1, 0.5], [1, 9, 0.5]]]}],
    }
    if declare:
        spec["too_small"] = {"pass": 0}
    return scene_mod.Scene(spec, "base")


def test_heap_too_small_verdict():
    from tpz_model import program
    scene = too_small_scene()
    big, small = scene.passes
    # 512 tiles of 32x32 need 8 pages of chunks, and 6 pages leave at most 5 after N's record page
    assert (big.tile_w, big.tiles_x * big.tiles_y) == (32, 512)
    assert scene_mod.too_small_verdict(big, 6, 1) == ("abort", 0)
    assert scene_mod.too_small_verdict(big, 8, 1) == ("abort", 0)
    assert scene_mod.too_small_verdict(big, 9, 1) == ("open", None)         # 8 pages of chunks may fit
    assert scene_mod.too_small_verdict(big, 10, 1) == ("open", None)        # HEAP_MIN is 8 + 2 + 3 = 13
    assert scene_mod.too_small_verdict(big, 13, 1) == ("complete", None)
    assert scene_mod.too_small_verdict(small, 6, 1) == ("complete", None)   # HEAP_MIN is 1 + 2 + 3
    scene.settle_heap(6, 1)
    assert scene.too_small.cut == 0 and scene.first_counted() == 1
    memory, counters = program.run(scene)
    # The aborted pass stored no tile, so its target keeps its seed; only pass 1 is counted
    initial, _ = scene.surfaces["big"].initial()
    assert np.array_equal(memory.data["big"], initial) and memory.defined["big"].all()
    assert (counters.read_bytes, counters.write_bytes) == (0, 32 * 32 * 4)
    # The declaration must agree with the model, both ways
    for declare, pages in ((True, 13), (True, 10), (False, 6)):
        try:
            too_small_scene(declare, pages).settle_heap(pages, 1)
        except scene_mod.SceneError:
            continue
        raise AssertionError("declared %s at %d pages was accepted" % (declare, pages))
    unsettled = too_small_scene()
    try:
        program.run(unsettled)
    except ValueError:
        pass
    else:
        raise AssertionError("an unsettled verdict was rendered")


def test_checker_too_small():
    from tpz_model import program
    scene = too_small_scene()
    spec = {"name": "unit", "heap": {"pages": 6, "vertex_cap": 1}, "too_small": {"pass": 0},
            "surfaces": {"big": {"format": "RGBA8", "width": 1024, "height": 512, "init": {"seed": 4}},
                         "small": {"format": "RGBA8", "width": 32, "height": 32}},
            "passes": [{"frame": [1024, 512], "targets": [{"surface": "big"}],
                        "triangles": [[[-16, -16, 0.5], [2100, -16, 0.5], [-16, 1100, 0.5]]]},
                       {"frame": [32, 32], "targets": [{"surface": "small"}],
                        "triangles": [[[1, 1, 0.5], [9, 1, 0.5], [1, 9, 0.5]]]}]}
    with tempfile.TemporaryDirectory() as out:
        scene_path = os.path.join(out, "scene_in.json")
        with open(scene_path, "w") as handle:
            json.dump(spec, handle)
        subprocess.run([sys.executable, os.path.join(HERE, "gen_scene.py"), scene_path, "--out", out],
                       check=True, capture_output=True)
        with open(os.path.join(out, "meta.json")) as handle:
            meta = json.load(handle)
        with open(os.path.join(out, "apb.txt")) as handle:
            apb = handle.read()
        # The program checks the report before pass 1 is submitted
        assert "R 020 00000015 01ff007f" in apb and "R 02c 00010100 ffff01ff" in apb, apb
        for name, surface in scene.surfaces.items():
            surface.base = meta["surfaces"][name]["base"]
        scene.settle_heap(6, 1)
        memory, counters = program.run(scene)

        def run_checker(info=0x15, done=0x00010100, free=6, written=False):
            lines = []
            for name, surface in scene.surfaces.items():
                data = memory.data[name].copy()
                if written and name == "big":
                    data[100, 400] ^= 1
                words = data.reshape(-1, 4).view("<u4")[:, 0]
                lines += ["%010x %08x" % (surface.base + 4 * i, w) for i, w in enumerate(words.tolist())]
            with open(os.path.join(out, "mem_out.txt"), "w") as handle:
                handle.write("\n".join(lines) + "\n")
            log = ["02c %08x" % done, "020 %08x" % info, "024 00000000", "028 00000000", "060 %08x" % free,
                   "020 00000000", "02c 00020001", "060 00000006", "020 00000000",
                   "114 %08x" % counters.read_bytes, "118 00000000", "11c %08x" % counters.write_bytes,
                   "120 00000000", "124 00000000", "12c 00000000"]
            with open(os.path.join(out, "apb_log.txt"), "w") as handle:
                handle.write("\n".join(log) + "\n")
            with open(os.path.join(out, "tb_status.txt"), "w") as handle:
                handle.write("PASS 1000\n")
            return subprocess.run([sys.executable, os.path.join(HERE, "check_scene.py"), out],
                                  capture_output=True, text=True)

        result = run_checker()
        assert result.returncode == 0, result.stdout
        for fault, text in (({"info": 0x13}, "ERR_INFO code"), ({"info": 0x1000015}, "ERR_INFO context"),
                            ({"done": 0x00010000}, "reported aborted"), ({"free": 5}, "every page returned"),
                            ({"written": True}, "surface big")):
            result = run_checker(**fault)
            assert result.returncode == 1 and text in result.stdout, (fault, result.stdout)


# -----------------------------------------------------------------------------
# Runner
# -----------------------------------------------------------------------------
def main():
    tests = [(name, fn) for name, fn in sorted(globals().items()) if name.startswith("test_") and callable(fn)]
    passed = failed = 0
    for name, fn in tests:
        try:
            fn()
            passed += 1
        except Exception as error:  # noqa: BLE001
            failed += 1
            print("FAIL %s: %s: %s" % (name, type(error).__name__, error))
    print("test_model: %d passed, %d failed" % (passed, failed))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
