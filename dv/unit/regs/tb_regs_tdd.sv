// dr_regs and dr_tdd together, checked against the TDD section's rules
module tb_regs_tdd;
  import dr_pkg::*;

  localparam dr_cfg_t CFG = '{
      paths: 2,
      carriers: 4,
      generators: 6,
      pulse_taps: 255,
      branches: 8,
      lut_bins: 128,
      coeffs: 32,
      capture_depth: 8192,
      memory_depth: 16
  };
  localparam int P = CFG.paths;
  localparam int CYCLES = 40000;
  localparam int LOOKAHEAD = 554;
  localparam int SIDE_LEAD = 297;
  localparam int FRAME = 3000;
  localparam int BUILD_CYCLES = 40;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic frame_strobe = 1'b0;
  int cycle = 0;
  int errors = 0;

  always #1 clk = !clk;

  always @(posedge clk) cycle <= cycle + 1;

  // AXI4-Lite master signals
  logic awvalid = 0;
  logic awready;
  logic [17:0] awaddr = '0;
  logic wvalid = 0;
  logic wready;
  logic [31:0] wdata = '0;
  logic bvalid;
  logic bready = 0;
  logic [1:0] bresp;
  logic arvalid = 0;
  logic arready;
  logic [17:0] araddr = '0;
  logic rvalid;
  logic rready = 0;
  logic [31:0] rdata;
  logic [1:0] rresp;
  logic irq;

  dr_path_cfg_t [P-1:0] path_cfg;
  dr_duc_cfg_t [P-1:0] shadow_carriers;
  logic commit;
  logic [P-1:0] build_start;
  logic [P-1:0] build_busy;
  dr_tdd_cfg_t shadow_table;
  logic [P-1:0] shadow_path_enable;
  logic commit_armed;
  logic builds_busy;
  logic commit_take;
  logic commit_apply;
  logic timer_sync;
  logic commit_deferred;
  logic table_late;
  logic strobe_mismatch;
  logic strobe_missing;
  logic [P-1:0] dpd_req_valid;
  logic [P-1:0] dpd_req_ready;
  dr_dpd_req_t dpd_req;
  logic [P-1:0] dpd_rsp_valid;
  dr_dpd_rsp_t [P-1:0] dpd_rsp;
  logic [P-1:0][CFG.carriers-1:0] underflow = '0;
  logic [P-1:0] protect_event = '0;
  logic [P-1:0] protect_clear;
  logic [P-1:0] meter_peak_clear;
  dr_side_t [P-1:0] side;
  logic engine_req_valid;
  dr_reg_req_t engine_req;
  logic engine_rsp_valid;

  // Engine window stand-in, every access answers SLVERR a cycle later
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      engine_rsp_valid <= 1'b0;
    end else begin
      engine_rsp_valid <= engine_req_valid;
    end
  end

  dr_regs #(
      .CFG(CFG)
  ) u_regs (
      .clk               (clk),
      .rst_n             (rst_n),
      .s_axil_awvalid    (awvalid),
      .s_axil_awready    (awready),
      .s_axil_awaddr     (awaddr),
      .s_axil_wvalid     (wvalid),
      .s_axil_wready     (wready),
      .s_axil_wdata      (wdata),
      .s_axil_wstrb      (4'hF),
      .s_axil_bvalid     (bvalid),
      .s_axil_bready     (bready),
      .s_axil_bresp      (bresp),
      .s_axil_arvalid    (arvalid),
      .s_axil_arready    (arready),
      .s_axil_araddr     (araddr),
      .s_axil_rvalid     (rvalid),
      .s_axil_rready     (rready),
      .s_axil_rdata      (rdata),
      .s_axil_rresp      (rresp),
      .irq               (irq),
      .path_cfg          (path_cfg),
      .shadow_carriers   (shadow_carriers),
      .commit            (commit),
      .build_start       (build_start),
      .build_busy        (build_busy),
      .shadow_table      (shadow_table),
      .shadow_path_enable(shadow_path_enable),
      .commit_armed      (commit_armed),
      .builds_busy       (builds_busy),
      .commit_take       (commit_take),
      .commit_apply      (commit_apply),
      .timer_sync        (timer_sync),
      .commit_deferred   (commit_deferred),
      .table_late        (table_late),
      .strobe_mismatch   (strobe_mismatch),
      .strobe_missing    (strobe_missing),
      .dpd_req_valid     (dpd_req_valid),
      .dpd_req_ready     (dpd_req_ready),
      .dpd_req           (dpd_req),
      .dpd_rsp_valid     (dpd_rsp_valid),
      .dpd_rsp           (dpd_rsp),
      .reg_req_valid     (engine_req_valid),
      .reg_req_ready     (1'b1),
      .reg_req           (engine_req),
      .reg_rsp_valid     (engine_rsp_valid),
      .reg_rsp           ('{error: 1'b1, rdata: '0}),
      .event_pulse       ('0),
      .dpd_status        ('0),
      .protect           ('0),
      .pulse_valid       ('0),
      .underflow         (underflow),
      .combiner_sat      ('0),
      .cfr_dropped       ('0),
      .dpd_sat           ('0),
      .tx_sat            ('0),
      .protect_event     (protect_event),
      .meter_avg         ('0),
      .meter_peak        ('0),
      .protect_clear     (protect_clear),
      .meter_peak_clear  (meter_peak_clear)
  );

  dr_tdd #(
      .CFG(CFG)
  ) u_tdd (
      .clk               (clk),
      .rst_n             (rst_n),
      .frame_strobe      (frame_strobe),
      .shadow_table      (shadow_table),
      .shadow_path_enable(shadow_path_enable),
      .commit_armed      (commit_armed),
      .builds_busy       (builds_busy),
      .commit_take       (commit_take),
      .commit_apply      (commit_apply),
      .timer_sync        (timer_sync),
      .commit_deferred   (commit_deferred),
      .table_late        (table_late),
      .strobe_mismatch   (strobe_mismatch),
      .strobe_missing    (strobe_missing),
      .side              (side)
  );

  // Pulse builds take BUILD_CYCLES, or long_build cycles when set
  int build_left[P];
  int long_build = 0;

  always @(posedge clk) begin
    for (int p = 0; p < P; p++) begin
      if (build_start[p]) build_left[p] <= (long_build > 0) ? long_build : BUILD_CYCLES;
      else if (build_left[p] > 0) build_left[p] <= build_left[p] - 1;
    end
  end

  always_comb for (int p = 0; p < P; p++) build_busy[p] = build_left[p] > 0;

  // Actuator stand-in: refuses bank 1, answers three cycles after the request
  int rsp_wait[P];
  logic [P-1:0] rsp_refuse;
  dr_dpd_req_t last_req[P];
  int protect_clears[P];

  always @(posedge clk) begin
    for (int p = 0; p < P; p++) if (rst_n && protect_clear[p]) protect_clears[p]++;
  end

  always @(posedge clk) begin
    for (int p = 0; p < P; p++) begin
      dpd_req_ready[p] <= ($urandom_range(0, 2) != 0);
      if (dpd_req_valid[p] && dpd_req_ready[p]) begin
        rsp_wait[p] <= 3;
        rsp_refuse[p] <= dpd_req.bank;
        last_req[p] <= dpd_req;
      end else if (rsp_wait[p] > 0) begin
        rsp_wait[p] <= rsp_wait[p] - 1;
      end
    end
  end

  always_comb begin
    for (int p = 0; p < P; p++) begin
      dpd_rsp_valid[p] = rsp_wait[p] == 1;
      dpd_rsp[p].refused = rsp_refuse[p];
    end
  end

  // Register access
  task automatic axil_write(input logic [17:0] addr, input logic [31:0] data,
                            output logic [1:0] resp, output int done_cycle);
    @(negedge clk);
    awvalid = 1;
    wvalid = 1;
    awaddr = addr;
    wdata = data;
    bready = 1;
    do @(posedge clk); while (!(awready && wready));
    @(negedge clk);
    awvalid = 0;
    wvalid = 0;
    while (!bvalid) begin
      @(posedge clk);
      @(negedge clk);
    end
    resp = bresp;
    done_cycle = cycle;
    @(posedge clk);
    @(negedge clk);
    bready = 0;
  endtask

  task automatic axil_read(input logic [17:0] addr, output logic [31:0] data,
                           output logic [1:0] resp);
    @(negedge clk);
    arvalid = 1;
    araddr = addr;
    rready = 1;
    do @(posedge clk); while (!arready);
    @(negedge clk);
    arvalid = 0;
    while (!rvalid) begin
      @(posedge clk);
      @(negedge clk);
    end
    data = rdata;
    resp = rresp;
    @(posedge clk);
    @(negedge clk);
    rready = 0;
  endtask

  task automatic wr(input logic [17:0] addr, input logic [31:0] data);
    logic [1:0] resp;
    int done_cycle;
    axil_write(addr, data, resp, done_cycle);
    if (resp != 2'b00) begin
      $display("ERROR write 0x%05x answered %0d", addr, resp);
      errors++;
    end
  endtask

  task automatic expect_read(input logic [17:0] addr, input logic [31:0] value,
                             input logic [1:0] resp_expected);
    logic [31:0] data;
    logic [1:0] resp;
    axil_read(addr, data, resp);
    if (data !== value || resp !== resp_expected) begin
      $display("ERROR read 0x%05x gave 0x%08x resp %0d, expected 0x%08x resp %0d", addr,
               data, resp, value, resp_expected);
      errors++;
    end
  endtask

  // Window tables as written, and arm times as seen in STATUS
  typedef struct {
    int frame;
    int period;
    int ramp_log2;
    bit [3:0] enable;
    int start[4];
    int stop[4];
    bit [P-1:0] path_enable;
  } table_t;

  table_t shadow_model;
  int arm_cycle[$];

  task automatic write_table(input table_t t);
    wr(18'h00100, t.frame);
    wr(18'h00104, t.period);
    wr(18'h00108, t.ramp_log2);
    for (int w = 0; w < 4; w++) begin
      wr(18'h00110 + 8 * w, {t.enable[w], 9'd0, 22'(t.start[w])});
      wr(18'h00114 + 8 * w, t.stop[w]);
    end
    wr(18'h0001C, t.path_enable);
    shadow_model = t;
  endtask

  task automatic arm();
    logic [1:0] resp;
    int done_cycle;
    axil_write(18'h00008, 1, resp, done_cycle);
    // COMMIT_ARMED reads 1 from the cycle in which bvalid rose
    arm_cycle.push_back(done_cycle);
  endtask

  // Strobe schedule
  bit strobe_at[CYCLES];

  always @(posedge clk) frame_strobe <= (cycle + 1 < CYCLES) ? strobe_at[cycle+1] : 1'b0;

  // Recorded sidebands and commit events
  dr_side_t side_log[P][CYCLES];
  bit apply_log[CYCLES];
  int take_cycles[$];
  table_t take_tables[$];

  always @(posedge clk) begin
    if (rst_n && cycle < CYCLES) begin
      for (int p = 0; p < P; p++) side_log[p][cycle] = side[p];
      apply_log[cycle] = commit;
      if (commit_take) begin
        take_cycles.push_back(cycle);
        take_tables.push_back(shadow_model);
      end
    end
  end

  // Timer model, from the TDD section
  bit flag_model[P][CYCLES + LOOKAHEAD];
  int ramp_model[CYCLES + LOOKAHEAD];
  int epoch_toggle[$];
  int deferred_model;
  int late_model;
  int mismatch_model;
  int missing_model;

  function automatic bit member(table_t t, int q);
    bit in_window = 0;
    for (int w = 0; w < 4; w++) begin
      if (!t.enable[w]) continue;
      if (t.start[w] < t.stop[w] && q >= t.start[w] && q < t.stop[w]) in_window = 1;
      if (t.start[w] > t.stop[w] && (q >= t.start[w] || q < t.stop[w])) in_window = 1;
    end
    return in_window;
  endfunction

  function automatic int clamp_ramp(int r);
    return r > 8 ? 8 : r;
  endfunction

  task automatic run_model(input int first_cycle);
    bit sync = 0;
    bit live = 0;
    int c = 0;
    int q = 0;
    table_t t;
    bit armed = 0;
    int arm_index = 0;
    int busy_until = -1;
    int apply_at = -1;
    bit waiting = 0;
    bit armed_prev = 0;
    t = '{default: 0, start: '{default: 0}, stop: '{default: 0}};
    deferred_model = 0;
    late_model = 0;
    mismatch_model = 0;
    missing_model = 0;
    for (int cyc = first_cycle; cyc < CYCLES; cyc++) begin
      bit raw;
      bit strobe = strobe_at[cyc];
      bit take = 0;
      // Arm state and build activity
      if (arm_index < arm_cycle.size() && arm_cycle[arm_index] == cyc) begin
        armed = 1;
        busy_until = cyc + ((long_build_model(cyc) > 0) ? long_build_model(cyc) : BUILD_CYCLES);
        if (busy_until < cyc + 3) busy_until = cyc + 3;
        arm_index++;
      end
      if (armed && !armed_prev && sync && !waiting && c <= LOOKAHEAD) late_model++;
      armed_prev = armed;
      raw = sync && live && member(t, q);
      for (int p = 0; p < P; p++) flag_model[p][cyc + LOOKAHEAD] = raw && t.path_enable[p];
      ramp_model[cyc + LOOKAHEAD] = clamp_ramp(t.ramp_log2);
      if (!sync) begin
        if (strobe) begin
          if (armed && cyc <= busy_until) deferred_model++;
          else if (armed) begin
            take = 1;
            t = table_at(cyc);
            apply_at = cyc + 1;
          end
          c = 555;
          q = 0;
          live = 0;
          sync = t.frame >= 1024;
        end
      end else begin
        bit boundary = c == t.frame - 1;
        if (strobe && c != LOOKAHEAD) mismatch_model++;
        if (!strobe && c == LOOKAHEAD) missing_model++;
        if (boundary && armed && !waiting) begin
          if (cyc <= busy_until) deferred_model++;
          else begin
            take = 1;
            waiting = 1;
            apply_at = cyc + 555;
          end
        end
        if (strobe && c != LOOKAHEAD) begin
          c = 555;
          q = 0;
          live = 0;
        end else if (boundary) begin
          c = 0;
          q = 0;
          live = 1;
        end else begin
          c++;
          q = (q == t.period - 1) ? 0 : q + 1;
        end
        if (take) begin
          t = table_at(cyc);
          if (t.frame < 1024) begin
            sync = 0;
            live = 0;
          end
        end
      end
      // Apply: commit pulse out of dr_regs one cycle before the path's
      if (apply_at == cyc) begin
        armed = 0;
        waiting = 0;
        epoch_toggle.push_back(cyc + 1);
        if (!apply_log[cyc]) begin
          $display("ERROR no commit pulse out of dr_regs in cycle %0d", cyc);
          errors++;
        end
      end
    end
  endtask

  function automatic table_t table_at(int cyc);
    for (int i = 0; i < take_cycles.size(); i++) begin
      if (take_cycles[i] == cyc) return take_tables[i];
    end
    $display("ERROR model takes a commit in cycle %0d, the design does not", cyc);
    errors++;
    return shadow_model;
  endfunction

  int long_build_from = -1;
  int long_build_until = -1;
  int long_build_length = 0;

  function automatic int long_build_model(int cyc);
    return (cyc >= long_build_from && cyc < long_build_until) ? long_build_length : 0;
  endfunction

  int window_cycles[P];
  int ramp_cycles[P];
  int windows_seen[P];

  // Sideband model over DAC cycles
  task automatic check_sides(input int first_cycle);
    for (int p = 0; p < P; p++) begin
      bit seq = 0;
      int k = first_cycle + LOOKAHEAD;
      dr_side_t expected[];
      expected = new[CYCLES + LOOKAHEAD];
      foreach (expected[i]) expected[i] = '0;
      while (k < CYCLES + LOOKAHEAD - 300) begin
        if (flag_model[p][k] && !flag_model[p][k-1]) begin
          int k1 = k;
          int r = ramp_model[k];
          int h = (r == 0) ? 0 : (1 << (r - 1));
          while (k1 < CYCLES + LOOKAHEAD && flag_model[p][k1]) k1++;
          if (k1 - k >= 2 * h) begin
            seq = !seq;
            for (int i = k; i < k1; i++) begin
              expected[i].window = 1;
              expected[i].ramp_log2 = 4'(r);
              if (i < k + h) begin
                expected[i].ramp = DR_RAMP_UP;
                expected[i].ramp_step = 7'(i - k);
              end else if (i >= k1 - h) begin
                expected[i].ramp = DR_RAMP_DOWN;
                expected[i].ramp_step = 7'(i - (k1 - h));
              end
            end
          end
          for (int i = k; i < CYCLES + LOOKAHEAD; i++) expected[i].window_seq = seq;
          k = k1;
        end else begin
          k++;
        end
      end
      // Epoch: first DUC output with the new value is X + 9, so the timer
      // output turns at X + 8 with X one cycle after dr_regs' commit pulse
      begin
        bit epoch = 0;
        int e = 0;
        for (int cyc = first_cycle; cyc < CYCLES - 300; cyc++) begin
          dr_side_t want;
          while (e < epoch_toggle.size() && epoch_toggle[e] + 8 == cyc) begin
            epoch = !epoch;
            e++;
          end
          want = expected[cyc+SIDE_LEAD];
          want.epoch = epoch;
          if (want.window) window_cycles[p]++;
          if (want.ramp != DR_RAMP_NONE) ramp_cycles[p]++;
          if (want.window && !expected[cyc+SIDE_LEAD-1].window) windows_seen[p]++;
          if (side_log[p][cyc] !== want) begin
            if (errors < 20) begin
              $display("ERROR path %0d cycle %0d (DAC %0d) side %p expected %p", p, cyc,
                       cyc + SIDE_LEAD, side_log[p][cyc], want);
            end
            errors++;
          end
        end
      end
    end
  endtask

  // Status read helpers
  task automatic expect_events(input logic [3:0] value);
    expect_read(18'h00018, {28'd0, value}, 2'b00);
    wr(18'h00018, 32'hF);
  endtask

  logic [31:0] data;
  logic [1:0] resp;
  table_t t1;
  table_t t2;
  table_t t3;
  int first_strobe;
  int first_cycle;

  initial begin
    for (int i = 0; i < CYCLES; i++) strobe_at[i] = 0;
    repeat (5) @(posedge clk);
    rst_n = 1;
    @(posedge clk);
    first_cycle = cycle;

    // Identity and decode
    expect_read(18'h00000, 32'h44524645, 2'b00);
    expect_read(18'h00004, 32'h0000_8642, 2'b00);
    expect_read(18'h00020, 0, 2'b10);
    expect_read(18'h03000, 0, 2'b10);
    expect_read(18'h09000, 0, 2'b10);
    expect_read(18'h10000, 0, 2'b10);
    expect_read(18'h01048, 0, 2'b10);

    // Shadow read-back
    wr(18'h01010, 32'h4000_0003);
    expect_read(18'h01010, 32'h4000_0003, 2'b00);
    wr(18'h02044, 32'h1234_5678);
    expect_read(18'h02044, 32'h1234_5678, 2'b00);
    wr(18'h01054, 32'hFFFF_FFFF);
    expect_read(18'h01054, 32'h003F_FFFF, 2'b00);

    // Actuator writes, refused on bank 1 by the stand-in
    wr(18'h01090, 32'h0000_0205);
    wr(18'h01094, 32'h1111_2222);
    expect_read(18'h01090, 32'h0000_0206, 2'b00);
    wr(18'h01090, 32'h0000_1000);
    begin
      int done_cycle;
      axil_write(18'h01094, 32'h3333_4444, resp, done_cycle);
      if (resp != 2'b10) begin
        $display("ERROR refused LUT write answered %0d", resp);
        errors++;
      end
    end
    expect_read(18'h010A8, 32'h1, 2'b00);
    wr(18'h010A8, 32'h1);
    expect_read(18'h010A8, 32'h0, 2'b00);

    // Structure write and commit carry the delay registers and the bank
    wr(18'h02098, 32'h8765_4321);
    wr(18'h0209C, 32'h0FED_CBA9);
    wr(18'h020A0, 32'h0000_00A5);
    if (last_req[1].op != DR_DPD_OP_STRUCT || last_req[1].structure.enable != 8'hA5 ||
        last_req[1].structure.sample_delay != 32'h8765_4321 ||
        last_req[1].structure.bin_delay != 32'h0FED_CBA9 || last_req[1].bank != 1'b0) begin
      $display("ERROR structure request %p", last_req[1]);
      errors++;
    end
    wr(18'h020A4, 32'h0000_0002);
    if (last_req[1].op != DR_DPD_OP_COMMIT || !last_req[1].at_strobe || last_req[1].bank) begin
      $display("ERROR commit request %p", last_req[1]);
      errors++;
    end
    begin
      int done_cycle;
      axil_write(18'h020A4, 32'h0000_0001, resp, done_cycle);
      if (resp != 2'b10) begin
        $display("ERROR refused commit answered %0d", resp);
        errors++;
      end
    end
    expect_read(18'h020A8, 32'h4, 2'b00);
    expect_read(18'h010A8, 32'h0, 2'b00);
    wr(18'h02084, 32'h1);
    repeat (2) @(negedge clk);
    if (protect_clears[1] != 1 || protect_clears[0] != 0) begin
      $display("ERROR protect clear pulses %0d %0d", protect_clears[0], protect_clears[1]);
      errors++;
    end

    // Counters keep an increment in the cycle of the clearing read
    @(negedge clk);
    underflow[0][1] = 1;
    repeat (5) @(negedge clk);
    underflow[0][1] = 0;
    repeat (3) @(negedge clk);
    expect_read(18'h01104, 5, 2'b00);
    expect_read(18'h01104, 0, 2'b00);
    expect_read(18'h02104, 0, 2'b00);

    // Interrupts
    wr(18'h00014, 32'h2);
    @(negedge clk);
    protect_event[1] = 1;
    @(negedge clk);
    protect_event[1] = 0;
    repeat (3) @(negedge clk);
    if (!irq) begin
      $display("ERROR irq not raised");
      errors++;
    end
    expect_read(18'h00010, 32'h2, 2'b00);
    wr(18'h00010, 32'h2);
    expect_read(18'h00010, 32'h0, 2'b00);
    if (irq) begin
      $display("ERROR irq not cleared");
      errors++;
    end
    wr(18'h00014, 32'h0);

    // Back-to-back writes and reads
    begin
      int handshakes = 0;
      @(negedge clk);
      awvalid = 1;
      wvalid = 1;
      bready = 1;
      awaddr = 18'h00014;
      for (int i = 0; i < 16; i++) begin
        wdata = i;
        @(posedge clk);
        if (awready && wready) handshakes++;
        @(negedge clk);
      end
      awvalid = 0;
      wvalid = 0;
      repeat (3) @(negedge clk);
      bready = 0;
      if (handshakes < 15) begin
        $display("ERROR back-to-back writes took %0d of 16 cycles", handshakes);
        errors++;
      end
      handshakes = 0;
      arvalid = 1;
      rready = 1;
      araddr = 18'h00000;
      for (int i = 0; i < 16; i++) begin
        @(posedge clk);
        if (arready) handshakes++;
        @(negedge clk);
      end
      arvalid = 0;
      repeat (3) @(negedge clk);
      rready = 0;
      if (handshakes < 15) begin
        $display("ERROR back-to-back reads took %0d of 16 cycles", handshakes);
        errors++;
      end
      wr(18'h00014, 32'h0);
    end

    // Table 1, applied at the first strobe
    t1 = '{frame: FRAME, period: 1000, ramp_log2: 3, enable: 4'b0111,
           start: '{100, 950, 400, 0}, stop: '{160, 30, 405, 0}, path_enable: 2'b11};
    write_table(t1);
    arm();
    first_strobe = cycle + 200;
    for (int s = first_strobe; s < CYCLES; s += FRAME) strobe_at[s] = 1;
    wait (cycle == first_strobe + 10);
    expect_read(18'h0000C, 32'h0000_000C, 2'b00);
    if (path_cfg[0].duc.carrier[0].gain != 16'h4000) begin
      $display("ERROR active carrier gain not applied");
      errors++;
    end

    // Table 2 armed early in frame 2: taken at its boundary
    wait (cycle == first_strobe + FRAME + 700);
    t2 = '{frame: FRAME, period: 700, ramp_log2: 0, enable: 4'b0001,
           start: '{650, 0, 0, 0}, stop: '{50, 0, 0, 0}, path_enable: 2'b01};
    write_table(t2);
    arm();

    // Table 3 armed just after a boundary: late, applied one frame later
    wait (cycle == first_strobe + 3 * FRAME - 500);
    t3 = '{frame: FRAME, period: 1500, ramp_log2: 9, enable: 4'b1010,
           start: '{0, 0, 0, 1400}, stop: '{0, 300, 0, 100}, path_enable: 2'b10};
    write_table(t3);
    arm();
    expect_events(4'b0010);

    // Deferral by a long build, then taken a frame later
    wait (cycle == first_strobe + 5 * FRAME + 100);
    long_build_from = cycle;
    long_build_until = cycle + 100;
    long_build_length = FRAME;
    long_build = FRAME;
    t1.ramp_log2 = 1;
    write_table(t1);
    arm();
    long_build = 0;
    wait (cycle == first_strobe + 7 * FRAME + 100);
    expect_events(4'b0001);

    // Missing strobe, then a mismatched one
    strobe_at[first_strobe + 8 * FRAME] = 0;
    strobe_at[first_strobe + 9 * FRAME] = 0;
    strobe_at[first_strobe + 9 * FRAME - 37] = 1;
    wait (cycle == first_strobe + 9 * FRAME + 100);
    expect_events(4'b1100);

    wait (cycle == CYCLES - 1);
    run_model(first_cycle);
    check_sides(first_cycle);
    if (deferred_model != 1 || late_model != 1 || mismatch_model < 1 || missing_model < 1) begin
      $display("ERROR model event counts %0d %0d %0d %0d", deferred_model, late_model,
               mismatch_model, missing_model);
      errors++;
    end
    $display("commits taken %0d, errors %0d", take_cycles.size(), errors);
    for (int p = 0; p < P; p++) begin
      $display("path %0d: %0d windows, %0d window cycles, %0d ramp cycles", p, windows_seen[p],
               window_cycles[p], ramp_cycles[p]);
      if (windows_seen[p] < 10) begin
        $display("ERROR too few windows checked on path %0d", p);
        errors++;
      end
    end
    if (errors == 0) $display("PASS");
    else $display("FAIL");
    $finish;
  end

  // Watchdog
  initial begin
    #(4 * CYCLES + 1000);
    $display("ERROR watchdog");
    $display("FAIL");
    $finish;
  end

endmodule
