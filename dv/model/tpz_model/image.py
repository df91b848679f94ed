# =============================================================================
# image.py : surface images as runs of equal words
# =============================================================================
import bisect

import numpy as np

BYTE_MASKS = np.array([0xFF, 0xFF00, 0xFF0000, 0xFF000000], dtype=np.uint32)


def surface_runs(memory, surface):
    """(addr, count, word, mask) for each run of equal defined words, row by row.

    Undefined words are left out, and a word's undefined bytes read as zero.
    """
    for y in range(surface.height):
        data, defined = memory.row(surface.name, y)
        words = data.view("<u4")
        masks = (defined.reshape(-1, 4).astype(np.uint32) * BYTE_MASKS).sum(axis=1).astype(np.uint32)
        words = words & masks
        change = np.ones(words.size, bool)
        change[1:] = (words[1:] != words[:-1]) | (masks[1:] != masks[:-1])
        starts = np.nonzero(change)[0]
        ends = np.append(starts[1:], words.size)
        row_base = surface.base + y * surface.pitch
        for start, end in zip(starts.tolist(), ends.tolist()):
            mask = int(masks[start])
            if mask:
                yield row_base + 4 * start, end - start, int(words[start]), mask


def format_run(addr, count, word, mask):
    if count == 1:
        return "%010x %08x %08x" % (addr, word, mask)
    return "%010x %08x %08x %x" % (addr, word, mask, count)


def read_runs(path, fields):
    """Lines of 'addr value...' with an optional count, in hex, as sorted runs.

    ``fields`` is the number of fields of a single word's line. Raises
    ValueError on a line that does not parse or on overlapping runs.
    """
    runs = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            parts = line.split()
            if not parts:
                continue
            if len(parts) not in (fields, fields + 1):
                raise ValueError("line %d: '%s'" % (number, line.strip()))
            values = [int(v, 16) for v in parts]
            count = values[fields] if len(parts) > fields else 1
            if count < 1:
                raise ValueError("line %d: empty run" % number)
            runs.append((values[0], count) + tuple(values[1:fields]))
    runs.sort()
    for before, after in zip(runs, runs[1:]):
        if before[0] + 4 * before[1] > after[0]:
            raise ValueError("runs at %010x and %010x overlap" % (before[0], after[0]))
    return runs


class RunImage:
    """Sorted, non-overlapping runs of words, looked up by address."""

    def __init__(self, runs):
        self.runs = runs
        self.starts = [run[0] for run in runs]

    def covers(self, first, end):
        """The first address in [first, end) that no run holds, or None."""
        addr = first
        index = bisect.bisect_right(self.starts, addr) - 1
        while addr < end:
            if index < 0 or index >= len(self.runs) or self.runs[index][0] + 4 * self.runs[index][1] <= addr:
                index += 1
                if index >= len(self.runs) or self.runs[index][0] > addr:
                    return addr
                continue
            addr = self.runs[index][0] + 4 * self.runs[index][1]
            index += 1
        return None

    def pieces(self, first, end):
        """(addr, count, values) of the runs cut to [first, end)."""
        index = max(bisect.bisect_right(self.starts, first) - 1, 0)
        while index < len(self.runs) and self.runs[index][0] < end:
            start, count = self.runs[index][:2]
            stop = start + 4 * count
            if stop > first:
                low, high = max(start, first), min(stop, end)
                yield low, (high - low) // 4, self.runs[index][2:]
            index += 1


def overlaps(first_runs, second_runs):
    """(low, high, first values, second values) where two sorted run lists meet."""
    first_iter, second_iter = iter(first_runs), iter(second_runs)
    a, b = next(first_iter, None), next(second_iter, None)
    while a is not None and b is not None:
        a_end, b_end = a[0] + 4 * a[1], b[0] + 4 * b[1]
        low, high = max(a[0], b[0]), min(a_end, b_end)
        if low < high:
            yield low, high, a[2], b[2]
        if a_end <= b_end:
            a = next(first_iter, None)
        if b_end <= a_end:
            b = next(second_iter, None)


def differences(expected, seen, first, end):
    """Addresses in [first, end) where a seen word differs from an expected one under its mask."""
    bad = []
    for low, high, (word, mask), values in overlaps(expected.pieces(first, end), seen.pieces(first, end)):
        if (values[0] ^ word) & mask:
            bad.extend(range(low, high, 4))
    return bad
