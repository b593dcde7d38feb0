gnl_tb_result.sv
