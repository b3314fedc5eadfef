// Types shared by the CFR stages, the pulse builder and the clipper
package dr_cfr_pkg;
  import dr_pkg::*;

  localparam int unsigned DR_CFR_HALF_TAPS = 128;
  localparam int unsigned DR_CFR_CENTRE = 127;
  localparam int unsigned DR_CFR_TAP_W = 8;
  localparam int unsigned DR_CFR_WINDOW_MIN = 16;
  localparam int unsigned DR_CFR_WINDOW_MAX = 32;
  localparam int unsigned DR_CFR_BUSY_CYCLES = 129;
  localparam int unsigned DR_CFR_BANK_ENTRIES = 8;
  localparam int unsigned DR_CFR_BANKS = DR_CFR_HALF_TAPS / DR_CFR_BANK_ENTRIES;
  localparam logic signed [DR_SAMPLE_W-1:0] DR_CFR_UNITY = 16'sd16384;

  // Latency of dr_rsqrt, checked against the instance in simulation
  localparam int unsigned DR_CFR_RSQRT_LATENCY = 20;

  // Stage latency inside dr_cfr. It fixes the detector's assignment delay,
  // which the peak-to-dropped latencies expose, so it stays at 119 although
  // the clipper no longer needs the cycles.
  localparam int unsigned DR_CFR_STAGE_LATENCY = 119;
  localparam int unsigned DR_CFR_CLIP_LATENCY =
      DR_CFR_STAGES * DR_LAT_CFR_STAGE + DR_LAT_CLIP - DR_CFR_STAGES * DR_CFR_STAGE_LATENCY;

  // The clipper's own short reciprocal square root
  localparam int unsigned DR_CLIP_RSQRT_LATENCY = 7;
  localparam int unsigned DR_CLIP_RECIPROCAL_W = 16;

  // Cycles from a generator assignment to the stage output of the first pair
  // it corrects, and from that pair's entry to the peak pair's entry
  localparam int unsigned DR_CFR_GEN_TAIL = 8;
  localparam int unsigned DR_CFR_LEAD = 64;

  // A peak handed from the detector to a generator
  typedef struct packed {
    dr_iq_t weight;
    logic   lane;
    logic   window_seq;
    logic   bank;
  } dr_cfr_peak_t;

  // Users of the path's shared dr_rsqrt
  typedef enum logic [1:0] {
    DR_CFR_ROOT_FIRST  = 2'd0,
    DR_CFR_ROOT_SECOND = 2'd1,
    DR_CFR_ROOT_BUILD  = 2'd2
  } dr_cfr_root_user_e;

  typedef struct packed {dr_cfr_root_user_e user;} dr_cfr_root_tag_t;

  typedef struct packed {
    logic [DR_POWER_W-1:0] power;
    dr_cfr_root_tag_t      tag;
  } dr_cfr_root_req_t;

  typedef struct packed {
    logic [23:0]      y;
    logic [3:0]       shift;
    logic             zero;
    dr_cfr_root_tag_t tag;
  } dr_cfr_root_rsp_t;

  // Reads of one stage from the shared pulse table, one per RAM, and their data
  localparam int unsigned DR_CFR_TABLE_ADDR_W = 4;

  typedef struct packed {
    logic [DR_CFR_BANKS-1:0]                          even_en;
    logic [DR_CFR_BANKS-1:0][DR_CFR_TABLE_ADDR_W-1:0] even_addr;
    logic [DR_CFR_BANKS-1:0]                          odd_en;
    logic [DR_CFR_BANKS-1:0][DR_CFR_TABLE_ADDR_W-1:0] odd_addr;
  } dr_cfr_table_req_t;

  typedef struct packed {
    dr_iq_t [DR_CFR_BANKS-1:0] even_data;
    dr_iq_t [DR_CFR_BANKS-1:0] odd_data;
  } dr_cfr_table_rsp_t;

  // One pulse tap written by the builder, tap 127 is the centre
  typedef struct packed {
    logic [DR_CFR_TAP_W-1:0] tap;
    dr_iq_t                  value;
  } dr_cfr_write_t;

endpackage
