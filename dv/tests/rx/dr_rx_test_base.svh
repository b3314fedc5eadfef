// Base of the receive tests, with the receive model in the loop
virtual class dr_rx_test_base extends dr_test_base;
  localparam bit [15:0] UNITY_RX_GAIN = 16'd21831;
  localparam bit [15:0] UNITY_TX_GAIN = 16'h4000;

  dr_rx_env            rx;
  dr_rx_chain_model    model;
  dr_rx_scoreboard     scoreboard;
  dr_rx_model_listener listener;

  longint              frame_length        = 4096;
  longint              first_strobe;
  int unsigned         minimum_beats       = 500;
  int unsigned         minimum_nonzero     = 300;

  // Drawn settings of every path, kept for the checks
  dr_rand_rx_path      rx_cfg         [$];

  virtual task startup();
    rx = new(env);
    model = new(env.cfg);
    scoreboard = new();
    void'($value$plusargs("REPORT_LIMIT=%d", scoreboard.report_limit));
    void'($value$plusargs("ERROR_LIMIT=%d", dr_report::max_printed));
    listener = make_listener();
    rx.add_listener(listener);
    fork
      forever begin
        @(posedge env.sys.clk);
        listener.advance(env.sys.cycle);
      end
    join_none
    rx.start();

    // With random initial state rst_n can start low with no falling edge, and
    // then no flop has been reset at the first clock edge. Make the edge.
    env.sys.rst_n = 1;
    #1ps;
    env.sys.rst_n = 0;
    super.startup();
  endtask

  virtual function dr_rx_model_listener make_listener();
    make_listener = new(model, scoreboard, rx.coverage, env.paths, env.carriers);
  endfunction

  virtual function void final_check();
    listener.advance(env.sys.cycle);
    scoreboard.summary(env.paths, env.carriers);
    for (int p = 0; p < env.paths; p++)
    info($sformatf(
         "path %0d: %0d switch points, attacks %0d, releases %0d, overloads %0d, overranges %0d (outside the window %0d), adc_valid drops %0d, FIFO drops %0d %0d %0d %0d",
         p,
         model.switches[p],
         model.attacks[p],
         model.releases[p],
         model.overloads[p],
         model.overranges[p],
         listener.overrange_outside[p],
         model.valid_drops[p],
         model.fifo_drops[p][0],
         model.fifo_drops[p][1],
         model.fifo_drops[p][2],
         model.fifo_drops[p][3]
         ));
    check(scoreboard.beats >= minimum_beats, $sformatf(
          "only %0d receive beats compared", scoreboard.beats));
    check(scoreboard.nonzero_beats >= minimum_nonzero, $sformatf(
          "only %0d nonzero receive beats", scoreboard.nonzero_beats));
    check(scoreboard.mismatches == 0, $sformatf(
          "%0d receive port mismatches against the model", scoreboard.mismatches));
    check(rx.monitor.quiet_edges != 0, "the receive ports were never checked in reset");
  endfunction

  // Registers by address, with the response checked
  task write_address(bit [17:0] address, bit [31:0] value, bit [1:0] expected_resp = OKAY);
    bit [1:0] resp;
    env.axil.write(address, value, resp);
    if (resp != expected_resp)
      dr_report::error($sformatf(
                       "write 0x%05h: response %s, expected %s",
                       address,
                       resp_name(
                           resp
                       ),
                       resp_name(
                           expected_resp
                       )
                       ));
  endtask

  task read_address(input bit [17:0] address, output bit [31:0] value,
                    input bit [1:0] expected_resp = OKAY);
    bit [1:0] resp;
    env.axil.read(address, value, resp);
    if (resp != expected_resp)
      dr_report::error($sformatf(
                       "read 0x%05h: response %s, expected %s",
                       address,
                       resp_name(
                           resp
                       ),
                       resp_name(
                           expected_resp
                       )
                       ));
  endtask

  // Every register of a receive page
  task apply_rx(int p, dr_rx_cfg_t cfg);
    bit [11:0] offsets[$];
    bit [31:0] values [$];
    dr_rx_regs::words(cfg, offsets, values);
    foreach (offsets[i]) write_address(dr_rx_regs::address(p, offsets[i]), values[i]);
  endtask

  task set_rx_carrier(int p, int c, bit enable, dr_rate_e rate, bit [15:0] gain, bit [31:0] step);
    write_address(dr_rx_regs::address(p, dr_rx_regs::RX_CAR_CFG + dr_rx_regs::CAR_STRIDE * c), {
                  gain, 13'd0, 2'(rate), enable});
    write_address(dr_rx_regs::address(p, dr_rx_regs::RX_CAR_NCO + dr_rx_regs::CAR_STRIDE * c),
                  step);
  endtask

  // A receive path drawn from the classes, narrowed by the caller
  function dr_rand_rx_path draw_rx(int p, bit continuous_on = 0, bit manual_on = 0,
                                   bit [5:0] code = 0);
    dr_rand_rx_path cfg;
    cfg = new($sformatf("rx path %0d", p));
    cfg.index = p;
    cfg.paths = env.paths;
    cfg.require(cfg.randomize() with {enable == 1;});
    cfg.timing.require(cfg.timing.randomize() with {continuous == continuous_on;});
    cfg.agc.require(
    cfg.agc.randomize() with {
    manual == manual_on;
    manual -> manual_code == code;
    });
    return cfg;
  endfunction

  // Transmit frame, period and one window per period, every path enabled
  task set_table(longint period, longint start, longint stop, int unsigned ramp_log2 = 3);
    reg_write("TDD_FRAME_LENGTH", 32'(frame_length));
    reg_write("TDD_PERIOD", 32'(period));
    reg_write("TDD_RAMP", 32'(ramp_log2));
    reg_write("WIN_START", {1'b1, 9'd0, 22'(start)}, 0, 0);
    reg_write("WIN_STOP", 32'(stop), 0, 0);
    for (int w = 1; w < DR_WINDOWS; w++) reg_write("WIN_START", 32'd0, 0, w);
    reg_write("PATH_ENABLE", 32'((1 << env.paths) - 1));
  endtask

  // The transmit table of a drawn TDD pattern
  task apply_tdd(dr_rand_tdd tdd);
    tdd.print();
    reg_write("TDD_FRAME_LENGTH", 32'(tdd.frame_length));
    reg_write("TDD_PERIOD", 32'(tdd.period));
    reg_write("TDD_RAMP", 32'(tdd.ramp_log2));
    for (int w = 0; w < DR_WINDOWS; w++) begin
      reg_write("WIN_START", tdd.start_word(w), 0, w);
      reg_write("WIN_STOP", 32'(tdd.window_stop[w]), 0, w);
    end
    reg_write("PATH_ENABLE", 32'((1 << env.paths) - 1));
  endtask

  // A pattern with windows from the class, on the test's frame length
  function dr_rand_tdd draw_tdd(int unsigned windows_max = 2);
    dr_rand_tdd tdd;
    longint frame;
    frame = frame_length;
    tdd   = new("tdd");
    tdd.require(tdd.randomize() with {
                frame_length == frame;
                repeats inside {[1 : 2]};
                ramp_log2 inside {[0 : 4]};
                foreach (window_enable[w]) w >= windows_max -> window_enable[w] == 0;
                foreach (window_start[w])
                window_enable[w] && window_start[w] < window_stop[w] ->
                window_stop[w] - window_start[w] <= period / 4;
                foreach (window_start[w]) window_enable[w] -> window_start[w] < window_stop[w];
                });
    return tdd;
  endfunction

  // Transmit carrier on a path, as leakage for the ADC to see
  task transmit_carrier(int p, int c, dr_rate_e rate, bit [31:0] step, int unsigned amplitude,
                        int unsigned count = 1024);
    bit [31:0] values[$];
    reg_write("CAR_CFG", {16'h4000, 13'd0, 2'(rate), 1'b1}, p, c);
    reg_write("CAR_NCO", step, p, c);
    reg_write("TX_GAIN", {16'h1000, UNITY_TX_GAIN}, p);
    for (int k = 0; k < count; k++) begin
      bit [15:0] i;
      bit [15:0] q;
      i = 16'($signed($urandom_range(2 * amplitude, 0)) - $signed(amplitude));
      q = 16'($signed($urandom_range(2 * amplitude, 0)) - $signed(amplitude));
      values.push_back({q, i});
    end
    env.sources[p][c].period = dr_carrier_source::rate_period(rate);
    env.sources[p][c].set_samples(values);
  endtask

  // ADC tones a little off each enabled carrier's centre, and the rest of
  // the stimulus from the class
  function void stimulate(int p, dr_rand_rx_path cfg, dr_rand_adc stimulus, bit retuned = 0);
    dr_adc_model adc;
    adc = rx.adcs[p];
    adc.tones.delete();
    adc.apply(stimulus);
    foreach (cfg.carriers[c]) begin
      int khz;
      if (!cfg.carriers[c].enable) continue;
      khz = retuned ? cfg.carriers[c].retune_khz : cfg.carriers[c].freq_khz;
      adc.add_tone(khz + int'($urandom_range(4000, 0)) - 2000, real'(stimulus.wanted_amplitude));
    end
    adc.latency = cfg.agc.analog_latency;
    adc.silent  = 0;
    stimulus.print();
  endfunction

  function dr_rand_adc draw_stimulus(string name = "adc");
    dr_rand_adc stimulus;
    stimulus = new(name);
    stimulus.require(stimulus.randomize());
    return stimulus;
  endfunction

  // Frame strobes at the port from first_delay edges on. first_strobe and
  // strobe_cycle() give the cycles in which the block sees them.
  function void start_strobes(longint first_delay);
    env.strobe.start(frame_length, first_delay);
    first_strobe = dr_strobe_gen::block_cycle(env.strobe.next_strobe());
  endfunction

  function longint strobe_cycle(int k);
    return first_strobe + k * frame_length;
  endfunction

  task wait_until(longint cycle);
    while (longint'(env.sys.cycle) < cycle) @(posedge env.sys.clk);
  endtask

  // Decision cycle of the boundary before strobe k
  function longint decision_before(int k);
    return strobe_cycle(k) - 555;
  endfunction

  // Arms a commit well clear of the next decision
  task commit_between(int k);
    wait_until(strobe_cycle(k) + 200);
    arm_commit();
  endtask

  // The counters of a path against the model. Call only when no event can
  // happen, because each read clears its counter.
  task compare_counters(int p);
    compare_counter(dr_rx_regs::CNT_RX_OVERRANGE, p, model.overranges[p], "CNT_RX_OVERRANGE");
    compare_counter(dr_rx_regs::CNT_RX_VALID_DROP, p, model.valid_drops[p], "CNT_RX_VALID_DROP");
    compare_counter(dr_rx_regs::CNT_RX_ATTACK, p, model.attacks[p], "CNT_RX_ATTACK");
    compare_counter(dr_rx_regs::CNT_RX_RELEASE, p, model.releases[p], "CNT_RX_RELEASE");
    compare_counter(dr_rx_regs::CNT_RX_OVERLOAD, p, model.overloads[p], "CNT_RX_OVERLOAD");
    for (int c = 0; c < env.carriers; c++) begin
      compare_counter(dr_rx_regs::CNT_RX_FIFO_DROP + 12'(4 * c), p, model.fifo_drops[p][c],
                      $sformatf("CNT_RX_FIFO_DROP[%0d]", c));
      compare_counter(dr_rx_regs::CNT_RX_SAT + 12'(4 * c), p, model.saturations[p][c], $sformatf(
                      "CNT_RX_SAT[%0d]", c));
    end
  endtask

  task compare_counter(bit [11:0] offset, int p, longint expected, string name);
    bit [31:0] value;
    read_address(dr_rx_regs::address(p, offset), value);
    if (expected != 0) info($sformatf("%s of path %0d: %0d", name, p, value));
    if (longint'(value) != expected)
      dr_report::error($sformatf(
                       "%s of path %0d reads %0d, model counts %0d", name, p, value, expected));
  endtask

  // RX_STATUS code and overload bit against the model
  task check_status(int p);
    bit [31:0] value;
    read_address(dr_rx_regs::address(p, dr_rx_regs::RX_STATUS), value);
    check(value[5:0] == model.status[p].atten, $sformatf(
          "RX_STATUS of path %0d: code %0d, model %0d", p, value[5:0], model.status[p].atten));
    check(value[dr_rx_regs::STATUS_OVERLOAD] == model.status[p].overload, $sformatf(
          "RX_STATUS of path %0d: overload %0b, model %0b",
          p,
          value[dr_rx_regs::STATUS_OVERLOAD],
          model.status[p].overload
          ));
  endtask

  // Every carrier of every path off at the next switch point, then the ADCs
  // quiet, so that no counter moves while the test reads them
  task quiesce(int k);
    for (int p = 0; p < env.paths; p++)
      write_address(dr_rx_regs::address(p, dr_rx_regs::RX_CTRL), 0);
    commit_between(k);
    wait_until(strobe_cycle(k + 1) + 1200);
    foreach (rx.adcs[p]) rx.adcs[p].silent = 1;
    env.wait_cycles(100);
  endtask
endclass
