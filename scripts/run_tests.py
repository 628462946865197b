#!/usr/bin/env python3
# =============================================================================
# run_tests.py : runs the simulation tests of dv/tests/*.list
# =============================================================================
#
# Every line of a list names one test in eight fields separated by "|":
#
#   name | file lists | top | seeds | plusargs | pre-command | post-command | known
#
#   name          unique test name, letters, digits and underscores
#   file lists    .f lists and sources, relative to the repository root;
#                 a list is read with its paths relative to the list
#   top           testbench module, optionally followed by the module that
#                 --random-init starts from random state (the DUT), and the
#                 word random-init to start that test from random state always
#   seeds         seeds separated by spaces or commas, or a range such as 1-4
#   plusargs      plusargs of the run, or "-"
#   pre-command   shell command run before the simulation, or "-"
#   post-command  shell command run after the simulation, or "-"
#   known         "-", or the reason why the test is a known issue
#
# Lines starting with "#" and blank lines are skipped. The commands run by
# bash in the run folder build/test/<name>_<seed>/, with YF_ROOT, YF_TEST,
# YF_SEED and YF_RUN_DIR set. A run passes when every step exits with 0, the
# simulation log holds the line TEST PASSED, and no line of it reports an
# error, TEST FAILED or a failed assertion.
#
# The simulator is given by the environment, as command templates with the
# fields {files}, {top}, {seed}, {plusargs} and {dut}:
#
#   YF_SIM_BUILD        compile only, to tell a build error from a failure
#   YF_SIM_RUN          compile and run
#   YF_SIM_RANDOM_INIT  options added to YF_SIM_RUN by --random-init
#
# With --sim verilator (or SIM=verilator) each test is built once by
# Verilator and run per seed instead.

import argparse
import concurrent.futures
import json
import os
import re
import shlex
import shutil
import signal
import subprocess
import sys
import threading
import time
from pathlib import Path

FIELDS = 8
PASS_LINE = re.compile(r"^\s*TEST PASSED\s*$")
FAIL_PATTERNS = [
    re.compile(r"TEST FAILED"),
    re.compile(r"\bError\b"),
    re.compile(r"\berror:", re.IGNORECASE),
    re.compile(r"^\s*%?ERROR\b"),
    re.compile(r"assertion\b.*\bfail", re.IGNORECASE),
    re.compile(r"\bfailed assertion", re.IGNORECASE),
]
VERILATOR_BUILD = [
    "verilator", "--binary", "--timing", "--assert", "-Wno-fatal", "-Wno-lint",
    "-Wno-style", "--top-module", "{top}", "-f", "{files}", "-Mdir", "{dir}",
    "-o", "simv",
]
VERILATOR_RANDOM_BUILD = ["--x-assign", "unique", "--x-initial", "unique"]
VERILATOR_RANDOM_RUN = ["+verilator+rand+reset+2"]


class ListError(Exception):
    pass


# =============================================================================
# Test lists
# =============================================================================
def parse_seeds(text, where):
    seeds = []
    for word in re.split(r"[,\s]+", text.strip()):
        if not word:
            continue
        range_match = re.fullmatch(r"(\d+)-(\d+)", word)
        if range_match:
            first, last = int(range_match.group(1)), int(range_match.group(2))
            if last < first:
                raise ListError(f"{where}: empty seed range {word}")
            seeds.extend(range(first, last + 1))
        elif word.isdigit():
            seeds.append(int(word))
        else:
            raise ListError(f"{where}: bad seed {word!r}")
    if not seeds:
        raise ListError(f"{where}: no seed")
    return seeds


def optional(text):
    text = text.strip()
    return "" if text == "-" else text


def read_lists(root):
    lists = sorted((root / "dv" / "tests").glob("*.list"))
    tests = []
    names = {}
    for list_path in lists:
        for number, raw in enumerate(list_path.read_text().splitlines(), 1):
            line = raw.strip()
            if not line or line.startswith("#"):
                continue
            where = f"{list_path.relative_to(root)}:{number}"
            fields = [field.strip() for field in line.split("|")]
            if len(fields) != FIELDS:
                raise ListError(f"{where}: {len(fields)} fields, expected {FIELDS}")
            name, files, top, seeds, plusargs, pre, post, known = fields
            if not re.fullmatch(r"\w+", name):
                raise ListError(f"{where}: bad test name {name!r}")
            if name in names:
                raise ListError(f"{where}: test {name} also defined at {names[name]}")
            names[name] = where
            top_words = top.split()
            random_init = "random-init" in top_words
            top_words = [word for word in top_words if word != "random-init"]
            if len(top_words) not in (1, 2):
                raise ListError(f"{where}: top must be one or two module names")
            if random_init and len(top_words) != 2:
                raise ListError(f"{where}: random-init needs the DUT module after the top")
            if not files.split():
                raise ListError(f"{where}: no file list")
            tests.append({
                "name": name,
                "where": where,
                "files": files.split(),
                "top": top_words[0],
                "dut": top_words[1] if len(top_words) == 2 else "",
                "random_init": random_init,
                "seeds": parse_seeds(seeds, where),
                "plusargs": shlex.split(optional(plusargs)),
                "pre": optional(pre),
                "post": optional(post),
                "known": optional(known),
            })
    return lists, tests


# =============================================================================
# File lists
# =============================================================================
def expand_list(path, root, words, seen):
    path = path.resolve()
    if path in seen:
        raise ListError(f"{path}: read twice")
    seen.add(path)
    if not path.is_file():
        raise ListError(f"missing file list {path}")
    tokens = []
    for raw in path.read_text().splitlines():
        line = re.sub(r"(//|#).*$", "", raw).strip()
        tokens.extend(shlex.split(line))
    base = path.parent
    index = 0
    while index < len(tokens):
        token = tokens[index]
        if token in ("-F", "-f"):
            if index + 1 >= len(tokens):
                raise ListError(f"{path}: {token} without a file")
            target = tokens[index + 1]
            origin = base if token == "-F" else root
            expand_list(origin / target, root, words, seen)
            index += 2
            continue
        if token.startswith("+incdir+"):
            for folder in token[len("+incdir+"):].split("+"):
                if folder:
                    words.append("+incdir+" + str((base / folder).resolve()))
        elif token.startswith("-I"):
            folder = token[2:]
            if not folder:
                index += 1
                folder = tokens[index]
            words.append("+incdir+" + str((base / folder).resolve()))
        elif token.startswith("+define+") or token.startswith("-D"):
            words.append(token if token.startswith("+") else "+define+" + token[2:])
        elif token.startswith("-") or token.startswith("+"):
            raise ListError(f"{path}: option {token} is not understood")
        else:
            source = (base / token).resolve()
            if not source.is_file():
                raise ListError(f"{path}: missing source {token}")
            words.append(str(source))
        index += 1


def expand_sources(test, root):
    words = []
    seen = set()
    for item in test["files"]:
        path = root / item
        if item.endswith(".f"):
            expand_list(path, root, words, seen)
        elif path.is_file():
            words.append(str(path.resolve()))
        else:
            raise ListError(f"{test['where']}: missing file {item}")
    return words


# =============================================================================
# Steps
# =============================================================================
def run_step(command, run_dir, log_name, env, timeout, shell=False):
    log_path = run_dir / log_name
    with open(log_path, "w") as log:
        log.write(f"# {command if shell else shlex.join(command)}\n")
        log.flush()
        try:
            process = subprocess.Popen(
                ["bash", "-c", command] if shell else command,
                cwd=run_dir, env=env, stdout=log, stderr=subprocess.STDOUT,
                stdin=subprocess.DEVNULL, start_new_session=True)
        except OSError as error:
            log.write(f"cannot start: {error}\n")
            return "start", log_path
        try:
            code = process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            log.write(f"\nstopped after {timeout} s of wall-clock time\n")
            return "timeout", log_path
    return ("ok" if code == 0 else f"exit {code}"), log_path


def judge_log(log_path):
    passed = False
    # the first line holds the command
    for line in log_path.read_text(errors="replace").splitlines()[1:]:
        if any(pattern.search(line) for pattern in FAIL_PATTERNS):
            return f"log reports: {line.strip()[:120]}"
        if PASS_LINE.match(line):
            passed = True
    return "" if passed else "log has no TEST PASSED line"


def fill(template, fields):
    words = []
    for word in template:
        if word == "{plusargs}":
            words.extend(fields["plusargs"])
        else:
            words.append(word.format(**fields))
    return words


class Runner:
    def __init__(self, options, root):
        self.options = options
        self.root = root
        self.build_root = (options.build_dir or root / "build" / "test").resolve()
        self.verilator_builds = {}
        self.lock = threading.Lock()
        self.templates = self.sim_templates()

    def sim_templates(self):
        if self.options.sim == "verilator":
            return None
        missing = [name for name in ("YF_SIM_BUILD", "YF_SIM_RUN") if not os.environ.get(name)]
        if self.options.random_init and not os.environ.get("YF_SIM_RANDOM_INIT"):
            missing.append("YF_SIM_RANDOM_INIT")
        if missing:
            raise ListError("simulator not configured, " + ", ".join(missing)
                            + " unset (run through make, which includes tools/flow.mk)")
        return {
            "build": shlex.split(os.environ["YF_SIM_BUILD"]),
            "run": shlex.split(os.environ["YF_SIM_RUN"]),
            "random": shlex.split(os.environ.get("YF_SIM_RANDOM_INIT", "")),
        }

    def tool_missing(self):
        tool = "verilator" if self.templates is None else self.templates["run"][0]
        return None if shutil.which(tool) else tool

    def verilator_build(self, test, files_path, env):
        with self.lock:
            entry = self.verilator_builds.get(test["name"])
            if entry is None:
                entry = {"event": threading.Event(), "result": None}
                self.verilator_builds[test["name"]] = entry
                owner = True
            else:
                owner = False
        if not owner:
            entry["event"].wait()
            return entry["result"]
        build_dir = self.build_root / f"{test['name']}_verilator"
        shutil.rmtree(build_dir, ignore_errors=True)
        build_dir.mkdir(parents=True)
        fields = {"files": str(files_path), "top": test["top"], "dir": str(build_dir / "obj")}
        command = fill(VERILATOR_BUILD, fields)
        if self.options.random_init or test["random_init"]:
            command += VERILATOR_RANDOM_BUILD
        command += shlex.split(os.environ.get("YF_VERILATOR_FLAGS", ""))
        status, log_path = run_step(command, build_dir, "build.log", env, self.options.timeout)
        entry["result"] = (status, log_path, build_dir / "obj" / "simv")
        entry["event"].set()
        return entry["result"]

    def run(self, test, seed):
        name = f"{test['name']}_{seed}"
        run_dir = self.build_root / name
        result = {"test": test["name"], "seed": seed, "run": name,
                  "known": test["known"], "dir": str(run_dir)}
        started = time.monotonic()

        def finish(outcome, phase="", reason="", log=None):
            result.update(outcome=outcome, phase=phase, reason=reason,
                          log=str(log) if log else "", seconds=time.monotonic() - started)
            return result

        shutil.rmtree(run_dir, ignore_errors=True)
        run_dir.mkdir(parents=True)
        env = dict(os.environ, YF_ROOT=str(self.root), YF_TEST=test["name"],
                   YF_SEED=str(seed), YF_RUN_DIR=str(run_dir))
        try:
            sources = expand_sources(test, self.root)
        except ListError as error:
            return finish("fail", "files", str(error))
        files_path = run_dir / "files.f"
        files_path.write_text("".join(word + "\n" for word in sources))

        random_init = self.options.random_init or test["random_init"]
        if random_init and not test["dut"]:
            return finish("fail", "list", "--random-init needs the DUT module after the top")
        fields = {"files": str(files_path), "top": test["top"], "seed": str(seed),
                  "plusargs": test["plusargs"], "dut": test["dut"]}

        # pre-command
        if test["pre"]:
            status, log = run_step(test["pre"], run_dir, "pre.log", env,
                                   self.options.timeout, shell=True)
            if status != "ok":
                return finish("timeout" if status == "timeout" else "fail", "pre", status, log)

        # build and simulation
        if self.templates is None:
            status, log, binary = self.verilator_build(test, files_path, env)
            if status != "ok":
                return finish("timeout" if status == "timeout" else "build", "build", status, log)
            command = [str(binary), f"+verilator+seed+{seed}"] + test["plusargs"]
            if random_init:
                command += VERILATOR_RANDOM_RUN
        else:
            status, log = run_step(fill(self.templates["build"], fields), run_dir,
                                   "build.log", env, self.options.timeout)
            if status != "ok":
                return finish("timeout" if status == "timeout" else "build", "build", status, log)
            command = fill(self.templates["run"], fields)
            if random_init:
                command += fill(self.templates["random"], fields)
        status, log = run_step(command, run_dir, "sim.log", env, self.options.timeout)
        if status == "timeout":
            return finish("timeout", "sim", status, log)
        verdict = judge_log(log)
        if status != "ok":
            return finish("fail", "sim", status + (f", {verdict}" if verdict else ""), log)
        if verdict:
            return finish("fail", "sim", verdict, log)

        # post-command
        if test["post"]:
            status, log = run_step(test["post"], run_dir, "post.log", env,
                                   self.options.timeout, shell=True)
            if status != "ok":
                return finish("timeout" if status == "timeout" else "fail", "post", status, log)
        return finish("pass", log=run_dir / "sim.log")


# =============================================================================
# Report
# =============================================================================
def report_line(result, root):
    seconds = f"{result['seconds']:6.1f} s"
    log = result["log"]
    if log:
        try:
            log = str(Path(log).relative_to(root))
        except ValueError:
            pass
    if result["outcome"] == "pass":
        tag = "KNOWN-PASS" if result["known"] else "PASS"
        note = f"  known issue passes now: {result['known']}" if result["known"] else ""
        return f"{tag:<11}{result['run']:<40}{seconds}{note}"
    tag = "KNOWN-FAIL" if result["known"] else {"build": "NO-BUILD", "timeout": "TIMEOUT"}.get(
        result["outcome"], "FAIL")
    note = f"  known issue: {result['known']}" if result["known"] else ""
    return (f"{tag:<11}{result['run']:<40}{seconds}  {result['phase']}: {result['reason']}"
            f"  ({log}){note}")


def main():
    parser = argparse.ArgumentParser(description="Run the tests of dv/tests/*.list.")
    parser.add_argument("--only", action="append", default=[],
                        help="run tests whose name contains this text (repeatable)")
    parser.add_argument("--exact", action="store_true", help="--only names whole tests")
    parser.add_argument("--random-init", action="store_true",
                        help="start the DUT from a random two-state value")
    parser.add_argument("--sim", default=os.environ.get("SIM") or "default",
                        choices=["default", "verilator"], help="simulator (default from SIM)")
    parser.add_argument("-j", "--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--timeout", type=float, default=3600.0,
                        help="wall-clock seconds for each step")
    parser.add_argument("--root", type=Path, default=Path(__file__).resolve().parent.parent,
                        help="repository tree to test")
    parser.add_argument("--build-dir", type=Path,
                        help="folder of the run folders (default build/test under the root)")
    parser.add_argument("--results", type=Path, help="write the results as JSON")
    parser.add_argument("--list", action="store_true", help="list the tests and stop")
    options = parser.parse_args()
    root = options.root.resolve()

    try:
        lists, tests = read_lists(root)
        if not lists:
            raise ListError(f"no test list in {root / 'dv' / 'tests'}")
        if options.only:
            tests = [test for test in tests if any(
                (word == test["name"]) if options.exact else (word in test["name"])
                for word in options.only)]
        if options.list:
            for test in tests:
                print(f"{test['name']:<32}{test['where']}")
            return 0
        runner = Runner(options, root)
        missing = runner.tool_missing()
        if missing:
            raise ListError(f"simulator {missing} not found")
    except ListError as error:
        print(f"run_tests: {error}")
        print("0 passed, 1 failed")
        return 1

    jobs = [(test, seed) for test in tests for seed in test["seeds"]]
    if not jobs:
        print("run_tests: no test selected")
        print("0 passed, 0 failed")
        return 1

    results = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, options.jobs)) as pool:
        futures = [pool.submit(runner.run, test, seed) for test, seed in jobs]
        for future in concurrent.futures.as_completed(futures):
            result = future.result()
            results.append(result)
            print(report_line(result, root), flush=True)

    results.sort(key=lambda result: result["run"])
    if options.results:
        options.results.parent.mkdir(parents=True, exist_ok=True)
        options.results.write_text(json.dumps(results, indent=1) + "\n")

    passed = sum(result["outcome"] == "pass" for result in results)
    failed = sum(result["outcome"] != "pass" and not result["known"] for result in results)
    known = sum(result["outcome"] != "pass" and bool(result["known"]) for result in results)
    if known:
        print(f"known issues: {known} failing run(s) listed above, not counted as failures")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
