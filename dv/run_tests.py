#!/usr/bin/env python3
"""Runs every self-checking test of the project and closes with one 'N passed, N failed' line.

Unit tests: each folder dv/unit/<name>/ holds files.f (testbench sources) and a top module
tb_<name>; it is built once with Verilator and run with each seed listed in dv/unit/<name>/seeds
(one per line, default 1).
Top-level tests: dv/tests/top_tests.txt lists '<config> <test> <seed> [plusargs...]' lines; the
testbench dv/tb/tb_top.sv is built once per configuration.
A test passes when its log has a line starting 'TEST PASSED' and no line starting 'TEST FAILED'
or '%Error', and the simulator exits 0. A test or bench named in SEPARATE_CHECKS also prints a
verdict of its own for each check named there, 'CHECK <check> PASSED' or 'CHECK <check> FAILED:
<reason>', reported as the runner test '<test name>.<check>' (its 'TEST' line then covers every
other check): it passes when its log has the PASSED line and no FAILED line, so a run that
ends before the check fails it too. A 'CHECK' line of a check that is not declared there fails
the run. dv/tests/known_issues.txt lists tests that are known to
fail, each with its reason: they run and are reported, and only an unexpected failure (or an
unexpected pass, which means the list must be updated) makes this script exit non-zero, as does
a listed test that ran and that doc/known_issues.rst (the project's one known-issues list) does
not name.

Every build includes the property checkers of dv/formal (dv/formal/files.f), which bind the
properties that SymbiYosys proves into the blocks they check. With --coverage the builds also
collect Verilator line and branch coverage (--coverage-line) beside the covergroups
(--coverage-user); each run writes <build>/coverage/<test>.dat, and 'make coverage' merges them.
Builds: Verilator writes the C++ sources in as many compile units as a build's slots, then
Verilator's makefile compiles them, the fast-path files at BUILD_OPT and the __Slow files
(constructors, start-up reset, code that runs once) at BUILD_OPT_SLOW (doc/testplan.rst, "CI and
regression"); every build, a new unit bench's too, takes the same options. Verilator's runtime
library (verilated.cpp and the other files of its VM_GLOBAL lists) is the same C++ compiled with
the same flags in every build: it is compiled by the first build of a run and its objects are
copied into the later builds (<build>/vlib, keyed by the Verilator version and every flag).
Scheduling: builds and simulations share --jobs slots. Verilator's own step (mostly one thread)
holds one slot and the C++ compile --build-jobs slots, so simulations run while Verilator does;
the build that took the most CPU time in the last run of the folder starts first (BUILD_FIRST
without one). A test starts as soon as its build is done, longest first by the run times of the
previous run (<build>/test_times_<tier>.json, top-level tests first when there is none), so that
unit tests run while the top-level builds compile.
The closing lines give the build and run times and the slowest tests.
"""
import argparse
import concurrent.futures
import hashlib
import os
import re
import shutil
import subprocess
import json
import resource
import signal
import sys
import threading
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
CONFIG_DEFINE = {"server_rdimm": "ARD_CFG_SERVER_RDIMM", "automotive_x8": "ARD_CFG_AUTOMOTIVE_X8",
                 "server_ddr5": "ARD_CFG_SERVER_DDR5"}
# RTL file list of a configuration's top-level build (default rtl/ard_rtl.f): server-ddr5 takes
# its own list (the shared RTL and its wrapper), as its wrapper is not in dv/tb/files.f.
CONFIG_RTL = {"server_ddr5": "rtl/ard_server_ddr5.f"}
# Wall-clock guard against a simulator that no longer advances: a run that reaches it fails.
# Hangs of the design end earlier at the test's cycle watchdog; the longest server-rdimm runs
# (refresh intervals at the test plan's tREFI) take several minutes on a loaded 8-core host.
SIM_TIMEOUT_S = 1800
# C++ optimization of the test builds (doc/testplan.rst, "CI and regression"): Verilator's
# fast-path files (the evaluation of the design, the processes and class methods of the
# testbench) at BUILD_OPT, its __Slow files (constructors, the start-up reset of every variable,
# code that runs once) at BUILD_OPT_SLOW; the Verilator runtime library at BUILD_OPT.
BUILD_OPT = "-O1"
BUILD_OPT_SLOW = "-O0"
# Builds whose C++ compile took the most CPU time in the last measured run, started first when
# this build folder holds no time of its own (a clean clone): the longest build and its longest
# simulation are the critical path of the run. Any other build follows in the fixed order.
BUILD_FIRST = ["top_server_rdimm", "unit_sched", "unit_cim", "top_automotive_x8"]
# Checks with a verdict of their own (doc/testplan.rst, "CI and regression"), by unit bench
# ('unit.<bench>') or top-level test (its name in top_tests.txt, every configuration): the
# starvation bound, so that a missed bound is a known issue of its own and the other checks
# of these runs gate CI. starve: the requirement's wait (the benches: from the queue insertion,
# they have no AXI port; the top-level tests: from the AXI handshake); starve_queue: the
# architecture's wait from the queue insertion.
SEPARATE_CHECKS = {"unit.sched": ["starve"], "unit.sched5": ["starve"],
                   "perf_starve": ["starve", "starve_queue"],
                   "ddr5_perf_starve": ["starve", "starve_queue"]}


def verilate(obj_dir, top, file_args, defines, log, jobs, coverage, extra=()):
    """Verilator's own step: the C++ sources and their makefile in obj_dir, in `jobs` output
    groups (the compile units that the C++ step runs side by side). Returns (ok, CPU s)."""
    cmd = ["verilator", "--cc", "--exe", "--main", "--timing", "--assert", "--coverage-user",
           "-Wno-fatal", "-Wno-lint", "-Wno-style", "--x-assign", "unique", "--x-initial", "unique",
           "-CFLAGS", "-std=c++17", "--Mdir", str(obj_dir), "--top-module", top,
           "-o", top, "--output-groups", str(jobs), "-I" + str(ROOT / "dv")]
    if coverage:
        cmd += ["--coverage-line"]
    cmd += list(extra)
    cmd += [f"+define+{d}" for d in defines]
    cmd += file_args + ["-f", "dv/formal/files.f"]
    with open(log, "w") as fh:
        code, cpu = run_child(cmd, fh)
    return code == 0, cpu


def initial_process_files(obj_dir, top):
    """The fast-path files of a build that hold nothing but initial processes (Verilator's
    _eval_initial coroutines) and the file lists of its makefile. In a module-based testbench
    Verilator expands the module's tasks into the initial process at every call, so the monitor
    bench's environment gives one such file of about 9 MB per configuration, which the C++
    compiler takes about 800 s to optimize at -O1 and about 60 s at -O0. With --output-groups
    the makefile's fast list names group files (V<top>_vm_classes_<n>.cpp), each of which
    includes its share of the generated files: those are searched, and the result names the
    generated files and the groups that include them."""
    classes = (Path(obj_dir) / f"V{top}_classes.mk").read_text()
    lists = {}
    for var in ("VM_CLASSES_FAST", "VM_CLASSES_SLOW"):
        m = re.search(var + r" \+= \\\n((?:  \S+ \\\n)*)", classes)
        lists[var] = m.group(1).split()[::2] if m else []
    initial = []
    groups = {}
    for name in lists["VM_CLASSES_FAST"]:
        text = (Path(obj_dir) / f"{name}.cpp").read_text(errors="replace")
        members = re.findall(r'^#include "(\S+)\.cpp"$', text, re.M)
        body = [l for l in text.splitlines() if l.strip() and not l.startswith("//")]
        is_group = bool(members) and len(members) == len(body)
        for member in (members if is_group else [name]):
            mtext = (Path(obj_dir) / f"{member}.cpp").read_text(errors="replace")
            defs = re.findall(r"^(\S[^\n;]*)\{[ \t]*$", mtext, re.M)
            if defs and all("___eval_initial__" in d for d in defs):
                initial.append(member)
                if is_group:
                    groups.setdefault(name, []).append(member)
    return initial, lists, groups


def move_initial_to_slow(obj_dir, top, lists, initial, groups):
    """The makefile lists for compile_cpp with the initial-process files in the slow list: a
    plain fast file moves there itself; the members of a group file are taken out of the group
    (the group file is rewritten without their #include lines) and compiled together in a group
    of their own, V<top>_vm_classes_init_Slow.cpp. Returns (fast list, slow list)."""
    fast = [n for n in lists["VM_CLASSES_FAST"] if n not in initial]
    slow = list(lists["VM_CLASSES_SLOW"]) + [n for n in lists["VM_CLASSES_FAST"] if n in initial]
    moved = []
    for group, members in groups.items():
        path = Path(obj_dir) / f"{group}.cpp"
        lines = path.read_text().splitlines()
        keep = [l for l in lines if l not in {f'#include "{m}.cpp"' for m in members}]
        path.write_text("\n".join(keep) + "\n")
        moved += members
    if moved:
        name = f"V{top}_vm_classes_init_Slow"
        (Path(obj_dir) / f"{name}.cpp").write_text(
            "// Initial-process files taken out of the fast groups by dv/run_tests.py\n"
            + "".join(f'#include "{m}.cpp"\n' for m in moved))
        slow.append(name)
    return fast, slow


def verilator_version():
    try:
        return subprocess.run(["verilator", "--version"], capture_output=True, text=True,
                              check=False).stdout.strip()
    except OSError:
        return ""


VERILATOR_VERSION = verilator_version()
runtime_lock = threading.Lock()


def runtime_objects(obj_dir, top, opt):
    """The runtime-library objects of a build (the makefile's VM_GLOBAL_FAST and VM_GLOBAL_SLOW
    lists) and the key of their compile: the Verilator version and root, the optimization, the
    build's VM_* settings but its name (the -D flags of verilated.mk) and the user C flags.
    Builds of one key compile each of these sources with the same command, so an object of one
    is the object of the other."""
    classes = (Path(obj_dir) / f"V{top}_classes.mk").read_text()
    mk = (Path(obj_dir) / f"V{top}.mk").read_text()
    names = []
    for var in ("VM_GLOBAL_FAST", "VM_GLOBAL_SLOW"):
        m = re.search(var + r" \+= \\\n((?:  \S+ \\\n)*)", classes)
        names += m.group(1).split()[::2] if m else []
    settings = [kv for kv in re.findall(r"^(VM_\w+|VERILATOR_ROOT|PYTHON3|CXX|LINK) = (.*)$",
                                        classes + mk, re.M)
                if kv[0] not in ("VM_PREFIX", "VM_MODPREFIX")]
    cflags = re.search(r"VM_USER_CFLAGS = \\\n((?:  \S+ \\\n)*)", mk)
    text = "\n".join([VERILATOR_VERSION, opt, repr(sorted(settings)),
                      cflags.group(1) if cflags else ""])
    return names, hashlib.sha1(text.encode()).hexdigest()[:16]


def runtime_fetch(cache, obj_dir, top, opt):
    """Copies the runtime objects that an earlier build of the same key compiled into obj_dir
    (each with its dependency file), newer than the makefile, so that make takes them as built.
    Returns the names copied; make compiles the others."""
    names, key = runtime_objects(obj_dir, top, opt)
    src = Path(cache) / key
    copied = []
    now = time.time()
    for n in names:
        files = [f"{n}.o", f"{n}.d"]
        if not all((src / f).exists() for f in files):
            continue
        for f in files:
            shutil.copyfile(src / f, Path(obj_dir) / f)
            os.utime(Path(obj_dir) / f, (now, now))
        copied.append(n)
    return copied


def runtime_store(cache, obj_dir, top, opt):
    """After a build: keeps each of its runtime objects that the cache does not hold yet under
    the build's key (written to a temporary name, then renamed)."""
    names, key = runtime_objects(obj_dir, top, opt)
    dst = Path(cache) / key
    with runtime_lock:
        dst.mkdir(parents=True, exist_ok=True)
        for n in names:
            for ext in ("d", "o"):   # the object last: its presence marks the pair complete
                f = Path(obj_dir) / f"{n}.{ext}"
                if not f.exists() or (dst / f.name).exists():
                    continue
                shutil.copyfile(f, dst / f"{f.name}.tmp")
                os.replace(dst / f"{f.name}.tmp", dst / f.name)


def compile_cpp(obj_dir, top, log, jobs, opt, opt_slow, cache=None):
    """The C++ step of a build: Verilator's makefile with `jobs` compiler processes. The files
    of initial_process_files() go to the makefile's slow list (BUILD_OPT_SLOW, with the slow
    precompiled header). With a cache folder, the runtime library's objects come from an
    earlier build of the same key when there is one (runtime_fetch), else they are compiled
    here and kept for the next builds."""
    cmd = ["make", "-C", str(obj_dir), "-f", f"V{top}.mk", "-j", str(jobs), f"OPT_FAST={opt}",
           f"OPT_SLOW={opt_slow}", f"OPT_GLOBAL={opt}"]
    initial, lists, groups = initial_process_files(obj_dir, top)
    if initial:
        fast, slow = move_initial_to_slow(obj_dir, top, lists, initial, groups)
        cmd += ["VM_CLASSES_FAST=" + " ".join(fast), "VM_CLASSES_SLOW=" + " ".join(slow)]
    reused = runtime_fetch(cache, obj_dir, top, opt) if cache else []
    with open(log, "a") as fh:
        fh.write(f"run_tests: initial-process files compiled at {opt_slow}: "
                 f"{' '.join(initial) or 'none'}\n")
        fh.write(f"run_tests: runtime objects from an earlier build: "
                 f"{' '.join(reused) or 'none'}\n")
        fh.flush()
        code, cpu = run_child(cmd, fh)
    if code == 0 and cache:
        runtime_store(cache, obj_dir, top, opt)
    return code == 0, cpu


def verilator_build(obj_dir, top, file_args, defines, log, jobs, coverage, opt,
                    opt_slow=BUILD_OPT_SLOW, extra=(), cache=None):
    """One whole build (verilate, then compile_cpp) with `jobs` compile slots, for a caller
    that schedules its own builds (dv/mutants/run_mutants.py). Returns (ok, CPU s)."""
    ok, cpu = verilate(obj_dir, top, file_args, defines, log, jobs, coverage, extra)
    if ok:
        ok, cpu_cc = compile_cpp(obj_dir, top, log, jobs, opt, opt_slow, cache)
        cpu += cpu_cc
    return ok, cpu


def run_child(cmd, fh, timeout=None):
    """Runs cmd with its output to fh; returns (exit code, CPU seconds). The CPU time is the
    user + system time of the child and of every descendant it waited for (os.wait4), so a
    build counts Verilator, make and every compiler process. A child still running after
    timeout seconds is killed (exit code -1)."""
    proc = subprocess.Popen(cmd, cwd=ROOT, stdout=fh, stderr=subprocess.STDOUT,
                            start_new_session=True)
    timer = None
    timed_out = threading.Event()
    if timeout:
        def kill():
            timed_out.set()
            try:
                os.killpg(proc.pid, signal.SIGKILL)
            except OSError:
                pass
        timer = threading.Timer(timeout, kill)
        timer.start()
    _, status, ru = os.wait4(proc.pid, 0)
    proc.returncode = os.waitstatus_to_exitcode(status)
    if timer:
        timer.cancel()
    code = -1 if timed_out.is_set() else proc.returncode
    return code, ru.ru_utime + ru.ru_stime


def run_sim(binary, args, log):
    """Runs one simulation. Returns (pass, CPU s, checks): checks maps the name of every
    'CHECK <name> PASSED|FAILED' line of the log to its verdict (False when any line of that
    name says FAILED)."""
    with open(log, "w") as fh:
        code, cpu = run_child([str(binary)] + args, fh, timeout=SIM_TIMEOUT_S)
    if code == -1:
        with open(log, "a") as fh:
            fh.write("\nTEST FAILED: wall-clock time-out\n")
    text = Path(log).read_text(errors="replace")
    lines = text.splitlines()
    passed = any(l.startswith("TEST PASSED") for l in lines)
    failed = any(l.startswith("TEST FAILED") or l.startswith("%Error") for l in lines)
    checks = {}
    for l in lines:
        m = re.match(r"CHECK (\S+) (PASSED|FAILED)", l)
        if m:
            checks[m.group(1)] = checks.get(m.group(1), True) and m.group(2) == "PASSED"
    return code == 0 and passed and not failed, cpu, checks


def parse_tier_line(fields, tier):
    """Splits the fields of a test-list line (after the fixed ones) into the plusargs that are
    part of the test's name and the ones added in the chosen tier. Returns None when the line
    does not run in that tier. '@regress' ends a line that runs only in the full list; '@ci'
    is followed by the plusargs that the CI tier adds to shorten the run."""
    name_args = []
    ci_args = []
    regress_only = False
    in_ci = False
    for f in fields:
        if f == "@regress":
            regress_only = True
        elif f == "@ci":
            in_ci = True
        elif f.startswith("@"):
            sys.exit(f"run_tests: unknown tier tag '{f}' in {' '.join(fields)}")
        elif in_ci:
            ci_args.append(f)
        else:
            name_args.append(f)
    if regress_only and ci_args:
        sys.exit(f"run_tests: '@regress' and '@ci' on one line: {' '.join(fields)}")
    if tier == "ci" and regress_only:
        return None
    return name_args, (ci_args if tier == "ci" else [])


def set_child_subreaper():
    """Orphans of the simulations (the constraint solver that randomize() starts is not
    reaped by the simulator) are adopted by this process, so that their CPU time is counted."""
    try:
        import ctypes
        libc = ctypes.CDLL(None, use_errno=True)
        return libc.prctl(36, 1, 0, 0, 0) == 0   # PR_SET_CHILD_SUBREAPER
    except (OSError, AttributeError):
        return False


def reap_orphans(grace_s=30.0):
    """Reaps the adopted orphans once every build and simulation has ended; returns their
    number and CPU seconds. One still running after grace_s seconds is killed."""
    n = 0
    cpu = 0.0
    t_end = time.monotonic() + grace_s
    killed = False
    while True:
        try:
            pid, _, ru = os.wait4(-1, os.WNOHANG)
        except ChildProcessError:
            break
        if pid == 0:
            if time.monotonic() > t_end and not killed:
                for task in Path("/proc/self/task").iterdir():
                    try:
                        kids = (task / "children").read_text().split()
                    except OSError:
                        kids = []
                    for k in kids:
                        try:
                            os.kill(int(k), signal.SIGKILL)
                        except OSError:
                            pass
                killed = True
            time.sleep(0.1)
            continue
        n += 1
        cpu += ru.ru_utime + ru.ru_stime
    return n, cpu


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("--build", default="build")
    ap.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    ap.add_argument("--only", default="", help="substring filter on test names")
    ap.add_argument("--tier", choices=["ci", "full"], default="full",
                    help="ci: the CI tier of the test lists (lines tagged '@regress' left out, "
                         "'@ci' plusargs added); full: every line as listed (make regress)")
    ap.add_argument("--coverage", action="store_true",
                    help="build with line and branch coverage (--coverage-line)")
    ap.add_argument("--build-workers", type=int, default=2, help="builds at the same time")
    ap.add_argument("--no-build", action="store_true",
                    help="run on the binaries of the last build (none is rebuilt)")
    ap.add_argument("--build-jobs", type=int, default=0,
                    help="slots of one build (default: half of --jobs, at least 2)")
    ap.add_argument("--opt", default=BUILD_OPT,
                    help=f"C++ optimization of the fast-path files (default {BUILD_OPT})")
    ap.add_argument("--verilator-args", default="",
                    help="more Verilator options for every build, for an experiment")
    ap.add_argument("--opt-slow", default=BUILD_OPT_SLOW,
                    help=f"C++ optimization of the __Slow files (default {BUILD_OPT_SLOW})")
    args = ap.parse_args()
    build = (ROOT / args.build).resolve()
    build.mkdir(parents=True, exist_ok=True)
    subreaper = set_child_subreaper()

    known = {}
    kfile = ROOT / "dv/tests/known_issues.txt"
    if kfile.exists():
        for line in kfile.read_text().splitlines():
            line = line.strip()
            if line and not line.startswith("#"):
                name, _, reason = line.partition(" ")
                known[name] = reason.strip()

    builds = []   # (name, obj_dir, top, file_args, defines)
    runs = []     # (test name, build name, binary args)
    run_checks = {}   # test name: the checks of SEPARATE_CHECKS it reports apart
    for udir in sorted((ROOT / "dv/unit").glob("*/")):
        name = udir.name
        if not (udir / "files.f").exists():
            continue
        top = f"tb_{name}"
        bname = f"unit_{name}"
        builds.append((bname, build / bname, top,
                       ["-f", "rtl/ard_rtl.f", "-f", str((udir / "files.f").relative_to(ROOT))], []))
        # dv/unit/<name>/seeds: seeds separated by white space; the seeds of a line that
        # starts with '@regress' run only in the full list (make regress).
        seeds = ["1"]
        if (udir / "seeds").exists():
            seeds = []
            for l in (udir / "seeds").read_text().splitlines():
                f = l.split("#")[0].split()
                if f and f[0] == "@regress":
                    if args.tier == "full":
                        seeds += f[1:]
                elif any(x.startswith("@") for x in f):
                    sys.exit(f"run_tests: tag inside a seed line of {udir.name}/seeds: {l}")
                else:
                    seeds += f
        for s in seeds:
            runs.append((f"unit.{name}.s{s}", bname, [f"+SEED={s}", f"+verilator+seed+{s}",
                                                      "+verilator+rand+reset+2"]))
            run_checks[runs[-1][0]] = SEPARATE_CHECKS.get(f"unit.{name}", [])
    tfile = ROOT / "dv/tests/top_tests.txt"
    used_cfgs = set()
    if tfile.exists():
        for line in tfile.read_text().splitlines():
            line = line.split("#")[0].strip()
            if not line:
                continue
            parts = line.split()
            cfg, test, seed = parts[0], parts[1], parts[2]
            if cfg not in CONFIG_DEFINE:
                sys.exit(f"run_tests: unknown configuration '{cfg}' in {tfile.name}: {line}")
            tier = parse_tier_line(parts[3:], args.tier)
            if tier is None:
                continue
            extra, tier_args = tier
            used_cfgs.add(cfg)
            tname = f"top.{cfg}.{test}.s{seed}" + ("" if not extra else "." + "_".join(
                e.lstrip("+").replace("=", "") for e in extra))
            runs.append((tname, f"top_{cfg}", [f"+TEST={test}", f"+SEED={seed}",
                                               f"+verilator+seed+{seed}",
                                               "+verilator+rand+reset+2"] + extra + tier_args))
            run_checks[tname] = SEPARATE_CHECKS.get(test, [])
    for cfg in sorted(used_cfgs):
        builds.append((f"top_{cfg}", build / f"top_{cfg}", "tb_top",
                       ["-f", CONFIG_RTL.get(cfg, "rtl/ard_rtl.f"), "-f", "dv/tb/files.f"],
                       [CONFIG_DEFINE[cfg]]))
    def result_names(tname):
        return [tname] + [f"{tname}.{c}" for c in run_checks[tname]]

    names = [n for r in runs for n in result_names(r[0])]
    dup = sorted({n for n in names if names.count(n) > 1})
    if dup:
        sys.exit("run_tests: test listed twice: " + ", ".join(dup))

    if args.only:
        runs = [r for r in runs if any(args.only in n for n in result_names(r[0]))]
        needed = {r[1] for r in runs}
        builds = [b for b in builds if b[0] in needed]

    # Run times of the previous runs of this tier (wall s), for the longest-first order.
    times_file = build / f"test_times_{args.tier}.json"
    try:
        prev_times = json.loads(times_file.read_text())
    except (OSError, ValueError):
        prev_times = {}

    # Longest first: the previous run's time, else top-level before unit tests.
    def run_key(run):
        return -prev_times.get(run[0], 1e6 if run[0].startswith("top.") else 1e3)

    runs.sort(key=run_key)
    # Builds: the one that took the most CPU time in the previous run of this folder first (its
    # compile and its longest simulation are the critical path), else BUILD_FIRST, then the
    # other top-level testbenches, then the unit benches in name order.
    try:
        prev_cpu_all = json.loads((build / f"test_cpu_{args.tier}.json").read_text())
    except (OSError, ValueError):
        prev_cpu_all = {}

    def build_key(b):
        if f"build.{b[0]}" in prev_cpu_all:
            return (0, -prev_cpu_all[f"build.{b[0]}"])
        if b[0] in BUILD_FIRST:
            return (1, BUILD_FIRST.index(b[0]))
        return (2 if b[0].startswith("top_") else 3, 0)

    builds.sort(key=build_key)

    cov_dir = build / "coverage"
    cov_dir.mkdir(parents=True, exist_ok=True)
    for run in runs:
        stale = cov_dir / f"{run[0]}.dat"
        if stale.exists():
            stale.unlink()

    # Slots: a simulation takes one of the --jobs slots. A build runs in two steps: Verilator
    # (mostly one thread) holds one slot, then the C++ compile holds build_jobs slots, granted
    # in the order the builds asked for them; while a compile waits for its slots no new
    # simulation starts, so the slots come free. At most --build-workers builds run at once.
    slots = max(1, args.jobs)
    build_jobs = max(1, min(slots, args.build_jobs or max(2, slots // 2)))
    lock = threading.Condition()
    state = {"free": slots, "builds": 0, "compile_queue": []}
    build_ok = {}
    build_time = {}
    build_cpu = {}
    run_time = {}
    run_cpu = {}
    results = {}
    undeclared = []
    pending_builds = list(builds)
    if args.no_build:
        for b in builds:
            build_ok[b[0]] = (b[1] / b[2]).exists()
            build_time[b[0]] = 0.0
            build_cpu[b[0]] = 0.0
        pending_builds = []
    pending_runs = list(runs)
    threads = []
    t_start = time.monotonic()

    def do_build(b):
        t0 = time.monotonic()
        log = build / f"{b[0]}.build.log"
        ok, cpu = verilate(b[1], b[2], b[3], b[4], log, build_jobs, args.coverage,
                           args.verilator_args.split())
        t_verilate = time.monotonic() - t0
        cpu_verilate = cpu
        with lock:
            # Verilator's slot back; the compile asks for build_jobs slots in turn.
            state["free"] += 1
            state["compile_queue"].append(b[0])
            lock.notify_all()
            while ok and not (state["compile_queue"][0] == b[0] and state["free"] >= build_jobs):
                lock.wait()
            state["compile_queue"].remove(b[0])
            if ok:
                state["free"] -= build_jobs
            lock.notify_all()
        compiled = ok
        if compiled:
            ok, cpu_cc = compile_cpp(b[1], b[2], log, build_jobs, args.opt, args.opt_slow,
                                     build / "vlib")
            cpu += cpu_cc
        with lock:
            build_ok[b[0]] = ok
            build_time[b[0]] = time.monotonic() - t0
            build_cpu[b[0]] = cpu
            if compiled:
                state["free"] += build_jobs
            state["builds"] -= 1
            print(f"build {b[0]}: {'ok' if ok else 'FAILED'} in {build_time[b[0]]:.0f} s,"
                  f" CPU {cpu:.0f} s (Verilator {t_verilate:.0f} s, CPU {cpu_verilate:.0f} s;"
                  f" {log})", flush=True)
            lock.notify_all()

    def do_run(run):
        tname, bname, sargs = run
        t0 = time.monotonic()
        log = build / "logs" / f"{tname}.log"
        log.parent.mkdir(parents=True, exist_ok=True)
        cpu = 0.0
        checks = {}
        if not build_ok.get(bname):
            log.write_text("TEST FAILED: build failed\n")
            ok = False
        else:
            b = next(x for x in builds if x[0] == bname)
            cov = cov_dir / f"{tname}.dat"
            ok, cpu, checks = run_sim(b[1] / b[2], sargs + [f"+verilator+coverage+file+{cov}"],
                                      log)
        with lock:
            results[tname] = ok
            for c in run_checks[tname]:
                results[f"{tname}.{c}"] = checks.get(c, False)
            for c in sorted(set(checks) - set(run_checks[tname])):
                undeclared.append(f"{tname} prints a verdict of check '{c}', which "
                                  f"SEPARATE_CHECKS of dv/run_tests.py does not declare")
            run_time[tname] = time.monotonic() - t0
            run_cpu[tname] = cpu
            state["free"] += 1
            print(f"{'pass' if ok else 'fail'} {tname}: {run_time[tname]:.0f} s, CPU {cpu:.0f} s",
                  flush=True)
            lock.notify_all()

    def start(fn, item):
        th = threading.Thread(target=fn, args=(item,))
        threads.append(th)
        th.start()

    with lock:
        while pending_builds or pending_runs:
            started = False
            if (pending_builds and state["builds"] < args.build_workers
                    and state["free"] >= 1 and not state["compile_queue"]):
                b = pending_builds.pop(0)
                state["free"] -= 1
                state["builds"] += 1
                start(do_build, b)
                started = True
            elif state["free"] >= 1 and not state["compile_queue"]:
                ready = [r for r in pending_runs if r[1] in build_ok]
                if ready:
                    r = ready[0]
                    pending_runs.remove(r)
                    state["free"] -= 1
                    start(do_run, r)
                    started = True
            if not started:
                lock.wait()
    for th in threads:
        th.join()
    n_orphans, solver_cpu = reap_orphans()
    wall = time.monotonic() - t_start

    merged = dict(prev_times)
    merged.update(run_time)
    times_file.write_text(json.dumps(merged, indent=1, sort_keys=True) + "\n")
    cpu_file = build / f"test_cpu_{args.tier}.json"
    try:
        prev_cpu = json.loads(cpu_file.read_text())
    except (OSError, ValueError):
        prev_cpu = {}
    prev_cpu.update(run_cpu)
    prev_cpu.update({f"build.{k}": v for k, v in build_cpu.items() if not args.no_build})
    cpu_file.write_text(json.dumps(prev_cpu, indent=1, sort_keys=True) + "\n")
    # Pass/fail of every test run so far (make coverage merges the data of the passing ones).
    res_file = build / "test_results.json"
    try:
        all_results = json.loads(res_file.read_text())
    except (OSError, ValueError):
        all_results = {}
    all_results.update(results)
    res_file.write_text(json.dumps(all_results, indent=1, sort_keys=True) + "\n")

    n_pass = n_fail = 0
    unexpected = list(undeclared)
    # doc/known_issues.rst, the project's one known-issues list, names every entry of
    # dv/tests/known_issues.txt by its runner name in double back-quotes.
    rst_file = ROOT / "doc/known_issues.rst"
    rst = rst_file.read_text() if rst_file.exists() else ""
    for tname in sorted(results):
        ok = results[tname]
        tag = "PASS" if ok else "FAIL"
        note = ""
        if tname in known:
            note = f"  (known issue: {known[tname]})"
            if ok:
                unexpected.append(f"{tname} passes but is listed in dv/tests/known_issues.txt")
            if f"``{tname}``" not in rst:
                unexpected.append(f"{tname} is listed in dv/tests/known_issues.txt but not named"
                                  f" in doc/known_issues.rst")
        elif not ok:
            unexpected.append(f"{tname} failed: see {args.build}/logs/{tname}.log")
        print(f"{tag} {tname}{note}")
        n_pass += ok
        n_fail += not ok
    for u in unexpected:
        print(f"UNEXPECTED: {u}")
    if not results:
        print("no test was run")
        unexpected.append("no tests")
    # The test plan's cover points: every covergroup bin of this run's coverage data.
    sys.path.insert(0, str(ROOT / "dv/cov"))
    import coverage_report
    dats = [cov_dir / f"{t}.dat" for t in sorted(results) if (cov_dir / f"{t}.dat").exists()]
    n_bins, n_bins_hit = coverage_report.print_bins(coverage_report.covergroup_bins(dats))
    print(f"cover bins: {n_bins_hit}/{n_bins} hit over {len(dats)} runs (dv/cov/ard_cov.svh)")
    n_known = sum(1 for t in results if t in known and not results[t])
    print(f"known failing tests (dv/tests/known_issues.txt, doc/known_issues.rst): {n_known}")
    print(f"tier {args.tier}: {len(run_time)} runs ({len(results)} verdicts), "
          f"{len(build_cpu)} builds, jobs {slots}")
    print(f"time: wall {wall:.0f} s; builds " + ", ".join(
        f"{k} {v:.0f} s" for k, v in sorted(build_time.items(), key=lambda kv: -kv[1]))
          + f"; simulation {sum(run_time.values()):.0f} s over {len(run_time)} tests")
    # CPU seconds (user + system of the children): on a shared host the wall times above grow
    # with the load of other users, the CPU times much less, so the budget is judged by them.
    cpu_builds = sum(build_cpu.values())
    cpu_sims = sum(run_cpu.values())
    cpu_total = cpu_builds + cpu_sims + solver_cpu
    print(f"cpu: builds {cpu_builds:.0f} s (" + ", ".join(
        f"{k} {v:.0f}" for k, v in sorted(build_cpu.items(), key=lambda kv: -kv[1]))
          + f"), simulation {cpu_sims:.0f} s over {len(run_cpu)} tests, solver processes "
          + (f"{solver_cpu:.0f} s ({n_orphans} reaped)" if subreaper else "not counted")
          + f", total {cpu_total:.0f} s")
    # Estimate on a host of n cores: the work spread evenly (total / n) or the longest chain of
    # one build (its compile spread over the cores) and its longest simulation, whichever is
    # longer.
    chains = [build_cpu.get(b, 0.0) / 2 + max([run_cpu[t] for t, rb, _ in runs
                                               if rb == b and t in run_cpu] or [0.0])
              for b in {r[1] for r in runs}]
    longest = max(chains or [0.0])
    for n in (2, 8):
        est = max(cpu_total / n, longest)
        print(f"estimate on {n} idle cores: {est / 60:.1f} min (CPU {cpu_total:.0f} s / {n} = "
              f"{cpu_total / n / 60:.1f} min; longest build and test {longest / 60:.1f} min)")
    print("slowest tests (CPU s): " + ", ".join(
        f"{k} {v:.0f}" for k, v in sorted(run_cpu.items(), key=lambda kv: -kv[1])[:12]))
    print(f"{n_pass} passed, {n_fail} failed")
    return 1 if unexpected else 0


if __name__ == "__main__":
    sys.exit(main())
