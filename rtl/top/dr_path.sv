// One transmit path: dr_duc, dr_cfr, dr_dpd_act and dr_txout in series.
// The path takes its own copy of the active configuration, the commit pulse and
// the pulse-build controls one cycle after dr_regs, so the copy changes in the
// cycle after the strobe. Event flags to the counters and the pulse-build busy
// flag leave through registers. The actuator is shared between software and
// the loop through dr_dpd_arb, kept here so that the path run times it.
module dr_path
  import dr_pkg::*;
#(
    parameter dr_cfg_t CFG = DR_CFG_DEFAULT,
    parameter type req_t = dr_dpd_req_t,
    parameter type rsp_t = dr_dpd_rsp_t,
    localparam int unsigned AXIS_DATA_W = 32
) (
    input logic clk,
    input logic rst_n,
    input logic frame_strobe,

    // Configuration from dr_regs, one cycle ahead of the path
    input  dr_path_cfg_t cfg,
    input  logic         commit,
    input  dr_duc_cfg_t  shadow_carriers,
    input  logic         build_start,
    output logic         build_busy,

    input dr_side_t side,

    // NCO synchronization
    input  logic [DR_MAX_CARRIERS-1:0][31:0] nco_sync_phase,
    output logic [DR_MAX_CARRIERS-1:0][31:0] nco_phase,

    // Carrier streams
    input  logic [CFG.carriers-1:0]                  s_axis_tvalid,
    output logic [CFG.carriers-1:0]                  s_axis_tready,
    input  logic [CFG.carriers-1:0][AXIS_DATA_W-1:0] s_axis_tdata,

    // DAC
    output logic [DR_LANES-1:0][AXIS_DATA_W-1:0] dac_data,
    output logic                                 dac_valid,

    // Actuator input, the capture reference tap
    output dr_pair_t capture_tap,

    // Dual-band partner, the outputs leave flops of the actuator
    output dr_dpd_power_t partner_power,
    input  dr_dpd_power_t partner_power_in,
    output logic          pair_pending,
    input  logic          partner_pending,
    input  logic          pair_swap,

    // Actuator requests from dr_regs
    input  logic sw_req_valid,
    output logic sw_req_ready,
    input  req_t sw_req,
    output logic sw_rsp_valid,
    output rsp_t sw_rsp,

    // Actuator requests from the loop
    input  logic lock,
    input  logic loop_req_valid,
    output logic loop_req_ready,
    input  req_t loop_req,
    output logic loop_rsp_valid,
    output rsp_t loop_rsp,

    // Status and events
    output dr_dpd_status_t                     dpd_status,
    output logic                               protect,
    output logic           [DR_CFR_STAGES-1:0] pulse_valid,
    output logic           [ CFG.carriers-1:0] underflow,
    output logic                               combiner_sat,
    output logic           [DR_CFR_STAGES-1:0] cfr_dropped,
    output logic                               dpd_sat,
    output logic                               tx_sat,
    output logic                               protect_event,
    output logic           [   DR_POWER_W-1:0] meter_avg,
    output logic           [   DR_POWER_W-1:0] meter_peak,
    input  logic                               protect_clear,
    input  logic                               meter_peak_clear,

    // Pair protection, window sums to and from the partner path
    input  logic [      DR_POWER_W-1:0] pair_threshold,
    output logic [DR_PROTECT_SUM_W-1:0] protect_sum,
    input  logic [DR_PROTECT_SUM_W-1:0] partner_sum
);

  // Local configuration copy
  dr_path_cfg_t cfg_q;
  dr_duc_cfg_t shadow_q;
  logic commit_q;
  logic build_start_q;
  logic protect_clear_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_q <= '0;
      shadow_q <= '0;
      commit_q <= 1'b0;
      build_start_q <= 1'b0;
      protect_clear_q <= 1'b0;
    end else begin
      cfg_q <= cfg;
      shadow_q <= shadow_carriers;
      commit_q <= commit;
      build_start_q <= build_start;
      protect_clear_q <= protect_clear;
    end
  end

  // Upconverter
  dr_pair_t duc_out;
  logic [CFG.carriers-1:0] duc_underflow;
  logic duc_sat;

  dr_duc #(
      .CFG(CFG)
  ) u_duc (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg           (cfg_q.duc),
      .commit        (commit_q),
      .frame_strobe  (frame_strobe),
      .nco_sync_phase(nco_sync_phase),
      .nco_phase     (nco_phase),
      .s_axis_tvalid (s_axis_tvalid),
      .s_axis_tready (s_axis_tready),
      .s_axis_tdata  (s_axis_tdata),
      .side          (side),
      .out           (duc_out),
      .underflow     (duc_underflow),
      .combiner_sat  (duc_sat)
  );

  // Crest factor reduction
  dr_pair_t cfr_out;
  logic [DR_CFR_STAGES-1:0] cfr_drop;
  logic cfr_build_busy;

  dr_cfr #(
      .CFG(CFG)
  ) u_cfr (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg            (cfg_q.cfr),
      .shadow_carriers(shadow_q),
      .build_start    (build_start_q),
      .build_busy     (cfr_build_busy),
      .in             (duc_out),
      .out            (cfr_out),
      .dropped        (cfr_drop),
      .pulse_valid    (pulse_valid)
  );

  assign capture_tap = cfr_out;

  // Busy flag to dr_regs
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      build_busy <= 1'b0;
    end else begin
      build_busy <= cfr_build_busy;
    end
  end

  // Actuator arbiter
  logic act_req_valid;
  logic act_req_ready;
  req_t act_req;
  logic act_rsp_valid;
  rsp_t act_rsp;

  dr_dpd_arb #(
      .req_t(req_t),
      .rsp_t(rsp_t)
  ) u_arb (
      .clk           (clk),
      .rst_n         (rst_n),
      .lock          (lock),
      .sw_req_valid  (sw_req_valid),
      .sw_req_ready  (sw_req_ready),
      .sw_req        (sw_req),
      .sw_rsp_valid  (sw_rsp_valid),
      .sw_rsp        (sw_rsp),
      .loop_req_valid(loop_req_valid),
      .loop_req_ready(loop_req_ready),
      .loop_req      (loop_req),
      .loop_rsp_valid(loop_rsp_valid),
      .loop_rsp      (loop_rsp),
      .act_req_valid (act_req_valid),
      .act_req_ready (act_req_ready),
      .act_req       (act_req),
      .act_rsp_valid (act_rsp_valid),
      .act_rsp       (act_rsp)
  );

  // Predistortion
  dr_pair_t dpd_out;
  logic dpd_saturation;

  dr_dpd_act #(
      .CFG  (CFG),
      .req_t(req_t),
      .rsp_t(rsp_t)
  ) u_dpd (
      .clk             (clk),
      .rst_n           (rst_n),
      .bypass          (!cfg_q.dpd_enable),
      .frame_strobe    (frame_strobe),
      .pair            (cfg_q.pair),
      .pair_swap       (pair_swap),
      .partner_pending (partner_pending),
      .pair_pending    (pair_pending),
      .partner_power_in(partner_power_in),
      .partner_power   (partner_power),
      .in              (cfr_out),
      .out             (dpd_out),
      .req_valid       (act_req_valid),
      .req_ready       (act_req_ready),
      .req             (act_req),
      .rsp_valid       (act_rsp_valid),
      .rsp             (act_rsp),
      .status          (dpd_status),
      .saturation      (dpd_saturation)
  );

  // Pair threshold, taken with the rest of the configuration
  logic [DR_POWER_W-1:0] pair_threshold_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pair_threshold_q <= '0;
    end else begin
      pair_threshold_q <= pair_threshold;
    end
  end

  // Output stage
  logic tx_saturation;
  logic protect_trip;

  dr_txout #(
      .CFG(CFG)
  ) u_txout (
      .clk             (clk),
      .rst_n           (rst_n),
      .cfg             (cfg_q.txout),
      .protect_clear   (protect_clear_q),
      .pair_mode       (cfg_q.pair),
      .pair_threshold  (pair_threshold_q),
      .pair_power      (protect_sum),
      .partner_power   (partner_sum),
      .in              (dpd_out),
      .dac_data        (dac_data),
      .dac_valid       (dac_valid),
      .protect         (protect),
      .protect_event   (protect_trip),
      .saturation      (tx_saturation),
      .meter_avg       (meter_avg),
      .meter_peak      (meter_peak),
      .meter_peak_clear(meter_peak_clear)
  );

  // Event registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      underflow <= '0;
      combiner_sat <= 1'b0;
      cfr_dropped <= '0;
      dpd_sat <= 1'b0;
      tx_sat <= 1'b0;
      protect_event <= 1'b0;
    end else begin
      underflow <= duc_underflow;
      combiner_sat <= duc_sat;
      cfr_dropped <= cfr_drop;
      dpd_sat <= dpd_saturation;
      tx_sat <= tx_saturation;
      protect_event <= protect_trip;
    end
  end

  logic unused;
  assign unused = cfg_q.enable;

`ifndef SYNTHESIS
  a_commit_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) commit_q |=> !commit_q);

  a_config_only_at_commit :
  assert property (@(posedge clk) disable iff (!rst_n) !commit_q |-> $stable(
      cfg_q
  ) || $past(
      !rst_n
  ));
`endif

endmodule
