"""Top-level tests on a synthesized netlist"""

import os
import sys
import time
from pathlib import Path

HERE = Path(__file__).resolve().parent
sys.path[:0] = [str(HERE)]

import pytest  # noqa: E402
from cocotb_tools.runner import get_results, get_runner  # noqa: E402

import test_top_routes as routes  # noqa: E402


@pytest.mark.netlist
def test_top_netlist_routes():
    netlist = os.environ.get("APL_NETLIST", "")
    if not Path(netlist).is_file():
        raise AssertionError(f"APL_NETLIST does not name a netlist file: {netlist!r}")
    build = os.environ.get("APL_NETLIST_BUILD", "small")
    routes.run(build, ["RouteChurnTest"], f"top_netlist_{build}")


@pytest.mark.netlist
def test_top_netlist_reset():
    netlist = Path(os.environ.get("APL_GATE_NETLIST", ""))
    cells = Path(os.environ.get("FLOW_HOME", "")) / "platforms" / "asap7" / "verilog" / "stdcell"
    if not netlist.is_file():
        raise AssertionError(f"APL_GATE_NETLIST does not name a netlist file: {str(netlist)!r}")
    models = sorted(cells.glob("*RVT*.v")) + [cells / "empty.v"]
    if len(models) < 2 or not models[-1].is_file():
        raise AssertionError(f"no ASAP7 cell models in {cells}")
    root = HERE.parents[2]
    macros = sorted((root / "rtl" / "macros").glob("*.sv"))
    build_dir = root / "build" / "sim" / "netlist_reset"
    build = os.environ.get("APL_NETLIST_BUILD", "small")
    print(f"netlist: compiling {netlist} with {len(models)} cell model files in Icarus", flush=True)
    started = time.monotonic()
    runner = get_runner("icarus")
    runner.build(
        sources=[netlist.resolve(), *models, *macros],
        hdl_toplevel="apl_top",
        build_dir=build_dir,
        timescale=("1ns", "1ps"),
        always=True,
    )
    compiled = time.monotonic()
    print(f"netlist: compiled in {compiled - started:.0f} s, running the {build} build from unknown state", flush=True)
    results = runner.test(
        test_module="netlist_reset",
        hdl_toplevel="apl_top",
        build_dir=build_dir,
        test_dir=build_dir,
        results_xml=str(build_dir / "results.xml"),
        extra_env={"APL_NETLIST_BUILD": build},
    )
    print(f"netlist: run took {time.monotonic() - compiled:.0f} s", flush=True)
    total, failed = get_results(results)
    if total == 0 or failed:
        raise AssertionError(f"reset from unknown state: {failed} of {total} cocotb tests failed")
