# Ordering, random and store corner-case tests on the top-level harness.
# $(call lcc_order_test,NAME,TEST_CLASS,PLUSARGS,DEFINES)
define lcc_order_test
$(call lcc_harness_test,$(1),$(2),$(3),$(4))
endef

$(eval $(call lcc_order_test,top_pending_same_length,pending_same_length,,))
$(eval $(call lcc_order_test,top_pending_equal_lengths,pending_equal_lengths,,))
$(eval $(call lcc_order_test,top_apply_held_arrivals,apply_held_arrivals,,))
$(eval $(call lcc_order_test,top_close_arrival_race,close_arrival_race,,))
$(eval $(call lcc_order_test,top_close_held_arrival,close_held_arrival,,))
$(eval $(call lcc_order_test,top_close_flush_reopen,close_flush_reopen,,))
$(eval $(call lcc_order_test,top_random_classes_seed1,random_classes,+SEED=21,))
$(eval $(call lcc_order_test,top_random_classes_seed2,random_classes,+SEED=22,))
$(eval $(call lcc_order_test,top_release_beyond_horizon,release_beyond_horizon,,))
# Engine time follows time_ns at most 8 ns a cycle, so this test runs about
# 8.4 million cycles to reach its release 67.5 ms ahead, longer than the
# default time-out allows on a loaded machine.
$(TEST_DIR)/top_release_beyond_horizon/result: TEST_TIMEOUT = 1800
$(eval $(call lcc_order_test,top_apply_latency,apply_latency,+SEED=31,))
$(eval $(call lcc_order_test,top_idle_stored_times,idle_stored_times,,))
# Idling engine time past the 2^26 ns range of min_start takes about 8.4
# million cycles as well, so this test has the same time-out.
$(TEST_DIR)/top_idle_stored_times/result: TEST_TIMEOUT = 1800
$(eval $(call lcc_order_test,top_forward_step_traffic,forward_step_traffic,+SEED=41,))
$(eval $(call lcc_order_test,top_backward_step_traffic,backward_step_traffic,+SEED=42,))
# Connection commands behind earlier requests of their connection that have
# not reached the store, held back by a stalled output, by a timer fire that
# waits for feedback on their bank, or by a full request pool.
$(eval $(call lcc_order_test,top_read_behind_stall,read_behind_stall,,))
$(eval $(call lcc_order_test,top_open_behind_stall,open_behind_stall,,))
$(eval $(call lcc_order_test,top_close_behind_stall,close_behind_stall,,))
$(eval $(call lcc_order_test,top_read_behind_feedback,read_behind_feedback,,))
$(eval $(call lcc_order_test,top_read_behind_pool,read_behind_pool,,))
