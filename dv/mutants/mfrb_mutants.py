#!/usr/bin/env python3
"""Draw one-line RTL mutants into the mutant table and run them on copies."""

import argparse
import concurrent.futures
import csv
import os
import random
import re
import shutil
import signal
import subprocess
import sys
import threading
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv/mutants/mutants.csv"
WORK = ROOT / "build/mutants"
COLUMNS = ["id", "unit", "class", "file", "line", "operator", "old", "new", "test", "status",
           "reason"]
TEST_LISTS = ["dv/tests/tests.list", "dv/unit/mutkill/tests.list"]
DURATIONS = ROOT / "dv/tests/durations.list"
UNLISTED_SECONDS = 120.0
MAX_WAIVED = 2
CACHE_LIMIT = "4G"
RANDOM_BYTES = 1 << 20
BUILD_ERROR = 2

CONTROL_NAMES = re.compile(r"\w*(state|valid|ready|enable|fsm)\w*|\w+_en\b|\ben\b|\bwe\b|\bre\b",
                           re.IGNORECASE)
SKIP_LINE = re.compile(r"^\s*(//|`|module\b|endmodule\b|import\b|localparam\b|parameter\b|"
                       r"typedef\b|input\b|output\b|logic\b|function\b|endfunction\b|"
                       r"return\b|case\b|endcase\b|default\b|begin\b|for\b|\.|\)|\$|"
                       r"end\s*$|end\s+else\s+begin|else\s+begin|\w+\s+#\(|\w+\s+u_\w+)")
ZERO_LITERALS = {"'0", "1'b0", "0"}
ONE_LITERALS = {"'1", "1'b1"}

# Fault operators in their fixed order
OPERATORS = ["invert_condition", "swap_eq", "swap_lt", "swap_add", "swap_and_or",
             "drop_enable_term", "stuck_at_0", "stuck_at_1", "off_by_one"]


def split_statement(text):
    """Return the prefix that stays and the expression that may change."""
    match = re.match(r"^((?:end\s+)?(?:else\s+)?if\s*\()(.*)(\)\s*begin)$", text)
    if match:
        return "cond", match.group(1), match.group(2), match.group(3)
    match = re.match(r"^(assign\s+[^=]+?=\s*|[\w\[\]\.:+\-\s']+?<=\s*|[\w\[\]\.]+\s*=\s*)(.+)(;)$",
                     text)
    if match:
        return "assign", match.group(1), match.group(2), match.group(3)
    return None


def outside_brackets(pattern, expression):
    """Return the first match of pattern that lies outside [...] selects."""
    depth = 0
    masked = []
    for character in expression:
        if character == "[":
            depth += 1
        masked.append(character if depth == 0 else " ")
        if character == "]":
            depth -= 1
    return re.search(pattern, "".join(masked))


def replace_match(expression, match, text):
    return expression[:match.start()] + text + expression[match.end():]


def mutate(text, operator):
    """Apply one operator to a stripped line, or return None where it does not fit."""
    parts = split_statement(text)
    if not parts or "unused" in text:
        return None
    kind, head, expression, tail = parts
    swaps = {"==": "!=", "!=": "==", "<=": "<", "<": "<=", "+": "-", "-": "+",
             "&&": "||", "||": "&&", "&": "|", "|": "&"}
    patterns = {
        "swap_eq": r"==|!=",
        "swap_lt": r"<=|<(?![<=])",
        "swap_add": r"(?<![+\-])[+\-](?![+\-:])",
        "swap_and_or": r"&&|\|\||[&|]",
    }
    new = None
    if operator == "invert_condition" and kind == "cond":
        new = f"!({expression})"
    elif operator in patterns:
        match = outside_brackets(patterns[operator], expression)
        if match:
            new = replace_match(expression, match, swaps[match.group(0)])
    elif operator == "drop_enable_term" and "&&" in expression and "(" not in expression:
        new = expression.rsplit("&&", 1)[0].strip()
    elif operator == "stuck_at_0" and kind == "assign" and expression not in ZERO_LITERALS:
        new = "'0"
    elif operator == "stuck_at_1" and kind == "assign" and expression not in ONE_LITERALS:
        new = "'1"
    elif operator == "off_by_one" and outside_brackets(r"[=!<>]=|[<>+\-]", expression):
        match = outside_brackets(r"(?<!')\b([A-Z][A-Z0-9_]+|\d+)\b(?!')", expression)
        if match:
            value = match.group(1)
            new = replace_match(expression, match,
                                str(int(value) + 1) if value.isdigit() else f"({value} + 1)")
    if new is None or new == expression:
        return None
    return f"{head}{new}{tail}"


def candidates(path):
    """Yield (line number, stripped text, class) for every line that can mutate."""
    inside_always = False
    inside_function = False
    depth = 0
    for number, raw in enumerate(path.read_text().splitlines(), start=1):
        text = raw.strip()
        if re.match(r"(function|endfunction)\b", text):
            inside_function = text.startswith("function")
            continue
        if inside_function:
            continue
        if re.match(r"always_(ff|comb)\b", text):
            inside_always = True
            depth = 0
        if inside_always:
            depth += len(re.findall(r"\bbegin\b", text)) - len(re.findall(r"\bend\b", text))
        line_class = "control" if inside_always and CONTROL_NAMES.search(text) else "data"
        if inside_always and depth <= 0 and not text.startswith("always"):
            inside_always = False
        if not text or SKIP_LINE.match(text) or text.startswith("always"):
            continue
        if any(mutate(text, operator) for operator in OPERATORS):
            yield number, text, line_class


def read_table():
    if not TABLE.exists():
        return []
    with TABLE.open(newline="") as handle:
        rows = list(csv.DictReader(handle))
    for row in rows:
        for column in COLUMNS:
            row[column] = row.get(column) or ""
    return rows


def random_source(seed):
    """Write the fixed byte stream that shuf draws from."""
    path = WORK / f"random-{seed}.bin"
    path.parent.mkdir(parents=True, exist_ok=True)
    path.write_bytes(random.Random(seed).randbytes(RANDOM_BYTES))
    return path


def shuf_pick(lines, count, source, work):
    if count == 0 or not lines:
        return []
    work.write_text("\n".join(lines) + "\n")
    result = subprocess.run(["shuf", "-n", str(count), f"--random-source={source}", str(work)],
                            check=True, capture_output=True, text=True)
    return result.stdout.splitlines()


def draw(args):
    files = sorted(set((ROOT / "rtl").glob(f"mfrb_{args.unit}.sv")) |
                   set((ROOT / "rtl").glob(f"mfrb_{args.unit}_*.sv")))
    if not files:
        sys.exit(f"draw: no RTL files for unit {args.unit}")
    rows = read_table()
    taken = {(row["file"], row["line"], row["old"]) for row in rows}

    pools = {"control": [], "data": []}
    texts = {}
    for path in files:
        relative = str(path.relative_to(ROOT))
        for number, text, line_class in candidates(path):
            if (relative, str(number), text) not in taken:
                key = f"{relative}:{number}"
                pools[line_class].append(key)
                texts[key] = text
    print(f"draw: {len(pools['control'])} control and {len(pools['data'])} data lines "
          f"in {len(files)} files")

    source = random_source(args.seed)
    control_count = (args.count + 1) // 2
    picked = shuf_pick(pools["control"], control_count, source,
                       WORK / "control-lines.txt")
    picked += shuf_pick(pools["data"], args.count - len(picked), source,
                        WORK / "data-lines.txt")

    next_id = 1 + max((int(row["id"][1:]) for row in rows), default=0)
    new_rows = []
    for key in picked:
        relative, number = key.rsplit(":", 1)
        text = texts[key]
        chooser = random.Random(f"{args.seed}:{key}")
        fitting = [operator for operator in OPERATORS if mutate(text, operator)]
        operator = chooser.choice(fitting)
        line_class = "control" if key in pools["control"] else "data"
        new_rows.append({
            "id": f"M{next_id:03d}", "unit": args.unit, "class": line_class, "file": relative,
            "line": number, "operator": operator, "old": text, "new": mutate(text, operator),
            "test": args.test, "status": "drawn", "reason": "",
        })
        next_id += 1

    write_header = not TABLE.exists() or TABLE.stat().st_size == 0
    with TABLE.open("a", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=COLUMNS, lineterminator="\n")
        if write_header:
            writer.writeheader()
        writer.writerows(new_rows)
    for row in new_rows:
        print(f"draw: {row['id']} {row['file']}:{row['line']} {row['operator']}")
    print(f"draw: appended {len(new_rows)} rows to {TABLE}")


def copy_tree(destination):
    listed = subprocess.run(["git", "ls-files", "-co", "--exclude-standard"], cwd=ROOT,
                            check=True, capture_output=True, text=True).stdout.splitlines()
    if destination.exists():
        shutil.rmtree(destination)
    for name in listed:
        source = ROOT / name
        if source.is_file() and not name.startswith("build/"):
            target = destination / name
            target.parent.mkdir(parents=True, exist_ok=True)
            shutil.copy2(source, target)


def squeeze(text):
    return re.sub(r"\s+", " ", text.strip())


def find_line(lines, row):
    """Return the index of the row's line, or None where it is gone.

    Spacing does not count, so that a reformatted line still matches.
    """
    old = squeeze(row["old"])
    index = int(row["line"]) - 1
    if index < len(lines) and squeeze(lines[index]) == old:
        return index
    matches = [i for i, line in enumerate(lines) if squeeze(line) == old]
    return matches[0] if len(matches) == 1 else None


def apply_row(copy, row):
    """Apply the row to the copy; return False where its line is gone."""
    path = copy / row["file"]
    if not path.exists():
        return False
    lines = path.read_text().splitlines(keepends=True)
    index = find_line(lines, row)
    if index is None:
        return False
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = f"{indent}{row['new']}\n"
    path.write_text("".join(lines))
    return True


def test_command(tree, name):
    for list_name in TEST_LISTS:
        path = tree / list_name
        if not path.exists():
            continue
        for raw in path.read_text().splitlines():
            fields = [field.strip() for field in raw.split(" | ", 2)]
            if len(fields) == 3 and fields[0] == name:
                return fields[2]
    return None


def expected_seconds():
    """Return the expected run time of each test group, as make test orders them."""
    seconds = {}
    if DURATIONS.exists():
        for raw in DURATIONS.read_text().splitlines():
            fields = raw.split("#", 1)[0].split()
            if len(fields) == 2:
                seconds[fields[0]] = float(fields[1])
    return seconds


def test_environment():
    """Keep every build inside its copy and share compiled objects through ccache."""
    env = {name: value for name, value in os.environ.items() if not name.endswith("_VERIF_DIR")}
    env["TMPDIR"] = "/tmp"
    if shutil.which("ccache"):
        env["OBJCACHE"] = "ccache"
        env.setdefault("CCACHE_DIR", str(ROOT / "build/ccache"))
        env.setdefault("CCACHE_MAXSIZE", CACHE_LIMIT)
        # Relative paths let the copies hit the objects of the unmutated build
        env["CCACHE_BASEDIR"] = str(ROOT)
        env["CCACHE_NOHASHDIR"] = "true"
    return env


def run_test(tree, command, timeout, log_path):
    """Run a test command in a tree and turn its exit status into a verdict."""
    with log_path.open("w") as log:
        process = subprocess.Popen(["bash", "-c", command], cwd=tree, env=test_environment(),
                                   stdin=subprocess.DEVNULL, stdout=log,
                                   stderr=subprocess.STDOUT, start_new_session=True)
        try:
            status = process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return "timeout"
    if status == 0:
        return "survived"
    if status == BUILD_ERROR:
        return "build error"
    if status < 0:
        return f"signal {-status}"
    return "killed"


def run_one(row, timeout):
    copy = WORK / row["id"]
    copy_tree(copy)
    if not apply_row(copy, row):
        return "line gone"
    command = test_command(copy, row["test"])
    if command is None:
        return "no such test"
    return run_test(copy, command, timeout, copy / "mutant.log")


def family(command):
    """Name the script a test command runs, so that its rows can share one build."""
    for word in command.split():
        if word.endswith((".sh", ".py")):
            return word
    return command


def guarded(row):
    """Return the row's line with the mutant behind the run-time selector."""
    selected = f"(mfrb_mutant == {int(row['id'][1:])})"
    old = split_statement(row["old"])
    new = split_statement(row["new"])
    if old is None or new is None or old[1] != new[1]:
        return None
    kind, head, old_expression, tail = old
    if kind == "cond" or head.startswith("assign"):
        return f"{head}{selected} ? ({new[2]}) : ({old_expression}){tail}"
    return f"if {selected} {row['new']} else {row['old']}"


def add_selector(lines):
    """Declare the selector after the port list; it is read from mfrb_mutant.sel at time 0."""
    inside_header = False
    for index, line in enumerate(lines):
        if re.match(r"\s*module\b", line):
            inside_header = True
        elif inside_header and line.strip() == ");":
            lines[index + 1:index + 1] = [
                "  int unsigned mfrb_mutant;\n",
                "  initial begin\n",
                "    int file;\n",
                "    mfrb_mutant = 0;\n",
                "    file = $fopen(\"mfrb_mutant.sel\", \"r\");\n",
                "    if (file != 0) begin\n",
                "      void'($fscanf(file, \"%d\", mfrb_mutant));\n",
                "      $fclose(file);\n",
                "    end\n",
                "  end\n",
            ]
            return True
    return False


def build_schema(tree, rows):
    """Apply every row of a group to one copy, each behind the selector.

    Returns the rows that could not be placed, with their verdict.
    """
    copy_tree(tree)
    (tree / "build").mkdir(exist_ok=True)
    misses = {}
    by_file = {}
    for row in rows:
        by_file.setdefault(row["file"], []).append(row)
    for name, file_rows in by_file.items():
        path = tree / name
        if not path.exists():
            misses.update({row["id"]: "line gone" for row in file_rows})
            continue
        lines = path.read_text().splitlines(keepends=True)
        placed = 0
        for row in file_rows:
            index = find_line(lines, row)
            text = guarded(row)
            if index is None or text is None:
                misses[row["id"]] = "line gone" if index is None else "no schema"
                continue
            indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
            lines[index] = f"{indent}{text}\n"
            placed += 1
        if placed and not add_selector(lines):
            misses.update({row["id"]: "no schema" for row in file_rows})
            continue
        path.write_text("".join(lines))
    return misses


SLOTS = {}
SLOTS_LOCK = threading.Lock()


def run_folder(schema):
    """Return the run folder of this worker thread for a schema copy.

    A worker keeps one folder a schema, because the unit scripts give Verilator
    absolute paths and a build called from another folder is verilated again.
    """
    with SLOTS_LOCK:
        slot = SLOTS.setdefault(threading.get_ident(), len(SLOTS))
    return WORK / f"{schema.name}-run{slot}"


def light_copy(schema, destination, selection):
    """Link a run folder to the schema copy and select one mutant in it."""
    if destination.exists():
        shutil.rmtree(destination)
    destination.mkdir(parents=True)
    for entry in schema.iterdir():
        if entry.name not in ("mfrb_mutant.sel", "mutant.log"):
            (destination / entry.name).symlink_to(entry)
    (destination / "mfrb_mutant.sel").write_text(f"{selection}\n")


def prove_one(row, timeout):
    """Prove a waived row equivalent to the design with its eqy file."""
    template = ROOT / "dv/mutants/equiv" / f"{row['id']}.eqy"
    if not template.exists():
        return "no proof"
    work = WORK / f"equiv-{row['id']}"
    if work.exists():
        shutil.rmtree(work)
    gate = work / "gate"
    (gate / row["file"]).parent.mkdir(parents=True, exist_ok=True)
    shutil.copy2(ROOT / row["file"], gate / row["file"])
    if not apply_row(gate, row):
        return "line gone"
    script = work / f"{row['id']}.eqy"
    script.write_text(template.read_text().format(root=ROOT, gate=gate))
    with (work / "eqy.log").open("w") as log:
        try:
            status = subprocess.run(["eqy", "-f", "-j", "2", "-d", str(work / "eqy"), str(script)], cwd=work,
                                    stdin=subprocess.DEVNULL, stdout=log,
                                    stderr=subprocess.STDOUT, timeout=timeout).returncode
        except subprocess.TimeoutExpired:
            return "timeout"
    text = (work / "eqy.log").read_text(errors="replace")
    if status == 0 and "Successfully proved designs equivalent" in text:
        return "equivalent"
    return "not proven"


def check(args):
    """Report rows whose line is gone or that name no test, without running them."""
    rows = read_table()
    problems = 0
    waived = [row for row in rows if row["status"] == "waived"]
    if args.units:
        units = set(args.units.split(","))
        rows = [row for row in rows if row["unit"] in units]
    for row in rows:
        path = ROOT / row["file"]
        lines = path.read_text().splitlines() if path.exists() else []
        gone = find_line(lines, row) is None
        missing = test_command(ROOT, row["test"]) is None
        if gone or missing:
            problems += 1
            what = "line gone" if gone else f"no test {row['test']}"
            print(f"check: {row['id']} {row['file']}:{row['line']}: {what}")
    for row in waived:
        if not row["reason"]:
            problems += 1
            print(f"check: {row['id']} is waived without a reason")
    if len(waived) > MAX_WAIVED:
        problems += 1
        print(f"check: {len(waived)} waived rows, at most {MAX_WAIVED} are allowed")
    print(f"check: {len(rows)} rows checked, {len(waived)} waived, {problems} problems")
    return 1 if problems else 0


def run(args):
    rows = read_table()
    if args.ids:
        wanted = set(args.ids.split(","))
        rows = [row for row in rows if row["id"] in wanted]
    if args.units:
        units = set(args.units.split(","))
        rows = [row for row in rows if row["unit"] in units]
    if not rows:
        print("run: no mutants to run")
        return BUILD_ERROR
    waived = [row for row in rows if row["status"] == "waived"]
    if len(waived) > MAX_WAIVED or any(not row["reason"] for row in waived):
        print(f"run: at most {MAX_WAIVED} waived rows, each with a reason")
        return BUILD_ERROR
    for row in waived:
        print(f"run: {row['id']} waived: {row['reason']}", flush=True)
    report_path = WORK / "report.csv"
    report_path.parent.mkdir(parents=True, exist_ok=True)
    start = time.monotonic()

    # Rows of one test script share a build, with every mutant behind a
    # selector. Proofs read the RTL themselves, so their rows get copies.
    expected = expected_seconds()

    def test_seconds(row):
        return expected.get(row["test"], UNLISTED_SECONDS)

    groups = {}
    for row in rows:
        command = test_command(ROOT, row["test"]) or ""
        if row["status"] != "waived" and command and "run_sby.sh" not in command \
                and not args.copies:
            groups.setdefault(family(command), []).append(row)
    schema_of = {}
    early = {}

    def prepare(item):
        name, group_rows = item
        tree = WORK / ("schema-" + re.sub(r"\W+", "_", name).strip("_"))
        misses = build_schema(tree, group_rows)
        placed = [row for row in group_rows if row["id"] not in misses]
        if not placed:
            return name, tree, misses, "nothing placed"
        # Check the shared build with the group's shortest test
        probe = run_folder(tree)
        light_copy(tree, probe, 0)
        command = test_command(ROOT, min(placed, key=test_seconds)["test"])
        step = time.monotonic()
        verdict = run_test(probe, command, args.build_timeout, tree / "mutant.log")
        print(f"run: shared build for {name}, {len(placed)} rows, unmutated run "
              f"{'passed' if verdict == 'survived' else verdict} in "
              f"{time.monotonic() - step:.0f} s", flush=True)
        return name, tree, misses, verdict

    # Run the rows side by side
    def one(item):
        index, row = item
        step = time.monotonic()
        if row["id"] in early:
            result = early[row["id"]]
        elif row["status"] == "waived":
            result = prove_one(row, args.timeout)
        elif row["id"] in schema_of:
            run_dir = run_folder(schema_of[row["id"]])
            light_copy(schema_of[row["id"]], run_dir, int(row["id"][1:]))
            log_dir = WORK / row["id"]
            log_dir.mkdir(parents=True, exist_ok=True)
            result = run_test(run_dir, test_command(ROOT, row["test"]), args.timeout,
                              log_dir / "mutant.log")
        else:
            result = run_one(row, args.timeout)
        seconds = time.monotonic() - step
        print(f"[{index}/{len(rows)}] {row['id']} {row['file']}:{row['line']} "
              f"{row['operator']}, test {row['test']}: {result} in {seconds:.0f} s", flush=True)
        if result == "killed" and not args.keep and row["id"] not in schema_of:
            shutil.rmtree(WORK / row["id"], ignore_errors=True)
        return {"id": row["id"], "test": row["test"], "result": result,
                "seconds": f"{seconds:.0f}"}

    # Queue a group's rows as soon as its shared build is ready, longest tests
    # first, so that rows run while the other groups still build
    numbered = list(enumerate(rows, start=1))
    grouped = {row["id"] for group_rows in groups.values() for row in group_rows}
    futures = {}

    def queue(items):
        for item in sorted(items, key=lambda item: -test_seconds(item[1])):
            futures[item[0]] = pool.submit(one, item)

    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        ranked = sorted(groups.items(), key=lambda item: -sum(map(test_seconds, item[1])))
        builds = [pool.submit(prepare, item) for item in ranked]
        queue([item for item in numbered if item[1]["id"] not in grouped])
        for future in concurrent.futures.as_completed(builds):
            name, tree, misses, verdict = future.result()
            early.update(misses)
            if verdict == "survived":
                for row in groups[name]:
                    schema_of[row["id"]] = tree
            elif verdict == "killed":
                # A test that fails without a mutant kills nothing
                print(f"run: {name} fails with no mutant selected, its rows are not run",
                      flush=True)
                early.update({row["id"]: "fails unmutated" for row in groups[name]})
            else:
                print(f"run: {name} falls back to one copy a row", flush=True)
            members = {row["id"] for row in groups[name]}
            queue([item for item in numbered if item[1]["id"] in members])
        results = [futures[index].result() for index in range(1, len(rows) + 1)]

    # Rows of a shared build whose harness did not build are run once more, one
    # at a time, because the rows of one build run side by side and a clash
    # there is no verdict on the mutant
    for position, result in enumerate(results):
        row = rows[position]
        if result["result"] == "build error" and row["id"] in schema_of:
            print(f"run: {row['id']} did not build beside another row, running it alone",
                  flush=True)
            results[position] = one((position + 1, row))
    with report_path.open("w", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=["id", "test", "result", "seconds"])
        writer.writeheader()
        writer.writerows(results)
    counts = {}
    for result in results:
        counts[result["result"]] = counts.get(result["result"], 0) + 1
    print("run: " + ", ".join(f"{count} {name}" for name, count in sorted(counts.items())) +
          f", in {time.monotonic() - start:.0f} s")
    print(f"run: report in {os.path.relpath(report_path, ROOT)}")
    settled = ("killed", "equivalent")
    for result, row in zip(results, rows):
        if result["result"] not in settled:
            log = (f"equiv-{row['id']}/eqy.log" if row["status"] == "waived"
                   else f"{row['id']}/mutant.log")
            print(f"run: {result['id']} {result['result']}, "
                  f"log {os.path.relpath(WORK / log, ROOT)}")

    # Every row must be killed, or waived and proven equivalent
    passed = sum(counts.get(name, 0) for name in settled)
    print(f"{passed} passed, {len(results) - passed} failed", flush=True)
    return 0 if passed == len(results) else 1


def main():
    global TABLE, WORK
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--table", type=Path, default=TABLE, help="mutant table")
    parser.add_argument("--work", type=Path, default=WORK, help="folder of copies and reports")
    commands = parser.add_subparsers(dest="command", required=True)
    draw_parser = commands.add_parser("draw", help="append freshly drawn rows to the table")
    draw_parser.add_argument("--unit", required=True, help="RTL unit, as in rtl/mfrb_UNIT*.sv")
    draw_parser.add_argument("--test", required=True, help="test group that should catch them")
    draw_parser.add_argument("--count", type=int, required=True)
    draw_parser.add_argument("--seed", type=int, default=1)
    run_parser = commands.add_parser("run", help="run the table's mutants on copies")
    run_parser.add_argument("--ids", default="", help="comma-separated mutant ids")
    run_parser.add_argument("--units", default="", help="comma-separated units")
    run_parser.add_argument("--timeout", type=int, default=1200, help="seconds per mutant")
    run_parser.add_argument("--build-timeout", type=int, default=3600,
                            help="seconds for a shared build and its unmutated run")
    run_parser.add_argument("--jobs", type=int, default=1, help="mutants run at once")
    run_parser.add_argument("--keep", action="store_true", help="keep the copies of killed rows")
    run_parser.add_argument("--copies", action="store_true",
                            help="give every row its own copy and build")
    check_parser = commands.add_parser("check", help="find rows whose line is gone or test is missing")
    check_parser.add_argument("--units", default="", help="comma-separated units")
    args = parser.parse_args()
    TABLE = args.table.resolve()
    WORK = args.work.resolve()
    WORK.mkdir(parents=True, exist_ok=True)
    if args.command == "draw":
        draw(args)
        return 0
    if args.command == "check":
        return check(args)
    return run(args)


if __name__ == "__main__":
    sys.exit(main())
