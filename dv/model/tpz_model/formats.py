# =============================================================================
# formats.py : render-target formats and their conversions
# =============================================================================
import numpy as np

from . import fp

FMT_NONE, FMT_RGBA8, FMT_RGB10A2, FMT_RGBA16F, FMT_R32F = range(5)
DS_NONE, DS_D16, DS_D24S8, DS_D32F, DS_S8 = range(5)

COLOUR_BYTES = {FMT_RGBA8: 4, FMT_RGB10A2: 4, FMT_RGBA16F: 8, FMT_R32F: 4}
DS_BYTES = {DS_D16: 2, DS_D24S8: 4, DS_D32F: 4, DS_S8: 1}
HAS_DEPTH = (DS_D16, DS_D24S8, DS_D32F)
HAS_STENCIL = (DS_D24S8, DS_S8)

CHANNEL_BITS = {
    FMT_RGBA8: (0xFF, 0xFF00, 0xFF0000, 0xFF000000),
    FMT_RGB10A2: (0x3FF, 0x3FF << 10, 0x3FF << 20, 0x3 << 30),
    FMT_RGBA16F: (0xFFFF, 0xFFFF << 16, 0xFFFF << 32, 0xFFFF << 48),
    FMT_R32F: (0xFFFFFFFF, 0, 0, 0),
}

# Channels a format lacks: G and B read 0.0, alpha reads 1.0
MISSING = (0, 0, 0, fp.ONE)


def to_word(data):
    """Little-endian bytes (..., n) to uint64 (...)."""
    data = np.asarray(data, dtype=np.uint8)
    word = np.zeros(data.shape[:-1], dtype=np.uint64)
    for i in range(data.shape[-1]):
        word |= data[..., i].astype(np.uint64) << np.uint64(8 * i)
    return word


def from_word(word, nbytes):
    word = np.asarray(word, dtype=np.uint64)
    out = np.empty(word.shape + (nbytes,), dtype=np.uint8)
    for i in range(nbytes):
        out[..., i] = ((word >> np.uint64(8 * i)) & np.uint64(0xFF)).astype(np.uint8)
    return out


def decode(fmt, data):
    """Stored colour bytes (..., bpp) to binary32 channels (..., 4)."""
    word = to_word(data)
    channels = np.empty(word.shape + (4,), dtype=np.uint32)
    if fmt == FMT_RGBA8:
        for c in range(4):
            channels[..., c] = fp.unorm_to_f32((word >> np.uint64(8 * c)) & np.uint64(0xFF), 8)
    elif fmt == FMT_RGB10A2:
        for c in range(3):
            channels[..., c] = fp.unorm_to_f32((word >> np.uint64(10 * c)) & np.uint64(0x3FF), 10)
        channels[..., 3] = fp.unorm_to_f32((word >> np.uint64(30)) & np.uint64(0x3), 2)
    elif fmt == FMT_RGBA16F:
        for c in range(4):
            channels[..., c] = fp.f16_to_f32(((word >> np.uint64(16 * c)) & np.uint64(0xFFFF)).astype(np.uint16))
    elif fmt == FMT_R32F:
        r = (word & np.uint64(0xFFFFFFFF)).astype(np.uint32)
        channels[..., 0] = np.where(fp.is_nan(r), fp.CANONICAL_NAN, fp.flush(r))
        for c in range(1, 4):
            channels[..., c] = MISSING[c]
    else:
        raise ValueError("colour format %d" % fmt)
    return channels


def encode(fmt, channels):
    """binary32 channels (..., 4) to a uint64 word (...) of the stored format."""
    channels = np.asarray(channels, dtype=np.uint32)
    word = np.zeros(channels.shape[:-1], dtype=np.uint64)
    if fmt == FMT_RGBA8:
        for c in range(4):
            word |= fp.f32_to_unorm(channels[..., c], 8).astype(np.uint64) << np.uint64(8 * c)
    elif fmt == FMT_RGB10A2:
        for c in range(3):
            word |= fp.f32_to_unorm(channels[..., c], 10).astype(np.uint64) << np.uint64(10 * c)
        word |= fp.f32_to_unorm(channels[..., 3], 2).astype(np.uint64) << np.uint64(30)
    elif fmt == FMT_RGBA16F:
        for c in range(4):
            word |= fp.f32_to_f16(channels[..., c]).astype(np.uint64) << np.uint64(16 * c)
    elif fmt == FMT_R32F:
        word |= channels[..., 0].astype(np.uint64)
    else:
        raise ValueError("colour format %d" % fmt)
    return word


def write_bits(fmt, write_mask):
    """Bit mask of the channels enabled in a 4-bit write mask (bit 0 R)."""
    mask = 0
    for c in range(4):
        if write_mask >> c & 1:
            mask |= CHANNEL_BITS[fmt][c]
    return mask


# -----------------------------------------------------------------------------
# Depth
# -----------------------------------------------------------------------------
def depth_from_f32(fmt, z):
    if fmt == DS_D16:
        return fp.rint(fp.fmul(fp.clamp01(z), fp.bits(65535.0))).astype(np.uint64)
    if fmt == DS_D24S8:
        return fp.rint(fp.fmul(fp.clamp01(z), fp.bits(16777215.0))).astype(np.uint64)
    if fmt == DS_D32F:
        return np.asarray(z, dtype=np.uint64)
    raise ValueError("depth format %d" % fmt)
