"""Verilator runner for the cocotb tests"""

import os
from pathlib import Path

from cocotb_tools.runner import get_results, get_runner

ROOT = Path(__file__).resolve().parents[1]

# Drop inherited compiler flags because -march=native miscompiles on some hosts
for flag in ("CFLAGS", "CXXFLAGS"):
    os.environ.pop(flag, None)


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
    build_dir = ROOT / "build" / "sim" / name

    # Collect file lists and checkers
    file_lists = [ROOT / "rtl" / f"apl_{build}.f", ROOT / "rtl" / "apl_macros.f"]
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
        "-CFLAGS",
        "-O1",
    ]
    if os.environ.get("APL_COVERAGE"):
        build_args += ["--coverage-line", "--coverage-user"]

    # Build the model
    print(f"apl_sim: building {name} ({build} build) in {build_dir}")
    runner = get_runner("verilator")
    runner.build(
        sources=[ROOT / "dv" / "verilator.vlt", *(ROOT / source for source in sources)],
        hdl_toplevel=toplevel,
        build_args=build_args,
        parameters=parameters or {},
        defines=defines or {},
        build_dir=build_dir,
        timescale=("1ns", "1ps"),
        waves=False,
    )
    if os.environ.get("APL_SIM_BUILD_ONLY"):
        return

    # Run from random initial state
    print(f"apl_sim: running {test_module} with seed {seed}")
    results = runner.test(
        test_module=test_module,
        hdl_toplevel=toplevel,
        hdl_toplevel_lang="verilog",
        testcase=testcase,
        seed=seed,
        plusargs=["+verilator+rand+reset+2", f"+verilator+seed+{seed}"],
        build_dir=build_dir,
        test_dir=build_dir,
        results_xml=str(build_dir / "results.xml"),
        waves=False,
    )

    # Check the results file
    total, failed = get_results(results)
    print(f"apl_sim: {name} ran {total} tests, {failed} failed")
    if total == 0 or failed:
        raise AssertionError(f"{name}: {failed} of {total} cocotb tests failed")
