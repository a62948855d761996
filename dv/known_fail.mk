# Tests that are known to fail. They still run and are reported apart.
# The README's known issues give the reason for each.
# system_noisy: one window after the recovery from the black hole falls
# below 0.9, at its own seed, 3, and at others.
# system_throughput_one_bank takes fewer than 0.95 grants a cycle with 84 of
# its 256 open connections on one bank.
KNOWN_FAIL := system_noisy system_throughput_one_bank
