// Receive chain of one path: gain control and compensation, then the
// downconverter. We take the committed settings at the receive switch point
// and register the ADC pair once. dr_rx_agc commits on the switch-point pair
// as it enters, and dr_ddc commits when the same pair leaves dr_rx_agc, so
// each unit handles that pair first with the new settings.
module dr_rx_path
  import dr_pkg::*;
#(
    parameter dr_cfg_t CFG = DR_CFG_DEFAULT,
    // Registers on the ADC inputs in front of this unit
    parameter int unsigned ADC_PORT_DELAY = 1
) (
    input  logic                                                   clk,
    input  logic                                                   rst_n,
    input  dr_rx_cfg_t                                             cfg,
    input  logic                                                   rx_switch,
    input  dr_rx_side_t                                            side,
    input  dr_iq_t        [       DR_LANES-1:0]                    adc_data,
    input  logic                                                   adc_valid,
    input  logic                                                   adc_overrange,
    output logic          [     DR_ATTEN_W-1:0]                    rx_atten,
    input  logic          [DR_MAX_CARRIERS-1:0][             31:0] nco_sync_phase,
    output logic          [DR_MAX_CARRIERS-1:0][             31:0] nco_phase,
    output logic          [   CFG.carriers-1:0]                    m_axis_tvalid,
    input  logic          [   CFG.carriers-1:0]                    m_axis_tready,
    output logic          [   CFG.carriers-1:0][             31:0] m_axis_tdata,
    output logic          [   CFG.carriers-1:0][DR_RX_TUSER_W-1:0] m_axis_tuser,
    output dr_rx_event_t                                           events,
    output dr_rx_status_t                                          status
);

  // The path's own input register comes on top of those in front of it
  localparam int unsigned AGC_PORT_DELAY = ADC_PORT_DELAY + 1;

  // Cycles from the input of dr_rx_agc to its compensated pair
  localparam int unsigned AGC_LATENCY = 5;

  // Active settings, carriers switched off while the chain is disabled
  dr_agc_cfg_t agc_cfg;
  logic        enable;
  logic        continuous;
  logic        agc_commit;
  dr_ddc_cfg_t ddc_next;

  always_comb begin
    ddc_next = cfg.ddc;
    for (int c = 0; c < DR_MAX_CARRIERS; c++) begin
      ddc_next.carrier[c].enable = cfg.ddc.carrier[c].enable && cfg.enable;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      agc_cfg    <= '0;
      enable     <= 1'b0;
      continuous <= 1'b0;
      agc_commit <= 1'b0;
    end else begin
      agc_commit <= rx_switch && ((cfg.agc != agc_cfg) || (cfg.enable != enable) ||
          (cfg.timing.continuous != continuous));
      if (rx_switch) begin
        agc_cfg    <= cfg.agc;
        enable     <= cfg.enable;
        continuous <= cfg.timing.continuous;
      end
    end
  end

  // Carrier settings, staged until the switch-point pair leaves dr_rx_agc.
  // The staging copy is taken in the switch cycle because the committed copy
  // in dr_regs may change again before the pair reaches dr_ddc.
  dr_ddc_cfg_t                   ddc_staged;
  dr_ddc_cfg_t                   ddc_cfg;
  logic        [AGC_LATENCY-1:0] ddc_load;
  logic                          ddc_commit;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ddc_staged <= '0;
      ddc_cfg    <= '0;
      ddc_load   <= '0;
      ddc_commit <= 1'b0;
    end else begin
      ddc_load   <= {ddc_load[AGC_LATENCY-2:0], rx_switch};
      ddc_commit <= ddc_load[AGC_LATENCY-1];
      if (rx_switch) begin
        ddc_staged <= ddc_next;
      end
      if (ddc_load[AGC_LATENCY-1]) begin
        ddc_cfg <= ddc_staged;
      end
    end
  end

  // ADC input register
  dr_rx_side_t                side_q;
  dr_iq_t      [DR_LANES-1:0] adc_data_q;
  logic                       adc_valid_q;
  logic                       adc_overrange_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      side_q          <= '0;
      adc_data_q      <= '0;
      adc_valid_q     <= 1'b0;
      adc_overrange_q <= 1'b0;
    end else begin
      side_q          <= side;
      adc_data_q      <= adc_data;
      adc_valid_q     <= adc_valid;
      adc_overrange_q <= adc_overrange;
    end
  end

  // Gain control and compensation
  dr_rx_pair_t  compensated;
  dr_rx_event_t agc_events;

  dr_rx_agc #(
      .PORT_DELAY(AGC_PORT_DELAY)
  ) u_agc (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg          (agc_cfg),
      .enable       (enable),
      .continuous   (continuous),
      .commit       (agc_commit),
      .side         (side_q),
      .adc_data     (adc_data_q),
      .adc_valid    (adc_valid_q),
      .adc_overrange(adc_overrange_q),
      .rx_atten     (rx_atten),
      .out          (compensated),
      .events       (agc_events),
      .status       (status)
  );

  // Downconverter
  logic [CFG.carriers-1:0] fifo_drop;
  logic [CFG.carriers-1:0] saturation;

  dr_ddc #(
      .CFG(CFG)
  ) u_ddc (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg           (ddc_cfg),
      .commit        (ddc_commit),
      .in            (compensated),
      .nco_sync_phase(nco_sync_phase),
      .nco_phase     (nco_phase),
      .m_axis_tvalid (m_axis_tvalid),
      .m_axis_tready (m_axis_tready),
      .m_axis_tdata  (m_axis_tdata),
      .m_axis_tuser  (m_axis_tuser),
      .fifo_drop     (fifo_drop),
      .saturation    (saturation)
  );

  always_comb begin
    events            = agc_events;
    events.fifo_drop  = DR_MAX_CARRIERS'(fifo_drop);
    events.saturation = DR_MAX_CARRIERS'(saturation);
  end

`ifndef SYNTHESIS
  a_switch_on_frame_start :
  assert property (@(posedge clk) disable iff (!rst_n) rx_switch |-> side.frame_start);

  a_agc_commit_at_switch :
  assert property (@(posedge clk) disable iff (!rst_n) agc_commit |-> $past(rx_switch));

  a_ddc_commit_on_switch_pair :
  assert property (@(posedge clk) disable iff (!rst_n) ddc_commit |-> compensated.side.frame_start);

  a_switch_not_staged :
  assert property (@(posedge clk) disable iff (!rst_n) rx_switch |-> ddc_load == '0);

  a_settings_steady :
  assert property (@(posedge clk) disable iff (!rst_n) !$past(
      rx_switch
  ) |-> $stable(
      agc_cfg
  ) && $stable(
      ddc_staged
  ) && $stable(
      enable
  ) && $stable(
      continuous
  ));

  a_carriers_steady :
  assert property (@(posedge clk) disable iff (!rst_n) !ddc_commit |-> $stable(ddc_cfg));

  a_disabled_carriers :
  assert property (@(posedge clk) disable iff (!rst_n) !enable |->
      ddc_staged.carrier[0].enable == 1'b0 && ddc_staged.carrier[1].enable == 1'b0 &&
      ddc_staged.carrier[2].enable == 1'b0 && ddc_staged.carrier[3].enable == 1'b0);

  a_atten_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(rx_atten));
`endif

endmodule
