# Tests that are known to fail. They still run and are reported apart.
# The README's known issues give the reason for each.
KNOWN_FAIL := system_noisy system_dead_path system_throughput_timers \
  top_random_classes_seed1 top_release_beyond_horizon store_long store_timers
