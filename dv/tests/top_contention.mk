# Feedback, grant work and maintenance on one bank of the connection store,
# on the top-level harness, default build.
$(eval $(call lcc_harness_test,top_bank_contention,bank_contention,+SEED=51,))
$(eval $(call lcc_harness_test,top_bank_stalls,bank_stalls,+SEED=52,))
$(eval $(call lcc_harness_test,top_bank_one_conn,bank_one_conn,+SEED=53,))
# the stalls test with bursts of up to 300 cycles, run longer so that at
# least four windows without a stall near them are judged
$(eval $(call lcc_harness_test,top_bank_long_stalls,bank_stalls,+SEED=52 +stall_longest=300 +run_cycles=36000,))
