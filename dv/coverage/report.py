#!/usr/bin/env python3
# =============================================================================
# report.py : line, branch and cover point figures from merged data
# =============================================================================
import argparse
import collections
import fnmatch
import glob
import os
import re
import sys

BUILDS = ("base", "wide")
LINE_KINDS = {"block", "if", "else", "elsif", "case"}
BRANCH_KINDS = {"if", "else", "cond_then", "cond_else"}
ARM_KINDS = LINE_KINDS - {"block"} | BRANCH_KINDS
RECORD = re.compile(r"^C '(.*)' (\d+)$")
COVER_LABEL = re.compile(r"`COVER_(PLAN|RANGE)\(\s*(\w+)\s*,")

# Units by file name, first match wins
UNITS = [
    ("registers",        "rtl/regs/*"),
    ("setup",            "rtl/bin/tpz_setup*"),
    ("walker",           "rtl/bin/tpz_walker*"),
    ("list writer",      "rtl/bin/tpz_l*"),
    ("heap manager",     "rtl/bin/tpz_heap*"),
    ("pass sequencer",   "rtl/pass/*"),
    ("list reader",      "rtl/render/tpz_l[ri]*"),
    ("rasterizer",       "rtl/render/tpz_r[ae]*"),
    ("depth",            "rtl/render/tpz_depth*"),
    ("ordering buffer",  "rtl/render/tpz_order*"),
    ("blend",            "rtl/render/tpz_blend*"),
    ("blend",            "rtl/render/tpz_conv*"),
    ("tile buffer",      "rtl/render/tpz_tile_buffer*"),
    ("load and store",   "rtl/render/tpz_ldst*"),
    ("memory fabric",    "rtl/mem/*"),
    ("common",           "rtl/common/*"),
    ("top",              "rtl/top/*"),
]


class ReportError(Exception):
    pass


def unit_of(source):
    for name, pattern in UNITS:
        if fnmatch.fnmatch(source, pattern):
            return name
    raise ReportError(f"{source} belongs to no unit")


def parse_span(text):
    lines = set()
    for part in text.split(","):
        if not part:
            continue
        low, _, high = part.partition("-")
        lines.update(range(int(low), int(high or low) + 1))
    return lines


# -----------------------------------------------------------------------------
# Coverage data
# -----------------------------------------------------------------------------
def read_data(path, root):
    """Points under rtl/ summed over instances, and user cover points by hierarchy."""
    points = {}
    covers = {}
    with open(path, encoding="utf-8") as data:
        for number, text in enumerate(data, 1):
            text = text.rstrip("\n")
            if not text or text.startswith("#"):
                continue
            match = RECORD.match(text)
            if not match:
                raise ReportError(f"line {number} of {path} not understood")
            fields = {}
            for item in match.group(1).split("\x01")[1:]:
                key, _, value = item.partition("\x02")
                fields[key] = value
            missing = {"t", "f", "l", "n", "o", "h"} - fields.keys()
            if missing:
                raise ReportError(f"line {number} of {path} lacks {sorted(missing)}")
            count = int(match.group(2))
            kind = fields["t"]
            comment = fields["o"]
            if kind == "user":
                # A point inside a generate block is named block__DOT__point
                name = fields["h"].replace("__DOT__", ".")
                covers[name] = covers.get(name, 0) + count
                continue
            if kind == "line" and comment not in LINE_KINDS:
                raise ReportError(f"line point of kind {comment!r} on line {number}")
            if kind == "branch" and comment not in BRANCH_KINDS:
                raise ReportError(f"branch point of kind {comment!r} on line {number}")
            if kind not in ("line", "branch"):
                raise ReportError(f"point of type {kind!r} on line {number}")
            source = os.path.relpath(fields["f"], root)
            if not source.startswith("rtl/"):
                continue
            key = (source, int(fields["l"]), int(fields["n"]), kind, comment)
            old_count, span = points.get(key, (0, set()))
            points[key] = (old_count + count, span | parse_span(fields.get("S", "")))
    return points, covers


# -----------------------------------------------------------------------------
# Exclusions
# -----------------------------------------------------------------------------
def read_exclusions(path, root, build):
    """Rows of [BUILD:]GLOB WHERE REASON for the build measured.

    WHERE is * (the whole file), N or N-M (lines), "text" (every line holding
    the text) or "first".."last" (from a line holding first to the next line
    holding last, for every such pair) or last:"text" (every point whose
    span ends on a line holding the text). A row with a BUILD prefix applies
    to that build alone.
    """
    rows = []
    with open(path, encoding="utf-8") as table:
        for number, text in enumerate(table, 1):
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            match = re.match(r'^(\S+)\s+(\*|\d+|\d+-\d+|"[^"]+"(?:\.\."[^"]+")?|last:"[^"]+")\s+(\S.*)$',
                             text)
            if not match:
                raise ReportError(f"exclusion on line {number} of {path} needs a file, "
                                  f"a place and a reason")
            pattern, where, reason = match.groups()
            # A stray second place must not pass for a reason
            if len(reason.split()) < 2 or reason.startswith(('"', "last:")):
                raise ReportError(f"exclusion on line {number} of {path} needs a written reason")
            only, _, rest = pattern.rpartition(":")
            if only:
                if only not in BUILDS:
                    raise ReportError(f"exclusion on line {number} names build {only!r}")
                if only != build:
                    continue
                pattern = rest
            files = sorted(os.path.relpath(name, root) for name in
                           glob.glob(os.path.join(root, pattern), recursive=True))
            if not files:
                raise ReportError(f"exclusion on line {number} names no file")
            lines = {}
            for source in files:
                if where == "*":
                    lines[source] = None
                elif where.startswith("last:"):
                    needle = where[6:-1]
                    with open(os.path.join(root, source), encoding="utf-8") as code:
                        lines[source] = ("last", {index for index, line in
                                                  enumerate(code, 1) if needle in line})
                elif where.startswith('"'):
                    first, _, last = where[1:-1].partition('".."')
                    with open(os.path.join(root, source), encoding="utf-8") as code:
                        lines[source] = text_lines(code.readlines(), first, last)
                else:
                    low, _, high = where.partition("-")
                    lines[source] = set(range(int(low), int(high or low) + 1))
            rows.append({"text": f"{only + ':' if only else ''}{pattern} {where}", "reason": reason, "lines": lines,
                         "hit_lines": set(), "hit_arms": set()})
    return rows


def text_lines(code, first, last):
    chosen = set()
    inside = False
    for index, line in enumerate(code, 1):
        if not inside and first in line:
            inside = bool(last)
            chosen.add(index)
            if inside and last in line[line.index(first) + len(first):]:
                inside = False
        elif inside:
            chosen.add(index)
            inside = last not in line
    return chosen


def exclusion_for(rows, source, lines, comment):
    """The first row that takes every line of a point's span."""
    for row in rows:
        if source not in row["lines"]:
            continue
        chosen = row["lines"][source]
        if isinstance(chosen, tuple):
            # A block ends on a statement, an operator arm does not
            if comment not in ("cond_then", "cond_else") and lines and max(lines) in chosen[1]:
                return row
        elif chosen is None or (lines and lines <= chosen):
            return row
    return None


# -----------------------------------------------------------------------------
# Figures
# -----------------------------------------------------------------------------
def percent(hit, total):
    return f"{100.0 * hit / total:5.1f}%" if total else "    -"


def figures(points, rows):
    """Per-file line and arm counts after exclusions, and the missed items."""
    line_state = collections.defaultdict(dict)
    arms = collections.defaultdict(lambda: [0, 0])
    missed = []
    for (source, line, column, kind, comment), (count, span) in sorted(points.items()):
        row = exclusion_for(rows, source, span or {line}, comment)
        if comment in ARM_KINDS:
            if row:
                row["hit_arms"].add((source, line, column, comment))
            else:
                arms[source][1] += 1
                if count:
                    arms[source][0] += 1
                else:
                    missed.append(f"{source}:{line}:{column} {comment} arm")
        if comment in ("cond_then", "cond_else"):
            continue
        for covered in span:
            if row:
                row["hit_lines"].add((source, covered))
                continue
            # A line in more than one span is hit only when every span is hit
            line_state[source][covered] = line_state[source].get(covered, True) and count > 0
    for source, lines in line_state.items():
        missed.extend(f"{source}:{line} line" for line, hit in sorted(lines.items()) if not hit)
    return line_state, arms, missed


def return_blocks(points, root):
    """Line and branch points of blocks whose last statement is a return.

    Verilator 5.052 counts no such block even when it runs, so these points
    read as missed until the function is written without the return.
    """
    texts = {}
    lines = set()
    arms = set()
    for (source, line, column, kind, comment), (count, span) in points.items():
        if comment in ("cond_then", "cond_else"):
            continue
        if source not in texts:
            with open(os.path.join(root, source), encoding="utf-8") as code:
                texts[source] = code.read().splitlines()
        last = max(span or {line})
        if re.search(r"\breturn\b", texts[source][last - 1]):
            lines.update((source, covered) for covered in (span or {line}))
            if comment in ARM_KINDS:
                arms.add((source, line, column, comment))
    return len(lines), len(arms)


def measure(build, data, filelist, args):
    """Figures of one build: prints its table and returns its totals and covers."""
    points, covers = read_data(data, args.root)
    rows = read_exclusions(args.exclusions, args.root, build)
    if not points:
        raise ReportError(f"no points under rtl/ in the {build} data")

    # Every module file of the build must be in the data
    with open(filelist, encoding="utf-8") as listing:
        expected = {os.path.relpath(line.strip(), args.root) for line in listing
                    if line.strip().endswith(".sv") and not line.strip().endswith("_pkg.sv")}
    measured = {key[0] for key in points}
    absent = sorted(expected - measured)

    line_state, arms, missed = figures(points, rows)

    # Per unit and total
    units = collections.defaultdict(lambda: [0, 0, 0, 0])
    per_file = []
    for source in sorted(set(line_state) | set(arms)):
        counts = (sum(line_state[source].values()), len(line_state[source]),
                  arms[source][0], arms[source][1])
        per_file.append((source, counts))
        unit = units[unit_of(source)]
        for index, value in enumerate(counts):
            unit[index] += value
    total = [sum(unit[index] for unit in units.values()) for index in range(4)]

    print(f"{build} build")
    print(f"{'unit':22} {'lines':>15} {'':>6}   {'branches':>13} {'':>6}")
    for name in dict.fromkeys(name for name, _ in UNITS):
        if name not in units:
            continue
        line_hit, line_total, arm_hit, arm_total = units[name]
        print(f"{name:22} {line_hit:7}/{line_total:<7} {percent(line_hit, line_total)}"
              f"   {arm_hit:6}/{arm_total:<6} {percent(arm_hit, arm_total)}")
    line_hit, line_total, arm_hit, arm_total = total
    print(f"{'total':22} {line_hit:7}/{line_total:<7} {percent(line_hit, line_total)}"
          f"   {arm_hit:6}/{arm_total:<6} {percent(arm_hit, arm_total)}")

    with open(f"{args.missed}.{build}", "w", encoding="utf-8") as listing:
        for source, (lh, lt, ah, at) in per_file:
            listing.write(f"# {source} lines {lh}/{lt} branches {ah}/{at}\n")
        listing.write("\n".join(missed) + "\n")

    # Structural files hold no statement, so they carry no point
    print()
    for source in absent:
        print(f"no points in {source}")

    # Exclusions in use, and the blocks ending in return that are measured
    print()
    for row in rows:
        print(f"excluded {row['text']}: {len(row['hit_lines'])} lines, "
              f"{len(row['hit_arms'])} branches ({row['reason']})")
        if not row["hit_lines"] and not row["hit_arms"]:
            raise ReportError(f"exclusion {row['text']} matches no point in the {build} build")
    return_lines, return_arms = return_blocks(points, args.root)
    print(f"blocks ending in a return statement, counted and never hit by Verilator: "
          f"{return_lines} lines, {return_arms} branches")
    print()
    return total, covers


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", nargs=3, action="append", required=True,
                        metavar=("NAME", "DATA", "FILELIST"),
                        help="a build, its merged data and the RTL file list it must measure")
    parser.add_argument("--root", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--covers", required=True, help="source of the cover points")
    parser.add_argument("--target", type=float, required=True)
    parser.add_argument("--missed", required=True,
                        help="write the missed lines and arms of each build here, .NAME appended")
    args = parser.parse_args()

    results = {}
    for build, data, filelist in args.build:
        if build not in BUILDS:
            raise ReportError(f"unknown build {build}")
        results[build] = measure(build, data, filelist, args)

    # Cover points. A parameter-range point (COVER_RANGE) must be hit in every
    # build that declares it, any other point (COVER_PLAN) in one build.
    with open(args.covers, encoding="utf-8") as source:
        labels = COVER_LABEL.findall(source.read())
    if not labels:
        raise ReportError(f"no cover points declared in {args.covers}")
    builds = list(results)
    print(f"{'cover point':36} " + " ".join(f"{build:>9}" for build in builds))
    unhit = []
    cover_total = 0
    for kind, label in labels:
        counts = {}
        for build in builds:
            found = [count for name, count in results[build][1].items()
                     if name.rsplit(".", 1)[-1] == label]
            if len(found) > 1:
                raise ReportError(f"cover point {label} found {len(found)} times in {build}")
            if found:
                counts[build] = found[0]
        if not counts:
            # A point that only the other build declares is absent here
            if set(builds) == set(BUILDS):
                raise ReportError(f"cover point {label} not in the data of any build")
            print(f"{label:36} not declared in {', '.join(builds)}")
            continue
        print(f"{label:36} " + " ".join(f"{counts[b]:9}" if b in counts else f"{'-':>9}"
                                         for b in builds))
        cover_total += 1
        if kind == "RANGE":
            short = [b for b, count in counts.items() if count == 0]
            if short:
                unhit.append(f"{label} ({', '.join(short)})")
        elif not any(counts.values()):
            unhit.append(label)

    # Summary
    print()
    shortfall = []
    for build in builds:
        line_hit, line_total, arm_hit, arm_total = results[build][0]
        line_rate = 100.0 * line_hit / line_total
        arm_rate = 100.0 * arm_hit / arm_total
        print(f"coverage {build} lines {line_rate:.1f}% ({line_hit}/{line_total}), "
              f"branches {arm_rate:.1f}% ({arm_hit}/{arm_total}), target {args.target:.0f}%")
        if line_rate < args.target:
            shortfall.append(f"{build} lines {line_rate:.1f}%")
        if arm_rate < args.target:
            shortfall.append(f"{build} branches {arm_rate:.1f}%")
    print(f"coverage cover points {cover_total - len(unhit)}/{cover_total} hit")
    if unhit:
        shortfall.append(f"{len(unhit)} cover points not hit ({', '.join(unhit)})")
    if shortfall:
        print("coverage SHORTFALL: " + "; ".join(shortfall))
        return 3
    print("coverage target met")
    return 0


if __name__ == "__main__":
    try:
        sys.exit(main())
    except (ReportError, OSError, ValueError) as error:
        print(f"report: {error}", file=sys.stderr)
        sys.exit(1)
