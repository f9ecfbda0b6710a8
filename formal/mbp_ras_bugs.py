#!/usr/bin/env python3
"""Return stack proof against deliberate bugs."""

import argparse
import pathlib
import shutil
import subprocess
import sys
import time

ROOT = pathlib.Path(__file__).resolve().parent.parent
PROOF = ROOT / "formal" / "mbp_ras.sby"
TABLE = ROOT / "formal" / "mbp_ras_bugs.tsv"
RTL = "rtl/mbp_ras.sv"

# A counterexample from reset needs a push, a restore and the cycle after it, so
# the search goes well past the proof's own depth.
BMC_DEPTH = 8

RESULTS = {0: "passed", 2: "failed", 4: "undecided"}


def read_table():
    rows = []
    for line in TABLE.read_text().splitlines():
        if not line or line.startswith("#"):
            continue
        fields = line.split("\t")
        if len(fields) != 4:
            sys.exit(f"bugs: bad row in {TABLE.name}: {line!r}")
        rows.append(fields)
    return rows


def write_proof(folder, bug_rtl, mode, depth):
    lines = []
    section = ""
    for line in PROOF.read_text().splitlines():
        if line.startswith("["):
            section = line
        elif line.startswith("depth "):
            line = f"depth {depth}"
        elif line.startswith("mode "):
            line = f"mode {mode}"
        elif section == "[files]" and line.strip():
            # Point every source at the checkout, and the stack at its copy
            target, origin = line.split()
            origin = bug_rtl if target == RTL else ROOT / origin
            line = f"{target} {origin}"
        lines.append(line)
    path = folder / f"{mode}.sby"
    path.write_text("\n".join(lines) + "\n")
    return path


def run(path, out, timeout):
    start = time.time()
    try:
        with open(out.with_suffix(".log"), "w") as log:
            code = subprocess.run(["sby", "-f", str(path), "-d", str(out)], cwd=ROOT,
                                  stdout=log, stderr=subprocess.STDOUT,
                                  timeout=timeout).returncode
        result = RESULTS.get(code, f"error {code}")
    except subprocess.TimeoutExpired:
        result = "timeout"
    return result, time.time() - start


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", default="build/formal/ras_bugs")
    parser.add_argument("--timeout", type=int, default=600)
    args = parser.parse_args()

    proof_depth = next(int(line.split()[1]) for line in PROOF.read_text().splitlines()
                       if line.startswith("depth "))
    source = (ROOT / RTL).read_text()
    out_root = ROOT / args.out
    shutil.rmtree(out_root, ignore_errors=True)
    missed = []

    for name, search, replace, bug in read_table():
        print(f"bugs: {name}: {bug}", flush=True)

        # Apply the bug to a copy, exactly once
        if source.count(search) != 1:
            print(f"bugs: {name}: the search text occurs {source.count(search)} times")
            missed.append(name)
            continue
        folder = out_root / name
        folder.mkdir(parents=True)
        bug_rtl = folder / "mbp_ras.sv"
        bug_rtl.write_text(source.replace(search, replace))

        # Run the proof and a bounded search for a counterexample
        proof, proof_time = run(write_proof(folder, bug_rtl, "prove", proof_depth),
                                folder / "prove", args.timeout)
        search_result, search_time = run(write_proof(folder, bug_rtl, "bmc", BMC_DEPTH),
                                         folder / "bmc", args.timeout)
        print(f"bugs: {name}: proof {proof} after {proof_time:.0f} s, "
              f"depth {BMC_DEPTH} search {search_result} after {search_time:.0f} s", flush=True)
        if proof == "passed" or search_result != "failed":
            missed.append(name)

    rows = len(read_table())
    print(f"bugs: {rows - len(missed)} of {rows} caught")
    return 1 if missed else 0


if __name__ == "__main__":
    sys.exit(main())
