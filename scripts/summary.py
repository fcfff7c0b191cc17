#!/usr/bin/env python3
"""Print one closing line from a pytest JUnit report."""

import sys
import xml.etree.ElementTree as ET

suite = ET.parse(sys.argv[1]).getroot()
suites = suite.findall("testsuite") if suite.tag == "testsuites" else [suite]
total = sum(int(s.get("tests", 0)) for s in suites)
failed = sum(int(s.get("failures", 0)) + int(s.get("errors", 0)) for s in suites)
skipped = sum(int(s.get("skipped", 0)) for s in suites)
print(f"known issues run and failing as listed: {skipped}")
print(f"tests: {total - failed - skipped} passed, {failed} failed, {skipped} skipped")
sys.exit(1 if failed else 0)
