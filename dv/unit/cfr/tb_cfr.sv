// Unit testbench of dr_cfr against its own bit-exact model
module tb_cfr;
  import dr_pkg::*;

  localparam int CFG_GENERATORS = 6;
  localparam int LATENCY = 2 * DR_LAT_CFR_STAGE + DR_LAT_CLIP;
  localparam longint WATCHDOG = 200000;
  // Pairs this close to the end of the record may still have peaks pending
  localparam int TAIL_MARGIN = 250;
  localparam real PI = 3.14159265358979323846;

  `include "dr_cfr_model.svh"

  logic                            clk = 1'b0;
  logic                            rst_n;
  dr_cfr_cfg_t                     cfg;
  dr_duc_cfg_t                     shadow;
  logic                            build_start;
  logic                            build_busy;
  dr_pair_t                        in;
  dr_pair_t                        out;
  logic        [DR_CFR_STAGES-1:0] dropped;
  logic        [DR_CFR_STAGES-1:0] pulse_valid;

  always #1 clk = ~clk;

  dr_cfr #(
      .CFG(DR_CFG_DEFAULT)
  ) dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg            (cfg),
      .shadow_carriers(shadow),
      .build_start    (build_start),
      .build_busy     (build_busy),
      .in             (in),
      .out            (out),
      .dropped        (dropped),
      .pulse_valid    (pulse_valid)
  );

  // Stimulus state
  typedef enum {
    SIGNAL_TONES,
    SIGNAL_SPIKES
  } signal_e;

  dr_cfr_model            model;
  string                  scenario;
  longint                 cycle;
  int                     errors;
  signal_e                signal_mode;
  real                    tone_frequency  [6];
  real                    tone_phase      [6];
  real                    tone_amplitude;
  int                     spike_period;
  int                     spike_amplitude;
  dr_side_t               side;
  cfr_pair_t              record          [$];
  dr_pair_t               seen            [$];
  logic             [1:0] seen_dropped    [$];
  logic                   seen_busy       [$];
  logic             [1:0] seen_valid      [$];
  cfr_build_event_t       builds          [$];
  int                     spike_map       [longint];

  function automatic cfr_iq_t make_sample(longint n);
    cfr_iq_t sample;
    real i_value;
    real q_value;
    i_value = 0.0;
    q_value = 0.0;
    // A negative entry makes a spike with Q = 0, so equal entries give equal power
    if (spike_map.exists(n)) begin
      real angle;
      angle   = spike_map[n] < 0 ? 0.0 : 0.001 * ($urandom % 6283);
      i_value = (spike_map[n] < 0 ? -spike_map[n] : spike_map[n]) * $cos(angle);
      q_value = (spike_map[n] < 0 ? -spike_map[n] : spike_map[n]) * $sin(angle);
    end else if (signal_mode == SIGNAL_TONES) begin
      for (int k = 0; k < 6; k++) begin
        i_value += tone_amplitude * $cos(2.0 * PI * tone_frequency[k] * n + tone_phase[k]);
        q_value += tone_amplitude * $sin(2.0 * PI * tone_frequency[k] * n + tone_phase[k]);
      end
    end else begin
      i_value = 800.0 * $cos(0.37 * n);
      q_value = 800.0 * $sin(0.23 * n);
      if (n % spike_period == 0) begin
        real angle;
        angle   = 0.001 * ($urandom % 6283);
        i_value = spike_amplitude * $cos(angle);
        q_value = spike_amplitude * $sin(angle);
      end
    end
    sample.i = dr_cfr_model::sat16(longint'($rtoi(i_value)));
    sample.q = dr_cfr_model::sat16(longint'($rtoi(q_value)));
    return sample;
  endfunction

  function automatic void new_tones(real amplitude);
    tone_amplitude = amplitude;
    for (int k = 0; k < 6; k++) begin
      tone_frequency[k] = (real'($urandom % 2000) - 1000.0) / 2500.0 * 0.5;
      tone_phase[k] = 0.001 * ($urandom % 6283);
    end
  endfunction

  // One cycle, called at a falling edge: sample the outputs, drive the inputs
  task automatic step();
    cfr_pair_t pair;
    seen.push_back(out);
    seen_dropped.push_back(dropped);
    seen_busy.push_back(build_busy);
    seen_valid.push_back(pulse_valid);
    if ($isunknown(out)) begin
      errors++;
      $display("ERROR cycle %0d: output has unknown bits", cycle);
    end
    pair.side = side;
    pair.cfg  = cfg;
    for (int l = 0; l < 2; l++) begin
      if (side.window) pair.lane[l] = make_sample(2 * cycle + l);
      else pair.lane[l] = '{i: 0, q: 0};
    end
    record.push_back(pair);
    in.side = side;
    for (int l = 0; l < 2; l++) begin
      in.lane[l].i = dr_real_t'(pair.lane[l].i);
      in.lane[l].q = dr_real_t'(pair.lane[l].q);
    end
    cycle++;
    if (cycle > WATCHDOG) begin
      $display("ERROR watchdog: %0d cycles", cycle);
      $display("FAIL");
      $finish;
    end
    @(negedge clk);
    build_start = 1'b0;
  endtask

  task automatic run(int cycles);
    repeat (cycles) step();
  endtask

  function automatic dr_duc_cfg_t random_carriers();
    dr_duc_cfg_t carriers;
    carriers = '0;
    for (int c = 0; c < 4; c++) begin
      carriers.carrier[c].enable = ($urandom % 4) != 0;
      carriers.carrier[c].rate = dr_rate_e'($urandom % 3);
      carriers.carrier[c].gain = 16'(16'h1000 + $urandom % 16'h5000);
      carriers.carrier[c].nco_step = $urandom;
    end
    carriers.carrier[0].enable = 1'b1;
    return carriers;
  endfunction

  // The build_start pulse goes out with the next driven cycle
  task automatic start_build(dr_duc_cfg_t carriers);
    shadow = carriers;
    build_start = 1'b1;
    $display("build at cycle %0d", cycle);
    builds.push_back('{start: cycle, result: dr_cfr_model::build(carriers, 4), cancelled: 0});
    step();
  endtask

  task automatic wait_build();
    step();
    while (build_busy) step();
  endtask

  // New settings arrive with the first pair of the new epoch
  task automatic commit(dr_cfr_cfg_t settings);
    $display("commit at cycle %0d", cycle);
    cfg = settings;
    side.epoch = ~side.epoch;
  endtask

  task automatic open_window();
    side.window = 1'b1;
    side.window_seq = ~side.window_seq;
  endtask

  function automatic dr_cfr_cfg_t random_settings(int stages);
    dr_cfr_cfg_t settings;
    settings.stages = 2'(stages);
    for (int s = 0; s < 2; s++) begin
      settings.stage[s].threshold   = 16'(7000 + $urandom % 5000);
      settings.stage[s].half_window = 6'(12 + $urandom % 24);
    end
    settings.clip_threshold = 16'(12000 + $urandom % 6000);
    return settings;
  endfunction

  // Scenarios
  task automatic scenario_random();
    dr_cfr_cfg_t settings;
    new_tones(2600.0);
    start_build(random_carriers());
    wait_build();
    commit(random_settings(2));
    open_window();
    run(2500);
    side.window = 1'b0;
    run(40);
    open_window();
    run(1500);
    start_build(random_carriers());
    wait_build();
    settings = random_settings(2);
    commit(settings);
    new_tones(2900.0);
    run(2500);
  endtask

  task automatic scenario_burst();
    dr_cfr_cfg_t settings;
    signal_mode = SIGNAL_SPIKES;
    spike_period = 17;
    spike_amplitude = 20000;
    start_build(random_carriers());
    wait_build();
    settings = random_settings(2);
    for (int s = 0; s < 2; s++) begin
      settings.stage[s].threshold   = 16'd3000;
      settings.stage[s].half_window = 6'd16;
    end
    commit(settings);
    open_window();
    run(3000);
  endtask

  // Windows of 200 cycles with 32-cycle (64-sample) gaps and a peak on the
  // second sample and the third-last sample of every window
  task automatic scenario_windows();
    dr_cfr_cfg_t settings;
    new_tones(900.0);
    start_build(random_carriers());
    wait_build();
    settings = random_settings(2);
    commit(settings);
    for (int w = 0; w < 8; w++) begin
      spike_map[2*cycle+1]   = 22000 + $urandom % 4000;
      spike_map[2*cycle+397] = 22000 + $urandom % 4000;
      open_window();
      run(200);
      side.window = 1'b0;
      run(32);
    end
    open_window();
    run(600);
  endtask

  // Two spikes d samples apart, the later one larger, with d around W, then
  // equal spikes 1, 2, W and W + 1 samples apart
  task automatic scenario_edges();
    dr_cfr_cfg_t settings;
    int tie_distance[4] = '{1, 2, 0, 1};
    new_tones(700.0);
    start_build(random_carriers());
    wait_build();
    open_window();
    for (int half = 16; half <= 32; half += 8) begin
      settings = random_settings(2);
      for (int s = 0; s < 2; s++) begin
        settings.stage[s].threshold   = 16'd6000;
        settings.stage[s].half_window = 6'(half);
      end
      commit(settings);
      for (int d = half - 2; d <= half + 2; d++) begin
        for (int parity = 0; parity < 2; parity++) begin
          longint first;
          first = 2 * cycle + 40 + parity;
          spike_map[first] = 15000;
          spike_map[first+d] = 16000;
          run(80);
        end
      end
      foreach (tie_distance[k]) begin
        for (int parity = 0; parity < 2; parity++) begin
          longint first;
          first = 2 * cycle + 40 + parity;
          spike_map[first] = -15000;
          spike_map[first+tie_distance[k]+(k>1?half : 0)] = -15000;
          run(80);
        end
      end
    end
    run(200);
  endtask

  task automatic scenario_stages();
    new_tones(2600.0);
    for (int stages = 0; stages < 4; stages++) begin
      start_build(random_carriers());
      wait_build();
      commit(random_settings(stages));
      if (stages == 0) open_window();
      run(1200);
    end
  endtask

  task automatic scenario_restart();
    dr_duc_cfg_t first;
    new_tones(2600.0);
    first = random_carriers();
    start_build(first);
    run(200);
    start_build(random_carriers());
    wait_build();
    commit(random_settings(2));
    open_window();
    run(1500);
    start_build(random_carriers());
    run(540);
    start_build(random_carriers());
    run(300);
    start_build(random_carriers());
    wait_build();
    commit(random_settings(2));
    run(5);
    // Stage 1 still waits for this epoch, so the next build holds its writes
    start_build(random_carriers());
    wait_build();
    run(300);
    commit(random_settings(2));
    run(1500);
  endtask

  // Reset in mid-traffic, with peaks playing and a build running, then start
  // over and check everything from the new reset on
  task automatic scenario_reset();
    new_tones(2600.0);
    start_build(random_carriers());
    wait_build();
    commit(random_settings(2));
    open_window();
    run(900);
    start_build(random_carriers());
    run(100);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    seen.delete();
    seen_dropped.delete();
    seen_busy.delete();
    seen_valid.delete();
    record.delete();
    builds.delete();
    spike_map.delete();
    cycle = 0;
    side  = '0;
    cfg   = '0;
    rst_n = 1'b1;
    scenario_random();
  endtask

  // Checks
  task automatic check_all(output int compared);
    cfr_pair_t expected[];
    cfr_pair_t inputs[];
    int limit;
    int shown;
    int drops_seen[2];
    int drops_model[2];
    longint compare_end;

    inputs = new[record.size()];
    foreach (record[t]) inputs[t] = record[t];
    model.run(inputs, builds, expected);

    compared = 0;
    shown = 0;
    compare_end = record.size() - TAIL_MARGIN;
    foreach (seen[c]) begin
      dr_pair_t want;
      if (c < LATENCY) begin
        want = '0;
      end else if (c - LATENCY < compare_end) begin
        want.side = expected[c-LATENCY].side;
        for (int l = 0; l < 2; l++) begin
          want.lane[l].i = dr_real_t'(expected[c-LATENCY].lane[l].i);
          want.lane[l].q = dr_real_t'(expected[c-LATENCY].lane[l].q);
        end
      end else begin
        continue;
      end
      compared++;
      if (seen[c] !== want) begin
        errors++;
        if (shown < 10) begin
          shown++;
          $display("ERROR cycle %0d: out %h expected %h", c, seen[c], want);
        end
      end
    end

    // Clip bound, checked on the output alone
    foreach (seen[c]) begin
      if (c < LATENCY) continue;
      limit = record[c-LATENCY].cfg.clip_threshold;
      if (limit == 0) continue;
      for (int l = 0; l < 2; l++) begin
        longint power;
        power = longint'(seen[c].lane[l].i) * seen[c].lane[l].i +
            longint'(seen[c].lane[l].q) * seen[c].lane[l].q;
        if (power > longint'(limit) * limit) begin
          errors++;
          $display("ERROR cycle %0d lane %0d: power %0d above clip %0d", c, l, power, limit);
        end
      end
    end

    // Crest factor before and after, for information only
    begin
      real peak_in;
      real peak_out;
      real sum_in;
      real sum_out;
      int  counted;
      peak_in  = 0.0;
      peak_out = 0.0;
      sum_in   = 0.0;
      sum_out  = 0.0;
      counted  = 0;
      foreach (seen[c]) begin
        if (c < LATENCY || c - LATENCY >= compare_end || !record[c-LATENCY].side.window) continue;
        for (int l = 0; l < 2; l++) begin
          real power_in;
          real power_out;
          power_in = real'(record[c-LATENCY].lane[l].i) ** 2 + real'(record[c-LATENCY].lane[l].q) ** 2;
          power_out = real'(seen[c].lane[l].i) ** 2 + real'(seen[c].lane[l].q) ** 2;
          if (power_in > peak_in) peak_in = power_in;
          if (power_out > peak_out) peak_out = power_out;
          sum_in += power_in;
          sum_out += power_out;
          counted++;
        end
      end
      if (counted > 0 && sum_in > 0.0 && sum_out > 0.0) begin
        $display("peak to average %.2f dB in, %.2f dB out", 10.0 * $log10
                 (peak_in * counted / sum_in), 10.0 * $log10(peak_out * counted / sum_out));
      end
    end

    // Nothing is added outside a window
    foreach (seen[c]) begin
      if (c < LATENCY || record[c-LATENCY].side.window) continue;
      if (seen[c].lane != '0) begin
        errors++;
        $display("ERROR cycle %0d: nonzero output outside the window", c);
      end
    end

    // Dropped peaks, cycle by cycle
    drops_seen  = '{0, 0};
    drops_model = '{0, 0};
    foreach (seen_dropped[c]) begin
      for (int s = 0; s < 2; s++) begin
        bit want;
        if (c >= compare_end) continue;
        want = 0;
        foreach (model.drops[d]) begin
          if (model.drops[d].cycle == c && model.drops[d].stage == s) want = 1;
        end
        if (seen_dropped[c][s]) drops_seen[s]++;
        if (want) drops_model[s]++;
        if (seen_dropped[c][s] !== want) begin
          errors++;
          if (shown < 20) begin
            shown++;
            $display("ERROR cycle %0d: dropped[%0d] %0d expected %0d", c, s, seen_dropped[c][s],
                     want);
          end
        end
      end
    end
    $display("peaks %0d/%0d, assigned %0d/%0d, dropped %0d/%0d (model %0d/%0d)", model.peaks[0],
             model.peaks[1], model.assigned[0], model.assigned[1], drops_seen[0], drops_seen[1],
             drops_model[0], drops_model[1]);

    // Active bank valid flags
    foreach (seen_valid[c]) begin
      for (int s = 0; s < 2; s++) begin
        bit want;
        want = c == 0 ? 1'b0 : model.valid_after[s][c-1];
        if (c - 1 >= model.valid_after[s].size()) continue;
        if (seen_valid[c][s] !== want) begin
          errors++;
          if (shown < 30) begin
            shown++;
            $display("ERROR cycle %0d: pulse_valid[%0d] %0d expected %0d", c, s, seen_valid[c][s],
                     want);
          end
        end
      end
    end

    // Build timing
    foreach (builds[b]) begin
      longint start;
      longint next;
      longint low;
      start = builds[b].start;
      next  = (b + 1 < builds.size()) ? builds[b+1].start : 64'h7fff_ffff;
      if (start + 1 < seen_busy.size() && seen_busy[start+1] !== 1'b1) begin
        errors++;
        $display("ERROR build %0d: build_busy low in the cycle after build_start", b);
      end
      if (model.release_cycle[b] < 0) continue;
      if (model.release_cycle[b] != start + model.clear_delay - 1) begin
        $display("build %0d waited %0d cycles for stage 1", b,
                 model.release_cycle[b] - start - model.clear_delay + 1);
      end
      low = model.release_cycle[b] + model.build_cycles - model.clear_delay + 1;
      if (next > low && low < seen_busy.size()) begin
        if (seen_busy[low-1] !== 1'b1 || seen_busy[low] !== 1'b0) begin
          errors++;
          $display("ERROR build %0d: build_busy does not fall in cycle %0d", b, low);
        end
      end
    end
  endtask

  initial begin
    int compared;
    model = new();
    errors = 0;
    cycle = 0;
    signal_mode = SIGNAL_TONES;
    side = '0;
    cfg = '0;
    shadow = '0;
    build_start = 1'b0;
    in = '0;
    if (!$value$plusargs("scenario=%s", scenario)) scenario = "random";

    // Cycle 0 is the first cycle after reset, its inputs are driven at the
    // falling edge that releases reset
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    case (scenario)
      "random":  scenario_random();
      "burst":   scenario_burst();
      "windows": scenario_windows();
      "stages":  scenario_stages();
      "restart": scenario_restart();
      "edges":   scenario_edges();
      "reset":   scenario_reset();
      default: begin
        $display("ERROR unknown scenario %s", scenario);
        errors++;
      end
    endcase
    run(LATENCY + 20);

    check_all(compared);

    if (scenario == "burst" && (model.drops.size() == 0 || model.assigned[0] < 6)) begin
      errors++;
      $display("ERROR burst: the generators were never exhausted");
    end
    if (compared < 1000) begin
      errors++;
      $display("ERROR only %0d cycles compared", compared);
    end
    $display("%s: %0d cycles compared, %0d errors", scenario, compared, errors);
    if (errors == 0) $display("PASS");
    else $display("FAIL");
    $finish;
  end

endmodule
