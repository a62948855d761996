# Tests that are known to fail. They still run and are reported apart.
# The README's known issues give the reason for each.
KNOWN_FAIL := system_noisy top_timer_lossless_rates
