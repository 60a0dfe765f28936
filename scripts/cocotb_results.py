#!/usr/bin/env python3
"""Fail unless a cocotb results file exists and every test in it passed."""
import sys
import xml.etree.ElementTree as ET

path = sys.argv[1]
try:
    root = ET.parse(path).getroot()
except (OSError, ET.ParseError) as err:
    print(f"FAIL: no readable results in {path}: {err}")
    sys.exit(1)

passed, failed = 0, []
for case in root.iter("testcase"):
    name = f"{case.get('classname')}.{case.get('name')}"
    if case.find("failure") is not None or case.find("error") is not None:
        failed.append(name)
    elif case.find("skipped") is not None:
        failed.append(name + " (skipped)")
    else:
        passed += 1

for name in failed:
    print(f"FAIL: {name}")
print(f"{passed} passed, {len(failed)} failed")
sys.exit(0 if passed and not failed else 1)
