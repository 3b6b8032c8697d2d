"""Verilator runner for the cocotb tests"""

import fcntl
import hashlib
import json
import os
import resource
import shutil
import time
from pathlib import Path

from cocotb_tools.runner import Verilator, get_results

ROOT = Path(__file__).resolve().parents[1]
MODELS = ROOT / "build" / "sim" / "models"
COVERAGE = ROOT / "build" / "coverage"

# Drop inherited compiler flags because -march=native miscompiles on some hosts
for flag in ("CFLAGS", "CXXFLAGS"):
    os.environ.pop(flag, None)

# Compile the run-once code at -O0 and the evaluation code at -O1. On the route engine test with
# coverage, -O0 saved 14 s of the 94 s compile and cost 83 s of run time, and -O2 cost 32 s of
# compile to save 5 s of run time. The runner calls make without variables, so they go in through
# MAKEFLAGS.
OPTIMIZE = ["OPT_FAST=-O1", "OPT_SLOW=-O0", "OPT_GLOBAL=-O1"]
os.environ["MAKEFLAGS"] = " ".join([os.environ.get("MAKEFLAGS", ""), *OPTIMIZE]).strip()

# Bound the alias queries of gcc's value numbering, which spends much of the -O1 compile of a
# large flat model walking aliases. This cut the build of the small and 1/16-scale top-level
# models by 15 to 20% of CPU time, and a run on the small model took the same CPU time.
COMPILE_FLAGS = ["-CFLAGS", "--param=sccvn-max-alias-queries-per-access=100"]

# Turn off Verilator's data-flow graph pass. It folds the read-data logic of the ACL table banks
# into single expressions of up to 70,000 lines that repeat each shared term. Without it make test
# on two cores built its models in 36.9 CPU-minutes instead of 41.3, and its runs took 22.5
# CPU-minutes against 21.4.
VERILATOR_FLAGS = ["-fno-dfg"]

# Cache the C++ objects, because most of a model is unchanged between builds and mutants. The
# base directory makes hits independent of where the repository copy sits, and the sloppiness
# lets ccache take the precompiled header that Verilator writes just before the compile.
if shutil.which("ccache") and "OBJCACHE" not in os.environ:
    os.environ["OBJCACHE"] = "ccache"
    os.environ.setdefault("CCACHE_BASEDIR", str(ROOT))
    os.environ.setdefault("CCACHE_NOHASHDIR", "1")
    os.environ.setdefault(
        "CCACHE_SLOPPINESS", "pch_defines,time_macros,include_file_mtime,include_file_ctime"
    )


# Stop a netlist model on a port mismatch with a library wrapper, as the library builds do
NETLIST_PORT_RULES = ("PINMISSING", "PINNOTFOUND", "PINCONNECTEMPTY", "WIDTHEXPAND", "WIDTHTRUNC")
NETLIST_PORT_CHECKS = [f"-W{level}-{rule}" for rule in NETLIST_PORT_RULES for level in ("warn", "error")]


# Keep public only the top level and the signals that dv/verilator.vlt names. The stock runner
# makes every signal public, which multiplies the C++ of a large build several times over.
PUBLIC = ["--public-depth", "1"]


class ModelRunner(Verilator):
    """Verilator runner without --public-flat-rw"""

    def __init__(self, public=PUBLIC):
        super().__init__()
        self.public = public

    def _build_command(self):
        commands = super()._build_command()
        verilate = commands[0]
        position = verilate.index("--public-flat-rw")
        verilate[position : position + 1] = self.public

        # Compile with no more jobs than the cores this process may use, because the runner
        # counts every core of the machine and two workers on two cores would start eight compiles
        cores = len(os.sched_getaffinity(0))
        for command in commands:
            if "-j" in command:
                jobs = command.index("-j") + 1
                command[jobs] = str(min(int(command[jobs]), cores))
        return commands


def model_dir(toplevel, build, sources, parameters, defines, build_args):
    """Folder of the model that every test with the same sources and settings shares"""
    key = json.dumps(
        [toplevel, build, [str(source) for source in sources], parameters, defines, build_args],
        sort_keys=True,
        default=str,
    )
    digest = hashlib.sha1(key.encode()).hexdigest()[:10]
    return MODELS / f"{toplevel}_{build}_{digest}"


def coverage_path(name, testcase):
    """Coverage file of one run, named after the pytest node and the cocotb tests it selects"""
    node = os.environ.get("PYTEST_CURRENT_TEST", "").rsplit(" ", 1)[0]
    digest = hashlib.sha1(json.dumps([node, testcase]).encode()).hexdigest()[:8]
    folder = COVERAGE / "runs"
    folder.mkdir(parents=True, exist_ok=True)
    return folder / f"{name.replace('/', '.')}.{digest}.dat"


class Timer:
    """Wall time and the CPU time of the child processes, which is where builds and runs spend it"""

    def __enter__(self):
        self.wall = time.monotonic()
        self.cpu = self.children_cpu()
        return self

    def __exit__(self, *error):
        self.wall = time.monotonic() - self.wall
        self.cpu = self.children_cpu() - self.cpu

    @staticmethod
    def children_cpu():
        usage = resource.getrusage(resource.RUSAGE_CHILDREN)
        return usage.ru_utime + usage.ru_stime

    def __str__(self):
        return f"{self.wall:.0f} s, {self.cpu:.0f} s CPU"

    def log(self, kind, name):
        """Append a line to build/sim/times.tsv, which make test sums up at its end"""
        with open(ROOT / "build" / "sim" / "times.tsv", "a") as times:
            times.write(f"{kind}\t{name}\t{self.wall:.1f}\t{self.cpu:.1f}\n")


def build_model(runner, build_dir, **options):
    """Build one model under a lock, so that parallel workers never build it twice"""
    build_dir.mkdir(parents=True, exist_ok=True)
    with open(build_dir / "build.lock", "w") as lock:
        try:
            fcntl.flock(lock, fcntl.LOCK_EX | fcntl.LOCK_NB)
        except BlockingIOError:
            print(f"apl_sim: waiting for {build_dir.name}, which another worker is building", flush=True)
            fcntl.flock(lock, fcntl.LOCK_EX)

        # Verilator skips the model when its inputs are unchanged and make then has nothing to do
        with Timer() as timer:
            runner.build(build_dir=build_dir, **options)
        print(f"apl_sim: model {build_dir.name} ready in {timer}", flush=True)
        timer.log("build", build_dir.name)


def run(
    toplevel,
    test_module,
    build="small",
    sources=(),
    parameters=None,
    defines=None,
    seed=1,
    name=None,
    testcase=None,
):
    name = name or f"{test_module}_{build}"
    test_dir = ROOT / "build" / "sim" / name
    test_dir.mkdir(parents=True, exist_ok=True)
    parameters = parameters or {}
    defines = defines or {}

    # Collect file lists and checkers
    # A synthesized netlist takes the place of the RTL through the file list that APL_NETLIST
    # names, which sets its own public signals. The bound checkers stay out, because they name
    # RTL signals that synthesis renames.
    netlist = os.environ.get("APL_NETLIST")
    file_lists = [ROOT / "rtl" / "apl_macros.f"]
    public = PUBLIC
    if netlist:
        file_lists.append(Path(netlist).resolve())
        public = []
    else:
        file_lists.insert(0, ROOT / "rtl" / f"apl_{build}.f")
        checkers = ROOT / "dv" / "sva" / "apl_sva.f"
        if checkers.exists():
            file_lists.append(checkers)
    build_args = []
    for file_list in file_lists:
        build_args += ["-F", str(file_list)]

    # Set compile options
    build_args += [
        "--assert",
        "--x-assign",
        "unique",
        "--x-initial",
        "unique",
        "-Wno-fatal",
        "-Wno-lint",
        "-Wno-style",
        *VERILATOR_FLAGS,
        *COMPILE_FLAGS,
    ]
    if netlist:
        build_args += NETLIST_PORT_CHECKS
    coverage = bool(os.environ.get("APL_COVERAGE"))
    if coverage:
        build_args += ["--coverage-line", "--coverage-user"]

    # A run on a coverage model can leave its counts out of make coverage, so that a later partial
    # run of the same node never replaces the counts of the full one
    record = coverage and not os.environ.get("APL_COVERAGE_DISCARD")

    # Key a netlist model by the dates of its libraries as well, because the model's own make
    # does not link again when only a library changed
    stamps = []
    if netlist:
        for entry in Path(netlist).read_text().split():
            if entry.endswith(".a"):
                stamps.append(f"{entry}@{Path(entry).stat().st_mtime_ns}")

    # Build the model, or reuse the one another test built
    key_args = build_args + OPTIMIZE + public + stamps
    build_dir = model_dir(toplevel, build, sources, parameters, defines, key_args)
    design = f"netlist {netlist}" if netlist else f"{build} build"
    print(f"apl_sim: building {name} ({design}) in {build_dir}", flush=True)
    runner = ModelRunner(public)
    build_model(
        runner,
        build_dir,
        sources=[ROOT / "dv" / "verilator.vlt", *(ROOT / source for source in sources)],
        hdl_toplevel=toplevel,
        build_args=build_args,
        parameters=parameters,
        defines=defines,
        timescale=("1ns", "1ps"),
        waves=False,
    )
    if os.environ.get("APL_SIM_BUILD_ONLY"):
        return

    # List the run before it starts, so that a run that leaves no coverage file is noticed
    if record:
        coverage_file = coverage_path(name, testcase)
        (test_dir / "coverage.dat").unlink(missing_ok=True)
        with open(COVERAGE / "runs.txt", "a") as runs:
            runs.write(f"{coverage_file.name}\n")

    # Run from random initial state
    print(f"apl_sim: running {test_module} with seed {seed} in {test_dir}", flush=True)
    with Timer() as timer:
        results = runner.test(
            test_module=test_module,
            hdl_toplevel=toplevel,
            hdl_toplevel_lang="verilog",
            testcase=testcase,
            seed=seed,
            plusargs=["+verilator+rand+reset+2", f"+verilator+seed+{seed}"],
            build_dir=build_dir,
            test_dir=test_dir,
            results_xml=str(test_dir / "results.xml"),
            waves=False,
        )

    # Keep the coverage of this run under its own name, because some runs share a folder
    if record:
        written = test_dir / "coverage.dat"
        if not written.exists():
            raise AssertionError(f"{name}: the run wrote no coverage file")
        shutil.move(written, coverage_file)
        print(f"apl_sim: coverage of {name} in {coverage_file}", flush=True)

    # Check the results file
    total, failed = get_results(results)
    print(f"apl_sim: {name} ran {total} tests in {timer}, {failed} failed")
    timer.log("run", name)
    if total == 0 or failed:
        raise AssertionError(f"{name}: {failed} of {total} cocotb tests failed")
