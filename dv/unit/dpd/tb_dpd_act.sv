// Unit testbench of dr_dpd_act against its own cycle model
module tb_dpd_act;
  import dr_pkg::*;

  `include "dpd_model.svh"

  localparam int CYCLE_LIMIT = 200000;

  logic           clk;
  logic           rst_n;
  logic           bypass;
  logic           frame_strobe;
  dr_pair_t       in;
  dr_pair_t       out;
  logic           req_valid;
  logic           req_ready;
  dr_dpd_req_t    req;
  logic           rsp_valid;
  dr_dpd_rsp_t    rsp;
  dr_dpd_status_t status;
  logic           saturation;

  dr_dpd_act #(
      .CFG(DR_CFG_DEFAULT)
  ) dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .bypass      (bypass),
      .frame_strobe(frame_strobe),
      .in          (in),
      .out         (out),
      .req_valid   (req_valid),
      .req_ready   (req_ready),
      .req         (req),
      .rsp_valid   (rsp_valid),
      .rsp         (rsp),
      .status      (status),
      .saturation  (saturation)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  dpd_model    model;
  dr_dpd_req_t requests        [$];
  int          errors;
  longint      total_cycles;
  int          checked_pairs;
  int          request_rate;
  int          strobe_period;
  int          bypass_rate;
  int          amplitude_mode;
  dr_dpd_req_t last_request;

  // Swap watch: classify every output pair by the gain it was made with
  bit          constant_input;
  dr_iq_t      constant_sample;
  bit          watch_swap;
  dr_iq_t      old_output;
  dr_iq_t      new_output;
  longint      first_new;
  int          mixed_pairs;

  // Edge watch: with only a 15-sample delay tap, a window starts with zeros
  bit          watch_edge;
  bit          seen_seq;
  longint      edge_start;
  int          edges_seen;
  int          stale_pairs;

  // Window generator state
  bit          window;
  bit          window_seq;
  int          window_left;
  int          window_on_max;
  int          window_off_max;
  int          ramp_left;

  function automatic dr_iq_t random_sample();
    dr_iq_t s;
    int     scale;
    case (amplitude_mode)
      0: scale = 4096;
      1: scale = 16384;
      default: scale = 32768;
    endcase
    s.i = 16'($signed($urandom_range(0, 2 * scale - 1)) - scale);
    s.q = 16'($signed($urandom_range(0, 2 * scale - 1)) - scale);
    if ($urandom_range(0, 99) < 3) begin
      s.i = ($urandom_range(0, 1) != 0) ? 16'sh7FFF : 16'sh8000;
      s.q = ($urandom_range(0, 1) != 0) ? 16'sh7FFF : 16'sh8000;
    end

    // On a bin edge or one code below it
    if ($urandom_range(0, 99) < 5) begin
      int k;
      k   = $urandom_range(1, 127);
      s.i = 16'(256 * k - $urandom_range(0, 1));
      s.q = '0;
      if ($urandom_range(0, 1) != 0) s.i = -s.i;
      if ($urandom_range(0, 1) != 0) begin
        s.q = s.i;
        s.i = '0;
      end
    end
    return s;
  endfunction

  function automatic dr_pair_t next_pair();
    dr_pair_t p;
    if (window_left == 0) begin
      if (window && $urandom_range(0, 4) == 0) begin
        window_seq  = !window_seq;
        window_left = $urandom_range(1, window_on_max);
      end else begin
        window = !window;
        if (window) begin
          window_seq  = !window_seq;
          window_left = $urandom_range(1, window_on_max);
        end else begin
          window_left = $urandom_range(1, window_off_max);
        end
      end
    end
    window_left--;
    p.side = '0;
    p.side.window = window;
    p.side.window_seq = window_seq;
    p.side.epoch = 1'($urandom_range(0, 1));
    p.side.ramp = dr_ramp_e'($urandom_range(0, 2));
    p.side.ramp_log2 = 4'($urandom_range(0, 8));
    p.side.ramp_step = 7'($urandom_range(0, 127));
    for (int lane = 0; lane < DR_LANES; lane++) begin
      p.lane[lane] = constant_input ? constant_sample : random_sample();
    end
    return p;
  endfunction

  // Request builders
  function automatic dr_dpd_req_t lut_request(bit bank, int branch, int bin, dr_iq_t value);
    dr_dpd_req_t r;
    r = '0;
    r.op = DR_DPD_OP_LUT;
    r.bank = bank;
    r.branch = DR_BRANCH_W'(branch);
    r.bin = DR_BIN_W'(bin);
    r.value = value;
    return r;
  endfunction

  function automatic dr_dpd_req_t struct_request(bit bank, dr_dpd_struct_t s);
    dr_dpd_req_t r;
    r = '0;
    r.op = DR_DPD_OP_STRUCT;
    r.bank = bank;
    r.structure = s;
    return r;
  endfunction

  function automatic dr_dpd_req_t commit_request(bit bank, bit at_strobe);
    dr_dpd_req_t r;
    r = '0;
    r.op = DR_DPD_OP_COMMIT;
    r.bank = bank;
    r.at_strobe = at_strobe;
    return r;
  endfunction

  function automatic dr_iq_t random_entry(int magnitude);
    dr_iq_t v;
    v.i = 16'($signed($urandom_range(0, 2 * magnitude)) - magnitude);
    v.q = 16'($signed($urandom_range(0, 2 * magnitude)) - magnitude);
    return v;
  endfunction

  function automatic dr_dpd_struct_t random_structure(int enabled_max);
    dr_dpd_struct_t s;
    s = '0;
    for (int k = 0; k < DR_MAX_BRANCHES; k++) begin
      s.enable[k] = ($urandom_range(0, 7) < enabled_max);
      s.sample_delay[k] = DR_DELAY_W'($urandom_range(0, 15));
      s.bin_delay[k] = DR_DELAY_W'($urandom_range(0, 15));
    end
    return s;
  endfunction

  function automatic dr_dpd_req_t random_request(int op);
    dr_dpd_req_t r;
    r.op = dr_dpd_op_e'(op);
    r.bank = 1'($urandom_range(0, 1));
    r.branch = DR_BRANCH_W'($urandom());
    r.bin = DR_BIN_W'($urandom());
    r.value = $urandom();
    r.structure = random_structure(8);
    r.at_strobe = 1'($urandom_range(0, 1));
    return r;
  endfunction

  // Every bin of every branch, then the structure
  task automatic queue_load(bit bank, int magnitude, dr_dpd_struct_t s, bit identity,
                            logic signed [15:0] unity = 16'sh4000);
    for (int k = 0; k < DR_MAX_BRANCHES; k++) begin
      for (int e = 0; e < 128; e++) begin
        dr_iq_t v;
        v = random_entry(magnitude);
        if (identity) begin
          v.i = (k == 0) ? unity : 16'sh0000;
          v.q = 16'sh0000;
        end
        requests.push_back(lut_request(bank, k, e, v));
      end
    end
    requests.push_back(struct_request(bank, s));
  endtask

  task automatic check_cycle();
    dr_pair_t       expected;
    bit             expected_saturation;
    bit             expected_response;
    dr_dpd_status_t expected_status;
    longint         c;
    c = model.cycle;
    expected = model.expect_out.exists(c) ? model.expect_out[c] : '0;
    expected_saturation = model.expect_saturation.exists(c) ? model.expect_saturation[c] : 1'b0;
    expected_response = model.expect_response.exists(c);
    expected_status = model.status();
    if (out !== expected) begin
      errors++;
      if (errors < 20) $display("ERROR cycle %0d: out %h expected %h", c, out, expected);
    end else if (expected.side.window) begin
      checked_pairs++;
    end
    if (saturation !== expected_saturation) begin
      errors++;
      if (errors < 20)
        $display("ERROR cycle %0d: saturation %b expected %b", c, saturation, expected_saturation);
    end
    if (rsp_valid !== expected_response) begin
      errors++;
      if (errors < 20)
        $display("ERROR cycle %0d: rsp_valid %b expected %b", c, rsp_valid, expected_response);
    end else if (expected_response && (rsp.refused !== model.expect_refused[c])) begin
      errors++;
      if (errors < 20)
        $display(
            "ERROR cycle %0d: refused %b expected %b for request %p",
            c,
            rsp.refused,
            model.expect_refused[c],
            last_request
        );
    end
    if (status !== expected_status) begin
      errors++;
      if (errors < 20)
        $display("ERROR cycle %0d: status %h expected %h", c, status, expected_status);
    end
    if (watch_swap && out.side.window) begin
      if (out.lane[0] == new_output && out.lane[1] == new_output) begin
        if (first_new < 0) first_new = c;
      end else if (out.lane[0] != old_output || out.lane[1] != old_output || first_new >= 0) begin
        mixed_pairs++;
      end
    end
    if (watch_edge && out.side.window) begin
      if (out.side.window_seq != seen_seq) begin
        seen_seq   = out.side.window_seq;
        edge_start = c;
        edges_seen++;
      end
      if (edge_start >= 0 && c - edge_start <= 7) begin
        if (out.lane[0] != '0 || (c - edge_start <= 6 && out.lane[1] != '0)) begin
          stale_pairs++;
          if (stale_pairs < 5) $display("ERROR cycle %0d: stale tap in %h", c, out);
        end
      end
    end
    if (req_ready !== (c >= 1)) begin
      errors++;
      if (errors < 20) $display("ERROR cycle %0d: req_ready %b", c, req_ready);
    end
  endtask

  // One cycle, at the falling edge: check, drive, and step the model
  task automatic run_cycle();
    dr_pair_t    pair;
    bit          accept;
    dr_dpd_req_t offered;
    @(negedge clk);
    check_cycle();
    pair = next_pair();
    in = pair;
    frame_strobe = (strobe_period > 0) && ($urandom_range(1, strobe_period) == 1);
    if ($urandom_range(0, 999) < bypass_rate) bypass = !bypass;
    req_valid = (requests.size() > 0) && ($urandom_range(0, 99) < request_rate);
    offered = (requests.size() > 0) ? requests[0] : random_request($urandom_range(0, 3));
    req = offered;
    accept = req_valid && req_ready;
    if (accept) begin
      void'(requests.pop_front());
      last_request = offered;
    end
    model.step(pair, bypass, frame_strobe, accept, offered);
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

  task automatic drain();
    while (requests.size() > 0) run_cycle();
    run_cycles(4);
  endtask

  task automatic apply_reset(int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    req_valid = 1'b0;
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
    model.reset();
    requests.delete();
    // The falling edge of the release is cycle 0
    check_cycle();
    begin
      dr_pair_t pair;
      pair = next_pair();
      in = pair;
      frame_strobe = 1'b0;
      req_valid = 1'b0;
      model.step(pair, bypass, 1'b0, 1'b0, req);
    end
  endtask

  // Strobe on demand, otherwise none
  task automatic strobe_now();
    int saved;
    saved = strobe_period;
    strobe_period = 1;
    run_cycle();
    strobe_period = saved;
  endtask

  // Old bank halves the sample, new bank passes it: the switch must be clean and on time
  task automatic swap_check(bit at_strobe);
    bit             idle;
    dr_dpd_struct_t s;
    longint         reference;
    s = '0;
    s.enable[0] = 1'b1;
    constant_input = 1;
    constant_sample.i = 16'sd8000;
    constant_sample.q = -16'sd4000;
    old_output.i = 16'sd4000;
    old_output.q = -16'sd2000;
    new_output = constant_sample;
    idle = !model.active;
    queue_load(idle, 0, s, 1, 16'sh2000);
    requests.push_back(commit_request(idle, 0));
    drain();
    run_cycles(40);
    idle = !model.active;
    queue_load(idle, 0, s, 1, 16'sh4000);
    drain();
    window = 1'b1;
    window_left = 200;
    run_cycles(30);
    watch_swap = 1;
    first_new = -1;
    mixed_pairs = 0;
    request_rate = 100;
    requests.push_back(commit_request(idle, at_strobe));
    run_cycle();
    reference = model.cycle - 1;
    if (at_strobe) begin
      run_cycles(7);
      strobe_now();
      reference = model.cycle - 1;
    end
    request_rate = 80;
    run_cycles(60);
    watch_swap = 0;
    watch_edge = 0;
    constant_input = 0;
    $display("swap %s: first new pair %0d cycles after the %s, %0d mixed pairs",
             at_strobe ? "at strobe" : "immediate", first_new - reference,
             at_strobe ? "strobe" : "commit", mixed_pairs);
    if (first_new - reference != 20 || mixed_pairs != 0) begin
      errors++;
      $display("ERROR swap not clean or not on time");
    end
  endtask

  // Windows one cycle apart, the first 15 output samples of each must be zero
  task automatic edge_check();
    bit             idle;
    dr_dpd_struct_t s;
    s = '0;
    s.enable[0] = 1'b1;
    s.sample_delay[0] = 4'd15;
    idle = !model.active;
    queue_load(idle, 0, s, 1, 16'sh4000);
    requests.push_back(commit_request(idle, 0));
    drain();
    window_on_max  = 30;
    window_off_max = 1;
    run_cycles(40);
    seen_seq = out.side.window_seq;
    edge_start = -1;
    edges_seen = 0;
    stale_pairs = 0;
    watch_edge = 1;
    run_cycles(1000);
    watch_edge = 0;
    $display("on-edges watched %0d, pairs with stale taps %0d", edges_seen, stale_pairs);
    if (edges_seen < 20 || stale_pairs != 0) begin
      errors++;
      $display("ERROR memory taps not clean at an on-edge");
    end
  endtask

  task automatic expect_counts();
    if (model.unknown_outputs != 0) begin
      errors++;
      $display("ERROR %0d outputs used LUT entries never written", model.unknown_outputs);
    end
  endtask

  initial begin
    dr_dpd_struct_t s;
    model = new(DR_CFG_DEFAULT.branches);
    errors = 0;
    total_cycles = 0;
    checked_pairs = 0;
    request_rate = 80;
    strobe_period = 0;
    bypass_rate = 0;
    amplitude_mode = 1;
    window = 1'b0;
    window_seq = 1'b0;
    window_left = 0;
    window_on_max = 200;
    window_off_max = 20;
    bypass = 1'b0;
    frame_strobe = 1'b0;
    req_valid = 1'b0;
    req = '0;
    in = '0;
    rst_n = 1'b0;
    constant_input = 0;
    constant_sample = '0;
    watch_swap = 0;

    // Out of reset both banks are invalid, so the input passes
    apply_reset(3);
    bypass_rate = 20;
    run_cycles(400);

    // Refusals with nothing loaded
    requests.push_back(lut_request(0, 0, 5, 32'h1234_5678));
    requests.push_back(commit_request(1, 0));
    requests.push_back(commit_request(0, 0));
    requests.push_back(struct_request(0, '0));
    requests.push_back(random_request(DR_DPD_OP_COMMIT + 1));
    drain();

    // Identity into bank 1, immediate commit
    bypass_rate = 0;
    bypass = 1'b0;
    s = '0;
    s.enable[0] = 1'b1;
    queue_load(1, 0, s, 1);
    requests.push_back(commit_request(1, 0));
    drain();
    run_cycles(300);

    // Random set into bank 0, committed at the strobe
    queue_load(0, 2000, random_structure(8), 0);
    requests.push_back(commit_request(0, 1));
    drain();
    requests.push_back(lut_request(0, 1, 7, 32'h0100_0100));
    requests.push_back(lut_request(1, 1, 7, 32'h0100_0100));
    requests.push_back(struct_request(0, '0));
    requests.push_back(commit_request(1, 0));
    requests.push_back(commit_request(0, 0));
    requests.push_back(commit_request(1, 1));
    drain();
    run_cycles(50);
    strobe_now();
    run_cycles(300);

    // Clean swaps, measured at the output
    swap_check(0);
    swap_check(1);

    // Large entries and full-scale input for saturation
    amplitude_mode = 2;
    queue_load(1, 32767, random_structure(8), 0);
    requests.push_back(commit_request(1, 0));
    drain();
    run_cycles(600);
    amplitude_mode = 1;

    // Structure changes through the idle bank, short gaps between windows
    window_on_max  = 40;
    window_off_max = 3;
    for (int round = 0; round < 6; round++) begin
      bit idle;
      idle = !model.active;
      queue_load(idle, 2500, random_structure(4 + round % 4), 0);
      requests.push_back(commit_request(idle, round % 2 == 1));
      drain();
      run_cycles(100);
      if (round % 2 == 1) strobe_now();
      run_cycles(200);
    end

    edge_check();

    // Commit made in the cycle of a strobe waits for the next strobe
    begin
      bit idle;
      idle = !model.active;
      s = random_structure(6);
      requests.push_back(struct_request(idle, s));
      drain();
      request_rate = 100;
      requests.push_back(commit_request(idle, 1));
      strobe_now();
      request_rate = 80;
      run_cycles(100);
      strobe_now();
      run_cycles(100);
    end

    // Random traffic on every port
    bypass_rate = 5;
    strobe_period = 300;
    amplitude_mode = 1;
    window_on_max = 120;
    window_off_max = 12;
    for (int n = 0; n < 6000; n++) begin
      dr_dpd_req_t r;
      case ($urandom_range(
          0, 9
      ))
        0, 1, 2, 3, 4:
        r = lut_request(
            1'($urandom_range(
                0, 1
            )),
            $urandom_range(
                0, 7
            ),
            $urandom_range(
                0, 127
            ),
            random_entry(
                3000)
        );
        5, 6: r = struct_request(1'($urandom_range(0, 1)), random_structure(5));
        7, 8: r = commit_request(1'($urandom_range(0, 1)), 1'($urandom_range(0, 1)));
        default: r = random_request($urandom_range(0, 3));
      endcase
      requests.push_back(r);
    end
    request_rate = 50;
    drain();
    run_cycles(200);

    // Reset in mid-traffic with a commit pending, then reload
    strobe_period = 0;
    requests.push_back(commit_request(!model.active, 1));
    queue_load(!model.active, 2000, random_structure(8), 0);
    run_cycles(300);
    apply_reset(2);
    run_cycles(40);
    queue_load(1, 2000, random_structure(8), 0);
    requests.push_back(commit_request(1, 0));
    drain();
    run_cycles(400);

    expect_counts();
    $display("pairs checked %0d, swaps %0d, saturated pairs %0d, on-edges %0d", checked_pairs,
             model.swaps, model.saturated_pairs, model.edge_pairs);
    $display(
        "accepted lut %0d struct %0d commit %0d, refused lut %0d struct %0d commit %0d other %0d",
        model.accepted_count[0], model.accepted_count[1], model.accepted_count[2],
        model.refused_count[0], model.refused_count[1], model.refused_count[2],
        model.refused_count[3]);

    // The run must have exercised what it claims to test
    if (model.swaps < 10 || model.saturated_pairs == 0 || model.edge_pairs < 20 ||
        model.refused_count[0] == 0 || model.refused_count[1] == 0 ||
        model.refused_count[2] == 0 || model.refused_count[3] == 0 || checked_pairs < 10000) begin
      errors++;
      $display("ERROR coverage of the directed cases is incomplete");
    end

    if (errors == 0) $display("PASS");
    else begin
      $display("%0d errors", errors);
      $display("FAIL");
    end
    $finish;
  end

endmodule
