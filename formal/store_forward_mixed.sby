[tasks]
prove
bmc

[options]
prove: mode prove
bmc: mode bmc
bmc: depth 20

[engines]
prove: abc pdr
bmc: smtbmc yices

[script]
read_slang -I rtl lcc_store_forward.v lcc_store_forward_proof.sv --top lcc_store_forward_proof -G VIEW_KEEP_ZERO=1
prep -top lcc_store_forward_proof
memory_map
opt -fast

[files]
../rtl/lcc_store_forward.v
lcc_store_forward_proof.sv
