gnl_dfft_mul.sv
gnl_dfft_sdf.sv
gnl_dfft_twiddle.sv
gnl_dfft_fft.sv
gnl_dfft.sv
