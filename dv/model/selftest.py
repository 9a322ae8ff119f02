#!/usr/bin/env python3
"""Runs the model's own tests in dv/model/tests (plain asserts)."""

import importlib
import os
import sys
import traceback

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)
sys.path.insert(0, os.path.join(HERE, "tests"))


def main():
    names = sorted(f[:-3] for f in os.listdir(os.path.join(HERE, "tests"))
                   if f.startswith("test_") and f.endswith(".py"))
    if not names:
        print("SELFTEST FAILED: no test modules found")
        return 1
    passed = failed = 0
    for name in names:
        module = importlib.import_module(name)
        for attr in sorted(dir(module)):
            if not attr.startswith("test_"):
                continue
            try:
                getattr(module, attr)()
            except Exception:
                failed += 1
                print(f"FAIL {name}.{attr}")
                traceback.print_exc()
            else:
                passed += 1
                print(f"ok   {name}.{attr}")
    print(f"{passed} passed, {failed} failed")
    print("SELFTEST PASSED" if failed == 0 and passed else "SELFTEST FAILED")
    return 0 if failed == 0 and passed else 1


if __name__ == "__main__":
    sys.exit(main())
