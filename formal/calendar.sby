[tasks]
steady
bound
lost
lost_planted
turn
turn_reach_coarse
turn_reach_overflow

[options]
mode bmc
steady: depth 64
bound: depth 88
lost: depth 100
lost_planted: depth 100
turn: depth 115
turn_reach_coarse: depth 115
turn_reach_overflow: depth 115

[engines]
abc bmc3

[script]
steady: read_slang -I . lcc_calendar.v lcc_cal_find.v lcc_cal_heads.v lcc_cal_ready.v lcc_cal_drain.v lcc_cal_engine.v lcc_slot_occupancy.v lcc_ram_1r1w.v lcc_tracked_node.svh lcc_calendar_proof.sv --top lcc_calendar_proof -G CLASS_BITS=1 -G JUMPS=0
bound: read_slang -I . lcc_calendar.v lcc_cal_find.v lcc_cal_heads.v lcc_cal_ready.v lcc_cal_drain.v lcc_cal_engine.v lcc_slot_occupancy.v lcc_ram_1r1w.v lcc_tracked_node.svh lcc_calendar_proof.sv --top lcc_calendar_proof -G CLASS_BITS=1 -G JUMPS=0 -G CLAIMS=2
lost: read_slang -I . lcc_calendar.v lcc_cal_find.v lcc_cal_heads.v lcc_cal_ready.v lcc_cal_drain.v lcc_cal_engine.v lcc_slot_occupancy.v lcc_ram_1r1w.v lcc_tracked_node.svh lcc_calendar_proof.sv --top lcc_calendar_proof -G CLASS_BITS=1 -G JUMPS=0 -G NUM_CONN=1 -G SLOT_OFFSETS=1 -G OFFSET_BITS=4 -G INSERT_WINDOW=2 -G POPS=0
lost_planted: read_slang -I . lcc_calendar.v lcc_cal_find.v lcc_cal_heads.v lcc_cal_ready.v planted/lcc_cal_drain.v lcc_cal_engine.v lcc_slot_occupancy.v lcc_ram_1r1w.v lcc_tracked_node.svh lcc_calendar_proof.sv --top lcc_calendar_proof -G CLASS_BITS=1 -G JUMPS=0 -G NUM_CONN=1 -G SLOT_OFFSETS=1 -G OFFSET_BITS=4 -G INSERT_WINDOW=2 -G POPS=0
turn: read_slang -I . lcc_calendar.v lcc_cal_find.v lcc_cal_heads.v lcc_cal_ready.v lcc_cal_drain.v lcc_cal_engine.v lcc_slot_occupancy.v lcc_ram_1r1w.v lcc_tracked_node.svh lcc_calendar_proof.sv --top lcc_calendar_proof -G CLASS_BITS=1 -G JUMPS=0 -G NUM_CONN=1 -G STEP_NS=5 -G SLOT_OFFSETS=1 -G OFFSET_BITS=4 -G OFFSET_BIAS=4 -G INSERT_WINDOW=2 -G POPS=0
turn_reach_coarse: read_slang -I . lcc_calendar.v lcc_cal_find.v lcc_cal_heads.v lcc_cal_ready.v lcc_cal_drain.v lcc_cal_engine.v lcc_slot_occupancy.v lcc_ram_1r1w.v lcc_tracked_node.svh lcc_calendar_proof.sv --top lcc_calendar_proof -G CLASS_BITS=1 -G JUMPS=0 -G NUM_CONN=1 -G STEP_NS=5 -G SLOT_OFFSETS=1 -G OFFSET_BITS=4 -G OFFSET_BIAS=4 -G INSERT_WINDOW=2 -G POPS=0 -G REACH=1
turn_reach_overflow: read_slang -I . lcc_calendar.v lcc_cal_find.v lcc_cal_heads.v lcc_cal_ready.v lcc_cal_drain.v lcc_cal_engine.v lcc_slot_occupancy.v lcc_ram_1r1w.v lcc_tracked_node.svh lcc_calendar_proof.sv --top lcc_calendar_proof -G CLASS_BITS=1 -G JUMPS=0 -G NUM_CONN=1 -G STEP_NS=5 -G SLOT_OFFSETS=1 -G OFFSET_BITS=4 -G OFFSET_BIAS=4 -G INSERT_WINDOW=2 -G POPS=0 -G REACH=2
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
planted/lcc_cal_drain.v ../build/formal/planted/lcc_cal_drain.v
../rtl/lcc_cal_engine.v
../rtl/lcc_slot_occupancy.v
../rtl/lcc_ram_1r1w.v
../rtl/lcc_defs.vh
../dv/checkers/lcc_tracked_node.svh
lcc_calendar_proof.sv
