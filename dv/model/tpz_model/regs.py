# =============================================================================
# regs.py : register offsets read from the shared package
# =============================================================================
import os
import re

PACKAGE = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "..", "rtl", "pkg", "tpz_pkg.sv")

_PATTERN = re.compile(r"localparam\s+logic\s*\[[^\]]*\]\s*(\w+)\s*=\s*\d+'h([0-9a-fA-F_]+)\s*;")


def _read_package(path):
    with open(path) as handle:
        text = handle.read()
    return {name: int(digits.replace("_", ""), 16) for name, digits in _PATTERN.findall(text)}


_VALUES = _read_package(PACKAGE)

NAMES = (
    "REG_ID", "REG_CTRL", "REG_STATUS", "REG_IRQ_STATUS", "REG_SUBMIT", "REG_ERR_INFO",
    "REG_ERR_ADDR_LO", "REG_ERR_ADDR_HI", "REG_DONE_PASS",
    "REG_HEAP_BASE_LO", "REG_HEAP_BASE_HI", "REG_HEAP_PAGES", "REG_STACK_BASE_LO", "REG_STACK_BASE_HI",
    "REG_LOW_MARK", "REG_RESUME_MARK", "REG_VERTEX_CAP", "REG_HEAP_FREE",
    "REG_CTX_BASE", "REG_CTX_STRIDE", "CTX_TABLE_LO", "CTX_TABLE_HI", "CTX_BITMAP_LO", "CTX_BITMAP_HI",
    "CTX_LIST_LOG_LO", "CTX_LIST_LOG_HI", "CTX_VERTEX_LOG_LO", "CTX_VERTEX_LOG_HI", "CTX_EPOCH",
    "REG_RT_RD_LO", "REG_RT_RD_HI", "REG_RT_WR_LO", "REG_RT_WR_HI", "REG_FLUSHES", "REG_FENCE_LOG",
    "REG_TILES",
    "DESC_FRAME", "DESC_MODE", "DESC_SCISSOR_X", "DESC_SCISSOR_Y", "DESC_SAMPLE_POS_LO", "DESC_SAMPLE_POS_HI",
    "DESC_BLEND_CONST", "DESC_DS_BASE_LO", "DESC_DS_BASE_HI", "DESC_DS_PITCH", "DESC_DS_FORMAT",
    "DESC_DS_CLEAR", "DESC_DS_CONTROL", "DESC_STENCIL_FRONT", "DESC_STENCIL_FRONT_MASK",
    "DESC_STENCIL_BACK", "DESC_STENCIL_BACK_MASK", "DESC_RT_BASE", "DESC_RT_STRIDE",
    "RT_BASE_LO", "RT_BASE_HI", "RT_PITCH", "RT_FORMAT", "RT_BLEND", "RT_CLEAR_LO", "RT_CLEAR_HI",
    "RT_RESOLVE_LO", "RT_RESOLVE_HI", "RT_RESOLVE_PITCH",
)

_missing = [name for name in NAMES if name not in _VALUES]
if _missing:
    raise ImportError("register(s) missing from the package: " + ", ".join(_missing))
globals().update({name: _VALUES[name] for name in NAMES})

# Not in the package yet: the fence-log entry count follows the log register
REG_FENCE_COUNT = _VALUES.get("REG_FENCE_COUNT", 0x12C)
# The rejected-quad counter of the per-tile depth bounds, from the register map
REG_DEPTH_REJECTS = _VALUES.get("REG_DEPTH_REJECTS", 0x130)
TPZ_ID_VALUE = 0x54505A01
STATUS_HEAP_READY = 1 << 3
QUEUE_DEPTH = 4
CTRL_CLEAR_COUNTERS = 1 << 1
IRQ_ERROR = 1 << 1
ERR_BUS = 1
ERR_HEAP_TOO_SMALL = 2

__all__ = list(NAMES) + ["REG_FENCE_COUNT", "REG_DEPTH_REJECTS", "TPZ_ID_VALUE", "STATUS_HEAP_READY", "QUEUE_DEPTH",
                         "CTRL_CLEAR_COUNTERS", "IRQ_ERROR", "ERR_BUS", "ERR_HEAP_TOO_SMALL"]
