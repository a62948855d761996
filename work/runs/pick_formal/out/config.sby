[options]
mode prove

[engines]
abc pdr

[script]
read_slang -I . lcc_out.v lcc_out_proof.sv --top lcc_out_proof
prep -top lcc_out_proof
memory_map
opt -fast

[files]
../rtl/lcc_out.v
../rtl/lcc_defs.vh
lcc_out_proof.sv
