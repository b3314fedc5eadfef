// Unit testbench of dr_ddc against the transaction-level model
`timescale 1ns / 1ps

module tb_ddc;
  import dr_pkg::*;
  import dr_model_pkg::*;

  localparam int CARRIERS = 4;
  localparam real PI = 3.14159265358979323846;
  localparam int WIDE_MAX = (1 << (DR_RX_WIDE_W - 1)) - 1;

  // Clock and DUT
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  dr_ddc_cfg_t                                          cfg;
  logic                                                 commit;
  dr_rx_pair_t                                          in;
  logic        [DR_MAX_CARRIERS-1:0][             31:0] nco_sync_phase;
  logic        [DR_MAX_CARRIERS-1:0][             31:0] nco_phase;
  logic        [       CARRIERS-1:0]                    m_axis_tvalid;
  logic        [       CARRIERS-1:0]                    m_axis_tready;
  logic        [       CARRIERS-1:0][             31:0] m_axis_tdata;
  logic        [       CARRIERS-1:0][DR_RX_TUSER_W-1:0] m_axis_tuser;
  logic        [       CARRIERS-1:0]                    fifo_drop;
  logic        [       CARRIERS-1:0]                    saturation;

  dr_ddc #(
      .CFG(DR_CFG_DEFAULT)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg           (cfg),
      .commit        (commit),
      .in            (in),
      .nco_sync_phase(nco_sync_phase),
      .nco_phase     (nco_phase),
      .m_axis_tvalid (m_axis_tvalid),
      .m_axis_tready (m_axis_tready),
      .m_axis_tdata  (m_axis_tdata),
      .m_axis_tuser  (m_axis_tuser),
      .fifo_drop     (fifo_drop),
      .saturation    (saturation)
  );

  // Settings of one carrier
  class carrier_item;
    rand bit          enable;
    rand logic [ 1:0] rate;
    rand logic [15:0] gain;
    rand logic [31:0] step;
    rand int          offset_khz;
    rand int          amplitude;
    rand bit          loud;

    constraint c_rate {rate inside {[0 : 3]};}
    constraint c_gain {
      gain dist {
        [16'd12000 : 16'd30000] :/ 85,
        [16'd30001 :  16'hffff] :/ 10,
        [    16'd0 : 16'd11999] :/ 5
      };
    }
    constraint c_offset {offset_khz inside {[-20000 : 20000]};}
    constraint c_loud {
      loud dist {
        0 := 85,
        1 := 15
      };
    }
    constraint c_amplitude {
      loud -> amplitude inside {[30000 : 400000]};
      !loud -> amplitude inside {[500 : 12000]};
    }

    function dr_carrier_cfg_t settings();
      dr_carrier_cfg_t value;
      value.enable = enable;
      value.rate = dr_rate_e'(rate);
      value.gain = gain;
      value.nco_step = step;
      return value;
    endfunction
  endclass

  // Consumer ready of one carrier
  class ready_item;
    rand int unsigned busy_percent;
    rand int unsigned hold_cycles;
    int unsigned      held;

    constraint c_busy {
      busy_percent dist {
        0 := 30,
        [1 : 40] :/ 50,
        [41 : 95] :/ 20
      };
    }
    constraint c_hold {
      hold_cycles dist {
        0 := 70,
        [20 : 200] :/ 30
      };
    }

    function bit next();
      if (held > 0) begin
        held--;
        return 1'b0;
      end
      if (hold_cycles > 0 && $urandom_range(999) < 3) begin
        held = hold_cycles;
        return 1'b0;
      end
      return $urandom_range(99) >= busy_percent;
    endfunction
  endclass

  // Input: one tone per carrier near its NCO frequency, noise, window and frames
  class input_item;
    rand int          noise;
    rand bit          wild;
    rand int unsigned window_mean;
    rand int unsigned frame_period;

    constraint c_noise {noise inside {[0 : 20000]};}
    constraint c_wild {soft wild == 0;}
    constraint c_window {window_mean inside {[50 : 2000]};}
    constraint c_frame {frame_period inside {[300 : 1500]};}
  endclass

  // Coverage of the committed mixes and of the queue events
  covergroup cg_commit with function sample (int c, bit enable, int rate, bit stopped, bit held);
    cp_carrier: coverpoint c {bins carrier[] = {[0 : 3]};}
    cp_enable: coverpoint enable;
    cp_rate: coverpoint rate {bins rate[] = {[0 : 3]};}
    cp_stop_held: coverpoint {stopped, held} {bins stop_held = {2'b11}; bins stop_free = {2'b10};}
    x_mix: cross cp_carrier, cp_rate;
  endgroup

  covergroup cg_queue with function sample (bit drop, bit sat, bit frame, bit window);
    cp_drop: coverpoint drop {bins seen = {1};}
    cp_sat: coverpoint sat {bins seen = {1};}
    cp_frame: coverpoint frame {bins seen = {1};}
    cp_window: coverpoint window;
  endgroup

  dr_ddc_model        model;
  carrier_item        carrier_rand                [CARRIERS];
  ready_item          ready_rand                  [CARRIERS];
  input_item          input_rand;
  cg_commit           commit_cover;
  cg_queue            queue_cover;

  // Test state
  string              test_name;
  int                 errors = 0;
  longint             t = 0;
  longint             beats = 0;
  longint             nonzero_beats = 0;
  longint             drops = 0;
  longint             saturations = 0;
  longint             frame_flags = 0;
  longint             held_disables = 0;
  longint             held_rerates = 0;
  real                tone_phase                  [CARRIERS];
  real                tone_step                   [CARRIERS];
  int                 tone_amplitude              [CARRIERS];
  bit                 window_level = 1'b1;
  logic        [31:0] source_accumulator = '0;
  logic        [31:0] source_step = 32'h0123_4567;
  bit                 force_low                   [CARRIERS];
  bit                 hold_window = 1'b0;
  dr_rx_iq_t          burst                       [       $];

  function int clamp_wide(real value);
    if (value > real'(WIDE_MAX)) return WIDE_MAX;
    if (value < -real'(WIDE_MAX) - 1.0) return -WIDE_MAX - 1;
    return int'($floor(value + 0.5));
  endfunction

  function void draw_input();
    for (int c = 0; c < CARRIERS; c++) begin
      real carrier_hz;
      carrier_hz = real'(cfg.carrier[c].nco_step) / 4294967296.0 * 737.28e6;
      if (carrier_hz > 368.64e6) carrier_hz -= 737.28e6;
      carrier_hz += real'(carrier_rand[c].offset_khz) * 1.0e3;
      tone_step[c] = 2.0 * PI * carrier_hz / 737.28e6;
      tone_amplitude[c] = carrier_rand[c].amplitude;
    end
  endfunction

  function dr_rx_iq_t make_sample();
    real       re;
    real       im;
    dr_rx_iq_t value;
    if (burst.size() > 0) return burst.pop_front();
    re = 0.0;
    im = 0.0;
    for (int c = 0; c < CARRIERS; c++) begin
      re += real'(tone_amplitude[c]) * $cos(tone_phase[c]);
      im += real'(tone_amplitude[c]) * $sin(tone_phase[c]);
      tone_phase[c] += tone_step[c];
      if (tone_phase[c] > 2.0 * PI) tone_phase[c] -= 2.0 * PI;
    end
    re += real'($urandom_range(2 * input_rand.noise)) - real'(input_rand.noise);
    im += real'($urandom_range(2 * input_rand.noise)) - real'(input_rand.noise);
    if (input_rand.wild && $urandom_range(99) < 5) begin
      re = ($urandom_range(1) != 0) ? real'(WIDE_MAX) : -real'(WIDE_MAX) - 1.0;
      im = ($urandom_range(1) != 0) ? real'(WIDE_MAX) : -real'(WIDE_MAX) - 1.0;
    end
    value.i = dr_rx_real_t'(clamp_wide(re));
    value.q = dr_rx_real_t'(clamp_wide(im));
    return value;
  endfunction

  // One cycle: drive after the edge, compare with the model, advance it
  task automatic cycle(bit commit_now = 0, dr_ddc_cfg_t next_cfg = cfg);
    bit          ready_now [DR_MAX_CARRIERS];
    logic [31:0] sync_now  [DR_MAX_CARRIERS];
    bit          tvalid_exp[DR_MAX_CARRIERS];
    logic [31:0] tdata_exp [DR_MAX_CARRIERS];
    logic [ 1:0] tuser_exp [DR_MAX_CARRIERS];
    bit          drop_exp  [DR_MAX_CARRIERS];
    bit          sat_exp   [DR_MAX_CARRIERS];
    logic [31:0] phase_exp [DR_MAX_CARRIERS];

    commit = commit_now;
    if (commit_now) cfg = next_cfg;
    if (!hold_window && $urandom_range(input_rand.window_mean) == 0) window_level = ~window_level;
    in.side.window = window_level;
    in.side.epoch = 1'b0;
    in.side.frame_start = (t % input_rand.frame_period) == 17;
    in.lane[0] = window_level ? make_sample() : '0;
    in.lane[1] = window_level ? make_sample() : '0;
    for (int c = 0; c < CARRIERS; c++) begin
      m_axis_tready[c] = force_low[c] ? 1'b0 : ready_rand[c].next();
      ready_now[c] = m_axis_tready[c];
    end
    for (int c = 0; c < DR_MAX_CARRIERS; c++) begin
      nco_sync_phase[c] = source_accumulator;
      sync_now[c] = source_accumulator;
    end
    #1;

    model.step(cfg, commit, in, sync_now, ready_now, tvalid_exp, tdata_exp, tuser_exp, drop_exp,
               sat_exp, phase_exp);

    for (int c = 0; c < DR_MAX_CARRIERS; c++) begin
      if (nco_phase[c] !== phase_exp[c]) report(c, "nco_phase", nco_phase[c], phase_exp[c]);
    end
    for (int c = 0; c < CARRIERS; c++) begin
      if (m_axis_tvalid[c] !== tvalid_exp[c]) report(c, "tvalid", m_axis_tvalid[c], tvalid_exp[c]);
      else if (tvalid_exp[c]) begin
        if (m_axis_tdata[c] !== tdata_exp[c]) report(c, "tdata", m_axis_tdata[c], tdata_exp[c]);
        if (m_axis_tuser[c] !== tuser_exp[c]) report(c, "tuser", m_axis_tuser[c], tuser_exp[c]);
        if (m_axis_tready[c]) begin
          beats++;
          if (m_axis_tdata[c] != '0) nonzero_beats++;
          if (m_axis_tuser[c][DR_RX_TUSER_FRAME_START]) frame_flags++;
        end
      end
      if (fifo_drop[c] !== drop_exp[c]) report(c, "fifo_drop", fifo_drop[c], drop_exp[c]);
      if (saturation[c] !== sat_exp[c]) report(c, "saturation", saturation[c], sat_exp[c]);
      drops += fifo_drop[c];
      saturations += saturation[c];
      queue_cover.sample(fifo_drop[c], saturation[c],
                         m_axis_tvalid[c] && m_axis_tuser[c][DR_RX_TUSER_FRAME_START],
                         m_axis_tvalid[c] && m_axis_tuser[c][DR_RX_TUSER_WINDOW]);
    end

    @(posedge clk);
    #1;
    source_accumulator = source_accumulator + 2 * source_step;
    t++;
  endtask

  function void report(int c, string what, logic [31:0] seen, logic [31:0] expected);
    errors++;
    if (errors <= 20)
      $display("t=%0d carrier %0d %s 0x%08h, model 0x%08h", t, c, what, seen, expected);
  endfunction

  // A new configuration drawn from the classes, committed in one cycle
  task automatic commit_random(string mode);
    dr_ddc_cfg_t next;
    next = cfg;
    next.nco_sync_enable = $urandom_range(3) == 0;
    next.nco_sync_path = '0;
    for (int c = 0; c < CARRIERS; c++) begin
      dr_carrier_cfg_t previous;
      bit ok;
      bit rerate;
      previous = cfg.carrier[c];
      case (mode)
        "disable":
        ok = carrier_rand[c].randomize() with {enable == (c % 2 == 0) ? 0 : previous.enable;};
        "rerate":
        ok = carrier_rand[c].randomize() with {
          enable == 1;
          rate inside {0, 1, 2};
          rate != previous.rate;
        };
        "enable": ok = carrier_rand[c].randomize() with {enable == 1;};
        "spread":
        ok = carrier_rand[c].randomize() with {
          enable == 1;
          rate == (c + 2) % 3;
        };
        default: ok = carrier_rand[c].randomize();
      endcase
      if (!ok) begin
        errors++;
        $display("randomize failed for carrier %0d", c);
      end
      next.carrier[c] = carrier_rand[c].settings();
      rerate = next.carrier[c].enable && previous.enable &&
          dr_ddc_model::rate_of(next.carrier[c]) != dr_ddc_model::rate_of(previous);
      commit_cover.sample(c, next.carrier[c].enable, int'(next.carrier[c].rate),
                          rerate || (previous.enable && !next.carrier[c].enable),
                          force_low[c] || !m_axis_tready[c]);
      if (m_axis_tvalid[c] && force_low[c]) begin
        if (previous.enable && !next.carrier[c].enable) held_disables++;
        if (rerate) held_rerates++;
      end
    end
    cycle(1'b1, next);
    draw_input();
  endtask

  // A burst whose first half-band output, for a carrier at 122.88 MS/s with
  // its NCO at phase 0, is the sum of |c| times full scale, where c is the
  // x3 prototype convolved with the half-band taps. That sum is about 1.34
  // times 2^33, so the pass clips I high and Q low (or the reverse for a
  // negative sign). The six offsets cover every phase of the decimation.
  task automatic clip_bursts();
    longint coeff[159];
    longint sum_abs;
    sum_abs = 0;
    foreach (coeff[m]) coeff[m] = 0;
    for (int j = 0; j < 24; j++) begin
      for (int i = 0; i < 21; i++) begin
        coeff[6*j+i] += longint'(dr_duc_tables_pkg::HB_COEFF[j]) *
            longint'(dr_duc_tables_pkg::X3_COEFF[i]);
      end
    end
    for (int i = 0; i < 21; i++) coeff[69+i] += longint'(dr_duc_tables_pkg::X3_COEFF[i]) <<< 15;
    foreach (coeff[m]) sum_abs += (coeff[m] < 0) ? -coeff[m] : coeff[m];
    if (sum_abs * longint'(WIDE_MAX) <= (64'sd1 <<< 54)) begin
      errors++;
      $display("clip burst cannot exceed 22 bits: sum of |c| is %0d", sum_abs);
    end

    hold_window  = 1'b1;
    window_level = 1'b1;
    for (int polarity = 0; polarity < 2; polarity++) begin
      for (int offset = 0; offset < 6; offset++) begin
        for (int k = 0; k < offset; k++) burst.push_back('0);
        for (int m = 158; m >= 0; m--) begin
          dr_rx_iq_t value;
          bit high;
          high = (coeff[m] >= 0) ^ (polarity != 0);
          value.i = high ? dr_rx_real_t'(WIDE_MAX) : dr_rx_real_t'(-WIDE_MAX - 1);
          value.q = high ? dr_rx_real_t'(-WIDE_MAX - 1) : dr_rx_real_t'(WIDE_MAX);
          burst.push_back(value);
        end
        for (int k = 0; k < 240; k++) burst.push_back('0);
        while (burst.size() > 0) cycle();
      end
    end
    hold_window = 1'b0;
  endtask

  task automatic reset_block(int cycles);
    rst_n  = 1'b0;
    commit = 1'b0;
    for (int k = 0; k < cycles; k++) begin
      #1;
      if (m_axis_tvalid !== '0) begin
        errors++;
        $display("t=%0d tvalid high in reset", t);
      end
      @(posedge clk);
    end
    #1;
    rst_n = 1'b1;
    model.reset();
    t = 0;
  endtask

  task automatic run(int cycles);
    repeat (cycles) cycle();
  endtask

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "random";
    model = new(CARRIERS);
    input_rand = new();
    commit_cover = new();
    queue_cover = new();
    for (int c = 0; c < CARRIERS; c++) begin
      carrier_rand[c] = new();
      ready_rand[c]   = new();
      if (!ready_rand[c].randomize()) errors++;
      force_low[c] = 0;
    end
    if (!input_rand.randomize()) errors++;
    cfg = '0;
    in = '0;
    m_axis_tready = '0;
    nco_sync_phase = '0;
    commit = 1'b0;
    @(posedge clk);
    reset_block(4);

    case (test_name)
      "random": begin
        // Commits in mid-traffic that enable, re-rate and disable carriers.
        // The first spreads the carriers over the three rates.
        commit_random("spread");
        run(1500);
        commit_random("any");
        run(1200);
        commit_random("rerate");
        run(1200);
        if (!input_rand.randomize() with {wild == 1;}) errors++;
        commit_random("disable");
        run(1200);
        commit_random("enable");
        run(1500);
      end
      "held": begin
        // Held tready across disables and re-rates, so beats wait and queues drain
        commit_random("enable");
        run(600);
        for (int c = 0; c < CARRIERS; c++) force_low[c] = (c % 2 == 0);
        run(300);
        commit_random("disable");
        run(200);
        for (int c = 0; c < CARRIERS; c++) force_low[c] = 1'b1;
        run(200);
        commit_random("rerate");
        run(400);
        for (int c = 0; c < CARRIERS; c++) force_low[c] = 1'b0;
        run(800);
        if (drops == 0 || held_disables == 0 || held_rerates == 0) begin
          errors++;
          $display("held tready not exercised: %0d drops, %0d disables and %0d re-rates held",
                   drops, held_disables, held_rerates);
        end
      end
      "clip": begin
        // Carrier 0 alone at 122.88 MS/s with a zero NCO step, so its phase
        // stays at the reset value of 0. The gain dist is off for the draw,
        // because Verilator picks a dist range before the inline limit.
        dr_ddc_cfg_t next;
        next = '0;
        carrier_rand[0].c_gain.constraint_mode(0);
        if (!carrier_rand[0].randomize() with {
              enable == 1;
              rate == 0;
              step == 0;
              gain inside {[16'd8000 : 16'd16000]};
            })
          errors++;
        carrier_rand[0].c_gain.constraint_mode(1);
        next.carrier[0] = carrier_rand[0].settings();
        cycle(1'b1, next);
        run(200);
        clip_bursts();
        run(300);
      end
      "reset": begin
        // Reset in mid-traffic, then a commit in the first cycle after it
        commit_random("enable");
        run(900);
        reset_block(3);
        commit_random("enable");
        run(1500);
      end
      default: begin
        errors++;
        $display("unknown test %s", test_name);
      end
    endcase

    if (beats < 200 || nonzero_beats < 100) begin
      errors++;
      $display("too few beats compared: %0d, %0d nonzero", beats, nonzero_beats);
    end
    $display("ddc_%s: %0d beats compared (%0d nonzero), %0d drops, %0d saturations", test_name,
             beats, nonzero_beats, drops, saturations);
    $display("ddc_%s: %0d frame flags, %0d disables and %0d re-rates with a beat held", test_name,
             frame_flags, held_disables, held_rerates);
    if (errors == 0) begin
      $display("PASS");
      $finish;
    end else begin
      $display("FAIL");
      $fatal(1, "%0d errors", errors);
    end
  end

endmodule
