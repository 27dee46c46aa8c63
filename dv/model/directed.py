# ==============================================================================
# directed.py : runner and lanes of the model's directed checks
# ==============================================================================
"""Runner of the test_ functions of a directed check script, and the sparse
filtered lanes that the checks are written on."""

import numpy as np


def lane(gate, values):
    """Filtered lane of gate bins, zero but for the {bin: value} given."""
    y = np.zeros(gate, dtype=np.int64)
    for index, value in values.items():
        y[index] = value
    return y


def run_tests(namespace, known_issues=None):
    """Runs every test_ function of namespace and prints its outcome. A check
    listed in known_issues (name: reason) is expected to fail, and a listed
    check that passes is reported, so that the list is kept true. Returns the
    exit status."""
    known_issues = known_issues or {}
    tests = [(name, item) for name, item in namespace.items()
             if name.startswith("test_") and callable(item)]
    failed = []
    for name, item in tests:
        try:
            item()
        except AssertionError as error:
            known = known_issues.get(name)
            status = f"known issue ({known})" if known else "FAIL"
            print(f"{name}: {status}: {error}")
            if not known:
                failed.append(name)
            continue
        if name in known_issues:
            print(f"{name}: pass, but listed as a known issue")
            failed.append(name)
        else:
            print(f"{name}: pass")
    print(f"{len(tests)} tests, {len(failed)} unexpected results")
    return 1 if failed else 0
