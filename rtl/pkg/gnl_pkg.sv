// Shared types, constants and record layouts of the Gunnel-GNSS baseband.
package gnl_pkg;

  // Time base
  localparam int unsigned SC_W = 64;
  localparam int unsigned CORE_PER_SAMPLE = 12;
  localparam int unsigned MIN_SAMPLE_GAP = 3;

  // Bands
  localparam int unsigned NUM_BANDS = 2;
  localparam int unsigned BAND_L1 = 0;
  localparam int unsigned BAND_L5 = 1;

  // Front end
  localparam int unsigned ADC_W = 4;
  localparam int unsigned AGC_W = 8;
  localparam int unsigned HIST_BINS = 8;
  localparam int unsigned HIST_W = 16;

  // Core-side samples carry 4 fractional bits below the ADC step
  localparam int unsigned SMP_W = 10;
  localparam int unsigned SMP_FRAC = 4;

  // Fixed latency from a sample at gnl_imit's input to its blank decision at gnl_fe
  localparam int unsigned BLANK_LAT = 2;

  // Fixed latency of gnl_code's chip service, request to chips
  localparam int unsigned CHIP_LAT = 3;

  // Frequencies and phases
  localparam int unsigned PHASE_W = 32;
  localparam int unsigned RATE_W = 32;
  localparam int unsigned CHIP_W = 14;
  localparam int unsigned NUM_NOTCH = 2;
  localparam int unsigned NOTCH_F_W = 16;

  // Acquisition geometry
  localparam int unsigned CODE_BINS_MAX = 2 * 10230;
  localparam int unsigned BIN_W = 15;
  localparam int unsigned L1_CODE_CHIPS = 1023;
  localparam int unsigned PARTIALS = 31;
  localparam int unsigned FFT_N = 64;
  localparam int unsigned FFT_PAR = 4;
  localparam int unsigned DOPP_W = 6;
  localparam int unsigned PART_W = 10;
  localparam int unsigned NC_W = 32;
  localparam int unsigned NC_CELLS_PER_WORD = 8;
  localparam int unsigned NC_MAX_MS = 64;
  localparam int unsigned NC_SUM_W = 48;
  localparam int unsigned SNAP_SAMPLES = 40920;
  localparam int unsigned SNAP_MS = 20;
  localparam int unsigned ACQ_MS_SAMPLES = 2046;
  localparam int unsigned SNAP_WORD_W = 256;
  localparam int unsigned SNAP_BYTES_PER_WORD = SNAP_WORD_W / 8;
  localparam int unsigned SNAP_DEPTH = 1280;
  localparam int unsigned SNAP_AW = 11;
  localparam int unsigned CAPTURE_ALIGN = 40920;
  localparam int unsigned MAX_PEAKS = 4;
  localparam int unsigned PASS_W = 10;

  // Tracking
  localparam int unsigned CH_W = 7;
  localparam int unsigned GEN_W = 4;
  localparam int unsigned NUM_TAPS = 7;
  localparam int unsigned TAP_PROMPT = 3;
  localparam int unsigned TAP_W = 24;
  localparam int unsigned TAP_OFF_W = 10;
  localparam int unsigned L1_PAIR_SAMPLES = 20;
  localparam int unsigned L5_PAIR_SAMPLES = 4;
  localparam int unsigned MEAS_ALIGN = 20;

  // Galileo E1 channels
  localparam int unsigned E1_CODE_CHIPS = 4092;
  localparam int unsigned E1_DUMP_CHIPS = 1023;
  localparam int unsigned QUARTER_W = 2;
  localparam int unsigned SEC_CHIPS_MAX = 32;
  localparam int unsigned SEC_W = 5;
  localparam int unsigned SEC_LEN_W = 6;
  localparam int unsigned BUMP_W = 4;
  localparam int unsigned JUMPS_W = 16;

  // Code rate added for one dump interval by a half-chip move, round(2^31 / 4092)
  localparam logic [RATE_W-1:0] JUMP_RATE = 32'd524801;

  // Core cycles in one core millisecond, the wait bound's time unit
  localparam int unsigned CORE_MS_CYCLES = 491040;

  // Host side
  localparam int unsigned JOB_W = 3;
  localparam int unsigned TAG_W = 16;
  localparam int unsigned REC_W = 512;
  localparam int unsigned REC_BEATS = 8;

  // Samples
  typedef struct packed {
    logic signed [ADC_W-1:0] i;
    logic signed [ADC_W-1:0] q;
  } adc_iq_t;

  typedef struct packed {
    adc_iq_t l1;
    adc_iq_t l5;
    logic    tmark;
    logic    lost;
  } fifo_word_t;

  typedef struct packed {
    logic signed [SMP_W-1:0] i;
    logic signed [SMP_W-1:0] q;
  } iq_t;

  // 3-bit sign and magnitude, level = (sign ? -1 : 1) * (2 * mag + 1)
  typedef struct packed {
    logic       sign;
    logic [1:0] mag;
  } q3_t;

  typedef struct packed {
    q3_t  i;
    q3_t  q;
    logic blank;
  } smp3_t;

  // s0 is the earlier sample
  typedef struct packed {
    smp3_t s1;
    smp3_t s0;
  } pair_t;

  // One snapshot byte, parity makes the byte's XOR zero
  typedef struct packed {
    logic parity;
    logic blank;
    q3_t  q;
    q3_t  i;
  } snap_byte_t;

  // Front-end configuration and status, per band
  typedef struct packed {
    logic [3:0]       dc_shift;
    logic             agc_en;
    logic [AGC_W-1:0] agc_manual;
    logic [3:0]       agc_win_log2;
    logic [HIST_W-1:0] agc_target;
    logic [2:0]       agc_step;
    logic [7:0]       agc_blank_limit;
    logic [3:0]       stuck_win_log2;
  } fe_band_cfg_t;

  typedef struct packed {
    logic [AGC_W-1:0]                 agc_word;
    logic [HIST_BINS-1:0][HIST_W-1:0] hist;
    logic [2*ADC_W-1:0]               stuck;
    logic                             saturated;
    logic                             dc_escape;
    logic signed [SMP_W-1:0]          dc_i;
    logic signed [SMP_W-1:0]          dc_q;
  } fe_band_status_t;

  typedef struct packed {
    logic samples_lost;
    logic sample_restart;
    logic tmark;
  } fe_evt_t;

  // Interference mitigation, per band
  typedef struct packed {
    logic                 blank_en;
    logic [SMP_W-2:0]     blank_thresh;
    logic [7:0]           blank_holdoff;
    logic [3:0]           blank_frac_log2;
    logic [NUM_NOTCH-1:0] notch_en;
    logic [NUM_NOTCH-1:0] notch_track;
    logic [NUM_NOTCH-1:0][NOTCH_F_W-1:0] notch_freq_init;
    logic [3:0]           notch_mu_log2;
    logic [3:0]           notch_rho_log2;
  } imit_cfg_t;

  typedef struct packed {
    logic [31:0]                         blank_count;
    logic [NUM_NOTCH-1:0][NOTCH_F_W-1:0] notch_freq;
    logic [NUM_NOTCH-1:0][15:0]          notch_depth;
  } imit_status_t;

  // Decimation and requantization
  typedef struct packed {
    logic [3:0]  rq_loop_log2;
    logic [15:0] rq_target;
    logic        rq_freeze;
    logic [7:0]  rq_manual;
  } rq_cfg_t;

  typedef struct packed {
    rq_cfg_t l1_trk;
    rq_cfg_t l1_acq;
    rq_cfg_t l5_trk;
  } dec_cfg_t;

  typedef struct packed {
    logic [7:0] l1_trk_level;
    logic [7:0] l1_acq_level;
    logic [7:0] l5_trk_level;
  } dec_status_t;

  // Code generation, per channel or per job
  typedef struct packed {
    logic [CHIP_W-1:0] poly_a;
    logic [CHIP_W-1:0] poly_b;
    logic [CHIP_W-1:0] init_a;
    logic [CHIP_W-1:0] init_b;
    logic [3:0]        stages_a;
    logic [3:0]        stages_b;
    logic [CHIP_W-1:0] len_a;
    logic [CHIP_W-1:0] code_len;
    logic              out_inv;
    logic              use_mem;
    logic [11:0]       mem_base;
  } code_cfg_t;

  // Acquisition job descriptor
  typedef enum logic [1:0] {
    JOB_SEARCH  = 2'd0,
    JOB_CAPTURE = 2'd1
  } job_kind_e;

  typedef struct packed {
    job_kind_e          kind;
    logic [TAG_W-1:0]   tag;
    code_cfg_t          code;
    logic signed [RATE_W-1:0] centre_rate;
    logic [BIN_W-1:0]   start_bin;
    logic [BIN_W-1:0]   bin_count;
    logic [6:0]         nc_ms;
    logic [2:0]         a_tests;
    logic [2:0]         b_needed;
    logic [4:0]         v_ms;
    logic [2:0]         verify_peaks;
    logic [15:0]        alpha;
    logic               search_thresh_en;
    logic               new_capture;
    logic               handoff_en;
    logic [CH_W-1:0]    handoff_ch;
    logic [3:0]         attempts;
    logic [15:0]        penalty_ms;
    logic [15:0]        confirm_ms;
  } job_t;

  typedef struct packed {
    logic [JOB_W-1:0] index;
    logic [3:0]       attempt;
    logic             force_capture;
    job_t             job;
  } job_issue_t;

  // One partial correlation, and one NC RAM word of eight cells
  typedef struct packed {
    logic signed [PART_W-1:0] i;
    logic signed [PART_W-1:0] q;
  } part_t;

  typedef logic [NC_CELLS_PER_WORD-1:0][NC_W-1:0] nc_word_t;

  // Pass handed from gnl_det to gnl_acq
  typedef struct packed {
    logic [BIN_W-1:0]         start_bin;
    logic [6:0]               nc_ms;
    logic [4:0]               snap_ms;
    logic signed [RATE_W-1:0] centre_rate;
    logic                     last_pass;
    logic [PASS_W-1:0]        pass;
    logic                     resume;
    logic                     more_segments;
  } acq_pass_t;

  // Hand-off of a verified peak to gnl_loop
  typedef struct packed {
    logic [JOB_W-1:0]         job;
    logic [CH_W-1:0]          ch;
    logic [BIN_W-1:0]         code_bin;
    logic signed [DOPP_W-1:0] dopp_bin;
    logic signed [RATE_W-1:0] centre_rate;
    logic [SC_W-1:0]          snap_sc;
    code_cfg_t                code;
  } handoff_t;

  // Signal of an L1 channel, set only by a start
  typedef enum logic [1:0] {
    SIG_CA  = 2'd0,
    SIG_E1B = 2'd1,
    SIG_E1C = 2'd2
  } sig_type_e;

  // Direction of a half-chip move, early is towards the early taps (code rate up)
  typedef enum logic {
    JUMP_EARLY = 1'b0,
    JUMP_LATE  = 1'b1
  } jump_dir_e;

  // Tracking channel configuration
  typedef struct packed {
    logic [NUM_TAPS-1:0][TAP_OFF_W-1:0] tap_off;
    logic [CHIP_W-1:0]                  code_len;
    sig_type_e                          sig;
    logic                               rec_corr;
    logic                               rec_meas;
  } chan_cfg_t;

  typedef struct packed {
    logic [RATE_W-1:0]  carr_rate;
    logic [RATE_W-1:0]  code_rate;
    logic [PHASE_W-1:0] carr_phase;
    logic [PHASE_W-1:0] code_frac;
  } nco_set_t;

  typedef enum logic [1:0] {
    CMT_CFG     = 2'd0,
    CMT_NCO     = 2'd1,
    CMT_START   = 2'd2,
    CMT_DISABLE = 2'd3
  } cmt_kind_e;

  typedef struct packed {
    cmt_kind_e       kind;
    logic [CH_W-1:0] ch;
    logic [GEN_W-1:0] gen;
    chan_cfg_t       cfg;
    nco_set_t        nco;
    logic [SC_W-1:0] start_sc;
  } trk_cmt_t;

  typedef struct packed {
    logic [CH_W-1:0]   ch;
    logic [GEN_W-1:0]  gen;
    logic [RATE_W-1:0] carr_rate;
    logic [RATE_W-1:0] code_rate;
    logic              jump;
    jump_dir_e         jump_dir;
    logic              sec_known;
    logic [SEC_W-1:0]  sec_offset;
  } nco_upd_t;

  typedef struct packed {
    logic              valid;
    logic [CH_W-1:0]   ch;
    logic [1:0]        advance;
    logic              restart;
  } chip_req_t;

  typedef struct packed {
    logic [CH_W-1:0]                    ch;
    logic [GEN_W-1:0]                   gen;
    logic                               band;
    logic                               partial;
    sig_type_e                          sig;
    logic [QUARTER_W-1:0]               quarter;
    logic                               jump;
    jump_dir_e                          jump_dir;
    logic [SEC_W-1:0]                   sec_count;
    logic [SC_W-1:0]                    sc;
    logic [31:0]                        ms_count;
    logic [PHASE_W-1:0]                 carr_phase;
    logic [PHASE_W-1:0]                 code_frac;
    logic [NUM_TAPS-1:0][TAP_W-1:0]     tap_i;
    logic [NUM_TAPS-1:0][TAP_W-1:0]     tap_q;
  } dump_t;

  typedef struct packed {
    logic [CH_W-1:0]    ch;
    logic [GEN_W-1:0]   gen;
    logic               band;
    logic [CHIP_W-1:0]  code_chip;
    logic [PHASE_W-1:0] code_frac;
    logic [PHASE_W-1:0] carr_phase;
    logic [31:0]        carr_cycles;
    logic [RATE_W-1:0]  carr_rate;
    logic [RATE_W-1:0]  code_rate;
    logic [31:0]        ms_count;
    sig_type_e          sig;
    logic               sec_known;
    logic [SEC_W-1:0]   sec_chip;
  } meas_t;

  typedef struct packed {
    logic [JOB_W-1:0]   job;
    logic [CH_W-1:0]    ch;
    logic [GEN_W-1:0]   gen;
    nco_set_t           nco;
    logic [SC_W-1:0]    start_sc;
    logic               refused;
  } start_req_t;

  typedef struct packed {
    logic [JOB_W-1:0] job;
    logic             locked;
  } confirm_t;

  // Loop configuration, per channel
  typedef struct packed {
    logic [15:0] pll_k1;
    logic [15:0] pll_k2;
    logic [15:0] fll_k1;
    logic [15:0] dll_k1;
    logic [3:0]  alpha_log2;
    logic [15:0] lock_thresh;
    logic        fll_en;
  } loop_cfg_t;

  typedef struct packed {
    logic [CH_W-1:0]  l1_ch;
    logic [CH_W-1:0]  l5_ch;
    logic [GEN_W-1:0] l5_gen;
    logic [31:0]      code_bias;
  } seed_req_t;

  typedef struct packed {
    logic               locked;
    logic               bit_sync;
    logic               false_lock;
    logic [15:0]        cn0;
    logic [15:0]        slips;
    logic [TAP_W-1:0]   prompt_i;
    logic [TAP_W-1:0]   prompt_q;
    logic [RATE_W-1:0]  carr_rate;
    logic [PHASE_W-1:0] code_phase;
    logic [NUM_TAPS-1:0][15:0] tap_amp;
    logic [15:0]        mp_asym;
    logic [JUMPS_W-1:0] jumps;
    jump_dir_e          jump_dir;
    logic [BUMP_W-1:0]  bump;
    logic               sec_known;
    logic [SEC_W-1:0]   sec_chip;
  } ch_status_t;

  // Record types
  typedef enum logic [7:0] {
    REC_ACQ  = 8'h01,
    REC_MEAS = 8'h02,
    REC_CORR = 8'h03
  } rec_type_e;

  typedef enum logic [7:0] {
    ACQ_ACQUIRED       = 8'h00,
    ACQ_VERIFIED       = 8'h01,
    ACQ_NOT_FOUND      = 8'h02,
    ACQ_CAPTURED       = 8'h03,
    ACQ_FALSE_ALARM    = 8'h04,
    ACQ_ABORT_RESTART  = 8'h10,
    ACQ_ABORT_PARITY   = 8'h11,
    ACQ_ABORT_HOST     = 8'h12,
    ACQ_ABORT_NO_SNAP  = 8'h13,
    ACQ_ABORT_RESET    = 8'h14,
    ACQ_ABORT_TIMEOUT  = 8'h15
  } acq_status_e;

  typedef struct packed {
    logic [BIN_W-1:0]         bin;
    logic signed [DOPP_W-1:0] dopp;
    logic [NC_W-1:0]          value;
  } peak_t;

  // Job outcome from gnl_det, formatted into a record by gnl_time
  typedef struct packed {
    logic [JOB_W-1:0]              job;
    logic [TAG_W-1:0]              tag;
    acq_status_e                   status;
    logic [3:0]                    attempt;
    logic                          saturated;
    logic                          handoff;
    logic [SC_W-1:0]               capture_sc;
    logic [MAX_PEAKS-1:0][$bits(peak_t)-1:0] peaks;
    logic [NC_W-1:0]               floor;
    logic [NC_W-1:0]               threshold;
    logic [31:0]                   crossings;
    logic [2:0]                    tests_run;
    logic [2:0]                    tests_passed;
    logic [2:0]                    peaks_verified;
    logic [31:0]                   cycles;
  } acq_result_t;

  // Correlation record source, one per dump taken by gnl_loop
  typedef struct packed {
    dump_t       dump;
    logic        locked;
    logic [15:0] cn0;
  } corr_t;

  typedef logic [REC_W-1:0] rec_t;

endpackage
