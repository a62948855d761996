[tasks]
maintenance
issue
feedback
grant
latency
maintenance_16
issue_16
grant_16
feedback_16

[options]
maintenance: mode bmc
maintenance: depth 30
issue: mode prove
issue: depth 10
feedback: mode prove
feedback: depth 5
grant: mode bmc
grant: depth 30
latency: mode bmc
latency: depth 30
maintenance_16: mode bmc
maintenance_16: depth 30
issue_16: mode bmc
issue_16: depth 30
grant_16: mode bmc
grant_16: depth 30
feedback_16: mode prove
feedback_16: depth 5

[engines]
maintenance: abc bmc3
issue: smtbmc yices
feedback: smtbmc yices
grant: abc bmc3
latency: abc bmc3
maintenance_16: abc bmc3
issue_16: abc bmc3
grant_16: abc bmc3
feedback_16: smtbmc yices

[script]
maintenance: read_slang -I . lcc_store_issue.v lcc_issue_queues.v lcc_issue_history.v lcc_issue_maint.v lcc_issue_pick.v lcc_skid.v lcc_store_issue_proof.sv --top lcc_store_issue_proof -G CLAIMS=4 -G INVARIANTS=0
issue: read_slang -I . lcc_store_issue.v lcc_issue_queues.v lcc_issue_history.v lcc_issue_maint.v lcc_issue_pick.v lcc_skid.v lcc_store_issue_proof.sv --top lcc_store_issue_proof -G CLAIMS=8
feedback: read_slang -I . lcc_store_issue.v lcc_issue_queues.v lcc_issue_history.v lcc_issue_maint.v lcc_issue_pick.v lcc_skid.v lcc_store_issue_proof.sv --top lcc_store_issue_proof -G CLAIMS=1
latency: read_slang -I . lcc_store_issue.v lcc_issue_queues.v lcc_issue_history.v lcc_issue_maint.v lcc_issue_pick.v lcc_skid.v lcc_store_issue_proof.sv --top lcc_store_issue_proof -G CLAIMS=16 -G INVARIANTS=0
grant: read_slang -I . lcc_store_issue.v lcc_issue_queues.v lcc_issue_history.v lcc_issue_maint.v lcc_issue_pick.v lcc_skid.v lcc_store_issue_proof.sv --top lcc_store_issue_proof -G CLAIMS=2 -G INVARIANTS=0
maintenance_16: read_slang -I . lcc_store_issue.v lcc_issue_queues.v lcc_issue_history.v lcc_issue_maint.v lcc_issue_pick.v lcc_skid.v lcc_store_issue_proof.sv --top lcc_store_issue_proof -G CLAIMS=4 -G NUM_CONN=16 -G INVARIANTS=0
issue_16: read_slang -I . lcc_store_issue.v lcc_issue_queues.v lcc_issue_history.v lcc_issue_maint.v lcc_issue_pick.v lcc_skid.v lcc_store_issue_proof.sv --top lcc_store_issue_proof -G CLAIMS=8 -G NUM_CONN=16 -G INVARIANTS=0
grant_16: read_slang -I . lcc_store_issue.v lcc_issue_queues.v lcc_issue_history.v lcc_issue_maint.v lcc_issue_pick.v lcc_skid.v lcc_store_issue_proof.sv --top lcc_store_issue_proof -G CLAIMS=2 -G NUM_CONN=16 -G INVARIANTS=0
feedback_16: read_slang -I . lcc_store_issue.v lcc_issue_queues.v lcc_issue_history.v lcc_issue_maint.v lcc_issue_pick.v lcc_skid.v lcc_store_issue_proof.sv --top lcc_store_issue_proof -G CLAIMS=1 -G NUM_CONN=16
prep -auto-top
memory_map
opt -fast
flatten
techmap
setundef -anyseq
opt -fast

[files]
../rtl/lcc_store_issue.v
../rtl/lcc_issue_queues.v
../rtl/lcc_issue_history.v
../rtl/lcc_issue_maint.v
../rtl/lcc_issue_pick.v
../rtl/lcc_skid.v
../rtl/lcc_defs.vh
../rtl/lcc_store_defs.vh
../rtl/lcc_issue_defs.vh
lcc_store_issue_proof.sv
