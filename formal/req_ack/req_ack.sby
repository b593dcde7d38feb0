[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 60
multiclock on

[engines]
prove: abc pdr
# Bitwuzla reached both covers at the same steps in 40% of Yices' CPU time
cover: smtbmc bitwuzla

[script]
prove: read_slang -DSYNTHESIS -DRESTART_ROUNDS=72 -DWORD_ROUNDS=18 gnl_sync_bit_skew.sv gnl_sync_req_ack.sv gnl_req_ack_check.sv --top gnl_req_ack_check
cover: read_slang -DSYNTHESIS -DRESTART_ROUNDS=72 -DWORD_ROUNDS=18 -DCOVER gnl_sync_bit_skew.sv gnl_sync_req_ack.sv gnl_req_ack_check.sv --top gnl_req_ack_check
proc
dffunmap
techmap -map clock_tick.v
select -assert-none t:$dff t:$dffe t:$sdff t:$sdffe t:$sdffce t:$adff t:$adffe t:$aldff t:$aldffe t:$dffsr t:$dffsre t:$dlatch t:$adlatch t:$dlatchsr
prep -top gnl_req_ack_check

[files]
../common/gnl_sync_bit_skew.sv
../../rtl/lib/gnl_sync_req_ack.sv
gnl_req_ack_check.sv
../fifo_order/clock_tick.v
