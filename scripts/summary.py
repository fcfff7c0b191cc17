#!/usr/bin/env python3
"""Print one closing line from a pytest JUnit report."""

import sys
import xml.etree.ElementTree as ET

root = ET.parse(sys.argv[1]).getroot()
passed = failed = known = skipped = 0
for case in root.iter("testcase"):
    skip = case.find("skipped")
    if case.find("failure") is not None or case.find("error") is not None:
        failed += 1
    elif skip is not None and skip.get("type") == "pytest.xfail":
        known += 1
    elif skip is not None:
        skipped += 1
    else:
        passed += 1

# Known issues are expected failures. Any other skip, or no test at all, fails the run.
print(f"known issues run and failing as listed: {known}")
if skipped:
    print(f"tests skipped without a listed known issue: {skipped}")
if not passed + failed + known:
    print("no test ran")
print(f"tests: {passed} passed, {failed} failed, {skipped} skipped")
sys.exit(1 if failed or skipped or not passed + failed + known else 0)
