"""Test order for parallel runs"""

LARGE_BUILDS = ("default", "scale16")


def weight(item):
    """Rank of a test by its expected run time, longest first"""
    path = item.path.as_posix()
    large = any(build in item.name for build in LARGE_BUILDS)
    return ("/top/test_top_" not in path, not large)


# Start the longest runs first, so that with few workers no long run is left to the end. Each
# worker takes two neighbouring tests at the start, so the tests of one model stay together and
# the next worker starts on another model instead of waiting for the first one's build.
def pytest_collection_modifyitems(items):
    items.sort(key=weight)
