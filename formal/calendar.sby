[tasks]
steady
bound
jump
reach_coarse
reach_overflow

[options]
steady: mode bmc
steady: depth 64
jump: mode bmc
jump: depth 64
bound: mode bmc
bound: depth 88
reach_coarse: mode bmc
reach_coarse: depth 100
reach_overflow: mode bmc
reach_overflow: depth 100

[engines]
abc bmc3

[script]
steady: read_slang -I . lcc_calendar.v lcc_cal_find.v lcc_cal_heads.v lcc_cal_ready.v lcc_cal_drain.v lcc_cal_engine.v lcc_slot_occupancy.v lcc_ram_1r1w.v lcc_calendar_proof.sv --top lcc_calendar_proof -G CLASS_BITS=1 -G JUMPS=0
jump: read_slang -I . lcc_calendar.v lcc_cal_find.v lcc_cal_heads.v lcc_cal_ready.v lcc_cal_drain.v lcc_cal_engine.v lcc_slot_occupancy.v lcc_ram_1r1w.v lcc_calendar_proof.sv --top lcc_calendar_proof -G CLASS_BITS=1 -G JUMPS=1 -G CLAIMS=61
bound: read_slang -I . lcc_calendar.v lcc_cal_find.v lcc_cal_heads.v lcc_cal_ready.v lcc_cal_drain.v lcc_cal_engine.v lcc_slot_occupancy.v lcc_ram_1r1w.v lcc_calendar_proof.sv --top lcc_calendar_proof -G CLASS_BITS=1 -G JUMPS=0 -G CLAIMS=2
reach_coarse: read_slang -I . lcc_calendar.v lcc_cal_find.v lcc_cal_heads.v lcc_cal_ready.v lcc_cal_drain.v lcc_cal_engine.v lcc_slot_occupancy.v lcc_ram_1r1w.v lcc_calendar_proof.sv --top lcc_calendar_proof -G CLASS_BITS=1 -G JUMPS=1 -G REACH=1
reach_overflow: read_slang -I . lcc_calendar.v lcc_cal_find.v lcc_cal_heads.v lcc_cal_ready.v lcc_cal_drain.v lcc_cal_engine.v lcc_slot_occupancy.v lcc_ram_1r1w.v lcc_calendar_proof.sv --top lcc_calendar_proof -G CLASS_BITS=1 -G JUMPS=1 -G REACH=2
prep -top lcc_calendar_proof
memory_map
opt -fast
flatten
techmap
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
