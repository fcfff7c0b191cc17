"""Known failing tests stay in the suite, marked from dv/tests/known_issues.txt."""

import time
from pathlib import Path

import pytest
import pytest_timeout  # noqa: F401  the wall-clock limits below need the plugin

KNOWN = Path(__file__).with_name("known_issues.txt")
DELAY_MARGIN = Path(__file__).resolve().parents[2] / "build" / "rg_delay_margin.txt"
STARTED = time.time()

# Wall-clock limits per test in seconds, the simulator build and its lock included. A hang
# outside simulated time then fails its own test instead of the whole run. The long tests
# took up to 160 s with two workers on a loaded machine, without coverage.
TEST_LIMIT = 900
LONG_LIMIT = 1800
LONG_TESTS = {
    "test_rg_random",
    "test_random_line_rate",
    "test_latency_sweep",
    "test_rg_delay_worst",
    "test_rg_delay_short_late",
}


def _known():
    entries = {}
    if KNOWN.exists():
        for line in KNOWN.read_text().splitlines():
            line = line.strip()
            if line and not line.startswith("#"):
                node, _, reason = line.partition(" ")
                entries[node] = reason.strip() or "listed known issue"
    return entries


def pytest_configure(config):
    config.addinivalue_line("markers", f"long: a long test, limited to {LONG_LIMIT} s")


def pytest_collection_modifyitems(config, items):
    known = _known()
    for item in items:
        rel = item.nodeid.split("dv/tests/")[-1]
        if rel in known:
            item.add_marker(pytest.mark.xfail(reason=known[rel], strict=False))
        if getattr(item, "originalname", item.name) in LONG_TESTS:
            item.add_marker(pytest.mark.long)
        _limit(config, item)
    items[:] = _interleave(items)


def _limit(config, item):
    """Give the test its wall-clock limit unless it or the command line sets one."""
    if item.get_closest_marker("timeout") or config.getoption("timeout") is not None:
        return
    limit = LONG_LIMIT if item.get_closest_marker("long") else TEST_LIMIT
    item.add_marker(pytest.mark.timeout(limit, method="signal"))


def _interleave(items):
    """Take one test from each module in turn, the top-level modules counting as one.

    Parallel workers then start on different modules, so they build different
    simulators at once instead of waiting on the lock of the same build.
    """
    groups = {}
    for item in items:
        module = item.nodeid.split("::")[0]
        key = "top" if "/top/" in module else module
        groups.setdefault(key, []).append(item)
    order = []
    queues = list(groups.values())
    while queues:
        order += [queue.pop(0) for queue in queues]
        queues = [queue for queue in queues if queue]
    return order


def pytest_terminal_summary(terminalreporter):
    """Show the risk gate delay margin when this run measured it."""
    if DELAY_MARGIN.exists() and DELAY_MARGIN.stat().st_mtime >= STARTED:
        terminalreporter.write_sep("-", "risk gate delay")
        terminalreporter.write_line(DELAY_MARGIN.read_text().strip())
