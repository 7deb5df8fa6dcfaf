# Top-level tests that fail on the current design, by pytest node name, each
# with its reason. They run in CI as expected failures and stay listed until
# the design is fixed.
KNOWN_FAILING = {
    "test_top.py::test_random_traffic_seed12": (
        "with +verilator+rand+reset+2 seed 12 one packet from link 4 is lost in phase 1 with every "
        "link running while LN_PID_DROP counts 1; not yet traced whether the model misses the "
        "one-data-character discard at the local node or the design drops a longer packet"
    ),
}
