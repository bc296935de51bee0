# =============================================================================
# conftest.py
# Test collection settings
# =============================================================================

import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent
for folder in ("common", "model", "tests"):
    sys.path.insert(0, str(ROOT / folder))

# Cases that run for minutes are handed out first, so that with --dist load no
# worker starts one of them after the short cases have run out.
LONG_FIRST = (
    "test_link.py::test_link_up",
    "test_formal_decoder.py::test_proof[acs_bound-edge_bounds]",
    "test_formal_decoder.py::test_proof[acs_bound-reach_bounds]",
)


def pytest_configure(config):
    config.addinivalue_line("markers", "link_long: back-to-back link runs left to make link")
    config.addinivalue_line("markers", "regress: long cases left to make regress")


def pytest_collection_modifyitems(config, items):
    def rank(item):
        return 0 if any(item.nodeid.split("/")[-1].startswith(name) for name in LONG_FIRST) else 1
    items.sort(key=rank)
