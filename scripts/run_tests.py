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
# The compile-only pass runs only after a run that failed without a TEST
# PASSED line. When it fails too, the run is reported as a build error.
#
# With --sim verilator (or SIM=verilator) each test is built once by
# Verilator and run per seed instead.
#
# Runs start longest first, by the wall time and peak memory of each test
# that build/test/durations.json keeps from earlier runs. Tests without a
# record start ahead of them, largest sources first. A run starts only
# while the memory held by the running ones stays within --memory-gb and
# the machine still has that much available on top of --memory-headroom-gb.

import argparse
import json
import os
import queue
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
class Stopped(Exception):
    pass


class Processes:
    """Running steps, so that a stop can end them and their memory can be read."""

    def __init__(self):
        self.lock = threading.Lock()
        self.groups = {}
        self.stopping = False

    def add(self, key, pid):
        with self.lock:
            self.groups[key] = pid
            if self.stopping:
                try:
                    os.killpg(pid, signal.SIGKILL)
                except ProcessLookupError:
                    pass

    def remove(self, key):
        with self.lock:
            self.groups.pop(key, None)

    def pid(self, key):
        with self.lock:
            return self.groups.get(key)

    def stop(self):
        with self.lock:
            self.stopping = True
            for pid in self.groups.values():
                try:
                    os.killpg(pid, signal.SIGKILL)
                except ProcessLookupError:
                    pass


def tree_memory_mb(pid):
    """Proportional set size of a process and its descendants."""
    # The simulator forks, and the resident sizes of parent and child count
    # their shared pages twice, so the proportional size is summed instead.
    total = 0
    pending = [pid]
    while pending:
        current = pending.pop()
        try:
            try:
                text = Path(f"/proc/{current}/smaps_rollup").read_text()
                total += int(re.search(r"^Pss:\s+(\d+)", text, re.M).group(1))
            except OSError:
                text = Path(f"/proc/{current}/status").read_text()
                total += int(re.search(r"^VmRSS:\s+(\d+)", text, re.M).group(1))
            children = Path(f"/proc/{current}/task/{current}/children").read_text().split()
        except (OSError, AttributeError):
            continue
        pending.extend(int(child) for child in children)
    return total // 1024


def available_mb():
    try:
        text = Path("/proc/meminfo").read_text()
        return int(re.search(r"^MemAvailable:\s+(\d+)", text, re.M).group(1)) // 1024
    except (OSError, AttributeError):
        return None


def run_step(command, run_dir, log_name, env, timeout, shell=False, processes=None, key=None):
    """Runs one step and returns its status, log and peak resident memory in MB."""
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
            return "start", log_path, 0
        if processes is not None:
            processes.add(key, process.pid)

        # reap with wait4 to read the peak memory of the step
        expired = threading.Event()

        def expire():
            expired.set()
            try:
                os.killpg(process.pid, signal.SIGKILL)
            except ProcessLookupError:
                pass

        timer = threading.Timer(timeout, expire)
        timer.daemon = True
        timer.start()
        try:
            _, wait_status, usage = os.wait4(process.pid, 0)
        finally:
            timer.cancel()
            if processes is not None:
                processes.remove(key)
        code = os.waitstatus_to_exitcode(wait_status)
        process.returncode = code
        peak_mb = usage.ru_maxrss // 1024
        if expired.is_set():
            log.write(f"\nstopped after {timeout} s of wall-clock time\n")
            return "timeout", log_path, peak_mb
        if code != 0 and processes is not None and processes.stopping:
            log.write("\nstopped after a failure of another run\n")
            raise Stopped()
    return ("ok" if code == 0 else f"exit {code}"), log_path, peak_mb


def judge_log(log_path):
    """Returns the reason of a failure, or "", and whether a pass line was seen."""
    passed = False
    reason = ""
    # the first line holds the command
    for line in log_path.read_text(errors="replace").splitlines()[1:]:
        if not reason and any(pattern.search(line) for pattern in FAIL_PATTERNS):
            reason = f"log reports: {line.strip()[:120]}"
        if PASS_LINE.match(line):
            passed = True
    if not reason and not passed:
        reason = "log has no TEST PASSED line"
    return reason, passed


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
        self.processes = Processes()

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
        try:
            status, log_path, _ = run_step(command, build_dir, "build.log", env,
                                           self.options.timeout, processes=self.processes,
                                           key=f"{test['name']}_verilator")
        except Stopped:
            status, log_path = "stopped", build_dir / "build.log"
        entry["result"] = (status, log_path, build_dir / "obj" / "simv")
        entry["event"].set()
        return entry["result"]

    def run(self, test, seed):
        name = f"{test['name']}_{seed}"
        run_dir = self.build_root / name
        result = {"test": test["name"], "seed": seed, "run": name,
                  "known": test["known"], "dir": str(run_dir), "peak_mb": 0}
        started = time.monotonic()

        def finish(outcome, phase="", reason="", log=None):
            result.update(outcome=outcome, phase=phase, reason=reason,
                          log=str(log) if log else "", seconds=time.monotonic() - started)
            return result

        def step(phase, command, log_name, shell=False):
            if self.processes.stopping:
                raise Stopped(phase)
            try:
                status, log, peak_mb = run_step(command, run_dir, log_name, env,
                                                self.options.timeout, shell=shell,
                                                processes=self.processes, key=name)
            except Stopped:
                raise Stopped(phase)
            result["peak_mb"] = max(result["peak_mb"], peak_mb)
            return status, log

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

        try:
            # pre-command
            if test["pre"]:
                status, log = step("pre", test["pre"], "pre.log", shell=True)
                if status != "ok":
                    return finish("timeout" if status == "timeout" else "fail", "pre", status, log)

            # build and simulation
            if self.templates is None:
                if self.processes.stopping:
                    raise Stopped("build")
                status, log, binary = self.verilator_build(test, files_path, env)
                if status == "stopped":
                    raise Stopped("build")
                if status != "ok":
                    return finish("timeout" if status == "timeout" else "build", "build",
                                  status, log)
                command = [str(binary), f"+verilator+seed+{seed}"] + test["plusargs"]
                if random_init:
                    command += VERILATOR_RANDOM_RUN
            else:
                command = fill(self.templates["run"], fields)
                if random_init:
                    command += fill(self.templates["random"], fields)
            status, log = step("sim", command, "sim.log")
            if status == "timeout":
                return finish("timeout", "sim", status, log)
            verdict, passed = judge_log(log)

            # compile-only pass, to tell a build error from a failure
            if (status != "ok" or verdict) and not passed and self.templates is not None:
                build_status, build_log = step("build", fill(self.templates["build"], fields),
                                               "build.log")
                if build_status != "ok":
                    return finish("timeout" if build_status == "timeout" else "build", "build",
                                  build_status, build_log)
            if status != "ok":
                return finish("fail", "sim", status + (f", {verdict}" if verdict else ""), log)
            if verdict:
                return finish("fail", "sim", verdict, log)

            # post-command
            if test["post"]:
                status, log = step("post", test["post"], "post.log", shell=True)
                if status != "ok":
                    return finish("timeout" if status == "timeout" else "fail", "post",
                                  status, log)
        except Stopped as stop:
            return finish("stopped", str(stop), "stopped after a failure of another run")
        return finish("pass", log=run_dir / "sim.log")


# =============================================================================
# Scheduling
# =============================================================================
HISTORY = "durations.json"
MEMORY_MARGIN = 1.15
MEMORY_UNKNOWN_MB = 2500
SIBLING_GROWTH = 1.5


def read_history(build_root):
    try:
        history = json.loads((build_root / HISTORY).read_text())
    except (OSError, ValueError):
        return {}
    return history if isinstance(history, dict) else {}


def write_history(build_root, results):
    latest = {}
    for result in results:
        if result["outcome"] == "stopped":
            continue
        entry = latest.setdefault(result["test"], {"seconds": 0.0, "peak_mb": 0})
        entry["seconds"] = round(max(entry["seconds"], result["seconds"]), 1)
        entry["peak_mb"] = max(entry["peak_mb"], result["peak_mb"])
    history = read_history(build_root)
    history.update(latest)
    build_root.mkdir(parents=True, exist_ok=True)
    temporary = build_root / f".{HISTORY}.{os.getpid()}"
    temporary.write_text(json.dumps(history, indent=1, sort_keys=True) + "\n")
    os.replace(temporary, build_root / HISTORY)


def source_bytes(test, root):
    try:
        return sum(Path(word).stat().st_size for word in expand_sources(test, root)
                   if not word.startswith("+"))
    except (ListError, OSError):
        return 0


class Scheduler:
    """Starts runs longest first while their memory fits."""

    def __init__(self, runner, jobs, options, root):
        self.runner = runner
        self.slots = max(1, options.jobs)
        self.budget_mb = options.memory_gb * 1024
        self.headroom_mb = options.memory_headroom_gb * 1024
        history = read_history(runner.build_root)
        self.known_mb = {name: entry.get("peak_mb", 0) for name, entry in history.items()}
        sizes = {}
        for test, _ in jobs:
            if test["name"] not in sizes:
                sizes[test["name"]] = source_bytes(test, root)

        # tests without a record first, by source size, then the others by wall time
        def rank(job):
            entry = history.get(job[0]["name"])
            if entry:
                return (1, -entry.get("seconds", 0))
            return (0, -sizes[job[0]["name"]])

        self.pending = sorted(jobs, key=rank)
        self.running = {}
        self.sampled_mb = {}

    def estimate_mb(self, test):
        name = test["name"]
        if self.known_mb.get(name):
            return self.known_mb[name] * MEMORY_MARGIN
        siblings = [self.current_mb(key) for key, (other, _) in self.running.items()
                    if other["name"] == name]
        return max([MEMORY_UNKNOWN_MB] + [mb * SIBLING_GROWTH for mb in siblings])

    def current_mb(self, key):
        pid = self.runner.processes.pid(key)
        return tree_memory_mb(pid) if pid else 0

    def memory_state(self):
        held = 0
        growth = 0
        for key, (_, reserved) in self.running.items():
            current = self.current_mb(key)
            held += max(reserved, current)
            growth += max(0, reserved - current)
        available = available_mb()
        free = None if available is None else available - growth - self.headroom_mb
        return held, free

    def run(self, report):
        results = []
        done = queue.Queue()
        threads = []

        def work(test, seed, key):
            try:
                result = self.runner.run(test, seed)
            except Exception as error:
                result = {"test": test["name"], "seed": seed, "run": key, "known": test["known"],
                          "dir": "", "peak_mb": 0, "outcome": "fail", "phase": "runner",
                          "reason": repr(error), "log": "", "seconds": 0.0}
            done.put((key, result))

        while self.pending or self.running:
            stopping = self.runner.processes.stopping
            held, free = self.memory_state()
            blocked = None
            for job in list(self.pending):
                if stopping or len(self.running) >= self.slots:
                    break
                test, seed = job

                # a later run may pass a larger one only when it needs less memory
                need = self.estimate_mb(test)
                if blocked is not None and need >= blocked:
                    continue
                if self.running and (held + need > self.budget_mb
                                     or (free is not None and free < need)):
                    blocked = need if blocked is None else min(blocked, need)
                    continue
                held += need
                if free is not None:
                    free -= need
                key = f"{test['name']}_{seed}"
                self.running[key] = (test, need)
                self.pending.remove(job)
                thread = threading.Thread(target=work, args=(test, seed, key), daemon=True)
                thread.start()
                threads.append(thread)
            if stopping and self.pending:
                for test, seed in self.pending:
                    result = {"test": test["name"], "seed": seed, "run": f"{test['name']}_{seed}",
                              "known": test["known"], "dir": "", "peak_mb": 0,
                              "outcome": "stopped", "phase": "",
                              "reason": "not started after a failure of another run",
                              "log": "", "seconds": 0.0}
                    results.append(result)
                    report(result)
                self.pending = []
            if not self.running:
                continue
            for key in self.running:
                self.sampled_mb[key] = max(self.sampled_mb.get(key, 0), self.current_mb(key))
            try:
                key, result = done.get(timeout=1.0)
            except queue.Empty:
                continue
            test, _ = self.running.pop(key)
            result["peak_mb"] = max(result["peak_mb"], self.sampled_mb.pop(key, 0))
            if result["peak_mb"]:
                self.known_mb.setdefault(test["name"], 0)
                self.known_mb[test["name"]] = max(self.known_mb[test["name"]],
                                                  result["peak_mb"])
            results.append(result)
            report(result)
            if (self.runner.options.stop_on_failure and result["outcome"] not in ("pass", "stopped")
                    and not result["known"]):
                self.runner.processes.stop()
        for thread in threads:
            thread.join()
        return results


# =============================================================================
# Report
# =============================================================================
def report_line(result, root):
    seconds = f"{result['seconds']:6.1f} s {result['peak_mb'] / 1024:5.1f} GB"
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
    tag = "KNOWN-FAIL" if result["known"] else {
        "build": "NO-BUILD", "timeout": "TIMEOUT", "stopped": "STOPPED"}.get(
        result["outcome"], "FAIL")
    note = f"  known issue: {result['known']}" if result["known"] else ""
    phase = f"{result['phase']}: " if result["phase"] else ""
    log = f"  ({log})" if log else ""
    return f"{tag:<11}{result['run']:<40}{seconds}  {phase}{result['reason']}{log}{note}"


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
    parser.add_argument("--memory-gb", type=float, default=20.0,
                        help="memory that the running simulations may hold together")
    parser.add_argument("--memory-headroom-gb", type=float, default=0.0,
                        help="memory left free for other jobs of the machine to grow into")
    parser.add_argument("--stop-on-failure", action="store_true",
                        help="start no run and end the running ones after the first failure")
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

    started = time.monotonic()
    scheduler = Scheduler(runner, jobs, options, root)
    results = scheduler.run(lambda result: print(report_line(result, root), flush=True))
    write_history(runner.build_root, results)

    results.sort(key=lambda result: result["run"])
    if options.results:
        options.results.parent.mkdir(parents=True, exist_ok=True)
        options.results.write_text(json.dumps(results, indent=1) + "\n")

    passed = sum(result["outcome"] == "pass" for result in results)
    stopped = sum(result["outcome"] == "stopped" for result in results)
    failed = sum(result["outcome"] not in ("pass", "stopped") and not result["known"]
                 for result in results)
    known = sum(result["outcome"] not in ("pass", "stopped") and bool(result["known"])
                for result in results)
    if known:
        print(f"known issues: {known} failing run(s) listed above, not counted as failures")
    if stopped:
        print(f"stopped: {stopped} run(s) not finished after the first failure")
    peak = max(result["peak_mb"] for result in results) / 1024
    print(f"wall time {time.monotonic() - started:.0f} s, largest run {peak:.1f} GB")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed or stopped else 0


if __name__ == "__main__":
    sys.exit(main())
