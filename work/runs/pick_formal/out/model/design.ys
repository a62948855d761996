# running in /work/wt/pick//work/runs/pick_formal/out/src/
read_slang -I . lcc_out.v lcc_out_proof.sv --top lcc_out_proof
prep -top lcc_out_proof
memory_map
opt -fast

hierarchy -smtcheck
rename -witness
write_jny -no-connections ../model/design.json
write_rtlil ../model/design.il
