#!/usr/bin/env python3
# =============================================================================
# check_shade.py : recompute the shader model's results
# =============================================================================
"""Check every line of shade_log.txt against the testbench shading function."""

import struct
import sys

MASK = 0xFFFFFFFF
ONE = 0x3F800000


def mix32(value):
    value &= MASK
    value ^= value >> 16
    value = (value * 0x7FEB352D) & MASK
    value ^= value >> 15
    value = (value * 0x846CA68B) & MASK
    value ^= value >> 16
    return value


def channel_bits(code):
    return struct.unpack("<I", struct.pack("<f", code / 256.0))[0]


def shade(pass_id, seq, x, y, target, alpha, discard_mode):
    h1 = mix32((pass_id << 24) ^ seq)
    colors = []
    discard = 0
    for pixel in range(4):
        px = x + (pixel & 1)
        py = y + (pixel >> 1)
        h2 = mix32(h1 ^ ((py << 16) | px))
        h3 = mix32(h2 ^ ((target * 0x9E3779B9) & MASK))
        channels = [channel_bits((h3 >> (8 * c)) & 0xFF) for c in range(4)]
        if not alpha:
            channels[3] = ONE
        colors.extend(channels)
        if discard_mode and (mix32(h2 ^ 0x0D15CA4D) & 0xF) == 0:
            discard |= 1 << pixel
    return discard, colors


def main():
    if len(sys.argv) != 2:
        print("usage: check_shade.py shade_log.txt")
        return 2
    try:
        with open(sys.argv[1]) as log:
            lines = log.read().splitlines()
    except OSError as error:
        print(f"check_shade: {error}")
        return 1
    if not lines or not lines[0].startswith("modes "):
        print("check_shade: missing modes line")
        return 1
    _, alpha, discard_mode = lines[0].split()
    alpha = int(alpha)
    discard_mode = int(discard_mode)

    passed = 0
    failed = 0
    discards = 0
    for number, line in enumerate(lines[1:], start=2):
        fields = line.split()
        if len(fields) != 22:
            print(f"check_shade: line {number} cannot be parsed")
            failed += 1
            continue
        pass_id, seq, x, y = (int(field, 16) for field in fields[:4])
        target = int(fields[4])
        seen_discard = int(fields[5], 16)
        seen_colors = [int(field, 16) for field in fields[6:]]
        discard, colors = shade(pass_id, seq, x, y, target, alpha, discard_mode)
        discards += bin(discard).count("1")
        if discard == seen_discard and colors == seen_colors:
            passed += 1
        else:
            failed += 1
            if failed <= 5:
                print(f"check_shade: line {number} differs: {line}")
    if passed + failed == 0:
        print("check_shade: no results in the log")
        return 1
    if discard_mode and discards == 0:
        print("check_shade: discard mode on but no pixel discarded")
        failed += 1
    print(f"check_shade: {passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
