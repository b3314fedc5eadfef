// Actuator input held exactly on the magnitude bin edges

class dr_tx_bin_edges_test extends dr_tx_test_base;

  localparam int unsigned HOLD = 48;
  localparam int SEARCH = 48;
  localparam int unsigned POSITIONS = 6;
  localparam int unsigned TOP_BIN = 127;

  longint edge_hits[DR_MAX_PATHS][TOP_BIN+1];
  longint below_hits[DR_MAX_PATHS][TOP_BIN+1];
  longint probed_cycle = -1;
  longint skipped_cycles;

  // One long window per frame keeps the whole sequence inside it
  function new();
    cycle_limit = 150_000;
    frame_length = 65536;
  endfunction

  static function longint edge_power(int k);
    return longint'(k) * k * 65536;
  endfunction

  // One component of a constant carrier after the half-band and x3 filters.
  // The half-band alternates between its filtered phase and the centre tap,
  // so the x3 output has six settled values.
  static function void settle_component(longint value, output longint settled[POSITIONS]);
    longint filtered;
    longint sum;
    sum = 0;
    for (int j = 0; j < dr_duc_model::HB_TAPS; j++) sum += dr_duc_model::halfband[j] * value;
    filtered = dr_model_math::sat16(dr_model_math::round_shift(sum, 15));
    for (int parity = 0; parity < 2; parity++)
      for (int r = 0; r < 3; r++) begin
        sum = 0;
        for (int j = 0; j < dr_duc_model::X3_TAPS; j++)
          sum += dr_duc_model::x3[3*j+r] * (((j + parity) % 2 == 0) ? filtered : value);
        settled[3*parity+r] = dr_model_math::sat16(dr_model_math::round_shift(sum, 15));
      end
  endfunction

  // Mixer at NCO phase zero and a single-carrier combiner
  static function dr_iq_t mix(longint settled_i, longint settled_q);
    longint cosine;
    longint sine;
    longint mixed_i;
    longint mixed_q;
    dr_duc_model::nco(32'd0, cosine, sine);
    mixed_i = dr_model_math::round_shift(settled_i * cosine - settled_q * sine, 15);
    mixed_q = dr_model_math::round_shift(settled_i * sine + settled_q * cosine, 15);
    return dr_model_math::make_iq(dr_model_math::sat16(mixed_i), dr_model_math::sat16(mixed_q));
  endfunction

  // Carrier values near 256 k on one axis. on_edge settles on the lower edge
  // of bin k in as many positions as possible, and below settles as close
  // under that edge as the search reaches, never on it.
  function bit find_values(int k, bit quadrature, output dr_iq_t on_edge, output dr_iq_t below);
    longint settled_major[2*SEARCH+1][POSITIONS];
    longint settled_minor[2*SEARCH+1][POSITIONS];
    int best_hits;
    longint best_below;
    longint lower_edge;
    lower_edge = edge_power(k);
    best_hits = 0;
    best_below = -1;
    on_edge = '0;
    below = '0;
    for (int n = 0; n <= 2 * SEARCH; n++) begin
      settle_component(256 * k - SEARCH + n, settled_major[n]);
      settle_component(n - SEARCH, settled_minor[n]);
    end

    for (int major = 0; major <= 2 * SEARCH; major++)
      for (int minor = 0; minor <= 2 * SEARCH; minor++) begin
        dr_iq_t x;
        int hits;
        longint closest;
        x = quadrature ? dr_model_math::make_iq(minor - SEARCH, 256 * k - SEARCH + major) :
                         dr_model_math::make_iq(256 * k - SEARCH + major, minor - SEARCH);
        hits = 0;
        closest = -1;
        for (int n = 0; n < POSITIONS; n++) begin
          longint p;
          p = quadrature ?
              dr_model_math::power(mix(settled_minor[minor][n], settled_major[major][n])) :
              dr_model_math::power(mix(settled_major[major][n], settled_minor[minor][n]));
          if (p == lower_edge) hits++;
          else if (p < lower_edge && p > closest) closest = p;
        end
        if (hits > best_hits) begin
          best_hits = hits;
          on_edge = x;
        end
        if (hits == 0 && closest > best_below) begin
          best_below = closest;
          below = x;
        end
      end
    return best_hits > 0 && best_below >= 0;
  endfunction

  // LUT with a strong step from every bin to the next and a gain below unity
  function void stepped_lut(output bit [31:0] entries[128]);
    int real_part[4] = '{9000, 15000, 11000, 13000};
    foreach (entries[b]) begin
      int imaginary;
      imaginary = ((b % 3) - 1) * 2000 * ((b % 2) ? -1 : 1);
      entries[b] = {16'(imaginary), 16'(real_part[b%4])};
    end
  endfunction

  // Path 0 walks the bins upwards on the I axis, path 1 downwards on the Q axis
  task build_stimulus(int p);
    bit [31:0] values[$];
    for (int n = 1; n <= TOP_BIN; n++) begin
      dr_iq_t on_edge;
      dr_iq_t below;
      int k;
      k = (p % 2 == 0) ? n : TOP_BIN + 1 - n;
      if (!find_values(k, p % 2, on_edge, below)) begin
        dr_report::error($sformatf("path %0d: no carrier value settles on the edge of bin %0d", p,
                                   k));
        continue;
      end
      repeat (HOLD) values.push_back(32'(on_edge));
      repeat (HOLD) values.push_back(32'(below));
    end
    env.sources[p][0].period = dr_carrier_source::rate_period(DR_RATE_122M88);
    env.sources[p][0].loop = 0;
    env.sources[p][0].set_samples(values);
  endtask

  // Gated actuator input of the newest model cycle
  function void probe_actuator();
    longint newest;
    newest = listener.next_cycle - 1;
    if (newest <= probed_cycle) return;
    if (probed_cycle >= 0) skipped_cycles += newest - probed_cycle - 1;
    probed_cycle = newest;
    for (int p = 0; p < env.paths; p++) begin
      int size;
      size = model.path[p].dpd.history.size();
      for (int lane = 0; lane < DR_LANES; lane++) begin
        longint power;
        int k;
        power = dr_model_math::power(model.path[p].dpd.history[size-DR_LANES+lane].x);
        k = model.path[p].dpd.history[size-DR_LANES+lane].bin;
        if (k > 0 && power == edge_power(k)) edge_hits[p][k]++;
        if (k < TOP_BIN && power < edge_power(k + 1) &&
            power >= (256 * longint'(k + 1) - 1) * (256 * longint'(k + 1) - 1))
          below_hits[p][k+1]++;
      end
    end
  endfunction

  virtual task run();
    bit [31:0] entries[128];

    // One window per frame, unity gains, CFR stages off and the clipper open
    basic_table(frame_length, 32, frame_length - 32, 3);
    stepped_lut(entries);
    for (int p = 0; p < env.paths; p++) begin
      set_path_ctrl(p, 1, 0);
      reg_write("CLIP_CFG", 32'h0000_FFFF, p);
      set_carrier(p, 0, 1, DR_RATE_122M88, 16'(UNITY_GAIN), 32'd0);
      build_stimulus(p);
      load_lut(p, 1, 0, entries);
      write_structure(p, 1, 8'h01, 32'd0, 32'd0);
      dpd_commit(p, 1, 0);
    end

    // The probe steps the model itself, so it sees every cycle once
    fork
      forever begin
        @(posedge env.sys.clk);
        if (listener.next_cycle < 0) listener.advance(env.sys.cycle);
        probe_actuator();
        while (listener.next_cycle < longint'(env.sys.cycle)) begin
          listener.advance(listener.next_cycle + 1);
          probe_actuator();
        end
      end
    join_none

    arm_commit();
    start_strobes(3000);
    // Windows stay closed for the first frame after the timer locks
    wait_until(strobe_cycle(1));
    for (int p = 0; p < env.paths; p++) env.sources[p][0].start();
    for (int p = 0; p < env.paths; p++)
      while (!env.sources[p][0].finished()) run_cycles(100);
    run_cycles(2000);
  endtask

  virtual function void final_check();
    super.final_check();
    for (int p = 0; p < env.paths; p++) begin
      int edge_bins;
      int below_bins;
      longint edge_samples;
      edge_bins = 0;
      below_bins = 0;
      edge_samples = 0;
      for (int k = 1; k <= TOP_BIN; k++) begin
        if (edge_hits[p][k] > 0) edge_bins++;
        if (below_hits[p][k] > 0) below_bins++;
        edge_samples += edge_hits[p][k];
      end
      info($sformatf("path %0d: %0d edge samples in %0d bins, %0d bins approached from below",
                     p, edge_samples, edge_bins, below_bins));
      check(edge_bins == TOP_BIN,
            $sformatf("path %0d: only %0d bins hit exactly on their edge", p, edge_bins));
      check(below_bins == TOP_BIN,
            $sformatf("path %0d: only %0d bins reached just below their edge", p, below_bins));
    end
    check(skipped_cycles == 0,
          $sformatf("the actuator probe missed %0d model cycles", skipped_cycles));
  endfunction

endclass
