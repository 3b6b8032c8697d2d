"""Test order for parallel runs"""

LARGE_BUILDS = ("[default", "[scale16")


def weight(item):
    """Rank of a test by its expected run time, longest first"""
    path = item.path.as_posix()
    if "/top/test_top_" in path:
        return 0
    if any(build in item.nodeid for build in LARGE_BUILDS):
        return 1
    return 2


# Start the longest runs first, so that with few workers no long run is left to the end
def pytest_collection_modifyitems(items):
    items.sort(key=weight)
