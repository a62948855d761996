# running in /work/wt/pick//work/runs/pick_formal/store_forward/src/
read_slang lcc_store_forward.v lcc_store_forward_proof.sv --top lcc_store_forward_proof -G WIDTH=1 -G WRITE_STAGE=3 -G NUM_TYPES=3 -G READ_STAGES=24'h01_01_00 -G PUSH_STAGES=24'h01_02_01
prep -top lcc_store_forward_proof
memory_map
opt -fast

hierarchy -smtcheck
rename -witness
write_jny -no-connections ../model/design.json
write_rtlil ../model/design.il
