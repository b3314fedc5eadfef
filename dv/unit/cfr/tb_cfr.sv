// dr_cfr against the CFR classes of the transaction-level model
module tb_cfr;
  import dr_pkg::*;
  import dr_model_pkg::*;

  localparam int LATENCY = 2 * DR_LAT_CFR_STAGE + DR_LAT_CLIP;
  localparam longint WATCHDOG = 200000;
  localparam int SHOWN = 30;
  localparam real PI = 3.14159265358979323846;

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

  typedef struct {
    dr_pair_t    pair;
    logic [15:0] clip_threshold;
  } record_t;

  dr_cfr_model model;
  string       scenario;
  longint      cycle;
  int          errors;
  int          shown;
  longint      compared;
  signal_e     signal_mode;
  real         tone_amplitude;
  int          spike_period;
  int          spike_amplitude;
  dr_side_t    side;

  real         tone_frequency  [            6];
  real         tone_phase      [            6];
  record_t     record          [            $];
  int          spike_map       [longint];

  // Results of the run
  int          drops_seen      [DR_CFR_STAGES];
  int          drops_expected  [DR_CFR_STAGES];
  real         peak_in;
  real         peak_out;
  real         sum_in;
  real         sum_out;
  int          counted;

  function automatic dr_iq_t make_sample(longint n);
    dr_iq_t sample;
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
    sample.i = dr_real_t'(dr_model_math::sat16(longint'($rtoi(i_value))));
    sample.q = dr_real_t'(dr_model_math::sat16(longint'($rtoi(q_value))));
    return sample;
  endfunction

  function automatic void new_tones(real amplitude);
    tone_amplitude = amplitude;
    for (int k = 0; k < 6; k++) begin
      tone_frequency[k] = (real'($urandom % 2000) - 1000.0) / 2500.0 * 0.5;
      tone_phase[k] = 0.001 * ($urandom % 6283);
    end
  endfunction

  function automatic void report(string message);
    errors++;
    if (shown < SHOWN) begin
      shown++;
      $display("ERROR cycle %0d: %s", cycle, message);
    end
  endfunction

  // Checks on the output alone: the clip bound, nothing outside a window,
  // and the crest factor for information
  function automatic void check_output(dr_pair_t seen);
    record_t source;
    if (cycle < LATENCY) return;
    source = record[cycle-LATENCY];
    for (int l = 0; l < DR_LANES; l++) begin
      longint power_out;
      longint power_in;
      power_out = dr_model_math::power(seen.lane[l]);
      power_in  = dr_model_math::power(source.pair.lane[l]);
      if (source.clip_threshold != 0 &&
          power_out > longint'(source.clip_threshold) * source.clip_threshold)
        report($sformatf("lane %0d power %0d above clip %0d", l, power_out, source.clip_threshold));
      if (source.pair.side.window) begin
        if (real'(power_in) > peak_in) peak_in = real'(power_in);
        if (real'(power_out) > peak_out) peak_out = real'(power_out);
        sum_in += real'(power_in);
        sum_out += real'(power_out);
        counted++;
      end
    end
    if (!source.pair.side.window && seen.lane != '0) report("nonzero output outside the window");
  endfunction

  // One cycle, called at a falling edge: compare the outputs of this cycle,
  // then drive its inputs and step the model with them
  task automatic step();
    dr_pair_t                     pair;
    dr_pair_t                     seen;
    logic     [DR_CFR_STAGES-1:0] seen_dropped;
    logic                         seen_busy;
    logic     [DR_CFR_STAGES-1:0] seen_valid;
    dr_pair_t                     want;
    logic     [DR_CFR_STAGES-1:0] want_dropped;
    bit                           want_busy;
    logic     [DR_CFR_STAGES-1:0] want_valid;

    seen = out;
    seen_dropped = dropped;
    seen_busy = build_busy;
    seen_valid = pulse_valid;

    pair.side = side;
    for (int l = 0; l < DR_LANES; l++) pair.lane[l] = side.window ? make_sample(2 * cycle + l) : '0;
    record.push_back('{pair: pair, clip_threshold: cfg.clip_threshold});
    in = pair;
    model.step(pair, cfg, shadow, build_start, want, want_dropped, want_busy, want_valid);

    compared++;
    if (seen !== want) report($sformatf("out %h expected %h", seen, want));
    if ($isunknown(seen)) report("output has unknown bits");
    for (int s = 0; s < DR_CFR_STAGES; s++) begin
      if (seen_dropped[s] === 1'b1) drops_seen[s]++;
      if (want_dropped[s]) drops_expected[s]++;
      if (seen_dropped[s] !== want_dropped[s])
        report($sformatf("dropped[%0d] %b expected %0d", s, seen_dropped[s], want_dropped[s]));
      if (seen_valid[s] !== want_valid[s])
        report($sformatf("pulse_valid[%0d] %b expected %0d", s, seen_valid[s], want_valid[s]));
    end
    // The bench samples before it drives, so build_busy in a build_start
    // cycle still shows the previous cycle
    if (!build_start && seen_busy !== want_busy)
      report($sformatf("build_busy %b expected %0d", seen_busy, want_busy));
    check_output(seen);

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

    // Restarts in the cycle of the first table write and of the last one.
    // Each is followed by a commit, which must not swap, because the first
    // write has cleared the ready flag and the last one did not set it.
    // The build they restart starts in the first idle cycle after the one
    // before it, which is also legal.
    start_build(random_carriers());
    wait_build();
    start_build(random_carriers());
    run(int'(model.FIRST_WRITE) - 1);
    start_build(random_carriers());
    run(5);
    commit(random_settings(2));
    run(int'(model.FIRST_WRITE + model.LAST_WRITE) - 6);
    start_build(random_carriers());
    run(5);
    commit(random_settings(2));
    wait_build();
    run(300);
    commit(random_settings(2));
    run(1500);
    check_restart_edges();
  endtask

  // The model keeps the start and first write of every build, so we can see
  // that the two restarts above really met the writes they aim at
  task automatic check_restart_edges();
    int builds;
    longint first;
    builds = model.build_start_cycle.size();
    first  = model.first_write_cycle[builds-3];
    $display("restart at the first write in cycle %0d", model.build_start_cycle[builds-2]);
    if (first < 0 || model.build_start_cycle[builds-2] != first)
      report($sformatf("the restart missed the first table write in cycle %0d", first));
    first = model.first_write_cycle[builds-2];
    $display("restart at the last write in cycle %0d", model.build_start_cycle[builds-1]);
    if (first < 0 || model.build_start_cycle[builds-1] != first + model.LAST_WRITE)
      report($sformatf("the restart missed the last table write after cycle %0d", first));
  endtask

  // Gaps between the build_start pulses of one run of restarts. A build asks
  // for its reciprocal 10 cycles after its start and the answer comes 20
  // cycles later, so these gaps leave up to two answers of abandoned builds
  // in flight when the last build asks.
  class restart_gaps;
    rand int unsigned count;
    rand int unsigned first;
    rand int unsigned second;
    rand int unsigned third;
    constraint c_count {count inside {[2 : 3]};}
    constraint c_gaps {
      first inside {[1 : 2], [9 : 13], [19 : 21]};
      second inside {[1 : 2], [9 : 13], [19 : 21]};
      third inside {[1 : 2], [9 : 13], [19 : 21]};
    }
  endclass

  // One build and count restarts, then a commit that plays the last pulse
  task automatic restart_run(int unsigned count, int unsigned gap[3]);
    $display("%0d restarts, %0d, %0d and %0d cycles apart", count, gap[0], gap[1], gap[2]);
    start_build(random_carriers());
    for (int k = 0; k < int'(count); k++) begin
      run(int'(gap[k]) - 1);
      start_build(random_carriers());
    end
    wait_build();
    run(10);
    commit(random_settings(2));
    run(900);
  endtask

  // Restarts that come while the reciprocal still owes answers to earlier
  // builds, first a carrier write one cycle after another 12 cycles into a
  // build, then random gaps
  task automatic scenario_quick_restarts();
    restart_gaps gaps;
    gaps = new();
    new_tones(2600.0);
    start_build(random_carriers());
    wait_build();
    commit(random_settings(2));
    open_window();
    run(600);
    restart_run(2, '{12, 1, 1});
    for (int k = 0; k < 8; k++) begin
      if (gaps.randomize() == 0) report("restart gaps did not randomize");
      restart_run(gaps.count, '{gaps.first, gaps.second, gaps.third});
    end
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
    record.delete();
    spike_map.delete();
    model.reset();
    cycle = 0;
    side  = '0;
    cfg   = '0;
    rst_n = 1'b1;
    scenario_random();
  endtask

  // Totals of the run
  task automatic summarize();
    foreach (model.build_start_cycle[b]) begin
      longint wait_cycles;
      wait_cycles = model.first_write_cycle[b] - model.build_start_cycle[b] - model.FIRST_WRITE;
      if (model.first_write_cycle[b] >= 0 && wait_cycles > 0)
        $display("build %0d waited %0d cycles", b, wait_cycles);
    end
    $display("peaks assigned %0d/%0d, dropped %0d/%0d (model %0d/%0d)", model.stage[0].assigned,
             model.stage[1].assigned, drops_seen[0], drops_seen[1], drops_expected[0],
             drops_expected[1]);
    if (counted > 0 && sum_in > 0.0 && sum_out > 0.0)
      $display(
          "peak to average %.2f dB in, %.2f dB out",
          10.0 * $log10(
              peak_in * counted / sum_in
          ),
          10.0 * $log10(
              peak_out * counted / sum_out
          )
      );
  endtask

  initial begin
    string proto_file;
    model = new();
    errors = 0;
    shown = 0;
    compared = 0;
    drops_seen = '{0, 0};
    drops_expected = '{0, 0};
    peak_in = 0.0;
    peak_out = 0.0;
    sum_in = 0.0;
    sum_out = 0.0;
    counted = 0;
    cycle = 0;
    signal_mode = SIGNAL_TONES;
    side = '0;
    cfg = '0;
    shadow = '0;
    build_start = 1'b0;
    in = '0;
    if (!$value$plusargs("scenario=%s", scenario)) scenario = "random";
    if (!$value$plusargs(
            "CFR_PROTO=%s", proto_file
        ) || !dr_cfr_builder::load_prototypes(
            proto_file
        )) begin
      $display("ERROR no pulse prototypes, give +CFR_PROTO=<listing>");
      $display("FAIL");
      $finish;
    end

    // Cycle 0 is the first cycle after reset, its inputs are driven at the
    // falling edge that releases reset
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    case (scenario)
      "random": scenario_random();
      "burst": scenario_burst();
      "windows": scenario_windows();
      "stages": scenario_stages();
      "restart": scenario_restart();
      "quick_restarts": scenario_quick_restarts();
      "edges": scenario_edges();
      "reset": scenario_reset();
      default: begin
        $display("ERROR unknown scenario %s", scenario);
        errors++;
      end
    endcase
    run(LATENCY + 20);
    summarize();

    if (scenario == "burst" &&
        (model.stage[0].dropped + model.stage[1].dropped == 0 || model.stage[0].assigned < 6)) begin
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
