// dr_regs and dr_tdd together, against dr_tdd_model and dr_regs_model

// The register map and its model without the rest of the top-level testbench
package tb_regs_tdd_pkg;
  import dr_pkg::*;

  `include "dr_reg_map.svh"
  `include "dr_regs_model.svh"
endpackage

module tb_regs_tdd;
  import dr_pkg::*;
  import dr_model_pkg::dr_tdd_model;
  import tb_regs_tdd_pkg::dr_regs_model;
  import tb_regs_tdd_pkg::dr_reg_map;
  import tb_unit_pkg::unit_cfg;

  localparam dr_cfg_t CFG = unit_cfg(2, 0);
  localparam int P = CFG.paths;
  localparam int CYCLES = 150000;
  localparam int SIDE_LEAD = 1 + DR_LAT_DUC_TO_DAC;
  localparam int FRAME = 3000;
  localparam int BUILD_CYCLES = 40;
  localparam int BUILD_SEEN = 4;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int errors = 0;

  always #1 clk = !clk;

  // Stand-ins driven below
  logic [P-1:0] build_busy;
  logic [P-1:0] dpd_req_ready;
  logic [P-1:0] dpd_rsp_valid;
  dr_dpd_rsp_t [P-1:0] dpd_rsp;
  logic [P-1:0][CFG.carriers-1:0] underflow = '0;
  logic [P-1:0] protect_event = '0;
  logic rx_req_ready = 1'b1;
  logic rx_rsp_valid;
  dr_reg_rsp_t rx_rsp = '{error: 1'b1, rdata: '0};
  dr_rx_timing_t [P-1:0] rx_timing = '0;

  `include "tb_regs_core.svh"

  // Receive page stand-in, every access answers SLVERR a cycle later
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) rx_rsp_valid <= 1'b0;
    else rx_rsp_valid <= rx_req_valid;
  end

  // Pulse builds as dr_path makes them: the path registers build_start, the
  // builder is busy from that copy for build_cycles more cycles, and the
  // path registers the busy flag on its way back
  int build_left[P];
  int build_length[P];
  int build_cycles = BUILD_CYCLES;
  logic [P-1:0] start_copy;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_copy <= '0;
      build_busy <= '0;
      for (int p = 0; p < P; p++) build_left[p] <= 0;
    end else begin
      for (int p = 0; p < P; p++) begin
        start_copy[p] <= build_start[p];
        if (build_start[p]) build_length[p] <= build_cycles;
        if (start_copy[p]) build_left[p] <= build_length[p];
        else if (build_left[p] > 0) build_left[p] <= build_left[p] - 1;
        build_busy[p] <= start_copy[p] || build_left[p] > 0;
      end
    end
  end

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

  // Reference models
  typedef dr_tdd_model::timer_table_t timer_table_t;

  dr_tdd_model tdd = new(P);
  dr_regs_model regs = new(
      P, dr_reg_map::build_value(P, CFG.carriers, CFG.generators, CFG.branches)
  );
  timer_table_t shadow_table_model = '{table_: '0, path_enable: '0};

  // Register reads against dr_regs_model. Bits outside the fields read zero,
  // so the whole word is compared wherever the model predicts any of it.
  task automatic check_read(input logic [17:0] addr);
    bit [31:0] expected;
    bit [31:0] mask;
    regs.predict_read(addr, expected, mask);
    if (mask == 0) begin
      $display("ERROR no prediction for 0x%05x", addr);
      errors++;
    end
    expect_read(addr, expected, regs.response(addr));
  endtask

  task automatic write_model(input logic [17:0] addr, input logic [31:0] data);
    wr(addr, data);
    regs.write(addr, data);
  endtask

  // Window table writes, mirrored into the model's shadow field by field
  task automatic write_table(input timer_table_t t);
    wr(18'h00100, 32'(t.table_.frame_length));
    shadow_table_model.table_.frame_length = t.table_.frame_length;
    wr(18'h00104, 32'(t.table_.period));
    shadow_table_model.table_.period = t.table_.period;
    wr(18'h00108, 32'(t.table_.ramp_log2));
    shadow_table_model.table_.ramp_log2 = t.table_.ramp_log2;
    for (int w = 0; w < DR_WINDOWS; w++) begin
      wr(18'h00110 + 8 * w, {t.table_.window[w].enable, 9'd0, t.table_.window[w].start});
      shadow_table_model.table_.window[w].enable = t.table_.window[w].enable;
      shadow_table_model.table_.window[w].start = t.table_.window[w].start;
      wr(18'h00114 + 8 * w, 32'(t.table_.window[w].stop));
      shadow_table_model.table_.window[w].stop = t.table_.window[w].stop;
    end
    wr(18'h0001C, 32'(t.path_enable));
    shadow_table_model.path_enable = t.path_enable;
  endtask

  function automatic timer_table_t make_table(int frame, int period, int ramp_log2,
                                              bit [3:0] enable, int start[4], int stop[4],
                                              bit [P-1:0] path_enable);
    timer_table_t t;
    t = '{table_: '0, path_enable: '0};
    t.table_.frame_length = DR_TIME_W'(frame);
    t.table_.period = DR_TIME_W'(period);
    t.table_.ramp_log2 = 4'(ramp_log2);
    for (int w = 0; w < DR_WINDOWS; w++) begin
      t.table_.window[w].enable = enable[w];
      t.table_.window[w].start = DR_TIME_W'(start[w]);
      t.table_.window[w].stop = DR_TIME_W'(stop[w]);
    end
    t.path_enable = DR_MAX_PATHS'(path_enable);
    return t;
  endfunction

  // Arm with stand-in builds of build_length cycles. COMMIT_ARMED reads 1 from
  // the cycle in which bvalid rose and dr_regs raises build_start in that
  // cycle. The decision sees the build busy for build_length + 4 cycles from
  // there: two registers to the builder, one back and one into builds_busy.
  task automatic arm(input int build_length, input int expected_arm = -1);
    logic [1:0] resp;
    int done_cycle;
    build_cycles = build_length;
    axil_write(18'h00008, 1, resp, done_cycle);
    if (expected_arm >= 0 && done_cycle != expected_arm) begin
      $display("ERROR arm read 1 from cycle %0d, expected %0d", done_cycle, expected_arm);
      errors++;
    end
    regs.write(18'h00008, 1);
    tdd.arm(done_cycle);
    tdd.start_build(done_cycle, build_length + BUILD_SEEN);
    build_cycles = BUILD_CYCLES;
    if (resp != 2'b00) begin
      $display("ERROR arm write answered %0d", resp);
      errors++;
    end
  endtask

  // Arm so that the stand-in build is busy up to the coming decision cycle
  // plus offset. On an idle bus the write handshakes in the cycle after this
  // task starts it, and bvalid rises two cycles after the handshake.
  task automatic arm_near_decision(input int offset);
    int arm_cycle;
    int decision;
    @(negedge clk);
    arm_cycle = cycle + 3;
    decision = cycle + int'(tdd.timer_table.table_.frame_length) - 1 - int'(tdd.count);
    arm(decision + offset + 1 - BUILD_SEEN - arm_cycle, arm_cycle);
  endtask

  // A build request placed a few cycles before a decision
  class near_request;
    rand int unsigned lead;
    rand int unsigned length;
    rand bit carrier;
    rand int unsigned path;
    rand bit [15:0] gain;

    constraint c_lead {lead inside {[1 : 8]};}
    constraint c_length {
      length dist {
        [0 : 4] :/ 1,
        [5 : 60] :/ 1
      };
    }
    constraint c_path {path < P;}
  endclass

  // The request write takes effect lead cycles before the coming decision,
  // so the decision sees it in cycle D with D - w = lead. A carrier write
  // needs the commit armed, so the arm goes first and its own build ends
  // long before the decision.
  task automatic request_before_decision(input near_request r);
    int decision;
    int done_cycle;
    logic [1:0] resp;
    logic [17:0] addr;
    logic [31:0] data;
    @(negedge clk);
    decision = cycle + int'(tdd.timer_table.table_.frame_length) - 1 - int'(tdd.count);
    if (r.carrier) arm(BUILD_CYCLES);
    while (cycle + 2 < decision - int'(r.lead)) @(negedge clk);
    if (cycle + 2 != decision - int'(r.lead)) begin
      $display("ERROR request for lead %0d started late", r.lead);
      errors++;
    end
    build_cycles = int'(r.length);
    if (r.carrier) begin
      addr = 18'h01010 + 18'h01000 * 18'(r.path);
      data = {r.gain, 16'h0001};
    end else begin
      addr = 18'h00008;
      data = 32'h1;
    end
    model_request_cycle = decision - int'(r.lead) + 1;
    model_request_arm = !r.carrier;
    model_request_length = int'(r.length) + BUILD_SEEN;
    axil_write(addr, data, resp, done_cycle);
    regs.write(addr, data);
    build_cycles = BUILD_CYCLES;
    if (done_cycle != model_request_cycle || resp != 2'b00) begin
      $display("ERROR request for lead %0d answered %0d in cycle %0d, expected cycle %0d", r.lead,
               resp, done_cycle, model_request_cycle);
      errors++;
    end
  endtask

  // A near-decision request reaches the models before they step its cycle
  int model_request_cycle = -1;
  bit model_request_arm;
  int model_request_length;

  // Strobe schedule. strobe_at marks the cycles in which the timer sees a
  // strobe, so the port is driven one cycle earlier.
  bit strobe_at[CYCLES];

  always @(posedge clk) frame_strobe <= (cycle + 2 < CYCLES) ? strobe_at[cycle+2] : 1'b0;

  // Model steps and per-cycle checks
  bit stepping = 0;
  int window_cycles[P];
  int ramp_cycles[P];
  int windows_seen[P];
  bit window_previous[P];
  int side_errors = 0;

  always @(posedge clk) begin
    if (stepping) begin
      bit taken;
      bit applied;
      string slot_error;
      if (cycle == model_request_cycle) begin
        if (model_request_arm) tdd.arm(cycle);
        tdd.start_build(cycle, model_request_length);
      end
      slot_error = timer_slot_error(tdd.boundary(), tdd.sync);
      if (slot_error != "") begin
        $display("ERROR cycle %0d %s", cycle, slot_error);
        errors++;
      end
      tdd.cycle(cycle, block_strobe, shadow_table_model, taken, applied);
      if (applied) regs.commit_applied();

      // dr_regs pulses commit one cycle before the paths apply it
      if (commit_take !== taken || commit !== (tdd.apply_cycle == cycle + 1)) begin
        $display("ERROR cycle %0d commit_take %b commit %b, model %b %b", cycle, commit_take,
                 commit, taken, tdd.apply_cycle == cycle + 1);
        errors++;
      end

      for (int p = 0; p < P; p++) begin
        dr_side_t want;
        want = tdd.sideband(p, cycle + SIDE_LEAD);
        if (want.window) window_cycles[p]++;
        if (want.ramp != DR_RAMP_NONE) ramp_cycles[p]++;
        if (want.window && !window_previous[p]) windows_seen[p]++;
        window_previous[p] = want.window;
        if (side[p] !== want) begin
          if (side_errors < 20) begin
            $display("ERROR path %0d cycle %0d (DAC %0d) side %p expected %p", p, cycle,
                     cycle + SIDE_LEAD, side[p], want);
          end
          side_errors++;
          errors++;
        end
      end
    end
  end

  // EVENT_STATUS against the model, then cleared. intended names the events
  // the stimulus was built to cause, so a lost case fails too.
  task automatic check_events(input bit [3:0] intended);
    if (tdd.events != intended) begin
      $display("ERROR model events %b, the stimulus aims at %b", tdd.events, intended);
      errors++;
    end
    expect_read(18'h00018, {28'd0, tdd.events}, 2'b00);
    wr(18'h00018, 32'hF);
    tdd.clear_events(4'hF);
  endtask

  // BUILD_BUSY counts a build from the request until its flag is back
  task automatic check_status();
    expect_read(18'h0000C, {20'd0, 8'(build_busy | build_start | start_copy), tdd.status()}, 2'b00);
  endtask

  logic [1:0] resp;
  timer_table_t t1;
  timer_table_t t2;
  timer_table_t t3;
  int first_strobe;
  int deferrals_intended;

  initial begin
    for (int i = 0; i < CYCLES; i++) strobe_at[i] = 0;
    regs.adapt_built = 0;
    regs.capture_built = 0;
    repeat (5) @(posedge clk);
    rst_n = 1;
    @(posedge clk);
    @(negedge clk);
    stepping = 1;

    // Identity and decode
    check_read(18'h00000);
    check_read(18'h00004);
    check_read(18'h00020);
    check_read(18'h03000);
    check_read(18'h09000);
    check_read(18'h10000);
    check_read(18'h01048);

    // Shadow read-back
    write_model(18'h01010, 32'h4000_0003);
    check_read(18'h01010);
    write_model(18'h02044, 32'h1234_5678);
    check_read(18'h02044);
    write_model(18'h01054, 32'hFFFF_FFFF);
    check_read(18'h01054);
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
    t1 = make_table(FRAME, 1000, 3, 4'b0111, '{100, 950, 400, 0}, '{160, 30, 405, 0}, 2'b11);
    write_table(t1);
    arm(BUILD_CYCLES);
    check_read(18'h00008);
    first_strobe = cycle + 200;
    for (int s = first_strobe; s < CYCLES; s += FRAME) strobe_at[s] = 1;
    wait (cycle == first_strobe + 10);
    check_status();
    check_read(18'h00008);
    if (path_cfg[0].duc.carrier[0].gain != 16'h4000) begin
      $display("ERROR active carrier gain not applied");
      errors++;
    end

    // Table 2 armed early in frame 2: taken at its boundary
    wait (cycle == first_strobe + FRAME + 700);
    t2 = make_table(FRAME, 700, 0, 4'b0001, '{650, 0, 0, 0}, '{50, 0, 0, 0}, 2'b01);
    write_table(t2);
    arm(BUILD_CYCLES);
    check_status();
    wait (cycle == first_strobe + 2 * FRAME - 300);
    check_status();

    // Table 3 armed just after a boundary: late, applied one frame later
    wait (cycle == first_strobe + 3 * FRAME - 500);
    t3 = make_table(FRAME, 1500, 9, 4'b1010, '{0, 0, 0, 1400}, '{0, 300, 0, 100}, 2'b10);
    write_table(t3);
    arm(BUILD_CYCLES);
    check_events(4'b0010);

    // Deferral by a long build, then taken a frame later
    wait (cycle == first_strobe + 5 * FRAME + 100);
    t1.table_.ramp_log2 = 1;
    write_table(t1);
    arm(FRAME);
    wait (cycle == first_strobe + 6 * FRAME - 300);
    check_status();
    wait (cycle == first_strobe + 7 * FRAME + 100);
    check_events(4'b0001);

    // Missing strobe, then a mismatched one that sets the phase from then on
    strobe_at[first_strobe+8*FRAME] = 0;
    for (int s = first_strobe + 9 * FRAME; s < CYCLES; s += FRAME) begin
      strobe_at[s] = 0;
      strobe_at[s-37] = 1;
    end
    wait (cycle == first_strobe + 9 * FRAME + 100);
    check_events(4'b1100);

    // Deferral edge: a build busy in the decision cycle defers the commit,
    // one that ends in the cycle before lets it through
    wait (cycle == first_strobe + 9 * FRAME + 200);
    write_table(t2);
    arm_near_decision(0);
    wait (cycle == first_strobe + 11 * FRAME + 100);
    check_events(4'b0001);
    t2.table_.ramp_log2 = 2;
    write_table(t2);
    arm_near_decision(-1);
    wait (cycle == first_strobe + 12 * FRAME + 100);
    check_events(4'b0000);
    check_status();

    // Arms and carrier writes in each of the last cycles before a decision.
    // Up to four cycles before it the request must defer the commit whatever
    // the build length, because its busy flag cannot have come back yet.
    deferrals_intended = 0;
    for (int lead_wanted = 1; lead_wanted <= 8; lead_wanted++) begin
      for (int kind = 0; kind < 2; kind++) begin
        near_request r;
        int frame_index;
        bit deferred;
        frame_index = 13 + 2 * ((lead_wanted - 1) * 2 + kind);
        r = new();
        if (!r.randomize() with {
              lead == lead_wanted;
              carrier == (kind == 1);
            }) begin
          $display("ERROR randomize near_request");
          errors++;
        end
        wait (cycle == first_strobe + frame_index * FRAME + 300);
        request_before_decision(r);
        wait (cycle == first_strobe + (frame_index + 2) * FRAME + 100);
        deferred = tdd.events[0];
        if (deferred) deferrals_intended++;
        $display("lead %0d %s build %0d: %s", r.lead, r.carrier ? "carrier" : "arm", r.length,
                 deferred ? "deferred" : "taken");
        if (r.lead <= BUILD_SEEN && !deferred) begin
          $display("ERROR a request %0d cycles before the decision did not defer it", r.lead);
          errors++;
        end
        if (tdd.decisions.size() == 0 || !tdd.decisions[$].taken || tdd.armed) begin
          $display("ERROR commit of lead %0d not taken by the following boundary", r.lead);
          errors++;
        end
        check_events({3'b000, deferred});
        check_status();
      end
    end
    if (deferrals_intended < 8) begin
      $display("ERROR only %0d near-decision requests deferred", deferrals_intended);
      errors++;
    end

    wait (cycle == CYCLES - 1);
    if (tdd.deferrals != 2 + deferrals_intended || tdd.late_arms != 1 || tdd.mismatches < 1 ||
        tdd.missing_strobes < 1) begin
      $display("ERROR model event counts %0d %0d %0d %0d", tdd.deferrals, tdd.late_arms,
               tdd.mismatches, tdd.missing_strobes);
      errors++;
    end
    $display("commits applied %0d, errors %0d", tdd.commits_applied, errors);
    for (int p = 0; p < P; p++) begin
      $display("path %0d: %0d windows, %0d window cycles, %0d ramp cycles", p, windows_seen[p],
               window_cycles[p], ramp_cycles[p]);
      if (windows_seen[p] < 10) begin
        $display("ERROR too few windows checked on path %0d", p);
        errors++;
      end
    end
    if (errors == 0) $display("PASS");
    else begin
      $display("FAIL");
      $fatal(1, "%0d errors", errors);
    end
    $finish;
  end

  // Watchdog
  initial begin
    #(4 * CYCLES + 1000);
    $display("ERROR watchdog");
    $display("FAIL");
    $fatal(1, "watchdog");
  end

endmodule
