"""Known failing tests stay in the suite, marked from dv/tests/known_issues.txt."""

from pathlib import Path

import pytest

KNOWN = Path(__file__).with_name("known_issues.txt")


def _known():
    entries = {}
    if KNOWN.exists():
        for line in KNOWN.read_text().splitlines():
            line = line.strip()
            if line and not line.startswith("#"):
                node, _, reason = line.partition(" ")
                entries[node] = reason.strip() or "listed known issue"
    return entries


def pytest_collection_modifyitems(config, items):
    known = _known()
    for item in items:
        rel = item.nodeid.split("dv/tests/")[-1]
        if rel in known:
            item.add_marker(pytest.mark.xfail(reason=known[rel], strict=False))
