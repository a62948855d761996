[tasks]
miter
quiet

[options]
mode prove
miter: depth 6

[engines]
miter: smtbmc yices
quiet: abc pdr

[script]
miter: read_slang -I . lcc_cal_ready.v lcc_cal_ready_planted.v lcc_ram_1r1w.v lcc_cal_ready_planted_proof.sv --top lcc_cal_ready_planted_proof
quiet: read_slang -I . lcc_cal_drain.v lcc_ram_1r1w.v lcc_cal_drain_quiet_proof.sv --top lcc_cal_drain_quiet_proof
miter: prep -top lcc_cal_ready_planted_proof
quiet: prep -top lcc_cal_drain_quiet_proof
memory_map
opt -fast

[files]
../rtl/lcc_cal_ready.v
../rtl/lcc_cal_drain.v
../rtl/lcc_ram_1r1w.v
../rtl/lcc_defs.vh
lcc_cal_ready_planted.v
lcc_cal_ready_planted_proof.sv
lcc_cal_drain_quiet_proof.sv
