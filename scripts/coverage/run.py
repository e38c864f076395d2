#!/usr/bin/env python3
# =============================================================================
# run.py : coverage builds, runs, merge and report
# =============================================================================
"""Build the top-level testbench in the open simulator, one build per share
of the test groups, run every test of tests.list and the unit benches, merge
the data of the passing runs and report the figures.

The test groups are read from the dispatch task of dv/tests/dnb_tests.svh, so
a test file joins by its include, its group define and its dispatch block.
"""

import argparse
import fcntl
import os
import re
import shlex
import signal
import subprocess
import sys
import threading
import time

TESTS_FILE = "dv/tests/dnb_tests.svh"
TESTS_LIST = "dv/tests/tests.list"
TESTS_DIR = "dv/tests"
COVER_CONFIG = "dv/coverage/coverage.vlt"
UNIT_FAILS = "dv/coverage/unit_builds.txt"
KNOWN_ISSUES = "dv/tests/known_issues.txt"
KNOWN_MISSES = "dv/coverage/known_misses.txt"


# -----------------------------------------------------------------------------
# Plan
# -----------------------------------------------------------------------------
def read_groups(path):
    """Groups in dispatch order, each with its tests, and the default list."""
    groups = {}
    order = []
    defaults = []
    current = None
    in_default = False
    with open(path, encoding="utf-8") as handle:
        for text in handle:
            text = text.strip()
            if text.startswith("`ifndef DNB_TEST_BUILD"):
                in_default = True
                continue
            if in_default:
                match = re.match(r"`define\s+DNB_TESTS_(\w+)$", text)
                if match:
                    defaults.append(match.group(1))
                elif text.startswith("`endif"):
                    in_default = False
                continue
            match = re.match(r"`ifdef\s+DNB_TESTS_(\w+)$", text)
            if match:
                current = match.group(1)
                if current not in groups:
                    groups[current] = []
                    order.append(current)
                continue
            if text.startswith("`endif"):
                current = None
                continue
            match = re.match(r'"(\w+)"\s*:', text)
            if match:
                if current is None:
                    sys.exit(f"{path}: test {match.group(1)} is dispatched outside a group")
                groups[current].append(match.group(1))
    missing = [group for group in order if group not in defaults]
    if missing:
        sys.exit(f"{path}: groups not defined without DNB_TEST_BUILD: {' '.join(missing)}")
    return order, groups


def read_runs(path, long_rows=False):
    """Runs of tests.list, with those of its "#long" rows if asked."""
    runs = []
    with open(path, encoding="utf-8") as handle:
        for text in handle:
            if text.startswith("#long"):
                if not long_rows:
                    continue
                text = text[len("#long"):]
            words = text.split("#")[0].split()
            if not words:
                continue
            name, seeds, plusargs = words[0], words[1], words[2:]
            for seed in seeds.split(","):
                runs.append({"name": name, "seed": int(seed), "plusargs": plusargs})
    return runs


def read_selection(path):
    """Runs named by test and seed in a selection file, or None for all.

    Plusargs after the seed replace those of the same name in tests.list, so
    that a coverage run can be shorter than the run of the test suite.
    """
    if not path:
        return None
    chosen = {}
    with open(path, encoding="utf-8") as handle:
        for number, text in enumerate(handle, 1):
            words = text.split("#")[0].split()
            if not words:
                continue
            if len(words) < 2 or not words[1].isdigit():
                sys.exit(f"{path}:{number}: needs a test name and a seed")
            if any(not re.fullmatch(r"\+\w+=\S+", word) for word in words[2:]):
                sys.exit(f"{path}:{number}: plusargs must read +NAME=VALUE")
            chosen[(words[0], int(words[1]))] = words[2:]
    return chosen


def merge_plusargs(listed, replacements):
    """The plusargs of tests.list with those of the selection in place."""
    names = {word.split("=", 1)[0] for word in replacements}
    return [word for word in listed if word.split("=", 1)[0] not in names] + replacements


def cycles_of(plusargs):
    for word in plusargs:
        match = re.match(r"\+CYCLES=(\d+)$", word)
        if match:
            return int(match.group(1))
    return 400000


def group_weight(group):
    """Lines of the group's test file, the measure of its share of a build."""
    path = os.path.join(TESTS_DIR, f"dnb_tests_{group.lower()}.svh")
    if not os.path.exists(path):
        return 500
    with open(path, encoding="utf-8") as handle:
        return sum(1 for _ in handle)


def pack(groups, count):
    """Greedy packing of the groups into builds of about equal weight."""
    builds = [[] for _ in range(max(1, min(count, len(groups))))]
    weights = [0] * len(builds)
    for group in sorted(groups, key=lambda name: (-group_weight(name), name)):
        index = weights.index(min(weights))
        builds[index].append(group)
        weights[index] += group_weight(group)
    return [(f"top{index}", sorted(build)) for index, build in enumerate(builds) if build]


def read_unit_fails(path):
    """Unit benches that the open simulator cannot build, with the reason."""
    fails = {}
    if os.path.exists(path):
        with open(path, encoding="utf-8") as handle:
            for text in handle:
                parts = text.split(None, 1)
                if parts and not parts[0].startswith("#"):
                    fails[parts[0]] = parts[1].strip() if len(parts) > 1 else ""
    return fails


KNOWN_ROW = re.compile(r"(\S+)\s+(\d+)\s+(\S+)\s+/((?:\\.|[^/\\])*)/\s+(.*\S)\s*$")

# Failure reports of the open simulator, $error, $fatal and assertions
FAILURE = re.compile(r"%(Error|Fatal)")


def key_matches(row, name, seed, plusargs):
    """Whether a row of the known issues names this run."""
    if row["name"] != name or row["seed"] != seed:
        return False
    return row["key"] == "-" or all(word in plusargs for word in row["key"].split(","))


def read_known_issues(list_runs):
    """Rows of the known issues, each naming exactly one run of tests.list."""
    rows = []
    if not os.path.exists(KNOWN_ISSUES):
        return rows
    with open(KNOWN_ISSUES, encoding="utf-8") as handle:
        for number, text in enumerate(handle, 1):
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            where = f"{KNOWN_ISSUES}:{number}"
            match = KNOWN_ROW.match(text)
            if not match:
                sys.exit(f"{where}: needs a test, a seed, plusargs or -, a /pattern/ and a reason")
            name, seed, key, pattern, reason = match.groups()
            try:
                pattern = re.compile(pattern.replace("\\/", "/"))
            except re.error:
                sys.exit(f"{where}: the pattern is not a valid regular expression")
            row = {"name": name, "seed": int(seed), "key": key, "pattern": pattern,
                   "reason": reason, "where": where}
            count = sum(1 for run in list_runs
                        if key_matches(row, run["name"], run["seed"], run["plusargs"]))
            if count == 0:
                sys.exit(f"{where}: {name} seed {seed} is no run of {TESTS_LIST}")
            if count > 1:
                sys.exit(f"{where}: {name} seed {seed} names {count} runs of {TESTS_LIST}, "
                         "give plusargs that tell them apart")
            rows.append(row)
    return rows


def known_mismatch(row, name, code, text):
    """Why a failed run is not its listed failure, or None if it is.

    Only exit codes 0 and 1 end a run normally. The time-out of a run is 124.
    """
    if code not in (0, 1):
        return f"the run did not end normally (exit {code})"
    if not re.search(rf"^TEST FAILED: {name} \(\d+ errors\)$", text, re.MULTILINE):
        return "the testbench's closing line is missing"
    reports = [line for line in text.splitlines() if FAILURE.search(line)]
    if not reports:
        return "the log holds no failure report"
    wrong = [line for line in reports if not row["pattern"].search(line)]
    if wrong:
        return f"{len(wrong)} of {len(reports)} failure reports are not the expected failure"
    return None


def read_miss_runs():
    """Runs listed in the known misses because they fail in this simulator only."""
    known = {}
    if os.path.exists(KNOWN_MISSES):
        with open(KNOWN_MISSES, encoding="utf-8") as handle:
            for text in handle:
                parts = text.split(None, 3)
                if len(parts) == 4 and parts[0] == "run":
                    known[parts[1]] = f"known miss of coverage: {parts[3].strip()}"
    return known


# -----------------------------------------------------------------------------
# Jobs
# -----------------------------------------------------------------------------
class Slots:
    """Limits on builds, runs and the cores of all jobs together."""

    def __init__(self, total, builds, runs):
        self.condition = threading.Condition()
        self.limit = {"all": total, "build": builds, "run": runs}
        self.used = {"all": 0, "build": 0, "run": 0}
        self.waiting = {"build": [], "run": []}

    def take(self, kind, cores=1, rank=0):
        """Waits for the cores, lowest rank first among the waiters of a kind."""
        cores = min(cores, self.limit["all"])
        with self.condition:
            self.waiting[kind].append(rank)
            while (self.used["all"] + cores > self.limit["all"]
                   or self.used[kind] >= self.limit[kind]
                   or rank != min(self.waiting[kind])):
                self.condition.wait()
            self.waiting[kind].remove(rank)
            self.used["all"] += cores
            self.used[kind] += 1

    def give(self, kind, cores=1):
        cores = min(cores, self.limit["all"])
        with self.condition:
            self.used["all"] -= cores
            self.used[kind] -= 1
            self.condition.notify_all()


def available_memory():
    """MemAvailable of the host in GB, or None where it cannot be read."""
    try:
        with open("/proc/meminfo", encoding="utf-8") as handle:
            for text in handle:
                if text.startswith("MemAvailable:"):
                    return int(text.split()[1]) / 1024 / 1024
    except OSError:
        return None
    return None


def tree_memory(root):
    """Resident memory in GB of every process below root."""
    parent = {}
    resident = {}
    for entry in os.listdir("/proc"):
        if not entry.isdigit():
            continue
        try:
            with open(f"/proc/{entry}/stat", encoding="utf-8", errors="replace") as handle:
                fields = handle.read().rsplit(")", 1)[1].split()
        except OSError:
            continue
        parent[int(entry)] = int(fields[1])
        resident[int(entry)] = int(fields[21]) * os.sysconf("SC_PAGE_SIZE")
    total = 0
    for pid, size in resident.items():
        ancestor = parent.get(pid)
        while ancestor and ancestor != root:
            ancestor = parent.get(ancestor)
        if ancestor == root:
            total += size
    return total / 1024 ** 3


class Sampler(threading.Thread):
    """Peak of the summed resident memory of the target's processes."""

    def __init__(self):
        super().__init__(daemon=True)
        self.peak = 0.0
        self.running = True

    def run(self):
        while self.running:
            self.peak = max(self.peak, tree_memory(os.getpid()))
            time.sleep(2)


def write_coroutine_rules(directory):
    """Make rules that compile the fast files with coroutines as slow ones."""
    rules = []
    for name in sorted(os.listdir(directory)):
        if not name.endswith(".cpp") or "__Slow" in name or not name.startswith("Vtb_top"):
            continue
        with open(os.path.join(directory, name), encoding="utf-8", errors="replace") as handle:
            if not re.search(r"^VlCoroutine [^;]*\{$", handle.read(), re.MULTILINE):
                continue
        target = name[:-len(".cpp")] + ".o"
        rules += [f"{target}: override OPT_FAST = $(OPT_SLOW)",
                  f"{target}: override VK_PCH_I_FAST = $(VK_PCH_I_SLOW)",
                  f"{target}: $(VK_PCH_H).slow.gch"]
    with open(os.path.join(directory, "coroutines.mk"), "w", encoding="utf-8") as handle:
        handle.write("\n".join(rules) + "\n")


def usage(path):
    """CPU time and peak resident memory in GB of a timed command."""
    result = {}
    if not os.path.exists(path):
        return result
    with open(path, encoding="utf-8", errors="replace") as handle:
        for text in handle:
            key, _, value = text.strip().partition(": ")
            if key == "Maximum resident set size (kbytes)":
                result["peak"] = int(value) / 1024 / 1024
            elif key in ("User time (seconds)", "System time (seconds)"):
                result["cpu"] = result.get("cpu", 0.0) + float(value)
    return result


def timed(command, log, limit=None, mode="w"):
    # The command runs in its own process group, so that a time-out also
    # ends the simulator below the time command.
    begin = time.time()
    with open(log, mode, encoding="utf-8") as handle:
        process = subprocess.Popen(command, stdout=handle, stderr=subprocess.STDOUT,
                                   start_new_session=True)
        try:
            code = process.wait(timeout=limit)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            handle.write(f"\nwall-clock limit of {limit} s reached\n")
            code = 124
    return code, time.time() - begin


# -----------------------------------------------------------------------------
# Main
# -----------------------------------------------------------------------------
def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("out")
    arguments = parser.parse_args()

    root = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
    os.chdir(root)
    out = os.path.abspath(arguments.out)
    simulator = shlex.split(os.environ.get("VERILATOR_SIM", ""))
    if not simulator:
        print("VERILATOR_SIM is not set, so nothing can be built")
        return 1
    cores = os.cpu_count() or 1
    build_jobs = int(os.environ.get("VL_JOBS", "2"))
    total_jobs = int(os.environ.get("COV_JOBS", str(cores)))
    build_limit = int(os.environ.get("COV_BUILD_JOBS", "3"))
    run_limit = int(os.environ.get("COV_RUN_JOBS", str(total_jobs)))
    build_count = int(os.environ.get("COV_BUILDS", "4"))
    output_groups = os.environ.get("VL_GROUPS", "")
    top_opt = os.environ.get("VL_TOP_OPT", "")
    limit = int(os.environ.get("COV_TIMEOUT", "1800"))
    memory_floor = float(os.environ.get("COV_BUILD_MEM", "0"))
    memory_wait = int(os.environ.get("COV_MEM_WAIT", "1800"))
    lock_path = os.environ.get("COV_LOCK", "")
    only_tests = os.environ.get("COV_TESTS", "").split()
    selection = read_selection(os.environ.get("COV_RUNS", ""))
    only_units = os.environ.get("COV_UNITS", "").split()
    check = os.environ.get("COV_CHECK", "1") != "0"
    keep = os.environ.get("COV_KEEP", "0") != "0"

    order, groups = read_groups(TESTS_FILE)
    group_of = {test: group for group in order for test in groups[group]}
    runs = read_runs(TESTS_LIST)
    known_rows = read_known_issues(read_runs(TESTS_LIST, long_rows=True))
    status = 0

    # Top-level runs and the groups they need
    top_runs = []
    skipped = 0
    for run in runs:
        if only_tests and run["name"] not in only_tests:
            continue
        if selection is not None:
            if (run["name"], run["seed"]) not in selection:
                continue
            run["plusargs"] = merge_plusargs(run["plusargs"],
                                             selection[(run["name"], run["seed"])])
        if any(word.startswith("RANDOM_START=") for word in run["plusargs"]):
            print(f"{run['name']} seed {run['seed']}: skipped, a random start state is an "
                  "option of the main simulator only")
            skipped += 1
            continue
        if run["name"] not in group_of:
            print(f"{run['name']}: in {TESTS_LIST} but in no group of {TESTS_FILE}")
            status = 1
            continue
        top_runs.append(run)
    if selection is not None:
        all_pairs = {(run["name"], run["seed"]) for run in runs}
        for name, seed in sorted(set(selection) - all_pairs):
            print(f"{name} seed {seed}: selected but not a run of {TESTS_LIST}")
            status = 1
        print(f"{len(top_runs)} of {len(runs)} top-level runs selected by "
              f"{os.environ['COV_RUNS']}")
    if only_tests and not top_runs and not skipped:
        print(f"no run of {' '.join(only_tests)} in {TESTS_LIST}")
        return 1

    # A selection builds only the groups of its runs. Otherwise the packing
    # takes every group with runs, so that a build keeps its groups when
    # only some tests are run.
    listed = sorted({group_of[run["name"]] for run in runs if run["name"] in group_of},
                    key=order.index)
    needed = {group_of[run["name"]] for run in top_runs}
    if selection is not None:
        listed = [group for group in listed if group in needed]
    builds = [(name, members) for name, members in pack(listed, build_count)
              if needed.intersection(members)]
    build_of_group = {group: name for name, members in builds for group in members}
    for run in top_runs:
        run["build"] = build_of_group[group_of[run["name"]]]
        run["id"] = f"top_{run['name']}_{run['seed']}"

    # Unit benches
    unit_fails = read_unit_fails(UNIT_FAILS)
    units = []
    if only_units != ["none"]:
        for name in sorted(os.listdir("dv/unit")):
            if not os.path.exists(f"dv/unit/{name}/tb_{name}.f"):
                continue
            if only_units and name not in only_units:
                continue
            if name in unit_fails:
                print(f"unit {name}: not built, {unit_fails[name]}")
                continue
            units.append(name)

    if not keep:
        subprocess.run(["rm", "-rf", out], check=True)
    subprocess.run(["rm", "-rf", f"{out}/runs"], check=True)
    os.makedirs(f"{out}/build", exist_ok=True)
    os.makedirs(f"{out}/runs", exist_ok=True)
    for name, members in builds:
        print(f"build {name}: {' '.join(members)}")

    # Builds first, larger ones first, then the runs of each finished build,
    # longest cycle budgets first, so that the slots stay full.
    slots = Slots(total_jobs, build_limit, run_limit)
    sampler = Sampler()
    sampler.start()
    built = {}
    build_times = {}
    done = {}
    lock = threading.Lock()
    host_lock = {"guard": threading.Lock(), "users": 0, "file": None}
    begin = time.time()

    def build(name, command, make, executable):
        # A kept build is reused only if it was made by the same command, so
        # that a build whose groups have changed is made again.
        stamp = f"{out}/build/{name}.command"
        text = " ".join(command) + "\n" + " ".join(make) + "\n"
        if keep and os.path.exists(executable) and os.path.exists(stamp):
            with open(stamp, encoding="utf-8") as handle:
                if handle.read() == text:
                    with lock:
                        built[name] = True
                        build_times[name] = 0.0
                    return
        if os.path.exists(stamp):
            os.remove(stamp)
        # COV_LOCK names a lock file held while any top-level build runs, so
        # that they never overlap another memory-heavy job of the host.
        heavy = bool(lock_path) and name.startswith("top")
        if heavy:
            with host_lock["guard"]:
                if host_lock["users"] == 0:
                    host_lock["file"] = open(lock_path, "a", encoding="utf-8")
                    fcntl.flock(host_lock["file"], fcntl.LOCK_EX)
                host_lock["users"] += 1
        log = f"{out}/build/{name}.log"
        open(log, "w", encoding="utf-8").close()
        code, seconds = 0, 0.0
        try:
            # The front end holds one core and the compiler VL_JOBS. Each
            # starts only once the host has COV_BUILD_MEM GB free, because a
            # compiler killed for lack of memory fails the whole target.
            compile_cores = build_jobs if name.startswith("top") else 1
            for step, cores, suffix in ((command, 1, ""), (make, compile_cores, ".make")):
                slots.take("build", cores)
                try:
                    waited = 0
                    while memory_floor and (available_memory() or 0) < memory_floor:
                        if waited >= memory_wait:
                            with open(log, "a", encoding="utf-8") as handle:
                                handle.write(f"%Error: less than {memory_floor:g} GB free after "
                                             f"{memory_wait} s, so the build was stopped\n")
                            code = 1
                            break
                        time.sleep(10)
                        waited += 10
                    if code == 0 and suffix == ".make" and top_opt and name.startswith("top"):
                        write_coroutine_rules(f"{out}/build/{name}")
                    if code == 0:
                        code, more = timed(["/usr/bin/time", "-v", "-o",
                                            f"{out}/build/{name}{suffix}.time"] + step, log, mode="a")
                        seconds += more
                finally:
                    slots.give("build", cores)
                if code != 0:
                    break
        finally:
            if heavy:
                with host_lock["guard"]:
                    host_lock["users"] -= 1
                    if host_lock["users"] == 0:
                        host_lock["file"].close()
        if code == 0:
            with open(stamp, "w", encoding="utf-8") as handle:
                handle.write(text)
        with lock:
            built[name] = code == 0
            build_times[name] = seconds

    def run_one(run):
        slots.take("run", 1, run["rank"])
        try:
            data = f"{out}/runs/{run['id']}.dat"
            # A top-level run goes on past a failed check, as in the main
            # simulator, so that a listed run reaches the closing line.
            if run["kind"] == "top":
                command = [f"{out}/build/{run['build']}/Vtb_top", f"+verilator+seed+{run['seed']}",
                           "+verilator+error+limit+100000", f"+TEST={run['name']}"] + run["plusargs"]
            else:
                command = [f"{out}/build/{run['build']}/Vtb_{run['name']}",
                           f"+verilator+seed+{run['seed']}"]
            command.append(f"+verilator+coverage+file+{data}")
            code, seconds = timed(["/usr/bin/time", "-v", "-o", f"{out}/runs/{run['id']}.time"]
                                  + command, f"{out}/runs/{run['id']}.log", limit)
        finally:
            slots.give("run")
        with open(f"{out}/runs/{run['id']}.log", encoding="utf-8", errors="replace") as handle:
            text = handle.read()
        if run["kind"] == "top":
            ok = code == 0 and f"TEST PASSED: {run['name']}\n" in text and "TEST FAILED" not in text
        else:
            ok = code == 0 and "$finish" in text and "%Error" not in text
        with lock:
            done[run["id"]] = (ok and os.path.exists(data), code, seconds)

    # The front end and the compiler run as two steps, so that the front
    # end's memory (1.3 GB for a top-level share) is freed before the
    # compiler's peak. The simulator's -MAKEFLAGS go to the second step.
    front = []
    make_flags = []
    words = iter(simulator)
    for word in words:
        if word == "-MAKEFLAGS":
            make_flags.append(next(words, ""))
        elif word == "--binary":
            front += ["--cc", "--exe", "--main"] + ([] if "--timing" in simulator else ["--timing"])
        else:
            front.append(word)
    common = front + ["--coverage-line", "--coverage-user", COVER_CONFIG]

    def make_step(directory, top, cores):
        return ["make", "-C", directory, "-f", f"V{top}.mk", "-j", str(cores)] + make_flags

    # A top-level build compiles its fast C++ at VL_TOP_OPT, because its runs
    # took 7 times the processor time at -O0. The files that hold coroutines
    # (the test tasks) stay at the level of the slow files, because they make
    # up most of a build's C++ and take little of its run time.
    def top_make_step(directory):
        if not top_opt:
            return make_step(directory, "tb_top", build_jobs)
        return ["make", "-C", directory, "-f", "Vtb_top.mk", "-f", "coroutines.mk",
                "-j", str(build_jobs)] + make_flags + [f"OPT_FAST={top_opt}",
                                                      f"OPT_GLOBAL={top_opt}"]

    threads = []
    jobs = []
    for name, members in sorted(builds, key=lambda item: -sum(map(group_weight, item[1]))):
        defines = ["+define+DNB_TEST_BUILD"] + [f"+define+DNB_TESTS_{group}" for group in members]
        command = common + ["-f", "dv/tb/dnb_tb.f"] + defines + [
            "dv/model/dnb_model.c", "dv/model/dnb_place.c", "--top-module", "tb_top", "-CFLAGS", f"-I{root}/dv/model",
            "-Mdir", f"{out}/build/{name}", "-j", "1"]
        if top_opt:
            command += ["--output-groups", "0"]
        elif output_groups:
            command += ["--output-groups", output_groups]
        jobs.append((name, command, top_make_step(f"{out}/build/{name}"),
                     f"{out}/build/{name}/Vtb_top"))
    for name in units:
        command = common + ["-f", f"dv/unit/{name}/tb_{name}.f", "+incdir+rtl/include",
                            "--top-module", f"tb_{name}", "-Mdir", f"{out}/build/unit_{name}",
                            "-j", "1"]
        if output_groups:
            command += ["--output-groups", output_groups]
        jobs.append((f"unit_{name}", command, make_step(f"{out}/build/unit_{name}", f"tb_{name}", 1),
                     f"{out}/build/unit_{name}/Vtb_{name}"))
    for name, command, make, executable in jobs:
        thread = threading.Thread(target=build, args=(name, command, make, executable))
        thread.start()
        threads.append(thread)

    all_runs = [dict(run, kind="top") for run in top_runs]
    all_runs += [{"kind": "unit", "name": name, "seed": 1, "plusargs": [],
                  "build": f"unit_{name}", "id": f"unit_{name}_1"} for name in units]
    # Longest cycle budgets first keep the slots full to the end. COV_ORDER=
    # breadth runs the first seed of every test first, shortest budgets first,
    # so that a run cut short by its time still measures every test it can.
    if os.environ.get("COV_ORDER", "longest") == "breadth":
        first = {}
        for run in all_runs:
            first.setdefault(run["name"], run["seed"])
        all_runs.sort(key=lambda run: (run["seed"] != first[run["name"]],
                                       cycles_of(run["plusargs"])))
    else:
        all_runs.sort(key=lambda run: -cycles_of(run["plusargs"]))
    for rank, run in enumerate(all_runs):
        run["rank"] = rank
    started = set()
    run_threads = []
    while len(started) < len(all_runs):
        with lock:
            ready = [run for run in all_runs
                     if run["id"] not in started and built.get(run["build"]) is not None]
        for run in ready:
            started.add(run["id"])
            if not built[run["build"]]:
                with lock:
                    done[run["id"]] = (False, "build", 0.0)
                continue
            thread = threading.Thread(target=run_one, args=(run,))
            thread.start()
            run_threads.append(thread)
        if not ready:
            time.sleep(1)
    for thread in threads + run_threads:
        thread.join()

    # Results
    def build_usage(name):
        front_end = usage(f"{out}/build/{name}.time")
        compiler = usage(f"{out}/build/{name}.make.time")
        return {"cpu": front_end.get("cpu", 0) + compiler.get("cpu", 0),
                "peak": max(front_end.get("peak", 0), compiler.get("peak", 0))}

    for name, _, _, _ in jobs:
        state = "built" if built[name] else "build FAILED"
        used = build_usage(name)
        extra = ""
        if used:
            extra = f", {used.get('cpu', 0):.0f} s of CPU, peak {used.get('peak', 0):.2f} GB"
        print(f"build {name}: {state} in {build_times[name]:.0f} s{extra}")
        if not built[name]:
            status = 1
            with open(f"{out}/build/{name}.log", encoding="utf-8", errors="replace") as handle:
                errors = [text.rstrip() for text in handle if "%Error" in text or "error:" in text]
            for text in errors[:5]:
                print(f"  {text}")
    miss_runs = read_miss_runs()
    run_cpu = 0.0
    passed = 0
    failed = 0
    known_failed = 0
    listed_passed = 0
    data = []
    named = []
    for run in all_runs:
        ok, code, seconds = done[run["id"]]
        label = f"{run['kind']} {run['name']} seed {run['seed']}"
        log = f"{out}/runs/{run['id']}.log"
        used = usage(f"{out}/runs/{run['id']}.time")
        run_cpu += used.get("cpu", 0)
        row = None
        if run["kind"] == "top":
            row = next((row for row in known_rows
                        if key_matches(row, run["name"], run["seed"], run["plusargs"])), None)
        text = ""
        if os.path.exists(log):
            with open(log, encoding="utf-8", errors="replace") as handle:
                text = handle.read()

        if ok and row is None:
            passed += 1
            data.append(f"{out}/runs/{run['id']}.dat")
            named.append(f"{run['name']} {out}/runs/{run['id']}.dat")
            print(f"{label}: passed in {seconds:.0f} s, {used.get('cpu', 0):.0f} s of CPU")
        elif ok:
            listed_passed += 1
            failed += 1
            status = 1
            print(f"{label}: passed in {seconds:.0f} s, {used.get('cpu', 0):.0f} s of CPU")
            print(f"listed but passed: {run['name']} seed {run['seed']} — correct "
                  f"{KNOWN_ISSUES} ({row['where']})")
        elif row is not None:
            why = known_mismatch(row, run["name"], code, text) if code != "build" else \
                "its build failed"
            if why is None:
                known_failed += 1
                print(f"{label}: FAILED in {seconds:.0f} s, exit {code}, known issue: "
                      f"{row['reason']} ({log})")
            else:
                failed += 1
                status = 1
                print(f"{label}: FAILED in {seconds:.0f} s, exit {code}, listed in "
                      f"{row['where']} but {why} ({log})")
                wrong = [line for line in text.splitlines()
                         if FAILURE.search(line) and not row["pattern"].search(line)]
                for line in wrong[:5]:
                    print(f"  {line}")
        elif run["kind"] == "top" and run["name"] in miss_runs:
            known_failed += 1
            print(f"{label}: FAILED in {seconds:.0f} s, exit {code}, {miss_runs[run['name']]} "
                  f"({log})")
        else:
            failed += 1
            status = 1
            print(f"{label}: FAILED in {seconds:.0f} s, exit {code} ({log})")
            lines = [line for line in text.splitlines()
                     if re.search(r"%Error|check failed|watchdog|limit of", line)]
            for line in lines[:3]:
                print(f"  {line}")
    if skipped:
        print(f"skipped: {skipped} runs that need a random start state")
    build_cpu = sum(build_usage(name).get("cpu", 0) for name, _, _, _ in jobs)
    sampler.running = False
    print(f"wall time {time.time() - begin:.0f} s, CPU {build_cpu:.0f} s in builds "
          f"and {run_cpu:.0f} s in runs, peak memory of all jobs {sampler.peak:.1f} GB")
    if known_failed:
        print(f"known issues: {known_failed} runs failed as listed, their data is not merged")
    if listed_passed:
        print(f"listed but passed: {listed_passed} runs, counted as failed")
    print(f"{passed} passed, {failed} failed")
    if not data:
        print("no coverage data")
        return 1
    if not check:
        return status

    # Merge, annotate and report
    with open(f"{out}/data.txt", "w", encoding="utf-8") as handle:
        handle.write("\n".join(named) + "\n")
    merged = f"{out}/merged.dat"
    with open(f"{out}/merge.log", "w", encoding="utf-8") as handle:
        steps = [["verilator_coverage", "-write", merged] + data,
                 ["verilator_coverage", "-write-info", f"{out}/merged.info", merged],
                 ["verilator_coverage", "--annotate", f"{out}/annotated", "--annotate-min", "1",
                  merged]]
        for step in steps:
            if subprocess.run(step, stdout=handle, stderr=subprocess.STDOUT,
                              check=False).returncode != 0:
                print(f"merge FAILED ({out}/merge.log)")
                return 1
    report = subprocess.run(
        [sys.executable, "scripts/coverage/report.py", "--data", merged,
         "--uncovered", f"{out}/uncovered.txt", "--sources", "rtl/dnb_acl.f",
         "--exclusions", "dv/coverage/exclusions.txt",
         "--cover-points", "dv/coverage/cover_points.txt", "--limit", "90",
         "--known-misses", KNOWN_MISSES,
         "--runs", f"{out}/data.txt"], check=False)
    return 1 if report.returncode != 0 else status


if __name__ == "__main__":
    sys.exit(main())
