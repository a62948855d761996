# Tests that are known to fail. They still run and are reported apart.
# The README's known issues give the reason for each.
# system_noisy: one window after the recovery from the black hole falls
# below 0.9, at its own seed, 3, and at others.
KNOWN_FAIL := system_noisy
