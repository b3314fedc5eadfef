// Shadow writes reach the DAC only through a commit
class regs_shadow_test extends dr_regs_test_base;
  localparam longint unsigned FRAME = 2048;
  localparam bit [15:0] LEVEL = 8000;
  localparam bit [15:0] LEVEL_Q = -16'sd5000;

  virtual task run();
    bit [31:0] samples[$];
    real original[2];
    real held[2];
    real after[2];
    longint unsigned first_strobe;
    dr_rand_tdd tdd;
    dr_rand_path cfg;

    // A constant complex carrier on path 0 with CFR and the clipper off. Q
    // has the other sign and size, so a swap or a lost Q shows in the means.
    repeat (16) samples.push_back({LEVEL_Q, LEVEL});
    tdd = new();
    tdd.require(tdd.randomize() with {
      frame_length == FRAME;
      period == FRAME;
      ramp_log2 == 0;
      window_enable[0] == 1;
      window_start[0] == 0;
      window_stop[0] == FRAME;
      window_enable[1] == 0;
      window_enable[2] == 0;
      window_enable[3] == 0;
    });
    set_tdd(tdd);
    set_reg("PATH_ENABLE", 32'h1);
    cfg = new("path 0");
    cfg.paths = env.paths;
    cfg.require(cfg.randomize() with {
      enable == 1;
      carrier_enable == 4'h1;
      rate[0] == DR_RATE_122M88;
      cfr_stages == 0;
      clip == 0;
      dpd_enable == 0;
      sync_enable == 0;
      tx_gain == 16'h4000;
      backoff_gain == 0;
    });
    cfg.carriers[0].require(cfg.carriers[0].randomize() with {
      enable == 1;
      rate == DR_RATE_122M88;
      gain == 16'h4000;
      freq_khz == 0;
      fine == 0;
    });
    set_path(0, cfg);
    env.sources[0][0].set_samples(samples);
    env.sources[0][0].period = 3;
    env.sources[0][0].lead   = 4;
    env.sources[0][0].start();
    arm_commit();
    wait_builds_idle(50_000);
    env.strobe.start(FRAME, 50);
    first_strobe = env.strobe.next_block_strobe();
    wait_commit_applied(FRAME);
    model.commit_applied();
    wait_until(first_strobe + 2 * FRAME + 600);
    dac_mean(original);
    check(original[0] > LEVEL / 2, $sformatf(
          "path 0 DAC mean I %.1f before the shadow writes", original[0]));
    check(original[1] < real'($signed(LEVEL_Q)) / 2, $sformatf(
          "path 0 DAC mean Q %.1f before the shadow writes", original[1]));

    // Half the gain and the path disabled in the shadows only
    set_reg("TX_GAIN", 32'h0000_2000, 0);
    set_reg("PATH_ENABLE", 32'h0);
    env.wait_cycles(FRAME);
    dac_mean(held);
    for (int k = 0; k < 2; k++)
      check(held[k] == original[k], $sformatf(
            "path 0 DAC mean %s %.2f after shadow writes, %.2f before",
            k ? "Q" : "I",
            held[k],
            original[k]
            ));

    // The commit brings the half gain, with the path enabled again
    set_reg("PATH_ENABLE", 32'h1);
    arm_commit();
    wait_builds_idle(50_000);
    wait_commit_applied(2 * FRAME);
    model.commit_applied();
    env.wait_cycles(DR_LAT_DUC_TO_DAC + 200);
    dac_mean(after);
    for (int k = 0; k < 2; k++)
      check(after[k] > original[k] / 2 - 1.0 && after[k] < original[k] / 2 + 1.0, $sformatf(
            "path 0 DAC mean %s %.2f after the commit, %.2f at twice the gain",
            k ? "Q" : "I",
            after[k],
            original[k]
            ));
  endtask

  // Mean I and Q of both lanes of path 0 over 96 cycles, eight periods of
  // the interpolators, whose phases differ by a code or two on a constant
  local task dac_mean(output real mean[2]);
    mean = '{0.0, 0.0};
    env.dac_monitor.clear(0);
    env.dac_monitor.keep[0] = 1;
    env.wait_cycles(96);
    env.dac_monitor.keep[0] = 0;
    foreach (env.dac_monitor.record[0][i])
      for (int lane = 0; lane < 2; lane++) begin
        logic signed [15:0] i_code = env.dac_monitor.record[0][i].data[lane][15:0];
        logic signed [15:0] q_code = env.dac_monitor.record[0][i].data[lane][31:16];
        mean[0] += real'(i_code);
        mean[1] += real'(q_code);
      end
    mean[0] /= 2.0 * env.dac_monitor.record[0].size();
    mean[1] /= 2.0 * env.dac_monitor.record[0].size();
    env.dac_monitor.clear(0);
  endtask
endclass
