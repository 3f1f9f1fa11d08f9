#!/usr/bin/env python3
"""Reads each unit's SymbiYosys results and prints one PROOF line per property.

A property passes only if its unit's proof passed and the JUnit report lists it without a
failure; an undecided, failed, errored or missing property fails, and so does a property
labelled in the source that the proof did not contain.
"""
import re
import sys
import xml.etree.ElementTree as ElementTree


def source_labels(path):
    text = open(path, encoding="utf-8").read()
    return re.findall(r"\b(\w+)\s*:\s*assert\b", text)


def sby_option(path, name):
    match = re.search(r"^%s\s+(\S+)" % name, open(path, encoding="utf-8").read(), re.M)
    return match.group(1) if match else None


def main(result_dir, units):
    passed = failed = 0
    for unit in units:
        status_path = "%s/%s/status" % (result_dir, unit)
        try:
            status = open(status_path, encoding="utf-8").read().split()[0]
        except (OSError, IndexError):
            status = "ERROR"
        results = {}
        try:
            suite = ElementTree.parse("%s/%s/%s.xml" % (result_dir, unit, unit)).getroot()
            for case in suite.iter("testcase"):
                if case.get("type") != "ASSERT":
                    continue
                bad = [child.tag for child in case if child.tag in ("failure", "error", "skipped")]
                results[case.get("id")] = bad
        except (OSError, ElementTree.ParseError):
            pass
        labels = source_labels("formal/%s_props.sv" % unit)
        depth = sby_option("formal/%s.sby" % unit, "depth")
        mode = sby_option("formal/%s.sby" % unit, "mode")
        method = "k-induction, depth %s" % depth if mode == "prove" else "%s depth %s" % (mode, depth)
        seconds = "?"
        try:
            log = open("%s/%s/logfile.txt" % (result_dir, unit), encoding="utf-8").read()
            seconds = re.findall(r"Elapsed clock time \[H:MM:SS \(secs\)\]: \S+ \((\d+)\)", log)[-1]
        except (OSError, IndexError):
            pass
        print("FORMAL-UNIT %s %s (%s, %s s)" % (unit, status, method, seconds))
        for name in sorted(set(labels) | set(results)):
            if name not in results:
                reason = "not in the proof"
            elif ("failure" in results[name] or "error" in results[name]) and status == "FAIL":
                reason = "counterexample, trace in %s/%s/engine_0" % (result_dir, unit)
            elif "failure" in results[name] or "error" in results[name]:
                reason = "induction step fails, undecided (%s)" % status
            elif status != "PASS" or results[name]:
                reason = "undecided (%s)" % status
            elif name not in labels:
                reason = "not labelled in the source"
            else:
                reason = None
            if reason is None:
                passed += 1
                print("PROOF %s PASS" % name)
            else:
                failed += 1
                print("PROOF %s FAIL: %s" % (name, reason))
    print("FORMAL: %d properties, %d proved, %d failed" % (passed + failed, passed, failed))
    return 0 if failed == 0 and passed > 0 else 1


if __name__ == "__main__":
    sys.exit(main(sys.argv[1], sys.argv[2:]))
