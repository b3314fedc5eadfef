// Receive window, switch point and receive register pages: dr_tdd with dr_regs_rx

package tb_rx_ctl_pkg;
  import dr_pkg::*;

  `include "dr_tdd_model.svh"

  localparam int unsigned PATHS = 4;
  localparam int SWITCH_LEAD = 556;
  localparam int signed OFFSET_MAX = 468;
  localparam int RESYNC_DELAY = 3;

  // One commit's window table and receive timing of every path
  class rx_ctl_item;
    rand int unsigned frame_length;
    rand int unsigned period_kind;
    rand int unsigned divisor;
    rand int unsigned period;
    rand int unsigned modulus;
    rand bit [DR_WINDOWS-1:0] window_enable;
    rand int unsigned start[DR_WINDOWS];
    rand int unsigned stop[DR_WINDOWS];
    rand bit all_paths;
    rand bit [PATHS-1:0] path_enable;
    rand bit [DR_RX_GUARD_W-1:0] guard_tx_rx[PATHS];
    rand bit [DR_RX_GUARD_W-1:0] guard_rx_tx[PATHS];
    rand int offset[PATHS];
    rand bit continuous[PATHS];

    constraint c_frame {
      frame_length inside {[1024 : 2600]};
      period_kind dist {
        0 := 1,
        1 := 4,
        2 := 1
      };
      divisor inside {[1 : 5]};
      if (period_kind == 0)
      period == 0;
      else
      if (period_kind == 1)
      period == frame_length / divisor;
      else
      period inside {[16 : 1200]};
      modulus == ((period == 0) ? frame_length : period);
    }

    constraint c_windows {
      foreach (start[w]) {
        start[w] <= modulus;
        stop[w] <= modulus;
      }
      window_enable dist {
        4'b0000 := 1,
        [4'b0001 : 4'b1111] := 8
      };
    }

    constraint c_paths {
      all_paths dist {
        1 := 2,
        0 := 1
      };
      all_paths -> path_enable == '1;
      foreach (offset[p]) {
        continuous[p] dist {
          0 := 5,
          1 := 1
        };
      }
    }

    // Turned off for a directed draw, because the solver picks a dist range
    // before it sees an inline equality
    constraint c_guards {
      foreach (offset[p]) {
        guard_tx_rx[p] dist {
          [ 0 :   63] := 3,
          [64 : 1023] := 1
        };
        guard_rx_tx[p] dist {
          [ 0 :   63] := 3,
          [64 : 1023] := 1
        };
      }
    }

    // Each offset value weighs the same, which makes 0 and the clamped
    // offsets rare
    constraint c_offset {
      foreach (offset[p]) {
        offset[p] dist {
          [-512 : -1] := 4,
          0 := 1,
          [1 : 468] := 4,
          [469 : 511] := 1
        };
      }
    }

    // Each range weighs the same, for rx_ctl_offsets
    constraint c_offset_ranges {
      foreach (offset[p]) {
        offset[p] dist {
          [-512 : -1] :/ 4,
          0 := 1,
          [1 : 468] :/ 4,
          [469 : 511] :/ 1
        };
      }
    }

    function dr_tdd_cfg_t tdd_table();
      dr_tdd_cfg_t value;
      value = '0;
      value.frame_length = DR_TIME_W'(frame_length);
      value.period = DR_TIME_W'(period);
      value.ramp_log2 = 4'd2;
      for (int w = 0; w < DR_WINDOWS; w++) begin
        value.window[w].enable = window_enable[w];
        value.window[w].start  = DR_TIME_W'(start[w]);
        value.window[w].stop   = DR_TIME_W'(stop[w]);
      end
      return value;
    endfunction

    function dr_rx_timing_t timing(int p);
      dr_rx_timing_t value;
      value.continuous = continuous[p];
      value.guard_tx_rx = guard_tx_rx[p];
      value.guard_rx_tx = guard_rx_tx[p];
      value.offset = DR_RX_OFFSET_W'(offset[p]);
      return value;
    endfunction
  endclass

  // Receive window and switch point of one path, from the rules of the TDD
  // section of the specification
  class rx_path_ref;
    bit live;
    bit pending;
    bit epoch;
    longint position;
    longint switch_at;
    longint live_off_at;
    int held_open;
    dr_tdd_cfg_t next_table;
    bit next_enable;
    dr_rx_timing_t next_timing;
    dr_tdd_cfg_t table_;
    bit enable;
    dr_rx_timing_t timing;

    function new();
      live = 0;
      pending = 0;
      epoch = 0;
      position = 0;
      switch_at = -1;
      live_off_at = -1;
      held_open = 0;
      table_ = '0;
      enable = 0;
      timing = '0;
    endfunction

    static function int clamp(dr_rx_timing_t timing);
      int value;
      value = int'($signed(timing.offset));
      return value > OFFSET_MAX ? OFFSET_MAX : value;
    endfunction

    function longint modulus();
      return table_.period != 0 ? longint'(table_.period) : longint'(table_.frame_length);
    endfunction

    function bit covered(longint r);
      longint m;
      m = modulus();
      for (int w = 0; w < DR_WINDOWS; w++) begin
        longint start;
        longint stop;
        longint length;
        longint extent;
        longint lo;
        if (!used(w)) continue;
        start  = table_.window[w].start;
        stop   = table_.window[w].stop;
        length = start < stop ? stop - start : stop - start + m;
        extent = length + longint'(timing.guard_tx_rx) + longint'(timing.guard_rx_tx);
        if (extent >= m) return 1;
        lo = ((start - longint'(timing.guard_rx_tx)) % m + m) % m;
        if (((r - lo) % m + m) % m < extent) return 1;
      end
      return 0;
    endfunction

    function bit used(int w);
      return enable && table_.window[w].enable && table_.window[w].start != table_.window[w].stop;
    endfunction

    function bit any_used();
      for (int w = 0; w < DR_WINDOWS; w++) if (used(w)) return 1;
      return 0;
    endfunction

    // Expected side and switch of cycle m
    function void expect_cycle(longint m, output dr_rx_side_t side, output bit rx_switch);
      side = '0;
      rx_switch = 0;
      if (m == switch_at) begin
        switch_at = -1;
        side.frame_start = 1;
        live = 1;
        position = 0;
        table_ = next_table;
        enable = next_enable;
        timing = next_timing;
        if (pending) begin
          rx_switch = 1;
          epoch = !epoch;
          pending = 0;
        end
      end else begin
        position = position == modulus() - 1 ? 0 : position + 1;
        if (m == live_off_at) begin
          if (!timing.continuous) live = 0;
          else if (live) held_open++;
        end
      end
      side.epoch  = epoch;
      side.window = live && (timing.continuous || !any_used() || !covered(position));
    endfunction

    function void boundary(longint b, dr_rx_timing_t prior, dr_tdd_cfg_t after_table,
                           bit after_enable, dr_rx_timing_t after_timing);
      if (switch_at >= 0) $error("rx_path_ref: a second switch point before the first");
      switch_at   = b + longint'(SWITCH_LEAD) + longint'(clamp(prior));
      next_table  = after_table;
      next_enable = after_enable;
      next_timing = after_timing;
    endfunction

    // A second resynchronization before the first has closed the window
    // does not move the close
    function void resync(longint t);
      if (switch_at >= t + RESYNC_DELAY) switch_at = -1;
      if (live_off_at <= t) live_off_at = t + RESYNC_DELAY;
    endfunction
  endclass
endpackage

module tb_rx_ctl;
  timeunit 1ns; timeprecision 1ps;
  import dr_pkg::*;
  import tb_unit_pkg::*;
  import tb_rx_ctl_pkg::*;

  localparam dr_cfg_t CFG = unit_cfg(PATHS, 1);
  localparam int P = CFG.paths;
  localparam int COMMITS = 36;

  // This commit has no guards on any path, which the weighted draw reaches
  // only now and then
  localparam int UNGUARDED_COMMIT = 2;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = !clk;

  // Design inputs, driven at the falling edge
  logic frame_strobe = 1'b0;
  dr_tdd_cfg_t shadow_table = '0;
  logic [P-1:0] shadow_path_enable = '0;
  logic commit_armed = 1'b0;
  logic rx_req_valid = 1'b0;
  dr_reg_req_t rx_req = '0;
  dr_rx_event_t [P-1:0] rx_events = '0;
  dr_rx_status_t [P-1:0] rx_status = '0;
  logic builds_busy = 1'b0;
  logic rx_req_ready;
  logic rx_rsp_valid;
  dr_reg_rsp_t rx_rsp;
  dr_rx_timing_t [P-1:0] rx_timing;

  `include "tb_tdd.svh"
  `include "tb_rx_pages.svh"

  // A page block built without receive chains answers every request with
  // zero and OKAY in the next cycle
  localparam dr_cfg_t CFG_NONE = unit_cfg(PATHS, 0);

  logic none_req_ready;
  logic none_rsp_valid;
  dr_reg_rsp_t none_rsp;
  dr_rx_cfg_t [P-1:0] none_cfg;
  logic none_irq;
  logic req_valid_prior = 1'b0;

  dr_regs_rx #(
      .CFG(CFG_NONE)
  ) u_regs_none (
      .clk          (clk),
      .rst_n        (rst_n),
      .req_valid    (rx_req_valid),
      .req_ready    (none_req_ready),
      .req          (rx_req),
      .rsp_valid    (none_rsp_valid),
      .rsp          (none_rsp),
      .decision_slot(decision_slot),
      .commit_armed (commit_armed),
      .builds_busy  (builds_busy),
      .commit_take  (commit_take),
      .commit_apply (commit_apply),
      .cfg          (none_cfg),
      .events       (rx_events),
      .status       (rx_status),
      .epoch        (rx_epoch),
      .irq          (none_irq)
  );

  // Reference state
  dr_tdd_model timer;
  rx_path_ref paths[P];
  dr_rx_cfg_t shadow_ref[P];
  dr_rx_cfg_t committed_ref[P];
  longint t = 0;
  int errors = 0;
  int checks = 0;
  int switches = 0;
  int negative_switches = 0;
  int resyncs = 0;
  int unguarded_switches = 0;
  int continuous_holds = 0;
  int window_cycles[P];
  bit auto_strobe = 0;
  bit take_sampled = 0;
  int mismatch_per_million = 0;
  int missing_permille = 0;
  bit accepted;
  bit answered;
  dr_reg_rsp_t answer;
  bit preset_pending = 0;
  logic [31:0] preset_value;

  // Coverage of the receive timing met at the switch points
  covergroup rx_switch_cg with function sample (
      int offset, bit continuous, bit negative_ahead, int guard
  );
    cp_offset: coverpoint offset {
      bins negative = {[-512 : -1]};
      bins zero = {0};
      bins positive = {[1 : 468]};
      bins clamped = {[469 : 511]};
    }
    cp_continuous: coverpoint continuous;
    cp_before_apply: coverpoint negative_ahead;
    cp_guard: coverpoint guard {
      bins none = {0}; bins short_guard = {[1 : 63]}; bins long_guard = {[64 : 1023]};
    }
    x_offset_continuous: cross cp_offset, cp_continuous;
  endgroup

  covergroup rx_window_cg with function sample (bit window, bit live, bit frame_start);
    cp_window: coverpoint window;
    cp_live: coverpoint live;
    cp_frame_start: coverpoint frame_start;
    x_window_live: cross cp_window, cp_live;
  endgroup

  rx_switch_cg switch_cov = new();
  rx_window_cg window_cov = new();

  function automatic void fail(string message);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", t, message);
  endfunction

  // Shadow model of one page write
  function automatic void model_write(int p, logic [7:0] offset, logic [31:0] data);
    int c;
    c = (int'(offset[5:4]) + 3) % 4;
    case (offset) inside
      8'h00: begin
        shadow_ref[p].enable = data[0];
        shadow_ref[p].timing.continuous = data[1];
        shadow_ref[p].ddc.nco_sync_enable = data[4];
        shadow_ref[p].ddc.nco_sync_path = data[7:5];
      end
      8'h04: begin
        shadow_ref[p].timing.guard_tx_rx = data[9:0];
        shadow_ref[p].timing.guard_rx_tx = data[25:16];
      end
      8'h08: shadow_ref[p].timing.offset = data[9:0];
      8'h10, 8'h20, 8'h30, 8'h40: begin
        shadow_ref[p].ddc.carrier[c].enable = data[0];
        shadow_ref[p].ddc.carrier[c].rate   = dr_rate_e'(data[2:1]);
        shadow_ref[p].ddc.carrier[c].gain   = data[31:16];
      end
      8'h14, 8'h24, 8'h34, 8'h44: shadow_ref[p].ddc.carrier[c].nco_step = data;
      8'h50: begin
        shadow_ref[p].agc.manual = data[0];
        shadow_ref[p].agc.manual_code = data[13:8];
        shadow_ref[p].agc.block_log2 = data[19:16];
        shadow_ref[p].agc.analog_latency = data[31:24];
      end
      8'h54: shadow_ref[p].agc.high_threshold = data;
      8'h58: shadow_ref[p].agc.low_threshold = data;
      8'h5C: begin
        shadow_ref[p].agc.attack_step  = data[5:0];
        shadow_ref[p].agc.release_step = data[13:8];
        shadow_ref[p].agc.quiet_blocks = data[23:16];
      end
      default: ;
    endcase
  endfunction

  // One clock cycle. Callers set the inputs of cycle t before the call. The
  // outputs are sampled at the falling edge, checked against the references,
  // and the call returns just after the rising edge that ends cycle t.
  task automatic tick();
    bit taken;
    bit applied;
    bit was_boundary;
    bit was_sync;
    longint was_count;
    bit resync;
    string slot_error;
    dr_tdd_model::timer_table_t load;
    dr_rx_timing_t prior[P];

    @(negedge clk);
    #0.1;

    // Receive side of cycle t
    begin
      for (int p = 0; p < P; p++) begin
        dr_rx_side_t expected;
        bit expected_switch;
        paths[p].expect_cycle(t, expected, expected_switch);
        checks++;
        if ((rx_side[p] !== expected || rx_switch[p] !== expected_switch) && errors < 2) begin
          $display(
              "  path %0d position %0d, M %0d, F %0d, P %0d, enable %0b, guards %0d %0d, continuous %0b, live %0b",
              p, paths[p].position, paths[p].modulus(), paths[p].table_.frame_length,
              paths[p].table_.period, paths[p].enable, paths[p].timing.guard_tx_rx,
              paths[p].timing.guard_rx_tx, paths[p].timing.continuous, paths[p].live);
          for (int w = 0; w < DR_WINDOWS; w++)
          $display(
              "  window %0d enable %0b from %0d to %0d, used %0b",
              w,
              paths[p].table_.window[w].enable,
              paths[p].table_.window[w].start,
              paths[p].table_.window[w].stop,
              paths[p].used(
                  w
              )
          );
        end
        if (rx_side[p] !== expected || rx_switch[p] !== expected_switch) begin
          fail($sformatf(
               "path %0d side w%0b e%0b f%0b switch %0b, expected w%0b e%0b f%0b switch %0b",
               p,
               rx_side[p].window,
               rx_side[p].epoch,
               rx_side[p].frame_start,
               rx_switch[p],
               expected.window,
               expected.epoch,
               expected.frame_start,
               expected_switch
               ));
        end
        if (expected_switch) begin
          switches++;
          if ($signed(paths[p].timing.offset) < 0) negative_switches++;
          if (rx_cfg[p] !== committed_ref[p])
            fail($sformatf("path %0d cfg at its switch point", p));
        end
        window_cov.sample(rx_side[p].window, paths[p].live, rx_side[p].frame_start);
        if (rx_side[p].window) window_cycles[p]++;
      end
    end

    // The block without receive chains
    if (none_req_ready !== 1'b1 || none_rsp_valid !== req_valid_prior || none_rsp !== '0 ||
        none_cfg !== '0 || none_irq !== 1'b0) begin
      fail("the page block without receive chains answered other than zero in the next cycle");
    end
    req_valid_prior = rx_req_valid;

    // Committed settings of cycle t
    for (int p = 0; p < P; p++) begin
      if (rx_cfg[p] !== committed_ref[p]) fail($sformatf("path %0d committed settings differ", p));
    end

    // Timer of cycle t
    load.table_ = shadow_table;
    load.path_enable = '0;
    load.path_enable[P-1:0] = shadow_path_enable;
    was_boundary = timer.boundary();
    was_sync = timer.sync;
    was_count = timer.count;
    for (int p = 0; p < P; p++) prior[p] = committed_ref[p].timing;
    slot_error = timer_slot_error(was_boundary, was_sync);
    if (slot_error != "") fail(slot_error);
    timer.cycle(t, block_strobe, load, taken, applied);
    if (commit_take !== taken) fail($sformatf("commit_take %0b, model %0b", commit_take, taken));
    take_sampled = commit_take;

    resync = (block_strobe && !was_sync) ||
        (block_strobe && was_sync && was_count != dr_tdd_model::LOOKAHEAD) ||
        (was_boundary && taken && load.table_.frame_length < dr_tdd_model::FRAME_MIN);

    if (taken) begin
      for (int p = 0; p < P; p++) committed_ref[p] = shadow_ref[p];
    end

    for (int p = 0; p < P; p++) begin
      if (resync) begin
        paths[p].resync(t);
      end else if (was_boundary) begin
        paths[p].boundary(t, prior[p], timer.timer_table.table_, timer.timer_table.path_enable[p],
                          committed_ref[p].timing);
        switch_cov.sample(int'($signed(prior[p].offset)), committed_ref[p].timing.continuous,
                          int'($signed(prior[p].offset)) < 0,
                          int'(committed_ref[p].timing.guard_tx_rx));
        if (committed_ref[p].timing.guard_tx_rx == 0) unguarded_switches++;
      end
      if (taken) paths[p].pending = 1;
    end
    if (resync) resyncs++;

    // Page access of cycle t
    accepted = rx_req_valid && rx_req_ready;
    answered = rx_rsp_valid;
    answer   = rx_rsp;
    if (accepted && rx_req.write) begin
      model_write(int'(rx_req.addr[10:8]), rx_req.addr[7:0], rx_req.wdata);
    end

    // Counter preset between the edges, which the flop keeps
    if (preset_pending) begin
      #0.1;
      force u_regs_rx.g_page.g_path[2].g_counter[2].g_used.u_counter.count = preset_value;
      #0.3;
      release u_regs_rx.g_page.g_path[2].g_counter[2].g_used.u_counter.count;
      preset_pending = 0;
    end

    @(posedge clk);
    #0.1;
    t++;

    // Strobes and arm of the next cycle. The timer sees the port strobe one
    // cycle later, so we drive the strobe that the model predicts for t + 1.
    if (auto_strobe) begin
      bit predicted;
      predicted = timer.sync && !block_strobe && timer.count == dr_tdd_model::LOOKAHEAD - 1;
      frame_strobe = predicted;
      if (predicted && $urandom_range(999) < missing_permille) frame_strobe = 1'b0;
      if (!predicted && timer.sync && $urandom_range(999999) < mismatch_per_million) begin
        frame_strobe = 1'b1;
      end
      if (!timer.sync && $urandom_range(1999) == 0) frame_strobe = 1'b1;
    end else begin
      frame_strobe = 1'b0;
    end
    commit_armed = timer.armed && !timer.taken_waiting();
  endtask

  // One page access through the request port, answered a cycle after it is taken
  task automatic page_access(bit write, int p, logic [7:0] offset, logic [31:0] data,
                             output logic [31:0] rdata, output bit error);
    rx_req_valid = 1'b1;
    rx_req.write = write;
    rx_req.addr  = rx_page(p, offset);
    rx_req.wdata = data;
    do tick(); while (!accepted);
    if (answered) fail("response in the cycle in which the request was taken");
    rx_req_valid = 1'b0;
    tick();
    if (!answered) fail("no response in the cycle after the request was taken");
    rdata = answer.rdata;
    error = answer.error;
  endtask

  task automatic page_write(int p, logic [7:0] offset, logic [31:0] data);
    logic [31:0] rdata;
    bit error;
    page_access(1, p, offset, data, rdata, error);
    if (error) fail($sformatf("write to path %0d offset 0x%02h answered an error", p, offset));
  endtask

  task automatic page_read(int p, logic [7:0] offset, output logic [31:0] rdata);
    bit error;
    page_access(0, p, offset, 32'h0, rdata, error);
    if (error) fail($sformatf("read of path %0d offset 0x%02h answered an error", p, offset));
  endtask

  // Writes the item's receive timing into every page
  task automatic write_timing(rx_ctl_item item);
    for (int p = 0; p < P; p++) begin
      dr_rx_timing_t timing;
      timing = item.timing(p);
      page_write(p, 8'h00, {30'h0, timing.continuous, 1'b1});
      page_write(p, 8'h04, {6'h0, timing.guard_rx_tx, 6'h0, timing.guard_tx_rx});
      page_write(p, 8'h08, {22'h0, timing.offset});
    end
  endtask

  // Register page: fields, shadow against committed, hold, counters, interrupts
  task automatic test_page();
    logic [31:0] values[P][16];
    logic [31:0] rdata;
    bit error;

    // Every field written and read back
    for (int p = 0; p < P; p++) begin
      foreach (RX_SHADOW_OFFSETS[i]) begin
        values[p][i] = $urandom();
        page_write(p, RX_SHADOW_OFFSETS[i], values[p][i]);
      end
    end
    for (int p = 0; p < P; p++) begin
      foreach (RX_SHADOW_OFFSETS[i]) begin
        page_read(p, RX_SHADOW_OFFSETS[i], rdata);
        if (rdata !== (values[p][i] & rx_field_mask(RX_SHADOW_OFFSETS[i]))) begin
          fail($sformatf(
               "path %0d offset 0x%02h reads 0x%08h, wrote 0x%08h",
               p,
               RX_SHADOW_OFFSETS[i],
               rdata,
               values[p][i]
               ));
        end
      end
    end

    // Unmapped offsets, a missing path and the reserved half of the range
    page_access(0, 0, 8'h0C, 0, rdata, error);
    if (!error) fail("offset 0x0C answered OKAY");
    page_access(1, 1, 8'h18, 32'h1, rdata, error);
    if (!error) fail("offset 0x18 answered OKAY");
    page_access(0, 2, 8'hD4, 0, rdata, error);
    if (!error) fail("offset 0xD4 answered OKAY");
    page_access(0, 0, 8'h02, 0, rdata, error);
    if (!error) fail("an unaligned offset answered OKAY");
    page_access(0, P, 8'h00, 0, rdata, error);
    if (!error) fail("the page of a missing path answered OKAY");

    // Shadow settings stay out of cfg until a commit is taken
    repeat (5) tick();
    for (int p = 0; p < P; p++) begin
      if (rx_cfg[p] !== '0) fail($sformatf("path %0d cfg changed without a commit", p));
    end

    // A first strobe takes the armed commit, and a shadow write offered in
    // that cycle waits until the apply. The strobe reaches the timer one
    // cycle after the port.
    shadow_table = '0;
    timer.arm(t);
    commit_armed = 1'b1;
    tick();
    frame_strobe = 1'b1;
    tick();
    rx_req_valid = 1'b1;
    rx_req.write = 1'b1;
    rx_req.addr  = rx_page(0, 8'h54);
    rx_req.wdata = 32'h1234_5678;
    begin
      int waited;
      bit seen_take;
      waited = 0;
      seen_take = 0;
      do begin
        tick();
        if (take_sampled) seen_take = 1;
        waited++;
      end while (!accepted && waited < 20);
      rx_req_valid = 1'b0;
      if (!seen_take) fail("the first strobe did not take the commit");
      if (waited < 3) fail($sformatf("shadow write taken %0d cycles after the take", waited));
      tick();
    end
    for (int p = 0; p < P; p++) begin
      if (rx_cfg[p].agc.high_threshold !== values[p][12]) fail("committed AGC_HIGH");
    end
    page_read(0, 8'h54, rdata);
    if (rdata !== 32'h1234_5678) fail("held write did not land in the shadow");

    // Status readback
    for (int p = 0; p < P; p++) begin
      rx_status[p].atten = 6'(p * 9 + 5);
      rx_status[p].overload = p[0];
    end
    tick();
    for (int p = 0; p < P; p++) begin
      page_read(p, 8'h80, rdata);
      if (rdata !== {22'h0, rx_side[p].epoch, p[0], 2'b00, 6'(p * 9 + 5)}) begin
        fail($sformatf("RX_STATUS of path %0d reads 0x%08h", p, rdata));
      end
    end

    // Counters and interrupt bits
    test_counters();
  endtask

  task automatic test_counters();
    int expected[P][16];
    logic [31:0] rdata;
    logic [7:0] counter_offsets[] = '{
        8'hC0,
        8'hC4,
        8'hC8,
        8'hCC,
        8'hD0,
        8'hE0,
        8'hE4,
        8'hE8,
        8'hEC,
        8'hF0,
        8'hF4,
        8'hF8,
        8'hFC
    };
    int counter_index[] = '{0, 1, 2, 3, 4, 8, 9, 10, 11, 12, 13, 14, 15};

    for (int p = 0; p < P; p++) begin
      for (int k = 0; k < 16; k++) expected[p][k] = 0;
      page_write(p, 8'h84, 32'hFFFF);
      page_write(p, 8'h88, 32'hFFFF);
      page_read(p, 8'h88, rdata);
      if (rdata !== 32'hFF1F) fail($sformatf("RX_IRQ_ENABLE reads 0x%08h", rdata));
    end
    foreach (counter_offsets[i]) begin
      for (int p = 0; p < P; p++) page_read(p, counter_offsets[i], rdata);
    end
    repeat (3) tick();
    if (rx_irq !== 1'b0) fail("irq high with no status bit");

    // Random event pulses, counted one cycle late
    for (int n = 0; n < 400; n++) begin
      for (int p = 0; p < P; p++) begin
        rx_events[p] = dr_rx_event_t'($urandom() & $urandom());
      end
      tick();
      for (int p = 0; p < P; p++) begin
        dr_rx_event_t e;
        e = rx_events[p];
        expected[p][0] += e.adc_overrange;
        expected[p][1] += e.valid_drop;
        expected[p][2] += e.attack;
        expected[p][3] += e.release_step;
        expected[p][4] += e.overload;
        for (int c = 0; c < 4; c++) begin
          expected[p][8+c] += e.fifo_drop[c];
          expected[p][12+c] += e.saturation[c];
        end
      end
    end
    rx_events = '0;
    repeat (3) tick();
    if (rx_irq !== 1'b1) fail("irq low with enabled status bits set");
    for (int p = 0; p < P; p++) begin
      foreach (counter_offsets[i]) begin
        page_read(p, counter_offsets[i], rdata);
        if (rdata !== 32'(expected[p][counter_index[i]])) begin
          fail($sformatf(
               "path %0d counter 0x%02h reads %0d, expected %0d",
               p,
               counter_offsets[i],
               rdata,
               expected[p][counter_index[i]]
               ));
        end
        page_read(p, counter_offsets[i], rdata);
        if (rdata !== 0)
          fail($sformatf("counter 0x%02h not cleared by its read", counter_offsets[i]));
      end
    end

    // W1C against a set in the same cycle: the set wins
    page_read(1, 8'h84, rdata);
    if (rdata !== 32'hFF1F) fail($sformatf("RX_IRQ_STATUS reads 0x%08h", rdata));
    rx_events[1].attack = 1'b1;
    tick();
    rx_events[1].attack = 1'b0;
    rx_req_valid = 1'b1;
    rx_req.write = 1'b1;
    rx_req.addr = rx_page(1, 8'h84);
    rx_req.wdata = 32'hFFFF;
    tick();
    if (!accepted) fail("W1C write not taken at once");
    rx_req_valid = 1'b0;
    tick();
    page_read(1, 8'h84, rdata);
    if (rdata !== 32'h0008) fail($sformatf("W1C with a set in the same cycle left 0x%08h", rdata));
    page_write(1, 8'h84, 32'h0008);
    for (int p = 0; p < P; p++) page_write(p, 8'h84, 32'hFFFF);
    repeat (3) tick();
    if (rx_irq !== 1'b0) fail("irq high after every status bit was cleared");

    // Saturation and an increment in the cycle of the clearing read
    preset_value   = 32'hFFFF_FFFE;
    preset_pending = 1;
    tick();
    rx_events[2].attack = 1'b1;
    repeat (4) tick();
    rx_events[2].attack = 1'b0;
    tick();
    page_read(2, 8'hC8, rdata);
    if (rdata !== 32'hFFFF_FFFF) fail($sformatf("saturated counter reads 0x%08h", rdata));

    // An event counted in the cycle of the read is kept for the next read
    rx_events[2].attack = 1'b1;
    tick();
    rx_events[2].attack = 1'b0;
    page_read(2, 8'hC8, rdata);
    if (rdata !== 32'd0) fail($sformatf("clearing read returns %0d", rdata));
    page_read(2, 8'hC8, rdata);
    if (rdata !== 32'd1) fail($sformatf("increment in the clearing cycle gives %0d", rdata));
  endtask

  // Receive windows and switch points over random tables and timing
  task automatic test_windows();
    rx_ctl_item item;
    bit ranges;
    item   = new();
    ranges = $test$plusargs("OFFSET_RANGES");
    item.c_offset.constraint_mode(!ranges);
    item.c_offset_ranges.constraint_mode(ranges);
    auto_strobe = 1;
    for (int n = 0; n < COMMITS; n++) begin
      int frames;
      bit drawn;
      if (n == UNGUARDED_COMMIT) begin
        item.c_guards.constraint_mode(0);
        drawn = item.randomize() with {
          foreach (guard_tx_rx[p]) guard_tx_rx[p] == 0;
          foreach (guard_rx_tx[p]) guard_rx_tx[p] == 0;
        };
        item.c_guards.constraint_mode(1);
      end else begin
        drawn = item.randomize();
      end
      if (!drawn) begin
        fail("randomize failed");
        continue;
      end
      mismatch_per_million = (n % 6 == 5) ? 300 : 0;
      missing_permille = (n % 7 == 3) ? 200 : 0;

      // Write the next commit while nothing is held
      while (timer.taken_waiting()) tick();
      write_timing(item);
      shadow_table = item.tdd_table();
      shadow_path_enable = item.path_enable;
      if (n % 9 == 8) shadow_table.frame_length = 22'd900;
      tick();
      timer.arm(t);
      commit_armed = timer.armed && !timer.taken_waiting();

      // Let it take effect and run a few frames
      begin
        int guard;
        guard = 0;
        while (timer.armed && guard < 40000) begin
          tick();
          guard++;
        end
        if (guard >= 40000 && timer.sync) fail("commit never applied");
      end
      frames = 2 + $urandom_range(2);
      repeat (frames * int'(item.frame_length) + 1100) tick();
    end
  endtask

  initial begin
    timer = new(P);
    for (int p = 0; p < P; p++) begin
      paths[p] = new();
      shadow_ref[p] = '0;
      committed_ref[p] = '0;
      window_cycles[p] = 0;
    end
    repeat (3) @(negedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    #0.1;
    test_page();
    test_windows();
    $display("checks %0d, switches %0d (%0d with a negative offset), resyncs %0d", checks,
             switches, negative_switches, resyncs);
    $display("%0d boundaries without a guard", unguarded_switches);
    for (int p = 0; p < P; p++) begin
      $display("path %0d: %0d window cycles, held open across %0d resynchronizations", p,
               window_cycles[p], paths[p].held_open);
      continuous_holds += paths[p].held_open;
    end
    if (switches < COMMITS) fail("too few receive switch points");
    if (negative_switches == 0) fail("no switch point with a negative offset");
    if (resyncs < 3) fail("too few resynchronizations");
    if (unguarded_switches == 0) fail("no switch point without a guard");
    if (continuous_holds == 0) fail("no continuous path live across a resynchronization");
    for (int p = 0; p < P; p++) begin
      if (window_cycles[p] == 0) fail($sformatf("path %0d never had its receive window open", p));
    end
    if (errors == 0) begin
      $display("PASS");
    end else begin
      $display("%0d errors", errors);
      $display("FAIL");
    end
    $finish;
  end

endmodule
