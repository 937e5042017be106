#!/usr/bin/env python3
"""Run the tests of dv/tests.list in parallel and judge each run."""
import argparse
import concurrent.futures
import os
import re
import signal
import subprocess
import sys
import time

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import flist  # noqa: E402

FAIL_LINE = re.compile(r"^\s*FAIL\b")


class Test:
    def __init__(self, name, filelist, top, seeds, extra, where):
        self.name = name
        self.filelist = filelist
        self.top = top
        self.seeds = seeds
        self.extra = extra
        self.where = where


def read_tests(path, root):
    tests, problems = [], []
    if not os.path.isfile(os.path.join(root, path)):
        return tests, [f"{path}: not found"]
    with open(os.path.join(root, path)) as handle:
        for number, line in enumerate(handle, 1):
            fields = line.split("#")[0].split()
            if not fields:
                continue
            where = f"{path}:{number}"
            if len(fields) < 4:
                problems.append(f"{where}: expected <name> <filelist> <top> <seeds> [sources]")
                continue
            name, filelist, top, seed_text = fields[:4]
            seeds = seed_text.split(",")
            if not all(re.fullmatch(r"\d+", seed) for seed in seeds):
                problems.append(f"{where}: seeds must be integers separated by commas")
                continue
            if any(test.name == name for test in tests):
                problems.append(f"{where}: test {name} listed twice")
                continue
            tests.append(Test(name, filelist, top, seeds, fields[4:], where))
    if not tests and not problems:
        problems.append(f"{path}: no tests")
    return tests, problems


def read_known(path, root):
    known, problems = {}, []
    if not os.path.isfile(os.path.join(root, path)):
        return known, problems
    with open(os.path.join(root, path)) as handle:
        for number, line in enumerate(handle, 1):
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            fields = line.split(None, 1)
            if len(fields) < 2:
                problems.append(f"{path}:{number}: {fields[0]} has no reason")
                continue
            known[fields[0]] = fields[1]
    return known, problems


def read_pick(path, root, tests):
    """A selection from the list: one test a line, with the one of its seeds to run."""
    picked, problems = {}, []
    if not os.path.isfile(os.path.join(root, path)):
        return picked, [f"{path}: not found"]
    seeds_of = {test.name: test.seeds for test in tests}
    with open(os.path.join(root, path)) as handle:
        for number, line in enumerate(handle, 1):
            fields = line.split("#")[0].split()
            if not fields:
                continue
            where = f"{path}:{number}"
            if len(fields) != 2:
                problems.append(f"{where}: expected <name> <seed>")
            elif fields[0] not in seeds_of:
                problems.append(f"{where}: {fields[0]}: no such test")
            elif fields[1] not in seeds_of[fields[0]]:
                problems.append(f"{where}: seed {fields[1]} is not one of {fields[0]}'s")
            elif fields[0] in picked:
                problems.append(f"{where}: {fields[0]} picked twice")
            else:
                picked[fields[0]] = fields[1]
    return picked, problems


def run(command, log_path, timeout, cwd, mode="w"):
    """Run a shell command into a log; return (exit code or None on time-out, seconds)."""
    start = time.monotonic()
    with open(log_path, mode) as log:
        log.write(f"$ {command}\n")
        log.flush()
        process = subprocess.Popen(command, shell=True, cwd=cwd, stdout=log,
                                   stderr=subprocess.STDOUT, start_new_session=True)
        try:
            code = process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            code = None
            log.write(f"\ntime-out after {timeout} s\n")
    return code, time.monotonic() - start


RANDOM_INIT = "random-init="


def fill(template, test, folder, seed="", random_init="", build=""):
    """Fill a command template. A word random-init=MODULE starts MODULE from random state.
    In a plusarg, {dir} names the test's build folder and {seed} the seed of the run.
    {build} names the folder of the build that the test shares with others."""
    modules = [word[len(RANDOM_INIT):] for word in test.extra if word.startswith(RANDOM_INIT)]
    words = [word.replace("{dir}", folder).replace("{seed}", str(seed or 1))
             if word.startswith("+") else word
             for word in test.extra if not word.startswith(RANDOM_INIT)]
    sources = [word for word in words if not word.startswith("+")]
    plusargs = [word for word in words if word.startswith("+")]
    start = " ".join(random_init.format(module=module, seed=seed or 1) for module in modules)
    return template.format(flist=os.path.join(folder, "files.f"), top=test.top, seed=seed,
                           dir=folder, build=build or folder,
                           extra=" ".join(words + [start]).strip(),
                           sources=" ".join(sources), plusargs=" ".join(plusargs))


def flatten(test, args):
    """Write the test's flat file list; return None or the reason it failed."""
    folder = os.path.join(args.out, test.name)
    os.makedirs(folder, exist_ok=True)
    missing = [path for path in [test.filelist] + test.extra
               if not path.startswith(("+", RANDOM_INIT))
               and not os.path.isfile(os.path.join(args.root, path))]
    if missing:
        return "missing " + " ".join(missing)
    flat = flist.Flat(args.root)
    present = lambda path: os.path.isfile(os.path.join(args.root, path))
    try:
        for path in filter(present, args.prefix):
            flat.read(path)
        for path in filter(present, args.lib):
            flat.read(path, library=True)
        flat.read(test.filelist)
        flat.check()
    except flist.ListError as error:
        return str(error)
    with open(os.path.join(folder, "files.f"), "w") as handle:
        handle.write(flat.text("-v"))
    return None


def build_key(test, args):
    """Tests with the same file list and the same build command share one build."""
    return test.filelist, fill(args.build, test, "") if args.build else test.name


def build(test, args):
    """Build in the test's folder; return None or the reason it failed."""
    folder = os.path.join(args.out, test.name)
    if args.build:
        code, _ = run(fill(args.build, test, folder), os.path.join(folder, "build.log"),
                      args.timeout, args.root)
        if code is None:
            return "build time-out"
        if code != 0:
            return f"does not build, see {folder}/build.log"
    return None


def judge(test, seed, args, builder):
    folder = os.path.join(args.out, test.name)
    log_path = os.path.join(args.out, f"{test.name}.s{seed}.log")
    command = fill(args.run, test, folder, seed, args.random_init,
                   os.path.join(args.out, builder.name))
    code, seconds = run(command, log_path, args.timeout, args.root)
    if code is None:
        return "timeout", f"time-out after {args.timeout} s", seconds, log_path
    with open(log_path, errors="replace") as log:
        lines = log.read().splitlines()
    passed = any(line.strip() == f"PASS {test.top}" for line in lines)
    failed = [line.strip() for line in lines if FAIL_LINE.match(line)]
    if code != 0:
        return "fail", f"exit code {code}", seconds, log_path
    if failed:
        return "fail", failed[0], seconds, log_path
    if not passed:
        return "fail", f"no line 'PASS {test.top}'", seconds, log_path
    return "pass", "", seconds, log_path


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--list", default="dv/tests.list")
    parser.add_argument("--known", default="dv/known_issues.list")
    parser.add_argument("--out", default="build/test")
    parser.add_argument("--root", default=".", help="tree that the paths count from")
    parser.add_argument("--only", action="append", default=[], help="run this test alone")
    parser.add_argument("--pick", help="run only the tests this file names, each on its one seed")
    parser.add_argument("--prefix", action="append", default=[],
                        help="file list put ahead of every test's own, if present")
    parser.add_argument("--lib", action="append", default=[],
                        help="list of library models, if present")
    parser.add_argument("--build", default=os.environ.get("TEST_BUILD", ""),
                        help="command that builds a test once")
    parser.add_argument("--run", default=os.environ.get("TEST_RUN", ""),
                        help="command that runs one seed")
    parser.add_argument("--random-init", default=os.environ.get("TEST_RANDOM_INIT", ""),
                        help="run options that start {module} from random state, seeded by {seed}")
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--build-jobs", type=int, default=0,
                        help="builds at a time, within --jobs (default: as many as --jobs)")
    parser.add_argument("--timeout", type=float, default=600)
    args = parser.parse_args()
    if not args.run:
        print("run_tests: no run command (TEST_RUN)", file=sys.stderr)
        return 2
    args.out = os.path.abspath(args.out)
    args.root = os.path.abspath(args.root)
    os.makedirs(args.out, exist_ok=True)

    tests, problems = read_tests(args.list, args.root)
    known, known_problems = read_known(args.known, args.root)
    problems += known_problems
    if args.only:
        problems = [p for p in problems if p.endswith(": not found")]
        absent = [name for name in args.only if name not in {t.name for t in tests}]
        problems += [f"{name}: no such test" for name in absent]
        tests = [t for t in tests if t.name in args.only]
    if args.pick:
        picked, pick_problems = read_pick(args.pick, args.root, tests)
        problems += pick_problems
        tests = [t for t in tests if t.name in picked]
        for test in tests:
            test.seeds = [picked[test.name]]

    results = []
    groups = {}
    for test in tests:
        reason = flatten(test, args)
        if reason:
            results += [(test, seed, "build", reason, 0.0, "") for seed in test.seeds]
        else:
            groups.setdefault(build_key(test, args), []).append(test)

    # At most --jobs builds and runs at a time, of which at most --build-jobs are builds. A free
    # slot takes the next build while fewer than that run, and otherwise the next run.
    jobs = max(1, args.jobs)
    build_jobs = max(1, min(jobs, args.build_jobs or jobs))
    # The largest designs start first, as their builds take longest, then those with most runs
    def design_size(test):
        with open(os.path.join(args.out, test.name, "files.f")) as handle:
            return sum(1 for _ in handle)

    pending_builds = sorted(groups.values(), key=lambda group: (
        -design_size(group[0]), -sum(len(t.seeds) for t in group)))
    pending_runs = []
    building, running = {}, {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        while pending_builds or pending_runs or building or running:
            while len(building) + len(running) < jobs and (pending_builds or pending_runs):
                if pending_builds and len(building) < build_jobs:
                    group = pending_builds.pop(0)
                    building[pool.submit(build, group[0], args)] = group
                elif pending_runs:
                    test, seed, group = pending_runs.pop(0)
                    running[pool.submit(judge, test, seed, args, group[0])] = (test, seed)
                else:
                    break
            done, _ = concurrent.futures.wait(list(building) + list(running),
                                              return_when=concurrent.futures.FIRST_COMPLETED)
            for future in done:
                if future in building:
                    group = building.pop(future)
                    for test in group:
                        if future.result():
                            results += [(test, seed, "build", future.result(), 0.0, "")
                                        for seed in test.seeds]
                        else:
                            pending_runs += [(test, seed, group) for seed in test.seeds]
                else:
                    results.append(running.pop(future) + future.result())

    order = {test.name: index for index, test in enumerate(tests)}
    results.sort(key=lambda result: (order[result[0].name], int(result[1])))
    passed = failed = known_failed = 0
    rows = []
    for test, seed, status, reason, seconds, log_path in results:
        label = f"{test.name} seed {seed}"
        if status == "pass":
            passed += 1
            note = "  (listed as a known issue)" if test.name in known else ""
            print(f"PASSED  {label}  {seconds:.1f} s{note}")
        elif test.name in known:
            known_failed += 1
            print(f"KNOWN   {label}  {reason}  [{known[test.name]}]")
        else:
            failed += 1
            print(f"FAILED  {label}  {reason}  {os.path.relpath(log_path) if log_path else ''}")
        rows.append(f"{test.name}\t{seed}\t{status}\t{seconds:.1f}\t{reason}")
    for problem in problems:
        failed += 1
        print(f"FAILED  {problem}")

    with open(os.path.join(args.out, "results.tsv"), "w") as handle:
        handle.write("\n".join(rows) + ("\n" if rows else ""))
    summary = f"{known_failed} known failures\n{passed} passed, {failed} failed\n"
    with open(os.path.join(args.out, "summary.txt"), "w") as handle:
        handle.write(summary)
    sys.stdout.write(summary)
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
