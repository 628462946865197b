#!/usr/bin/env python3
# =============================================================================
# run_tests.py : runs the simulation tests of dv/tests/*.list
# =============================================================================

import argparse
import collections
import csv
import hashlib
import json
import os
import queue
import re
import shlex
import shutil
import subprocess
import sys
import threading
import time
from pathlib import Path

FIELDS = ["name", "files", "top", "seeds", "plusargs", "pre", "post", "known"]
PASS_LINE = re.compile(r"^\s*TEST PASSED\s*$")
FAIL_PATTERNS = [
    re.compile(r"TEST FAILED"),
    re.compile(r"\bError\b"),
    re.compile(r"\berror:", re.IGNORECASE),
    re.compile(r"^\s*%?ERROR\b"),
    re.compile(r"assertion\b.*\bfail", re.IGNORECASE),
    re.compile(r"\bfailed assertion", re.IGNORECASE),
]
# The build runs make itself, because with --build and more than one job the
# generated make file of hierarchical blocks verilates each block twice at once.
VERILATOR_BUILD = ("verilator --cc --exe --main --timing --assert -Wno-fatal -Wno-lint -Wno-style "
                   "--top-module {top} -f files.f -Mdir obj -o simv {flags} && "
                   "if [ -f obj/V{top}_hier.mk ]; then make -j {jobs} -C obj -f V{top}_hier.mk {make} "
                   "hier_build; else make -j {jobs} -C obj -f V{top}.mk {make}; fi")
VERILATOR_RANDOM_BUILD = " --x-assign unique --x-initial unique"
VERILATOR_RANDOM_RUN = ["+verilator+rand+reset+2"]
HISTORY = "durations.json"
MEMORY_MARGIN = 1.15
MEMORY_UNKNOWN_MB = 2500
BUILD_UNKNOWN_MB = 3500
COVER_LINE = re.compile(r"^COVER (\w+) (\S+) (\d+)\s*$")


class ListError(Exception):
    pass


# =============================================================================
# Test lists
# =============================================================================
def parse_seeds(text, where):
    seeds = []
    for word in re.split(r"[,\s]+", text):
        span = re.fullmatch(r"(\d+)-(\d+)", word)
        if span and int(span[1]) <= int(span[2]):
            seeds += range(int(span[1]), int(span[2]) + 1)
        elif word.isdigit():
            seeds.append(int(word))
        elif word:
            raise ListError(f"{where}: bad seed {word!r}")
    if not seeds:
        raise ListError(f"{where}: no seed")
    return seeds


def read_lists(root):
    lists = sorted((root / "dv" / "tests").glob("*.list"))
    if not lists:
        raise ListError(f"no test list in {root / 'dv' / 'tests'}")
    tests = []
    names = {}
    for list_path in lists:
        for number, line in enumerate(list_path.read_text().splitlines(), 1):
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            where = f"{list_path.relative_to(root)}:{number}"
            fields = [field.strip() for field in line.split("|")]
            if len(fields) != len(FIELDS):
                raise ListError(f"{where}: {len(fields)} fields, expected {len(FIELDS)}")
            test = {field: ("" if value == "-" else value) for field, value in zip(FIELDS, fields)}
            name = test["name"]
            if not re.fullmatch(r"\w+", name):
                raise ListError(f"{where}: bad test name {name!r}")
            if name in names:
                raise ListError(f"{where}: test {name} also defined at {names[name]}")
            names[name] = where
            top = test["top"].split()
            random_init = "random-init" in top
            top = [word for word in top if word != "random-init"]
            if len(top) not in (1, 2) or (random_init and len(top) != 2):
                raise ListError(f"{where}: top must be the testbench, then the DUT that "
                                "random-init needs")
            if not test["files"]:
                raise ListError(f"{where}: no file list")
            test.update(where=where, files=test["files"].split(), top=top[0],
                        regress=list_path.name.endswith(".regress.list"),
                        dut=top[1] if len(top) == 2 else "", random_init=random_init,
                        seeds=parse_seeds(test["seeds"], where),
                        plusargs=shlex.split(test["plusargs"]))
            tests.append(test)
    return tests


# =============================================================================
# File lists
# =============================================================================
def expand_list(path, root, words, seen):
    path = path.resolve()
    if path in seen:
        raise ListError(f"{path}: read twice")
    if not path.is_file():
        raise ListError(f"missing file list {path}")
    seen.add(path)
    tokens = iter(shlex.split(re.sub(r"(//|#).*", "", path.read_text())))
    for token in tokens:
        if token in ("-F", "-f"):
            target = next(tokens, None)
            if target is None:
                raise ListError(f"{path}: {token} without a file")
            expand_list((path.parent if token == "-F" else root) / target, root, words, seen)
        elif token.startswith("+incdir+"):
            words += ["+incdir+" + str((path.parent / folder).resolve())
                      for folder in token[len("+incdir+"):].split("+") if folder]
        elif token.startswith("+define+"):
            words.append(token)
        elif token[0] in "+-":
            raise ListError(f"{path}: option {token} is not understood")
        elif (path.parent / token).is_file():
            words.append(str((path.parent / token).resolve()))
        else:
            raise ListError(f"{path}: missing source {token}")
    return words


def expand_sources(test, root):
    words = []
    seen = set()
    for item in test["files"]:
        if item.endswith(".f"):
            expand_list(root / item, root, words, seen)
        elif (root / item).is_file():
            words.append(str((root / item).resolve()))
        else:
            raise ListError(f"{test['where']}: missing file {item}")
    return words


# =============================================================================
# Steps
# =============================================================================
def tree_memory_mb(pid):
    """Proportional set size of a process and its descendants."""
    # The simulator forks, and the resident sizes of parent and child count
    # their shared pages twice, so the proportional size is summed instead.
    total = 0
    pending = [pid]
    while pending:
        current = pending.pop()
        try:
            text = Path(f"/proc/{current}/smaps_rollup").read_text()
            total += int(re.search(r"^Pss:\s+(\d+)", text, re.M).group(1))
            pending += map(int, Path(f"/proc/{current}/task/{current}/children").read_text().split())
        except (OSError, AttributeError):
            continue
    return total // 1024


def available_mb():
    text = Path("/proc/meminfo").read_text()
    return int(re.search(r"^MemAvailable:\s+(\d+)", text, re.M).group(1)) // 1024


def run_step(command, run_dir, log_name, env, timeout, pids, key):
    """Runs one step in bash and returns its status, log, peak memory in MB and CPU seconds."""
    log_path = run_dir / log_name
    with open(log_path, "w") as log:
        log.write(f"# {command}\n")
        log.flush()
        process = subprocess.Popen(["bash", "-c", command], cwd=run_dir, env=env, stdout=log,
                                   stderr=subprocess.STDOUT, stdin=subprocess.DEVNULL,
                                   start_new_session=True)
        pids[key] = process.pid
        expired = threading.Event()

        def expire():
            expired.set()
            try:
                os.killpg(process.pid, 9)
            except ProcessLookupError:
                pass

        # reap with wait4 to read the peak memory and CPU time of the step
        timer = threading.Timer(timeout, expire)
        timer.daemon = True
        timer.start()
        try:
            _, wait_status, usage = os.wait4(process.pid, 0)
        finally:
            timer.cancel()
            pids.pop(key, None)
        code = os.waitstatus_to_exitcode(wait_status)
        process.returncode = code
        if expired.is_set():
            log.write(f"\nstopped after {timeout} s of wall-clock time\n")
    status = "timeout" if expired.is_set() else "ok" if code == 0 else f"exit {code}"
    return status, log_path, usage.ru_maxrss // 1024, usage.ru_utime + usage.ru_stime


def build_stamp(command, sources, flags):
    """Digest of a Verilator build: its command and the text of every file it reads."""
    digest = hashlib.sha1(repr((command, sources)).encode())
    folders = [Path(word[len("+incdir+"):]) for word in sources if word.startswith("+incdir+")]
    files = [Path(word) for word in sources if not word.startswith("+")]
    files += [Path(word) for word in shlex.split(flags) if Path(word).is_file()]
    files += sorted(path for folder in folders for path in folder.glob("*") if path.is_file())
    for path in files:
        digest.update(str(path).encode())
        digest.update(path.read_bytes())
    return digest.hexdigest()


def judge_log(log_path):
    """Returns the reason of a failure, or "", and whether a pass line was seen."""
    passed = False
    reason = ""
    # the first line holds the command
    for line in log_path.read_text(errors="replace").splitlines()[1:]:
        if not reason and any(pattern.search(line) for pattern in FAIL_PATTERNS):
            reason = f"log reports: {line.strip()[:120]}"
        passed = passed or bool(PASS_LINE.match(line))
    if not reason and not passed:
        reason = "log has no TEST PASSED line"
    return reason, passed


class Runner:
    def __init__(self, options, root):
        self.options = options
        self.root = root
        self.build_root = (options.build_dir or root / "build" / "test").resolve()
        self.verilator = options.sim == "verilator"
        # testbenches whose tests run in Verilator, apart from the kept ones
        self.verilator_tops = set(getattr(options, "verilator_top", None) or [])
        self.kept = set(getattr(options, "keep_in_simulator", None) or [])
        self.coverage_dir = getattr(options, "coverage_dir", None)
        self.builds = {}
        self.lock = threading.Lock()
        self.pids = {}
        self.peaks = {}
        names = []
        if self.verilator or self.verilator_tops:
            names += ["YF_VERILATOR_FLAGS"]
        if not self.verilator:
            names += ["YF_SIM_BUILD", "YF_SIM_RUN", "YF_SIM_RANDOM_INIT"]
        missing = [name for name in names if name not in os.environ]
        if missing:
            raise ListError("simulator not configured, " + ", ".join(missing)
                            + " unset (run through make, which includes tools/flow.mk)")
        self.templates = {name: os.environ[name] for name in names}
        tools = (["verilator"] if "YF_VERILATOR_FLAGS" in names else []) + (
            [] if self.verilator else [shlex.split(os.environ["YF_SIM_RUN"])[0]])
        for tool in tools:
            if not shutil.which(tool):
                raise ListError(f"simulator {tool} not found")

    def uses_verilator(self, test):
        """Whether a test runs in Verilator. A random-init test never moves."""
        if self.verilator:
            return True
        return (test["top"] in self.verilator_tops and test["name"] not in self.kept
                and not test["random_init"])

    def build_key(self, test, sources):
        random_init = self.options.random_init or test["random_init"]
        flags = " ".join([self.templates["YF_VERILATOR_FLAGS"],
                          os.environ.get(f"YF_VERILATOR_FLAGS_{test['top']}", "")])
        flags = flags.format(root=self.root)
        key = hashlib.sha1(repr((sources, test["top"], random_init, flags)).encode()).hexdigest()[:12]
        return key, flags

    def build_state(self, test):
        """The key of the build of a Verilator test, and "new", "running" or "done"."""
        try:
            key, _ = self.build_key(test, expand_sources(test, self.root))
        except ListError:
            return None, "done"
        with self.lock:
            entry = self.builds.get(key)
        if entry is None:
            return key, "new"
        return key, "done" if entry["done"].is_set() else "running"

    def verilator_build(self, test, sources, env):
        """Builds each set of sources and top once, for all tests and seeds that share it."""
        random_init = self.options.random_init or test["random_init"]
        key, flags = self.build_key(test, sources)
        with self.lock:
            owner = key not in self.builds
            if owner:
                self.builds[key] = {"done": threading.Event()}
            entry = self.builds[key]
        if not owner:
            entry["done"].wait()
            return entry["result"]
        build_dir = self.build_root / f"verilator_{test['top']}_{key}"
        build_dir.mkdir(parents=True, exist_ok=True)
        (build_dir / "files.f").write_text("".join(word + "\n" for word in sources))
        command = VERILATOR_BUILD.format(
            top=test["top"], jobs=os.environ.get("YF_VERILATOR_JOBS", getattr(self.options, "jobs", 1)),
            make=os.environ.get("YF_VERILATOR_MAKE", ""),
            flags=flags + (VERILATOR_RANDOM_BUILD if random_init else ""))
        started = time.monotonic()
        entry["result"] = ("no build", build_dir / "build.log", None, 0, 0.0)
        stamp = build_stamp(command, sources, flags)
        binary = build_dir / "obj" / "simv"
        if binary.is_file() and (build_dir / "build.stamp").is_file() and \
                (build_dir / "build.stamp").read_text() == stamp:
            print(f"{'BUILD':<11}{build_dir.name:<40}kept, sources and options unchanged",
                  flush=True)
            entry["result"] = ("ok", build_dir / "build.log", binary, 0, 0.0)
            entry["done"].set()
            return entry["result"]
        (build_dir / "build.stamp").unlink(missing_ok=True)
        try:
            status, log, peak_mb, cpu = run_step(command, build_dir, "build.log", env,
                                                 self.options.timeout, self.pids, key)
            peak_mb = max(peak_mb, self.peaks.get(key, 0))
            print(f"{'BUILD':<11}{build_dir.name:<40}{time.monotonic() - started:6.1f} s "
                  f"{cpu:7.1f} cpu s {peak_mb / 1024:5.1f} GB  {status}", flush=True)
            entry["result"] = (status, log, binary, peak_mb, cpu)
            if status == "ok":
                (build_dir / "build.stamp").write_text(stamp)
        finally:
            entry["done"].set()
        return entry["result"]

    def run(self, test, seed):
        name = f"{test['name']}_{seed}"
        run_dir = self.build_root / name
        result = {"test": test["name"], "seed": seed, "run": name, "known": test["known"],
                  "dir": str(run_dir), "peak_mb": 0, "cpu": 0.0}
        started = time.monotonic()

        def finish(outcome, phase="", reason="", log=None):
            result.update(outcome=outcome, phase=phase, reason=reason, log=str(log or ""),
                          seconds=time.monotonic() - started)
            return result

        def step(command, log_name):
            status, log, peak_mb, cpu = run_step(command, run_dir, log_name, env,
                                                 self.options.timeout, self.pids, name)
            result["peak_mb"] = max(result["peak_mb"], peak_mb)
            result["cpu"] += cpu
            return status, log

        shutil.rmtree(run_dir, ignore_errors=True)
        run_dir.mkdir(parents=True)
        env = dict(os.environ, YF_ROOT=str(self.root), YF_TEST=test["name"],
                   YF_SEED=str(seed), YF_RUN_DIR=str(run_dir))
        try:
            sources = expand_sources(test, self.root)
        except ListError as error:
            return finish("fail", "files", str(error))
        (run_dir / "files.f").write_text("".join(word + "\n" for word in sources))
        random_init = self.options.random_init or test["random_init"]
        if random_init and not test["dut"]:
            return finish("fail", "list", "--random-init needs the DUT module after the top")
        # the bus-functional models seed their own generators from +SEED
        plusargs = test["plusargs"] + [f"+SEED={seed}"]
        fields = {"files": "files.f", "top": test["top"], "seed": seed, "dut": test["dut"],
                  "plusargs": shlex.join(plusargs)}

        # pre-command
        if test["pre"]:
            status, log = step(test["pre"], "pre.log")
            if status != "ok":
                return finish("timeout" if status == "timeout" else "fail", "pre", status, log)

        # build and simulation
        verilator = self.uses_verilator(test)
        result["sim"] = "verilator" if verilator else "default"
        coverage = None
        if verilator:
            status, log, binary, peak_mb, cpu = self.verilator_build(test, sources, env)
            result["peak_mb"] = max(result["peak_mb"], peak_mb)
            if status != "ok":
                return finish("timeout" if status == "timeout" else "build", "build", status, log)
            if self.coverage_dir:
                coverage = self.coverage_dir / f"{name}.dat"
                coverage.unlink(missing_ok=True)
                plusargs = plusargs + [f"+verilator+coverage+file+{coverage}"]
            command = shlex.join([str(binary), f"+verilator+seed+{seed}"] + plusargs
                                 + (VERILATOR_RANDOM_RUN if random_init else []))
        else:
            command = self.templates["YF_SIM_RUN"].format(**fields)
            if random_init:
                command += " " + self.templates["YF_SIM_RANDOM_INIT"].format(**fields)
        status, log = step(command, "sim.log")
        if status == "timeout":
            return finish("timeout", "sim", status, log)
        verdict, passed = judge_log(log)

        # compile-only pass, to tell a build error from a failure
        if (status != "ok" or verdict) and not passed and not verilator:
            build_status, build_log = step(self.templates["YF_SIM_BUILD"].format(**fields),
                                           "build.log")
            if build_status != "ok":
                return finish("timeout" if build_status == "timeout" else "build", "build",
                              build_status, build_log)
        if status != "ok" or verdict:
            return finish("fail", "sim", ", ".join(filter(None, [
                "" if status == "ok" else status, verdict])), log)
        if coverage and not coverage.is_file():
            return finish("fail", "sim", f"no coverage data {coverage.name}", log)

        # post-command
        if test["post"]:
            status, log = step(test["post"], "post.log")
            if status != "ok":
                return finish("timeout" if status == "timeout" else "fail", "post", status, log)
        return finish("pass", log=run_dir / "sim.log")


# =============================================================================
# Scheduling
# =============================================================================
def read_history(build_root):
    try:
        history = json.loads((build_root / HISTORY).read_text())
    except (OSError, ValueError):
        return {}
    return history if isinstance(history, dict) else {}


def write_history(build_root, results):
    history = read_history(build_root)
    latest = {}
    for result in results:
        entry = latest.setdefault(result["test"], {"seconds": 0.0, "cpu": 0.0, "peak_mb": 0})
        for field in entry:
            entry[field] = max(entry[field], round(result[field], 1))
    history.update(latest)
    build_root.mkdir(parents=True, exist_ok=True)
    temporary = build_root / f".{HISTORY}.{os.getpid()}"
    temporary.write_text(json.dumps(history, indent=1, sort_keys=True) + "\n")
    os.replace(temporary, build_root / HISTORY)


def run_all(runner, jobs, options, report):
    """Starts runs longest first while their memory fits, and returns their results."""
    history = read_history(runner.build_root)
    known_mb = {name: entry.get("peak_mb", 0) for name, entry in history.items()}
    sizes = {}
    for test, _ in jobs:
        try:
            sizes[test["name"]] = sum(Path(word).stat().st_size
                                      for word in expand_sources(test, runner.root)
                                      if not word.startswith("+"))
        except (ListError, OSError):
            sizes[test["name"]] = 0

    # tests without a record first, largest sources first, then the others by wall time
    def rank(job):
        entry = history.get(job[0]["name"])
        return (1, -entry.get("seconds", 0)) if entry else (0, -sizes[job[0]["name"]])

    pending = sorted(jobs, key=rank)
    running = {}
    results = []
    done = queue.Queue()

    def work(test, seed, key):
        try:
            result = runner.run(test, seed)
        except Exception as error:
            result = {"test": test["name"], "seed": seed, "run": key, "known": test["known"],
                      "dir": "", "peak_mb": 0, "cpu": 0.0, "outcome": "fail", "phase": "runner",
                      "reason": repr(error), "log": "", "seconds": 0.0}
        done.put((key, result))

    # A Verilator build runs as a job of its own, and its tests start only
    # once it is done, so that no waiting test holds a job.
    def build(test, key):
        try:
            runner.verilator_build(test, expand_sources(test, runner.root), dict(os.environ))
        except Exception as error:
            print(f"run_tests: build {key} stopped: {error!r}", flush=True)
        done.put((key, None))

    def build_first(job):
        return 0 if runner.uses_verilator(job[0]) and runner.build_state(job[0])[1] == "new" else 1

    while pending or running:
        # memory held by the running runs, and what they may still grow into
        for key, pid in list(runner.pids.items()):
            runner.peaks[key] = max(runner.peaks.get(key, 0), tree_memory_mb(pid))
        held = 0
        growth = 0
        for key, (_, reserved) in running.items():
            current = tree_memory_mb(runner.pids[key]) if key in runner.pids else 0
            held += max(reserved, current)
            growth += max(0, reserved - current)
        free = available_mb() - growth - options.memory_headroom_gb * 1024
        blocked = None
        for job in sorted(pending, key=build_first):
            if len(running) >= options.jobs:
                break
            test, seed = job
            build_key, state = runner.build_state(test) if runner.uses_verilator(test) else (
                None, "done")
            if state == "running" or build_key in running:
                continue
            if state == "new":
                need = known_mb.get(f"build {test['top']}", 0) * MEMORY_MARGIN or BUILD_UNKNOWN_MB
                if running and (held + need > options.memory_gb * 1024 or free < need):
                    blocked = need if blocked is None else min(blocked, need)
                    continue
                held += need
                free -= need
                running[build_key] = (test, need)
                threading.Thread(target=build, args=(test, build_key), daemon=True).start()
                continue
            need = known_mb.get(test["name"], 0) * MEMORY_MARGIN or MEMORY_UNKNOWN_MB

            # a later run may pass a larger one only when it needs less memory
            if blocked is not None and need >= blocked:
                continue
            if running and (held + need > options.memory_gb * 1024 or free < need):
                blocked = need if blocked is None else min(blocked, need)
                continue
            held += need
            free -= need
            key = f"{test['name']}_{seed}"
            running[key] = (test, need)
            pending.remove(job)
            threading.Thread(target=work, args=(test, seed, key), daemon=True).start()
        try:
            key, result = done.get(timeout=1.0)
        except queue.Empty:
            continue
        test, _ = running.pop(key)
        if result is None:
            known_mb[f"build {test['top']}"] = runner.peaks.pop(key, 0)
            continue
        result["peak_mb"] = max(result["peak_mb"], runner.peaks.pop(key, 0))
        known_mb[test["name"]] = max(known_mb.get(test["name"], 0), result["peak_mb"])
        results.append(result)
        report(result)
    return results


# =============================================================================
# Report
# =============================================================================
def report_line(result, root):
    usage = f"{result['seconds']:6.1f} s {result['cpu']:7.1f} cpu s {result['peak_mb'] / 1024:5.1f} GB"
    log = result["log"]
    if log and Path(log).is_relative_to(root):
        log = str(Path(log).relative_to(root))
    if result["outcome"] == "pass":
        tag = "KNOWN-PASS" if result["known"] else "PASS"
        note = f"  known issue passes now: {result['known']}" if result["known"] else ""
        return f"{tag:<11}{result['run']:<40}{usage}{note}"
    tag = "KNOWN-FAIL" if result["known"] else {
        "build": "NO-BUILD", "timeout": "TIMEOUT"}.get(result["outcome"], "FAIL")
    phase = f"{result['phase']}: " if result["phase"] else ""
    log = f"  ({log})" if log else ""
    note = f"  known issue: {result['known']}" if result["known"] else ""
    return f"{tag:<11}{result['run']:<40}{usage}  {phase}{result['reason']}{log}{note}"


def read_test_column(path):
    try:
        lines = [line for line in path.read_text().splitlines() if not line.startswith("#")]
    except OSError as error:
        raise ListError(f"cannot read {path}: {error}")
    rows = list(csv.DictReader(lines))
    if not rows or "test" not in rows[0]:
        raise ListError(f"{path}: no column test")
    return sorted({row["test"] for row in rows if row["test"]})


def report_cover_points(results, folder):
    """Adds up the COVER lines of the simulation logs over instances and runs."""
    hits = collections.defaultdict(int)
    runs = collections.defaultdict(set)
    for result in results:
        log = Path(result["dir"]) / "sim.log" if result["dir"] else None
        if not log or not log.is_file():
            continue
        for line in log.read_text(errors="replace").splitlines():
            match = COVER_LINE.match(line)
            if match:
                hits[match[1], match[2]] += int(match[3])
                if int(match[3]):
                    runs[match[1], match[2]].add(result["run"])
    if not hits:
        return
    lines = [f"{'Cover point':<16}{'Bin':<28}{'Hits':>12}  Runs"]
    for (point, name), count in sorted(hits.items()):
        lines.append(f"{point:<16}{name:<28}{count:>12}  {len(runs[point, name])}")
    missed = [f"{point}.{name}" for (point, name), count in sorted(hits.items()) if count == 0]
    lines.append(f"cover points: {len(hits) - len(missed)} of {len(hits)} bins hit")
    if missed:
        lines.append("bins not hit: " + " ".join(missed))
    folder.mkdir(parents=True, exist_ok=True)
    (folder / "cover_points.txt").write_text("\n".join(lines) + "\n")
    print("\n".join(lines))


def main():
    parser = argparse.ArgumentParser(description="Runs the tests of dv/tests/*.list.")
    parser.add_argument("--only", action="append", default=[],
                        help="run tests whose name contains this text (repeatable)")
    parser.add_argument("--first-seed", action="store_true",
                        help="run only the first seed of each test")
    parser.add_argument("--regress", action="store_true",
                        help="also run the tests of dv/tests/*.regress.list")
    parser.add_argument("--random-init", action="store_true",
                        help="start the DUT from a random two-state value")
    parser.add_argument("--sim", default=os.environ.get("SIM") or "default",
                        choices=["default", "verilator"], help="simulator (default from SIM)")
    parser.add_argument("-j", "--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--timeout", type=float, default=3600.0,
                        help="wall-clock seconds for each step")
    parser.add_argument("--build-dir", type=Path,
                        help="folder of the run folders (default build/test)")
    parser.add_argument("--memory-gb", type=float, default=20.0,
                        help="memory that the running simulations may hold together")
    parser.add_argument("--memory-headroom-gb", type=float, default=0.0,
                        help="memory left free for other jobs of the machine to grow into")
    parser.add_argument("--testbench", action="append", default=[],
                        help="run only the tests of this testbench (repeatable)")
    parser.add_argument("--skip", action="append", default=[],
                        help="leave out the test of this exact name (repeatable)")
    parser.add_argument("--verilator-top", action="append", default=[],
                        help="run the tests of this testbench in Verilator (repeatable)")
    parser.add_argument("--keep-in-simulator", action="append", default=[],
                        help="test that stays in the default simulator (repeatable)")
    parser.add_argument("--keep-tests-of", action="append", default=[], type=Path,
                        help="CSV file whose column test names tests that stay (repeatable)")
    parser.add_argument("--part", choices=["verilator", "simulator"],
                        help="run only the tests that run in Verilator, or only the others")
    parser.add_argument("--coverage-dir", type=Path,
                        help="folder of the coverage data of the Verilator runs")
    options = parser.parse_args()
    root = Path(__file__).resolve().parent.parent
    try:
        for path in options.keep_tests_of:
            options.keep_in_simulator += read_test_column(path)
        if options.coverage_dir:
            options.coverage_dir = options.coverage_dir.resolve()
            options.coverage_dir.mkdir(parents=True, exist_ok=True)
            for old in options.coverage_dir.glob("*.dat"):
                old.unlink()
        tests = [test for test in read_lists(root) if options.regress or not test["regress"]
                 if not options.only or any(word in test["name"] for word in options.only)
                 if not options.testbench or test["top"] in options.testbench
                 if test["name"] not in options.skip]
        runner = Runner(options, root)
        if options.part:
            tests = [test for test in tests
                     if runner.uses_verilator(test) == (options.part == "verilator")]
        for test in tests:
            if test["known"].startswith("verilator:") and not runner.uses_verilator(test):
                test["known"] = ""
    except ListError as error:
        print(f"run_tests: {error}")
        print("0 passed, 1 failed")
        return 1
    jobs = [(test, seed) for test in tests
            for seed in (test["seeds"][:1] if options.first_seed else test["seeds"])]
    if not jobs:
        print("run_tests: no test selected")
        print("0 passed, 0 failed")
        return 1

    started = time.monotonic()
    results = run_all(runner, jobs, options,
                      lambda result: print(report_line(result, root), flush=True))
    write_history(runner.build_root, results)
    report_cover_points(results, options.coverage_dir or runner.build_root)
    moved = sum(result.get("sim") == "verilator" for result in results)
    if runner.verilator_tops:
        print(f"{moved} run(s) in Verilator, {len(results) - moved} in the default simulator")
    passed = sum(result["outcome"] == "pass" for result in results)
    known = sum(result["outcome"] != "pass" and bool(result["known"]) for result in results)
    failed = len(results) - passed - known
    if known:
        print(f"known issues: {known} failing run(s) listed above, not counted as failures")
    print(f"wall time {time.monotonic() - started:.0f} s, "
          f"CPU time {sum(result['cpu'] for result in results):.0f} s, "
          f"largest run {max(result['peak_mb'] for result in results) / 1024:.1f} GB")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
