"""Run every check_* function of dv/model/tests/*.py and report."""
import glob
import importlib.util
import os
import sys
import time
import traceback

TEST_DIR = os.path.join(os.path.dirname(os.path.dirname(os.path.abspath(__file__))), "tests")


def main(argv=None):
    selected = set((argv if argv is not None else sys.argv[1:]))
    failures = 0
    count = 0
    for path in sorted(glob.glob(os.path.join(TEST_DIR, "test_*.py"))):
        spec = importlib.util.spec_from_file_location(os.path.basename(path)[:-3], path)
        module = importlib.util.module_from_spec(spec)
        spec.loader.exec_module(module)
        for name in sorted(dir(module)):
            if not name.startswith("check_") or (selected and name not in selected):
                continue
            count += 1
            start = time.time()
            try:
                getattr(module, name)()
                print("PASS  %s (%.1f s)" % (name, time.time() - start))
            except Exception:
                failures += 1
                print("FAIL  %s" % name)
                traceback.print_exc()
    if count == 0:
        print("TEST FAILED: no checks found")
        return 1
    print("%d checks, %d failed" % (count, failures))
    print("TEST PASSED" if failures == 0 else "TEST FAILED")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
