../../../rtl/pkg/gnl_pkg.sv
../../../rtl/det/gnl_det_pass.sv
tb_sva_det_pass.sv
