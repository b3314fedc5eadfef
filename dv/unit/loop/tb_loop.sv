// dr_loop against behavioural models of the other engine units and of the
// actuator banks, with expected sets and LUTs worked out in real arithmetic.
module tb_loop;
  import dr_pkg::*;

  localparam dr_cfg_t CFG = DR_CFG_DEFAULT;
  localparam int P = CFG.paths;
  localparam int BINS = 128;
  localparam int WATCHDOG_CYCLES = 400_000;
  localparam int UPDATE_BUDGET = 30_000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  dr_adapt_cfg_t cfg;
  logic cmd_valid;
  logic cmd_ready;
  dr_loop_cmd_t cmd;
  dr_adapt_status_t status;
  dr_path_cfg_t [P-1:0] path_cfg;
  dr_dpd_status_t [P-1:0] dpd_status;
  logic [P-1:0] protect;
  logic [P-1:0] gain_change;
  logic [P-1:0][DR_GAIN_W-1:0] gain_prev;
  logic [DR_PATH_W-1:0] obs_select;
  logic obs_select_valid;
  logic cap_req_valid;
  logic cap_req_ready;
  dr_cap_req_t cap_req;
  logic cap_rsp_valid;
  logic cap_rsp_ready;
  dr_cap_rsp_t cap_rsp;
  logic align_req_valid;
  logic align_req_ready;
  dr_align_req_t align_req;
  logic align_rsp_valid;
  logic align_rsp_ready;
  dr_align_rsp_t align_rsp;
  logic corr_req_valid;
  logic corr_req_ready;
  dr_corr_req_t corr_req;
  logic corr_rsp_valid;
  logic corr_rsp_ready;
  dr_corr_rsp_t corr_rsp;
  logic run_valid;
  logic run_ready;
  dr_solve_req_t run_req;
  logic solve_rsp_valid;
  logic solve_rsp_ready;
  dr_solve_rsp_t solve_rsp;
  logic [P-1:0] dpd_req_valid;
  logic [P-1:0] dpd_req_ready;
  dr_dpd_req_t dpd_req;
  logic [P-1:0] dpd_rsp_valid;
  dr_dpd_rsp_t [P-1:0] dpd_rsp;
  logic [P-1:0] dpd_lock;
  logic root_valid;
  dr_float_t root_value;
  logic root_done;
  dr_float_t root_inverse;

  // The loop borrows the reciprocal square root of dr_solve
  /* verilator lint_off PINCONNECTEMPTY */
  dr_solve_pivot u_root (
      .clk           (clk),
      .rst_n         (rst_n),
      .check         (root_valid),
      .pivot         (root_value),
      .floor_absolute('0),
      .fail          (),
      .out_valid     (root_done),
      .inverse       (root_inverse)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  dr_loop #(
      .CFG      (CFG),
      .dpd_req_t(dr_dpd_req_t),
      .dpd_rsp_t(dr_dpd_rsp_t)
  ) dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .cfg             (cfg),
      .cmd_valid       (cmd_valid),
      .cmd_ready       (cmd_ready),
      .cmd             (cmd),
      .status          (status),
      .path_cfg        (path_cfg),
      .dpd_status      (dpd_status),
      .protect         (protect),
      .gain_change     (gain_change),
      .gain_prev       (gain_prev),
      .obs_select      (obs_select),
      .obs_select_valid(obs_select_valid),
      .cap_req_valid   (cap_req_valid),
      .cap_req_ready   (cap_req_ready),
      .cap_req         (cap_req),
      .cap_rsp_valid   (cap_rsp_valid),
      .cap_rsp_ready   (cap_rsp_ready),
      .cap_rsp         (cap_rsp),
      .align_req_valid (align_req_valid),
      .align_req_ready (align_req_ready),
      .align_req       (align_req),
      .align_rsp_valid (align_rsp_valid),
      .align_rsp_ready (align_rsp_ready),
      .align_rsp       (align_rsp),
      .corr_req_valid  (corr_req_valid),
      .corr_req_ready  (corr_req_ready),
      .corr_req        (corr_req),
      .corr_rsp_valid  (corr_rsp_valid),
      .corr_rsp_ready  (corr_rsp_ready),
      .corr_rsp        (corr_rsp),
      .run_valid       (run_valid),
      .run_ready       (run_ready),
      .run_req         (run_req),
      .solve_rsp_valid (solve_rsp_valid),
      .solve_rsp_ready (solve_rsp_ready),
      .solve_rsp       (solve_rsp),
      .solve_cycles    (32'd1234),
      .root_valid      (root_valid),
      .root_value      (root_value),
      .root_done       (root_done),
      .root_inverse    (root_inverse),
      .dpd_req_valid   (dpd_req_valid),
      .dpd_req_ready   (dpd_req_ready),
      .dpd_req         (dpd_req),
      .dpd_rsp_valid   (dpd_rsp_valid),
      .dpd_rsp         (dpd_rsp),
      .dpd_lock        (dpd_lock)
  );

  int errors = 0;
  int cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  task automatic fail(string message);
    $display("ERROR at cycle %0d: %s", cycle, message);
    errors++;
  endtask

  // Float format helpers
  function automatic dr_float_t to_float(real value);
    logic [63:0] bits;
    int exponent;
    logic [52:0] rounded;
    if (value == 0.0) return '0;
    bits = $realtobits(value);
    exponent = int'(bits[62:52]) - 1023 + 127;
    rounded = {1'b0, bits[51:0]} + 53'(1 << 28);
    if (rounded[52]) begin
      exponent++;
      rounded = '0;
    end
    to_float.sign = bits[63];
    to_float.exponent = 8'(exponent);
    to_float.fraction = rounded[51:29];
  endfunction

  function automatic real from_float(dr_float_t value);
    logic [63:0] bits;
    if (value.exponent == '0) return 0.0;
    bits = {value.sign, 11'(int'(value.exponent) - 127 + 1023), value.fraction, 29'd0};
    return $bitstoreal(bits);
  endfunction

  // Actuator banks of every path
  logic [P-1:0] act_active;
  logic [P-1:0][1:0] act_valid;
  logic [P-1:0][1:0] act_pending;
  dr_iq_t act_lut[P][2][DR_MAX_BRANCHES][BINS];
  dr_dpd_struct_t act_struct[P][2];
  int act_requests[P];

  // The engine sees the bank status two registers late, as in the top level,
  // and the arbiter in front of the actuator sometimes holds a request back
  dr_dpd_status_t [P-1:0] status_now;
  dr_dpd_status_t [P-1:0] status_late;
  logic [P-1:0] arbiter_free;

  assign dpd_req_ready = rst_n ? arbiter_free : '0;

  always_comb begin
    for (int p = 0; p < P; p++) begin
      status_now[p].active_bank  = act_active[p];
      status_now[p].bank_valid   = act_valid[p];
      status_now[p].bank_pending = act_pending[p];
    end
  end

  always @(posedge clk) begin
    status_late <= status_now;
    dpd_status  <= status_late;
    for (int p = 0; p < P; p++) arbiter_free[p] <= ($urandom % 4) != 0;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      act_active <= '0;
      act_valid <= '0;
      act_pending <= '0;
      dpd_rsp_valid <= '0;
      dpd_rsp <= '0;
      for (int p = 0; p < P; p++) act_requests[p] <= 0;
    end else begin
      dpd_rsp_valid <= '0;
      for (int p = 0; p < P; p++) begin
        if (dpd_req_valid[p] && dpd_req_ready[p]) begin
          logic refused;
          refused = 1'b0;
          act_requests[p] <= act_requests[p] + 1;
          unique case (dpd_req.op)
            DR_DPD_OP_LUT: begin
              refused = dpd_req.bank == act_active[p] || act_pending[p][dpd_req.bank]
                  || 32'(dpd_req.branch) >= CFG.branches;
              if (!refused) begin
                act_lut[p][dpd_req.bank][dpd_req.branch][dpd_req.bin] <= dpd_req.value;
                act_valid[p][dpd_req.bank] <= 1'b0;
              end
            end
            DR_DPD_OP_STRUCT: begin
              refused = dpd_req.bank == act_active[p] || act_pending[p][dpd_req.bank];
              if (!refused) begin
                act_struct[p][dpd_req.bank] <= dpd_req.structure;
                act_valid[p][dpd_req.bank]  <= 1'b1;
              end
            end
            DR_DPD_OP_COMMIT: begin
              refused = dpd_req.bank == act_active[p] || !act_valid[p][dpd_req.bank]
                  || act_pending[p] != '0;
              if (!refused) begin
                if (dpd_req.at_strobe) act_pending[p][dpd_req.bank] <= 1'b1;
                else act_active[p] <= dpd_req.bank;
              end
            end
            default: refused = 1'b1;
          endcase
          dpd_rsp_valid[p]   <= 1'b1;
          dpd_rsp[p].refused <= refused;
        end
      end
    end
  end

  // Engine unit models
  dr_cap_status_e cap_script[$];
  real nmse_script[$];
  logic solve_fail_script[$];
  real align_magnitude = 0.8;
  real reference_energy = 2.0 ** 36;
  real dc_re[DR_COEFF_MAX];
  real dc_im[DR_COEFF_MAX];
  int corr_size;
  int captures = 0;
  int runs = 0;
  dr_float_t align_ref_gain_seen;
  logic cap_busy;
  int cap_delay;
  logic align_busy;
  logic corr_busy;
  logic solve_busy;
  int solve_index;
  logic solve_failing;
  int last_beat_cycle;

  assign cap_req_ready = rst_n && !cap_busy;
  assign align_req_ready = rst_n && !align_busy;
  assign corr_req_ready = rst_n && !corr_busy;
  assign run_ready = rst_n && !solve_busy;

  function automatic int basis_size(dr_corr_req_t basis);
    int size = 0;
    for (int k = 0; k < DR_MAX_BRANCHES; k++) begin
      if (basis.structure.enable[k]) size += int'(basis.order[k]);
    end
    return (size > DR_COEFF_MAX) ? DR_COEFF_MAX : size;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cap_busy <= 1'b0;
      cap_rsp_valid <= 1'b0;
      cap_delay <= 0;
      align_busy <= 1'b0;
      align_rsp_valid <= 1'b0;
      corr_busy <= 1'b0;
      corr_rsp_valid <= 1'b0;
      solve_busy <= 1'b0;
      solve_rsp_valid <= 1'b0;
      solve_index <= 0;
      solve_failing <= 1'b0;
    end else begin
      // Capture
      if (cap_req_valid && cap_req_ready) begin
        if (!obs_select_valid || obs_select != cap_req.path) fail("capture armed off the path");
        cap_busy  <= 1'b1;
        cap_delay <= 50;
        captures  <= captures + 1;
      end
      if (cap_busy && !cap_rsp_valid) begin
        if (cap_delay == 0) begin
          cap_rsp_valid <= 1'b1;
          cap_rsp.status <= (cap_script.size() > 0) ? cap_script.pop_front() : DR_CAP_OK;
          cap_rsp.bank <= act_active[cap_req.path];
          cap_rsp.reference_power <= 32'h100;
        end else begin
          cap_delay <= cap_delay - 1;
        end
      end
      if (cap_rsp_valid && cap_rsp_ready) begin
        cap_rsp_valid <= 1'b0;
        cap_busy <= 1'b0;
      end

      // Alignment
      if (align_req_valid && align_req_ready) begin
        align_busy <= 1'b1;
        align_ref_gain_seen <= align_req.ref_gain;
        align_rsp_valid <= 1'b1;
        align_rsp <= '0;
        align_rsp.magnitude <= to_float(align_magnitude);
      end
      if (align_rsp_valid && align_rsp_ready) begin
        align_rsp_valid <= 1'b0;
        align_busy <= 1'b0;
      end

      // Correlation, held until the test gives the NMSE of this capture
      if (corr_req_valid && corr_req_ready) begin
        corr_busy <= 1'b1;
        corr_size <= basis_size(corr_req);
        corr_rsp.size <= DR_SIZE_W'(basis_size(corr_req));
        corr_rsp.matrix_exp <= -8'sd3;
        corr_rsp.vector_exp <= 8'sd2;
      end
      if (corr_busy && !corr_rsp_valid && nmse_script.size() > 0) begin
        real nmse_now;
        nmse_now = nmse_script.pop_front();
        corr_rsp_valid <= 1'b1;
        corr_rsp.reference_energy <= DR_ENERGY_W'(longint'(reference_energy));
        corr_rsp.error_energy <= DR_ENERGY_W'(longint'(reference_energy * nmse_now));
      end
      if (corr_rsp_valid && corr_rsp_ready) begin
        corr_rsp_valid <= 1'b0;
        corr_busy <= 1'b0;
      end

      // Solve
      if (run_valid && run_ready) begin
        if (run_req.op != DR_SOLVE_RUN || int'(run_req.size) != corr_size
            || run_req.matrix_exp != -8'sd3 || run_req.vector_exp != 8'sd2
            || run_req.rho != cfg.rho || run_req.pivot_floor != cfg.pivot_floor)
          fail("run beat does not carry the correlation result and settings");
        solve_busy <= 1'b1;
        solve_index <= 0;
        solve_failing <= (solve_fail_script.size() > 0) ? solve_fail_script.pop_front() : 1'b0;
        runs <= runs + 1;
      end
      if (solve_busy && (!solve_rsp_valid || solve_rsp_ready)) begin
        if (solve_rsp_valid && (solve_rsp.last || solve_rsp.failed)) begin
          solve_rsp_valid <= 1'b0;
          solve_busy <= 1'b0;
          last_beat_cycle <= cycle;
        end else begin
          solve_rsp_valid <= 1'b1;
          solve_rsp <= '0;
          solve_rsp.index <= DR_COEFF_W'(solve_index);
          solve_rsp.failed <= solve_failing;
          solve_rsp.last <= solve_failing || solve_index == corr_size - 1;
          solve_rsp.value.re <= to_float(dc_re[solve_index]);
          solve_rsp.value.im <= to_float(dc_im[solve_index]);
          solve_index <= solve_index + 1;
        end
      end
    end
  end

  // Reference model of the sets of path 0
  real set_re [DR_COEFF_MAX];
  real set_im [DR_COEFF_MAX];
  real good_re[DR_COEFF_MAX];
  real good_im[DR_COEFF_MAX];

  function automatic logic near(real value, real want, real tolerance);
    return (value - want <= tolerance) && (want - value <= tolerance);
  endfunction

  function automatic int lut_code(real value);
    real scaled;
    int  magnitude;
    scaled = value * 16384.0;
    magnitude = int'($floor(((scaled < 0.0) ? -scaled : scaled) + 0.5));
    if (scaled >= 0.0) return (magnitude > 32767) ? 32767 : magnitude;
    return (magnitude > 32768) ? -32768 : -magnitude;
  endfunction

  task automatic set_identity(dr_corr_req_t basis);
    for (int t = 0; t < DR_COEFF_MAX; t++) begin
      set_re[t] = 0.0;
      set_im[t] = 0.0;
    end
    if (basis.structure.enable[0] && basis.order[0] != 0) set_re[0] = 1.0;
  endtask

  task automatic check_luts(int path, dr_corr_req_t basis, string what);
    int bank;
    int offset;
    int bad;
    bank = int'(act_active[path]);
    bad  = 0;
    if (act_struct[path][bank] != basis.structure) fail({what, ": structure"});
    offset = 0;
    for (int k = 0; k < CFG.branches; k++) begin
      if (basis.structure.enable[k]) begin
        for (int b = 0; b < BINS; b++) begin
          real r;
          real acc_re;
          real acc_im;
          real power;
          int  want_i;
          int  want_q;
          r = (real'(b) + 0.5) / 128.0;
          acc_re = 0.0;
          acc_im = 0.0;
          power = 1.0;
          for (int p = 0; p < int'(basis.order[k]); p++) begin
            if (offset + p < DR_COEFF_MAX) begin
              acc_re += set_re[offset+p] * power;
              acc_im += set_im[offset+p] * power;
            end
            power *= r;
          end
          want_i = lut_code(acc_re);
          want_q = lut_code(acc_im);
          if ((int'(act_lut[path][bank][k][b].i) - want_i > 1)
              || (want_i - int'(act_lut[path][bank][k][b].i) > 1)
              || (int'(act_lut[path][bank][k][b].q) - want_q > 1)
              || (want_q - int'(act_lut[path][bank][k][b].q) > 1)) begin
            if (bad < 4)
              $display(
                  "  %s: branch %0d bin %0d got (%0d, %0d) want (%0d, %0d)",
                  what,
                  k,
                  b,
                  int'(act_lut[path][bank][k][b].i),
                  int'(act_lut[path][bank][k][b].q),
                  want_i,
                  want_q
              );
            bad++;
          end
        end
        offset += int'(basis.order[k]);
      end
    end
    if (bad != 0) fail($sformatf("%s: %0d LUT entries off", what, bad));
  endtask

  // Event log
  dr_adapt_event_t events_seen;
  int iter_done_count;
  int commit_cycle;

  always @(posedge clk) begin
    if (rst_n) begin
      events_seen = events_seen | status.event_pulse;
      if (status.event_pulse.iter_done) iter_done_count++;
      if (status.event_pulse != '0 && status.event_path != 0) fail("event on an idle path");
      if (dpd_rsp_valid[0] && dpd_req.op == DR_DPD_OP_COMMIT) commit_cycle = cycle;
      if ($test$plusargs("trace") && status.event_pulse != '0)
        $display("%0d event %b", cycle, status.event_pulse);
      if ($test$plusargs("trace") && dpd_rsp_valid[0] && dpd_req.op == DR_DPD_OP_COMMIT)
        $display("%0d commit bank %0d", cycle, dpd_req.bank);
      if ($test$plusargs("trace") && cmd_valid && cmd_ready)
        $display("%0d cmd %0d idx %0d", cycle, cmd.op, cmd.index);
    end
  end

  task automatic wait_cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  // A checkpoint is the loop waiting for the correlation of its next
  // capture, so the active LUTs hold the set that this capture will judge
  task automatic checkpoint();
    int guard = 0;
    while (!(corr_busy && !corr_rsp_valid && nmse_script.size() == 0) && guard < WATCHDOG_CYCLES)
    begin
      @(posedge clk);
      guard++;
    end
    if (guard >= WATCHDOG_CYCLES) begin
      fail("loop did not reach its next correlation");
      $display("FAIL");
      $fatal(1);
    end
  endtask

  task automatic step(real nmse_value);
    nmse_script.push_back(nmse_value);
    while (nmse_script.size() != 0) @(posedge clk);
    checkpoint();
  endtask

  task automatic add_update(int terms);
    for (int t = 0; t < terms; t++) begin
      good_re[t] = set_re[t];
      good_im[t] = set_im[t];
      set_re[t] += 0.5 * dc_re[t];
      set_im[t] += 0.5 * dc_im[t];
    end
  endtask

  // No capture may be armed between a gain change and its rescale
  task automatic wait_rescale(real ref_gain, string what);
    int guard = 0;
    int armed;
    armed = captures;
    while (!near(
        from_float(status.ref_gain[0]), ref_gain, 1.0e-5
    ) && guard < WATCHDOG_CYCLES) begin
      @(posedge clk);
      guard++;
    end
    if (guard >= WATCHDOG_CYCLES) fail({what, ": no rescale"});
    if (captures != armed) fail({what, ": capture armed before the rescale"});
  endtask

  // Gain commit on one path, with the old gain beside it for one cycle
  task automatic change_gain(int path, logic [DR_GAIN_W-1:0] gain_new,
                             logic [DR_GAIN_W-1:0] gain_old);
    gain_prev[path] = gain_old;
    path_cfg[path].txout.gain = gain_new;
    gain_change[path] = 1'b1;
    @(posedge clk);
    gain_change[path] = 1'b0;
  endtask

  task automatic send_command(dr_loop_cmd_e op, int index, real value_re, real value_im);
    @(posedge clk);
    cmd_valid <= 1'b1;
    cmd.op <= op;
    cmd.path <= '0;
    cmd.index <= DR_COEFF_W'(index);
    cmd.value.re <= to_float(value_re);
    cmd.value.im <= to_float(value_im);
    do @(posedge clk); while (!cmd_ready);
    cmd_valid <= 1'b0;
  endtask

  dr_corr_req_t basis0;
  dr_corr_req_t basis32;
  int captures_before;
  int requests_at_refusal;

  initial begin
    cfg = '0;
    cmd_valid = 1'b0;
    cmd = '0;
    path_cfg = '0;
    protect = '0;
    gain_change = '0;
    gain_prev = '0;
    events_seen = '0;
    iter_done_count = 0;

    basis0 = '0;
    basis0.structure.enable = 8'b0000_0011;
    basis0.order[0] = 4'd4;
    basis0.order[1] = 4'd2;
    basis0.structure.sample_delay[1] = 4'd1;
    basis0.structure.bin_delay[1] = 4'd2;

    cfg.loop_enable = 1'b1;
    cfg.path_enable = 8'h01;
    cfg.step = to_float(0.5);
    cfg.rho = to_float(1.0e-6);
    cfg.pivot_floor = to_float(1.0e-9);
    cfg.nmse_margin = to_float(1.5);
    cfg.nmse_ceiling = to_float(0.1);
    cfg.nmse_target = to_float(1.0e-3);
    cfg.cap_length_log2 = 4'd13;
    cfg.cap_retries = 4'd2;
    cfg.switch_settle = 16'd20;
    cfg.converge_count = 8'd2;
    cfg.track_interval = 32'd5000;
    cfg.basis[0] = basis0;
    path_cfg[0].enable = 1'b1;
    path_cfg[0].dpd_enable = 1'b1;
    path_cfg[0].txout.gain = 16'h4000;
    for (int t = 0; t < DR_COEFF_MAX; t++) begin
      dc_re[t] = 0.02 * real'((t % 5) - 2);
      dc_im[t] = 0.01 * real'((t % 3) - 1);
    end

    wait_cycles(5);
    rst_n = 1'b1;

    // Identity load before the first capture
    set_identity(basis0);
    checkpoint();
    check_luts(0, basis0, "identity");
    if (act_active[0] != 1'b1) fail("identity not committed to bank 1");
    if (from_float(align_ref_gain_seen) != 0.0) fail("first alignment must run with ref_gain zero");

    // The identity is the last good set: its NMSE is refreshed and the update goes ahead
    step(0.01);
    add_update(6);
    check_luts(0, basis0, "first update");
    if (!events_seen.iter_done) fail("no iteration done event");
    if (!status.newer[0] || !status.good_valid[0]) fail("status after the first update");
    if (from_float(status.ref_gain[0]) != from_float(to_float(0.8)))
      fail("G_ref not fixed from |g|");
    if (!near(from_float(status.nmse[0]), 0.01, 1.0e-6)) fail("PATH_NMSE");
    if (status.iter_cycles == 0) fail("iter_cycles not measured");
    if (commit_cycle - last_beat_cycle > UPDATE_BUDGET) fail("update budget");
    $display("update, regeneration and commit of 6 terms: %0d cycles",
             commit_cycle - last_beat_cycle);

    // Worse than the margin allows: roll back to the identity
    events_seen = '0;
    step(0.05);
    if (!events_seen.diverged || !events_seen.rolled_back) fail("no rollback events");
    if (events_seen.iter_done) fail("an update was made from a diverged capture");
    for (int t = 0; t < 6; t++) begin
      set_re[t] = good_re[t];
      set_im[t] = good_im[t];
    end
    check_luts(0, basis0, "rollback");
    if (status.newer[0]) fail("newer after rollback");
    if (from_float(align_ref_gain_seen) != from_float(to_float(0.8))) fail("ref_gain not sent");

    // The restored last good set measures worse than its record, as after a
    // PA drift: its record is refreshed and the update goes ahead
    events_seen = '0;
    step(0.05);
    add_update(6);
    if (events_seen.diverged || events_seen.rolled_back) fail("second rollback onto the last good set");
    if (!events_seen.iter_done) fail("no update from the refreshed last good set");
    if (!near(from_float(status.nmse[0]), 0.05, 1.0e-6)) fail("last good record not refreshed");
    check_luts(0, basis0, "update from the refreshed last good set");

    // Two iterations below target converge the path
    events_seen = '0;
    step(0.0009);
    add_update(6);
    check_luts(0, basis0, "second update");
    step(0.0005);
    add_update(6);
    check_luts(0, basis0, "third update");
    if (!events_seen.converged || !status.converged[0]) fail("path did not converge");

    // A newer set worse than the margin allows but still below the target
    // is kept, because near the floor the NMSE spreads between captures
    events_seen = '0;
    step(0.0009);
    add_update(6);
    if (events_seen.diverged || events_seen.rolled_back) fail("set below the target rolled back");
    if (!events_seen.iter_done) fail("no update from a set below the target");
    check_luts(0, basis0, "update from a set below the target");

    // Solve failure makes no update
    events_seen = '0;
    solve_fail_script.push_back(1'b1);
    step(0.0004);
    if (!events_seen.solve_failed || events_seen.iter_done) fail("solve failure handling");
    check_luts(0, basis0, "after solve failure");

    // Gain change rescales G_ref by old over new gain between iterations
    change_gain(0, 16'h2000, 16'h4000);
    step(0.0004);
    add_update(6);
    check_luts(0, basis0, "update across a gain change");
    if (!near(from_float(status.ref_gain[0]), 1.6, 1.0e-5)) fail("G_ref after a gain change");

    // The first judgement after a rescale accepts a newer set that the margin
    // would roll back
    events_seen = '0;
    nmse_script.push_back(0.05);
    add_update(6);
    while (nmse_script.size() != 0) @(posedge clk);
    while (!cap_busy) @(posedge clk);
    if (events_seen.diverged || !events_seen.iter_done) fail("first judgement after a rescale");

    // A gain change rejects the running capture, and the visit ends without a retry
    events_seen = '0;
    cap_script.push_back(DR_CAP_GAIN_CHANGE);
    change_gain(0, 16'h1000, 16'h2000);
    wait_rescale(3.2, "a capture rejected at a gain change");
    if (!events_seen.cap_rejected || events_seen.retries_exhausted)
      fail("reject events at a gain change");
    if (events_seen.diverged || events_seen.identity_reload || events_seen.iter_done)
      fail("a capture rejected at a gain change was judged");
    if (status.last_reject != DR_CAP_GAIN_CHANGE) fail("last reject after a gain change");
    checkpoint();
    if (from_float(align_ref_gain_seen) != from_float(status.ref_gain[0]))
      fail("capture after a gain change not aligned with the rescaled G_ref");
    check_luts(0, basis0, "update before a gain change");

    // A capture accepted after a gain commit is not judged either
    nmse_script.push_back(0.0004);
    add_update(6);
    while (nmse_script.size() != 0) @(posedge clk);
    while (!cap_busy) @(posedge clk);
    events_seen = '0;
    change_gain(0, 16'h0800, 16'h1000);
    wait_rescale(6.4, "a capture accepted after a gain change");
    if (events_seen != '0) fail("events from a capture accepted after a gain change");
    checkpoint();
    if (from_float(align_ref_gain_seen) != from_float(status.ref_gain[0]))
      fail("capture after a second gain change not aligned with the rescaled G_ref");

    // A gain change before the arm ends the visit with no capture
    nmse_script.push_back(0.0004);
    add_update(6);
    while (nmse_script.size() != 0) @(posedge clk);
    while (status.phase != DR_PHASE_SETTLE) @(posedge clk);
    change_gain(0, 16'h2000, 16'h0800);
    wait_rescale(1.6, "a gain change during the settle step");
    checkpoint();
    check_luts(0, basis0, "update across three gain changes");

    // Rejected captures with retries, then a good one
    events_seen = '0;
    cap_script.push_back(DR_CAP_OVERRANGE);
    cap_script.push_back(DR_CAP_OVERRANGE);
    cap_script.push_back(DR_CAP_LOW_POWER);
    step(0.0004);
    add_update(6);
    if (!events_seen.cap_rejected || !events_seen.retries_exhausted) fail("retry events");
    if (status.last_reject != DR_CAP_LOW_POWER) fail("last reject status");
    check_luts(0, basis0, "update after rejected captures");

    // Software set, taken after the iteration in flight
    for (int t = 0; t < 6; t++) begin
      send_command(DR_LOOP_CMD_COEFF, t, 0.1 * real'(t + 1) * ((t == 0) ? 9.0 : 1.0),
                   -0.05 * real'(t));
    end
    send_command(DR_LOOP_CMD_APPLY, 0, 0.0, 0.0);
    step(0.0004);
    for (int t = 0; t < 6; t++) begin
      set_re[t] = 0.1 * real'(t + 1) * ((t == 0) ? 9.0 : 1.0);
      set_im[t] = -0.05 * real'(t);
    end
    check_luts(0, basis0, "software set");
    if (status.newer[0]) fail("software set counted as newer");

    // Last good set above the ceiling reloads the identity
    events_seen = '0;
    step(2.0);
    if (!events_seen.identity_reload) fail("no identity reload");
    set_identity(basis0);
    check_luts(0, basis0, "identity reload");

    // The identity above the ceiling is accepted, and so is a rollback onto it
    events_seen = '0;
    step(0.2);
    add_update(6);
    if (events_seen.identity_reload || !events_seen.iter_done)
      fail("identity above the ceiling not solved");
    check_luts(0, basis0, "update from an identity above the ceiling");
    events_seen = '0;
    step(0.5);
    if (!events_seen.rolled_back) fail("no rollback onto the identity");
    set_identity(basis0);
    check_luts(0, basis0, "rollback onto the identity");
    events_seen = '0;
    step(0.2);
    add_update(6);
    if (events_seen.identity_reload) fail("identity reloaded over itself after a rollback");
    if (!events_seen.iter_done) fail("no update from the identity after a rollback");
    check_luts(0, basis0, "update after a rollback onto the identity");

    // One update, then a structure change to 32 terms remaps both sets
    step(0.01);
    add_update(6);
    check_luts(0, basis0, "update before the structure change");
    basis32 = '0;
    basis32.structure.enable = 8'hFF;
    for (int k = 0; k < DR_MAX_BRANCHES; k++) begin
      basis32.order[k] = 4'd4;
      basis32.structure.sample_delay[k] = 4'(k);
      basis32.structure.bin_delay[k] = 4'(7 - k);
    end
    cfg.basis[0] = basis32;
    step(0.005);
    add_update(6);
    for (int t = 31; t >= 4; t--) begin
      set_re[t] = (t < 6) ? set_re[t] : 0.0;
      set_im[t] = (t < 6) ? set_im[t] : 0.0;
    end
    check_luts(0, basis32, "remapped set");
    step(0.004);
    add_update(DR_COEFF_MAX);
    check_luts(0, basis32, "update on 32 terms");
    if (commit_cycle - last_beat_cycle > UPDATE_BUDGET) fail("update budget on 32 terms");
    $display("update, regeneration and commit of 32 terms: %0d cycles (budget %0d)",
             commit_cycle - last_beat_cycle, UPDATE_BUDGET);
    $display("ITER_CYCLES of that iteration: %0d", status.iter_cycles);

    // Converge, then trip protection while the newer set is active
    step(0.0005);
    add_update(DR_COEFF_MAX);
    events_seen = '0;
    nmse_script.push_back(0.0004);
    while (!events_seen.iter_done) @(posedge clk);
    add_update(DR_COEFF_MAX);
    while (status.busy) @(posedge clk);
    if (!status.converged[0] || !status.newer[0])
      fail("expected a converged path with a newer set");
    check_luts(0, basis32, "converged update");
    events_seen = '0;
    protect[0]  = 1'b1;
    wait_cycles(5);
    while (status.busy || dpd_lock[0]) @(posedge clk);
    if (!events_seen.diverged || !events_seen.rolled_back) fail("no rollback on protection");
    for (int t = 0; t < DR_COEFF_MAX; t++) begin
      set_re[t] = good_re[t];
      set_im[t] = good_im[t];
    end
    check_luts(0, basis32, "rollback on protection");
    begin
      captures_before = captures;
      wait_cycles(8000);
      if (captures != captures_before) fail("a protected path was captured");
    end

    // A pending bank keeps the path out, a software swap makes the loop reload
    act_pending[0][~act_active[0]] = 1'b1;
    wait_cycles(3);
    protect[0] = 1'b0;
    begin
      captures_before = captures;
      wait_cycles(8000);
      if (captures != captures_before) fail("a path with a pending bank was captured");
    end
    act_pending[0] = '0;
    act_active[0]  = ~act_active[0];
    checkpoint();
    check_luts(0, basis32, "reload after a software swap");

    // A refused LUT write abandons the update load
    events_seen = '0;
    nmse_script.push_back(0.0004);
    @(negedge clk);
    while (!dpd_lock[0]) @(negedge clk);
    requests_at_refusal = act_requests[0] + 3;
    while (act_requests[0] < requests_at_refusal) @(negedge clk);
    act_pending[0][~act_active[0]] = 1'b1;
    while (!(dpd_rsp_valid[0] && dpd_rsp[0].refused)) @(negedge clk);
    act_pending[0] = '0;
    requests_at_refusal = act_requests[0];
    while (dpd_lock[0]) @(negedge clk);
    if (act_requests[0] != requests_at_refusal) fail("requests after a refused response");
    if (events_seen.iter_done) fail("update made from a refused load");
    checkpoint();
    check_luts(0, basis32, "reload after a refused load");

    // A bank made pending as the load starts abandons it before any request
    events_seen = '0;
    nmse_script.push_back(0.0004);
    @(negedge clk);
    while (!dpd_lock[0]) @(negedge clk);
    act_pending[0][~act_active[0]] = 1'b1;
    requests_at_refusal = act_requests[0];
    while (dpd_lock[0]) @(negedge clk);
    if (act_requests[0] != requests_at_refusal) fail("requests to a path with a pending bank");
    if (events_seen.iter_done) fail("update made while a bank was pending");
    act_pending[0] = '0;
    act_active[0]  = ~act_active[0];
    checkpoint();
    check_luts(0, basis32, "reload after a pending bank");

    // Software set beyond the LUT range saturates every part
    for (int t = 0; t < DR_COEFF_MAX; t++) begin
      set_re[t] = 0.0;
      set_im[t] = 0.0;
    end
    set_re[0]  = 3.0;
    set_re[1]  = 3.0;
    set_im[0]  = -3.0;
    set_im[1]  = -3.0;
    set_re[4]  = 4.0;
    set_im[4]  = -4.0;
    set_re[8]  = 200.0;
    set_im[8]  = -200.0;
    set_re[12] = 2.5;
    set_im[12] = -6.0;
    for (int t = 0; t < DR_COEFF_MAX; t++) send_command(DR_LOOP_CMD_COEFF, t, set_re[t], set_im[t]);
    send_command(DR_LOOP_CMD_APPLY, 0, 0.0, 0.0);
    step(0.0004);
    check_luts(0, basis32, "saturated software set");

    // A cut to zero gain clears G_ref and keeps the path out until the gain returns
    align_magnitude = 0.9;
    change_gain(0, 16'h0000, 16'h2000);
    nmse_script.push_back(0.0004);
    wait_rescale(0.0, "a cut to zero gain");
    captures_before = captures;
    wait_cycles(8000);
    if (captures != captures_before) fail("a path at zero gain was captured");
    change_gain(0, 16'h2000, 16'h0000);
    checkpoint();
    if (from_float(align_ref_gain_seen) != 0.0) fail("alignment after the gain returned");
    if (from_float(status.ref_gain[0]) != from_float(to_float(0.9)))
      fail("G_ref not measured again after the gain returned");

    // A G_ref written at zero gain holds through the next gain commit
    change_gain(0, 16'h0000, 16'h2000);
    nmse_script.push_back(0.0004);
    wait_rescale(0.0, "a second cut to zero gain");
    send_command(DR_LOOP_CMD_REF_GAIN, 0, 1.75, 0.0);
    change_gain(0, 16'h4000, 16'h0000);
    checkpoint();
    if (from_float(status.ref_gain[0]) != from_float(to_float(1.75)))
      fail("G_ref written at zero gain was not kept");
    if (from_float(align_ref_gain_seen) != from_float(to_float(1.75)))
      fail("G_ref written at zero gain was not used");

    // The switch stays on the path until a visit cut by the loop enable has ended
    events_seen = '0;
    cfg.loop_enable = 1'b0;
    nmse_script.push_back(0.0004);
    @(negedge clk);
    while (status.busy) begin
      if (!obs_select_valid) fail("obs_select_valid low during a visit");
      @(negedge clk);
    end
    if (!obs_select_valid) fail("obs_select_valid low in the first idle cycle");
    @(negedge clk);
    if (obs_select_valid) fail("obs_select_valid high after the visit ended");
    if (events_seen.iter_done) fail("update loaded with the loop enable clear");
    begin
      captures_before = captures;
      wait_cycles(2000);
      if (captures != captures_before || obs_select_valid) fail("visit with the loop enable clear");
    end

    // Clearing an enable during a housekeeping load does not cut the visit short
    for (int pass = 0; pass < 2; pass++) begin
      cfg.path_enable = 8'h00;
      cfg.loop_enable = 1'b1;
      wait_cycles(20);
      while (status.busy) @(posedge clk);
      cfg.path_enable = 8'h01;
      @(negedge clk);
      while (!(status.phase == DR_PHASE_SETTLE && dpd_lock[0])) @(negedge clk);
      events_seen = '0;
      captures_before = captures;
      if (pass == 0) cfg.loop_enable = 1'b0;
      else cfg.path_enable = 8'h00;
      while (!corr_busy) begin
        if (!status.busy) begin
          fail($sformatf("pass %0d: visit ended in housekeeping", pass));
          break;
        end
        @(negedge clk);
      end
      if (captures != captures_before + 1) fail($sformatf("pass %0d: no capture", pass));
      nmse_script.push_back(0.0004);
      while (status.busy) @(posedge clk);
      if (events_seen.iter_done) fail($sformatf("pass %0d: update with an enable clear", pass));
      $display("pass %0d: captures %0d, solves %0d", pass, captures - captures_before, runs);
    end

    if (errors == 0) $display("PASS");
    else begin
      $display("FAIL");
      $fatal(1);
    end
    $finish;
  end

  initial begin
    repeat (20 * WATCHDOG_CYCLES) @(posedge clk);
    $display("watchdog");
    $display("FAIL");
    $fatal(1);
  end

endmodule
