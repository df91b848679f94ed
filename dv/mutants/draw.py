#!/usr/bin/env python3
# =============================================================================
# draw.py : draw the mutant lines and faults once
# =============================================================================
"""Draw mutant lines from the unit RTL with shuf and a fixed seed.

The table is written once and committed before any mutant is run. Later
draws only append rows.
"""
import argparse
import pathlib
import re
import subprocess

OPERATORS = [
    ("==", "!="),
    ("!=", "=="),
    ("&&", "||"),
    ("||", "&&"),
    (" < ", " > "),
    (" > ", " < "),
    (" + ", " - "),
    (" - ", " + "),
    ("1'b1", "1'b0"),
    ("1'b0", "1'b1"),
]

CONTROL = re.compile(r"valid|ready|state|count|ptr|full|empty|done|start|busy|grant|"
                     r"last|pop|push|take|owner|pending|stall|hold|fence|flush|abort")
ASSERTION = re.compile(r"\|->|\|=>|\$stable|\$past|\$isunknown|\$onehot")
SKIP = re.compile(r"^\s*(//|`|import|localparam|parameter|typedef|input|output|logic\b|"
                  r"module|endmodule|function|endfunction|assert|\w+\s*:\s*assert)")

def candidates(root, units):
    rows = []
    for pattern, test in units.items():
        for path in sorted(root.glob("rtl/" + pattern)):
            if path.name.endswith("_pkg.sv"):
                continue
            for number, text in enumerate(path.read_text().splitlines(), 1):
                if SKIP.match(text) or "TPZ_" in text or ASSERTION.search(text):
                    continue
                for old, new in OPERATORS:
                    if old in text:
                        kind = "control" if CONTROL.search(text) else "datapath"
                        rows.append((path.relative_to(root), number, text, old, new, kind, test))
                        break
    return rows


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--root", default=".")
    parser.add_argument("--seed", default="topazolite")
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--units", nargs="+", required=True,
                        help="file glob under rtl/ and its test, e.g. 'regs/tpz_regs*.sv=unit regs base event 1'")
    parser.add_argument("--table", default="dv/mutants/table.tsv")
    args = parser.parse_args()
    root = pathlib.Path(args.root).resolve()
    units = dict(item.split("=", 1) for item in args.units)
    pool = candidates(root, units)
    lines = "\n".join(str(i) for i in range(len(pool))) + "\n"
    seed = subprocess.run(["bash", "-c", f"yes {args.seed} | head -c 65536"],
                          capture_output=True, check=True).stdout
    seed_file = root / "build" / "mutants" / "seed"
    seed_file.parent.mkdir(parents=True, exist_ok=True)
    seed_file.write_bytes(seed)
    order = subprocess.run(["shuf", f"--random-source={seed_file}"], input=lines,
                           capture_output=True, text=True, check=True).stdout.split()
    table = root / args.table
    existing = table.read_text().splitlines() if table.exists() else []
    rows = [row for row in existing if row and not row.startswith(("#", "id\t"))]
    taken = {tuple(row.split("\t")[1:3]) for row in rows}
    want = {"control": args.count // 2, "datapath": args.count - args.count // 2}
    chosen = []
    for index in order:
        path, number, text, old, new, kind, test = pool[int(index)]
        if (str(path), str(number)) in taken or want[kind] == 0:
            continue
        want[kind] -= 1
        chosen.append((path, number, text.strip(), text.strip().replace(old, new, 1), kind, test))
        if not any(want.values()):
            break
    with table.open("a") as out:
        if not existing:
            out.write("# Deliberate test bugs. Each row is one fault applied to a copy of the RTL,"
                      " never to the product.\n")
            out.write("id\tfile\tline\told\tnew\tkind\ttest\n")
        # Ids are never reused, so a row removed for a gone line keeps its id
        first = max((int(row.split("\t")[0][1:]) + 1 for row in rows), default=0)
        for offset, (path, number, old, new, kind, test) in enumerate(chosen):
            out.write(f"M{first + offset:02d}\t{path}\t{number}\t{old}\t{new}\t{kind}\t{test}\n")


if __name__ == "__main__":
    main()
