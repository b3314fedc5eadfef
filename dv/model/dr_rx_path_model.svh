// Receive path model: the active settings, the input register, dr_rx_agc and dr_ddc
class dr_rx_path_model;

  // Registers between the converter and dr_rx_agc: the top-level input
  // register and the one in dr_rx_path
  localparam int unsigned PORT_DELAY = 2;

  dr_rx_agc_model agc;
  dr_ddc_model    ddc;

  // Cycles from the input of dr_rx_agc to its compensated pair
  localparam int unsigned AGC_LATENCY = dr_rx_agc_model::OUT_DELAY;

  dr_rx_cfg_t     active;
  bit             agc_commit;

  // Carrier settings wait until the switch-point pair reaches dr_ddc
  dr_ddc_cfg_t    carriers_staged;
  dr_ddc_cfg_t    carriers;
  bit             switch_delayed[AGC_LATENCY];
  bit             ddc_commit;

  // Input register
  dr_rx_side_t    side_held;
  dr_iq_t         adc_held[DR_LANES];
  bit             valid_held;
  bit             overrange_held;

  function new(int unsigned carrier_count = DR_MAX_CARRIERS);
    agc = new(PORT_DELAY);
    ddc = new(carrier_count);
    reset();
  endfunction

  function void reset();
    agc.reset();
    ddc.reset();
    active = '0;
    agc_commit = 0;
    carriers_staged = '0;
    carriers = '0;
    foreach (switch_delayed[k]) switch_delayed[k] = 0;
    ddc_commit = 0;
    side_held = '0;
    foreach (adc_held[lane]) adc_held[lane] = '0;
    valid_held = 0;
    overrange_held = 0;
  endfunction

  static function dr_ddc_cfg_t carriers_of(dr_rx_cfg_t cfg);
    dr_ddc_cfg_t carriers;
    carriers = cfg.ddc;
    if (!cfg.enable)
      for (int c = 0; c < DR_MAX_CARRIERS; c++) carriers.carrier[c].enable = 0;
    return carriers;
  endfunction

  // One cycle at the ports of dr_rx_path. The outputs belong to the cycle,
  // and tready is the consumers' ready of the same cycle.
  function void step(dr_rx_cfg_t cfg, bit rx_switch, dr_rx_side_t side, dr_iq_t adc[DR_LANES],
                     bit adc_valid, bit adc_overrange, logic [31:0] sync_phase[DR_MAX_CARRIERS],
                     bit tready[DR_MAX_CARRIERS], output logic [DR_ATTEN_W-1:0] atten,
                     output bit tvalid[DR_MAX_CARRIERS], output logic [31:0] tdata[DR_MAX_CARRIERS],
                     output logic [DR_RX_TUSER_W-1:0] tuser[DR_MAX_CARRIERS],
                     output dr_rx_event_t events, output dr_rx_status_t status,
                     output logic [31:0] nco_phase[DR_MAX_CARRIERS]);
    dr_rx_pair_t compensated;
    dr_rx_event_t agc_events;
    bit fifo_drop[DR_MAX_CARRIERS];
    bit saturation[DR_MAX_CARRIERS];

    agc.step(active.agc, active.enable, active.timing.continuous, agc_commit, side_held, adc_held,
             valid_held, overrange_held, compensated, atten, agc_events, status);
    ddc.step(carriers, ddc_commit, compensated, sync_phase, tready, tvalid, tdata, tuser,
             fifo_drop, saturation, nco_phase);
    events = agc_events;
    for (int c = 0; c < DR_MAX_CARRIERS; c++) begin
      events.fifo_drop[c] = fifo_drop[c];
      events.saturation[c] = saturation[c];
    end

    // Active copy at the end of the switch cycle and the AGC commit in the
    // next. The carrier commit follows AGC_LATENCY cycles after that, when
    // the switch-point pair leaves dr_rx_agc.
    ddc_commit = switch_delayed[AGC_LATENCY-1];
    if (ddc_commit) carriers = carriers_staged;
    for (int k = AGC_LATENCY - 1; k > 0; k--) switch_delayed[k] = switch_delayed[k-1];
    switch_delayed[0] = rx_switch;
    agc_commit = 0;
    if (rx_switch) begin
      agc_commit = cfg.agc != active.agc || cfg.enable != active.enable ||
                   cfg.timing.continuous != active.timing.continuous;
      active = cfg;
      carriers_staged = carriers_of(cfg);
    end
    side_held = side;
    adc_held = adc;
    valid_held = adc_valid;
    overrange_held = adc_overrange;
  endfunction

endclass
