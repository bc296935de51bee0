# =============================================================================
# conftest.py
# Test collection settings
# =============================================================================

import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent
for folder in ("common", "model", "tests"):
    sys.path.insert(0, str(ROOT / folder))


def pytest_addoption(parser):
    parser.addoption("--run-long", action="store_true",
                     help="also run the tests marked long (link-up convergence runs, outside CI)")


def pytest_configure(config):
    config.addinivalue_line("markers", "long: runs of several minutes, selected with --run-long")


def pytest_collection_modifyitems(config, items):
    if config.getoption("--run-long"):
        return
    kept = [item for item in items if "long" not in item.keywords]
    dropped = [item for item in items if "long" in item.keywords]
    if dropped:
        config.hook.pytest_deselected(items=dropped)
        items[:] = kept
