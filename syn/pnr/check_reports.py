#!/usr/bin/env python3
# =============================================================================
# check_reports.py : sign-off items of one routed unit
# =============================================================================
import argparse
import pathlib
import re
import sys

NUMBER = r"(-?\d+(?:\.\d+)?)"


def read(path, failures):
    if not path.is_file():
        failures.append(f"missing report {path.name}")
        return None
    return path.read_text(errors="replace")


def slack_sections(text, failures):
    """Worst slack and total negative slack of each section, keyed by title."""
    sections = {}
    title = None
    skipped = re.compile(
        r"(max_delay/setup|min_delay/hold) group \S+|Required Actual|Endpoint\s+Delay\s+Delay\s+Slack|-+"
    )
    for line in text.splitlines():
        stripped = line.strip()
        if not stripped:
            continue
        header = re.fullmatch(r"(corner \S+|all corners) path_delay (max|min)", stripped)
        if header:
            title = f"{header.group(1)} {header.group(2)}"
            sections[title] = {}
            continue
        if re.fullmatch(r"(nets routed|cells) .*", stripped):
            title = None
            continue
        endpoint = re.fullmatch(r"\S+ \(\S+\)\s+" + NUMBER + r"\s+" + NUMBER + r"\s+" + NUMBER
                                + r" \((MET|VIOLATED)\)", stripped)
        worst = re.fullmatch(r"worst slack (?:max|min) " + NUMBER, stripped)
        total = re.fullmatch(r"tns (?:max|min) " + NUMBER, stripped)
        if title is None or not (endpoint or worst or total or skipped.fullmatch(stripped)):
            failures.append(f"unparsed line: {stripped}")
            continue
        found = sections[title]
        if endpoint:
            slack = float(endpoint.group(3))
            found["worst"] = min(slack, found.get("worst", slack))
        elif worst:
            found["reported"] = float(worst.group(1))
        elif total:
            found["tns"] = float(total.group(1))
    return sections


def main():
    parser = argparse.ArgumentParser(description="Fail on every unmet sign-off item of a routed unit.")
    parser.add_argument("unit")
    parser.add_argument("flow_dir", type=pathlib.Path)
    parser.add_argument("--summary", type=pathlib.Path)
    args = parser.parse_args()

    reports = args.flow_dir / "reports" / "asap7" / args.unit / "base"
    logs = args.flow_dir / "logs" / "asap7" / args.unit / "base"
    failures = []
    figures = {}

    # Slack at each corner, routed nets, cells
    signoff = read(reports / "6_signoff.rpt", failures)
    if signoff is not None:
        sections = slack_sections(signoff, failures)
        for title, key in (("corner WC max", "setup_wc"), ("corner BC min", "hold_bc"),
                           ("corner BC max", "setup_bc"), ("corner WC min", "hold_wc"),
                           ("all corners max", "setup_all"), ("all corners min", "hold_all")):
            found = sections.get(title, {})
            worst = found.get("reported", found.get("worst"))
            if worst is None:
                failures.append(f"no worst slack for {title}")
                continue
            figures[key] = worst
            if worst < 0:
                failures.append(f"negative slack {worst} ps for {title}")
        for title, key in (("all corners max", "tns_setup"), ("all corners min", "tns_hold")):
            total = sections.get(title, {}).get("tns")
            if total is None:
                failures.append(f"no total negative slack for {title}")
            else:
                figures[key] = total
        nets = re.search(r"^nets routed (\d+) unrouted (\d+)$", signoff, re.M)
        if nets is None:
            failures.append("no routed net count")
        else:
            figures["nets"] = int(nets.group(1))
            figures["unrouted"] = int(nets.group(2))
            if figures["unrouted"] or not figures["nets"]:
                failures.append(f"{figures['unrouted']} unrouted nets of {figures['nets'] + figures['unrouted']}")
        cells = re.search(r"^cells (\d+) area " + NUMBER + "$", signoff, re.M)
        if cells is None:
            failures.append("no cell count")
        else:
            figures["cells"] = int(cells.group(1))
            figures["area"] = float(cells.group(2))

    # Violations left by the router
    route_log = read(logs / "5_2_route.log", failures)
    if route_log is not None:
        counts = re.findall(r"Number of violations = (\d+)", route_log)
        if not counts:
            failures.append("no violation count in the detailed routing log")
        else:
            figures["drc"] = int(counts[-1])
            if figures["drc"]:
                failures.append(f"{figures['drc']} violations after detailed routing")

    drc_report = read(reports / "5_route_drc.rpt", failures)
    if drc_report is not None:
        listed = len(re.findall(r"^\s*violation type", drc_report, re.M))
        if listed:
            failures.append(f"{listed} violations listed in the router's report")

    # Layout written, and the reset exception of the constraints taken off
    results = args.flow_dir / "results" / "asap7" / args.unit / "base"
    if not (results / "6_final.gds").is_file():
        failures.append("missing layout 6_final.gds")
    final_sdc = read(results / "6_final.sdc", failures)
    if final_sdc is not None and "set_false_path" in final_sdc:
        failures.append("a false path is left in the final constraints, so resets were not timed")

    line = " ".join(f"{key}={value}" for key, value in figures.items())
    verdict = "PASS" if not failures else "FAIL"
    print(f"{args.unit}: {verdict} {line}")
    for failure in failures:
        print(f"  {failure}")
    if args.summary:
        with args.summary.open("a") as summary:
            summary.write(f"{args.unit} {verdict} {line}\n")
    return 0 if not failures else 1


if __name__ == "__main__":
    sys.exit(main())
