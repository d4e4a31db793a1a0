#!/usr/bin/env python3
"""Reads the results of the named tests and prints the closing count."""

import argparse
import pathlib
import sys


def read_known_failing(path):
    known = {}
    if not path.exists():
        return known
    for line in path.read_text().splitlines():
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        name, _, reason = line.partition(" ")
        known[name] = reason.strip()
    return known


def verdict(test_dir):
    result = test_dir / "result"
    log = test_dir / "log"
    if not result.exists():
        return False, "no result"
    if not log.exists():
        return False, "no log"
    status = result.read_text().strip()
    if status != "exit=0":
        return False, status
    lines = [line.strip() for line in log.read_text(errors="replace").splitlines()]
    if "TEST PASSED" not in lines:
        return False, "no TEST PASSED line"
    return True, ""


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="build/test", type=pathlib.Path)
    parser.add_argument("--known", default="dv/known_failing.txt", type=pathlib.Path)
    parser.add_argument("tests", nargs="*")
    args = parser.parse_args()

    known = read_known_failing(args.known)
    passed = failed = known_failed = 0
    for name in args.tests:
        ok, why = verdict(args.build / name)
        if name in known:
            if ok:
                print(f"PASS (known failing, now passes)  {name}")
                passed += 1
            else:
                print(f"known failing  {name}  ({known[name]}; {why})")
                known_failed += 1
        elif ok:
            print(f"PASS  {name}")
            passed += 1
        else:
            print(f"FAIL  {name}  ({why}, see {args.build / name / 'log'})")
            failed += 1

    # known-failing tests are counted apart so that they do not fail the run
    if known_failed:
        print(f"{known_failed} known failing")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed or not args.tests else 0


if __name__ == "__main__":
    sys.exit(main())
