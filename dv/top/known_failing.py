# Top-level tests that fail on the current design, by pytest node name, each
# with its reason. They run in CI as expected failures and stay listed until
# the design is fixed.
KNOWN_FAILING = {}
