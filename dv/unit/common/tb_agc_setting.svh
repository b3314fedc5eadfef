// Gain-control loop settings that the AGC benches draw, each with its own
// constraints in an extension

  class agc_setting_base;
    rand bit [           3:0] block_log2;
    rand bit [           7:0] analog_latency;
    rand bit [DR_ATTEN_W-1:0] attack_step;
    rand bit [DR_ATTEN_W-1:0] release_step;
    rand bit [           7:0] quiet_blocks;

    // Automatic mode with zero thresholds, which an extension fills in
    virtual function dr_agc_cfg_t value();
      dr_agc_cfg_t cfg;
      cfg                = '0;
      cfg.block_log2     = block_log2;
      cfg.analog_latency = analog_latency;
      cfg.attack_step    = attack_step;
      cfg.release_step   = release_step;
      cfg.quiet_blocks   = quiet_blocks;
      return cfg;
    endfunction
  endclass
