[tasks]
prove
prove_free
skew
free
cover

[options]
prove: mode prove
prove_free: mode prove
skew: mode bmc
skew: depth 27
free: mode bmc
free: depth 26
cover: mode cover
cover: depth 34
multiclock on

[engines]
prove: abc scorr; pdr
prove_free: abc scorr; pdr
# Bitwuzla took a third of the CPU time that Yices took on the bounded tasks
skew: smtbmc bitwuzla
free: smtbmc bitwuzla
cover: smtbmc yices

[script]
prove: read_slang -DSYNTHESIS -DREAD_FAST gnl_sync_bit.sv gnl_async_fifo.sv gnl_fifo_order_check.sv --top gnl_fifo_order_check
prove_free: read_slang -DSYNTHESIS gnl_sync_bit.sv gnl_async_fifo.sv gnl_fifo_order_check.sv --top gnl_fifo_order_check
skew: read_slang -DSYNTHESIS -DSKEW gnl_sync_bit_skew.sv gnl_async_fifo.sv gnl_fifo_order_check.sv --top gnl_fifo_order_check
free: read_slang -DSYNTHESIS gnl_sync_bit.sv gnl_async_fifo.sv gnl_fifo_order_check.sv --top gnl_fifo_order_check
cover: read_slang -DSYNTHESIS -DREAD_FAST gnl_sync_bit.sv gnl_async_fifo.sv gnl_fifo_order_check.sv --top gnl_fifo_order_check
proc
dffunmap
techmap -map clock_tick.v
select -assert-none t:$dff t:$dffe t:$sdff t:$sdffe t:$sdffce t:$adff t:$adffe t:$aldff t:$aldffe t:$dffsr t:$dffsre t:$dlatch t:$adlatch t:$dlatchsr
prep -top gnl_fifo_order_check

[files]
../../rtl/lib/gnl_sync_bit.sv
../../rtl/lib/gnl_async_fifo.sv
gnl_fifo_order_check.sv
clock_tick.v
../common/gnl_sync_bit_skew.sv
