"""Markers of the top-level tests"""


def pytest_configure(config):
    config.addinivalue_line("markers", "capacity: long capacity run, selected only with -m capacity")
    config.addinivalue_line("markers", "long: top-level run of many minutes, selected only with -m long")
