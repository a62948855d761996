[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -I . -G PLANTED_TMO=0 lcc_issue_maint.v lcc_issue_maint_planted.v lcc_issue_maint_planted_proof.sv --top lcc_issue_maint_planted_proof
prep -top lcc_issue_maint_planted_proof
memory_map
opt -fast

[files]
../rtl/lcc_issue_maint.v
../rtl/lcc_defs.vh
../rtl/lcc_store_defs.vh
../rtl/lcc_issue_defs.vh
lcc_issue_maint_planted.v
lcc_issue_maint_planted_proof.sv
