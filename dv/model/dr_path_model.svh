// One transmit path from the DUC input to the DAC
class dr_path_model;

  int unsigned   index;
  dr_duc_model   duc;
  dr_cfr_stage_model stage[DR_CFR_STAGES];
  dr_clip_model  clipper;
  dr_dpd_model   dpd;
  dr_txout_model txout;

  // Actuator input of the last step, the capture reference
  dr_pair_t      actuator_input;

  // Cycles in which every generator of every stage was busy. Both stages
  // decide the pair that entered them 17 cycles earlier, so one cycle
  // compares the two stages at the same point of their own timelines.
  longint        all_busy_cycles;

  function new(int unsigned path_index, dr_cfg_t cfg);
    index = path_index;
    duc = new(cfg.carriers);
    foreach (stage[s]) stage[s] = new(s, cfg.generators);
    clipper = new();
    dpd = new(cfg.branches);
    txout = new();
  endfunction

  function void reset(longint origin);
    duc.reset(origin);
    foreach (stage[s]) stage[s].reset();
    clipper.reset();
    dpd.reset();
    txout.reset();
    all_busy_cycles = 0;
  endfunction

  function void build_done(dr_cfr_pulse pulse);
    foreach (stage[s]) stage[s].build_done(pulse);
  endfunction

  // One cycle with the active configuration of this cycle, returns dac_data
  function dr_pair_t step(longint t, dr_path_cfg_t cfg, bit commit, bit frame_strobe,
                          bit beat_valid[DR_MAX_CARRIERS], dr_iq_t beat_data[DR_MAX_CARRIERS],
                          logic [31:0] sync_phase[DR_MAX_CARRIERS], dr_side_t side,
                          bit protect_clear, longint unsigned partner_sum = 0,
                          logic [31:0] pair_threshold = 0);
    dr_pair_t pair;
    bit busy;
    pair = duc.step(t, cfg.duc, commit, frame_strobe, beat_valid, beat_data, sync_phase, side);
    foreach (stage[s]) pair = stage[s].step(pair, cfg.cfr);
    busy = 1;
    foreach (stage[s]) busy &= stage[s].all_busy();
    if (busy) all_busy_cycles++;
    pair = clipper.step(pair, cfg.cfr);
    actuator_input = pair;
    pair = dpd.step(pair, !cfg.dpd_enable, cfg.pair);
    return txout.step(pair, cfg.txout, protect_clear, cfg.pair, partner_sum, pair_threshold);
  endfunction

endclass
