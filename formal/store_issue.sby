[tasks]
prove
bmc

[options]
prove: mode prove
bmc: mode bmc
bmc: depth 40

[engines]
prove: abc pdr
bmc: abc bmc3

[script]
read_slang -I . lcc_store_issue.v lcc_skid.v lcc_store_issue_proof.sv --top lcc_store_issue_proof -G CLAIMS=21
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
