[tasks]
stale
cover
reach_closed
reach_incarnation

[options]
stale: mode prove
stale: depth 10
cover: mode cover
cover: depth 60
reach_closed: mode bmc
reach_closed: depth 80
reach_incarnation: mode bmc
reach_incarnation: depth 80

[engines]
stale: smtbmc yices
cover: smtbmc yices
reach_closed: abc bmc3
reach_incarnation: abc bmc3

[script]
stale: read_slang -I . lcc_store_timeout.v lcc_timeout_op.v lcc_timer_wheel.v lcc_cal_find.v lcc_cal_heads.v lcc_cal_ready.v lcc_cal_drain.v lcc_slot_occupancy.v lcc_ram_1r1w.v lcc_ram_tile.v lcc_store_timeout_proof.sv -U SYNTHESIS --top lcc_store_timeout_proof
cover: read_slang -I . lcc_store_timeout.v lcc_timeout_op.v lcc_timer_wheel.v lcc_cal_find.v lcc_cal_heads.v lcc_cal_ready.v lcc_cal_drain.v lcc_slot_occupancy.v lcc_ram_1r1w.v lcc_ram_tile.v lcc_store_timeout_proof.sv -U SYNTHESIS --top lcc_store_timeout_proof
reach_closed: read_slang -I . lcc_store_timeout.v lcc_timeout_op.v lcc_timer_wheel.v lcc_cal_find.v lcc_cal_heads.v lcc_cal_ready.v lcc_cal_drain.v lcc_slot_occupancy.v lcc_ram_1r1w.v lcc_ram_tile.v lcc_store_timeout_proof.sv -U SYNTHESIS --top lcc_store_timeout_proof -G REACH=1
reach_incarnation: read_slang -I . lcc_store_timeout.v lcc_timeout_op.v lcc_timer_wheel.v lcc_cal_find.v lcc_cal_heads.v lcc_cal_ready.v lcc_cal_drain.v lcc_slot_occupancy.v lcc_ram_1r1w.v lcc_ram_tile.v lcc_store_timeout_proof.sv -U SYNTHESIS --top lcc_store_timeout_proof -G REACH=2
prep -top lcc_store_timeout_proof
memory_map
opt -fast
reach_closed: flatten
reach_closed: techmap
reach_incarnation: flatten
reach_incarnation: techmap
setundef -anyseq
opt -fast

[files]
../rtl/lcc_store_timeout.v
../rtl/lcc_timeout_op.v
../build/formal/src/lcc_timer_wheel.v
../rtl/lcc_cal_find.v
../rtl/lcc_cal_heads.v
../rtl/lcc_cal_ready.v
../rtl/lcc_cal_drain.v
../rtl/lcc_slot_occupancy.v
../rtl/lcc_ram_1r1w.v
../rtl/lcc_ram_tile.v
../rtl/lcc_defs.vh
../rtl/lcc_store_defs.vh
lcc_store_timeout_proof.sv
