#!/usr/bin/env python3
"""Equivalence report summary"""

import json
import sys


def main():
    if len(sys.argv) != 3:
        print("usage: eqcheck_report.py REPORT_JSON UNIT", file=sys.stderr)
        return 2
    path, unit = sys.argv[1:]

    # Read the report that eqcheck wrote
    try:
        with open(path, encoding="utf-8") as handle:
            report = json.load(handle)
        hints = report["hints"]
        resources = report["resources"]
        budgets = report["budgets"]
    except (OSError, ValueError, KeyError) as error:
        print(f"equivalence: {unit} FAILED: no readable report {path} ({error})")
        return 1

    # Say whether the synthesis stages guided the search
    print(f"equivalence: {unit} hints: {hints or 'none'}")

    # Give the resources against the budgets
    budget = budgets.get("rss_gb")
    memory = f"peak memory {resources.get('peak_rss_mb')} MB"
    if budget is not None:
        memory += f" of {budget} GB"
    print(
        f"equivalence: {unit} {memory}, {resources.get('cpu_s')} s of processor time, "
        f"{resources.get('hardware_threads')} threads"
    )

    # A second start follows a run that was stopped, and it goes on without the ladder
    if resources.get("second_start"):
        print(
            f"equivalence: {unit} the checker started a second time, "
            "after the first start was stopped or passed its share of the budgets"
        )
    return 0


if __name__ == "__main__":
    sys.exit(main())
