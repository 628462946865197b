#!/usr/bin/env python3
# =============================================================================
# mutants.py : draws and runs the planted test bugs of dv/mutants
# =============================================================================

import argparse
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
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

import run_tests

ROOT = Path(__file__).resolve().parent.parent
TABLE = ROOT / "dv" / "mutants" / "mutants.csv"
BUILD = ROOT / "build" / "mutants"
COLUMNS = ["id", "unit", "file", "line", "kind", "old", "new", "test", "note"]
HEADER = ("# Deliberate test bugs. Each row is a one-line fault that scripts/mutants.py "
          "applies to a copy of the sources under build/mutants/<id>/; the product is "
          "never changed.\n")
MAX_WAIVERS = 2
PROOF_CPU = 1800.0
PROOF_WALL = 3600.0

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
    return lambda text, in_reset: compiled.sub(replacement, text, count=1)


def invert_condition(text, in_reset):
    match = re.search(r"\bif\s*\(", text)
    if not match:
        return text
    depth = 1
    for index in range(match.end(), len(text)):
        depth += {"(": 1, ")": -1}.get(text[index], 0)
        if depth == 0:
            return f"{text[:match.end()]}!({text[match.end():index]}){text[index:]}"
    return text


def reset_value(text, in_reset):
    for old, new in (("'0;", "'1;"), ("'1;", "'0;"), ("1'b0;", "1'b1;"), ("1'b1;", "1'b0;")):
        if in_reset and text.rstrip().endswith(old):
            return text[:text.rstrip().rfind(old)] + new
    return text


def hold_register(text, in_reset):
    if in_reset:
        return text
    match = re.match(r"^(\s*)(\w+_r)((?:\[[^\]]*\])*)(\s*<=\s*)(.+);\s*$", text)
    if match and match[5].strip() != match[2] + match[3]:
        return f"{match[1]}{match[2]}{match[3]}{match[4]}{match[2]}{match[3]};"
    match = re.match(r"^(\s*)(\w+)_nxt(\s*=\s*)(.+);\s*$", text)
    if match and match[4].strip() != match[2] + "_r":
        return f"{match[1]}{match[2]}_nxt{match[3]}{match[2]}_r;"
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
        if set(row) != set(COLUMNS) or None in row.values():
            raise SystemExit(f"mutants: malformed row in {TABLE}: {row}")
    return rows


def read_tests(root):
    try:
        return {test["name"]: test for test in run_tests.read_lists(root)}
    except run_tests.ListError as error:
        raise SystemExit(f"mutants: cannot read the test lists, {error}")


def modules_in(path):
    return re.findall(r"^\s*module\s+(\w+)", path.read_text(), re.MULTILINE)


# =============================================================================
# Draw
# =============================================================================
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
                in_assertions = not stripped.startswith("`endif")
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
            if faults:
                found.append({"file": str(file), "line": number, "code": code,
                              "kind": kind_of(code), "faults": faults, "in_reset": in_reset})
    return found


def kind_of(code):
    """A condition is control, an assignment is judged by its target."""
    match = re.match(r"^\s*(assign\s+)?([\w.]+)[^=<]*(<=|=)(?!=)", code)
    if not match or re.match(r"^\s*(if|else)\b", code):
        return "control"
    return "control" if CONTROL.search(match[2]) else "datapath"


def shuffled(items, seed):
    text = "".join(f"{index}\n" for index in range(len(items)))
    result = subprocess.run(["bash", "-c", f"shuf --random-source=<(yes {seed})"], input=text,
                            capture_output=True, text=True, check=True)
    return [items[int(word)] for word in result.stdout.split()]


def row_test(file, tests, default):
    """The unit test whose DUT is the module of the drawn line, else the unit's test."""
    modules = modules_in(ROOT / file)
    for test in tests.values():
        if test["dut"] in modules and not test["known"]:
            try:
                if str((ROOT / file).resolve()) in run_tests.expand_sources(test, ROOT):
                    return test["name"]
            except run_tests.ListError:
                continue
    return default


def draw(options):
    names = [options.unit] if options.unit.startswith("yf_") else [options.unit,
                                                                   "yf_" + options.unit]
    lists = [path for name in names for path in sorted((ROOT / "rtl").glob(f"*/{name}.f"))]
    if not lists:
        raise SystemExit(f"mutants: no rtl/<dir>/{names[-1]}.f")
    unit = lists[0].stem
    try:
        files = [Path(word).relative_to(ROOT)
                 for word in run_tests.expand_list(lists[0], ROOT, [], set())]
    except (run_tests.ListError, ValueError) as error:
        raise SystemExit(f"mutants: {lists[0]} holds an option or a missing source, {error}")
    if options.files:
        missing = set(options.files) - {str(file) for file in files}
        if missing:
            raise SystemExit(f"mutants: {' '.join(sorted(missing))} not in {lists[0].name}")
        files = [file for file in files if str(file) in options.files]
    tests = read_tests(ROOT)
    if options.test and options.test not in tests:
        raise SystemExit(f"mutants: no test {options.test} in dv/tests/*.list")
    short = unit[3:] if unit.startswith("yf_") else unit
    test = options.test or next((name for name in tests if short in name), None)

    rows = read_table()
    taken = {(row["file"], row["line"]) for row in rows}
    pool = [item for item in candidates(files) if (item["file"], str(item["line"])) not in taken]
    seed = f"{unit}{sum(row['unit'] == unit for row in rows)}"
    picked = []
    for kind, count in (("control", options.count // 2),
                        ("datapath", options.count - options.count // 2)):
        group = shuffled([item for item in pool if item["kind"] == kind], seed + kind)
        if len(group) < count:
            raise SystemExit(f"mutants: {unit} has {len(group)} {kind} lines left, {count} wanted")
        picked += group[:count]

    next_id = 1 + max([int(row["id"][1:]) for row in rows if row["id"][1:].isdigit()] or [0])
    new_rows = []
    for number, item in enumerate(picked, next_id):
        fault = shuffled(item["faults"], f"{seed}{item['file']}{item['line']}")[0]
        killer = options.test or row_test(item["file"], tests, test)
        if killer is None:
            raise SystemExit(f"mutants: no test for {item['file']}, give --test")
        new_rows.append({
            "id": f"m{number:03d}", "unit": unit, "file": item["file"],
            "line": str(item["line"]), "kind": item["kind"], "old": item["code"].strip(),
            "new": OPERATORS[fault](item["code"], item["in_reset"]).strip(), "test": killer,
            "note": ""})

    new_file = not TABLE.is_file()
    with open(TABLE, "a", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=COLUMNS, lineterminator="\n")
        if new_file:
            handle.write(HEADER)
            writer.writeheader()
        writer.writerows(new_rows)
    for row in new_rows:
        print(f"{row['id']}  {row['kind']:<9}{row['file']}:{row['line']}  {row['old']}  ->  "
              f"{row['new']}")
    print(f"mutants: {len(new_rows)} rows appended to {TABLE}")


# =============================================================================
# Run
# =============================================================================
def copy_tree(target):
    shutil.rmtree(target, ignore_errors=True)
    shutil.copytree(ROOT, target, symlinks=True, ignore=lambda folder, names: [
        name for name in names if folder == str(ROOT) and name in (".git", "build")])


def test_runner(root, timeout):
    options = argparse.Namespace(sim=os.environ.get("SIM") or "default", random_init=False,
                                 timeout=timeout, build_dir=root / "build" / "test")
    try:
        return run_tests.Runner(options, root)
    except run_tests.ListError as error:
        raise SystemExit(f"mutants: {error}")


def verdict(results):
    outcomes = {result["outcome"] for result in results}
    if "build" in outcomes:
        return "no build", "the copy does not build"
    # A simulator stopped by a signal (the kernel's out-of-memory killer) is no
    # kill, and its shell reports that as 128 plus the signal number.
    crashed = [result for result in results
               if result["outcome"] == "fail" and re.match(r"exit (-\d|129|1[3-5]\d)\b",
                                                           result["reason"])]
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


class Baseline:
    """Runs a seed once on the unchanged copy when a row needs it and make test did not pass it."""

    def __init__(self, root, tests, timeout, tested):
        copy_tree(root)
        self.runner = test_runner(root, timeout)
        self.tests = tests
        self.passed = {(name, test["seeds"][0]) for name, test in tests.items()
                       if tested and not test["known"] and not test["regress"]}
        self.lock = threading.Lock()
        self.runs = {}

    def result(self, name, seed):
        if (name, seed) in self.passed:
            return {"outcome": "pass"}
        with self.lock:
            owner = (name, seed) not in self.runs
            if owner:
                self.runs[name, seed] = {"done": threading.Event()}
            entry = self.runs[name, seed]
        if owner:
            entry["result"] = self.runner.run(self.tests[name], seed)
            entry["done"].set()
        entry["done"].wait()
        return entry["result"]


class Mutant:
    def __init__(self, row, test, baseline, timeout):
        self.row = row
        self.test = test
        self.baseline = baseline
        self.timeout = timeout
        self.root = BUILD / row["id"]
        self.lock = threading.Lock()
        self.prepared = False
        self.runner = None
        self.results = []
        self.outcome = None if test else ("error", f"no test {row['test']}")
        self.proof = ""
        self.started = None
        self.cpu = 0.0

    def prepare(self):
        """Copies the tree and applies the fault, once."""
        with self.lock:
            if not self.prepared:
                self.prepared = True
                self.started = time.monotonic()
                copy_tree(self.root)
                path = self.root / self.row["file"]
                lines = path.read_text().splitlines(keepends=True) if path.is_file() else []
                index = int(self.row["line"]) - 1
                if index >= len(lines) or lines[index].strip() != self.row["old"]:
                    self.outcome = ("stale", f"line {self.row['line']} no longer reads as drawn")
                else:
                    text = lines[index]
                    lines[index] = (text[:len(text) - len(text.lstrip())] + self.row["new"]
                                    + ("\n" if text.endswith("\n") else ""))
                    path.write_text("".join(lines))
                    self.runner = test_runner(self.root, self.timeout)
            return self.outcome is None

    def run_seed(self, seed):
        """Runs one seed, and returns the final outcome when this seed decided it."""
        if self.outcome is not None or not self.prepare():
            return None
        result = self.runner.run(self.test, seed)
        self.cpu += result["cpu"]

        # a failing seed counts only where the unchanged copy passes it
        if result["outcome"] != "pass" and \
                self.baseline.result(self.test["name"], seed)["outcome"] != "pass":
            result = dict(result, outcome="baseline", phase="baseline",
                          reason=f"baseline of seed {seed} does not pass")
        with self.lock:
            self.results.append(result)
            if self.outcome is not None:
                return None
            status, reason = verdict(self.results)
            if status not in ("killed", "no build") and len(self.results) < len(self.test["seeds"]):
                return None
            self.outcome = (status, reason)
        mutated = str((self.root / self.row["file"]).resolve())
        if status in ("killed", "survived") and not any(
                mutated in (Path(result["dir"]) / "files.f").read_text().split()
                for result in self.results if (Path(result["dir"]) / "files.f").is_file()):
            return "error", "the test does not compile the mutated file"
        if status == "survived" and self.proof:
            return status, self.proof
        return status, reason

    def run_proof(self, submit):
        """Proves a row noted as equivalent, and queues its seeds only when that fails."""
        if not self.prepare():
            return self.outcome
        proved, self.proof = prove_equivalent(self.row, self)
        if proved:
            self.outcome = ("equivalent", self.proof)
            return self.outcome
        submit(self.test["seeds"])
        return None


# Each side is read on its own with every other module as a black box, so only
# the proof's top and the mutated module are elaborated, and the two reads run
# at the same time. The top is the mutated module, or a wrapper of
# dv/mutants/ named in the note that calls a package function or sets the
# parameters of the parent's instances. The reader lowers the processes
# itself. A second proc pass spends minutes in proc_dlatch on the window lane,
# so it is left out, and equiv_make refuses a module that still holds a
# process. A constant index past the end of an array is let through, as the
# simulator lets it through, so that a mutated loop bound that writes one
# element too far can be read, and the write is dropped.
EQUIVALENCE_READ = """\
read_slang --unroll-limit=1000000 -Wno-index-oob -Wno-range-oob -D SYNTHESIS {blackboxes} {files} --top {module}
hierarchy -top {module}
flatten
memory_collect
opt_clean
rename {module} {side}
select {side}
write_rtlil -selected {output}
"""

# Identical cells of the two sides are merged before the solver runs, which
# leaves it a trivial cell for each matched net instead of a cone of logic.
EQUIVALENCE = """\
read_rtlil {gold}
read_rtlil {gate}
equiv_make gold gate equiv
hierarchy -top equiv
opt_merge
equiv_struct
equiv_simple
equiv_induct
equiv_status -assert
"""

# The clock gate wrapper places the library cell under SYNTHESIS, and a read
# that reaches it through the parameters of a box needs the cell's ports.
CLOCK_GATE_CELL = "module ICGx1_ASAP7_75t_R (input CLK, input ENA, input SE, output GCLK); endmodule\n"

RESIZE = re.compile(r"Resizing cell port \S+ from (\d+) bits to (\d+) bits")
NAMING = re.compile(r"^ *attribute \\src .*\n|^module \\(gold|gate)$", re.M)


def prove_equivalent(row, usage):
    """Formal equivalence of the mutated modules with the original ones."""
    named = re.match(r"equivalent in ([\w ]+):", row["note"])
    modules = named[1].split() if named else modules_in(BUILD / "baseline" / row["file"])[:1]
    if not modules:
        return False, "no module in the mutated file"
    for module in modules:
        proved, reason = prove_module(row, module, usage)
        if not proved:
            return False, reason
    return True, f"proved equivalent to the original {' and '.join(modules)}"


def prove_module(row, module, usage):
    gold_root = BUILD / "baseline"
    gate_root = BUILD / row["id"]
    work = gate_root / "equivalence" / module
    shutil.rmtree(work, ignore_errors=True)
    work.mkdir(parents=True)
    env = dict(os.environ, TMPDIR="/tmp")
    deadline = time.monotonic() + PROOF_WALL

    # Each step has a limit of CPU time, which the load of the machine does
    # not change, and a wall-clock limit only against a hung step.
    def yosys(name):
        command = f'ulimit -t {PROOF_CPU:.0f} && exec yosys -q -l "$0" "$1"'
        return subprocess.Popen(["bash", "-c", command, str(work / f"{name}.log"),
                                 str(work / f"{name}.ys")],
                                stdout=subprocess.DEVNULL, stderr=subprocess.DEVNULL, env=env)

    # reap with wait4 to add the CPU time of each step to the row
    def finished(processes):
        waiting, spent = list(processes), []
        while waiting and time.monotonic() < deadline:
            for process in list(waiting):
                pid, status, rusage = os.wait4(process.pid, os.WNOHANG)
                if pid:
                    process.returncode = os.waitstatus_to_exitcode(status)
                    spent.append(rusage.ru_utime + rusage.ru_stime)
                    waiting.remove(process)
            time.sleep(0.2 if waiting else 0)
        for process in waiting:
            process.kill()
            _, _, rusage = os.wait4(process.pid, 0)
            spent.append(rusage.ru_utime + rusage.ru_stime)
        usage.cpu += sum(spent)
        if waiting:
            return f"equivalence check stopped after {PROOF_WALL:.0f} s of wall-clock time"
        if max(spent) >= PROOF_CPU - 1:
            return f"equivalence check stopped after {PROOF_CPU:.0f} s of CPU time"
        return ""

    # both reads at once
    reads = {}
    mutated = set(modules_in(gate_root / row["file"]))
    (work / "cells.sv").write_text(CLOCK_GATE_CELL)
    for side, root in (("gold", gold_root), ("gate", gate_root)):
        files = run_tests.expand_list(root / "rtl" / "yf_top.f", root, [], set())
        files += [str(path) for path in sorted((root / "dv" / "mutants").glob("*.sv"))]
        files.append(str(work / "cells.sv"))
        others = {name for file in files for name in modules_in(Path(file))} - {module} - mutated
        (work / f"{side}.ys").write_text(EQUIVALENCE_READ.format(
            blackboxes=" ".join(f"--blackboxed-module {name}" for name in sorted(others)),
            files=" ".join(files), module=module, side=side, output=work / f"{side}.il"))
        reads[side] = yosys(side)
    stopped = finished(reads.values())
    if stopped:
        return False, stopped
    for side, process in reads.items():
        if process.returncode != 0:
            return False, f"equivalence not proven, the {side} read failed"
        # a black box port narrower than its net would hide the dropped bits
        for wide, narrow in RESIZE.findall((work / f"{side}.log").read_text()):
            if int(narrow) < int(wide):
                return False, "equivalence not proven, a black box port drops bits"

    # two reads that give the same netlist, source lines aside, need no solver
    netlists = [NAMING.sub("", (work / f"{side}.il").read_text()) for side in reads]
    if netlists[0] == netlists[1]:
        return True, f"reads as the same netlist as the original {module}"

    (work / "equivalence.ys").write_text(EQUIVALENCE.format(gold=work / "gold.il",
                                                            gate=work / "gate.il"))
    process = yosys("equivalence")
    stopped = finished([process])
    if stopped:
        return False, stopped
    log = work / "equivalence.log"
    if process.returncode == 0 and "Equivalence successfully proven!" in log.read_text():
        return True, f"proved equivalent to the original {module}"
    return False, "equivalence not proven"


def run(options):
    started = time.monotonic()
    rows = read_table()
    if not rows:
        print(f"mutants: FAILED, no rows in {TABLE.relative_to(ROOT)}")
        return 1
    waived = [row for row in rows if row["note"].startswith("waived:")]
    if len(waived) > MAX_WAIVERS:
        print(f"mutants: FAILED, {len(waived)} waivers, at most {MAX_WAIVERS} allowed")
        return 1
    rows = [row for row in rows if not options.id or row["id"] in options.id]

    tests = read_tests(ROOT)
    baseline = Baseline(BUILD / "baseline", tests, options.timeout, options.tested)
    history_path = BUILD / "seconds.json"
    history = json.loads(history_path.read_text()) if history_path.is_file() else {}

    mutants = [Mutant(row, tests.get(row["test"]), baseline, options.timeout) for row in rows]
    proving = [mutant for mutant in mutants
               if mutant.test and mutant.row["note"].startswith("equivalent")]

    # longest first, and a later seed of a row only after the earlier ones survived
    jobs = sorted(((-history.get(mutant.test["name"], 600.0 if mutant.test["top"] == "tb_top"
                                 else 60.0), order), mutant, mutant.test["seeds"])
                  for order, mutant in enumerate(mutants) if mutant.test and mutant not in proving)

    outcomes, lock = {}, threading.Lock()

    def report(mutant, status, reason):
        row = mutant.row
        wall = time.monotonic() - mutant.started if mutant.started else 0.0
        with lock:
            outcomes[row["id"]] = (status, reason)
            print(f"{status.upper():<11}{row['id']}  {wall:6.0f} s {mutant.cpu:6.0f} cpu s  "
                  f"{row['unit']:<16}{row['kind']:<9}{row['file']}:{row['line']}  "
                  f"{row['test']}: {reason}", flush=True)

    def work(mutant, seeds):
        outcome = next(filter(None, map(mutant.run_seed, seeds)), None)
        if outcome is not None:
            report(mutant, *outcome)

    for mutant in mutants:
        if mutant.outcome is not None:
            report(mutant, *mutant.outcome)

    # A row noted as equivalent is proved first, in a pool of its own beside
    # the seeds, and simulated only when the proof fails. The proof pool ends
    # first, so that the seeds it queues still find the other pool open.
    futures = []

    def prove(mutant):
        outcome = mutant.run_proof(lambda seeds: futures.append(pool.submit(work, mutant, seeds)))
        if outcome is not None:
            report(mutant, *outcome)

    with ThreadPoolExecutor(max_workers=max(1, options.jobs)) as pool:
        with ThreadPoolExecutor(max_workers=max(1, options.jobs // 2)) as proofs:
            futures += [proofs.submit(prove, mutant) for mutant in proving]
            futures += [pool.submit(work, *job[1:]) for job in jobs]
    for future in futures:
        future.result()

    for (name, seed), entry in sorted(baseline.runs.items()):
        result = entry["result"]
        if result["outcome"] == "pass":
            print(f"BASELINE      {name} seed {seed} passes")
            history[name] = max(history.get(name, 0.0), result["seconds"])
        else:
            print(f"BASELINE-FAIL {name} seed {seed}: {result['outcome']} {result['phase']}: "
                  f"{result['reason']}")
    history_path.parent.mkdir(parents=True, exist_ok=True)
    history_path.write_text(json.dumps(history, indent=1, sort_keys=True) + "\n")

    cpu = sum(mutant.cpu for mutant in mutants) + sum(
        entry["result"].get("cpu", 0.0) for entry in baseline.runs.values())
    counts = {"killed": 0, "equivalent": 0, "waived": 0, "not killed": 0}
    for mutant in mutants:
        row = mutant.row
        status, reason = outcomes.get(row["id"]) or mutant.outcome or ("error", "no run")
        if status == "survived" and row["note"].startswith("waived:"):
            print(f"waived     {row['id']}  {row['note']}")
            counts["waived"] += 1
        elif status in ("killed", "equivalent"):
            counts[status] += 1
        else:
            print(f"NOT KILLED {row['id']}  {status}: {reason}")
            counts["not killed"] += 1
    print(f"mutants: {counts['killed']} killed, {counts['equivalent']} proved equivalent, "
          f"{counts['not killed']} not killed, {counts['waived']} waived, "
          f"{time.monotonic() - started:.0f} s, {cpu:.0f} cpu s")
    return 0 if counts["not killed"] == 0 else 1


def main():
    parser = argparse.ArgumentParser(description="Planted test bugs on copies of the sources.")
    commands = parser.add_subparsers(dest="command", required=True)
    draw_parser = commands.add_parser("draw", help="append rows for one unit")
    draw_parser.add_argument("unit")
    draw_parser.add_argument("count", type=int)
    draw_parser.add_argument("--test", help="test that must kill the rows")
    draw_parser.add_argument("--files", nargs="+", help="draw only from these sources of the unit")
    run_parser = commands.add_parser("run", help="run every row")
    run_parser.add_argument("-j", "--jobs", type=int, default=os.cpu_count() or 1)
    run_parser.add_argument("--id", action="append", help="run only this row (repeatable)")
    run_parser.add_argument("--tested", action="store_true", help="first seeds passed make test")
    run_parser.add_argument("--timeout", type=float, default=3600.0,
                            help="wall-clock seconds for each step of a test")
    options = parser.parse_args()
    if options.command == "run":
        return run(options)
    if options.count < 2:
        raise SystemExit("mutants: draw at least 2 rows, half control and half datapath")
    draw(options)
    return 0


if __name__ == "__main__":
    sys.exit(main())
