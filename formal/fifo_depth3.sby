[options]
mode prove

[engines]
abc pdr

[script]
read_slang lcc_fifo.v lcc_fifo_proof.sv --top lcc_fifo_proof -G DEPTH=3
prep -top lcc_fifo_proof
flatten
opt_clean
select -assert-count 1 w:s_ready
select -assert-count 1 w:m_ready
# The input ready must come from a register, never through the output ready.
select -assert-none w:s_ready %ci*:-$dff,$sdff,$dffe,$sdffe,$sdffce,$adff,$ff w:m_ready %i
memory_map
opt -fast

[files]
../rtl/lcc_fifo.v
lcc_fifo_proof.sv
