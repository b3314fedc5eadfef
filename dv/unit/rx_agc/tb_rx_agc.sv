// Unit bench of dr_rx_agc against the transaction-level model
module tb_rx_agc;
  timeunit 1ns; timeprecision 1ps;
  import dr_pkg::*;
  import dr_model_pkg::*;

  `include "tb_agc_setting.svh"

  localparam real PI = 3.141592653589793;
  localparam longint FULL_SCALE = 32767;
  localparam int unsigned HISTORY = 512;
  localparam int unsigned REPORT_LIMIT = 20;
  localparam int unsigned PATH_PORT_DELAY = 2;
  localparam int unsigned ASSERTION_SETTLE = 8;
  localparam int unsigned BURST_COMMITS_MAX = 120;

  // Leakage that clips the ADC at code 63 (gain 1/37.58) on the leakage
  // sample nearest its peak (cos 12.8 degrees, 0.975), even against the
  // largest carrier. The attenuator cannot take it below full scale, so every
  // closed window overranges whatever code the blocker left behind.
  localparam int unsigned LEAKAGE_FLOOR = 1_300_000;

  // AGC settings of one commit
  class agc_setting extends agc_setting_base;
    rand bit [ 4:0] mode_draw;
    rand bit        enable;
    rand bit        manual;
    rand bit        continuous;
    rand bit [ 5:0] manual_code;
    rand bit [31:0] high_threshold;
    rand bit [31:0] low_threshold;

    // One draw in 32 disables the chain and five select manual mode
    constraint c_mode {
      enable == (mode_draw != 0);
      manual == (mode_draw inside {[1 : 5]});
    }

    // Short blocks keep the loop busy within a short run
    constraint c_block {
      block_log2 dist {
        [0 :  3] := 1,
        [4 :  7] := 6,
        [8 : 10] := 2
      };
    }

    constraint c_steps {
      attack_step <= 16;
      attack_step dist {
        0 := 1,
        [1 : 16] := 20
      };
      release_step <= 6;
      release_step dist {
        0 := 1,
        [1 : 6] := 20
      };
      quiet_blocks <= 8;
    }

    constraint c_latency {
      analog_latency dist {
        [ 0 :   8] := 4,
        [ 9 :  64] := 3,
        [65 : 255] := 2
      };
    }

    // Full scale on one sample is close to 2^30
    constraint c_thresholds {
      high_threshold inside {[32'h0800_0000 : 32'h6000_0000]};
      low_threshold inside {[32'h0001_0000 : 32'h0400_0000]};
    }

    virtual function dr_agc_cfg_t value();
      dr_agc_cfg_t cfg;
      cfg                = super.value();
      cfg.manual         = manual;
      cfg.manual_code    = manual_code;
      cfg.high_threshold = high_threshold;
      cfg.low_threshold  = low_threshold;
      return cfg;
    endfunction
  endclass

  // Radio scene in front of the ADC, amplitudes in ADC codes at code 0
  class rx_scene;
    rand int unsigned period;
    rand int unsigned window_cycles;
    rand int unsigned carrier_amplitude;
    rand int unsigned blocker_amplitude;
    rand int unsigned blocker_on;
    rand int unsigned blocker_off;
    rand int unsigned leakage_amplitude;
    rand int unsigned drop_chance;
    rand int unsigned drop_length;
    rand int unsigned commit_gap;
    bit               resync;
    bit               blocker_used;

    constraint c_frame {
      period inside {[400 : 3000]};
      window_cycles inside {[period / 4 : period - 100]};
    }

    constraint c_levels {
      carrier_amplitude inside {[200 : 6000]};
      blocker_amplitude inside {[20000 : 3000000]};
      leakage_amplitude inside {[LEAKAGE_FLOOR : 2 * LEAKAGE_FLOOR]};
      blocker_on inside {[500 : 8000]};
      blocker_off inside {[2000 : 20000]};
    }

    // Chance of a valid drop per 10,000 cycles
    constraint c_drops {
      drop_chance <= 20;
      drop_length inside {[1 : 40]};
    }

    constraint c_commits {commit_gap inside {[3000 : 30000]};}
  endclass

  // Clipping burst over the last cycles of a receive window. The attack for
  // its first hit comes out seven cycles later, after the close.
  class closing_burst;
    rand int unsigned length;
    rand int unsigned amplitude;

    constraint c_burst {
      length inside {[1 : 7]};
      amplitude inside {[LEAKAGE_FLOOR : 2 * LEAKAGE_FLOOR]};
    }
  endclass

  // Manual codes committed a few cycles apart, far more changes than the
  // compensation queue holds, then a pause. The codes are left free, because
  // a constraint between neighbours costs the solver about a second a burst.
  // A code that repeats the one before commits without a change.
  class commit_burst;
    rand int unsigned       commits;
    rand int unsigned       spacing;
    rand int unsigned       pause;
    rand bit          [5:0] codes   [BURST_COMMITS_MAX];
    int unsigned            next;

    constraint c_burst {
      commits inside {[64 : BURST_COMMITS_MAX]};
      spacing inside {[1 : 4]};
      pause inside {[1000 : 3000]};
    }

    function void post_randomize();
      next = 0;
    endfunction
  endclass

  // Functional coverage, sampled every cycle out of reset
  int unsigned cover_mode;
  bit          cover_tdd;
  bit          cover_window;
  bit          cover_attack;
  bit          cover_release;
  bit          cover_overload;
  bit          cover_drop;
  bit          cover_hit;
  int unsigned cover_code;

  covergroup cg_agc;
    cp_mode: coverpoint cover_mode {
      bins automatic_continuous = {0};
      bins automatic_tdd = {1};
      bins manual_continuous = {2};
      bins manual_tdd = {3};
    }
    cp_attack: coverpoint cover_attack {bins taken = {1};}
    cp_release: coverpoint cover_release {bins taken = {1};}
    cp_overload: coverpoint cover_overload {bins seen = {1};}
    cp_drop: coverpoint cover_drop {bins seen = {1};}
    cp_hit: coverpoint cover_hit {bins seen = {1};}
    cp_window: coverpoint cover_window;
    cp_tdd: coverpoint cover_tdd;
    cp_code: coverpoint cover_code {
      bins zero = {0}; bins low = {[1 : 20]}; bins middle = {[21 : 62]}; bins top = {63};
    }
    x_attack_window: cross cp_attack, cp_window, cp_tdd;
    x_release_mode: cross cp_release, cp_tdd;
  endgroup

  logic                           clk = 1'b0;
  logic                           rst_n = 1'b0;
  dr_agc_cfg_t                    cfg;
  logic                           enable;
  logic                           continuous;
  logic                           commit;
  dr_rx_side_t                    side;
  dr_iq_t        [  DR_LANES-1:0] adc_data;
  logic                           adc_valid;
  logic                           adc_overrange;
  logic          [DR_ATTEN_W-1:0] rx_atten;
  dr_rx_pair_t                    out;
  dr_rx_event_t                   events;
  dr_rx_status_t                  status;

  always #1 clk = ~clk;

  dr_rx_agc u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg          (cfg),
      .enable       (enable),
      .continuous   (continuous),
      .commit       (commit),
      .side         (side),
      .adc_data     (adc_data),
      .adc_valid    (adc_valid),
      .adc_overrange(adc_overrange),
      .rx_atten     (rx_atten),
      .out          (out),
      .events       (events),
      .status       (status)
  );

  // A second unit built as in the receive path, on the same inputs without
  // closing its own attenuator loop
  logic          [DR_ATTEN_W-1:0] delayed_atten;
  dr_rx_pair_t                    delayed_out;
  dr_rx_event_t                   delayed_events;
  dr_rx_status_t                  delayed_status;

  dr_rx_agc #(
      .PORT_DELAY(PATH_PORT_DELAY)
  ) u_delayed (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg          (cfg),
      .enable       (enable),
      .continuous   (continuous),
      .commit       (commit),
      .side         (side),
      .adc_data     (adc_data),
      .adc_valid    (adc_valid),
      .adc_overrange(adc_overrange),
      .rx_atten     (delayed_atten),
      .out          (delayed_out),
      .events       (delayed_events),
      .status       (delayed_status)
  );

  dr_rx_agc_model model;
  dr_rx_agc_model delayed_model;
  agc_setting     setting;
  rx_scene        scene;
  closing_burst   closing;
  commit_burst    burst;
  cg_agc          coverage;

  string          test_name;
  int             errors = 0;
  longint         cycles = 0;
  longint         position = 0;
  longint         next_commit = 0;
  int unsigned    drop_left = 0;
  real            carrier_phase = 0.0;
  real            blocker_phase = 0.0;
  real            leakage_phase = 0.0;
  bit             blocker_active = 0;
  bit             burst_clipped = 0;
  bit             closed = 0;
  longint         blocker_toggle = 0;
  int unsigned    atten_history          [HISTORY];

  // Counts that show a run exercised what it claims to
  longint         attacks = 0;
  longint         releases = 0;
  longint         spread_releases = 0;
  longint         overloads = 0;
  longint         hits = 0;
  longint         drops = 0;
  longint         leakage_overranges = 0;
  longint         manual_codes = 0;
  longint         code_changes = 0;
  longint         resets = 0;
  longint         resyncs = 0;
  longint         closed_attacks = 0;
  longint         tdd_closed_attacks = 0;
  bit             assertions_off = 0;
  longint         assertions_on_at = 0;

  // Cycles of the quiet blocks that make a release due. Block sizes below
  // 2^4 samples count as 2^4, and a quiet count of zero as one.
  function automatic longint quiet_span(dr_agc_cfg_t setting);
    int unsigned log2;
    int unsigned blocks;
    log2   = setting.block_log2 < 4 ? 4 : int'(setting.block_log2);
    blocks = setting.quiet_blocks == 0 ? 1 : int'(setting.quiet_blocks);
    return longint'(blocks) << (log2 - 1);
  endfunction

  function void fail(string message);
    errors++;
    if (errors <= REPORT_LIMIT) $display("cycle %0d: %s", cycles, message);
  endfunction

  // New settings, narrowed by the scenario
  function void draw_setting();
    bit ok;
    case (test_name)
      // The quiet blocks of a release take more than one window and at most
      // three, and the carrier alone is quiet at every code. The dist
      // constraints are switched off for the draw, because Verilator picks a
      // dist range before it applies the inline limits.
      "tdd": begin
        int unsigned window;
        int unsigned carrier_power;
        longint      span;
        window = scene.window_cycles;
        carrier_power = (scene.carrier_amplitude + 1) * (scene.carrier_amplitude + 1);
        setting.c_block.constraint_mode(0);
        setting.c_steps.constraint_mode(0);
        ok = setting.randomize() with {
          enable == 1;
          manual == 0;
          continuous == 0;
          block_log2 inside {[6 : 10]};
          quiet_blocks inside {[2 : 8]};
          (32'(quiet_blocks) << (block_log2 - 1)) > window;
          (32'(quiet_blocks) << (block_log2 - 1)) <= 3 * window;
          attack_step inside {[1 : 16]};
          release_step <= 6;
          low_threshold > carrier_power;
        };
        setting.c_block.constraint_mode(1);
        setting.c_steps.constraint_mode(1);
        span = quiet_span(setting.value());
        if (ok && (span <= window || span > 3 * window))
          $fatal(1, "quiet span %0d against window %0d", span, window);
      end
      "continuous":
      ok = setting.randomize() with {
        enable == 1;
        manual == 0;
        continuous == 1;
      };
      "manual":
      ok = setting.randomize() with {
        enable == 1;
        manual == 1;
      };
      "drops": ok = setting.randomize() with {enable == 1;};
      "closing_hit":
      ok = setting.randomize() with {
        enable == 1;
        manual == 0;
        continuous == 0;
      };
      // One draw per burst, with a latency long enough for the base code to
      // show, and the burst's own code at every commit. The latency dist is
      // off for the draw, as in the TDD draw above.
      "full_queue": begin
        ok = 1;
        if (burst.next == 0) begin
          setting.c_latency.constraint_mode(0);
          ok = setting.randomize() with {
            enable == 1;
            manual == 1;
            continuous == 1;
            analog_latency >= 32;
          };
          setting.c_latency.constraint_mode(1);
        end
        setting.manual_code = burst.codes[burst.next];
      end
      "overload":
      ok = setting.randomize() with {
        enable == 1;
        manual == 0;
      };
      default: ok = setting.randomize();
    endcase
    if (!ok) $fatal(1, "setting randomize failed");
  endfunction

  function void draw_scene();
    bit ok;
    case (test_name)
      "drops":
      ok = scene.randomize() with {
        drop_chance >= 15;
        blocker_amplitude <= 300000;
      };
      "overload": ok = scene.randomize() with {blocker_amplitude >= 1500000;};
      "manual": ok = scene.randomize() with {commit_gap inside {[1000 : 4000]};};
      // No valid drops, so the first cycle of every closing burst is a hit
      "closing_hit": ok = scene.randomize() with {drop_chance == 0;};
      // A blocker of 40,000 clips at code 0 even against the largest
      // carrier, and it is on through the first window, so the run attacks
      // at once. Its first off time then holds the block in progress, quiet
      // blocks of three windows and the close, which is six periods, and the
      // first commit after reset comes later. There are no valid drops,
      // because a drop would take counted cycles from the quiet blocks.
      "tdd":
      ok = scene.randomize() with {
        blocker_amplitude inside {[40000 : 300000]};
        window_cycles <= 800;
        blocker_on >= window_cycles;
        blocker_off >= 6 * period;
        commit_gap >= blocker_on + blocker_off;
        drop_chance == 0;
      };
      default: ok = scene.randomize() with {blocker_amplitude <= 300000;};
    endcase
    if (!ok) $fatal(1, "scene randomize failed");
    scene.resync = test_name == "continuous";
    scene.blocker_used = test_name != "closing_hit";
  endfunction

  // Commits of a burst are one to four cycles apart, so the compensation
  // pushes out changes younger than the assertion on dropped changes allows.
  // We turn every assertion off from the first commit of a burst until its
  // last change has settled, because $assertoff in Verilator ignores its
  // scope.
  function automatic longint burst_gap();
    if (burst.next == 0) begin
      $assertoff;
      assertions_off   = 1;
      assertions_on_at = 64'h7fff_ffff_ffff_ffff;
    end
    burst.next++;
    if (burst.next < burst.commits) return longint'(burst.spacing);

    assertions_on_at = cycles + ASSERTION_SETTLE;
    if (!burst.randomize()) $fatal(1, "burst randomize failed");
    return longint'(burst.pause);
  endfunction

  // One ADC sample through the attenuator, rounded and clipped
  function automatic dr_iq_t convert(real i, real q, int unsigned code, ref bit clipped);
    real    scale;
    longint level[2];
    dr_iq_t sample;
    scale = 10.0 ** (-real'(code) / 40.0);
    level[0] = longint'($floor(i * scale + 0.5));
    level[1] = longint'($floor(q * scale + 0.5));
    for (int part = 0; part < 2; part++) begin
      if (level[part] > FULL_SCALE) begin
        level[part] = FULL_SCALE;
        clipped = 1;
      end else if (level[part] < -FULL_SCALE - 1) begin
        level[part] = -FULL_SCALE - 1;
        clipped = 1;
      end
    end
    sample.i = dr_real_t'(level[0]);
    sample.q = dr_real_t'(level[1]);
    return sample;
  endfunction

  // Inputs of one cycle. The attenuator acts analog_latency cycles after
  // rx_atten, as the programmed latency says.
  task automatic drive();
    bit          open;
    bit          window;
    bit          clipped;
    int unsigned code;
    int unsigned latency;

    commit = 1'b0;
    if (cycles >= next_commit) begin
      draw_setting();
      cfg         = setting.value();
      enable      = setting.enable;
      continuous  = setting.continuous;
      commit      = 1'b1;
      next_commit = cycles + (test_name == "full_queue" ? burst_gap() : longint'(scene.commit_gap));
      if (setting.manual && setting.enable) manual_codes++;
    end

    // A resynchronization closes the window until the next frame start, the
    // continuous bit notwithstanding. The continuous test takes one in the
    // cycle after the first hit of each blocker burst, so that the attack
    // for that hit comes out with the window closed.
    position = (position + 1) % scene.period;
    if (position == 0) begin
      closed = 0;
      if (closing != null && !closing.randomize()) $fatal(1, "closing burst randomize failed");
    end
    open = continuous || (position < scene.window_cycles);
    window = open && !closed;
    side.window = window;
    side.epoch = (cycles / 5000) % 2 == 1;
    side.frame_start = position == 0;

    if (cycles >= blocker_toggle) begin
      blocker_active = !blocker_active;
      burst_clipped = 0;
      blocker_toggle = cycles + longint'(blocker_active ? scene.blocker_on : scene.blocker_off);
    end

    if (drop_left > 0) begin
      drop_left--;
    end else if ($urandom_range(9999) < scene.drop_chance) begin
      drop_left = scene.drop_length;
    end
    adc_valid = drop_left == 0;

    atten_history[cycles%HISTORY] = rx_atten;
    latency = cfg.analog_latency;
    code = atten_history[(cycles+HISTORY-latency)%HISTORY];
    clipped = 0;
    for (int lane = 0; lane < DR_LANES; lane++) begin
      real i;
      real q;
      i = scene.carrier_amplitude * $cos(carrier_phase);
      q = scene.carrier_amplitude * $sin(carrier_phase);
      if (scene.blocker_used && blocker_active && open) begin
        i += scene.blocker_amplitude * $cos(blocker_phase);
        q += scene.blocker_amplitude * $sin(blocker_phase);
      end
      if (!open) begin
        i += scene.leakage_amplitude * $cos(leakage_phase);
        q += scene.leakage_amplitude * $sin(leakage_phase);
      end
      if (closing != null && open && position + closing.length >= scene.window_cycles) begin
        i += closing.amplitude * $cos(blocker_phase);
        q += closing.amplitude * $sin(blocker_phase);
      end
      adc_data[lane] = convert(i, q, code, clipped);
      carrier_phase += 2.0 * PI * 0.0131;
      blocker_phase += 2.0 * PI * 0.1937;
      leakage_phase += 2.0 * PI * 0.0713;
    end
    adc_overrange = clipped;
    if (clipped && !open && adc_valid) leakage_overranges++;

    if (scene.resync && blocker_active && clipped && window && adc_valid && !burst_clipped) begin
      burst_clipped = 1;
      closed = 1;
      resyncs++;
    end
  endtask

  // Outputs of the cycle against the model, then the model takes the inputs
  task automatic check();
    dr_iq_t              adc             [DR_LANES];
    dr_rx_pair_t         expected_out;
    logic          [5:0] expected_atten;
    dr_rx_event_t        expected_events;
    dr_rx_status_t       expected_status;

    for (int lane = 0; lane < DR_LANES; lane++) adc[lane] = adc_data[lane];
    model.step(cfg, enable, continuous, commit, side, adc, adc_valid, adc_overrange, expected_out,
               expected_atten, expected_events, expected_status);

    if (rx_atten !== expected_atten)
      fail($sformatf("rx_atten %0d, model %0d", rx_atten, expected_atten));
    if (out !== expected_out) fail($sformatf("out %h, model %h", out, expected_out));
    if (events !== expected_events) fail($sformatf("events %b, model %b", events, expected_events));
    if (status !== expected_status) fail($sformatf("status %b, model %b", status, expected_status));

    delayed_model.step(cfg, enable, continuous, commit, side, adc, adc_valid, adc_overrange,
                       expected_out, expected_atten, expected_events, expected_status);
    if (delayed_atten !== expected_atten || delayed_out !== expected_out ||
        delayed_events !== expected_events || delayed_status !== expected_status)
      fail($sformatf(
           "port delay %0d: atten %0d out %h events %b, model %0d %h %b",
           PATH_PORT_DELAY,
           delayed_atten,
           delayed_out,
           delayed_events,
           expected_atten,
           expected_out,
           expected_events
           ));

    attacks += events.attack;
    closed_attacks += events.attack && !side.window;
    tdd_closed_attacks += events.attack && !side.window && !continuous;
    releases += events.release_step;
    if (events.release_step && !continuous && quiet_span(cfg) > longint'(scene.window_cycles))
      spread_releases++;
    overloads += events.overload;
    hits += events.adc_overrange;
    drops += events.valid_drop;

    cover_tdd      = !continuous;
    cover_mode     = {cfg.manual, !continuous};
    cover_window   = side.window;
    cover_attack   = events.attack;
    cover_release  = events.release_step;
    cover_overload = events.overload;
    cover_drop     = events.valid_drop;
    cover_hit      = events.adc_overrange;
    cover_code     = rx_atten;
    coverage.sample();
  endtask

  // Reset in mid-traffic, asserted between clock edges. It starts and ends
  // at a falling edge, and the cycle after it is the model's first.
  task automatic reset_block(int unsigned length);
    #0.5 rst_n = 1'b0;
    repeat (length) begin
      @(negedge clk);
      if (rx_atten !== '0 || events !== '0 || out !== '0 || status !== '0)
        fail("outputs not zero in reset");
      atten_history[cycles%HISTORY] = 0;
      cycles++;
    end
    rst_n = 1'b1;
    model.reset();
    delayed_model.reset();
    resets++;
  endtask

  // Each pass starts at a falling edge and drives the cycle up to the next
  // rising edge
  task automatic run(longint length);
    longint last_reset = 0;
    repeat (length) begin
      if (test_name == "reset" && cycles - last_reset > 2000 && $urandom_range(3999) == 0) begin
        reset_block($urandom_range(1, 6));
        last_reset = cycles;
      end
      if (assertions_off && cycles >= assertions_on_at) begin
        $asserton;
        assertions_off = 0;
      end
      drive();
      check();
      if (cycles > 0 && rx_atten != atten_history[(cycles+HISTORY-1)%HISTORY]) code_changes++;
      atten_history[cycles%HISTORY] = rx_atten;
      cycles++;
      @(negedge clk);
    end
  endtask

  function void require(bit condition, string what);
    if (!condition) fail($sformatf("the run did not reach: %s", what));
  endfunction

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "random";
    model    = new();
    delayed_model = new(PATH_PORT_DELAY);
    setting  = new();
    scene    = new();
    coverage = new();
    draw_scene();

    // Made only where used, so the draws of the other scenarios stay put
    if (test_name == "closing_hit") begin
      closing = new();
      if (!closing.randomize()) $fatal(1, "closing burst randomize failed");
    end
    if (test_name == "full_queue") begin
      burst = new();
      if (!burst.randomize()) $fatal(1, "burst randomize failed");
    end
    for (int i = 0; i < HISTORY; i++) atten_history[i] = 0;
    cfg = '0;
    enable = 1'b0;
    continuous = 1'b0;
    commit = 1'b0;
    side = '0;
    adc_data = '0;
    adc_valid = 1'b0;
    adc_overrange = 1'b0;

    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    // Each burst of the full-queue run takes two solver calls, which cost
    // more than its cycles
    case (test_name)
      "random", "reset": run(150000);
      "full_queue": run(40000);
      default: run(100000);
    endcase

    $display("%s: %0d cycles, %0d attacks, %0d releases, %0d overloads, %0d hits, %0d drops",
             test_name, cycles, attacks, releases, overloads, hits, drops);
    $display("  %0d leakage overranges, %0d code changes, %0d manual commits, %0d resets",
             leakage_overranges, code_changes, manual_codes, resets);
    $display("  %0d releases after quiet blocks spread over several windows", spread_releases);
    $display("  %0d resynchronizations, %0d attacks with the window closed, %0d of them in TDD",
             resyncs, closed_attacks, tdd_closed_attacks);
    $display("  %0d and %0d pairs compensated with the base code of a full queue",
             model.base_pairs, delayed_model.base_pairs);
    $display("  period %0d, window %0d, carrier %0d, blocker %0d, leakage %0d", scene.period,
             scene.window_cycles, scene.carrier_amplitude, scene.blocker_amplitude,
             scene.leakage_amplitude);

    case (test_name)
      "tdd": begin
        require(attacks > 0, "an attack");
        require(releases > 0, "a release");
        require(leakage_overranges > 0, "leakage overrange outside the window");
        require(spread_releases > 0, "a release after quiet blocks of several windows");
      end
      "continuous": begin
        require(attacks > 0, "an attack");
        require(releases > 0, "a release");
        require(resyncs > 0, "a resynchronization after a hit");
      end
      "manual": require(manual_codes > 1 && code_changes > 0, "manual code changes");
      "closing_hit": require(tdd_closed_attacks > 0, "an attack with the window closed in TDD");
      "full_queue":
      require(model.base_pairs > 0 && delayed_model.base_pairs > 0,
              "pairs compensated with the base code of a full queue");
      "drops": require(drops > 10, "adc_valid drops");
      "reset": require(resets > 0, "a reset in traffic");
      "overload": require(overloads > 0, "an overload at code 63");
      default: require(attacks > 0 && releases > 0 && code_changes > 0, "attacks and releases");
    endcase

    if (errors == 0) begin
      $display("PASS");
    end else begin
      $display("%0d mismatches", errors);
      $display("FAIL");
    end
    $finish;
  end

endmodule
