#!/usr/bin/env python3
# =============================================================================
# mutants.py : draws and runs the planted test bugs of dv/mutants
# =============================================================================
#
#   mutants.py draw UNIT COUNT [--test NAME]   append COUNT rows for one unit
#   mutants.py run [-j N] [--id ID]            apply each row to a copy, run its test
#
# A row is one deliberate fault in one line. It is only ever applied to a copy
# of the source tree under build/mutants/<id>/, never to the product. A row
# whose note starts with "waived:" may survive, and at most two rows may carry
# such a waiver. A row whose note starts with "equivalent:" may survive only if
# the equivalence flow of Yosys proves the mutated module equal to the original.

import argparse
import concurrent.futures
import csv
import io
import json
import os
import re
import shutil
import subprocess
import sys
from pathlib import Path

RUNNER = Path(__file__).resolve().parent / "run_tests.py"
ROOT = RUNNER.parent.parent
TABLE = ROOT / "dv" / "mutants" / "mutants.csv"
BUILD = ROOT / "build" / "mutants"
COLUMNS = ["id", "unit", "file", "line", "kind", "old", "new", "test", "note"]
HEADER = ("# Deliberate test bugs. Each row is a one-line fault that scripts/mutants.py "
          "applies to a copy of the sources under build/mutants/<id>/; the product is "
          "never changed.\n")
MAX_WAIVERS = 2
COPY_SKIP = {".git", "build"}

# words that mark control logic: counters, state, handshakes and enables
CONTROL = re.compile(
    r"(count|cnt|state|valid|ready|enable|_en\b|run|first|last|ptr|full|empty|push|pop|"
    r"busy|start|stop|idle|done|underrun|phase|index|rst|clear|lock|pending|req|ack|"
    r"sel|wrap|beat_num|row|column|slot|credit|active)", re.IGNORECASE)

SKIP_LINE = re.compile(
    r"^\s*(//|/\*|\*|`|module\b|endmodule|import\b|package\b|endpackage|typedef\b|"
    r"localparam\b|parameter\b|input\b|output\b|inout\b|logic\b|wire\b|reg\b|bit\b|int\b|"
    r"genvar\b|function\b|endfunction|task\b|endtask|always_ff\b|always_comb\b|always\b|"
    r"end\b|endcase\b|endgenerate|generate\b|begin\b|default\s*:\s*begin|else\s*begin|"
    r"case\b|unique\b|priority\b|\)|\.\w+\s*\(|[A-Za-z_]\w*\s+(#\s*\(|u_\w+))")
ASSERTION = re.compile(r"\b(assert|assume|cover|property|sequence|\$error|\$fatal|\$display)\b")
RESET_OPEN = re.compile(r"\bif\s*\(\s*[!~]\s*i_rst_n\s*\)")


# =============================================================================
# Fault operators
# =============================================================================
def sub_first(pattern, replacement):
    compiled = re.compile(pattern)

    def apply(text, in_reset):
        return compiled.sub(replacement, text, count=1)
    return apply


def invert_condition(text, in_reset):
    match = re.search(r"\bif\s*\(", text)
    if not match:
        return text
    start = match.end()
    depth = 1
    for index in range(start, len(text)):
        depth += {"(": 1, ")": -1}.get(text[index], 0)
        if depth == 0:
            return text[:start] + "!(" + text[start:index] + ")" + text[index:]
    return text


def reset_value(text, in_reset):
    if not in_reset:
        return text
    for old, new in (("'0;", "'1;"), ("'1;", "'0;"), ("1'b0;", "1'b1;"), ("1'b1;", "1'b0;")):
        if text.rstrip().endswith(old):
            return text[:text.rstrip().rfind(old)] + new
    return text


def hold_register(text, in_reset):
    if in_reset:
        return text
    match = re.match(r"^(\s*)(\w+_r)((?:\[[^\]]*\])*)(\s*<=\s*)(.+);\s*$", text)
    if match and match.group(5).strip() != match.group(2) + match.group(3):
        held = match.group(2) + match.group(3)
        return f"{match.group(1)}{held}{match.group(4)}{held};"
    match = re.match(r"^(\s*)(\w+)_nxt(\s*=\s*)(.+);\s*$", text)
    if match and match.group(4).strip() != match.group(2) + "_r":
        return f"{match.group(1)}{match.group(2)}_nxt{match.group(3)}{match.group(2)}_r;"
    return text


OPERATORS = {
    "invert_condition": invert_condition,
    "eq_to_ne": sub_first(r" == ", " != "),
    "ne_to_eq": sub_first(r" != ", " == "),
    "and_to_or": sub_first(r" && ", " || "),
    "or_to_and": sub_first(r" \|\| ", " && "),
    "bitand_to_bitor": sub_first(r" & ", " | "),
    "bitor_to_bitand": sub_first(r" \| ", " & "),
    "xor_to_or": sub_first(r" \^ ", " | "),
    "plus_to_minus": sub_first(r" \+ ", " - "),
    "minus_to_plus": sub_first(r" - ", " + "),
    "lt_to_le": sub_first(r" < ", " <= "),
    "gt_to_ge": sub_first(r" > ", " >= "),
    "const_0_to_1": sub_first(r"1'b0\b", "1'b1"),
    "const_1_to_0": sub_first(r"1'b1\b", "1'b0"),
    "drop_or_term": sub_first(r"\s*(\|\||\|)\s*[\w.']+(\[[^\]]*\])?(?=\s*[;)])", ""),
    "reset_value": reset_value,
    "hold_register": hold_register,
}


# =============================================================================
# Table
# =============================================================================
def read_table():
    if not TABLE.is_file():
        return []
    lines = [line for line in TABLE.read_text().splitlines() if not line.startswith("#")]
    rows = list(csv.DictReader(io.StringIO("\n".join(lines) + "\n")))
    for row in rows:
        if set(row) != set(COLUMNS) or any(row[column] is None for column in COLUMNS):
            raise SystemExit(f"mutants: malformed row in {TABLE}: {row}")
    return rows


def append_rows(rows):
    TABLE.parent.mkdir(parents=True, exist_ok=True)
    new_file = not TABLE.is_file()
    with open(TABLE, "a", newline="") as handle:
        if new_file:
            handle.write(HEADER)
        writer = csv.DictWriter(handle, fieldnames=COLUMNS, lineterminator="\n")
        if new_file:
            writer.writeheader()
        for row in rows:
            writer.writerow(row)


# =============================================================================
# Draw
# =============================================================================
def unit_files(unit):
    names = [unit] if unit.startswith("yf_") else [unit, "yf_" + unit]
    for name in names:
        lists = sorted((ROOT / "rtl").glob(f"*/{name}.f"))
        if lists:
            break
    else:
        raise SystemExit(f"mutants: no rtl/<dir>/{names[-1]}.f")
    list_path = lists[0]
    files = []
    for raw in list_path.read_text().splitlines():
        word = re.sub(r"(//|#).*$", "", raw).strip()
        if not word:
            continue
        if word.startswith("-") or word.startswith("+"):
            raise SystemExit(f"mutants: {list_path} holds an option, list sources only")
        path = (list_path.parent / word).resolve()
        if not path.is_file():
            raise SystemExit(f"mutants: missing {path}")
        files.append(path.relative_to(ROOT))
    return list_path.stem, files


def candidates(files):
    found = []
    for file in files:
        in_reset = False
        in_assertions = False
        for number, text in enumerate((ROOT / file).read_text().splitlines(), 1):
            stripped = text.strip()
            if re.match(r"`ifndef\s+SYNTHESIS", stripped):
                in_assertions = True
            if in_assertions:
                if stripped.startswith("`endif"):
                    in_assertions = False
                continue
            if RESET_OPEN.search(stripped):
                in_reset = True
                continue
            if in_reset and re.match(r"^end\b", stripped):
                in_reset = False
            code = re.sub(r"//.*$", "", text).rstrip()
            if not code.strip() or SKIP_LINE.match(code) or ASSERTION.search(code):
                continue
            faults = [name for name, operator in OPERATORS.items()
                      if operator(code, in_reset) != code]
            if not faults:
                continue
            kind = kind_of(code)
            found.append({"file": str(file), "line": number, "code": code, "kind": kind,
                          "faults": faults, "in_reset": in_reset})
    return found


def kind_of(code):
    """A condition is control, an assignment is judged by its target."""
    match = re.match(r"^\s*(assign\s+)?([\w.]+)[^=<]*(<=|=)(?!=)", code)
    if not match or re.match(r"^\s*(if|else)\b", code):
        return "control"
    return "control" if CONTROL.search(match.group(2)) else "datapath"


def shuffled(items, seed):
    text = "".join(f"{index}\n" for index in range(len(items)))
    result = subprocess.run(
        ["bash", "-c", f"shuf --random-source=<(yes {seed})"], input=text,
        capture_output=True, text=True, check=True)
    return [items[int(word)] for word in result.stdout.split()]


def test_names():
    runner = subprocess.run([sys.executable, str(RUNNER), "--root", str(ROOT), "--list"],
                            capture_output=True, text=True)
    if runner.returncode != 0:
        raise SystemExit(f"mutants: cannot read the test lists\n{runner.stdout}")
    return [line.split()[0] for line in runner.stdout.splitlines() if line.strip()]


def draw(options):
    unit, files = unit_files(options.unit)
    short = unit[3:] if unit.startswith("yf_") else unit
    names = test_names()
    if options.test:
        if options.test not in names:
            raise SystemExit(f"mutants: no test {options.test} in dv/tests/*.list")
        test = options.test
    else:
        matching = [name for name in names if short in name]
        if not matching:
            raise SystemExit(f"mutants: no test name holds {short}, give --test")
        test = matching[0]

    rows = read_table()
    taken = {(row["file"], row["line"]) for row in rows}
    drawn_before = sum(row["unit"] == unit for row in rows)
    pool = [item for item in candidates(files) if (item["file"], str(item["line"])) not in taken]
    wanted = {"control": options.count // 2, "datapath": options.count - options.count // 2}
    seed = f"{unit}{drawn_before}"

    picked = []
    for kind, count in wanted.items():
        group = shuffled([item for item in pool if item["kind"] == kind], seed + kind)
        if len(group) < count:
            raise SystemExit(f"mutants: {unit} has {len(group)} {kind} lines left, {count} wanted")
        picked.extend(group[:count])

    next_id = 1 + max([int(row["id"][1:]) for row in rows if row["id"][1:].isdigit()] or [0])
    new_rows = []
    for item in picked:
        fault = shuffled(item["faults"], f"{seed}{item['file']}{item['line']}")[0]
        new_text = OPERATORS[fault](item["code"], item["in_reset"])
        new_rows.append({
            "id": f"m{next_id:03d}", "unit": unit, "file": item["file"],
            "line": str(item["line"]), "kind": item["kind"], "old": item["code"].strip(),
            "new": new_text.strip(), "test": test, "note": ""})
        next_id += 1
    append_rows(new_rows)
    for row in new_rows:
        print(f"{row['id']}  {row['kind']:<9}{row['file']}:{row['line']}  {row['old']}  ->  "
              f"{row['new']}")
    print(f"mutants: {len(new_rows)} rows appended to {TABLE.relative_to(ROOT)}")


# =============================================================================
# Run
# =============================================================================
def copy_tree(target):
    shutil.rmtree(target, ignore_errors=True)
    target.mkdir(parents=True)
    for item in ROOT.iterdir():
        if item.name in COPY_SKIP:
            continue
        if item.is_dir():
            shutil.copytree(item, target / item.name, symlinks=True)
        else:
            shutil.copy2(item, target / item.name)


def run_test(root, test, tag, timeout):
    results = root / "build" / f"results_{tag}.json"
    command = [sys.executable, str(RUNNER), "--root", str(root), "--only", test, "--exact",
               "-j", "1", "--timeout", str(timeout), "--results", str(results)]
    process = subprocess.run(command, capture_output=True, text=True, stdin=subprocess.DEVNULL)
    if not results.is_file():
        return None, process.stdout + process.stderr
    return json.loads(results.read_text()), process.stdout


def verdict(results):
    outcomes = {result["outcome"] for result in results}
    if not results:
        return "error", "no run"
    if "build" in outcomes:
        return "no build", "the copy does not build"
    if any(result["outcome"] == "fail" and result["phase"] in ("sim", "post")
           for result in results):
        reasons = [result["reason"] for result in results if result["outcome"] == "fail"]
        return "killed", reasons[0]
    if "timeout" in outcomes:
        return "timeout", "wall-clock time-out"
    if outcomes == {"pass"}:
        return "survived", "every seed passes"
    return "error", "; ".join(f"{r['phase']}: {r['reason']}" for r in results if r["reason"])


def run_mutant(row, timeout):
    root = BUILD / row["id"]
    copy_tree(root)
    path = root / row["file"]
    if not path.is_file():
        return row, "error", f"missing {row['file']}"
    lines = path.read_text().splitlines(keepends=True)
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        return row, "stale", f"line {row['line']} no longer reads as drawn"
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    ending = "\n" if lines[index].endswith("\n") else ""
    lines[index] = indent + row["new"] + ending
    path.write_text("".join(lines))

    results, output = run_test(root, row["test"], "mutant", timeout)
    if results is None:
        return row, "error", output.strip().splitlines()[-1:] or "runner crashed"
    compiled = False
    for result in results:
        files = Path(result["dir"]) / "files.f"
        if files.is_file() and str(path.resolve()) in files.read_text().split():
            compiled = True
    status, reason = verdict(results)
    if status in ("killed", "survived") and not compiled:
        return row, "error", "the test does not compile the mutated file"
    if status == "survived" and row["note"].startswith("equivalent:"):
        proved, why = prove_equivalent(row, timeout)
        status, reason = ("equivalent", why) if proved else ("survived", why)
    return row, status, reason


def flat_sources(list_path):
    """Source files of a .f list, with nested -F lists expanded."""
    files = []
    for raw in list_path.read_text().splitlines():
        words = re.sub(r"(//|#).*$", "", raw).split()
        if len(words) == 2 and words[0] in ("-F", "-f"):
            files += flat_sources((list_path.parent / words[1]).resolve())
        elif len(words) == 1:
            files.append((list_path.parent / words[0]).resolve())
    return files


EQUIVALENCE = """\
read_slang --unroll-limit=1000000 -D SYNTHESIS {gold_files} --top {module}
prep -top {module}
rename {module} gold
design -stash gold
read_slang --unroll-limit=1000000 -D SYNTHESIS {gate_files} --top {module}
prep -top {module}
rename {module} gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make gold gate equiv
hierarchy -top equiv
equiv_struct
equiv_simple
equiv_status -assert
"""


def prove_equivalent(row, timeout):
    """Formal equivalence of the mutated module with the original one."""
    gold_root = BUILD / "baseline"
    gate_root = BUILD / row["id"]
    match = re.search(r"^\s*module\s+(\w+)", (gold_root / row["file"]).read_text(), re.MULTILINE)
    if not match:
        return False, "no module in the mutated file"
    gold_files = flat_sources(gold_root / "rtl" / "yf_top.f")
    gate_files = flat_sources(gate_root / "rtl" / "yf_top.f")
    script = gate_root / "equivalence.ys"
    script.write_text(EQUIVALENCE.format(
        module=match.group(1), gold_files=" ".join(map(str, gold_files)),
        gate_files=" ".join(map(str, gate_files))))
    try:
        process = subprocess.run(["yosys", "-q", "-l", str(gate_root / "equivalence.log"),
                                  str(script)], capture_output=True, text=True,
                                 timeout=timeout, env=dict(os.environ, TMPDIR="/tmp"))
    except subprocess.TimeoutExpired:
        return False, "equivalence check timed out"
    log = (gate_root / "equivalence.log").read_text() if (gate_root / "equivalence.log").is_file() \
        else ""
    if process.returncode == 0 and "Equivalence successfully proven!" in log:
        return True, f"proved equivalent to the original {match.group(1)}"
    return False, "equivalence not proven"


def run(options):
    rows = read_table()
    if not rows:
        print(f"mutants: FAILED, no rows in {TABLE.relative_to(ROOT)}")
        return 1
    waived = [row for row in rows if row["note"].startswith("waived:")]
    if len(waived) > MAX_WAIVERS:
        print(f"mutants: FAILED, {len(waived)} waivers, at most {MAX_WAIVERS} allowed")
        return 1
    if options.id:
        rows = [row for row in rows if row["id"] in options.id]

    # baseline: every test must pass on an unchanged copy
    baseline_root = BUILD / "baseline"
    copy_tree(baseline_root)
    broken = {}
    for test in sorted({row["test"] for row in rows}):
        results, output = run_test(baseline_root, test, test, options.timeout)
        if results is None or any(result["outcome"] != "pass" for result in results) \
                or not results:
            broken[test] = "baseline does not pass"
            print(f"BASELINE-FAIL {test}")
        else:
            print(f"BASELINE      {test} passes")

    outcomes = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, options.jobs)) as pool:
        futures = [pool.submit(run_mutant, row, options.timeout)
                   for row in rows if row["test"] not in broken]
        for row in rows:
            if row["test"] in broken:
                outcomes.append((row, "error", broken[row["test"]]))
                print(f"{'ERROR':<10}{row['id']}  {row['unit']}  {row['test']}: {broken[row['test']]}")
        for future in concurrent.futures.as_completed(futures):
            row, status, reason = future.result()
            outcomes.append((row, status, reason))
            print(f"{status.upper():<10}{row['id']}  {row['unit']:<12}{row['kind']:<9}"
                  f"{row['file']}:{row['line']}  {row['test']}: {reason}", flush=True)

    killed = sum(status == "killed" for _, status, _ in outcomes)
    equivalent = sum(status == "equivalent" for _, status, _ in outcomes)
    waived_survivors = [row for row, status, _ in outcomes
                        if status == "survived" and row["note"].startswith("waived:")]
    failed = len(outcomes) - killed - equivalent - len(waived_survivors)
    for row in waived_survivors:
        print(f"waived    {row['id']}  {row['note']}")
    print(f"mutants: {killed} killed, {equivalent} proved equivalent, {failed} not killed, "
          f"{len(waived_survivors)} waived")
    return 0 if failed == 0 else 1


def main():
    global ROOT, TABLE, BUILD
    parser = argparse.ArgumentParser(description="Planted test bugs on copies of the sources.")
    parser.add_argument("--root", type=Path, default=ROOT, help="repository tree")
    parser.add_argument("--table", type=Path, help="table (default dv/mutants/mutants.csv)")
    commands = parser.add_subparsers(dest="command", required=True)
    draw_parser = commands.add_parser("draw", help="append rows for one unit")
    draw_parser.add_argument("unit")
    draw_parser.add_argument("count", type=int)
    draw_parser.add_argument("--test", help="test that must kill the rows")
    run_parser = commands.add_parser("run", help="run every row")
    run_parser.add_argument("-j", "--jobs", type=int, default=os.cpu_count() or 1)
    run_parser.add_argument("--id", action="append", help="run only this row (repeatable)")
    run_parser.add_argument("--timeout", type=float, default=3600.0,
                            help="wall-clock seconds for each step of a test")
    options = parser.parse_args()
    ROOT = options.root.resolve()
    TABLE = (options.table or ROOT / "dv" / "mutants" / "mutants.csv").resolve()
    BUILD = ROOT / "build" / "mutants"
    if options.command == "draw":
        if options.count < 2:
            raise SystemExit("mutants: draw at least 2 rows, half control and half datapath")
        draw(options)
        return 0
    return run(options)


if __name__ == "__main__":
    sys.exit(main())
