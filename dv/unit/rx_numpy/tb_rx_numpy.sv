// dr_rx_path on a NumPy stimulus, writing every carrier beat for the measurement
module tb_rx_numpy;
  import dr_pkg::*;
  import dr_model_pkg::*;

  localparam dr_cfg_t CFG = DR_CFG_DEFAULT;
  localparam int unsigned CARRIERS = CFG.carriers;
  localparam int unsigned DRAIN_CYCLES = 400;
  localparam int unsigned START_CYCLE = 16;

  // AGC settings around the manual codes of the stimulus
  class rx_numpy_settings;
    rand dr_agc_cfg_t agc;
    rand bit          continuous;

    constraint c_agc {
      agc.block_log2 inside {[4 : 12]};
      agc.analog_latency inside {[1 : 60]};
      agc.attack_step inside {[1 : 12]};
      agc.release_step inside {[1 : 6]};
      agc.quiet_blocks inside {[1 : 16]};
      agc.low_threshold < agc.high_threshold;
    }

    constraint c_quiet {
      agc.manual_code == 0;
      continuous == 1;
    }
  endclass

  typedef struct {
    longint                cycle;
    logic [DR_ATTEN_W-1:0] code;
  } switch_t;

  `include "tb_rx_numpy.svh"

  // Manual code switches of the stimulus
  switch_t switches[$];

  function automatic bit read_setting(int fd, string word);
    switch_t entry;
    int code;
    if (word != "switch") return 0;
    void'($fscanf(fd, "%d %d", entry.cycle, code));
    entry.code = DR_ATTEN_W'(code);
    switches.push_back(entry);
    return 1;
  endfunction

  function automatic bit read_row(int fd);
    int row[4];
    if ($fscanf(fd, "%d %d %d %d", row[0], row[1], row[2], row[3]) != 4) return 0;
    samples.push_back(row);
    return 1;
  endfunction

  function automatic bit stimulus_complete();
    return switches.size() > 0 && switches[0].cycle == 0;
  endfunction

  // Every output against the receive path model, when asked for
  dr_rx_path_model model;
  bit              check_model;
  longint          mismatches;

  function automatic void compare(longint k);
    dr_iq_t adc[DR_LANES];
    logic [31:0] sync[DR_MAX_CARRIERS];
    bit ready[DR_MAX_CARRIERS];
    logic [DR_ATTEN_W-1:0] atten;
    bit valid[DR_MAX_CARRIERS];
    logic [31:0] data[DR_MAX_CARRIERS];
    logic [DR_RX_TUSER_W-1:0] user[DR_MAX_CARRIERS];
    dr_rx_event_t expected_events;
    dr_rx_status_t expected_status;
    logic [31:0] phase[DR_MAX_CARRIERS];
    string seen;
    for (int lane = 0; lane < DR_LANES; lane++) adc[lane] = adc_data[lane];
    for (int c = 0; c < DR_MAX_CARRIERS; c++) begin
      sync[c] = nco_sync_phase[c];
      ready[c] = (c < CARRIERS) ? m_axis_tready[c] : 1'b0;
    end
    model.step(cfg, rx_switch, side, adc, adc_valid, adc_overrange, sync, ready, atten, valid, data,
               user, expected_events, expected_status, phase);
    seen = "";
    if (atten != rx_atten) seen = {seen, $sformatf(" rx_atten %0d, model %0d", rx_atten, atten)};
    if (expected_events != events)
      seen = {seen, $sformatf(" events %h, model %h", events, expected_events)};
    if (expected_status != status)
      seen = {seen, $sformatf(" status %h, model %h", status, expected_status)};
    for (int c = 0; c < CARRIERS; c++) begin
      if (valid[c] != m_axis_tvalid[c] ||
          (valid[c] && (data[c] != m_axis_tdata[c] || user[c] != m_axis_tuser[c])))
        seen = {seen, $sformatf(" carrier %0d valid %0d %h user %0d, model %0d %h %0d", c,
                                m_axis_tvalid[c], m_axis_tdata[c], m_axis_tuser[c], valid[c],
                                data[c], user[c])};
      if (phase[c] != nco_phase[c])
        seen = {seen, $sformatf(" nco %0d %h, model %h", c, nco_phase[c], phase[c])};
    end
    if (seen != "") begin
      mismatches++;
      if (mismatches <= 10) $display("cycle %0d:%s", k, seen);
    end
  endfunction

  initial begin
    rx_numpy_settings settings;
    string output_path;
    int out;
    int unsigned seed;
    int unsigned applied;
    int unsigned latency;
    bit failed;

    failed = 0;
    read_plusargs("file", output_path);
    out = $fopen(output_path, "w");
    if (out == 0) begin
      $display("cannot write %s", output_path);
      $display("FAIL");
      $finish;
    end

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    check_model = $test$plusargs("model");
    mismatches = 0;
    model = new(CARRIERS);
    settings = new();
    void'(settings.srandom(seed));
    if (!settings.randomize() with {agc.manual == 1;}) begin
      $display("AGC settings did not randomize");
      $display("FAIL");
      $finish;
    end
    loaded.agc = settings.agc;
    loaded.timing = '0;
    loaded.timing.continuous = settings.continuous;
    latency = settings.agc.analog_latency;
    $display("analog latency %0d, block_log2 %0d, %0d cycles, %0d switches", latency,
             settings.agc.block_log2, cycles, switches.size());
    set_atten_gain(1);

    applied = 0;
    // Inputs change and outputs are sampled at the falling edge, so every
    // value read belongs to the cycle being driven
    reset_path('1);

    // Cycle -START_CYCLE is the first with rst_n high
    for (longint k = -longint'(START_CYCLE); k < cycles + longint'(DRAIN_CYCLES); k++) begin
      int unsigned code;
      bit switching;
      if (k > -longint'(START_CYCLE)) @(negedge clk);

      // Switch point with the next manual code
      switching = switches.size() > 0 && switches[0].cycle == k;
      if (switching) begin
        loaded.agc.manual_code = switches[0].code;
        void'(switches.pop_front());
      end
      code = atten_code(latency);
      if (code != applied) $fdisplay(out, "atten %0d %0d", k, code);
      applied = code;

      cfg = loaded;
      rx_switch = switching;
      side.window = k >= 0;
      side.frame_start = switching;
      if (switching) side.epoch = !side.epoch;
      drive_adc(k, code);

      // Outputs of this cycle
      record_atten();
      take_outputs(k, out, "beat ");
      if (check_model) compare(k);
    end
    $fclose(out);

    $display("beats %0d %0d %0d %0d, drops %0d, saturations %0d", beats[0], beats[1], beats[2],
             beats[3], drops, saturations);
    if (drops != 0 || saturations != 0) failed = 1;
    if (check_model) begin
      $display("%0d cycles differ from the receive path model", mismatches);
      if (mismatches != 0) failed = 1;
    end
    foreach (beats[c]) if (loaded.ddc.carrier[c].enable && beats[c] == 0) failed = 1;
    if (failed) $display("FAIL");
    else $display("PASS");
    $finish;
  end

endmodule
