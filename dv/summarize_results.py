#!/usr/bin/env python3
import os
import sys


def load_known(path):
    known = {}
    if not os.path.exists(path):
        return known
    with open(path, encoding="utf-8") as handle:
        for line in handle:
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            name, _, reason = line.partition(" ")
            if not reason.strip():
                sys.exit(f"ERROR: {path}: {name} is listed without a reason")
            known[name] = reason.strip()
    return known


def main():
    results, known_path = sys.argv[1], sys.argv[2]
    known = load_known(known_path)
    passed, failed, known_failed = [], [], []
    for root, _, files in os.walk(results):
        for name in files:
            if not name.endswith(".result"):
                continue
            path = os.path.join(root, name)
            test = os.path.relpath(path, results)[: -len(".result")]
            with open(path, encoding="utf-8") as handle:
                verdict = handle.read().strip()
            if verdict == "PASS":
                passed.append(test)
            elif test in known:
                known_failed.append(test)
            else:
                failed.append(test)
    for test in sorted(failed):
        print("FAILED " + test)
    for test in sorted(known_failed):
        print("KNOWN ISSUE " + test + ": " + known[test])
    for test in sorted(set(known) & set(passed)):
        print("NOTE " + test + " is listed as a known issue but passed")
    print("%d known issues failed as listed" % len(known_failed))
    print("%d passed, %d failed" % (len(passed), len(failed)))
    if failed or not passed:
        sys.exit(1)


if __name__ == "__main__":
    main()
