"""Build and run helpers for the primitive unit tests."""

import os
from pathlib import Path

from cocotb.clock import Clock
from cocotb_tools.runner import get_runner

REPO = Path(__file__).resolve().parents[4]
TEST_DIR = Path(__file__).resolve().parent
BUILD_ROOT = REPO / "build" / "prim"
VERILATOR_CONFIG = REPO / "dv" / "verilator.vlt"
SIM_SEED = 1729

# Drop inherited compiler flags, which may carry -march=native
for flag in ("CFLAGS", "CXXFLAGS"):
    os.environ.pop(flag, None)

COMMON = REPO / "rtl" / "common"
MACROS = sorted((REPO / "rtl" / "macros").glob("*.sv"))
CHECKERS = [
    REPO / "dv" / "sva" / "apl_handshake_chk.sv",
    REPO / "dv" / "sva" / "apl_fifo_chk.sv",
    REPO / "dv" / "sva" / "apl_ram_queue_chk.sv",
    REPO / "dv" / "sva" / "apl_prim_binds.sv",
]


def rtl(*names):
    """Paths of rtl/common modules by name."""
    return [COMMON / f"{name}.sv" for name in names]


def run(toplevel, sources, test_module, name, parameters=None, testcase=None, extra_env=None):
    """Build one configuration with assertions on and run its cocotb tests."""
    build_dir = BUILD_ROOT / name
    runner = get_runner("verilator")
    print(f"building {toplevel} {parameters or {}} in {build_dir}", flush=True)
    runner.build(
        sources=[VERILATOR_CONFIG, *sources],
        hdl_toplevel=toplevel,
        parameters=parameters or {},
        build_dir=build_dir,
        build_args=[
            "-Wall",
            "--assert",
            "--x-assign",
            "unique",
            "--x-initial",
            "unique",
            "-CFLAGS",
            "-O0",
        ],
        always=True,
    )
    if os.environ.get("APL_SIM_BUILD_ONLY"):
        return
    runner.test(
        hdl_toplevel=toplevel,
        test_module=test_module,
        build_dir=build_dir,
        test_dir=build_dir,
        testcase=testcase,
        seed=SIM_SEED,
        extra_env=extra_env or {},
        plusargs=["+verilator+rand+reset+2", f"+verilator+seed+{SIM_SEED}"],
    )


def start_clock(dut):
    """Run a 10 ns clock on dut.clk, rising first at 5 ns."""
    Clock(dut.clk, 10, unit="ns").start(start_high=False)


class Watchdog:
    """Fails the test once a cycle budget is spent."""

    def __init__(self, limit):
        self.limit = limit
        self.cycles = 0

    def tick(self):
        self.cycles += 1
        assert self.cycles <= self.limit, f"watchdog: no finish within {self.limit} cycles"


def log(dut, message):
    """Report progress on the test log."""
    dut._log.info(message)

