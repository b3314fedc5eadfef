// TDD timer and per-path sideband generator.
// One timer serves every path, and its input register holds the port strobe
// for every other unit as well. It locks to the first strobe, then counts the
// frame position of the pair that reaches the DAC LOOKAHEAD cycles later and
// checks each later strobe against that prediction. Window membership is
// computed at that far position, delayed through a FLAG_SPAN-cycle flag line
// per path, and the near end of the line turns flag edges into window, ramp
// and sequence fields, so a ramp-down can start before the window closes.
module dr_tdd
  import dr_pkg::*;
#(
    parameter dr_cfg_t CFG = DR_CFG_DEFAULT
) (
    input  logic clk,
    input  logic rst_n,
    input  logic frame_strobe,
    output logic frame_strobe_q,

    // Commit control
    input  dr_tdd_cfg_t                 shadow_table,
    input  logic        [CFG.paths-1:0] shadow_path_enable,
    input  logic                        commit_armed,
    input  logic                        builds_busy,
    output logic                        decision_slot,
    output logic                        commit_take,
    output logic                        commit_apply,
    output logic                        timer_sync,

    // Events, one-cycle pulses
    output logic commit_deferred,
    output logic table_late,
    output logic strobe_mismatch,
    output logic strobe_missing,

    output dr_side_t [CFG.paths-1:0] side,

    // Receive side, in ADC time
    input  dr_rx_timing_t [CFG.paths-1:0] rx_timing,
    output dr_rx_side_t   [CFG.paths-1:0] rx_side,
    output logic          [CFG.paths-1:0] rx_switch
);

  localparam int unsigned RAMP_LOG2_MAX = 8;
  localparam int unsigned FLAG_SPAN = 2 ** RAMP_LOG2_MAX;
  localparam int unsigned LOOKAHEAD = FLAG_SPAN + DR_LAT_DUC_TO_DAC + 2;
  localparam int unsigned FRAME_MIN = 1024;
  localparam int unsigned SPAN_W = $clog2(FLAG_SPAN + 1);
  localparam int unsigned STEP_W = $bits(side[0].ramp_step);
  localparam int unsigned LOG2_W = $bits(side[0].ramp_log2);
  // The DUC output uses a new NCO step 9 cycles after its commit pulse, and
  // the epoch turns with it. The apply pulse leads the commit pulse by two.
  localparam int unsigned EPOCH_LAG = 9;
  localparam int unsigned EPOCH_DELAY = EPOCH_LAG - 2;
  localparam int unsigned EPOCH_W = $clog2(EPOCH_DELAY + 1);

  typedef logic [DR_TIME_W-1:0] time_t;

  typedef enum logic [2:0] {
    NEAR_IDLE,
    NEAR_UP,
    NEAR_FLAT,
    NEAR_DOWN,
    NEAR_SKIP
  } near_state_e;

  // Far table
  dr_tdd_cfg_t table_q;
  logic [CFG.paths-1:0] path_enable_q;
  logic [LOG2_W-1:0] shadow_ramp_log2;
  logic shadow_frame_ok;
  logic frame_ok;

  // Timer
  logic sync_q;
  logic live_q;
  time_t look_count;
  time_t period_count;
  logic boundary_q;
  logic predicted_q;
  logic waiting_q;
  logic [$clog2(LOOKAHEAD)-1:0] apply_count;
  logic armed_prev;

  logic first_strobe;
  logic decide;
  logic take_sync;
  logic take_first;
  logic load_table;
  logic resync;
  logic look_wrap;
  logic period_wrap;
  time_t look_next;
  logic boundary_next;

  assign shadow_ramp_log2 = (shadow_table.ramp_log2 > LOG2_W'(RAMP_LOG2_MAX)) ?
      LOG2_W'(RAMP_LOG2_MAX) : shadow_table.ramp_log2;
  assign shadow_frame_ok = shadow_table.frame_length >= time_t'(FRAME_MIN);
  assign frame_ok = table_q.frame_length >= time_t'(FRAME_MIN);

  // Strobe input register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_strobe_q <= 1'b0;
    end else begin
      frame_strobe_q <= frame_strobe;
    end
  end

  // Commit decision. The slot comes from flops only, so that dr_regs_rx can
  // form its own copy of the take without a path through this unit.
  assign first_strobe = frame_strobe_q && !sync_q;
  assign decision_slot = boundary_q || first_strobe;
  assign decide = decision_slot && commit_armed;
  assign take_sync = boundary_q && decide && !builds_busy;
  assign take_first = first_strobe && decide && !builds_busy;
  assign load_table = take_sync || take_first;
  assign commit_take = load_table;
  assign commit_deferred = decide && builds_busy;
  assign commit_apply = take_first || (waiting_q && apply_count == '0);

  // Strobe check
  assign resync = frame_strobe_q && sync_q && !predicted_q;
  assign strobe_mismatch = resync;
  assign strobe_missing = predicted_q && !frame_strobe_q;
  assign table_late = commit_armed && !armed_prev && sync_q && !waiting_q &&
      look_count <= time_t'(LOOKAHEAD);

  assign look_wrap = look_count == table_q.frame_length - 1'b1;
  assign period_wrap = look_wrap || period_count == table_q.period - 1'b1;

  always_comb begin
    look_next = look_wrap ? '0 : look_count + 1'b1;
    if (resync || first_strobe) begin
      look_next = time_t'(LOOKAHEAD + 1);
    end
  end

  always_comb begin
    boundary_next = 1'b0;
    if (first_strobe) begin
      boundary_next = 1'b0;
    end else if (sync_q) begin
      boundary_next = look_next == table_q.frame_length - 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_q <= '0;
      path_enable_q <= '0;
    end else if (load_table) begin
      table_q <= shadow_table;
      table_q.ramp_log2 <= shadow_ramp_log2;
      path_enable_q <= shadow_path_enable;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sync_q <= 1'b0;
      live_q <= 1'b0;
      look_count <= '0;
      period_count <= '0;
      boundary_q <= 1'b0;
      predicted_q <= 1'b0;
      armed_prev <= 1'b0;
    end else begin
      armed_prev <= commit_armed;

      if (first_strobe) begin
        sync_q <= take_first ? shadow_frame_ok : frame_ok;
        live_q <= 1'b0;
        look_count <= look_next;
        period_count <= '0;
        boundary_q <= 1'b0;
        predicted_q <= 1'b0;
      end else if (sync_q) begin
        look_count   <= look_next;
        period_count <= period_wrap ? '0 : period_count + 1'b1;
        boundary_q   <= boundary_next;
        predicted_q  <= look_next == time_t'(LOOKAHEAD);

        if (resync) begin
          live_q <= 1'b0;
          period_count <= '0;
        end else if (boundary_q) begin
          live_q <= 1'b1;
        end

        // A table with too short a frame leaves the timer unsynchronized
        if (take_sync && !shadow_frame_ok) begin
          sync_q <= 1'b0;
          live_q <= 1'b0;
          boundary_q <= 1'b0;
          predicted_q <= 1'b0;
        end
      end
    end
  end

  // Apply countdown
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      waiting_q   <= 1'b0;
      apply_count <= '0;
    end else if (take_sync) begin
      waiting_q   <= 1'b1;
      apply_count <= ($clog2(LOOKAHEAD))'(LOOKAHEAD - 1);
    end else if (waiting_q) begin
      apply_count <= apply_count - 1'b1;
      if (apply_count == '0) begin
        waiting_q <= 1'b0;
      end
    end
  end

  assign timer_sync = sync_q;

  // Far flags
  logic raw_window;
  logic [DR_WINDOWS-1:0] member;

  always_comb begin
    for (int w = 0; w < DR_WINDOWS; w++) begin
      if (table_q.window[w].start < table_q.window[w].stop) begin
        member[w] = period_count >= table_q.window[w].start &&
            period_count < table_q.window[w].stop;
      end else if (table_q.window[w].start > table_q.window[w].stop) begin
        member[w] = period_count >= table_q.window[w].start ||
            period_count < table_q.window[w].stop;
      end else begin
        member[w] = 1'b0;
      end
      member[w] = member[w] && table_q.window[w].enable;
    end
  end

  assign raw_window = sync_q && live_q && |member;

  // Flag line, bit j holds the flag j cycles after the near end
  logic [CFG.paths-1:0][FLAG_SPAN-1:0] flags;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flags <= '0;
    end else begin
      for (int p = 0; p < CFG.paths; p++) begin
        flags[p] <= {raw_window && path_enable_q[p], flags[p][FLAG_SPAN-1:1]};
      end
    end
  end

  // Near ramp length follows the far table by the line length
  logic [LOG2_W-1:0] near_ramp_log2;
  logic [LOG2_W-1:0] pending_ramp_log2;
  logic [SPAN_W-1:0] near_count;
  logic near_pending;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      near_ramp_log2 <= '0;
      pending_ramp_log2 <= '0;
      near_count <= '0;
      near_pending <= 1'b0;
    end else begin
      if (load_table) begin
        pending_ramp_log2 <= shadow_ramp_log2;
        near_count <= SPAN_W'(FLAG_SPAN - 1);
        near_pending <= 1'b1;
      end else if (near_pending) begin
        near_count <= near_count - 1'b1;
        if (near_count == '0) begin
          near_ramp_log2 <= pending_ramp_log2;
          near_pending   <= 1'b0;
        end
      end
    end
  end

  // Admission mask covers the first two ramps of a window
  logic [SPAN_W-1:0] admit_span;
  logic [FLAG_SPAN-1:0] admit_mask;

  assign admit_span = (near_ramp_log2 == '0) ? '0 : SPAN_W'(1) << near_ramp_log2;

  always_comb begin
    for (int j = 0; j < FLAG_SPAN; j++) begin
      admit_mask[j] = SPAN_W'(j) < admit_span;
    end
  end

  // Sideband epoch
  logic epoch_q;
  logic epoch_pending;
  logic [EPOCH_W-1:0] epoch_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      epoch_q <= 1'b0;
      epoch_pending <= 1'b0;
      epoch_count <= '0;
    end else begin
      if (commit_apply) begin
        epoch_pending <= 1'b1;
        epoch_count   <= EPOCH_W'(EPOCH_DELAY);
      end else if (epoch_pending) begin
        epoch_count <= epoch_count - 1'b1;
        if (epoch_count == '0) begin
          epoch_q <= !epoch_q;
          epoch_pending <= 1'b0;
        end
      end
    end
  end

  // Near end, one state machine per path
  for (genvar p = 0; p < CFG.paths; p++) begin : g_near
    near_state_e state_q;
    near_state_e state_next;
    logic prev_flag;
    logic [STEP_W-1:0] step_q;
    logic [STEP_W-1:0] step_next;
    logic [LOG2_W-1:0] log2_q;
    logic [LOG2_W-1:0] log2_next;
    logic seq_q;
    logic seq_next;
    logic [STEP_W:0] half;
    logic [STEP_W:0] half_next;
    logic admitted;
    logic rising;
    logic down_start;

    assign rising = flags[p][0] && !prev_flag;
    assign admitted = &(flags[p] | ~admit_mask);
    assign half = (log2_q == '0) ? '0 : (STEP_W + 1)'(1) << (log2_q - 1'b1);
    assign half_next = (near_ramp_log2 == '0) ? '0 : (STEP_W + 1)'(1) << (near_ramp_log2 - 1'b1);
    assign down_start = half != '0 && !flags[p][half[SPAN_W-2:0]];

    always_comb begin
      state_next = state_q;
      step_next  = '0;
      log2_next  = log2_q;
      seq_next   = seq_q;

      unique case (state_q)
        NEAR_IDLE: begin
          if (rising && admitted) begin
            seq_next   = !seq_q;
            log2_next  = near_ramp_log2;
            state_next = (half_next != '0) ? NEAR_UP : NEAR_FLAT;
          end else if (rising) begin
            state_next = NEAR_SKIP;
          end
        end
        NEAR_UP: begin
          if ((STEP_W + 1)'(step_q) + 1'b1 < half) begin
            step_next = step_q + 1'b1;
          end else begin
            state_next = down_start ? NEAR_DOWN : NEAR_FLAT;
          end
        end
        NEAR_FLAT: begin
          if (!flags[p][0]) begin
            state_next = NEAR_IDLE;
          end else if (down_start) begin
            state_next = NEAR_DOWN;
          end
        end
        NEAR_DOWN: begin
          if (!flags[p][0]) begin
            state_next = NEAR_IDLE;
          end else begin
            step_next = step_q + 1'b1;
          end
        end
        NEAR_SKIP: begin
          if (!flags[p][0]) begin
            state_next = NEAR_IDLE;
          end
        end
        default: state_next = NEAR_IDLE;
      endcase
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        state_q <= NEAR_IDLE;
        prev_flag <= 1'b0;
        step_q <= '0;
        log2_q <= '0;
        seq_q <= 1'b0;
      end else begin
        state_q <= state_next;
        prev_flag <= flags[p][0];
        step_q <= step_next;
        log2_q <= log2_next;
        seq_q <= seq_next;
      end
    end

    // Sideband register
    logic in_window;

    assign in_window = state_next == NEAR_UP || state_next == NEAR_FLAT || state_next == NEAR_DOWN;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        side[p] <= '0;
      end else begin
        side[p].window <= in_window;
        side[p].window_seq <= seq_next;
        side[p].epoch <= epoch_q;
        side[p].ramp <= (state_next == NEAR_UP) ? DR_RAMP_UP :
            (state_next == NEAR_DOWN) ? DR_RAMP_DOWN : DR_RAMP_NONE;
        side[p].ramp_log2 <= in_window ? log2_next : '0;
        side[p].ramp_step <= step_next;
      end
    end
  end

  // Receive windows and switch points
  if (CFG.rx_chains != 0) begin : g_rx
    logic rx_resync;

    assign rx_resync = first_strobe || resync || (take_sync && !shadow_frame_ok);

    dr_tdd_rx #(
        .CFG(CFG)
    ) u_rx (
        .clk        (clk),
        .rst_n      (rst_n),
        .boundary   (boundary_q),
        .resync     (rx_resync),
        .take       (load_table),
        .timer_table(table_q),
        .path_enable(path_enable_q),
        .timing     (rx_timing),
        .rx_side    (rx_side),
        .rx_switch  (rx_switch)
    );
  end else begin : g_no_rx
    assign rx_side   = '0;
    assign rx_switch = '0;

    logic unused_rx;
    assign unused_rx = ^rx_timing;
  end

  // The near end takes ramp_log2 from its own pending copy
  logic unused;
  assign unused = ^table_q.ramp_log2;

`ifndef SYNTHESIS
  a_strobe_registered :
  assert property (@(posedge clk) disable iff (!rst_n) frame_strobe |=> frame_strobe_q);

  // Timer invariants
  a_take_once :
  assert property (@(posedge clk) disable iff (!rst_n) commit_take |=> !commit_take);

  a_apply_after_take :
  assert property (@(posedge clk) disable iff (!rst_n) take_sync |=> ##(LOOKAHEAD-1) commit_apply);

  a_count_in_frame :
  assert property (@(posedge clk) disable iff (!rst_n)
      sync_q |-> look_count < table_q.frame_length);

  // Ramps lie inside the window, so a window closes only after its last
  // down-ramp step, or from a flat stretch when it has no ramp
  for (genvar p = 0; p < CFG.paths; p++) begin : g_near_check
    a_close_after_down :
    assert property (@(posedge clk) disable iff (!rst_n)
        g_near[p].state_q == NEAR_DOWN &&
        (STEP_W + 1)'(g_near[p].step_q) + 1'b1 == g_near[p].half |-> !flags[p][0]);

    a_no_early_close :
    assert property (@(posedge clk) disable iff (!rst_n)
        (g_near[p].state_q == NEAR_UP || g_near[p].state_q == NEAR_FLAT) &&
        g_near[p].half != '0 |-> flags[p][0]);

    a_ramp_in_window :
    assert property (@(posedge clk) disable iff (!rst_n)
        side[p].ramp != DR_RAMP_NONE |-> side[p].window);
  end
`endif

endmodule
