import sys
from pathlib import Path

import pytest

HERE = Path(__file__).resolve().parent
DV = HERE.parent
TOP = DV.parent / "rtl" / "dcf_top.sv"

if str(DV) not in sys.path:
    sys.path.insert(0, str(DV))


def pytest_collection_modifyitems(config, items):
    if TOP.exists():
        return
    skip = pytest.mark.skip(reason="rtl/dcf_top.sv does not exist yet, so the top level cannot be built")
    for item in items:
        if Path(str(item.fspath)).resolve().parent == HERE:
            item.add_marker(skip)
