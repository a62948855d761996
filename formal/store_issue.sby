[tasks]
maintenance
feedback
grant

[options]
mode bmc
depth 30

[engines]
abc bmc3

[script]
maintenance: read_slang -I . lcc_store_issue.v lcc_skid.v lcc_store_issue_proof.sv --top lcc_store_issue_proof -G CLAIMS=28
feedback: read_slang -I . lcc_store_issue.v lcc_skid.v lcc_store_issue_proof.sv --top lcc_store_issue_proof -G CLAIMS=1
grant: read_slang -I . lcc_store_issue.v lcc_skid.v lcc_store_issue_proof.sv --top lcc_store_issue_proof -G CLAIMS=2
prep -top lcc_store_issue_proof
memory_map
opt -fast
flatten
techmap
setundef -anyseq
opt -fast

[files]
../rtl/lcc_store_issue.v
../rtl/lcc_skid.v
../rtl/lcc_defs.vh
../rtl/lcc_store_defs.vh
lcc_store_issue_proof.sv
