// Unit testbench of dr_duc against the transaction-level model
`timescale 1ns / 1ps

module tb_duc;
  import dr_pkg::*;
  import dr_model_pkg::*;

  localparam int CARRIERS = 4;
  localparam int WATCHDOG_CYCLES = 200000;

  // Clock and DUT
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  dr_duc_cfg_t                             cfg;
  logic                                    commit;
  logic                                    frame_strobe;
  logic        [DR_MAX_CARRIERS-1:0][31:0] nco_sync_phase;
  logic        [DR_MAX_CARRIERS-1:0][31:0] nco_phase;
  logic        [       CARRIERS-1:0]       s_axis_tvalid;
  logic        [       CARRIERS-1:0]       s_axis_tready;
  logic        [       CARRIERS-1:0][31:0] s_axis_tdata;
  dr_side_t                                side;
  dr_pair_t                                out;
  logic        [       CARRIERS-1:0]       underflow;
  logic                                    combiner_sat;

  dr_duc #(
      .CFG(DR_CFG_DEFAULT)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg           (cfg),
      .commit        (commit),
      .frame_strobe  (frame_strobe),
      .nco_sync_phase(nco_sync_phase),
      .nco_phase     (nco_phase),
      .s_axis_tvalid (s_axis_tvalid),
      .s_axis_tready (s_axis_tready),
      .s_axis_tdata  (s_axis_tdata),
      .side          (side),
      .out           (out),
      .underflow     (underflow),
      .combiner_sat  (combiner_sat)
  );

  // Carrier source: produces one sample per carrier period and offers its backlog
  class source_t;
    int          period;
    int          phase;
    int unsigned queue       [$];
    int          gap_percent;
    int          stall;
    int          lose;
    bit          eager;
    int          amplitude;
    real         tone;
    longint      produced;
    bit          running;

    function new();
      period = 3;
      amplitude = 6000;
      tone = 0.0;
    endfunction

    function void restart(int period_in, int phase_in);
      period = period_in;
      phase  = phase_in;
      queue.delete();
      produced = 0;
      running  = 1;
    endfunction

    function int unsigned make_sample();
      int i;
      int q;
      if (tone != 0.0) begin
        real angle = 2.0 * 3.14159265358979323846 * tone * real'(produced);
        i = int'($floor(real'(amplitude) * $cos(angle) + 0.5));
        q = int'($floor(real'(amplitude) * $sin(angle) + 0.5));
      end else begin
        i = $urandom_range(2 * amplitude) - amplitude;
        q = $urandom_range(2 * amplitude) - amplitude;
      end
      produced++;
      return {q[15:0], i[15:0]};
    endfunction

    function void tick(longint t);
      if (!running) return;
      if (eager) begin
        while (queue.size() < 16) queue.push_back(make_sample());
        return;
      end
      if (t % period == phase) begin
        if (lose > 0) begin
          lose--;
          void'(make_sample());
        end else queue.push_back(make_sample());
      end
      if (stall > 0) stall--;
    endfunction

    function bit offer();
      if (!running || queue.size() == 0 || stall > 0) return 0;
      if (gap_percent > 0 && $urandom_range(99) < gap_percent) return 0;
      return 1;
    endfunction
  endclass

  dr_duc_model        model;
  source_t            source              [CARRIERS];

  // Test state
  string              test_name;
  int                 errors = 0;
  int                 checked = 0;
  int                 nonzero = 0;
  int                 open_lanes = 0;
  int                 saturations = 0;
  int                 underflow_count     [CARRIERS];
  bit                 under_q             [CARRIERS];
  longint             t = 0;
  dr_side_t           side_q;
  int                 dump_fd = 0;
  bit                 window_level = 1;
  bit                 window_random = 1;
  bit                 pending_valid = 0;
  dr_duc_cfg_t        pending_cfg;
  logic        [31:0] source_accumulator  [CARRIERS];
  logic        [31:0] source_step;
  logic        [31:0] source_accumulator_q[CARRIERS];

  function int period_of(dr_rate_e rate);
    case (rate)
      DR_RATE_61M44: return 6;
      DR_RATE_30M72: return 12;
      default: return 3;
    endcase
  endfunction

  // One cycle: drive at the falling edge, check, and let the model advance
  task automatic cycle(bit commit_now = 0, bit strobe_now = 0);
    bit              beat_valid         [DR_MAX_CARRIERS];
    dr_iq_t          beat_data          [DR_MAX_CARRIERS];
    logic     [31:0] sync_phase         [DR_MAX_CARRIERS];
    longint          underflows_before  [DR_MAX_CARRIERS];
    longint          saturations_before;
    dr_pair_t        expected;
    longint          lane_i             [              2];
    longint          lane_q             [              2];
    bit              saturated;
    bit              under_now          [              4];
    bit       [31:0] phase_now          [              4];

    commit = commit_now;
    frame_strobe = strobe_now;
    if (pending_valid) cfg = pending_cfg;
    pending_valid = 0;
    if (window_random && $urandom_range(window_level ? 2999 : 199) == 0)
      window_level = ~window_level;
    side.window = window_level;
    side.window_seq = $urandom_range(1);
    side.epoch = $urandom_range(1);
    side.ramp = dr_ramp_e'($urandom_range(2));
    side.ramp_log2 = 4'($urandom_range(15));
    side.ramp_step = 7'($urandom_range(127));
    for (int c = 0; c < CARRIERS; c++) begin
      source[c].tick(t);
      s_axis_tvalid[c]  = source[c].offer();
      s_axis_tdata[c]   = s_axis_tvalid[c] ? source[c].queue[0] : $urandom();
      nco_sync_phase[c] = source_accumulator_q[c];
    end
    #1;

    for (int c = 0; c < DR_MAX_CARRIERS; c++) begin
      beat_valid[c] = 0;
      beat_data[c] = '0;
      sync_phase[c] = nco_sync_phase[c];
      underflows_before[c] = model.underflows[c];
    end
    saturations_before = model.combiner_saturations;
    for (int c = 0; c < CARRIERS; c++) begin
      bit ready;
      ready = model.ready(c, cfg);
      if (s_axis_tready[c] !== ready) begin
        errors++;
        if (errors < 20)
          $display("t=%0d carrier %0d tready %b, model %b", t, c, s_axis_tready[c], ready);
      end
      beat_valid[c] = s_axis_tvalid[c] && s_axis_tready[c];
      beat_data[c]  = s_axis_tdata[c];
      if (beat_valid[c]) void'(source[c].queue.pop_front());
    end

    expected = model.step(t, cfg, commit, frame_strobe, beat_valid, beat_data, sync_phase, side);
    for (int n = 0; n < 2; n++) begin
      lane_i[n] = longint'(expected.lane[n].i);
      lane_q[n] = longint'(expected.lane[n].q);
    end
    saturated = model.combiner_saturations != saturations_before;
    for (int c = 0; c < CARRIERS; c++) begin
      under_now[c] = model.underflows[c] != underflows_before[c];
      phase_now[c] = model.phase_of(c, t);
    end

    // Outputs of this cycle
    for (int n = 0; n < 2; n++) begin
      if (out.lane[n].i !== 16'(lane_i[n]) || out.lane[n].q !== 16'(lane_q[n])) begin
        errors++;
        if (errors < 20)
          $display(
              "t=%0d lane %0d out (%0d, %0d), model (%0d, %0d)",
              t,
              n,
              out.lane[n].i,
              out.lane[n].q,
              lane_i[n],
              lane_q[n]
          );
      end
      if (lane_i[n] != 0 || lane_q[n] != 0) nonzero++;
      if (side_q.window) open_lanes++;
      checked++;
      if (dump_fd != 0) $fwrite(dump_fd, "%0d %0d\n", lane_i[n], lane_q[n]);
    end
    if (out.side !== side_q) begin
      errors++;
      if (errors < 20) $display("t=%0d sideband mismatch", t);
    end
    saturations += int'(combiner_sat === 1'b1);
    if (combiner_sat !== saturated) begin
      errors++;
      if (errors < 20) $display("t=%0d combiner_sat %b, model %b", t, combiner_sat, saturated);
    end
    for (int c = 0; c < CARRIERS; c++) begin
      if (underflow[c] !== under_q[c]) begin
        errors++;
        if (errors < 20)
          $display("t=%0d carrier %0d underflow %b, model %b", t, c, underflow[c], under_q[c]);
      end
      if (nco_phase[c] !== phase_now[c]) begin
        errors++;
        if (errors < 20)
          $display("t=%0d carrier %0d nco_phase %h, model %h", t, c, nco_phase[c], phase_now[c]);
      end
      underflow_count[c] += int'(under_q[c]);
      under_q[c] = under_now[c];
      source_accumulator_q[c] = source_accumulator[c];
      source_accumulator[c] += source_step << 1;
    end
    side_q = side;
    t++;
    @(negedge clk);
  endtask

  // Every stretch of traffic must carry signal, or its check would prove nothing
  task automatic run(int cycles);
    int first_count = nonzero;
    int first_open = open_lanes;
    repeat (cycles) cycle();
    if (open_lanes - first_open >= 500 && nonzero - first_count < (open_lanes - first_open) / 2)
    begin
      errors++;
      $display("t=%0d only %0d non-zero samples in %0d open lanes", t, nonzero - first_count,
               open_lanes - first_open);
    end
  endtask

  // Apply a configuration in the cycle after a frame strobe
  task automatic apply(dr_duc_cfg_t next);
    cycle(0, 1);
    pending_cfg   = next;
    pending_valid = 1;
    for (int c = 0; c < CARRIERS; c++) begin
      if (next.carrier[c].enable && (!source[c].running || source[c].period != period_of(
              next.carrier[c].rate
          )))
        source[c].restart(period_of(next.carrier[c].rate), 0);
    end
    cycle(1, 0);
  endtask

  task automatic reset_dut(int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (cycles) begin
      @(negedge clk);
      for (int c = 0; c < CARRIERS; c++) begin
        if (s_axis_tready[c] !== 1'b0) begin
          errors++;
          $display("tready high during reset");
        end
      end
      if (out.lane !== '0) begin
        errors++;
        $display("output not zero during reset");
      end
    end
    rst_n = 1'b1;
    model.reset(0);
    t = 0;
    for (int c = 0; c < CARRIERS; c++) under_q[c] = 0;
    side_q = '0;
  endtask

  function dr_carrier_cfg_t carrier(bit enable, dr_rate_e rate, int gain, logic [31:0] step);
    dr_carrier_cfg_t value;
    value.enable = enable;
    value.rate = rate;
    value.gain = DR_GAIN_W'(gain);
    value.nco_step = step;
    return value;
  endfunction

  function logic [31:0] step_for(real megahertz);
    return 32'(longint'($floor(megahertz / 737.28 * 4294967296.0 + 0.5)));
  endfunction

  function dr_duc_cfg_t random_cfg(dr_rate_e rate, bit mixed);
    dr_duc_cfg_t value = '0;
    dr_rate_e    rates[3] = '{DR_RATE_122M88, DR_RATE_61M44, DR_RATE_30M72};
    for (int c = 0; c < CARRIERS; c++)
    value.carrier[c] = carrier(1'b1, mixed ? rates[$urandom_range(2)] : rate,
                               $urandom_range(12000, 24000), $urandom());
    return value;
  endfunction

  // Tests
  task automatic test_rates();
    dr_duc_cfg_t next;
    // Four carriers at 122.88 MS/s
    apply(random_cfg(DR_RATE_122M88, 0));
    run(3000);
    // Four carriers at 30.72 MS/s
    apply(random_cfg(DR_RATE_30M72, 0));
    run(3000);
    // Two mixes, with random gaps and one eager source that fills its FIFO
    next = random_cfg(DR_RATE_122M88, 1);
    next.carrier[0].rate = DR_RATE_122M88;
    next.carrier[1].rate = DR_RATE_61M44;
    next.carrier[2].rate = DR_RATE_30M72;
    apply(next);
    for (int c = 0; c < CARRIERS; c++) source[c].gap_percent = 10;
    run(3000);
    next = random_cfg(DR_RATE_122M88, 1);
    apply(next);
    source[3].eager = 1;
    run(3000);
    // Full-scale sources with high gain to reach the combiner clip
    for (int c = 0; c < CARRIERS; c++) begin
      source[c].amplitude = 32767;
      source[c].gap_percent = 0;
      source[c].eager = 0;
    end
    next = random_cfg(DR_RATE_122M88, 0);
    for (int c = 0; c < CARRIERS; c++) next.carrier[c].gain = 16'hffff;
    apply(next);
    run(2000);
    if (saturations == 0) begin
      errors++;
      $display("full-scale carriers never reached the combiner clip");
    end
  endtask

  task automatic test_control();
    dr_duc_cfg_t next;
    dr_duc_cfg_t base;
    base = random_cfg(DR_RATE_122M88, 1);
    apply(base);
    run(1500);
    // Disable and re-enable carrier 2 while the others run
    next = base;
    next.carrier[2].enable = 1'b0;
    apply(next);
    run(800);
    next.carrier[2].enable = 1'b1;
    next.carrier[2].rate   = DR_RATE_61M44;
    apply(next);
    run(1500);
    // Retune every carrier, and change the gains
    base = next;
    for (int c = 0; c < CARRIERS; c++) begin
      next.carrier[c].nco_step = $urandom();
      next.carrier[c].gain = $urandom_range(4000, 30000);
    end
    apply(next);
    run(1500);
    // Synchronized enable of carrier 1 from a source accumulator with the same step
    source_step = next.carrier[1].nco_step;
    next.carrier[1].enable = 1'b0;
    apply(next);
    run(500);
    next.carrier[1].enable = 1'b1;
    next.nco_sync_enable   = 1'b1;
    apply(next);
    run(2);
    if (nco_phase[1] !== source_accumulator[1]) begin
      errors++;
      $display("synchronized NCO %h, source %h", nco_phase[1], source_accumulator[1]);
    end
    run(1000);
    if (nco_phase[1] !== source_accumulator[1]) begin
      errors++;
      $display("synchronized NCO drifted: %h, source %h", nco_phase[1], source_accumulator[1]);
    end
    // A retune of a running carrier with sync enabled keeps its own phase
    next.carrier[1].nco_step = next.carrier[1].nco_step + 32'd12345;
    apply(next);
    run(500);
    // Reset in mid-traffic, then enabled carriers straight out of reset
    reset_dut(5);
    run(3000);
  endtask

  task automatic test_underflow();
    dr_duc_cfg_t next = '0;
    // Carrier 1 at 122.88 MS/s enabled with an empty FIFO, source paced one cycle after the pulls
    next.carrier[1] = carrier(1'b1, DR_RATE_122M88, 16384, step_for(-20.0));
    next.carrier[0] = carrier(1'b1, DR_RATE_30M72, 16384, step_for(30.0));
    source[1].restart(3, 1);
    source[0].restart(12, 5);
    apply(next);
    run(2000);
    if (underflow_count[1] != 0) begin
      errors++;
      $display("paced source still underflows: %0d", underflow_count[1]);
    end
    // A stall of five samples followed by a burst of the backlog
    source[1].stall = 24;
    run(1000);
    if (underflow_count[1] == 0) begin
      errors++;
      $display("stall caused no underflow");
    end
    underflow_count[1] = 0;
    run(1000);
    if (underflow_count[1] != 0) begin
      errors++;
      $display("carrier did not recover from the stall");
    end
    // Fronthaul loses samples and resumes at the normal rate: debt stands until the strobe
    underflow_count[1] = 0;
    source[1].lose = 8;
    run(1000);
    if (underflow_count[1] < 100) begin
      errors++;
      $display("lost samples should keep the carrier underflowing, saw %0d", underflow_count[1]);
    end
    cycle(0, 1);
    run(100);
    underflow_count[1] = 0;
    run(2000);
    if (underflow_count[1] != 0) begin
      errors++;
      $display("carrier still underflows after the restart: %0d", underflow_count[1]);
    end
    // Carrier 2 with arrivals in the cycles of its own pulls loses samples: the late
    // arrival meets the missed slot in the same cycle
    next.carrier[2] = carrier(1'b1, DR_RATE_122M88, 16384, step_for(60.0));
    source[2].restart(3, 1);
    apply(next);
    run(600);
    // One of the losses empties the FIFO exactly, so the first miss meets an arrival
    // while the debt is still zero
    for (int lost = 3; lost <= 6; lost++) begin
      next.carrier[2].enable = 1'b0;
      apply(next);
      run(20);
      next.carrier[2].enable = 1'b1;
      apply(next);
      source[2].restart(3, 1);
      run(600);
      underflow_count[2] = 0;
      source[2].lose = lost;
      run(600);
      if (lost >= 5 && underflow_count[2] < 50) begin
        errors++;
        $display("carrier 2 should keep underflowing after %0d lost, saw %0d", lost,
                 underflow_count[2]);
      end
      cycle(0, 1);
      run(100);
      underflow_count[2] = 0;
      run(600);
      if (underflow_count[2] != 0) begin
        errors++;
        $display("carrier 2 still underflows after the restart: %0d", underflow_count[2]);
      end
    end
    // Random gaps on every carrier
    next.carrier[2] = carrier(1'b1, DR_RATE_61M44, 20000, step_for(100.0));
    next.carrier[3] = carrier(1'b1, DR_RATE_122M88, 12000, step_for(-150.0));
    source[2].restart(6, 2);
    source[3].restart(3, 0);
    apply(next);
    for (int c = 0; c < CARRIERS; c++) source[c].gap_percent = 30;
    run(4000);
  endtask

  task automatic test_spectrum();
    dr_duc_cfg_t next = '0;
    string       path;
    real         tones     [4] = '{7.3, -11.1, 3.7, -2.9};
    real         offsets   [4] = '{-200.0, -60.0, 90.0, 250.0};
    int          periods   [4] = '{3, 3, 6, 12};
    dr_rate_e    rates     [4] = '{DR_RATE_122M88, DR_RATE_122M88, DR_RATE_61M44, DR_RATE_30M72};
    window_random = 0;
    window_level  = 1;
    for (int c = 0; c < CARRIERS; c++) begin
      next.carrier[c] = carrier(1'b1, rates[c], 16384, step_for(offsets[c]));
      source[c].tone = tones[c] / (368.64 / real'(periods[c]));
      source[c].amplitude = 7000;
      source[c].restart(periods[c], 0);
    end
    apply(next);
    run(600);
    if (!$value$plusargs("dump=%s", path)) path = "duc_spectrum.txt";
    dump_fd = $fopen(path, "w");
    run(16384);
    $fclose(dump_fd);
    dump_fd = 0;
  endtask

  initial begin
    #(longint'(WATCHDOG_CYCLES) * 10);
    $display("watchdog expired after %0d cycles", WATCHDOG_CYCLES);
    $display("FAIL");
    $fatal(1, "watchdog");
  end

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "rates";
    model = new(CARRIERS);
    for (int c = 0; c < CARRIERS; c++) begin
      source[c] = new();
      underflow_count[c] = 0;
      under_q[c] = 0;
      source_accumulator[c] = $urandom();
      source_accumulator_q[c] = source_accumulator[c];
    end
    source_step = '0;
    cfg = '0;
    commit = 1'b0;
    frame_strobe = 1'b0;
    side = '0;
    side.window = 1'b1;
    s_axis_tvalid = '0;
    s_axis_tdata = '0;
    nco_sync_phase = '0;
    reset_dut(4);

    case (test_name)
      "rates": test_rates();
      "control": test_control();
      "underflow": test_underflow();
      "spectrum": test_spectrum();
      default: begin
        $display("unknown test %s", test_name);
        errors++;
      end
    endcase

    $display("%s: %0d output samples checked, %0d non-zero, %0d errors", test_name, checked,
             nonzero, errors);
    if (nonzero < checked / 4) begin
      errors++;
      $display("too few non-zero outputs for a meaningful check");
    end
    if (errors == 0) begin
      $display("PASS");
      $finish;
    end else begin
      $display("FAIL");
      $fatal(1, "%0d errors", errors);
    end
  end

endmodule
