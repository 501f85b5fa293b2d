#!/usr/bin/env python3
import sys
from pathlib import Path


def main():
    results, known_path = Path(sys.argv[1]), Path(sys.argv[2])
    known = {}
    for line in known_path.read_text().splitlines() if known_path.exists() else []:
        name, _, reason = line.strip().partition(" ")
        if name and not name.startswith("#"):
            if not reason.strip():
                sys.exit(f"ERROR: {known_path}: {name} is listed without a reason")
            known[name] = reason.strip()
    verdicts = {str(path.relative_to(results))[:-len(".result")]: path.read_text().strip()
                for path in results.rglob("*.result")}
    passed = [test for test, verdict in verdicts.items() if verdict == "PASS"]
    failed = sorted(test for test, verdict in verdicts.items() if verdict != "PASS" and test not in known)
    known_failed = sorted(test for test, verdict in verdicts.items() if verdict != "PASS" and test in known)
    for test in failed:
        print("FAILED " + test)
    for test in known_failed:
        print("KNOWN ISSUE " + test + ": " + known[test])
    for test in sorted(set(known) & set(passed)):
        print("NOTE " + test + " is listed as a known issue but passed")
    print("%d known issues failed as listed" % len(known_failed))
    print("%d passed, %d failed" % (len(passed), len(failed)))
    if failed or not passed:
        sys.exit(1)


if __name__ == "__main__":
    main()
