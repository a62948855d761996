# Tests that are known to fail. They still run and are reported apart.
# The README's known issues give the reason for each.
# system_noisy passes at its own seed, 3, but at SEED=4 and SEED=6 one
# window after the recovery from the black hole falls below 0.9.
# system_throughput_banks takes fewer than 0.95 feedback events a cycle
# with the open connections crowded onto two store banks.
# system_throughput_skew takes fewer than 0.95 feedback events a cycle with
# 256 open connections, 29% of them on each of banks 0 and 2.
KNOWN_FAIL := system_noisy system_throughput_banks system_throughput_skew
