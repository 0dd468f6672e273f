"""Which suite runs each test of a module that is split over several suites."""

import importlib
from pathlib import Path

DV = Path(__file__).resolve().parent

# The suite that runs every test of the module not named in SUITE_OF
HOME = {
    "test_top_random": "top_random",
    "test_top_soft": "top_soft",
    "test_rob": "rob",
    "test_engine": "engine",
}

# The longest tests get suites of their own so that they run in parallel
SUITE_OF = {
    "test_top_random": {
        "test_random_bus_errors": "top_random_bus",
        "test_random_frame_errors": "top_random_frames",
        "test_random_timeout_between_copies": "top_random_timeout",
    },
    "test_top_soft": {
        "test_soft_engine_faults": "top_soft_faults",
        "test_never_pass_wrong_word": "top_soft_wrong_word",
    },
    # test_ext_class_order stays in rob, where the mutant table runs it
    "test_rob": {
        "test_ext_random": "rob_ext",
        "test_ext_address_carry": "rob_ext",
        "test_ext_slverr": "rob_ext",
        "test_ext_record_slverr_restart": "rob_ext",
        "test_ext_window": "rob_ext",
        "test_ext_backpressure": "rob_ext",
        "test_ext_parity_error": "rob_ext",
        "test_ext_line_rate": "rob_ext",
        "test_ext_passes_held_data": "rob_ext",
        "test_flush_under_traffic": "rob_flush",
        "test_flush_halted_output": "rob_flush",
    },
    "test_engine": {
        "test_abort": "engine_faults",
        "test_abort_in_solver": "engine_faults",
        "test_abort_in_rows": "engine_faults",
        "test_parity_retention": "engine_faults",
        "test_parity_engine_ram": "engine_faults",
        "test_parity_word_ram": "engine_faults",
        "test_ext_parity": "engine_faults",
        "test_ext_abort": "engine_faults",
    },
}


def tests_for(module_name, suite):
    """The tests of module_name that suite runs.

    A table entry that names no test of the module, or a suite without a
    suite.py, stops every suite of the module, because its test would
    otherwise run nowhere.
    """
    module = importlib.import_module(module_name)
    tests = {name: value for name, value in vars(module).items() if name.startswith("test_")}
    home = HOME[module_name]
    moved = SUITE_OF.get(module_name, {})
    missing = sorted(set(moved) - set(tests))
    if missing:
        raise RuntimeError(f"dv/split_suites.py names {', '.join(missing)}, not tests of {module_name}")
    suites = {path.parent.name for path in DV.rglob("suite.py")}
    unknown = sorted({home, *moved.values()} - suites)
    if unknown:
        raise RuntimeError(f"dv/split_suites.py sends tests of {module_name} to {', '.join(unknown)}, "
                           f"which have no suite.py")
    chosen = {name: value for name, value in tests.items() if moved.get(name, home) == suite}
    if not chosen:
        raise RuntimeError(f"no test of {module_name} is assigned to suite {suite}")
    return chosen
