// dr_rx_path, its ADC and the stimulus reader of the NumPy receive benches.
// The including module declares CFG, CARRIERS, read_setting, read_row and
// stimulus_complete.

  logic clk = 0;
  logic rst_n = 0;
  always #1 clk = !clk;

  dr_rx_cfg_t                                             cfg;
  logic                                                   rx_switch;
  dr_rx_side_t                                            side;
  dr_iq_t        [       DR_LANES-1:0]                    adc_data;
  logic                                                   adc_valid;
  logic                                                   adc_overrange;
  logic          [     DR_ATTEN_W-1:0]                    rx_atten;
  logic          [DR_MAX_CARRIERS-1:0][             31:0] nco_sync_phase;
  logic          [DR_MAX_CARRIERS-1:0][             31:0] nco_phase;
  logic          [       CARRIERS-1:0]                    m_axis_tvalid;
  logic          [       CARRIERS-1:0]                    m_axis_tready;
  logic          [       CARRIERS-1:0][             31:0] m_axis_tdata;
  logic          [       CARRIERS-1:0][DR_RX_TUSER_W-1:0] m_axis_tuser;
  dr_rx_event_t                                           events;
  dr_rx_status_t                                          status;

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

  // Stimulus
  dr_rx_cfg_t loaded;
  int         samples[$] [4];
  longint     cycles;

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
    while ($fscanf(
        fd, "%s", word
    ) == 1) begin
      if (word == "data") break;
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
      end else if (!read_setting(fd, word)) begin
        $display("unknown setting %s in %s", word, path);
        return 0;
      end
    end
    for (longint k = 0; k < cycles; k++) begin
      if (!read_row(fd)) begin
        $display("stimulus %s ends at cycle %0d of %0d", path, k, cycles);
        return 0;
      end
    end
    $fclose(fd);
    return cycles > 0 && stimulus_complete();
  endfunction

  // Stimulus and output from the plusargs
  task automatic read_plusargs(string output_kind, output string output_path);
    string stimulus;
    if (!$value$plusargs("stimulus=%s", stimulus) || !$value$plusargs("output=%s", output_path)) begin
      $display("usage: +stimulus=<file> +output=<%s>", output_kind);
      $display("FAIL");
      $finish;
    end
    if (!read_stimulus(stimulus)) begin
      $display("FAIL");
      $finish;
    end
  endtask

  // ADC with its attenuator, behind the one input register of the top level.
  // The pair that the path sees in cycle k was converted in cycle k - 1 with
  // the code that rx_atten showed L cycles before that.
  localparam int unsigned HISTORY_DEPTH = 300;

  real                   atten_gain   [DR_ATTEN_MAX+1];
  logic [DR_ATTEN_W-1:0] atten_history[             $];

  function automatic void set_atten_gain(int unsigned stimulus_scale);
    for (int code = 0; code <= DR_ATTEN_MAX; code++)
    atten_gain[code] = (10.0 ** (-real'(code) / 40.0)) / real'(stimulus_scale);
  endfunction

  function automatic dr_real_t convert(int value, int unsigned code, output bit clipped);
    longint rounded;
    rounded = longint'($floor(real'(value) * atten_gain[code] + 0.5));
    clipped = rounded > 32767 || rounded < -32768;
    return dr_saturate(64'(rounded));
  endfunction

  function automatic int unsigned atten_code(int unsigned latency);
    return (atten_history.size() > latency) ? atten_history[latency] : 0;
  endfunction

  function automatic void record_atten();
    atten_history.push_front(rx_atten);
    if (atten_history.size() > HISTORY_DEPTH) void'(atten_history.pop_back());
  endfunction

  function automatic void drive_adc(longint k, int unsigned code);
    adc_valid = 1;
    adc_overrange = 0;
    for (int lane = 0; lane < DR_LANES; lane++) begin
      bit clipped_i;
      bit clipped_q;
      int i_value;
      int q_value;
      i_value = (k >= 0 && k < cycles) ? samples[k][2*lane] : 0;
      q_value = (k >= 0 && k < cycles) ? samples[k][2*lane+1] : 0;
      adc_data[lane].i = convert(i_value, code, clipped_i);
      adc_data[lane].q = convert(q_value, code, clipped_q);
      adc_overrange |= clipped_i || clipped_q;
    end
  endfunction

  longint beats[CARRIERS];
  longint drops;
  longint saturations;

  // Reset with idle inputs and cleared counts
  task automatic reset_path(logic [CARRIERS-1:0] ready);
    foreach (beats[c]) beats[c] = 0;
    drops = 0;
    saturations = 0;
    cfg = '0;
    rx_switch = 0;
    side = '0;
    adc_data = '0;
    adc_valid = 0;
    adc_overrange = 0;
    nco_sync_phase = '0;
    m_axis_tready = ready;
    repeat (4) @(negedge clk);
    rst_n = 1;
  endtask

  // Carrier beats, drops and saturations of this cycle
  function automatic void take_outputs(longint k, int out, string tag);
    for (int c = 0; c < CARRIERS; c++) begin
      if (m_axis_tvalid[c] && m_axis_tready[c]) begin
        int beat_i;
        int beat_q;
        beat_i = int'($signed(m_axis_tdata[c][15:0]));
        beat_q = int'($signed(m_axis_tdata[c][31:16]));
        $fdisplay(out, "%s%0d %0d %0d %0d %0d", tag, c, k, beat_i, beat_q, m_axis_tuser[c]);
        beats[c]++;
      end
      if (events.fifo_drop[c]) drops++;
      if (events.saturation[c]) saturations++;
    end
  endfunction
