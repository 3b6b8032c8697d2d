"""Test order for parallel runs"""

LARGE_BUILDS = ("default", "scale16")
SELECTED_ONLY = ("capacity", "long", "netlist")

# The 1,024-VRF build sweeps 524,288 root words after reset, which makes it the longest single run
LONGEST = ("small_vrf1024",)


def build_of(item):
    return next((build for build in LARGE_BUILDS if build in item.name), "small")


def skipped(item):
    """A selected-only run that this session will skip"""
    selected = item.config.getoption("markexpr") or ""
    return any(item.get_closest_marker(marker) and marker not in selected for marker in SELECTED_ONLY)


# Start the longest runs first, so that with few workers no long run is left to the end. A worker
# takes two neighbouring tests at the start, so the first two top-level tests of each build stay
# together and share one model build. A third one waits until the large unit tests are handed out,
# because it would otherwise wait idle for the model that another worker is still building.
# Runs that will be skipped go last, because one at the head would split those pairs.
def pytest_collection_modifyitems(items):
    seen = {}
    ranks = {}
    for item in items:
        build = build_of(item)
        if skipped(item):
            ranks[item.nodeid] = (4, False)
        elif any(name in item.name for name in LONGEST):
            ranks[item.nodeid] = (-1, False)
        elif "/top/test_top_" in item.path.as_posix():
            seen[build] = seen.get(build, 0) + 1
            ranks[item.nodeid] = (0, build == "small") if seen[build] <= 2 else (2, False)
        else:
            ranks[item.nodeid] = (1 if build != "small" else 3, False)
    items.sort(key=lambda item: ranks[item.nodeid])
