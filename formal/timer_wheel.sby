[tasks]
steady
turn
turn_reach_overflow
cover

[options]
steady: mode bmc
steady: depth 120
turn: mode bmc
turn: depth 115
turn_reach_overflow: mode bmc
turn_reach_overflow: depth 115
cover: mode cover
cover: depth 120

[engines]
steady: abc bmc3
turn: abc bmc3
turn_reach_overflow: abc bmc3
cover: smtbmc yices

[script]
steady: read_slang -I . lcc_timer_wheel.v lcc_cal_find.v lcc_cal_heads.v lcc_cal_ready.v lcc_cal_drain.v lcc_slot_occupancy.v lcc_ram_1r1w.v lcc_ram_tile.v lcc_tracked_node.svh lcc_timer_wheel_proof.sv -U SYNTHESIS --top lcc_timer_wheel_proof -G JUMPS=0
turn: read_slang -I . lcc_timer_wheel.v lcc_cal_find.v lcc_cal_heads.v lcc_cal_ready.v lcc_cal_drain.v lcc_slot_occupancy.v lcc_ram_1r1w.v lcc_ram_tile.v lcc_tracked_node.svh lcc_timer_wheel_proof.sv -U SYNTHESIS --top lcc_timer_wheel_proof -G JUMPS=0 -G NUM_CONN=1 -G STEP_NS=1024 -G OFFSET_BITS=5 -G OFFSET_BIAS=8 -G INSERT_WINDOW=2 -G ALWAYS_TAKE=1
turn_reach_overflow: read_slang -I . lcc_timer_wheel.v lcc_cal_find.v lcc_cal_heads.v lcc_cal_ready.v lcc_cal_drain.v lcc_slot_occupancy.v lcc_ram_1r1w.v lcc_ram_tile.v lcc_tracked_node.svh lcc_timer_wheel_proof.sv -U SYNTHESIS --top lcc_timer_wheel_proof -G JUMPS=0 -G NUM_CONN=1 -G STEP_NS=1024 -G OFFSET_BITS=5 -G OFFSET_BIAS=8 -G INSERT_WINDOW=2 -G ALWAYS_TAKE=1 -G REACH=16
cover: read_slang -I . lcc_timer_wheel.v lcc_cal_find.v lcc_cal_heads.v lcc_cal_ready.v lcc_cal_drain.v lcc_slot_occupancy.v lcc_ram_1r1w.v lcc_ram_tile.v lcc_tracked_node.svh lcc_timer_wheel_proof.sv -U SYNTHESIS --top lcc_timer_wheel_proof -G JUMPS=1
prep -top lcc_timer_wheel_proof
memory_map
opt -fast
steady: flatten
steady: techmap
turn: flatten
turn: techmap
turn_reach_overflow: flatten
turn_reach_overflow: techmap
setundef -anyseq
opt -fast

[files]
../build/formal/src/lcc_timer_wheel.v
../rtl/lcc_cal_find.v
../rtl/lcc_cal_heads.v
../rtl/lcc_cal_ready.v
../rtl/lcc_cal_drain.v
../rtl/lcc_slot_occupancy.v
../rtl/lcc_ram_1r1w.v
../rtl/lcc_ram_tile.v
../rtl/lcc_defs.vh
../dv/checkers/lcc_tracked_node.svh
lcc_timer_wheel_proof.sv
