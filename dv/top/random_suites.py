"""Which suite runs each random top-level test."""

import test_top_random

# The longest tests get suites of their own so that they run in parallel.
# Every test not named here runs in top_random.
SUITE_OF = {
    "test_random_bus_errors": "top_random_bus",
    "test_random_frame_errors": "top_random_frames",
}


def tests_for(suite):
    tests = {name: value for name, value in vars(test_top_random).items()
             if name.startswith("test_") and SUITE_OF.get(name, "top_random") == suite}
    if not tests:
        raise RuntimeError(f"no random top-level test is assigned to suite {suite}")
    return tests
