import pytest

from known_failing import KNOWN_FAILING


def pytest_configure(config):
    config.addinivalue_line("markers", "full_size: runs on the model with N_LINKS = 24")


def pytest_collection_modifyitems(config, items):
    for item in items:
        name = f"{item.path.name}::{item.name}"
        if name in KNOWN_FAILING:
            item.add_marker(pytest.mark.xfail(reason=KNOWN_FAILING[name], strict=False))
