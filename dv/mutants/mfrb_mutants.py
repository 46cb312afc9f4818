#!/usr/bin/env python3
"""Draw one-line RTL mutants into the mutant table and run them on copies."""

import argparse
import concurrent.futures
import csv
import random
import re
import shutil
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv/mutants/mutants.csv"
WORK = ROOT / "build/mutants"
COLUMNS = ["id", "unit", "class", "file", "line", "operator", "old", "new", "test", "status"]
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
        return list(csv.DictReader(handle))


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
            "test": args.test, "status": "drawn",
        })
        next_id += 1

    write_header = not TABLE.exists() or TABLE.stat().st_size == 0
    with TABLE.open("a", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=COLUMNS)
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


def apply_row(copy, row):
    """Apply the row to the copy; return False where its line is gone."""
    path = copy / row["file"]
    if not path.exists():
        return False
    lines = path.read_text().splitlines(keepends=True)
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        matches = [i for i, line in enumerate(lines) if line.strip() == row["old"]]
        if len(matches) != 1:
            return False
        index = matches[0]
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = f"{indent}{row['new']}\n"
    path.write_text("".join(lines))
    return True


def test_command(copy, name):
    for raw in (copy / "dv/tests/tests.list").read_text().splitlines():
        fields = [field.strip() for field in raw.split(" | ", 2)]
        if len(fields) == 3 and fields[0] == name:
            return fields[2]
    return None


def run_one(row, timeout):
    copy = WORK / row["id"]
    copy_tree(copy)
    if not apply_row(copy, row):
        return "line gone"
    command = test_command(copy, row["test"])
    if command is None:
        return "no such test"
    log_path = copy / "mutant.log"
    with log_path.open("w") as log:
        try:
            status = subprocess.run(["bash", "-c", command], cwd=copy, stdin=subprocess.DEVNULL,
                                    stdout=log, stderr=subprocess.STDOUT,
                                    timeout=timeout).returncode
        except subprocess.TimeoutExpired:
            return "timeout"
    if status == 0:
        return "survived"
    if status == BUILD_ERROR:
        return "build error"
    return "killed"


def run(args):
    rows = read_table()
    if args.ids:
        wanted = set(args.ids.split(","))
        rows = [row for row in rows if row["id"] in wanted]
    if not rows:
        sys.exit("run: no mutants to run")
    report_path = WORK / "report.csv"
    report_path.parent.mkdir(parents=True, exist_ok=True)
    # Run the copies side by side; each has its own tree and build
    def one(item):
        index, row = item
        start = time.monotonic()
        result = run_one(row, args.timeout)
        seconds = time.monotonic() - start
        print(f"[{index}/{len(rows)}] {row['id']} {row['file']}:{row['line']} "
              f"{row['operator']}, test {row['test']}: {result} in {seconds:.0f} s", flush=True)
        return {"id": row["id"], "test": row["test"], "result": result,
                "seconds": f"{seconds:.0f}"}

    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        results = list(pool.map(one, enumerate(rows, start=1)))
    with report_path.open("w", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=["id", "test", "result", "seconds"])
        writer.writeheader()
        writer.writerows(results)
    counts = {}
    for result in results:
        counts[result["result"]] = counts.get(result["result"], 0) + 1
    print("run: " + ", ".join(f"{count} {name}" for name, count in sorted(counts.items())))
    print(f"run: report in {report_path}")
    return 1 if counts.get("survived") else 0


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
    run_parser.add_argument("--timeout", type=int, default=1200, help="seconds per mutant")
    run_parser.add_argument("--jobs", type=int, default=1, help="mutants run at once")
    args = parser.parse_args()
    TABLE = args.table.resolve()
    WORK = args.work.resolve()
    WORK.mkdir(parents=True, exist_ok=True)
    if args.command == "draw":
        draw(args)
        return 0
    return run(args)


if __name__ == "__main__":
    sys.exit(main())
