# running in /work/wt/pick//work/runs/pick_formal/store_issue_latency/src/
read_slang -I . lcc_store_issue.v lcc_issue_queues.v lcc_issue_history.v lcc_issue_maint.v lcc_issue_pick.v lcc_skid.v lcc_store_issue_proof.sv --top lcc_store_issue_proof -G CLAIMS=16 -G INVARIANTS=0
prep -auto-top
memory_map
opt -fast
flatten
techmap
setundef -anyseq
opt -fast

hierarchy -smtcheck
rename -witness
write_jny -no-connections ../model/design.json
write_rtlil ../model/design.il
