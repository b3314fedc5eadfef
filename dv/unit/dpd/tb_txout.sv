// Unit testbench of dr_txout against its own cycle model
module tb_txout;
  import dr_pkg::*;

  `include "txout_model.svh"

  localparam int CYCLE_LIMIT = 100000;
  localparam int BACKOFF_LIMIT = 16;

  logic                               clk;
  logic                               rst_n;
  dr_txout_cfg_t                      cfg;
  dr_txout_cfg_t                      cfg_next;
  logic                               protect_clear;
  dr_pair_t                           in;
  logic          [DR_LANES-1:0][31:0] dac_data;
  logic                               dac_valid;
  logic                               protect;
  logic                               protect_event;
  logic                               saturation;
  logic          [        31:0]       meter_avg;
  logic          [        31:0]       meter_peak;
  logic                               meter_peak_clear;

  dr_txout #(
      .CFG(DR_CFG_DEFAULT)
  ) dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .cfg             (cfg),
      .protect_clear   (protect_clear),
      .in              (in),
      .dac_data        (dac_data),
      .dac_valid       (dac_valid),
      .protect         (protect),
      .protect_event   (protect_event),
      .saturation      (saturation),
      .meter_avg       (meter_avg),
      .meter_peak      (meter_peak),
      .meter_peak_clear(meter_peak_clear)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  txout_model model;
  int         errors;
  longint     total_cycles;
  int         checked_pairs;
  int         ramp_pairs;
  int         saturated_pairs;
  int         avg_updates;
  int         clear_rate;
  int         peak_clear_rate;
  bit         constant_input;
  dr_iq_t     constant_sample;
  bit         junk_ramps;

  // TX window with ramps at both ends
  int         window_left;
  int         gap_left;
  int         window_length;
  int         ramp_log2;
  bit         window_seq;

  function automatic dr_pair_t next_pair();
    dr_pair_t p;
    int       half;
    int       position;
    p = '0;
    if (window_left == 0 && gap_left == 0) begin
      ramp_log2 = $urandom_range(0, 8);
      window_length = $urandom_range(1 << ramp_log2, 600);
      window_left = window_length;
      gap_left = $urandom_range(1, 30);
      window_seq = !window_seq;
    end
    if (window_left > 0) begin
      half = (ramp_log2 == 0) ? 0 : (1 << (ramp_log2 - 1));
      position = window_length - window_left;
      p.side.window = 1'b1;
      p.side.window_seq = window_seq;
      p.side.ramp_log2 = 4'(ramp_log2);
      if (position < half) begin
        p.side.ramp = DR_RAMP_UP;
        p.side.ramp_step = 7'(position);
      end else if (window_left <= half) begin
        p.side.ramp = DR_RAMP_DOWN;
        p.side.ramp_step = 7'(half - window_left);
      end
      window_left--;
    end else begin
      p.side.window_seq = window_seq;
      gap_left--;
    end
    if (junk_ramps && $urandom_range(0, 9) == 0) begin
      p.side.ramp = dr_ramp_e'($urandom_range(0, 3));
      p.side.ramp_log2 = 4'($urandom());
      p.side.ramp_step = 7'($urandom());
    end
    for (int lane = 0; lane < DR_LANES; lane++) begin
      if (constant_input) begin
        p.lane[lane] = constant_sample;
      end else begin
        p.lane[lane].i = 16'($urandom());
        p.lane[lane].q = 16'($urandom());
        if ($urandom_range(0, 1) == 0) begin
          p.lane[lane].i = p.lane[lane].i >>> 3;
          p.lane[lane].q = p.lane[lane].q >>> 3;
        end
      end
    end
    return p;
  endfunction

  task automatic report(string what);
    errors++;
    if (errors < 20) $display("ERROR cycle %0d: %s", model.cycle, what);
  endtask

  task automatic check_cycle();
    longint c;
    logic [1:0][31:0] expected;
    c = model.cycle;
    expected = model.expect_dac.exists(c) ? model.expect_dac[c] : '0;
    if (dac_data !== expected) begin
      report($sformatf("dac_data %h expected %h", dac_data, expected));
    end else if (expected != '0) begin
      checked_pairs++;
    end
    if (saturation !== (model.expect_saturation.exists(c) && model.expect_saturation[c])) begin
      report($sformatf("saturation %b", saturation));
    end
    if (saturation) saturated_pairs++;
    if (dac_valid !== (c >= 1)) report($sformatf("dac_valid %b", dac_valid));
    if (protect !== model.protect) report($sformatf("protect %b", protect));
    if (protect_event !== model.protect_event) report($sformatf("protect_event %b", protect_event));
    if (longint'(meter_peak) != model.peak) begin
      report($sformatf("meter_peak %0d expected %0d", meter_peak, model.peak));
    end
    if (longint'(meter_avg) != model.avg) begin
      report($sformatf("meter_avg %0d expected %0d", meter_avg, model.avg));
    end
    if (c == model.avg_update_cycle) avg_updates++;
    if (model.expect_dac.exists(c)) begin
      model.expect_dac.delete(c);
      model.expect_saturation.delete(c);
    end
  endtask

  task automatic run_cycle();
    dr_pair_t pair;
    @(negedge clk);
    check_cycle();
    pair = next_pair();
    if (pair.side.ramp != DR_RAMP_NONE && pair.side.window) ramp_pairs++;
    in = pair;
    cfg = cfg_next;
    protect_clear = ($urandom_range(0, 999) < clear_rate);
    meter_peak_clear = ($urandom_range(0, 999) < peak_clear_rate);
    model.step(pair, cfg, protect_clear, meter_peak_clear);
    total_cycles++;
    if (total_cycles > CYCLE_LIMIT) begin
      $display("ERROR watchdog: cycle limit %0d reached", CYCLE_LIMIT);
      $display("FAIL");
      $finish;
    end
  endtask

  task automatic run_cycles(int count);
    repeat (count) run_cycle();
  endtask

  task automatic apply_reset();
    @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    model.reset();
    check_cycle();
    begin
      dr_pair_t pair;
      pair = next_pair();
      in = pair;
      cfg = cfg_next;
      protect_clear = 1'b0;
      meter_peak_clear = 1'b0;
      model.step(pair, cfg, 1'b0, 1'b0);
    end
  endtask

  // A mean power exactly at the threshold must not trip, one code above must
  task automatic threshold_edge();
    int trips_before;
    clear_rate = 0;
    constant_input = 1;
    constant_sample.i = 16'sd3000;
    constant_sample.q = 16'sd4000;
    cfg_next.gain = 16'h4000;
    cfg_next.protect_threshold = '0;
    window_length = 300;
    window_left = 300;
    ramp_log2 = 0;
    gap_left = 5;
    run_cycles(20);
    cfg_next.protect_threshold = 32'd25_000_000;
    trips_before = model.trips;
    run_cycles(200);
    if (model.trips != trips_before || protect) report("protection tripped at the threshold");
    cfg_next.protect_threshold = 32'd24_999_999;
    run_cycles(50);
    if (!protect) report("protection did not trip above the threshold");
    cfg_next.protect_threshold = '0;
    @(negedge clk);
    check_cycle();
    begin
      dr_pair_t pair;
      pair = next_pair();
      in = pair;
      cfg = cfg_next;
      protect_clear = 1'b1;
      meter_peak_clear = 1'b0;
      model.step(pair, cfg, 1'b1, 1'b0);
    end
    run_cycles(50);
    constant_input = 0;
  endtask

  // Constant full-power burst, then measure from the DAC when backoff arrives
  task automatic protection_timing();
    longint trip_cycle;
    longint reached;
    logic [31:0] backoff_word;
    clear_rate = 0;
    constant_input = 1;
    constant_sample.i = 16'sd12000;
    constant_sample.q = -16'sd9000;
    cfg_next.gain = 16'h4000;
    cfg_next.backoff_gain = 16'h1000;
    cfg_next.protect_threshold = 32'd100_000_000;
    backoff_word = {16'(-16'sd2250), 16'sd3000};
    window_length = 400;
    window_left = 400;
    ramp_log2 = 0;
    gap_left = 5;
    trip_cycle = -1;
    reached = -1;
    model.last_trip = -1;
    for (int n = 0; n < 400 && reached < 0; n++) begin
      run_cycle();
      if (trip_cycle < 0 && model.last_trip >= 0) trip_cycle = model.last_trip;
      if (trip_cycle >= 0 && dac_data[0] == backoff_word && dac_data[1] == backoff_word)
        reached = model.cycle - 1;
    end
    if (trip_cycle < 0 || reached < 0) begin
      report("protection never reached the backoff gain");
    end else begin
      $display("backoff reached %0d cycles after the completing sample (limit %0d)",
               reached - trip_cycle, BACKOFF_LIMIT);
      if (reached - trip_cycle > BACKOFF_LIMIT) report("backoff too late");
    end
    run_cycles(100);
    clear_rate = 0;
    @(negedge clk);
    check_cycle();
    begin
      dr_pair_t pair;
      pair = next_pair();
      in = pair;
      cfg = cfg_next;
      protect_clear = 1'b1;
      meter_peak_clear = 1'b0;
      model.step(pair, cfg, 1'b1, 1'b0);
    end
    cfg_next.protect_threshold = '0;
    run_cycles(100);
    constant_input = 0;
  endtask

  initial begin
    model = new();
    errors = 0;
    total_cycles = 0;
    checked_pairs = 0;
    ramp_pairs = 0;
    saturated_pairs = 0;
    avg_updates = 0;
    clear_rate = 0;
    peak_clear_rate = 5;
    constant_input = 0;
    constant_sample = '0;
    junk_ramps = 0;
    window_left = 0;
    gap_left = 0;
    window_seq = 0;
    cfg_next = '0;
    cfg = '0;
    cfg_next.gain = 16'h4000;
    cfg_next.backoff_gain = 16'h2000;
    cfg_next.protect_threshold = '0;
    cfg_next.meter_log2 = 4'd2;
    protect_clear = 1'b0;
    meter_peak_clear = 1'b0;
    in = '0;
    rst_n = 1'b0;

    apply_reset();

    // Unity gain, ramps only
    run_cycles(3000);

    // Gains above unity saturate, odd ramp fields take the unity weight
    cfg_next.gain = 16'hB000;
    junk_ramps = 1;
    run_cycles(3000);
    junk_ramps = 0;

    // Protection threshold and timing, then clear
    threshold_edge();
    protection_timing();

    // Random protection with clears, meter windows
    cfg_next.gain = 16'h3000;
    cfg_next.backoff_gain = 16'h0800;
    cfg_next.protect_threshold = 32'd150_000_000;
    clear_rate = 20;
    for (int round = 0; round < 6; round++) begin
      cfg_next.meter_log2 = 4'($urandom_range(0, 7));
      cfg_next.gain = 16'($urandom_range(16'h1000, 16'h7000));
      run_cycles(2500);
    end

    // Reset in mid-traffic
    apply_reset();
    clear_rate = 0;
    cfg_next.protect_threshold = '0;
    run_cycles(2500);

    $display("pairs checked %0d, ramp pairs %0d, saturated %0d, trips %0d, average updates %0d",
             checked_pairs, ramp_pairs, saturated_pairs, model.trips, avg_updates);
    if (checked_pairs < 10000 || ramp_pairs < 500 || saturated_pairs == 0 || model.trips < 3 ||
        avg_updates < 10) begin
      report("coverage of the directed cases is incomplete");
    end

    if (errors == 0) $display("PASS");
    else begin
      $display("%0d errors", errors);
      $display("FAIL");
    end
    $finish;
  end

endmodule
