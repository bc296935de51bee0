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
# worker starts one of them after the short cases have run out. The first
# batch gives every worker two neighbouring cases, so each long case is
# followed by a short one and no two long cases share a worker. The shared
# testbench builds are among them, and the cases that use those builds come
# last, so that no worker waits on a build lock while other cases are left.
LONG_FIRST = (
    "test_link.py::test_link_up",
    "test_formal_decoder.py::test_proof[acs_bound-edge_bounds]",
    "test_formal_decoder.py::test_proof[acs_bound-reach_bounds]",
    "test_builds.py::",
)
SHARED_BUILD_LAST = (
    "test_top.py",
    "test_adapt_top.py",
    "test_monitor_top.py",
    "test_seq_top.py",
    "test_regs_top.py",
    "test_link.py",
)


def pytest_configure(config):
    config.addinivalue_line("markers", "link_long: back-to-back link runs left to make link")
    config.addinivalue_line("markers", "regress: long cases left to make regress")


def pytest_collection_modifyitems(config, items):
    def is_long(item):
        return any(item.nodeid.split("/")[-1].startswith(name) for name in LONG_FIRST)

    def uses_shared_build(item):
        return item.nodeid.split("::")[0].split("/")[-1] in SHARED_BUILD_LAST

    long_cases = [item for item in items if is_long(item)]
    short_cases = [item for item in items if not is_long(item)]
    short_cases.sort(key=uses_shared_build)
    ordered = []
    for item in long_cases:
        ordered.append(item)
        if short_cases:
            ordered.append(short_cases.pop(0))
    items[:] = ordered + short_cases
