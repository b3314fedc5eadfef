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

  logic clk = 0;
  logic rst_n = 0;
  always #1 clk = !clk;

  dr_rx_cfg_t                                     cfg;
  logic                                           rx_switch;
  dr_rx_side_t                                    side;
  dr_iq_t        [DR_LANES-1:0]                   adc_data;
  logic                                           adc_valid;
  logic                                           adc_overrange;
  logic          [DR_ATTEN_W-1:0]                 rx_atten;
  logic          [DR_MAX_CARRIERS-1:0][31:0]      nco_sync_phase;
  logic          [DR_MAX_CARRIERS-1:0][31:0]      nco_phase;
  logic          [CARRIERS-1:0]                   m_axis_tvalid;
  logic          [CARRIERS-1:0]                   m_axis_tready;
  logic          [CARRIERS-1:0][31:0]             m_axis_tdata;
  logic          [CARRIERS-1:0][DR_RX_TUSER_W-1:0] m_axis_tuser;
  dr_rx_event_t                                   events;
  dr_rx_status_t                                  status;

  dr_rx_path #(
      .CFG(CFG)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg           (cfg),
      .rx_switch     (rx_switch),
      .side          (side),
      .adc_data      (adc_data),
      .adc_valid     (adc_valid),
      .adc_overrange (adc_overrange),
      .rx_atten      (rx_atten),
      .nco_sync_phase(nco_sync_phase),
      .nco_phase     (nco_phase),
      .m_axis_tvalid (m_axis_tvalid),
      .m_axis_tready (m_axis_tready),
      .m_axis_tdata  (m_axis_tdata),
      .m_axis_tuser  (m_axis_tuser),
      .events        (events),
      .status        (status)
  );

  // Stimulus: settings, manual code switches and the ADC codes at 0 dB
  dr_rx_cfg_t   loaded;
  switch_t      switches[$];
  int           samples[$][4];
  longint       cycles;

  function automatic bit read_stimulus(string path);
    int fd;
    string word;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $display("cannot open stimulus %s", path);
      return 0;
    end
    loaded = '0;
    loaded.enable = 1;
    cycles = 0;
    while ($fscanf(fd, "%s", word) == 1) begin
      if (word == "cycles") begin
        void'($fscanf(fd, "%d", cycles));
      end else if (word == "carrier") begin
        int c;
        int enable;
        int rate;
        int gain;
        longint step;
        if ($fscanf(fd, "%d %d %d %d %d", c, enable, rate, gain, step) != 5 || c >= CARRIERS) begin
          $display("bad carrier line in %s", path);
          return 0;
        end
        loaded.ddc.carrier[c].enable = 1'(enable);
        loaded.ddc.carrier[c].rate = dr_rate_e'(rate);
        loaded.ddc.carrier[c].gain = DR_GAIN_W'(gain);
        loaded.ddc.carrier[c].nco_step = 32'(step);
      end else if (word == "switch") begin
        switch_t entry;
        int code;
        void'($fscanf(fd, "%d %d", entry.cycle, code));
        entry.code = DR_ATTEN_W'(code);
        switches.push_back(entry);
      end else if (word == "data") begin
        break;
      end else begin
        $display("unknown setting %s in %s", word, path);
        return 0;
      end
    end
    for (longint k = 0; k < cycles; k++) begin
      int row[4];
      if ($fscanf(fd, "%d %d %d %d", row[0], row[1], row[2], row[3]) != 4) begin
        $display("stimulus %s ends at cycle %0d of %0d", path, k, cycles);
        return 0;
      end
      samples.push_back(row);
    end
    $fclose(fd);
    return cycles > 0 && switches.size() > 0 && switches[0].cycle == 0;
  endfunction

  // ADC with its attenuator. The path sees the ADC through one register at
  // the top level, so the pair it gets in cycle k was taken with the code on
  // rx_atten in cycle k - 1 - L.
  logic [DR_ATTEN_W-1:0] atten_history[$];

  function automatic dr_real_t attenuate(int code_value, int unsigned code, output bit clipped);
    real scaled;
    longint rounded;
    scaled = real'(code_value) * (10.0 ** (-real'(code) / 40.0));
    rounded = longint'($floor(scaled + 0.5));
    clipped = rounded > 32767 || rounded < -32768;
    return dr_saturate(64'(rounded));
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
    string stimulus;
    string output_path;
    int out;
    int unsigned seed;
    longint beats[CARRIERS];
    longint drops;
    longint saturations;
    int unsigned applied;
    int unsigned latency;
    bit failed;

    failed = 0;
    if (!$value$plusargs("stimulus=%s", stimulus) || !$value$plusargs("output=%s", output_path)) begin
      $display("usage: +stimulus=<file> +output=<file>");
      $display("FAIL");
      $finish;
    end
    if (!read_stimulus(stimulus)) begin
      $display("FAIL");
      $finish;
    end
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

    cfg = '0;
    rx_switch = 0;
    side = '0;
    adc_data = '0;
    adc_valid = 0;
    adc_overrange = 0;
    nco_sync_phase = '0;
    m_axis_tready = '1;
    foreach (beats[c]) beats[c] = 0;
    drops = 0;
    saturations = 0;
    applied = 0;
    // Inputs change and outputs are sampled at the falling edge, so every
    // value read belongs to the cycle being driven
    repeat (4) @(negedge clk);
    rst_n = 1;

    // Cycle -START_CYCLE is the first with rst_n high
    for (longint k = -longint'(START_CYCLE); k < cycles + longint'(DRAIN_CYCLES); k++) begin
      int unsigned code;
      bit clipped;
      bit switching;
      if (k > -longint'(START_CYCLE)) @(negedge clk);

      // Switch point with the next manual code
      switching = switches.size() > 0 && switches[0].cycle == k;
      if (switching) begin
        loaded.agc.manual_code = switches[0].code;
        void'(switches.pop_front());
      end
      code = (atten_history.size() > latency) ? atten_history[latency] : 0;
      if (code != applied) $fdisplay(out, "atten %0d %0d", k, code);
      applied = code;

      cfg = loaded;
      rx_switch = switching;
      side.window = k >= 0;
      side.frame_start = switching;
      if (switching) side.epoch = !side.epoch;
      adc_valid = 1;
      clipped = 0;
      for (int lane = 0; lane < DR_LANES; lane++) begin
        bit clipped_i;
        bit clipped_q;
        int i_value;
        int q_value;
        i_value = (k >= 0 && k < cycles) ? samples[k][2*lane] : 0;
        q_value = (k >= 0 && k < cycles) ? samples[k][2*lane+1] : 0;
        adc_data[lane].i = attenuate(i_value, code, clipped_i);
        adc_data[lane].q = attenuate(q_value, code, clipped_q);
        clipped |= clipped_i || clipped_q;
      end
      adc_overrange = clipped;

      // Outputs of this cycle
      atten_history.push_front(rx_atten);
      if (atten_history.size() > 300) void'(atten_history.pop_back());
      for (int c = 0; c < CARRIERS; c++) begin
        if (m_axis_tvalid[c] && m_axis_tready[c]) begin
          int beat_i;
          int beat_q;
          beat_i = int'($signed(m_axis_tdata[c][15:0]));
          beat_q = int'($signed(m_axis_tdata[c][31:16]));
          $fdisplay(out, "beat %0d %0d %0d %0d %0d", c, k, beat_i, beat_q, m_axis_tuser[c]);
          beats[c]++;
        end
        if (events.fifo_drop[c]) drops++;
        if (events.saturation[c]) saturations++;
      end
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
