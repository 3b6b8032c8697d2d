"""Markers of the top-level tests"""

import pytest

# Runs that leave make test, each with the reason it reports when skipped
SELECTED_ONLY = {
    "capacity": "capacity run on the 1/16-scale or default build, select it with -m capacity",
    "long": "max or default build, whose init sweep takes 262,144 cycles or more, select it with -m long",
    "netlist": "synthesized netlist in place of the RTL, select it with -m netlist (make netlist)",
}


def pytest_configure(config):
    config.addinivalue_line("markers", "capacity: long capacity run, selected only with -m capacity")
    config.addinivalue_line("markers", "long: top-level run of many minutes, selected only with -m long")
    config.addinivalue_line("markers", "netlist: top-level run on a synthesized netlist, selected only with -m netlist")
    config.addinivalue_line("markers", "scale16: 1/16-scale top-level run, which make test-scale16 runs alone")


# Skip a selected-only run unless its marker is named in -m
def pytest_runtest_setup(item):
    selected = item.config.getoption("markexpr") or ""
    for marker, reason in SELECTED_ONLY.items():
        if item.get_closest_marker(marker) and marker not in selected:
            pytest.skip(reason)
