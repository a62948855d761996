# Tests that are known to fail. They still run and are reported apart.
# The README's known issues give the reason for each.
KNOWN_FAIL := system_noisy system_dead_path system_random_seed2 system_random_trim_off \
  top_apply_latency top_random_classes_seed1 top_random_classes_seed2 \
  top_idle_stored_times top_forward_step_traffic

# The timeout tracker is not in this tree yet, so no timer fires, no probe
# is sent and rtl/lcc_timer_wheel.v does not exist.
KNOWN_FAIL += top_timer_backoff top_timer_probe_format top_timer_lost_bytes top_timer_late_ack \
  top_timer_recycled_probe top_timer_close_reopen top_timer_parked_timeout top_timer_path_check \
  system_throughput_timers timer_wheel_random timer_wheel_bound timer_wheel_overflow \
  timer_wheel_reopen timer_wheel_small timer_wheel_full_size
