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
#
# A drawn row is run by the unit test whose DUT is the module of its line, else
# by the unit's test. Every seed is queued on its own, first seeds before later
# ones and longest test first by the times of the last baseline, so the first
# failing seed kills a row and its queued seeds are skipped. The baseline runs
# in the same queue, and a verdict counts only where it passes.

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
import threading
import time
from pathlib import Path

RUNNER = Path(__file__).resolve().parent / "run_tests.py"
sys.path.insert(0, str(RUNNER.parent))
import run_tests  # noqa: E402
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


def test_table():
    try:
        return run_tests.read_lists(ROOT)[1]
    except run_tests.ListError as error:
        raise SystemExit(f"mutants: cannot read the test lists, {error}")


def row_test(item, tests, default):
    """The unit test whose DUT is the module of the drawn line, else the unit's test."""
    text = (ROOT / item["file"]).read_text()
    modules = re.findall(r"^\s*module\s+(\w+)", text, re.MULTILINE)
    for test in tests:
        if test["dut"] in modules and not test["known"]:
            try:
                sources = run_tests.expand_sources(test, ROOT)
            except run_tests.ListError:
                continue
            if str((ROOT / item["file"]).resolve()) in sources:
                return test["name"]
    return default


def draw(options):
    unit, files = unit_files(options.unit)
    short = unit[3:] if unit.startswith("yf_") else unit
    tests = test_table()
    names = [test["name"] for test in tests]
    if options.test:
        if options.test not in names:
            raise SystemExit(f"mutants: no test {options.test} in dv/tests/*.list")
        test = options.test
    else:
        matching = [name for name in names if short in name]
        test = matching[0] if matching else None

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
        killer = test if options.test else row_test(item, tests, test)
        if killer is None:
            raise SystemExit(f"mutants: no test for {item['file']}, give --test")
        new_rows.append({
            "id": f"m{next_id:03d}", "unit": unit, "file": item["file"],
            "line": str(item["line"]), "kind": item["kind"], "old": item["code"].strip(),
            "new": new_text.strip(), "test": killer, "note": ""})
        next_id += 1
    append_rows(new_rows)
    for row in new_rows:
        print(f"{row['id']}  {row['kind']:<9}{row['file']}:{row['line']}  {row['old']}  ->  "
              f"{row['new']}")
    print(f"mutants: {len(new_rows)} rows appended to {TABLE}")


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


def test_runner(root, timeout):
    options = argparse.Namespace(sim=os.environ.get("SIM") or "default", random_init=False,
                                 timeout=timeout, build_dir=root / "build" / "test")
    try:
        return run_tests.Runner(options, root), {
            test["name"]: test for test in run_tests.read_lists(root)[1]}
    except run_tests.ListError as error:
        raise SystemExit(f"mutants: {error}")


def verdict(results):
    outcomes = {result["outcome"] for result in results}
    if not results:
        return "error", "no run"
    if "build" in outcomes:
        return "no build", "the copy does not build"
    # a simulator stopped by a signal (the kernel's out-of-memory killer) is no kill
    crashed = [result for result in results
               if result["outcome"] == "fail" and re.match(r"exit -\d", result["reason"])]
    kills = [result for result in results if result["outcome"] == "fail"
             and result["phase"] in ("sim", "post") and result not in crashed]
    if kills:
        return "killed", f"{kills[0]['phase']} seed {kills[0]['seed']}, {kills[0]['reason']}"
    if crashed:
        return "error", f"seed {crashed[0]['seed']} stopped, {crashed[0]['reason']}"
    if "timeout" in outcomes:
        return "timeout", "wall-clock time-out"
    if outcomes == {"pass"}:
        return "survived", "every seed passes"
    return "error", "; ".join(f"{r['phase']}: {r['reason']}" for r in results if r["reason"])


class Mutant:
    def __init__(self, row, timeout):
        self.row = row
        self.timeout = timeout
        self.root = BUILD / row["id"]
        self.lock = threading.Lock()
        self.prepared = False
        self.runner = None
        self.tests = {}
        self.results = []
        self.pending = 0
        self.outcome = None
        self.proof = None
        self.proof_done = threading.Event()

    def prepare(self):
        """Copy the tree and apply the fault, once."""
        with self.lock:
            if self.prepared:
                return self.outcome is None
            self.prepared = True
            copy_tree(self.root)
            path = self.root / self.row["file"]
            if not path.is_file():
                self.outcome = ("error", f"missing {self.row['file']}")
                return False
            lines = path.read_text().splitlines(keepends=True)
            index = int(self.row["line"]) - 1
            if index >= len(lines) or lines[index].strip() != self.row["old"]:
                self.outcome = ("stale", f"line {self.row['line']} no longer reads as drawn")
                return False
            indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
            ending = "\n" if lines[index].endswith("\n") else ""
            lines[index] = indent + self.row["new"] + ending
            path.write_text("".join(lines))
            self.runner, self.tests = test_runner(self.root, self.timeout)
            if self.row["test"] not in self.tests:
                self.outcome = ("error", f"no test {self.row['test']}")
                return False
            return True

    def decided(self):
        with self.lock:
            return self.outcome is not None

    def add(self, result):
        """Keep one seed's result; the first failing seed decides a kill."""
        with self.lock:
            self.results.append(result)
            self.pending -= 1
            if self.outcome is not None:
                return False
            status, reason = verdict(self.results)
            if status in ("killed", "no build"):
                self.outcome = (status, reason)
                return True
            if self.pending == 0:
                self.outcome = (status, reason)
                return True
            return False

    def compiled(self):
        mutated = str((self.root / self.row["file"]).resolve())
        for result in self.results:
            files = Path(result["dir"]) / "files.f"
            if files.is_file() and mutated in files.read_text().split():
                return True
        return False


def run_mutant_seed(mutant, seed):
    """One seed of one mutant; returns the final outcome when this seed decided it."""
    if mutant.decided() or not mutant.prepare():
        return None
    result = mutant.runner.run(mutant.tests[mutant.row["test"]], seed)
    if not mutant.add(result):
        return None
    status, reason = mutant.outcome
    if status in ("killed", "survived") and not mutant.compiled():
        status, reason = "error", "the test does not compile the mutated file"
    if status == "survived" and mutant.row["note"].startswith("equivalent:"):
        mutant.proof_done.wait()
        proved, why = mutant.proof
        status, reason = ("equivalent", why) if proved else ("survived", why)
    return status, reason


def run_mutant_proof(mutant):
    """Equivalence proof of a row noted as equivalent, run beside its seeds."""
    try:
        if mutant.prepare():
            mutant.proof = prove_equivalent(mutant.row, PROOF_TIMEOUT)
        else:
            mutant.proof = (False, "no copy to prove")
    finally:
        mutant.proof_done.set()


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


PROOF_TIMEOUT = 1200.0
# Each side is read on its own with every other module as a black box, so only
# the mutated module is elaborated, and the two reads run at the same time. The
# reader lowers the processes itself. A second proc pass spends minutes in
# proc_dlatch on the window lane, so it is left out, and equiv_make refuses a
# module that still holds a process.
EQUIVALENCE_READ = """\
read_slang --unroll-limit=1000000 -D SYNTHESIS {blackboxes} {files} --top {module}
hierarchy -top {module}
memory_collect
opt_clean
rename {module} {side}
select {side}
write_rtlil -selected {output}
"""

EQUIVALENCE = """\
read_rtlil {gold}
read_rtlil {gate}
equiv_make gold gate equiv
hierarchy -top equiv
equiv_struct
equiv_simple
equiv_induct
equiv_status -assert
"""

RESIZE = re.compile(r"Resizing cell port \S+ from (\d+) bits to (\d+) bits")


def prove_equivalent(row, timeout):
    """Formal equivalence of the mutated module with the original one."""
    gold_root = BUILD / "baseline"
    gate_root = BUILD / row["id"]
    match = re.search(r"^\s*module\s+(\w+)", (gold_root / row["file"]).read_text(), re.MULTILINE)
    if not match:
        return False, "no module in the mutated file"
    module = match.group(1)
    work = gate_root / "equivalence"
    shutil.rmtree(work, ignore_errors=True)
    work.mkdir(parents=True)
    env = dict(os.environ, TMPDIR="/tmp")
    deadline = time.monotonic() + timeout

    # both reads at once
    processes = {}
    for side, root in (("gold", gold_root), ("gate", gate_root)):
        files = flat_sources(root / "rtl" / "yf_top.f")
        modules = []
        for file in files:
            modules += re.findall(r"^\s*module\s+(\w+)", file.read_text(), re.MULTILINE)
        blackboxes = " ".join(f"--blackboxed-module {name}" for name in modules
                              if name != module)
        script = work / f"{side}.ys"
        script.write_text(EQUIVALENCE_READ.format(
            blackboxes=blackboxes, files=" ".join(map(str, files)), module=module,
            side=side, output=work / f"{side}.il"))
        processes[side] = subprocess.Popen(
            ["yosys", "-q", "-l", str(work / f"{side}.log"), str(script)],
            stdout=subprocess.DEVNULL, stderr=subprocess.DEVNULL, env=env)
    try:
        for process in processes.values():
            process.wait(timeout=max(1.0, deadline - time.monotonic()))
    except subprocess.TimeoutExpired:
        for process in processes.values():
            process.kill()
            process.wait()
        return False, "equivalence check timed out"
    for side, process in processes.items():
        if process.returncode != 0:
            return False, f"equivalence not proven, the {side} read failed"
        # a black box port narrower than its net would hide the dropped bits
        for wide, narrow in RESIZE.findall((work / f"{side}.log").read_text()):
            if int(narrow) < int(wide):
                return False, "equivalence not proven, a black box port drops bits"

    script = work / "equivalence.ys"
    script.write_text(EQUIVALENCE.format(gold=work / "gold.il", gate=work / "gate.il"))
    try:
        process = subprocess.run(
            ["yosys", "-q", "-l", str(work / "equivalence.log"), str(script)],
            capture_output=True, text=True, env=env,
            timeout=max(1.0, deadline - time.monotonic()))
    except subprocess.TimeoutExpired:
        return False, "equivalence check timed out"
    log = (work / "equivalence.log").read_text() if (work / "equivalence.log").is_file() else ""
    if process.returncode == 0 and "Equivalence successfully proven!" in log:
        return True, f"proved equivalent to the original {module}"
    return False, "equivalence not proven"


def expected_seconds(tests, history):
    """Seconds of one seed from the last run, else a guess from the testbench."""
    seconds = {}
    for name, test in tests.items():
        guess = 600.0 if test["top"] == "tb_top" else 60.0
        seconds[name] = float(history.get(name, guess))
    return seconds


def run(options):
    global PROOF_TIMEOUT
    PROOF_TIMEOUT = options.proof_timeout
    started = time.monotonic()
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

    # baseline copy, every seed of every test in use must pass
    baseline_root = BUILD / "baseline"
    copy_tree(baseline_root)
    baseline_runner, tests = test_runner(baseline_root, options.timeout)
    history_path = BUILD / "seconds.json"
    history = json.loads(history_path.read_text()) if history_path.is_file() else {}
    seconds = expected_seconds(tests, history)
    names = sorted({row["test"] for row in rows if row["test"] in tests})
    baseline = {name: [] for name in names}

    # longest first, and the first seed of every run before any second seed
    jobs = []
    for name in names:
        for index, seed in enumerate(tests[name]["seeds"]):
            jobs.append(((index, -seconds[name], 0, name), ("baseline", name, seed)))
    mutants = [Mutant(row, options.timeout) for row in rows]
    for order, mutant in enumerate(mutants):
        test = tests.get(mutant.row["test"])
        if test is None:
            mutant.outcome = ("error", f"no test {mutant.row['test']}")
            continue
        mutant.pending = len(test["seeds"])
        for index, seed in enumerate(test["seeds"]):
            jobs.append(((index, -seconds[test["name"]], 1, order), ("mutant", mutant, seed)))
    jobs.sort(key=lambda job: job[0])

    outcomes = {}
    lock = threading.Lock()

    def report(mutant, status, reason):
        row = mutant.row
        with lock:
            outcomes[row["id"]] = (row, status, reason)
            print(f"{status.upper():<11}{row['id']}  {row['unit']:<12}{row['kind']:<9}"
                  f"{row['file']}:{row['line']}  {row['test']}: {reason}", flush=True)

    def work(job):
        if job[0] == "baseline":
            result = baseline_runner.run(tests[job[1]], job[2])
            with lock:
                baseline[job[1]].append(result)
            return
        outcome = run_mutant_seed(job[1], job[2])
        if outcome is not None:
            report(job[1], *outcome)

    for mutant in mutants:
        if mutant.outcome is not None:
            report(mutant, *mutant.outcome)
    # proofs run in their own pool from the start, beside the seeds
    proving = [mutant for mutant in mutants
               if mutant.outcome is None and mutant.row["note"].startswith("equivalent:")]
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, options.jobs // 2)) as proofs, \
            concurrent.futures.ThreadPoolExecutor(max_workers=max(1, options.jobs)) as pool:
        proof_futures = [proofs.submit(run_mutant_proof, mutant) for mutant in proving]
        for future in [pool.submit(work, job) for _, job in jobs]:
            future.result()
        for future in proof_futures:
            future.result()

    # a verdict counts only where the baseline of its test passes
    broken = set()
    for name in names:
        results = baseline[name]
        if not results or any(result["outcome"] != "pass" for result in results):
            broken.add(name)
            reasons = "; ".join(f"seed {r['seed']} {r['outcome']} {r['phase']}: {r['reason']}"
                                for r in results if r["outcome"] != "pass")
            print(f"BASELINE-FAIL {name}: {reasons}")
        else:
            print(f"BASELINE      {name} passes")
            history[name] = max(result["seconds"] for result in results)
    history_path.parent.mkdir(parents=True, exist_ok=True)
    history_path.write_text(json.dumps(history, indent=1, sort_keys=True) + "\n")

    final = []
    for mutant in mutants:
        if mutant.row["id"] in outcomes:
            row, status, reason = outcomes[mutant.row["id"]]
        else:
            row, (status, reason) = mutant.row, mutant.outcome or ("error", "no run")
            report(mutant, status, reason)
        if row["test"] in broken:
            status, reason = "error", "baseline does not pass"
            print(f"{'ERROR':<10}{row['id']}  {row['unit']}  {row['test']}: {reason}")
        final.append((row, status, reason))

    killed = sum(status == "killed" for _, status, _ in final)
    equivalent = sum(status == "equivalent" for _, status, _ in final)
    waived_survivors = [row for row, status, _ in final
                        if status == "survived" and row["note"].startswith("waived:")]
    failed = len(final) - killed - equivalent - len(waived_survivors)
    for row in waived_survivors:
        print(f"waived    {row['id']}  {row['note']}")
    for row, status, reason in final:
        if status not in ("killed", "equivalent") and row not in waived_survivors:
            print(f"NOT KILLED {row['id']}  {status}: {reason}")
    print(f"mutants: {killed} killed, {equivalent} proved equivalent, {failed} not killed, "
          f"{len(waived_survivors)} waived, {time.monotonic() - started:.0f} s")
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
    run_parser.add_argument("--proof-timeout", type=float, default=PROOF_TIMEOUT,
                            help="wall-clock seconds for each equivalence proof")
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
