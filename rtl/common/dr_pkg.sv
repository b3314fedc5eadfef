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
  } dr_cfg_t;

  localparam dr_cfg_t DR_CFG_DEFAULT = '{
    paths:         8,
    carriers:      4,
    generators:    6,
    pulse_taps:    255,
    branches:      8,
    lut_bins:      128,
    coeffs:        32,
    capture_depth: 8192,
    memory_depth:  16
  };

  // Upper bounds for run-time structures
  localparam int unsigned DR_MAX_PATHS = 8;
  localparam int unsigned DR_MAX_CARRIERS = 4;
  localparam int unsigned DR_MAX_BRANCHES = 8;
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

  typedef logic signed [DR_SAMPLE_W-1:0] dr_real_t;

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
    dr_side_t                 side;
    dr_iq_t [DR_LANES-1:0]    lane;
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
    logic                                    nco_sync_enable;
    logic [DR_PATH_W-1:0]                    nco_sync_path;
    dr_carrier_cfg_t [DR_MAX_CARRIERS-1:0]   carrier;
  } dr_duc_cfg_t;

  // Crest factor reduction
  typedef struct packed {
    logic [DR_SAMPLE_W-1:0] threshold;
    logic [5:0]             half_window;
  } dr_cfr_stage_cfg_t;

  typedef struct packed {
    logic [1:0]                              stages;
    dr_cfr_stage_cfg_t [DR_CFR_STAGES-1:0]   stage;
    logic [DR_SAMPLE_W-1:0]                  clip_threshold;
  } dr_cfr_cfg_t;

  // Actuator branch structure, stored per bank
  typedef struct packed {
    logic [DR_MAX_BRANCHES-1:0]                  enable;
    logic [DR_MAX_BRANCHES-1:0][DR_DELAY_W-1:0]  sample_delay;
    logic [DR_MAX_BRANCHES-1:0][DR_DELAY_W-1:0]  bin_delay;
  } dr_dpd_struct_t;

  typedef enum logic [1:0] {
    DR_DPD_OP_LUT    = 2'd0,
    DR_DPD_OP_STRUCT = 2'd1,
    DR_DPD_OP_COMMIT = 2'd2
  } dr_dpd_op_e;

  typedef struct packed {
    dr_dpd_op_e           op;
    logic                 bank;
    logic [DR_BRANCH_W-1:0] branch;
    logic [DR_BIN_W-1:0]  bin;
    dr_iq_t               value;
    dr_dpd_struct_t       structure;
    logic                 at_strobe;
  } dr_dpd_req_t;

  typedef struct packed {
    logic refused;
  } dr_dpd_rsp_t;

  typedef struct packed {
    logic       active_bank;
    logic [1:0] bank_valid;
    logic [1:0] bank_pending;
  } dr_dpd_status_t;

  // Output stage
  typedef struct packed {
    logic [DR_GAIN_W-1:0]  gain;
    logic [DR_GAIN_W-1:0]  backoff_gain;
    logic [DR_POWER_W-1:0] protect_threshold;
    logic [3:0]            meter_log2;
  } dr_txout_cfg_t;

  // Per-path run-time configuration
  typedef struct packed {
    logic          enable;
    logic          dpd_enable;
    dr_duc_cfg_t   duc;
    dr_cfr_cfg_t   cfr;
    dr_txout_cfg_t txout;
  } dr_path_cfg_t;

  // TDD window table, times in cycles of DAC time
  localparam int unsigned DR_WINDOWS = 4;

  typedef struct packed {
    logic                 enable;
    logic [DR_TIME_W-1:0] start;
    logic [DR_TIME_W-1:0] stop;
  } dr_window_t;

  typedef struct packed {
    logic [DR_TIME_W-1:0]            frame_length;
    logic [DR_TIME_W-1:0]            period;
    dr_window_t [DR_WINDOWS-1:0]     window;
    logic [3:0]                      ramp_log2;
  } dr_tdd_cfg_t;

  // Adaptation engine types

endpackage
