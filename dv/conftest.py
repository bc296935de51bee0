# =============================================================================
# conftest.py
# Test collection settings
# =============================================================================

import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent
for folder in ("common", "model", "tests"):
    sys.path.insert(0, str(ROOT / folder))


def pytest_configure(config):
    config.addinivalue_line("markers", "link_long: back-to-back link runs left to make link")
    config.addinivalue_line("markers", "regress: long top-level runs left to make regress")
