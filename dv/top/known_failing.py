# Top-level tests that fail on the current design, by pytest node name, each
# with its reason. They run in CI as expected failures and stay listed until
# the design is fixed.
KNOWN_FAILING = {
    "test_top.py::test_random_traffic_seed12": (
        "with +verilator+rand+reset+2 seed 12 one packet from link 4 is lost in phase 1 with every "
        "link running, and LN_PID_DROP counts 1 although the test sends nothing the protocol map "
        "should drop; not yet decided whether the map's initial contents or the design is at fault"
    ),
}
