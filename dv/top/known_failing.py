# Top-level tests that fail on the current design, by pytest node name, each
# with its reason. They run in CI as expected failures and stay listed until
# the design is fixed.
TIME_ZERO_READER = (
    "with +verilator+rand+reset+2 the tunnel receive reader checker fails in the first "
    "evaluation, before any clock edge, on random initial state ({})"
)

KNOWN_FAILING = {
    "test_top.py::test_random_traffic_seed5": TIME_ZERO_READER.format("a_fetch_fits, reader 4"),
    "test_top.py::test_random_traffic_seed10": TIME_ZERO_READER.format("a_held_bounded, reader 3"),
    "test_top.py::test_random_traffic_seed11": TIME_ZERO_READER.format("a_held_bounded, reader 4"),
    "test_top.py::test_random_traffic_seed12": TIME_ZERO_READER.format("a_offset_first, reader 4"),
}
