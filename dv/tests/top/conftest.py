"""Print the risk gate delay margin line at the end of a run that measured it."""

import time
from pathlib import Path

MARGIN_FILE = Path(__file__).resolve().parents[3] / "build" / "rg_delay_margin.txt"
_started = time.time()


def pytest_terminal_summary(terminalreporter):
    if MARGIN_FILE.exists() and MARGIN_FILE.stat().st_mtime >= _started:
        terminalreporter.write_sep("-", "risk gate delay")
        terminalreporter.write_line(MARGIN_FILE.read_text().strip())
