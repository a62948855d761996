[options]
mode bmc
depth 30

[engines]
abc bmc3

[script]
read_slang -I . lcc_store_issue.v lcc_issue_queues.v lcc_issue_history.v lcc_issue_maint.v lcc_issue_pick.v lcc_skid.v lcc_store_issue_proof.sv --top lcc_store_issue_proof -G CLAIMS=2 -G INVARIANTS=0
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
