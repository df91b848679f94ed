#!/usr/bin/env python3
# =============================================================================
# check_assembled.py : sign-off items of the joined routed units
# =============================================================================
import argparse
import pathlib
import re
import sys

NUMBER = r"(-?\d+(?:\.\d+)?)"
MODELS = ("raw", "balanced")
CORNERS = ("WC", "BC")
CHECKS = ("max", "min")

PATTERNS = {
    "unit_netlist": re.compile(r"unit (\S+) (\S+) netlist read"),
    "unit_parasitics": re.compile(r"unit (\S+) parasitics read"),
    "annotation": re.compile(r"annotation unannotated (\d+) partial (\d+)"),
    "latency_raw": re.compile(r"latency raw (WC|BC) (\S+) (\S+) " + NUMBER),
    "latency_balanced": re.compile(r"latency balanced (WC|BC) (\S+) " + NUMBER + r" added " + NUMBER),
    "target": re.compile(r"target balanced (WC|BC) " + NUMBER),
    "worst": re.compile(r"worst (raw|balanced) (WC|BC) (max|min) " + NUMBER + r" tns " + NUMBER
                        + r" failing (\d+)"),
    "path": re.compile(r"(failing|crossing) (raw|balanced) (WC|BC) (max|min) " + NUMBER
                       + r" (\S+) (\S+) (\S+)"),
    "chain": re.compile(r"chain (\S+) (raw|balanced) (WC|BC) (max|min) " + NUMBER + r" (\S+) (\S+) (\S+)"),
    "done": re.compile(r"done"),
}


def main():
    parser = argparse.ArgumentParser(description="Fail on every unmet item of the joined units' timing.")
    parser.add_argument("build")
    parser.add_argument("report", type=pathlib.Path)
    parser.add_argument("--units", nargs="+", required=True)
    parser.add_argument("--signoff-models", nargs="+", default=["balanced"], choices=MODELS)
    parser.add_argument("--summary", type=pathlib.Path)
    args = parser.parse_args()

    failures = []
    netlists, parasitics, worst, chains = set(), set(), {}, {}
    done = False
    if not args.report.is_file():
        failures.append(f"missing report {args.report}")
        lines = []
    else:
        lines = args.report.read_text(errors="replace").splitlines()

    # Every line must be one of the known records
    for line in lines:
        stripped = line.strip()
        if not stripped:
            continue
        kind, found = None, None
        for name, pattern in PATTERNS.items():
            found = pattern.fullmatch(stripped)
            if found:
                kind = name
                break
        if kind is None:
            failures.append(f"unparsed line: {stripped}")
        elif kind == "unit_netlist":
            netlists.add(found.group(1))
        elif kind == "unit_parasitics":
            parasitics.add(found.group(1))
        elif kind == "worst":
            model, corner, check = found.group(1, 2, 3)
            worst[model, corner, check] = (float(found.group(4)), float(found.group(5)), int(found.group(6)))
        elif kind == "chain":
            chain, model, corner, check = found.group(1, 2, 3, 4)
            chains[chain, model, corner, check] = float(found.group(5))
        elif kind == "done":
            done = True

    # Every unit read with its parasitics
    for unit in args.units:
        if unit not in netlists:
            failures.append(f"unit {unit} missing from the joined netlist")
        if unit not in parasitics:
            failures.append(f"parasitics of {unit} not read")
    for unit in sorted((netlists | parasitics) - set(args.units)):
        failures.append(f"unit {unit} read but not expected")
    if not done:
        failures.append("timing run did not reach its end")

    # Worst slack of each model, corner and check
    figures = []
    for model in MODELS:
        for corner in CORNERS:
            for check in CHECKS:
                key = (model, corner, check)
                label = f"{model} {'setup' if check == 'max' else 'hold'} {corner}"
                if key not in worst:
                    failures.append(f"no worst slack for {label}")
                    continue
                slack, total, count = worst[key]
                figures.append(f"{model}_{'setup' if check == 'max' else 'hold'}_{corner.lower()}={slack}")
                if slack < 0 and model in args.signoff_models:
                    failures.append(f"negative slack {slack} ps for {label} (total {total} ps, "
                                    f"{count} endpoints)")
    if not chains:
        failures.append("no chain between units was timed")

    verdict = "PASS" if not failures else "FAIL"
    line = f"assembled {args.build}: {verdict} " + " ".join(figures)
    print(line)
    for failure in failures:
        print(f"  {failure}")
    if args.summary:
        with args.summary.open("w") as summary:
            summary.write(line + "\n")
            for failure in failures:
                summary.write(f"  {failure}\n")
    return 0 if not failures else 1


if __name__ == "__main__":
    sys.exit(main())
