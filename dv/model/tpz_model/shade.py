# =============================================================================
# shade.py : testbench shading function
# =============================================================================
import numpy as np

MASK32 = 0xFFFFFFFF


def mix32(h):
    h = np.asarray(h, dtype=np.uint64) & MASK32
    h ^= h >> np.uint64(16)
    h = (h * np.uint64(0x7FEB352D)) & MASK32
    h ^= h >> np.uint64(15)
    h = (h * np.uint64(0x846CA68B)) & MASK32
    h ^= h >> np.uint64(16)
    return h


def _h2(pass_id, seq, xs, ys):
    h1 = mix32(((pass_id << 24) ^ seq) & MASK32)
    position = (np.asarray(ys, dtype=np.uint64) << np.uint64(16)) | np.asarray(xs, dtype=np.uint64)
    return mix32(h1 ^ position)


def colour(pass_id, seq, target, xs, ys, shade_alpha=True):
    """binary32 bits of RGBA, shape xs.shape + (4,)."""
    h2 = _h2(pass_id, seq, xs, ys)
    h3 = mix32(h2 ^ np.uint64((target * 0x9E3779B9) & MASK32))
    channels = []
    for c in range(4):
        code = ((h3 >> np.uint64(8 * c)) & np.uint64(0xFF)).astype(np.float32) / np.float32(256.0)
        channels.append(code.view(np.uint32))
    if not shade_alpha:
        channels[3] = np.full(channels[3].shape, 0x3F800000, dtype=np.uint32)
    return np.stack(channels, axis=-1).astype(np.uint32)


def discarded(pass_id, seq, xs, ys, shade_discard=False):
    h2 = _h2(pass_id, seq, xs, ys)
    if not shade_discard:
        return np.zeros(h2.shape, dtype=bool)
    return (mix32(h2 ^ np.uint64(0x0D15CA4D)) & np.uint64(0xF)) == 0
