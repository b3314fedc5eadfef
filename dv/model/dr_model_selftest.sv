// Checks of the reference model against examples and independent forms
module dr_model_selftest;
  import dr_pkg::*;
  import dr_model_pkg::*;

  int errors = 0;
  int checks = 0;

  function automatic real magnitude(real value);
    return value < 0.0 ? -value : value;
  endfunction

  function automatic void expect_equal(longint seen, longint expected, string what);
    checks++;
    if (seen != expected) begin
      errors++;
      if (errors <= 20) $display("ERROR %s: expected %0d, seen %0d", what, expected, seen);
    end
  endfunction

  function automatic void expect_true(bit condition, string what);
    checks++;
    if (!condition) begin
      errors++;
      if (errors <= 20) $display("ERROR %s", what);
    end
  endfunction

  // Reciprocal square root against a floating-point estimate
  task automatic check_rsqrt();
    logic [31:0] inputs[$];
    inputs = '{32'd1, 32'd2, 32'd3, 32'hffff_ffff, 32'h4000_0000, 32'h3fff_ffff, 32'h8000_0000};
    for (int k = 0; k < 16; k++) inputs.push_back(32'd1 << (2 * k));
    repeat (200) inputs.push_back($urandom);
    foreach (inputs[n]) begin
      logic [23:0] y;
      logic [3:0] s;
      bit zero;
      real scaled;
      real estimate;
      dr_model_math::rsqrt(inputs[n], y, s, zero);
      scaled = real'(inputs[n]) * (4.0 ** s);
      expect_true(scaled >= 2.0 ** 30 && scaled < 2.0 ** 32, $sformatf("rsqrt range of %0d", inputs[n]));
      estimate = (2.0 ** 38) / $sqrt(scaled);
      expect_true(real'(y) <= estimate + 1e-6 && real'(y) > estimate - 1.0,
                  $sformatf("rsqrt of %0d gives %0d, estimate %f", inputs[n], y, estimate));
    end
  endtask

  // Impulse through the chain against zero-stuffed direct convolution
  task automatic check_impulse(dr_rate_e rate);
    dr_duc_model duc;
    int stuffed[$];
    int full[$];
    int passes;
    longint pull_cycle;
    bit valid[DR_MAX_CARRIERS];
    dr_iq_t data[DR_MAX_CARRIERS];
    logic [31:0] sync[DR_MAX_CARRIERS];
    dr_duc_cfg_t cfg;
    dr_side_t side;
    dr_iq_t seen[longint];
    int amplitude;
    amplitude = 20000;

    duc = new(4);
    cfg = '0;
    cfg.carrier[1].enable = 1;
    cfg.carrier[1].rate = rate;
    cfg.carrier[1].gain = 16'h4000;
    side = '0;
    side.window = 1;
    foreach (sync[c]) sync[c] = 0;
    pull_cycle = -1;
    for (longint t = 0; t < 400; t++) begin
      dr_pair_t out;
      foreach (valid[c]) valid[c] = 0;
      if (t >= 1 && t % (3 << rate) == 1 && t < 200) begin
        valid[1] = 1;
        data[1] = dr_model_math::make_iq((t == 1) ? amplitude : 0, 0);
      end
      out = duc.step(t, cfg, t == 0, 0, valid, data, sync, side);
      seen[t] = out.lane[0];
      seen[-t-1] = out.lane[1];
      if (pull_cycle < 0 && duc.state[1] == dr_duc_model::CARRIER_RUN) pull_cycle = t;
    end
    if (rate == DR_RATE_122M88)
      expect_true(pull_cycle == 12, $sformatf("first pull of carrier 1 at %0d, expected 12", pull_cycle));

    // Half-band passes as 47-tap filters on zero-stuffed input
    passes = dr_duc_model::passes(rate);
    stuffed.push_back(amplitude);
    for (int pass = 0; pass < passes; pass++) begin
      int up[$];
      full.delete();
      foreach (stuffed[n]) begin
        up.push_back(stuffed[n]);
        up.push_back(0);
      end
      repeat (60) up.push_back(0);
      for (int m = 0; m < up.size(); m++) begin
        longint sum;
        sum = 0;
        for (int i = 0; i < 47; i++) begin
          longint tap;
          if (m - i < 0) continue;
          tap = (i % 2 == 0) ? dr_duc_model::halfband[i/2] : (i == 23 ? 32768 : 0);
          sum += tap * up[m-i];
        end
        full.push_back(int'(dr_model_math::sat16(dr_model_math::round_shift(sum, 15))));
      end
      stuffed = full;
    end
    begin
      int up[$];
      foreach (stuffed[n]) begin
        up.push_back(stuffed[n]);
        up.push_back(0);
        up.push_back(0);
      end
      full.delete();
      for (int m = 0; m < up.size() && m < 2 * 150; m++) begin
        longint sum;
        sum = 0;
        for (int i = 0; i < 21; i++) if (m - i >= 0) sum += longint'(dr_duc_model::x3[i]) * up[m-i];
        full.push_back(int'(dr_model_math::sat16(dr_model_math::round_shift(sum, 15))));
      end
    end

    // With a zero step the mixer multiplies by Tc[0] = 32767
    foreach (full[m]) begin
      longint cycle;
      longint expected;
      dr_iq_t out;
      cycle = pull_cycle + dr_duc_model::latency(rate) + m / 2;
      if (cycle >= 400) break;
      out = (m % 2 == 0) ? seen[cycle] : seen[-cycle-1];
      expected = dr_model_math::round_shift(longint'(full[m]) * 32767, 15);
      expect_equal(out.i, expected, $sformatf("impulse rate %0d sample %0d", rate, m));
    end
    expect_true(seen[pull_cycle + dr_duc_model::latency(rate) - 1] == '0,
                $sformatf("output before the latency at rate %0d", rate));
  endtask

  // Octant table against the cosine and sine of the phase
  task automatic check_nco();
    dr_duc_model::build_tables();
    for (int p = 0; p < 4096; p++) begin
      longint cosine;
      longint sine;
      real angle;
      dr_duc_model::nco(32'(p) << 20, cosine, sine);
      angle = 2.0 * 3.141592653589793 * (p + 0.5) / 4096.0;
      expect_true(magnitude(real'(cosine) - 32767.0 * $cos(angle)) < 1.0 &&
                  magnitude(real'(sine) - 32767.0 * $sin(angle)) < 1.0,
                  $sformatf("NCO phase %0d gives %0d %0d", p, cosine, sine));
    end
  endtask

  // Examples given in the output stage and actuator sections
  task automatic check_tables();
    dr_txout_model txout;
    dr_side_t side;
    int unsigned up[4] = '{1247, 10114, 22654, 31521};
    txout = new();
    side = '0;
    side.ramp_log2 = 2;
    for (int j = 0; j < 4; j++) begin
      side.ramp = DR_RAMP_UP;
      side.ramp_step = 7'(j / 2);
      expect_equal(dr_txout_model::ramp_weight(side, j % 2), up[j], "ramp up weight");
      side.ramp = DR_RAMP_DOWN;
      expect_equal(dr_txout_model::ramp_weight(side, j % 2), up[3-j], "ramp down weight");
    end
    expect_equal(dr_dpd_model::bin_of(dr_model_math::make_iq(256, 0)), 1, "bin of 1/128");
    expect_equal(dr_dpd_model::bin_of(dr_model_math::make_iq(255, 0)), 0, "bin below 1/128");
    expect_equal(dr_dpd_model::bin_of(dr_model_math::make_iq(16384, 0)), 64, "bin of one half");
    expect_equal(dr_dpd_model::bin_of(dr_model_math::make_iq(-32768, -32768)), 127, "top bin");
  endtask

  // Identity set returns the gated input, 24 cycles later
  task automatic check_identity();
    dr_dpd_model dpd;
    dr_dpd_req_t req;
    dr_pair_t sent[$];
    dpd = new(8);
    req = '0;
    req.op = DR_DPD_OP_LUT;
    req.bank = 1;
    for (int b = 0; b < 128; b++) begin
      req.bin = 7'(b);
      req.value = dr_model_math::make_iq(16384, 0);
      expect_true(!dpd.request(req), "identity LUT write accepted");
    end
    req.op = DR_DPD_OP_STRUCT;
    req.structure = '0;
    req.structure.enable = 8'h01;
    expect_true(!dpd.request(req), "identity structure accepted");
    req.op = DR_DPD_OP_LUT;
    req.bank = 0;
    expect_true(dpd.request(req), "write to the active bank refused");
    req.op = DR_DPD_OP_COMMIT;
    req.bank = 1;
    req.at_strobe = 0;
    expect_true(!dpd.request(req), "commit of bank 1 accepted");
    expect_true(dpd.request(req), "commit of the active bank refused");
    for (int t = 0; t < 200; t++) begin
      dr_pair_t in;
      dr_pair_t out;
      in = $urandom;
      in.lane[0] = $urandom;
      in.lane[1] = $urandom;
      in.side.window = (t % 50) > 5;
      sent.push_back(in);
      out = dpd.step(in, 0);
      if (t >= 24) begin
        dr_pair_t old;
        old = sent[t-24];
        if (!old.side.window) old = '0;
        expect_true(out == old, $sformatf("identity output at %0d", t));
      end
    end
  endtask

  // Clipper bound and the weight with a zero threshold
  task automatic check_clipper();
    repeat (2000) begin
      dr_iq_t x;
      dr_iq_t y;
      longint limit;
      x = $urandom;
      limit = $urandom_range(32767, 1);
      y = dr_clip_model::clip(x, limit);
      expect_true(dr_model_math::power(y) <= limit * limit, "clipper output within the threshold");
      expect_true(dr_cfr_stage_model::weight(x, 0) == x || dr_model_math::power(x) == 0,
                  "weight with zero threshold");
    end
  endtask

  // A lone carrier at zero frequency gives the prototype, normalized
  task automatic check_pulse();
    dr_duc_cfg_t carriers;
    dr_cfr_pulse pulse;
    carriers = '0;
    carriers.carrier[2].enable = 1;
    carriers.carrier[2].rate = DR_RATE_122M88;
    carriers.carrier[2].gain = 16'h4000;
    pulse = dr_cfr_builder::build(carriers);
    expect_true(pulse.valid, "pulse of one carrier is valid");
    for (int k = 0; k < 128; k++) begin
      real expected;
      expected = 16384.0 * dr_cfr_builder::prototype[0][k] / dr_cfr_builder::prototype[0][0];
      expect_true(magnitude(real'(pulse.at(k).i) - expected) <= 2.0 && pulse.at(k).q == 0 &&
                  pulse.at(-k) == pulse.at(k), $sformatf("pulse tap %0d", k));
    end
    carriers.carrier[2].gain = 0;
    pulse = dr_cfr_builder::build(carriers);
    expect_true(!pulse.valid, "pulse with zero gain is invalid");
  endtask

  // Two builds around one epoch change, with the times worked out from the
  // pulse-bank rules of the CFR section. The second build waits for the
  // stage 1 swap at 719 plus the drain, so its first write is at 897.
  task automatic check_build_timeline();
    dr_cfr_model cfr;
    dr_duc_cfg_t carriers;
    dr_cfr_cfg_t settings;
    dr_pair_t pair;
    dr_pair_t out;
    logic [1:0] dropped;
    bit busy;
    logic [1:0] valid;
    cfr = new();
    carriers = '0;
    carriers.carrier[0].enable = 1;
    carriers.carrier[0].gain = 16'h4000;
    settings = '0;
    settings.stages = 2;
    pair = '0;
    for (longint t = 0; t < 1500; t++) begin
      pair.side.epoch = t >= 600;
      cfr.step(pair, settings, carriers, t == 10 || t == 605, out, dropped, busy, valid);
      expect_equal(busy, (t >= 10 && t < 561) || (t >= 605 && t < 1415),
                   $sformatf("build_busy in cycle %0d", t));
      expect_equal(valid[0], t > 600, $sformatf("pulse_valid[0] in cycle %0d", t));
      expect_equal(valid[1], t > 719, $sformatf("pulse_valid[1] in cycle %0d", t));
      expect_equal(dropped, 0, "no drop without a signal");
    end
    expect_equal(cfr.first_write_cycle[0], 43, "first write of the first build");
    expect_equal(cfr.first_write_cycle[1], 897, "first write of the held build");
  endtask

  // The window example of the TDD section
  task automatic check_window(longint stop, bit opens);
    dr_tdd_model tdd;
    dr_tdd_model::timer_table_t table_;
    longint strobe;
    longint first;
    int count;
    tdd = new(1);
    table_ = '{table_: '0, path_enable: 1};
    table_.table_.frame_length = 4096;
    table_.table_.period = 4096;
    table_.table_.ramp_log2 = 3;
    table_.table_.window[0] = '{enable: 1, start: 100, stop: 22'(stop)};
    strobe = 50;
    first = -1;
    count = 0;
    for (longint t = 0; t < 9000; t++) begin
      dr_side_t side;
      tdd.step(t, t == strobe || t == strobe + 4096, t == strobe, table_);
      if (t < 600) continue;
      side = tdd.sideband(0, t - 600);
      if (side.window && (t - 600) - (strobe + 4096) < 4096) begin
        longint position;
        count++;
        position = (t - 600) - (strobe + 4096);
        if (first < 0) first = position;
        if (position < 104) begin
          expect_equal(side.ramp, DR_RAMP_UP, "ramp up");
          expect_equal(side.ramp_step, position - 100, "up step");
        end else if (position >= 106) begin
          expect_equal(side.ramp, DR_RAMP_DOWN, "ramp down");
          expect_equal(side.ramp_step, position - 106, "down step");
        end else begin
          expect_equal(side.ramp, DR_RAMP_NONE, "no ramp");
        end
      end
    end
    if (opens) begin
      expect_equal(first, 100, "window opens at frame position 100");
      expect_equal(count, 10, "window cycles in one frame");
    end else begin
      expect_equal(count, 0, "short run dropped");
    end
  endtask


  // Compensation table entries and the AGC timing worked out from its section
  task automatic check_agc();
    dr_rx_agc_model agc;
    dr_agc_cfg_t cfg;
    dr_rx_side_t side;
    dr_iq_t adc[DR_LANES];
    int unsigned codes[3] = '{0, 12, 63};
    int unsigned mantissas[3] = '{32768, 65381, 38486};
    int unsigned shifts[3] = '{15, 15, 10};
    longint releases[$];
    longint attacks[$];
    dr_rx_pair_t seen[longint];
    int unsigned atten_at[longint];
    longint queue_inputs[7] = '{66, 67, 68, 212, 213, 214, 215};
    int unsigned queue_codes[7] = '{0, 1, 2, 2, 2, 2, 3};
    dr_rx_pair_t queue_out;
    logic [DR_ATTEN_W-1:0] queue_atten;
    dr_rx_event_t queue_events;
    dr_rx_status_t queue_status;

    dr_rx_agc_model::build_tables();
    foreach (codes[k]) begin
      expect_equal(dr_rx_agc_model::mantissa[codes[k]], mantissas[k], $sformatf("mantissa of code %0d", codes[k]));
      expect_equal(dr_rx_agc_model::shift[codes[k]], shifts[k], $sformatf("shift of code %0d", codes[k]));
    end
    for (int c = 0; c <= 63; c++) begin
      real scaled;
      real fraction;
      expect_true(dr_rx_agc_model::mantissa[c] >= 32768 && dr_rx_agc_model::mantissa[c] <= 65381 &&
                  dr_rx_agc_model::shift[c] >= 10 && dr_rx_agc_model::shift[c] <= 15,
                  $sformatf("table range at code %0d", c));
      scaled = (10.0 ** (real'(c) / 40.0)) * (2.0 ** dr_rx_agc_model::shift[c]);
      fraction = scaled - $floor(scaled);
      expect_true(magnitude(fraction - 0.5) >= 0.008, $sformatf("rounding tie at code %0d", c));
      expect_true(magnitude(scaled - real'(dr_rx_agc_model::mantissa[c])) <= 0.5,
                  $sformatf("mantissa of code %0d against 10^(c/40)", c));
    end
    expect_equal(dr_rx_agc_model::compensate(-32768, 63), -1231552, "largest compensated magnitude");

    // Manual code 20 at cycle 10, automatic from cycle 20 with the window
    // held open and a quiet signal: releases every 128 counted cycles. Then
    // overrange hits at input cycles 600, 601, 648 and 649 with a hold-off
    // of 10 + 32 + 7 cycles attack at 600 and 649 only.
    agc = new();
    cfg = '0;
    cfg.manual_code = 20;
    cfg.block_log2 = 6;
    cfg.high_threshold = 32'hffff_ffff;
    cfg.low_threshold = 100;
    cfg.attack_step = 6;
    cfg.release_step = 2;
    cfg.quiet_blocks = 4;
    cfg.analog_latency = 10;
    side = '0;
    side.window = 1;
    for (longint t = 0; t < 700; t++) begin
      dr_rx_pair_t out;
      logic [DR_ATTEN_W-1:0] atten;
      dr_rx_event_t events;
      dr_rx_status_t status;
      bit commit;
      bit overrange;
      commit = (t == 10) || (t == 20);
      cfg.manual = (t >= 10) && (t < 20);
      overrange = (t == 600) || (t == 601) || (t == 648) || (t == 649);
      adc[0] = dr_model_math::make_iq(5, -3);
      adc[1] = dr_model_math::make_iq(-7, 4);
      agc.step(cfg, 1, 1, commit, side, adc, 1, overrange, out, atten, events, status);
      if (events.release_step) releases.push_back(t);
      if (events.attack) attacks.push_back(t);
      seen[t] = out;
      atten_at[t] = atten;
      expect_equal(status.atten, atten, "status code");
    end
    expect_equal(atten_at[11], 20, "manual code one cycle after the decision");
    expect_equal(atten_at[10], 0, "code before the decision");
    expect_equal(releases.size(), 4, "releases before the hits");
    foreach (releases[k]) expect_equal(releases[k], 20 + 127 + 7 + 128 * k, $sformatf("release %0d", k));
    expect_equal(attacks.size(), 2, "attacks outside the hold-off");
    if (attacks.size() == 2) begin
      expect_equal(attacks[0], 607, "attack on rx_atten 7 cycles after its input");
      expect_equal(attacks[1], 656, "attack when the hold-off has run out");
    end
    expect_equal(atten_at[607], 12 + 6, "code after the attack");
    expect_equal(seen[621].lane[0].i, dr_rx_agc_model::compensate(5, 12), "old code before the latency");
    expect_equal(seen[622].lane[0].i, dr_rx_agc_model::compensate(5, 18), "new code after the latency");
    expect_equal(seen[5].lane[1].q, 4, "code 0 is unity, 5 cycles after the input");
    expect_true(seen[4] == '0, "output zero before the first input arrives");

    // A commit of manual mode in the first cycle after reset shows in the second
    agc.reset();
    cfg.manual = 1;
    for (longint t = 0; t < 3; t++) begin
      dr_rx_pair_t out;
      logic [DR_ATTEN_W-1:0] atten;
      dr_rx_event_t events;
      dr_rx_status_t status;
      agc.step(cfg, 1, 1, t == 0, side, adc, 1, 0, out, atten, events, status);
      expect_equal(atten, (t == 0) ? 0 : 20, $sformatf("manual code in cycle %0d after reset", t));
    end

    // Full queue with D = 2 and an analog latency of 200. Commits in every
    // cycle from 10 to 65 set codes 1 to 56 on rx_atten in cycles 11 to 66,
    // and the converter sees changes 55 and 56 in cycles 67 and 68, which
    // push changes 1 and 2 out.
    agc = new(2);
    cfg = '0;
    cfg.manual = 1;
    cfg.analog_latency = 200;
    adc[0] = dr_model_math::make_iq(20000, -20000);
    adc[1] = dr_model_math::make_iq(-20000, 20000);
    seen.delete();
    for (longint t = 0; t < 300; t++) begin
      if (t >= 10 && t <= 65) cfg.manual_code = DR_ATTEN_W'(t - 9);
      agc.step(cfg, 1, 0, t >= 10 && t <= 65, side, adc, 1, 0, queue_out, queue_atten, queue_events,
               queue_status);
      seen[t] = queue_out;
    end
    expect_equal(agc.queue_depth, 54, "queue depth with two port registers");
    foreach (queue_inputs[k])
      expect_equal(seen[queue_inputs[k]+5].lane[0].i, dr_rx_agc_model::compensate(20000, queue_codes[k]),
                   $sformatf("full queue, code of input cycle %0d", queue_inputs[k]));
  endtask

  // One DDC cycle with every carrier's tready alike
  function automatic void ddc_cycle(dr_ddc_model ddc, dr_ddc_cfg_t cfg, bit commit, dr_rx_iq_t x[DR_LANES],
                                    bit ready, output bit valid[DR_MAX_CARRIERS],
                                    output logic [31:0] data[DR_MAX_CARRIERS],
                                    output bit drop[DR_MAX_CARRIERS]);
    dr_rx_pair_t in;
    logic [31:0] sync[DR_MAX_CARRIERS];
    bit tready[DR_MAX_CARRIERS];
    logic [DR_RX_TUSER_W-1:0] user[DR_MAX_CARRIERS];
    bit saturation[DR_MAX_CARRIERS];
    logic [31:0] phase[DR_MAX_CARRIERS];
    in = '0;
    in.side.window = 1;
    in.lane[0] = x[0];
    in.lane[1] = x[1];
    foreach (sync[c]) sync[c] = 0;
    foreach (tready[c]) tready[c] = ready;
    ddc.step(cfg, commit, in, sync, tready, valid, data, user, drop, saturation, phase);
  endfunction

  // Impulse through the decimators against the cascade of the prototypes in
  // direct form, with every beat presented D cycles after its reference cycle
  task automatic check_ddc_impulse(dr_rate_e rate);
    dr_ddc_model ddc;
    dr_ddc_cfg_t cfg;
    real response[$];
    int passes;
    int beats;
    longint origin;
    longint amplitude;
    amplitude = 200000;
    origin = 61;
    ddc = new(4);
    cfg = '0;
    cfg.carrier[2].enable = 1;
    cfg.carrier[2].rate = rate;
    cfg.carrier[2].gain = 16'h4000;

    // Cascade at the composite rate: x3 taps, then half-band taps spread by 3, 6 and 12
    for (int i = 0; i < 21; i++) response.push_back(real'(dr_duc_model::x3[i]) / 131072.0);
    passes = dr_ddc_model::passes(rate);
    for (int pass = 0; pass < passes; pass++) begin
      real next[$];
      int spread;
      spread = 3 << pass;
      next = {};
      for (int m = 0; m < response.size() + 46 * spread; m++) next.push_back(0.0);
      for (int k = 0; k < 47; k++) begin
        real tap;
        tap = (k % 2 == 0) ? real'(dr_duc_model::halfband[k/2]) : (k == 23 ? 32768.0 : 0.0);
        foreach (response[m]) next[m + k * spread] += tap / 65536.0 * response[m];
      end
      response = next;
    end

    beats = 0;
    for (longint t = 0; t < 400; t++) begin
      dr_rx_iq_t x[DR_LANES];
      bit valid[DR_MAX_CARRIERS];
      logic [31:0] data[DR_MAX_CARRIERS];
      bit drop[DR_MAX_CARRIERS];
      x[0] = '0;
      x[1] = '0;
      if (t == origin / 2) x[origin % 2].i = dr_rx_real_t'(amplitude);
      ddc_cycle(ddc, cfg, t == 0, x, 1, valid, data, drop);
      expect_true(!drop[2], "no drop with tready high");
      if (valid[2]) begin
        longint reference;
        longint offset;
        real expected;
        dr_iq_t beat;
        beat = data[2];
        reference = t - dr_ddc_model::latency(rate);
        offset = 2 * reference + 1 - origin;
        expected = (offset >= 0 && offset < response.size()) ?
            response[offset] * real'(amplitude) * 32767.0 / 32768.0 : 0.0;
        expect_true(magnitude(real'(beat.i) - expected) <= 2.0,
                    $sformatf("impulse rate %0d beat of reference cycle %0d: %0d against %f", rate,
                              reference, beat.i, expected));
        beats++;
      end
    end
    expect_true(beats >= (400 - 60) / (3 << rate) - 1, $sformatf("beats at rate %0d", rate));
  endtask

  // Gain 21831 gives a DC gain of one
  task automatic check_ddc_dc();
    dr_ddc_model ddc;
    dr_ddc_cfg_t cfg;
    dr_iq_t last;
    ddc = new(4);
    cfg = '0;
    cfg.carrier[0].enable = 1;
    cfg.carrier[0].rate = DR_RATE_30M72;
    cfg.carrier[0].gain = 21831;
    last = '0;
    for (longint t = 0; t < 1500; t++) begin
      dr_rx_iq_t x[DR_LANES];
      bit valid[DR_MAX_CARRIERS];
      logic [31:0] data[DR_MAX_CARRIERS];
      bit drop[DR_MAX_CARRIERS];
      x[0].i = 20000;
      x[0].q = 0;
      x[1] = x[0];
      ddc_cycle(ddc, cfg, t == 0, x, 1, valid, data, drop);
      if (valid[0]) last = data[0];
    end
    expect_true(magnitude(real'(last.i) - 20000.0) <= 10.0, $sformatf("DC gain of one gives %0d", last.i));
    expect_true(magnitude(real'(last.q) + 15.0) <= 3.0, $sformatf("DC quadrature gives %0d", last.q));
  endtask

  // A full queue drops, and a disable under held tready keeps the presented
  // beat and drains the other eight, one per cycle
  task automatic check_ddc_queue();
    dr_ddc_model ddc;
    dr_ddc_cfg_t cfg;
    logic [31:0] head;
    int drops;
    longint drop_cycles[$];
    ddc = new(4);
    cfg = '0;
    cfg.carrier[1].enable = 1;
    cfg.carrier[1].gain = 16'h4000;
    drops = 0;
    for (longint t = 0; t < 100; t++) begin
      dr_rx_iq_t x[DR_LANES];
      bit valid[DR_MAX_CARRIERS];
      logic [31:0] data[DR_MAX_CARRIERS];
      bit drop[DR_MAX_CARRIERS];
      x[0].i = 21'(1000 + t);
      x[0].q = 0;
      x[1] = x[0];
      if (t == 60) cfg.carrier[1].enable = 0;
      ddc_cycle(ddc, cfg, t == 0 || t == 60, x, t == 80, valid, data, drop);
      if (drop[1]) drop_cycles.push_back(t);
      expect_equal(valid[1], t >= 22 && t <= 80, $sformatf("tvalid in cycle %0d", t));
      if (t == 22) head = data[1];
      if (t > 22 && t <= 80) expect_equal(data[1], head, "presented beat unchanged");
      expect_equal(ddc.queue[1].size(), (t < 20) ? 0 : (t < 44) ? (t - 20) / 3 + 1 :
                   (t < 60) ? 9 : (t < 68) ? 9 - (t - 59) : (t < 80) ? 1 : 0,
                   $sformatf("queue level after cycle %0d", t));
    end
    expect_equal(drop_cycles.size(), 13, "five full-queue drops and eight drained");
    foreach (drop_cycles[k])
      expect_equal(drop_cycles[k], (k < 5) ? 47 + 3 * k : 60 + (k - 5), $sformatf("drop %0d", k));
  endtask

  // Table and receive settings of the receive window example
  function automatic void window_example(bit continuous, output dr_tdd_model::timer_table_t table_,
                                         output dr_rx_cfg_t load_rx[DR_MAX_PATHS]);
    table_ = '{table_: '0, path_enable: 1};
    table_.table_.frame_length = 4000;
    table_.table_.period = 1000;
    table_.table_.window[0] = '{enable: 1, start: 100, stop: 200};
    foreach (load_rx[p]) begin
      load_rx[p] = '0;
      load_rx[p].enable = 1;
      load_rx[p].timing.continuous = continuous;
      load_rx[p].timing.guard_tx_rx = 20;
      load_rx[p].timing.guard_rx_tx = 10;
      load_rx[p].timing.offset = 300;
    end
  endfunction

  // The receive window example of the TDD section: P = 1000, a window from
  // 100 to 200, guards 20 and 10 and an offset of 300, committed at the first
  // strobe in cycle 50 of a 4000-cycle frame
  task automatic check_rx_window();
    dr_tdd_model tdd;
    dr_rx_window_model receive;
    dr_tdd_model::timer_table_t table_;
    dr_rx_cfg_t load_rx[DR_MAX_PATHS];
    longint switch_cycles[$];
    longint first_open;
    tdd = new(1);
    receive = new(1);
    window_example(0, table_, load_rx);
    tdd.arm(0);
    first_open = -1;
    for (longint t = 0; t < 9000; t++) begin
      bit taken;
      bit applied;
      dr_rx_side_t side[DR_MAX_PATHS];
      bit rx_switch[DR_MAX_PATHS];
      longint r;
      receive.step(t, tdd, t == 50 || t == 4050 || t == 8050, table_, load_rx, taken, applied, side,
                   rx_switch);
      if (side[0].frame_start) switch_cycles.push_back(t);
      if (t < 4351) begin
        expect_true(!side[0].window && !rx_switch[0] && !side[0].epoch,
                    $sformatf("closed before the first switch point, cycle %0d", t));
        continue;
      end
      r = (t - 4351) % 1000;
      expect_equal(side[0].window, r < 90 || r >= 220, $sformatf("receive window in cycle %0d", t));
      expect_equal(rx_switch[0], t == 4351, $sformatf("rx_switch in cycle %0d", t));
      expect_equal(side[0].epoch, 1, "receive epoch after the commit");
      if (first_open < 0 && r >= 220 && side[0].window) first_open = t;
    end
    expect_equal(switch_cycles.size(), 2, "switch points");
    if (switch_cycles.size() == 2) begin
      expect_equal(switch_cycles[0], 4050 + 1 + 300, "switch point at the ADC frame boundary");
      expect_equal(switch_cycles[1], 8050 + 1 + 300, "second switch point");
    end
    expect_equal(first_open, 4050 + 300 + 220 + 1, "first pair of the open stretch");
  endtask


  // The continuous-reception example of the TDD section, "Closed window", on
  // the table above: the path is held open from the first commit, a second
  // commit that clears the continuous bit is taken at the decision in cycle
  // 7495, and a mismatching strobe follows in 7496. The window stays open and
  // the commit waits for the first switch point of the new timer in 11797.
  task automatic check_rx_held_open();
    dr_tdd_model tdd;
    dr_rx_window_model receive;
    dr_tdd_model::timer_table_t table_;
    dr_rx_cfg_t load_rx[DR_MAX_PATHS];
    longint switch_cycles[$];
    longint takes[$];
    tdd = new(1);
    receive = new(1);
    window_example(1, table_, load_rx);
    tdd.arm(0);
    for (longint t = 0; t < 14000; t++) begin
      bit taken;
      bit applied;
      dr_rx_side_t side[DR_MAX_PATHS];
      bit rx_switch[DR_MAX_PATHS];
      longint r;
      if (t == 5000) begin
        foreach (load_rx[p]) load_rx[p].timing.continuous = 0;
        tdd.arm(t);
      end
      receive.step(t, tdd, t == 50 || t == 4050 || t == 7496 || t == 11496, table_, load_rx, taken,
                   applied, side, rx_switch);
      if (taken) takes.push_back(t);
      if (side[0].frame_start) switch_cycles.push_back(t);
      if (t < 4351) continue;
      if (t < 11797) begin
        expect_true(side[0].window && side[0].epoch && rx_switch[0] == (t == 4351),
                    $sformatf("held open with the first settings in cycle %0d", t));
        continue;
      end
      r = (t - 11797) % 1000;
      expect_equal(side[0].window, r < 90 || r >= 220, $sformatf("TDD window in cycle %0d", t));
      expect_equal(rx_switch[0], t == 11797, $sformatf("rx_switch in cycle %0d", t));
      expect_equal(side[0].epoch, 0, $sformatf("receive epoch in cycle %0d", t));
    end
    expect_equal(takes.size(), 2, "commits taken");
    if (takes.size() == 2) expect_equal(takes[1], 7495, "second commit taken at the decision");
    expect_equal(switch_cycles.size(), 2, "switch points");
    if (switch_cycles.size() == 2) begin
      expect_equal(switch_cycles[0], 4351, "first switch point");
      expect_equal(switch_cycles[1], 7496 + 4000 + 1 + 300, "first switch point of the new timer");
    end
  endtask


  // The capture examples of the specification. The request is taken in
  // cycle 1,000 and the window opens in 1,300 with a ramp-up of four cycles.
  // Every observation sample carries its stream index, and the reference
  // the power of the example.
  task automatic capture_example(int unsigned delay, int unsigned zeros,
                                 output dr_cap_model::capture_t record,
                                 output dr_cap_model::expect_t answer,
                                 output dr_cap_model model);
    dr_cap_model::port_t in;
    dr_cap_model::expect_t out;
    model = new();
    in = '{default: 0};
    in.rst_n = 1;
    in.obs_valid = 1;
    answer = '{default: 0};
    for (longint t = 0; t < 1900; t++) begin
      in.req_valid = t == 1000;
      in.req = '0;
      in.req.length_log2 = 10;
      in.req.trigger_offset = 10;
      in.req.loop_delay = DR_LOOP_DELAY_W'(delay);
      in.req.power_floor = 300_000;
      in.rsp_ready = 1;
      in.tap[0].side.window = t >= 1300;
      in.tap[0].side.ramp = (t >= 1300 && t < 1304) ? DR_RAMP_UP : DR_RAMP_NONE;
      for (int lane = 0; lane < DR_LANES; lane++) begin
        longint n;
        n = 2 * (t - 1314) + lane;
        in.tap[0].lane[lane] = (n >= 0 && n < zeros) ? dr_iq_t'(0) : dr_model_math::make_iq(600, 200);
        in.obs[lane] = dr_model_math::make_iq(2 * t + lane, 1);
      end
      model.step(in, out);
      if (out.rsp_valid) answer = out;
    end
    expect_true(model.finished.size() == 1, "one capture finished");
    record = model.finished.size() > 0 ? model.finished[0] : model.current;
  endtask

  task automatic check_capture();
    dr_cap_model::capture_t record;
    dr_cap_model::expect_t answer;
    dr_cap_model model;

    capture_example(5, 0, record, answer, model);
    expect_equal(record.ramp_end, 1304, "capture ramp end");
    expect_equal(record.start, 1314, "capture first pair");
    expect_equal(record.last, 1314 + 3 + 511, "capture last cycle with D = 5");
    expect_equal(record.response, record.last + 6, "capture response cycle");
    expect_equal(answer.rsp.status, DR_CAP_OK, "capture status");
    expect_equal(answer.rsp.reference_power, 400_000, "capture mean power");
    expect_equal(model.observation[0].i, 2 * (1314 + 2) + 1, "observation 0 is lane 1 of S + 2");
    expect_equal(model.observation[1].i, 2 * (1314 + 3), "observation 1 is lane 0 of S + 3");

    capture_example(0, 200, record, answer, model);
    expect_equal(answer.rsp.status, DR_CAP_LOW_POWER, "200 empty samples are rejected");
    expect_equal(answer.rsp.reference_power, 321_875, "mean with 200 empty samples");
    capture_example(0, 25, record, answer, model);
    expect_equal(answer.rsp.status, DR_CAP_OK, "25 empty samples are accepted");
    expect_equal(answer.rsp.reference_power, 390_234, "mean with 25 empty samples");
  endtask

  // One cycle of two paired actuators, in the order of the transmit model
  function automatic void pair_cycle(dr_dpd_model dpd[2], dr_pair_t in[2], bit pair, bit strobe,
                                     bit pulse, output dr_pair_t out[2]);
    bit start_pending[2][2];
    bit partner_pending[2];
    for (int p = 0; p < 2; p++) start_pending[p] = dpd[p].bank_pending;
    for (int p = 0; p < 2; p++) out[p] = dpd[p].step(in[p], 0, pair);
    for (int p = 0; p < 2; p++) partner_pending[p] = dpd[1-p].pair_pending;
    for (int p = 0; p < 2; p++)
      dpd[p].end_cycle(dpd[1-p], start_pending[p], partner_pending[p], strobe, pulse);
  endfunction

  // Load branch 0 of a bank, entry of bin b from the function given, and commit it
  function automatic void load_branch(dr_dpd_model dpd, bit bank, dr_index_source_e source,
                                      int unsigned step_per_bin, int unsigned flat, bit commit);
    dr_dpd_req_t req;
    req = '0;
    req.op = DR_DPD_OP_LUT;
    req.bank = bank;
    for (int b = 0; b < 128; b++) begin
      req.bin = 7'(b);
      req.value = dr_model_math::make_iq(flat + step_per_bin * b, 0);
      expect_true(!dpd.request(req), "pair LUT write accepted");
    end
    req.op = DR_DPD_OP_STRUCT;
    req.structure = '0;
    req.structure.enable = 8'h01;
    req.structure.source[0] = source;
    expect_true(!dpd.request(req), "pair structure write accepted");
    if (!commit) return;
    req.op = DR_DPD_OP_COMMIT;
    req.at_strobe = 0;
    expect_true(!dpd.request(req), "pair commit accepted");
  endfunction

  function automatic dr_pair_t flat_pair(int i0, int q0, int i1, int q1);
    dr_pair_t pair;
    pair = '0;
    pair.side.window = 1;
    pair.lane[0] = dr_model_math::make_iq(i0, q0);
    pair.lane[1] = dr_model_math::make_iq(i1, q1);
    return pair;
  endfunction

  // Partner and joint bins of the bin example, paired and unpaired. Entry b
  // is b/64, so output I over 256 is the bin when the input is one half.
  task automatic check_pair_bins(dr_index_source_e source, bit pair, int expected_i[2],
                                 int expected_q[2]);
    dr_dpd_model dpd[2];
    dr_pair_t in[2];
    dr_pair_t out[2];
    string what;
    what = $sformatf("%s bins %s", source.name(), pair ? "paired" : "unpaired");
    foreach (dpd[p]) begin
      dpd[p] = new(8);
      load_branch(dpd[p], 1, source, 256, 0, 1);
    end
    in[0] = flat_pair(16384, 0, 16384, 0);
    in[1] = flat_pair(8192, 1, 8192, 1);
    for (int t = 0; t < 40; t++) begin
      pair_cycle(dpd, in, pair, 0, 0, out);
      if (t < 32) continue;
      for (int p = 0; p < 2; p++)
        for (int lane = 0; lane < DR_LANES; lane++) begin
          expect_equal(out[p].lane[lane].i, expected_i[p], $sformatf("%s, path %0d I", what, p));
          expect_equal(out[p].lane[lane].q, expected_q[p], $sformatf("%s, path %0d Q", what, p));
        end
    end
  endtask

  // Partner power lined up with the own sample of the same cycle, three
  // cycles after in, before and after pair falls
  task automatic check_pair_alignment();
    int levels[5] = '{0, 4096, 8192, 16384, 24576};
    int level_bins[5] = '{0, 16, 32, 64, 96};
    int last_pair_cycle = 100;
    dr_dpd_model dpd[2];
    dr_pair_t in[2];
    dr_pair_t out[2];
    foreach (dpd[p]) dpd[p] = new(8);
    load_branch(dpd[0], 1, DR_SOURCE_PARTNER, 256, 0, 1);
    load_branch(dpd[1], 1, DR_SOURCE_OWN, 0, 16384, 1);
    in[0] = flat_pair(16384, 0, 16384, 0);
    for (int t = 0; t < 160; t++) begin
      in[1] = flat_pair(levels[t % 5], 0, 0, levels[(t + 2) % 5]);
      pair_cycle(dpd, in, t <= last_pair_cycle, 0, 0, out);
      if (t >= 30) begin
        int entered;
        entered = t - 24;
        expect_equal(out[0].lane[0].i, 256 * level_bins[entered % 5],
                     $sformatf("partner bin of lane 0 entered at %0d", entered));
        expect_equal(out[0].lane[1].i, 256 * level_bins[(entered + 2) % 5],
                     $sformatf("partner bin of lane 1 entered at %0d", entered));
      end
    end
  endtask

  // Commits on one path and then the other, swapped by the strobe, then by
  // the pair pulse. Bank 1 halves the signal and bank 0 quarters it.
  task automatic check_pair_swap();
    dr_dpd_model dpd[2];
    dr_pair_t in[2];
    dr_pair_t out[2];
    dr_dpd_req_t commit;
    foreach (dpd[p]) begin
      dpd[p] = new(8);
      load_branch(dpd[p], 1, DR_SOURCE_OWN, 0, 8192, 0);
    end
    in[0] = flat_pair(8000, -4000, 8000, -4000);
    in[1] = flat_pair(-6000, 2000, -6000, 2000);
    commit = '0;
    commit.op = DR_DPD_OP_COMMIT;
    commit.bank = 1;
    for (int t = 0; t <= 700; t++) begin
      bit strobe;
      bit pulse;
      strobe = t == 105 || t == 500;
      pulse = t == 602 || t == 603;
      pair_cycle(dpd, in, 1, strobe, pulse, out);

      // Commits accepted in the cycle just stepped
      if (t == 100) begin
        expect_true(!dpd[0].request(commit), "immediate commit on path 0 accepted in pair mode");
        expect_true(dpd[0].bank_pending[1] && dpd[0].active_bank == 0,
                    "immediate commit on path 0 held pending in pair mode");
      end
      if (t == 110) expect_true(!dpd[1].request(commit), "commit on path 1 accepted");
      if (t == 580) begin
        commit.bank = 0;
        foreach (dpd[p]) load_branch(dpd[p], 0, DR_SOURCE_OWN, 0, 4096, 0);
      end
      if (t == 600) expect_true(!dpd[1].request(commit), "second commit on path 1 accepted");
      if (t == 601) expect_true(!dpd[0].request(commit), "second commit on path 0 accepted");

      // Flags as seen in cycle t + 1
      if (t == 100) expect_true(!dpd[0].pair_pending, "path 0 pair_pending low in 101");
      if (t == 101) expect_true(dpd[0].pair_pending && dpd[0].pair_wait,
                                "path 0 pair_pending and pair_wait high in 102");
      if (t == 105) expect_true(dpd[0].active_bank == 0 && dpd[0].bank_pending[1],
                                "strobe with one path pending changes nothing");
      if (t == 111) expect_true(dpd[0].pair_wait && dpd[1].pair_pending && !dpd[1].pair_wait,
                                "path 1 pending in 112 without waiting");
      if (t == 112) expect_true(!dpd[0].pair_wait, "path 0 pair_wait low in 113");
      if (t == 499) expect_true(dpd[0].active_bank == 0 && dpd[1].active_bank == 0,
                                "no swap before the strobe");
      if (t == 500)
        for (int p = 0; p < 2; p++)
          expect_true(dpd[p].active_bank == 1 && !dpd[p].bank_pending[1] && !dpd[p].pair_pending,
                      $sformatf("path %0d swapped at the strobe", p));
      if (t == 602) expect_true(dpd[0].active_bank == 1 && dpd[1].active_bank == 1,
                                "pulse with one pair_pending flag changes nothing");
      if (t == 603) expect_true(dpd[0].active_bank == 0 && dpd[1].active_bank == 0,
                                "both paths swapped at the second pulse");
      if (t == 603) begin
        commit.bank = 1;
        expect_true(dpd[0].request(commit), "commit in the cycle of the pair swap refused");
      end
      if (t == 604) expect_true(!dpd[0].request(commit), "commit after the pair swap accepted");

      // Output pairs, bypass before the first swap
      if (t >= 30)
        for (int p = 0; p < 2; p++) begin
          int shift;
          dr_iq_t seen;
          dr_iq_t sent;
          shift = (t >= 623) ? 2 : (t >= 520) ? 1 : 0;
          seen = out[p].lane[1];
          sent = in[p].lane[1];
          expect_equal(seen.i, sent.i >>> shift, $sformatf("path %0d output I at %0d", p, t));
          expect_equal(seen.q, sent.q >>> shift, $sformatf("path %0d output Q at %0d", p, t));
        end
    end
  endtask

  // Two output stages in pair mode, the threshold of the even path
  task automatic pair_protect_run(bit pair, int level[2], logic [31:0] threshold[2],
                                  output longint rise[2], output longint backoff[2]);
    dr_txout_model txout[2];
    dr_txout_cfg_t cfg[2];
    foreach (txout[p]) begin
      txout[p] = new();
      cfg[p] = '0;
      cfg[p].gain = 16'h4000;
      cfg[p].backoff_gain = 16'h1000;
      cfg[p].protect_threshold = threshold[p];
      rise[p] = -1;
      backoff[p] = -1;
    end
    for (longint t = 0; t < 300; t++) begin
      longint unsigned partner_sum[2];
      bit protect_before[2];
      foreach (txout[p]) partner_sum[p] = txout[1-p].exchanged_sum();
      foreach (txout[p]) begin
        dr_pair_t in;
        dr_pair_t out;
        in = flat_pair(t >= 92 ? level[p] : 0, 0, t >= 92 ? level[p] : 0, 0);
        protect_before[p] = txout[p].protect;
        out = txout[p].step(in, cfg[p], 0, pair, partner_sum[p], cfg[0].protect_threshold);
        if (txout[p].protect && !protect_before[p]) begin
          rise[p] = t + 1;
          expect_true(txout[p].protect_event, "protect_event with the rise");
        end
        if (backoff[p] < 0 && level[p] != 0 && out.lane[0].i == level[p] / 4) backoff[p] = t;
      end
    end
  endtask

  // The pair example of the output stage, each band alone, and one band
  // above the threshold with the other silent
  task automatic check_pair_protect();
    logic [31:0] threshold[2];
    int level[2];
    longint rise[2];
    longint backoff[2];
    threshold = '{32'h0600_0000, 32'h0000_0100};
    level = '{8192, 8192};
    pair_protect_run(1, level, threshold, rise, backoff);
    for (int p = 0; p < 2; p++) begin
      expect_equal(rise[p], 110, $sformatf("pair example, path %0d protect rises", p));
      expect_equal(backoff[p], 117, $sformatf("pair example, path %0d first backoff pair", p));
    end
    threshold = '{32'h0600_0000, 32'h0600_0000};
    pair_protect_run(0, level, threshold, rise, backoff);
    for (int p = 0; p < 2; p++)
      expect_equal(rise[p], -1, $sformatf("band %0d alone below its threshold", p));
    level = '{12288, 0};
    pair_protect_run(1, level, threshold, rise, backoff);
    expect_equal(rise[0], 109, "one band above the pair threshold, path 0");
    expect_equal(rise[1], 109, "one band above the pair threshold, silent path 1");
    expect_equal(backoff[0], 116, "one band above the pair threshold, first backoff pair");
    pair_protect_run(0, level, threshold, rise, backoff);
    expect_equal(rise[0], 107, "the same band unpaired trips by its own rule");
    expect_equal(rise[1], -1, "the silent band unpaired stays clear");
  endtask

  initial begin
    string proto_file;
    if (!$value$plusargs("CFR_PROTO=%s", proto_file)) proto_file = "doc/interface/cfr_proto.rst";
    expect_true(dr_cfr_builder::load_prototypes(proto_file), "prototype listing loaded");
    check_rsqrt();
    check_nco();
    check_impulse(DR_RATE_122M88);
    check_impulse(DR_RATE_61M44);
    check_impulse(DR_RATE_30M72);
    check_tables();
    check_identity();
    check_clipper();
    if (dr_cfr_builder::prototype_ready) begin
      check_pulse();
      check_build_timeline();
    end
    check_window(110, 1);
    check_window(107, 0);
    check_agc();
    check_ddc_impulse(DR_RATE_122M88);
    check_ddc_impulse(DR_RATE_61M44);
    check_ddc_impulse(DR_RATE_30M72);
    check_ddc_dc();
    check_ddc_queue();
    check_rx_window();
    check_rx_held_open();
    check_capture();
    check_pair_bins(DR_SOURCE_PARTNER, 1, '{8192, 8192}, '{0, 1});
    check_pair_bins(DR_SOURCE_JOINT, 1, '{12800, 6400}, '{0, 1});
    // An unpaired path sees its neighbour's signal just the same
    check_pair_bins(DR_SOURCE_PARTNER, 0, '{8192, 8192}, '{0, 1});
    check_pair_bins(DR_SOURCE_JOINT, 0, '{12800, 6400}, '{0, 1});
    check_pair_alignment();
    check_pair_swap();
    check_pair_protect();
    $display("%0d checks, %0d errors", checks, errors);
    if (errors == 0 && checks > 0) $display("PASS");
    else $display("FAIL");
    $finish;
  end
endmodule
