// Darter-DFE shared types and constants
package dr_pkg;

  // Compile-time configuration
  typedef struct packed {
    int unsigned paths;
    int unsigned carriers;
    int unsigned generators;
    int unsigned pulse_taps;
    int unsigned branches;
    int unsigned lut_bins;
    int unsigned coeffs;
    int unsigned capture_depth;
    int unsigned memory_depth;
    int unsigned rx_chains;
  } dr_cfg_t;

  localparam dr_cfg_t DR_CFG_DEFAULT = '{
      paths: 8,
      carriers: 4,
      generators: 6,
      pulse_taps: 255,
      branches: 8,
      lut_bins: 128,
      coeffs: 32,
      capture_depth: 8192,
      memory_depth: 16,
      rx_chains: 1
  };

  // Upper bounds for run-time structures
  localparam int unsigned DR_MAX_PATHS = 8;
  localparam int unsigned DR_MAX_CARRIERS = 4;
  localparam int unsigned DR_MAX_BRANCHES = 8;
  localparam int unsigned DR_MAX_PAIRS = DR_MAX_PATHS / 2;
  localparam int unsigned DR_CFR_STAGES = 2;
  localparam int unsigned DR_LANES = 2;
  localparam int unsigned DR_PATH_W = 3;
  localparam int unsigned DR_CARRIER_W = 2;
  localparam int unsigned DR_BRANCH_W = 3;
  localparam int unsigned DR_BIN_W = 7;
  localparam int unsigned DR_DELAY_W = 4;
  localparam int unsigned DR_TIME_W = 22;

  // Samples
  localparam int unsigned DR_SAMPLE_W = 16;
  localparam int unsigned DR_POWER_W = 32;
  localparam int unsigned DR_GAIN_W = 16;

  // Protection window sum of eight output pairs
  localparam int unsigned DR_PROTECT_SUM_W = DR_POWER_W + 4;

  typedef logic signed [DR_SAMPLE_W-1:0] dr_real_t;

  // Clamp to the 16-bit sample range
  function automatic dr_real_t dr_saturate(input logic signed [63:0] value);
    dr_real_t result = value[DR_SAMPLE_W-1:0];
    if (value > 64'sd32767) result = 16'sh7fff;
    if (value < -64'sd32768) result = 16'sh8000;
    return result;
  endfunction

  // I in the low half, as on the carrier streams
  typedef struct packed {
    dr_real_t q;
    dr_real_t i;
  } dr_iq_t;

  typedef enum logic [1:0] {
    DR_RAMP_NONE = 2'd0,
    DR_RAMP_UP   = 2'd1,
    DR_RAMP_DOWN = 2'd2
  } dr_ramp_e;

  // Per-cycle sideband, stamped at the DUC output and delayed with the samples
  typedef struct packed {
    logic       window;
    logic       window_seq;
    logic       epoch;
    dr_ramp_e   ramp;
    logic [3:0] ramp_log2;
    logic [6:0] ramp_step;
  } dr_side_t;

  // Two samples per cycle, lane 0 is the earlier one
  typedef struct packed {
    dr_side_t              side;
    dr_iq_t [DR_LANES-1:0] lane;
  } dr_pair_t;

  // Fixed latencies in cycles from the DUC output
  localparam int unsigned DR_LAT_CFR_STAGE = 128;
  localparam int unsigned DR_LAT_CLIP = 8;
  localparam int unsigned DR_LAT_DPD = 24;
  localparam int unsigned DR_LAT_TXOUT = 8;
  localparam int unsigned DR_LAT_DUC_TO_DAC =
      DR_CFR_STAGES * DR_LAT_CFR_STAGE + DR_LAT_CLIP + DR_LAT_DPD + DR_LAT_TXOUT;

  // Carrier settings
  typedef enum logic [1:0] {
    DR_RATE_122M88 = 2'd0,
    DR_RATE_61M44  = 2'd1,
    DR_RATE_30M72  = 2'd2
  } dr_rate_e;

  typedef struct packed {
    logic                 enable;
    dr_rate_e             rate;
    logic [DR_GAIN_W-1:0] gain;
    logic [31:0]          nco_step;
  } dr_carrier_cfg_t;

  typedef struct packed {
    logic                                  nco_sync_enable;
    logic [DR_PATH_W-1:0]                  nco_sync_path;
    dr_carrier_cfg_t [DR_MAX_CARRIERS-1:0] carrier;
  } dr_duc_cfg_t;

  // Crest factor reduction
  typedef struct packed {
    logic [DR_SAMPLE_W-1:0] threshold;
    logic [5:0]             half_window;
  } dr_cfr_stage_cfg_t;

  typedef struct packed {
    logic [1:0]                            stages;
    dr_cfr_stage_cfg_t [DR_CFR_STAGES-1:0] stage;
    logic [DR_SAMPLE_W-1:0]                clip_threshold;
  } dr_cfr_cfg_t;

  // Magnitude that indexes a branch, code 3 is reserved and acts as own
  typedef enum logic [1:0] {
    DR_SOURCE_OWN     = 2'd0,
    DR_SOURCE_PARTNER = 2'd1,
    DR_SOURCE_JOINT   = 2'd2
  } dr_index_source_e;

  // Actuator branch structure, stored per bank
  typedef struct packed {
    logic [DR_MAX_BRANCHES-1:0]                 enable;
    logic [DR_MAX_BRANCHES-1:0][DR_DELAY_W-1:0] sample_delay;
    logic [DR_MAX_BRANCHES-1:0][DR_DELAY_W-1:0] bin_delay;
    dr_index_source_e [DR_MAX_BRANCHES-1:0]     source;
  } dr_dpd_struct_t;

  // |x|^2 of both lanes, sent to the partner path of a pair
  localparam int unsigned DR_DPD_POWER_W = DR_POWER_W;

  typedef logic [DR_LANES-1:0][DR_DPD_POWER_W-1:0] dr_dpd_power_t;

  typedef enum logic [1:0] {
    DR_DPD_OP_LUT    = 2'd0,
    DR_DPD_OP_STRUCT = 2'd1,
    DR_DPD_OP_COMMIT = 2'd2
  } dr_dpd_op_e;

  typedef struct packed {
    dr_dpd_op_e             op;
    logic                   bank;
    logic [DR_BRANCH_W-1:0] branch;
    logic [DR_BIN_W-1:0]    bin;
    dr_iq_t                 value;
    dr_dpd_struct_t         structure;
    logic                   at_strobe;
  } dr_dpd_req_t;

  typedef struct packed {logic refused;} dr_dpd_rsp_t;

  typedef struct packed {
    logic       active_bank;
    logic [1:0] bank_valid;
    logic [1:0] bank_pending;
    logic       pair_wait;
  } dr_dpd_status_t;

  // Output stage
  typedef struct packed {
    logic [DR_GAIN_W-1:0]  gain;
    logic [DR_GAIN_W-1:0]  backoff_gain;
    logic [DR_POWER_W-1:0] protect_threshold;
    logic [3:0]            meter_log2;
  } dr_txout_cfg_t;

  // Per-path run-time configuration
  // pair: the path runs in pair mode with its partner, path p xor 1
  typedef struct packed {
    logic          enable;
    logic          dpd_enable;
    dr_duc_cfg_t   duc;
    dr_cfr_cfg_t   cfr;
    dr_txout_cfg_t txout;
    logic          pair;
  } dr_path_cfg_t;

  // TDD window table, times in cycles of DAC time
  localparam int unsigned DR_WINDOWS = 4;

  typedef struct packed {
    logic                 enable;
    logic [DR_TIME_W-1:0] start;
    logic [DR_TIME_W-1:0] stop;
  } dr_window_t;

  typedef struct packed {
    logic [DR_TIME_W-1:0]        frame_length;
    logic [DR_TIME_W-1:0]        period;
    dr_window_t [DR_WINDOWS-1:0] window;
    logic [3:0]                  ramp_log2;
  } dr_tdd_cfg_t;

  // Receive chain types

  localparam int unsigned DR_ATTEN_W = 6;
  localparam int unsigned DR_ATTEN_MAX = (1 << DR_ATTEN_W) - 1;
  localparam int unsigned DR_RX_WIDE_W = 22;
  localparam int unsigned DR_RX_GUARD_W = 10;
  localparam int unsigned DR_RX_OFFSET_W = 10;
  localparam int unsigned DR_RX_TUSER_W = 2;
  localparam int unsigned DR_RX_TUSER_WINDOW = 0;
  localparam int unsigned DR_RX_TUSER_FRAME_START = 1;

  // Compensated ADC sample, ADC full scale at 2^15 as on the 16-bit ports
  typedef logic signed [DR_RX_WIDE_W-1:0] dr_rx_real_t;

  typedef struct packed {
    dr_rx_real_t q;
    dr_rx_real_t i;
  } dr_rx_iq_t;

  // Receive sideband of one ADC cycle, made by the TDD timer in ADC time
  typedef struct packed {
    logic window;
    logic epoch;
    logic frame_start;
  } dr_rx_side_t;

  // Compensated pair from dr_rx_agc to dr_ddc, lane 0 is the earlier one
  typedef struct packed {
    dr_rx_side_t              side;
    dr_rx_iq_t [DR_LANES-1:0] lane;
  } dr_rx_pair_t;

  // The DDC carriers take the same settings as the DUC carriers
  typedef dr_duc_cfg_t dr_ddc_cfg_t;

  typedef struct packed {
    logic                  manual;
    logic [DR_ATTEN_W-1:0] manual_code;
    logic [3:0]            block_log2;
    logic [DR_POWER_W-1:0] high_threshold;
    logic [DR_POWER_W-1:0] low_threshold;
    logic [DR_ATTEN_W-1:0] attack_step;
    logic [DR_ATTEN_W-1:0] release_step;
    logic [7:0]            quiet_blocks;
    logic [7:0]            analog_latency;
  } dr_agc_cfg_t;

  // Receive window timing of one path, in cycles
  typedef struct packed {
    logic                             continuous;
    logic [DR_RX_GUARD_W-1:0]         guard_tx_rx;
    logic [DR_RX_GUARD_W-1:0]         guard_rx_tx;
    logic signed [DR_RX_OFFSET_W-1:0] offset;
  } dr_rx_timing_t;

  // Receive settings of one path, committed with the rest and taken at the
  // path's receive switch point
  typedef struct packed {
    logic          enable;
    dr_rx_timing_t timing;
    dr_ddc_cfg_t   ddc;
    dr_agc_cfg_t   agc;
  } dr_rx_cfg_t;

  // One-cycle event pulses of one receive path, counted by dr_regs
  typedef struct packed {
    logic [DR_MAX_CARRIERS-1:0] fifo_drop;
    logic [DR_MAX_CARRIERS-1:0] saturation;
    logic                       adc_overrange;
    logic                       valid_drop;
    logic                       attack;
    logic                       release_step;
    logic                       overload;
  } dr_rx_event_t;

  typedef struct packed {
    logic [DR_ATTEN_W-1:0] atten;
    logic                  overload;
  } dr_rx_status_t;

  // Adaptation engine types

  // Solver float: hidden one, no subnormals, infinities or NaNs
  localparam int unsigned DR_FLOAT_EXP_W = 8;
  localparam int unsigned DR_FLOAT_FRAC_W = 23;
  localparam int unsigned DR_FLOAT_BIAS = 127;

  typedef struct packed {
    logic                       sign;
    logic [DR_FLOAT_EXP_W-1:0]  exponent;
    logic [DR_FLOAT_FRAC_W-1:0] fraction;
  } dr_float_t;

  typedef struct packed {
    dr_float_t im;
    dr_float_t re;
  } dr_cfloat_t;

  // Block floating point between dr_corr and dr_solve
  localparam int unsigned DR_COEFF_MAX = 32;
  localparam int unsigned DR_COEFF_W = 5;
  localparam int unsigned DR_SIZE_W = 6;
  localparam int unsigned DR_BFP_W = 32;
  localparam int unsigned DR_BFP_EXP_W = 8;

  typedef struct packed {
    logic signed [DR_BFP_W-1:0] im;
    logic signed [DR_BFP_W-1:0] re;
  } dr_bfp_t;

  typedef enum logic [1:0] {
    DR_SOLVE_MATRIX = 2'd0,
    DR_SOLVE_VECTOR = 2'd1,
    DR_SOLVE_RUN    = 2'd2
  } dr_solve_op_e;

  typedef struct packed {
    dr_solve_op_e                   op;
    logic [DR_COEFF_W-1:0]          row;
    logic [DR_COEFF_W-1:0]          col;
    dr_bfp_t                        value;
    logic [DR_SIZE_W-1:0]           size;
    logic signed [DR_BFP_EXP_W-1:0] matrix_exp;
    logic signed [DR_BFP_EXP_W-1:0] vector_exp;
    dr_float_t                      rho;
    dr_float_t                      pivot_floor;
  } dr_solve_req_t;

  typedef struct packed {
    logic [DR_COEFF_W-1:0] index;
    logic                  last;
    logic                  failed;
    logic                  overflow;
    dr_cfloat_t            value;
  } dr_solve_rsp_t;

  // Capture
  localparam int unsigned DR_CAP_LEN_W = 4;
  localparam int unsigned DR_LOOP_DELAY_W = 10;

  typedef enum logic [2:0] {
    DR_CAP_OK          = 3'd0,
    DR_CAP_OVERRANGE   = 3'd1,
    DR_CAP_OBS_INVALID = 3'd2,
    DR_CAP_WINDOW_END  = 3'd3,
    DR_CAP_PROTECT     = 3'd4,
    DR_CAP_LOW_POWER   = 3'd5,
    DR_CAP_GAIN_CHANGE = 3'd6,
    DR_CAP_BANK_CHANGE = 3'd7
  } dr_cap_status_e;

  typedef struct packed {
    logic [DR_PATH_W-1:0]       path;
    logic [DR_CAP_LEN_W-1:0]    length_log2;
    logic [DR_TIME_W-1:0]       trigger_offset;
    logic [DR_LOOP_DELAY_W-1:0] loop_delay;
    logic [DR_POWER_W-1:0]      power_floor;
  } dr_cap_req_t;

  typedef struct packed {
    dr_cap_status_e        status;
    logic                  bank;
    logic [DR_POWER_W-1:0] reference_power;
  } dr_cap_rsp_t;

  // Capture buffer reads, one sample of each buffer per cycle
  localparam int unsigned DR_CAP_ADDR_W = 13;
  localparam int unsigned DR_CAP_RD_LAT = 2;

  typedef struct packed {
    logic [DR_CAP_ADDR_W-1:0] reference;
    logic [DR_CAP_ADDR_W-1:0] observation;
  } dr_cap_rd_req_t;

  typedef struct packed {
    dr_iq_t reference;
    dr_iq_t observation;
  } dr_cap_rd_rsp_t;

  // Alignment
  localparam int unsigned DR_LAG_W = 8;
  localparam int unsigned DR_FRAC_LAG_W = 6;
  localparam int unsigned DR_ALIGN_TAPS = 12;
  localparam int unsigned DR_ALIGN_TAP_W = 20;

  typedef struct packed {
    logic [DR_CAP_LEN_W-1:0] length_log2;
    dr_float_t               ref_gain;
  } dr_align_req_t;

  typedef struct packed {
    logic                       failed;
    logic signed [DR_LAG_W-1:0] lag;
    logic [DR_FRAC_LAG_W-1:0]   fraction;
    dr_cfloat_t                 gain;
    dr_float_t                  magnitude;
  } dr_align_rsp_t;

  // Aligned pair streamed to dr_corr, reference and normalized observation
  typedef struct packed {
    logic   last;
    dr_iq_t observation;
    dr_iq_t actuator_input;
  } dr_align_pair_t;

  // Correlation
  localparam int unsigned DR_ORDER_W = 4;
  localparam int unsigned DR_ENERGY_W = 48;

  typedef struct packed {
    dr_dpd_struct_t                             structure;
    logic [DR_MAX_BRANCHES-1:0][DR_ORDER_W-1:0] order;
  } dr_corr_req_t;

  typedef struct packed {
    logic [DR_SIZE_W-1:0]           size;
    logic signed [DR_BFP_EXP_W-1:0] matrix_exp;
    logic signed [DR_BFP_EXP_W-1:0] vector_exp;
    logic [DR_ENERGY_W-1:0]         error_energy;
    logic [DR_ENERGY_W-1:0]         reference_energy;
  } dr_corr_rsp_t;

  // Register window that dr_regs forwards to the adaptation engine
  typedef struct packed {
    logic        write;
    logic [17:0] addr;
    logic [31:0] wdata;
  } dr_reg_req_t;

  typedef struct packed {
    logic        error;
    logic [31:0] rdata;
  } dr_reg_rsp_t;

  // Adaptation settings, snapshotted by dr_loop when it arms a capture
  typedef struct packed {
    logic                            loop_enable;
    logic [DR_MAX_PATHS-1:0]         path_enable;
    dr_float_t                       step;
    dr_float_t                       rho;
    dr_float_t                       pivot_floor;
    dr_float_t                       nmse_margin;
    dr_float_t                       nmse_ceiling;
    dr_float_t                       nmse_target;
    logic [DR_CAP_LEN_W-1:0]         cap_length_log2;
    logic [DR_TIME_W-1:0]            cap_trigger;
    logic [DR_LOOP_DELAY_W-1:0]      cap_loop_delay;
    logic [DR_POWER_W-1:0]           cap_power_floor;
    logic [3:0]                      cap_retries;
    logic [15:0]                     switch_settle;
    logic [7:0]                      converge_count;
    logic [31:0]                     track_interval;
    dr_corr_req_t [DR_MAX_PATHS-1:0] basis;
  } dr_adapt_cfg_t;

  // Software commands to dr_loop
  typedef enum logic [1:0] {
    DR_LOOP_CMD_COEFF    = 2'd0,
    DR_LOOP_CMD_APPLY    = 2'd1,
    DR_LOOP_CMD_REF_GAIN = 2'd2
  } dr_loop_cmd_e;

  typedef struct packed {
    dr_loop_cmd_e          op;
    logic [DR_PATH_W-1:0]  path;
    logic [DR_COEFF_W-1:0] index;
    dr_cfloat_t            value;
  } dr_loop_cmd_t;

  // Work orders inside dr_loop: build a coefficient set, or load one into the idle bank
  localparam int unsigned DR_LOOP_SLOTS = 4;
  localparam int unsigned DR_LOOP_SLOT_W = 2;

  typedef enum logic [1:0] {
    DR_LOOP_BUILD_UPDATE   = 2'd0,
    DR_LOOP_BUILD_COPY     = 2'd1,
    DR_LOOP_BUILD_IDENTITY = 2'd2
  } dr_loop_build_e;

  typedef enum logic [2:0] {
    DR_LOOP_SET_HOUSE    = 3'd0,
    DR_LOOP_SET_ACCEPT   = 3'd1,
    DR_LOOP_SET_ROLLBACK = 3'd2,
    DR_LOOP_SET_IDENTITY = 3'd3,
    DR_LOOP_SET_UPDATE   = 3'd4
  } dr_loop_set_op_e;

  typedef struct packed {
    logic                      load;
    dr_loop_build_e            mode;
    logic [DR_PATH_W-1:0]      path;
    logic [DR_LOOP_SLOT_W-1:0] source;
    logic [DR_LOOP_SLOT_W-1:0] target;
    dr_corr_req_t              source_basis;
    dr_corr_req_t              basis;
    dr_float_t                 step;
  } dr_loop_job_t;

  typedef enum logic [2:0] {
    DR_PHASE_IDLE      = 3'd0,
    DR_PHASE_SETTLE    = 3'd1,
    DR_PHASE_CAPTURE   = 3'd2,
    DR_PHASE_ALIGN     = 3'd3,
    DR_PHASE_CORRELATE = 3'd4,
    DR_PHASE_SOLVE     = 3'd5,
    DR_PHASE_UPDATE    = 3'd6
  } dr_adapt_phase_e;

  // Loop events, in the order of IRQ_STATUS bits 16 to 23
  localparam int unsigned DR_ADAPT_EVENTS = 8;

  typedef struct packed {
    logic rolled_back;
    logic cap_rejected;
    logic iter_done;
    logic converged;
    logic retries_exhausted;
    logic solve_failed;
    logic identity_reload;
    logic diverged;
  } dr_adapt_event_t;

  typedef struct packed {
    logic                         busy;
    logic [DR_PATH_W-1:0]         path;
    dr_adapt_phase_e              phase;
    logic [DR_MAX_PATHS-1:0]      converged;
    logic [DR_MAX_PATHS-1:0]      good_valid;
    logic [DR_MAX_PATHS-1:0]      newer;
    dr_float_t [DR_MAX_PATHS-1:0] nmse;
    dr_float_t [DR_MAX_PATHS-1:0] ref_gain;
    logic [31:0]                  solve_cycles;
    logic [31:0]                  iter_cycles;
    dr_cap_status_e               last_reject;
    logic [DR_PATH_W-1:0]         last_reject_path;
    dr_adapt_event_t              event_pulse;
    logic [DR_PATH_W-1:0]         event_path;
  } dr_adapt_status_t;

endpackage
