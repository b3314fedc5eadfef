// Darter-DFE top level
module dr_dfe
  import dr_pkg::*;
#(
    parameter dr_cfg_t CFG = DR_CFG_DEFAULT,
    localparam int unsigned AXIL_ADDR_W = 18,
    localparam int unsigned AXIL_DATA_W = 32,
    localparam int unsigned AXIS_DATA_W = 32
) (
    input logic clk,
    input logic rst_n,
    input logic frame_strobe,

    // Register port
    input  logic                     s_axil_awvalid,
    output logic                     s_axil_awready,
    input  logic [  AXIL_ADDR_W-1:0] s_axil_awaddr,
    input  logic                     s_axil_wvalid,
    output logic                     s_axil_wready,
    input  logic [  AXIL_DATA_W-1:0] s_axil_wdata,
    input  logic [AXIL_DATA_W/8-1:0] s_axil_wstrb,
    output logic                     s_axil_bvalid,
    input  logic                     s_axil_bready,
    output logic [              1:0] s_axil_bresp,
    input  logic                     s_axil_arvalid,
    output logic                     s_axil_arready,
    input  logic [  AXIL_ADDR_W-1:0] s_axil_araddr,
    output logic                     s_axil_rvalid,
    input  logic                     s_axil_rready,
    output logic [  AXIL_DATA_W-1:0] s_axil_rdata,
    output logic [              1:0] s_axil_rresp,

    output logic irq,

    // Carrier streams
    input  logic [CFG.paths-1:0][CFG.carriers-1:0]                  s_axis_car_tvalid,
    output logic [CFG.paths-1:0][CFG.carriers-1:0]                  s_axis_car_tready,
    input  logic [CFG.paths-1:0][CFG.carriers-1:0][AXIS_DATA_W-1:0] s_axis_car_tdata,

    // DAC
    output logic [CFG.paths-1:0][DR_LANES-1:0][AXIS_DATA_W-1:0] dac_data,
    output logic [CFG.paths-1:0]                                dac_valid,

    // Observation receiver
    output logic [DR_PATH_W-1:0]                  obs_select,
    output logic                                  obs_select_valid,
    input  logic [ DR_LANES-1:0][AXIS_DATA_W-1:0] obs_data,
    input  logic                                  obs_valid,
    input  logic                                  obs_overrange,

    // Receive ADCs
    input  logic [CFG.paths-1:0][  DR_LANES-1:0][AXIS_DATA_W-1:0] adc_data,
    input  logic [CFG.paths-1:0]                                  adc_valid,
    input  logic [CFG.paths-1:0]                                  adc_overrange,
    output logic [CFG.paths-1:0][DR_ATTEN_W-1:0]                  rx_atten,

    // Receive carrier streams
    output logic [CFG.paths-1:0][CFG.carriers-1:0]                    m_axis_rx_tvalid,
    input  logic [CFG.paths-1:0][CFG.carriers-1:0]                    m_axis_rx_tready,
    output logic [CFG.paths-1:0][CFG.carriers-1:0][  AXIS_DATA_W-1:0] m_axis_rx_tdata,
    output logic [CFG.paths-1:0][CFG.carriers-1:0][DR_RX_TUSER_W-1:0] m_axis_rx_tuser
);

  // Reset release
  logic rst_sync_n;

  dr_reset_sync u_reset_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_n_sync(rst_sync_n)
  );

  // Frame strobe, registered once at the input of dr_tdd for every user
  logic frame_strobe_q;

  // Registers and commit
  dr_path_cfg_t [CFG.paths-1:0] path_cfg;
  dr_duc_cfg_t [CFG.paths-1:0] shadow_carriers;
  logic commit;
  logic [CFG.paths-1:0] build_start;
  logic [CFG.paths-1:0] build_busy;
  dr_tdd_cfg_t shadow_table;
  logic [CFG.paths-1:0] shadow_path_enable;
  logic commit_armed;
  logic builds_busy;
  logic decision_slot;
  logic commit_take;
  logic commit_apply;
  logic timer_sync;
  logic commit_deferred;
  logic table_late;
  logic strobe_mismatch;
  logic strobe_missing;

  logic [CFG.paths-1:0] sw_req_valid;
  logic [CFG.paths-1:0] sw_req_ready;
  dr_dpd_req_t sw_req;
  logic [CFG.paths-1:0] sw_rsp_valid;
  dr_dpd_rsp_t [CFG.paths-1:0] sw_rsp;

  logic engine_req_valid;
  logic engine_req_ready;
  dr_reg_req_t engine_req;
  logic engine_rsp_valid;
  dr_reg_rsp_t engine_rsp;
  dr_adapt_event_t event_pulse;

  logic rx_req_valid;
  logic rx_req_ready;
  dr_reg_req_t rx_req;
  logic rx_rsp_valid;
  dr_reg_rsp_t rx_rsp;
  logic regs_irq;

  dr_dpd_status_t [CFG.paths-1:0] dpd_status;
  logic [CFG.paths-1:0] protect;
  logic [CFG.paths-1:0][DR_CFR_STAGES-1:0] pulse_valid;
  logic [CFG.paths-1:0][CFG.carriers-1:0] underflow;
  logic [CFG.paths-1:0] combiner_sat;
  logic [CFG.paths-1:0][DR_CFR_STAGES-1:0] cfr_dropped;
  logic [CFG.paths-1:0] dpd_sat;
  logic [CFG.paths-1:0] tx_sat;
  logic [CFG.paths-1:0] protect_event;
  logic [CFG.paths-1:0][DR_POWER_W-1:0] meter_avg;
  logic [CFG.paths-1:0][DR_POWER_W-1:0] meter_peak;
  logic [CFG.paths-1:0] protect_clear;
  logic [CFG.paths-1:0] meter_peak_clear;

  dr_regs #(
      .CFG(CFG),
      .req_t(dr_dpd_req_t),
      .rsp_t(dr_dpd_rsp_t),
      .reg_req_t(dr_reg_req_t),
      .reg_rsp_t(dr_reg_rsp_t)
  ) u_regs (
      .clk               (clk),
      .rst_n             (rst_sync_n),
      .s_axil_awvalid    (s_axil_awvalid),
      .s_axil_awready    (s_axil_awready),
      .s_axil_awaddr     (s_axil_awaddr),
      .s_axil_wvalid     (s_axil_wvalid),
      .s_axil_wready     (s_axil_wready),
      .s_axil_wdata      (s_axil_wdata),
      .s_axil_wstrb      (s_axil_wstrb),
      .s_axil_bvalid     (s_axil_bvalid),
      .s_axil_bready     (s_axil_bready),
      .s_axil_bresp      (s_axil_bresp),
      .s_axil_arvalid    (s_axil_arvalid),
      .s_axil_arready    (s_axil_arready),
      .s_axil_araddr     (s_axil_araddr),
      .s_axil_rvalid     (s_axil_rvalid),
      .s_axil_rready     (s_axil_rready),
      .s_axil_rdata      (s_axil_rdata),
      .s_axil_rresp      (s_axil_rresp),
      .irq               (regs_irq),
      .path_cfg          (path_cfg),
      .shadow_carriers   (shadow_carriers),
      .commit            (commit),
      .build_start       (build_start),
      .build_busy        (build_busy),
      .shadow_table      (shadow_table),
      .shadow_path_enable(shadow_path_enable),
      .commit_armed      (commit_armed),
      .builds_busy       (builds_busy),
      .commit_take       (commit_take),
      .commit_apply      (commit_apply),
      .timer_sync        (timer_sync),
      .commit_deferred   (commit_deferred),
      .table_late        (table_late),
      .strobe_mismatch   (strobe_mismatch),
      .strobe_missing    (strobe_missing),
      .dpd_req_valid     (sw_req_valid),
      .dpd_req_ready     (sw_req_ready),
      .dpd_req           (sw_req),
      .dpd_rsp_valid     (sw_rsp_valid),
      .dpd_rsp           (sw_rsp),
      .reg_req_valid     (engine_req_valid),
      .reg_req_ready     (engine_req_ready),
      .reg_req           (engine_req),
      .reg_rsp_valid     (engine_rsp_valid),
      .reg_rsp           (engine_rsp),
      .event_pulse       (event_pulse),
      .rx_req_valid      (rx_req_valid),
      .rx_req_ready      (rx_req_ready),
      .rx_req            (rx_req),
      .rx_rsp_valid      (rx_rsp_valid),
      .rx_rsp            (rx_rsp),
      .dpd_status        (dpd_status),
      .protect           (protect),
      .pulse_valid       (pulse_valid),
      .underflow         (underflow),
      .combiner_sat      (combiner_sat),
      .cfr_dropped       (cfr_dropped),
      .dpd_sat           (dpd_sat),
      .tx_sat            (tx_sat),
      .protect_event     (protect_event),
      .meter_avg         (meter_avg),
      .meter_peak        (meter_peak),
      .protect_clear     (protect_clear),
      .meter_peak_clear  (meter_peak_clear)
  );

  // TDD timer
  dr_side_t [CFG.paths-1:0] side;
  dr_rx_timing_t [CFG.paths-1:0] rx_timing;
  dr_rx_side_t [CFG.paths-1:0] rx_side;
  logic [CFG.paths-1:0] rx_switch;

  dr_tdd #(
      .CFG(CFG)
  ) u_tdd (
      .clk               (clk),
      .rst_n             (rst_sync_n),
      .frame_strobe      (frame_strobe),
      .frame_strobe_q    (frame_strobe_q),
      .shadow_table      (shadow_table),
      .shadow_path_enable(shadow_path_enable),
      .commit_armed      (commit_armed),
      .builds_busy       (builds_busy),
      .decision_slot     (decision_slot),
      .commit_take       (commit_take),
      .commit_apply      (commit_apply),
      .timer_sync        (timer_sync),
      .commit_deferred   (commit_deferred),
      .table_late        (table_late),
      .strobe_mismatch   (strobe_mismatch),
      .strobe_missing    (strobe_missing),
      .side              (side),
      .rx_timing         (rx_timing),
      .rx_side           (rx_side),
      .rx_switch         (rx_switch)
  );

  // NCO synchronization
  logic [CFG.paths-1:0][DR_PATH_W-1:0] nco_sync_path;
  logic [CFG.paths-1:0][DR_MAX_CARRIERS-1:0][31:0] nco_phase;
  logic [CFG.paths-1:0][DR_MAX_CARRIERS-1:0][31:0] nco_sync_phase;

  always_comb begin
    for (int p = 0; p < CFG.paths; p++) begin
      nco_sync_path[p] = path_cfg[p].duc.nco_sync_path;
    end
  end

  dr_nco_sync_select #(
      .CFG(CFG)
  ) u_nco_sync (
      .clk           (clk),
      .source        (nco_sync_path),
      .nco_phase     (nco_phase),
      .nco_sync_phase(nco_sync_phase)
  );

  // Transmit paths
  dr_pair_t [CFG.paths-1:0] capture_tap;
  logic [CFG.paths-1:0] dpd_lock;
  logic [CFG.paths-1:0] loop_req_valid;
  logic [CFG.paths-1:0] loop_req_ready;
  dr_dpd_req_t loop_req;
  logic [CFG.paths-1:0] loop_rsp_valid;
  dr_dpd_rsp_t [CFG.paths-1:0] loop_rsp;

  // Dual-band partners, path p with path p xor 1. Both paths of a pair
  // compare with the even path's threshold, and a clear on either path of a
  // pair clears both. The engine's pair pulse is not built yet, so pair
  // swaps happen only at the frame strobe.
  dr_dpd_power_t [CFG.paths-1:0] partner_power;
  dr_dpd_power_t [CFG.paths-1:0] partner_power_in;
  logic [CFG.paths-1:0] pair_pending;
  logic [CFG.paths-1:0] partner_pending;
  logic [CFG.paths-1:0] pair_swap;
  logic [CFG.paths-1:0][DR_POWER_W-1:0] pair_threshold;
  logic [CFG.paths-1:0][DR_PROTECT_SUM_W-1:0] protect_sum;
  logic [CFG.paths-1:0][DR_PROTECT_SUM_W-1:0] partner_sum;
  logic [CFG.paths-1:0] pair_protect_clear;

  assign pair_swap = '0;

  for (genvar p = 0; p < CFG.paths; p++) begin : g_partner
    localparam int unsigned EVEN = p & ~1;
    localparam int unsigned PARTNER = p ^ 1;

    assign pair_threshold[p] = path_cfg[EVEN].txout.protect_threshold;

    if (PARTNER < CFG.paths) begin : g_paired
      assign partner_power_in[p] = partner_power[PARTNER];
      assign partner_pending[p] = pair_pending[PARTNER];
      assign partner_sum[p] = protect_sum[PARTNER];
      assign pair_protect_clear[p] = protect_clear[p] ||
          (path_cfg[p].pair && protect_clear[PARTNER]);
    end else begin : g_unpaired
      assign partner_power_in[p] = '0;
      assign partner_pending[p] = 1'b0;
      assign partner_sum[p] = '0;
      assign pair_protect_clear[p] = protect_clear[p];
    end
  end

  for (genvar p = 0; p < CFG.paths; p++) begin : g_path
    dr_path #(
        .CFG  (CFG),
        .req_t(dr_dpd_req_t),
        .rsp_t(dr_dpd_rsp_t)
    ) u_path (
        .clk             (clk),
        .rst_n           (rst_sync_n),
        .frame_strobe    (frame_strobe_q),
        .cfg             (path_cfg[p]),
        .commit          (commit),
        .shadow_carriers (shadow_carriers[p]),
        .build_start     (build_start[p]),
        .build_busy      (build_busy[p]),
        .side            (side[p]),
        .nco_sync_phase  (nco_sync_phase[p]),
        .nco_phase       (nco_phase[p]),
        .s_axis_tvalid   (s_axis_car_tvalid[p]),
        .s_axis_tready   (s_axis_car_tready[p]),
        .s_axis_tdata    (s_axis_car_tdata[p]),
        .dac_data        (dac_data[p]),
        .dac_valid       (dac_valid[p]),
        .capture_tap     (capture_tap[p]),
        .partner_power   (partner_power[p]),
        .partner_power_in(partner_power_in[p]),
        .pair_pending    (pair_pending[p]),
        .partner_pending (partner_pending[p]),
        .pair_swap       (pair_swap[p]),
        .sw_req_valid    (sw_req_valid[p]),
        .sw_req_ready    (sw_req_ready[p]),
        .sw_req          (sw_req),
        .sw_rsp_valid    (sw_rsp_valid[p]),
        .sw_rsp          (sw_rsp[p]),
        .lock            (dpd_lock[p]),
        .loop_req_valid  (loop_req_valid[p]),
        .loop_req_ready  (loop_req_ready[p]),
        .loop_req        (loop_req),
        .loop_rsp_valid  (loop_rsp_valid[p]),
        .loop_rsp        (loop_rsp[p]),
        .dpd_status      (dpd_status[p]),
        .protect         (protect[p]),
        .pulse_valid     (pulse_valid[p]),
        .underflow       (underflow[p]),
        .combiner_sat    (combiner_sat[p]),
        .cfr_dropped     (cfr_dropped[p]),
        .dpd_sat         (dpd_sat[p]),
        .tx_sat          (tx_sat[p]),
        .protect_event   (protect_event[p]),
        .meter_avg       (meter_avg[p]),
        .meter_peak      (meter_peak[p]),
        .protect_clear   (pair_protect_clear[p]),
        .meter_peak_clear(meter_peak_clear[p]),
        .pair_threshold  (pair_threshold[p]),
        .protect_sum     (protect_sum[p]),
        .partner_sum     (partner_sum[p])
    );
  end

  // Adaptation engine
  dr_adapt #(
      .CFG      (CFG),
      .reg_req_t(dr_reg_req_t),
      .reg_rsp_t(dr_reg_rsp_t),
      .dpd_req_t(dr_dpd_req_t),
      .dpd_rsp_t(dr_dpd_rsp_t)
  ) u_adapt (
      .clk             (clk),
      .rst_n           (rst_sync_n),
      .reg_req_valid   (engine_req_valid),
      .reg_req_ready   (engine_req_ready),
      .reg_req         (engine_req),
      .reg_rsp_valid   (engine_rsp_valid),
      .reg_rsp         (engine_rsp),
      .capture_tap     (capture_tap),
      .path_cfg        (path_cfg),
      .dpd_status      (dpd_status),
      .protect         (protect),
      .dpd_req_valid   (loop_req_valid),
      .dpd_req_ready   (loop_req_ready),
      .dpd_req         (loop_req),
      .dpd_rsp_valid   (loop_rsp_valid),
      .dpd_rsp         (loop_rsp),
      .dpd_lock        (dpd_lock),
      .obs_select      (obs_select),
      .obs_select_valid(obs_select_valid),
      .obs_data        (obs_data),
      .obs_valid       (obs_valid),
      .obs_overrange   (obs_overrange),
      .event_pulse     (event_pulse)
  );

  // Receive pages, whose committed settings also time the receive windows
  dr_rx_cfg_t [CFG.paths-1:0] rx_cfg;
  dr_rx_event_t [CFG.paths-1:0] rx_events;
  dr_rx_status_t [CFG.paths-1:0] rx_status;
  logic [CFG.paths-1:0] rx_epoch;
  logic rx_irq;

  dr_regs_rx #(
      .CFG      (CFG),
      .reg_req_t(dr_reg_req_t),
      .reg_rsp_t(dr_reg_rsp_t)
  ) u_regs_rx (
      .clk          (clk),
      .rst_n        (rst_sync_n),
      .req_valid    (rx_req_valid),
      .req_ready    (rx_req_ready),
      .req          (rx_req),
      .rsp_valid    (rx_rsp_valid),
      .rsp          (rx_rsp),
      .decision_slot(decision_slot),
      .commit_armed (commit_armed),
      .builds_busy  (builds_busy),
      .commit_take  (commit_take),
      .commit_apply (commit_apply),
      .cfg          (rx_cfg),
      .events       (rx_events),
      .status       (rx_status),
      .epoch        (rx_epoch),
      .irq          (rx_irq)
  );

  always_comb begin
    for (int p = 0; p < CFG.paths; p++) begin
      rx_timing[p] = rx_cfg[p].timing;
      rx_epoch[p]  = rx_side[p].epoch;
    end
  end

  assign irq = regs_irq || rx_irq;

  // Receive chains
  if (CFG.rx_chains == 0) begin : g_no_rx
    assign rx_atten = '0;
    assign m_axis_rx_tvalid = '0;
    assign m_axis_rx_tdata = '0;
    assign m_axis_rx_tuser = '0;
    assign rx_events = '0;
    assign rx_status = '0;

    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_rx_inputs;
    assign unused_rx_inputs = ^{adc_data, adc_valid, adc_overrange, m_axis_rx_tready, rx_side,
                                rx_switch};
    /* verilator lint_on UNUSEDSIGNAL */
  end else begin : g_rx
    // ADC inputs, registered once in front of the receive paths
    dr_iq_t [CFG.paths-1:0][DR_LANES-1:0] adc_pair;
    logic [CFG.paths-1:0] adc_valid_q;
    logic [CFG.paths-1:0] adc_overrange_q;

    always_ff @(posedge clk or negedge rst_sync_n) begin
      if (!rst_sync_n) begin
        adc_valid_q     <= '0;
        adc_overrange_q <= '0;
      end else begin
        adc_valid_q     <= adc_valid;
        adc_overrange_q <= adc_overrange;
      end
    end

    always_ff @(posedge clk) begin
      adc_pair <= adc_data;
    end

    // NCO synchronization between receive paths
    logic [CFG.paths-1:0][DR_PATH_W-1:0] rx_nco_sync_path;
    logic [CFG.paths-1:0][DR_MAX_CARRIERS-1:0][31:0] rx_nco_phase;
    logic [CFG.paths-1:0][DR_MAX_CARRIERS-1:0][31:0] rx_nco_sync_phase;

    always_comb begin
      for (int p = 0; p < CFG.paths; p++) begin
        rx_nco_sync_path[p] = rx_cfg[p].ddc.nco_sync_path;
      end
    end

    dr_nco_sync_select #(
        .CFG(CFG)
    ) u_rx_nco_sync (
        .clk           (clk),
        .source        (rx_nco_sync_path),
        .nco_phase     (rx_nco_phase),
        .nco_sync_phase(rx_nco_sync_phase)
    );

    for (genvar p = 0; p < CFG.paths; p++) begin : g_path
      dr_rx_path #(
          .CFG           (CFG),
          .ADC_PORT_DELAY(1)
      ) u_rx_path (
          .clk           (clk),
          .rst_n         (rst_sync_n),
          .cfg           (rx_cfg[p]),
          .rx_switch     (rx_switch[p]),
          .side          (rx_side[p]),
          .adc_data      (adc_pair[p]),
          .adc_valid     (adc_valid_q[p]),
          .adc_overrange (adc_overrange_q[p]),
          .rx_atten      (rx_atten[p]),
          .nco_sync_phase(rx_nco_sync_phase[p]),
          .nco_phase     (rx_nco_phase[p]),
          .m_axis_tvalid (m_axis_rx_tvalid[p]),
          .m_axis_tready (m_axis_rx_tready[p]),
          .m_axis_tdata  (m_axis_rx_tdata[p]),
          .m_axis_tuser  (m_axis_rx_tuser[p]),
          .events        (rx_events[p]),
          .status        (rx_status[p])
      );
    end
  end

`ifndef SYNTHESIS
  // No port takes or answers a transfer while the block is in reset. The
  // check starts one edge after rst_n is seen low, because the first edge
  // after power-up may still show the random initial state.
  a_quiet_in_reset :
  assert property (@(posedge clk) !rst_n |=>
      !s_axil_awready && !s_axil_wready && !s_axil_arready && !s_axil_bvalid &&
      !s_axil_rvalid && !irq && s_axis_car_tready == '0 && dac_valid == '0);

  a_strobe_registered :
  assert property (@(posedge clk) disable iff (!rst_sync_n) frame_strobe |=> frame_strobe_q);

  // Pair mode as the actuators see it, since each path takes its own copy of
  // the configuration one cycle after dr_regs
  logic [CFG.paths-1:0] actuator_pair;

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      actuator_pair <= '0;
    end else begin
      for (int p = 0; p < CFG.paths; p++) begin
        actuator_pair[p] <= path_cfg[p].pair;
      end
    end
  end

  // Both actuators of a pair make every bank swap in the same cycle
  for (genvar k = 0; 2 * k + 1 < CFG.paths; k++) begin : g_pair_check
    a_pair_common_swap :
    assert property (@(posedge clk) disable iff (!rst_sync_n)
      actuator_pair[2*k] && actuator_pair[2*k+1] |=>
      $changed(
        dpd_status[2*k].active_bank
    ) == $changed(
        dpd_status[2*k+1].active_bank
    ));
  end

  // A pair trip or clear reaches both paths of the pair in the same cycle.
  // The pair bit is delayed twice to the cycle of the compare, once for the
  // path copy of the configuration and once for the protection latch.
  for (genvar k = 0; k < CFG.paths / 2; k++) begin : g_pair_trip_check
    logic [1:0] pair_mode_q;

    always_ff @(posedge clk or negedge rst_sync_n) begin
      if (!rst_sync_n) begin
        pair_mode_q <= '0;
      end else begin
        pair_mode_q <= {pair_mode_q[0], path_cfg[2*k].pair && path_cfg[2*k+1].pair};
      end
    end

    a_pair_trip_even :
    assert property (@(posedge clk) disable iff (!rst_sync_n) pair_mode_q[1] && $rose(
        protect[2*k]
    ) |-> protect[2*k+1]);

    a_pair_trip_odd :
    assert property (@(posedge clk) disable iff (!rst_sync_n) pair_mode_q[1] && $rose(
        protect[2*k+1]
    ) |-> protect[2*k]);

    a_pair_clear :
    assert property (@(posedge clk) disable iff (!rst_sync_n) pair_mode_q[1] && ($fell(
        protect[2*k]
    ) || $fell(
        protect[2*k+1]
    )) |-> !protect[2*k] && !protect[2*k+1]);
  end
`endif

endmodule
