[tasks]
prove
bmc

[options]
prove: mode prove
bmc: mode bmc
bmc: depth 40
multiclock on

[engines]
prove: abc pdr
bmc: smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS -G WIDTH=1 gnl_sync_bit.sv gnl_async_fifo.sv --top gnl_async_fifo
expose gnl_async_fifo/rd_state_r gnl_async_fifo/rd_wr_req_sync
read_verilog -formal -sv gnl_fifo_order_check.sv
prep -top gnl_fifo_order_check

[files]
../../rtl/lib/gnl_sync_bit.sv
../../rtl/lib/gnl_async_fifo.sv
gnl_fifo_order_check.sv
