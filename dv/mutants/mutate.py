#!/usr/bin/env python3
# RTL mutation testing

import argparse
import concurrent.futures
import hashlib
import os
import re
import shutil
import subprocess
import sys
import tempfile
import threading
from pathlib import Path

HEADER = [
    "# Deliberate test bugs. Each row is a one-line fault that dv/mutants/mutate.py",
    "# applies to a copy of rtl/ under the build folder, never to rtl/ itself.",
    "# Rows are only added. A row leaves the table only if it does not build or its",
    "# line is gone.",
]
MAKEFILE = Path(__file__).resolve().parents[2] / "Makefile"
COLUMNS = ["id", "file", "line", "old", "new", "test", "kind"]

DECLARATION = re.compile(
    r"^\s*(import|parameter|localparam|input|output|inout|logic|wire|reg|bit|int|integer|"
    r"typedef|genvar|function|task|for|assert|assume|cover|`)\b"
    r"|^\s*[A-Za-z_]\w*(::\w+)?_t\b"
)
GENERATE = re.compile(r"\bbegin\s*:\s*g_\w*")
LOGIC = re.compile(r"\bif\s*\(|\bcase[zx]?\s*\(|[^=!<>]=[^=]|<=")
CONTROL = re.compile(r"\b(if|case|unique|priority)\b|valid|ready|state|flush|squash|"
                     r"stall|hold|_en\b|enable|busy|full|empty|hit")


def invert_condition(text):
    match = re.search(r"\bif\s*\((.*)\)", text)
    if not match:
        return None
    return text[:match.start(1)] + "!(" + match.group(1) + ")" + text[match.end(1):]


def swap_and_or(text):
    if "&&" in text:
        return text.replace("&&", "||", 1)
    if "||" in text:
        return text.replace("||", "&&", 1)
    return None


def equal_to_unequal(text):
    if "==" in text and "===" not in text:
        return text.replace("==", "!=", 1)
    if "!=" in text and "!==" not in text:
        return text.replace("!=", "==", 1)
    return None


def plus_to_minus(text):
    if " + " not in text:
        return None
    return text.replace(" + ", " - ", 1)


def constant_off_by_one(text):
    match = re.search(r"(?<![\w'.])(\d+)'d(\d+)\b|(?<![\w'.\[:])(\d+)(?![\w'.])", text)
    if not match:
        return None
    if match.group(1):
        value = int(match.group(2)) + 1
        return text[:match.start()] + f"{match.group(1)}'d{value}" + text[match.end():]
    value = int(match.group(3))
    value = value - 1 if value > 0 else 1
    return text[:match.start()] + str(value) + text[match.end():]


def drop_or_term(text):
    match = re.search(r"\s*(\|\||\|)\s*[\w.\[\]:]+(\([^()]*\))?", text)
    if not match:
        return None
    return text[:match.start()] + text[match.end():]


# Identifiers of the file being drawn from, so a swap names a signal that exists
FILE_NAMES = set()


def swap_next_and_registered(text):
    # Swap a read on the right-hand side only, so the mutant still builds
    match = re.search(r"(<=|(?<![<>=!])=(?!=))", text)
    if not match:
        return None
    head, tail = text[:match.end()], text[match.end():]
    for name in re.findall(r"\b(\w+)_([qd])\b", tail):
        other = f"{name[0]}_{'d' if name[1] == 'q' else 'q'}"
        if other in FILE_NAMES:
            return head + re.sub(rf"\b{name[0]}_{name[1]}\b", other, tail, count=1)
    return None


def tie_valid_low(text):
    match = re.match(r"^(\s*(assign\s+)?[\w.\[\]]*valid\w*(\[[^]]*\])*\s*(<=|=)\s*)(.*);", text)
    if not match or re.fullmatch(r"\s*('0|\d*'[bdh]0+|0)\s*", match.group(5)):
        return None
    return match.group(1) + "1'b0;"


OPERATORS = [
    invert_condition,
    swap_and_or,
    equal_to_unequal,
    plus_to_minus,
    constant_off_by_one,
    drop_or_term,
    swap_next_and_registered,
    tie_valid_low,
]


def read_table(path):
    rows = []
    if path.exists():
        for line in path.read_text().splitlines():
            if not line or line.startswith("#") or line.startswith("id\t"):
                continue
            rows.append(dict(zip(COLUMNS, line.split("\t"))))
    return rows


def write_rows(path, rows):
    new_table = not path.exists()
    with path.open("a") as table:
        if new_table:
            table.write("\n".join(HEADER) + "\n" + "\t".join(COLUMNS) + "\n")
        for row in rows:
            table.write("\t".join(str(row[column]) for column in COLUMNS) + "\n")


def escape(text):
    return text.replace("\\", "\\\\").replace("\t", "\\t")


def unescape(text):
    return text.replace("\\t", "\t").replace("\\\\", "\\")


def strip_comment(text):
    return text.split("//", 1)[0].rstrip()


def candidate_lines(path, kind):
    candidates = []
    in_block_comment = False
    in_declaration = False
    for number, line in enumerate(path.read_text().splitlines(), start=1):
        code = line
        if in_block_comment:
            if "*/" not in code:
                continue
            code = code.split("*/", 1)[1]
            in_block_comment = False
        if "/*" in code:
            in_block_comment = "*/" not in code.split("/*", 1)[1]
            code = code.split("/*", 1)[0]
        code = strip_comment(code)

        # Skip declarations, also where they run over several lines
        if in_declaration or DECLARATION.search(code):
            in_declaration = not code.rstrip().endswith(";")
            continue
        if not LOGIC.search(code) or GENERATE.search(code):
            continue
        line_kind = "control" if CONTROL.search(code) else "data"
        if kind and line_kind != kind:
            continue
        candidates.append((number, line_kind))
    return candidates


def shuffle(items, seed):
    # Feed shuf a byte stream made from the seed, so a draw can be repeated.
    stream = b"".join(hashlib.sha256(f"{seed}:{block}".encode()).digest()
                      for block in range(4096))
    with tempfile.NamedTemporaryFile() as random_source:
        random_source.write(stream)
        random_source.flush()
        shuffled = subprocess.run(["shuf", f"--random-source={random_source.name}"],
                                  input="\n".join(items) + "\n", text=True,
                                  capture_output=True, check=True).stdout
    return shuffled.split()


def draw(args):
    table = Path(args.table)
    source = Path(os.path.relpath(args.file))
    rows = read_table(table)
    taken = {(row["file"], row["line"]) for row in rows}
    next_id = 1 + max((int(row["id"][1:]) for row in rows), default=0)
    lines = source.read_text().splitlines()
    FILE_NAMES.update(re.findall(r"\b\w+\b", source.read_text()))

    # Pick lines and the first operator, in a drawn order, that changes each
    candidates = {str(number): kind for number, kind in candidate_lines(source, args.kind)
                  if (str(source), str(number)) not in taken}
    drawn = []
    for number in shuffle(sorted(candidates), args.seed):
        if len(drawn) == args.count:
            break
        old = lines[int(number) - 1]
        operator_order = shuffle([str(index) for index in range(len(OPERATORS))],
                                 f"{args.seed}:{number}")
        for index in operator_order:
            new = OPERATORS[int(index)](strip_comment(old))
            if new is not None and new.strip() != strip_comment(old).strip():
                break
        else:
            continue
        drawn.append({"id": f"m{next_id:03d}", "file": str(source), "line": number,
                      "old": escape(old.strip()), "new": escape(new.strip()),
                      "test": args.test, "kind": candidates[number]})
        print(f"draw: m{next_id:03d} {source}:{number} ({candidates[number]}, "
              f"{OPERATORS[int(index)].__name__})")
        next_id += 1

    if len(drawn) < args.count:
        print(f"draw: only {len(drawn)} of {args.count} lines could be mutated", file=sys.stderr)
    if not args.dry_run:
        write_rows(table, drawn)
    else:
        for row in drawn:
            print("\t".join(str(row[column]) for column in COLUMNS))
    return 0 if len(drawn) == args.count else 1


def make_copy(root, work, row):
    # Mirror the tree with links and give the mutant its own rtl/ and build/. The copy
    # links the traces that the caller built, so its tests never rebuild them.
    if work.exists():
        shutil.rmtree(work)
    work.mkdir(parents=True)
    for entry in root.iterdir():
        if entry.name not in ("rtl", "build", ".git"):
            (work / entry.name).symlink_to(entry.resolve())
    shutil.copytree(root / "rtl", work / "rtl")
    (work / "build").mkdir()
    if (root / "build" / "traces").exists():
        (work / "build" / "traces").symlink_to((root / "build" / "traces").resolve())
    if row is None:
        return "copied"

    target = work / row["file"]
    if not row["file"].startswith("rtl/") or not target.exists():
        return "line-gone"
    lines = target.read_text().splitlines(keepends=True)
    number = int(row["line"])
    old = unescape(row["old"])
    if number > len(lines) or lines[number - 1].strip() != old:
        # Follow a line that moved with its text unchanged, if it is unique
        matches = [index + 1 for index, line in enumerate(lines) if line.strip() == old]
        if len(matches) != 1:
            return "line-gone"
        number = matches[0]
    indent = lines[number - 1][:len(lines[number - 1]) - len(lines[number - 1].lstrip())]
    lines[number - 1] = indent + unescape(row["new"]) + "\n"
    target.write_text("".join(lines))
    return "applied"


class JobSlots:
    """Job slots of the make that called this script, when it runs a job server."""

    OWN = object()

    def __init__(self):
        self.own = threading.Lock()
        self.server = None
        match = re.search(r"--jobserver-auth=fifo:(\S+)", os.environ.get("MAKEFLAGS", ""))
        if match:
            try:
                self.server = os.open(match.group(1), os.O_RDWR)
            except OSError:
                print(f"run: job server {match.group(1)} not opened, running --jobs tests at once",
                      flush=True)

    def acquire(self):
        if self.server is None:
            return None
        # The calling make already counts this script as one job
        if self.own.acquire(blocking=False):
            return self.OWN
        return os.read(self.server, 1)

    def release(self, token):
        if token is self.OWN:
            self.own.release()
        elif token is not None:
            os.write(self.server, token)


SLOTS = None


def run_test(work, test, timeout):
    command = ["make", "--no-print-directory", "-f", str(MAKEFILE), "-C", str(work),
               "test", "BUILD=build", f"SELECT={test}", "KNOWN_FAIL=", f"TEST_TIMEOUT={timeout}",
               "TEST_NEEDS_TRACES=0"]
    token = SLOTS.acquire()
    try:
        with (work / "make.log").open("w") as log:
            subprocess.run(command, stdout=log, stderr=subprocess.STDOUT)
    finally:
        SLOTS.release(token)
    status = work / "build" / "test" / test / "status"
    return status.read_text().strip() if status.exists() else "no-status"


def run(args):
    root = Path(args.root).resolve()
    build = Path(args.build).resolve()
    table = Path(args.table)
    if not table.exists():
        print(f"run: no mutant table at {table}", file=sys.stderr)
        return 1
    rows = [row for row in read_table(table) if not args.ids or row["id"] in args.ids]
    if not rows:
        print("run: the mutant table has no rows to run", file=sys.stderr)
        return 1

    global SLOTS
    SLOTS = JobSlots()

    # Check that each named test passes without a mutant
    def check(test):
        print(f"run: baseline {test}", flush=True)
        make_copy(root, build / "baseline" / test, None)
        result = run_test(build / "baseline" / test, test, args.timeout)
        print(f"run: baseline {test} {result}", flush=True)
        return result

    # Survivors proved equal to the original by make mutants-equiv
    proved_equal = set()
    if EQUIVALENT.exists():
        proved_equal = {line.split("\t")[0] for line in EQUIVALENT.read_text().splitlines()
                        if line and not line.startswith(("#", "id\t"))}

    # Apply each row to its own copy and run its test once its baseline passed
    def judge(row):
        work = build / row["id"]
        if baseline[row["test"]].result() != "pass":
            verdict = "baseline-fail"
        elif make_copy(root, work, row) != "applied":
            verdict = "line-gone"
        else:
            result = run_test(work, row["test"], args.timeout)
            verdict = {"pass": "survived", "fail": "killed", "no-verdict": "killed",
                       "no-build": "no-build", "timeout": "timeout"}.get(result, result)
            if verdict == "survived" and row["id"] in proved_equal:
                verdict = "equivalent"
        print(f"run: {row['id']} {row['file']}:{row['line']} {row['test']} {verdict}", flush=True)
        return verdict

    # Start the top-level tests first, because they run longest. The baselines are
    # queued ahead of every row, so a row that waits for its baseline never blocks it.
    def order(test):
        return (not test.startswith("top_"), test)

    tests = sorted({row["test"] for row in rows}, key=order)
    scheduled = sorted(rows, key=lambda row: order(row["test"]))
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        baseline = {test: pool.submit(check, test) for test in tests}
        verdicts = dict(zip([row["id"] for row in scheduled], pool.map(judge, scheduled)))

    report = build / "report.tsv"
    report.write_text("id\tfile\tline\ttest\tkind\tverdict\n" + "".join(
        f"{row['id']}\t{row['file']}\t{row['line']}\t{row['test']}\t{row['kind']}\t"
        f"{verdicts[row['id']]}\n" for row in rows))
    counts = {}
    for verdict in verdicts.values():
        counts[verdict] = counts.get(verdict, 0) + 1
    print("run: " + ", ".join(f"{count} {verdict}" for verdict, count in sorted(counts.items())))
    return 0 if set(verdicts.values()) <= {"killed", "equivalent"} else 1


EQUIVALENT = Path("dv/mutants/equivalent.tsv")


def place(args):
    # Point each row at its line's current number; --check only reports stale rows
    table = Path(args.table)
    text = table.read_text().splitlines(keepends=True)
    stale = 0
    for index, line in enumerate(text):
        if not line.strip() or line.startswith("#") or line.startswith("id\t"):
            continue
        row = dict(zip(COLUMNS, line.rstrip("\n").split("\t")))
        source = Path(row["file"])
        lines = source.read_text().splitlines() if source.exists() else []
        number = int(row["line"])
        old = unescape(row["old"])
        if number <= len(lines) and lines[number - 1].strip() == old:
            continue
        stale += 1
        matches = [n + 1 for n, text_line in enumerate(lines) if text_line.strip() == old]
        if not matches:
            print(f"place: {row['id']} {row['file']}:{number} line-gone")
            continue
        moved = min(matches, key=lambda n: abs(n - number))
        print(f"place: {row['id']} {row['file']}:{number} now at {moved}")
        row["line"] = str(moved)
        text[index] = "\t".join(row[column] for column in COLUMNS) + "\n"
    if not args.check:
        table.write_text("".join(text))
    return 1 if stale and args.check else 0




def design_files(root, file_list):
    files = []
    for line in (root / file_list).read_text().splitlines():
        line = line.strip()
        if line.endswith(".sv") or line.endswith(".v"):
            files.append(line)
    return files


def equiv(args):
    # Prove a surviving mutant equal to the original with eqy
    root = Path(args.root).resolve()
    rows = {row["id"]: row for row in read_table(Path(args.table))}
    if args.id not in rows:
        print(f"equiv: no row {args.id}", file=sys.stderr)
        return 1
    row = rows[args.id]
    work = Path(args.build).resolve() / (args.id + "-equiv")
    if make_copy(root, work, row) != "applied":
        print(f"equiv: {args.id} line-gone", file=sys.stderr)
        return 1
    module = re.search(r"^\s*module\s+(\w+)", (root / row["file"]).read_text(), re.M).group(1)
    files = design_files(root, "rtl/mbp_top.f") + design_files(root, "rtl/macros_sim.f")
    sides = {"gold": root, "gate": work}
    config = []
    for side, base in sides.items():
        paths = " ".join(str(base / name) for name in files)
        config += [f"[{side}]",
                   f"read_slang -D SYNTHESIS -I {base / 'rtl'} {paths} --top {module}",
                   f"prep -top {module}", "async2sync", ""]
    config += ["[strategy simple]", "use sat", f"depth {args.depth}", ""]
    (work / "equiv.eqy").write_text("\n".join(config))
    print(f"equiv: {args.id} {module} with depth {args.depth}", flush=True)
    result = subprocess.run(["eqy", "-f", "equiv.eqy"], cwd=work, stdout=subprocess.PIPE,
                            stderr=subprocess.STDOUT, text=True, timeout=args.timeout)
    (work / "equiv.log").write_text(result.stdout)
    proved = result.returncode == 0 and "Successfully proved designs equivalent" in result.stdout
    print(f"equiv: {args.id} {'equivalent' if proved else 'not proved'}")
    return 0 if proved else 1


def main():
    parser = argparse.ArgumentParser(description="Draw and run one-line RTL mutants.")
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    commands = parser.add_subparsers(dest="command", required=True)

    draw_parser = commands.add_parser("draw", help="add mutants of one RTL file to the table")
    draw_parser.add_argument("file", help="RTL file, relative to the repository root")
    draw_parser.add_argument("--test", required=True, help="registered test that should kill them")
    draw_parser.add_argument("--count", type=int, default=1)
    draw_parser.add_argument("--kind", choices=["control", "data"])
    draw_parser.add_argument("--seed", default="1")
    draw_parser.add_argument("--dry-run", action="store_true", help="print the rows only")

    run_parser = commands.add_parser("run", help="apply each row to a copy and run its test")
    run_parser.add_argument("ids", nargs="*", help="row ids; all rows when none")
    run_parser.add_argument("--root", default=".")
    run_parser.add_argument("--build", default="build/mutants")
    run_parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    run_parser.add_argument("--timeout", type=int, default=900,
                            help="wall-clock seconds per test; a time-out is no kill")

    equiv_parser = commands.add_parser("equiv", help="prove a surviving row equal with eqy")
    equiv_parser.add_argument("id")
    equiv_parser.add_argument("--root", default=".")
    equiv_parser.add_argument("--build", default="build/mutants")
    equiv_parser.add_argument("--depth", type=int, default=5)
    equiv_parser.add_argument("--timeout", type=int, default=1800)

    place_parser = commands.add_parser("place", help="point rows at the lines' current numbers")
    place_parser.add_argument("--check", action="store_true", help="fail on a stale row")

    args = parser.parse_args()
    return {"draw": draw, "run": run, "equiv": equiv, "place": place}[args.command](args)


if __name__ == "__main__":
    sys.exit(main())
