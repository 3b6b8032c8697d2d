"""Shared pieces of the allocator and epoch unit tests"""

import sys
from pathlib import Path

from cocotb.clock import Clock

HERE = Path(__file__).resolve().parent
REPO = HERE.parents[3]
sys.path[:0] = [str(REPO / "dv")]

import apl_sim  # noqa: E402

CLOCK_NS = 2.778

UNIT_SOURCES = [
    "rtl/update/apl_buddy_bitmap.sv",
    "rtl/update/apl_buddy_allocator.sv",
    "rtl/update/apl_epoch_unit.sv",
    "rtl/update/apl_alloc_set.sv",
    "dv/sva/apl_alloc_chk.sv",
    "dv/sva/apl_epoch_unit_chk.sv",
    "dv/sva/apl_alloc_binds.sv",
]


def listed_files():
    """Files already named by the source and checker lists, so that they are not given twice"""
    listed = set()
    for file_list in (REPO / "rtl" / "apl_sources.f", REPO / "dv" / "sva" / "apl_sva.f"):
        if not file_list.exists():
            continue
        for line in file_list.read_text().split():
            if not line.startswith(("-", "+")):
                listed.add((file_list.parent / line).resolve())
    return listed


def sources(*bench_files):
    listed = listed_files()
    files = [name for name in UNIT_SOURCES if (REPO / name).resolve() not in listed]
    return files + [f"dv/tests/unit/alloc/{name}" for name in bench_files]


def run(toplevel, test_module, bench_file, name, build="small", parameters=None, seed=1):
    apl_sim.run(
        toplevel,
        test_module,
        build=build,
        sources=sources(bench_file),
        parameters=parameters,
        seed=seed,
        name=name,
    )


def start_clock(dut):
    Clock(dut.clk, CLOCK_NS, unit="ns").start(start_high=False)


class Watchdog:
    """Fails the test once its cycle budget is spent"""

    def __init__(self, limit):
        self.limit = limit
        self.cycles = 0

    def tick(self):
        self.cycles += 1
        assert self.cycles <= self.limit, f"watchdog: no finish within {self.limit} cycles"
