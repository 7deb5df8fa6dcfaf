import sys
from pathlib import Path

import pytest

from known_failing import KNOWN_FAILING

HERE = Path(__file__).resolve().parent

# the test files import the runner, the model and the testbench library
for path in (HERE.parent, HERE.parent / "model", HERE.parent / "tb"):
    if str(path) not in sys.path:
        sys.path.insert(0, str(path))


def pytest_configure(config):
    config.addinivalue_line("markers", "full_size: runs on the model with N_LINKS = 24")


def pytest_collection_modifyitems(config, items):
    for item in items:
        name = f"{item.path.name}::{item.name}"
        if name in KNOWN_FAILING:
            item.add_marker(pytest.mark.xfail(reason=KNOWN_FAILING[name], strict=False))

    # the full-size entries are the longest, so they start ahead of the other
    # top-level entries; entries of other folders keep their places
    places = [index for index, item in enumerate(items) if item.path.parent == HERE]
    top = [items[index] for index in places]
    top.sort(key=lambda item: item.get_closest_marker("full_size") is None)
    for index, item in zip(places, top):
        items[index] = item
