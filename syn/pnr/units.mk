# Blocks of the layout build and the parameters that give 32 lanes and 6 L1 plus 2 L5 channels

PNR_UNITS := gnl_fe gnl_imit gnl_dec gnl_code gnl_acq gnl_dfft gnl_det gnl_trk gnl_loop gnl_time

PNR_PARAMS_gnl_code := NUM_CH=8
PNR_PARAMS_gnl_acq := NUM_LANES=32
PNR_PARAMS_gnl_dfft := NUM_LANES=32
PNR_PARAMS_gnl_det := NUM_LANES=32
PNR_PARAMS_gnl_trk := NUM_L1_CH=6 NUM_L5_CH=2
PNR_PARAMS_gnl_loop := NUM_L1_CH=6 NUM_L5_CH=2
PNR_PARAMS_gnl_time := NUM_L1_CH=6 NUM_L5_CH=2 NUM_LANES=32

# Clocks that each block's equivalence check counts
PNR_CLOCKS := i_clk
PNR_CLOCKS_gnl_fe := i_clk i_sample_clk
