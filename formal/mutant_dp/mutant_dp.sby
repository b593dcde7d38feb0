[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 16

[engines]
smtbmc yices

[script]
prove: read_slang -DSYNTHESIS gnl_pkg.sv gnl_trk_pkg.sv gnl_ram_pkg.sv gnl_ram_1r1w.sv gnl_trk_replica.sv gnl_trk_dp.sv gnl_trk_dp_mutant.sv gnl_mutant_dp_check.sv --top gnl_mutant_dp_check
cover: read_slang -DSYNTHESIS -DCOVER gnl_pkg.sv gnl_trk_pkg.sv gnl_ram_pkg.sv gnl_ram_1r1w.sv gnl_trk_replica.sv gnl_trk_dp.sv gnl_trk_dp_mutant.sv gnl_mutant_dp_check.sv --top gnl_mutant_dp_check
prep -top gnl_mutant_dp_check
# The state read is left free, and the mutant reads what the original reads
cutpoint gnl_mutant_dp_check/w:u_gate.st_rd_bits
select -assert-count 1 t:$anyseq
delete t:$anyseq
connect -set u_gate.st_rd_bits u_gold.st_rd_bits
cutpoint gnl_mutant_dp_check/w:u_gold.st_rd_bits
check -assert
# Registers of the pipeline become plain flops, and logic that the copies
# share is merged
memory_map
opt -full
splitcells
opt -full

[files]
../../rtl/pkg/gnl_pkg.sv
../../rtl/trk/gnl_trk_pkg.sv
../../rtl/lib/gnl_ram_pkg.sv
../../rtl/lib/gnl_ram_1r1w.sv
../../rtl/trk/gnl_trk_replica.sv
../../rtl/trk/gnl_trk_dp.sv
gnl_mutant_dp_check.sv
