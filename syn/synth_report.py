#!/usr/bin/env python3
"""Synthesis figures of whole blocks, checked against the clock."""

import argparse
import pathlib
import sys

BUILD = pathlib.Path("build/synth")
FIGURES = ("cells", "registers", "area", "worst_slack_ps", "estimate_slack_ps")


def read_summary(top, problems):
    path = BUILD / top / "summary.txt"
    if not path.is_file():
        problems.append(f"{top}: synthesis summary {path} is missing")
        return None
    lines = path.read_text().splitlines()

    # Figures at the head of the summary, one name and value a line
    values = {}
    for line in lines:
        words = line.split()
        if len(words) == 2 and words[0] in FIGURES + ("memories_cut_to_one_word",):
            values[words[0]] = words[1]
    for key in FIGURES:
        if key not in values:
            problems.append(f"{top}: summary gives no {key}")
            continue
        try:
            values[key] = float(values[key])
        except ValueError:
            problems.append(f"{top}: {key} '{values[key]}' is not a number")
            del values[key]
    if values.get("memories_cut_to_one_word") != "no":
        problems.append(f"{top}: summary does not say that every memory is whole")

    # Port path counts: every path from an input straight to an output, and the failing ones
    # from an input or to an output
    ports = {}
    try:
        start = lines.index("Port paths (ports.txt)")
    except ValueError:
        problems.append(f"{top}: summary has no port path section")
        return values
    for line in lines[start + 2:start + 5]:
        words = line.split()
        if len(words) != 3 or words[0] not in ("through", "in", "out") or not words[1].isdigit():
            problems.append(f"{top}: unparsed port path line '{line}'")
            continue
        ports[words[0]] = int(words[1])
    for kind in ("through", "in", "out"):
        if kind not in ports:
            problems.append(f"{top}: summary gives no count of {kind} paths")
    values["ports"] = ports
    return values


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("tops", nargs="+", help="tops synthesized by make synth")
    args = parser.parse_args()

    problems = []
    failures = []
    print(f"{'Top':14} {'Cells':>10} {'Registers':>10} {'Area (um2)':>11} {'Worst':>8} {'Estimate':>9}"
          f" {'Through':>8}")
    for top in args.tops:
        print(f"synth_report: reading {top}", file=sys.stderr)
        values = read_summary(top, problems)
        if values is None:
            continue
        ports = values.get("ports", {})
        cells = values.get("cells")
        registers = values.get("registers")
        print(f"{top:14} {cells if cells is None else f'{cells:,.0f}':>10}"
              f" {registers if registers is None else f'{registers:,.0f}':>10}"
              f" {values.get('area', 0.0):>11,.0f} {values.get('worst_slack_ps', float('nan')):>+8.1f}"
              f" {values.get('estimate_slack_ps', float('nan')):>+9.1f} {ports.get('through', '?'):>8}")

        # Check the clock, before and after the layout estimate, and the port paths
        for key in ("worst_slack_ps", "estimate_slack_ps"):
            if key in values and values[key] < 0:
                failures.append(f"{top}: {key} {values[key]:.1f}")
        for kind in ("through", "in", "out"):
            if ports.get(kind):
                what = "paths from an input straight to an output" if kind == "through" else \
                    f"failing paths {'from an input' if kind == 'in' else 'to an output'}"
                failures.append(f"{top}: {ports[kind]} {what}")

    for problem in problems:
        print(f"MISSING {problem}")
    for failure in failures:
        print(f"FAIL {failure}")
    if problems or failures:
        return 1
    print(f"synth_report: {len(args.tops)} tops meet the clock")
    return 0


if __name__ == "__main__":
    sys.exit(main())
