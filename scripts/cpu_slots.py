"""Processor slots shared by the test runner and the fault runner.

A slot is one lock file in a folder, held with flock while a job runs. The
test runner (scripts/run_tests.py) and the fault runner (scripts/mutants.py)
take their slots from the same folder when make ci runs them side by side, so
that together they keep one simulation per core. The test runner asks for a
free slot more often than the fault runner, so a freed slot goes to the next
test first and the fault rows fill the cores that the tests leave idle.
"""

import contextlib
import fcntl
import os
import time

# While this file is in the slots folder, tests are still waiting to start and
# the fault runner takes no slot. make ci writes it before it starts the test
# runner and the fault runner; the test runner removes it once every test has
# a slot, and at its end whatever happened.
TESTS_QUEUED = "tests_queued"


def tests_queued(directory):
    return bool(directory) and os.path.exists(os.path.join(directory, TESTS_QUEUED))


def clear_tests_queued(directory):
    if directory:
        try:
            os.remove(os.path.join(directory, TESTS_QUEUED))
        except FileNotFoundError:
            pass


@contextlib.contextmanager
def slot(directory, count, poll=0.2, after_tests=False):
    """Hold one of 'count' slots of 'directory' (no folder: no limit).

    after_tests: wait while tests are queued (the fault runner)."""
    if not directory:
        yield None
        return
    os.makedirs(directory, exist_ok=True)
    while True:
        if after_tests and tests_queued(directory):
            time.sleep(poll)
            continue
        for index in range(max(1, count)):
            handle = open(os.path.join(directory, f"slot{index}"), "a")
            try:
                fcntl.flock(handle, fcntl.LOCK_EX | fcntl.LOCK_NB)
            except BlockingIOError:
                handle.close()
                continue
            try:
                yield index
            finally:
                handle.close()
            return
        time.sleep(poll)
