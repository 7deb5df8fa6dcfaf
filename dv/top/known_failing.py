# Top-level tests that fail on the current design, by pytest node name, each
# with its reason. They run in CI as expected failures and stay listed until
# the design is fixed.
KNOWN_FAILING = {
    "test_sched.py::test_sync_rise_race": (
        "a fail-open port's grant decided in the last unsynchronized cycle takes effect in "
        "the first synchronized cycle, in slot 0 whose row does not allow the port"
    ),
    "test_sched.py::test_scheduling_on_race": (
        "a grant decided in the cycle before scheduling is turned on takes effect in the "
        "first scheduled cycle, in a slot that allows neither guarded port"
    ),
    "test_sched.py::test_guard_on_race": (
        "a grant decided in the cycle before a port's guard is turned on takes effect in the "
        "first guarded cycle, in a slot that does not allow the port"
    ),
}
