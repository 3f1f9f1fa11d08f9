#!/usr/bin/env python3
"""Reads each unit's SymbiYosys results and prints one PROOF line per property.

A property passes only if its unit's proof passed and the proof lists it without a failure; an
undecided, failed, errored or missing property fails, and so does a property labelled in the
source that the proof did not contain. smtbmc lists each assertion in the JUnit report; PDR
(abc pdr) proves the conjunction of the model's assertions, which the model's witness map
(model/design_aiger.ywa) names, so on a PASS each of them is proved.
"""
import json
import re
import sys
import xml.etree.ElementTree as ElementTree


def source_labels(path):
    text = open(path, encoding="utf-8").read()
    return re.findall(r"\b(\w+)\s*:\s*assert\b", text)


def sby_option(path, name):
    match = re.search(r"^%s\s+(\S+)" % name, open(path, encoding="utf-8").read(), re.M)
    return match.group(1) if match else None


def sby_engine(path):
    text = open(path, encoding="utf-8").read()
    match = re.search(r"^\[engines\]\s*\n\s*([^\n]+)", text, re.M)
    return match.group(1).strip() if match else "?"


def pdr_results(result_dir, unit, status, log):
    """Every assertion of the AIG model, proved together by PDR: all proved on PASS; otherwise
    the ones the log names as failed have a counterexample and the rest are undecided."""
    try:
        model = json.load(open("%s/%s/model/design_aiger.ywa" % (result_dir, unit), encoding="utf-8"))
    except (OSError, ValueError):
        return {}
    names = [path[-1].lstrip("\\") for path in model.get("asserts", []) if path]
    failed = set(re.findall(r"failed assertion \S*?\.(\w+) at", log))
    if status == "PASS":
        return {name: [] for name in names}
    return {name: (["failure"] if name in failed else ["skipped"]) for name in names}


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
        seconds = "?"
        log = ""
        try:
            log = open("%s/%s/logfile.txt" % (result_dir, unit), encoding="utf-8").read()
            seconds = re.findall(r"Elapsed clock time \[H:MM:SS \(secs\)\]: \S+ \((\d+)\)", log)[-1]
        except (OSError, IndexError):
            pass
        engine = sby_engine("formal/%s.sby" % unit)
        if "pdr" in engine.split():
            method = "PDR, unbounded"
            if not results:
                results = pdr_results(result_dir, unit, status, log)
        elif mode == "prove":
            method = "k-induction, depth %s, %s" % (depth, engine.split()[-1])
        else:
            method = "%s depth %s" % (mode, depth)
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
