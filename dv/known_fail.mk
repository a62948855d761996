# Tests that are known to fail. They still run and are reported apart.
# The README's known issues give the reason for each.
KNOWN_FAIL := system_noisy system_dead_path \
  top_apply_latency top_random_classes_seed1 top_random_classes_seed2 \
  top_idle_stored_times top_forward_step_traffic top_random_trim_off \
  system_throughput_timers top_release_beyond_horizon
