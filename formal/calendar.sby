[tasks]
steady
jump
cover

[options]
steady: mode bmc
steady: depth 100
jump: mode bmc
jump: depth 100
cover: mode cover
cover: depth 100

[engines]
steady: abc bmc3
jump: abc bmc3
cover: smtbmc yices

[script]
steady: read_slang -I . lcc_calendar.v lcc_cal_find.v lcc_cal_heads.v lcc_cal_ready.v lcc_cal_drain.v lcc_cal_engine.v lcc_slot_occupancy.v lcc_ram_1r1w.v lcc_calendar_proof.sv --top lcc_calendar_proof -G JUMPS=0
jump: read_slang -I . lcc_calendar.v lcc_cal_find.v lcc_cal_heads.v lcc_cal_ready.v lcc_cal_drain.v lcc_cal_engine.v lcc_slot_occupancy.v lcc_ram_1r1w.v lcc_calendar_proof.sv --top lcc_calendar_proof -G JUMPS=1
cover: read_slang -I . lcc_calendar.v lcc_cal_find.v lcc_cal_heads.v lcc_cal_ready.v lcc_cal_drain.v lcc_cal_engine.v lcc_slot_occupancy.v lcc_ram_1r1w.v lcc_calendar_proof.sv --top lcc_calendar_proof -G JUMPS=0
prep -top lcc_calendar_proof
memory_map
opt -fast
steady: flatten
steady: techmap
jump: flatten
jump: techmap
setundef -anyseq
opt -fast

[files]
../rtl/lcc_calendar.v
../rtl/lcc_cal_find.v
../rtl/lcc_cal_heads.v
../rtl/lcc_cal_ready.v
../rtl/lcc_cal_drain.v
../rtl/lcc_cal_engine.v
../rtl/lcc_slot_occupancy.v
../rtl/lcc_ram_1r1w.v
../rtl/lcc_defs.vh
lcc_calendar_proof.sv
