// Receive window and switch point of every path, in ADC time.
// Each timer boundary starts a countdown per path that ends at the ADC frame
// boundary of the predicted strobe, shifted by the path's offset. There the
// path's period count restarts and a precomputed copy of its guarded windows
// takes effect. A shared pipeline keeps that copy up to date, one window per
// cycle, from the timer table and the committed receive timing.
module dr_tdd_rx
  import dr_pkg::*;
#(
    parameter dr_cfg_t CFG = DR_CFG_DEFAULT
) (
    input logic clk,
    input logic rst_n,

    // Timer events and table
    input logic                          boundary,
    input logic                          resync,
    input logic                          take,
    input dr_tdd_cfg_t                   timer_table,
    input logic          [CFG.paths-1:0] path_enable,
    input dr_rx_timing_t [CFG.paths-1:0] timing,

    output dr_rx_side_t [CFG.paths-1:0] rx_side,
    output logic        [CFG.paths-1:0] rx_switch
);

  // The switch point of boundary B is cycle B + SWITCH_LEAD + offset. The
  // countdown starts one cycle after B and the side leaves two stages later.
  localparam int unsigned SWITCH_LEAD = 556;
  localparam int unsigned COUNT_BASE = SWITCH_LEAD - 4;
  localparam int signed OFFSET_MAX = 468;
  localparam int unsigned COUNT_W = 11;
  localparam int unsigned WINDOW_W = $clog2(DR_WINDOWS);

  typedef logic [DR_TIME_W-1:0] time_t;
  typedef logic signed [DR_TIME_W+1:0] wide_t;

  typedef struct packed {
    logic  used;
    logic  full;
    logic  wraps;
    time_t start;
    time_t stop;
  } guarded_t;

  // Registered timer events
  logic boundary_q;
  logic resync_q;
  logic take_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      boundary_q <= 1'b0;
      resync_q <= 1'b0;
      take_q <= 1'b0;
    end else begin
      boundary_q <= boundary;
      resync_q <= resync;
      take_q <= take;
    end
  end

  // Shared window stages
  logic [WINDOW_W-1:0] index_q;
  logic [WINDOW_W-1:0] index1_q;
  logic [WINDOW_W-1:0] index2_q;
  time_t modulus;
  time_t modulus1_q;
  time_t modulus2_q;
  time_t start1_q;
  time_t start2_q;
  wide_t diff1_q;
  wide_t length2_q;
  logic used1_q;
  logic used2_q;
  dr_window_t window_now;

  assign window_now = timer_table.window[index_q];
  assign modulus = (timer_table.period != '0) ? timer_table.period : timer_table.frame_length;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      index_q <= '0;
      index1_q <= '0;
      index2_q <= '0;
      modulus1_q <= '0;
      modulus2_q <= '0;
      start1_q <= '0;
      start2_q <= '0;
      diff1_q <= '0;
      length2_q <= '0;
      used1_q <= 1'b0;
      used2_q <= 1'b0;
    end else begin
      index_q <= index_q + 1'b1;

      index1_q <= index_q;
      modulus1_q <= modulus;
      start1_q <= window_now.start;
      diff1_q <= wide_t'(window_now.stop) - wide_t'(window_now.start);
      used1_q <= window_now.enable && window_now.start != window_now.stop;

      index2_q <= index1_q;
      modulus2_q <= modulus1_q;
      start2_q <= start1_q;
      length2_q <= diff1_q[DR_TIME_W+1] ? diff1_q + wide_t'(modulus1_q) : diff1_q;
      used2_q <= used1_q;
    end
  end

`ifndef SYNTHESIS
  // Cycles from a change of the table or timing until every staged window
  // has been recomputed: a full turn of the window index and the pipeline
  localparam int unsigned SETTLE = DR_WINDOWS + 6;
  localparam int unsigned SETTLE_W = $clog2(SETTLE + 1);

  // Settle count of the shared inputs
  logic [SETTLE_W-1:0] table_settle;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_settle <= '0;
    end else if (take) begin
      table_settle <= '0;
    end else if (table_settle != SETTLE_W'(SETTLE)) begin
      table_settle <= table_settle + 1'b1;
    end
  end
`endif

  logic unused;
  assign unused = ^timer_table.ramp_log2;

  for (genvar p = 0; p < CFG.paths; p++) begin : g_path
    // Guards and offset of the committed timing
    logic [DR_RX_GUARD_W:0] guard_sum_q;
    logic [DR_RX_GUARD_W-1:0] guard_before_q;
    logic signed [DR_RX_OFFSET_W-1:0] offset_q;
    logic signed [DR_RX_OFFSET_W-1:0] offset_clamped;

    assign offset_clamped = ($signed(
        timing[p].offset
    ) > $signed(
        DR_RX_OFFSET_W'(OFFSET_MAX)
    )) ? DR_RX_OFFSET_W'(OFFSET_MAX) : $signed(
        timing[p].offset
    );

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        guard_sum_q <= '0;
        guard_before_q <= '0;
        offset_q <= '0;
      end else begin
        guard_sum_q <= (DR_RX_GUARD_W + 1)'(timing[p].guard_tx_rx) +
            (DR_RX_GUARD_W + 1)'(timing[p].guard_rx_tx);
        guard_before_q <= timing[p].guard_rx_tx;
        offset_q <= offset_clamped;
      end
    end

    // Guarded window stages
    logic [WINDOW_W-1:0] index3_q;
    logic [WINDOW_W-1:0] index4_q;
    logic [WINDOW_W-1:0] index5_q;
    time_t modulus3_q;
    wide_t extent3_q;
    wide_t guarded_start3_q;
    logic used3_q;
    wide_t start_plus;
    wide_t start_minus;
    wide_t excess;
    time_t guarded_start4_q;
    time_t extent4_q;
    wide_t excess4_q;
    logic full4_q;
    logic used4_q;
    wide_t stop_plain;
    wide_t stop_folded;
    guarded_t guarded5_q;

    assign start_plus = guarded_start3_q + wide_t'(modulus3_q);
    assign start_minus = guarded_start3_q - wide_t'(modulus3_q);
    assign excess = extent3_q - wide_t'(modulus3_q);
    assign stop_plain = wide_t'(guarded_start4_q) + wide_t'(extent4_q);
    assign stop_folded = wide_t'(guarded_start4_q) + excess4_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        index3_q <= '0;
        index4_q <= '0;
        index5_q <= '0;
        modulus3_q <= '0;
        extent3_q <= '0;
        guarded_start3_q <= '0;
        used3_q <= 1'b0;
        guarded_start4_q <= '0;
        extent4_q <= '0;
        excess4_q <= '0;
        full4_q <= 1'b0;
        used4_q <= 1'b0;
        guarded5_q <= '0;
      end else begin
        index3_q <= index2_q;
        modulus3_q <= modulus2_q;
        extent3_q <= length2_q + wide_t'(guard_sum_q);
        guarded_start3_q <= wide_t'(start2_q) - wide_t'(guard_before_q);
        used3_q <= used2_q && path_enable[p];

        // The start lies at most one modulus off, because it is at most M
        // and a guard that reaches further makes the window full anyway
        index4_q <= index3_q;
        guarded_start4_q <= guarded_start3_q[DR_TIME_W+1] ? time_t'(start_plus) :
            (!start_minus[DR_TIME_W+1] ? time_t'(start_minus) : time_t'(guarded_start3_q));
        extent4_q <= time_t'(extent3_q);
        excess4_q <= excess;
        full4_q <= !excess[DR_TIME_W+1];
        used4_q <= used3_q;

        index5_q <= index4_q;
        guarded5_q.used <= used4_q;
        guarded5_q.full <= full4_q;
        guarded5_q.start <= guarded_start4_q;
        guarded5_q.stop <= !stop_folded[DR_TIME_W+1] ? time_t'(stop_folded) : time_t'(stop_plain);
        guarded5_q.wraps <= !stop_folded[DR_TIME_W+1];
      end
    end

    // Where these sums are taken they fit in DR_TIME_W bits
    logic unused_sums;
    assign unused_sums = ^{start_plus[DR_TIME_W+1:DR_TIME_W], stop_plain[DR_TIME_W+1:DR_TIME_W]};

    // Staged copy, one window per cycle
    guarded_t [DR_WINDOWS-1:0] staged_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        staged_q <= '0;
      end else begin
        staged_q[index5_q] <= guarded5_q;
      end
    end

    // Countdown to the switch point
    logic counting_q;
    logic [COUNT_W-1:0] count_q;
    logic fire;

    assign fire = counting_q && count_q == '0 && !resync_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        counting_q <= 1'b0;
        count_q <= '0;
      end else if (resync_q) begin
        counting_q <= 1'b0;
      end else if (boundary_q) begin
        counting_q <= 1'b1;
        count_q <= COUNT_W'($signed(COUNT_W'(COUNT_BASE)) + COUNT_W'(offset_q));
      end else if (counting_q) begin
        if (count_q == '0) begin
          counting_q <= 1'b0;
        end else begin
          count_q <= count_q - 1'b1;
        end
      end
    end

    // Active receive table
    guarded_t [DR_WINDOWS-1:0] active_q;
    time_t last_q;
    logic continuous_q;
    logic live_q;
    time_t position_q;
    logic pending_q;
    logic switch_q;
    logic commit_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        active_q <= '0;
        last_q <= '0;
        continuous_q <= 1'b0;
        live_q <= 1'b0;
        position_q <= '0;
        pending_q <= 1'b0;
        switch_q <= 1'b0;
        commit_q <= 1'b0;
      end else begin
        switch_q <= fire;
        commit_q <= fire && (pending_q || take_q);

        if (fire) begin
          active_q <= staged_q;
          last_q <= modulus2_q - 1'b1;
          continuous_q <= timing[p].continuous;
          live_q <= 1'b1;
          position_q <= '0;
          pending_q <= 1'b0;
        end else begin
          position_q <= (position_q == last_q) ? '0 : position_q + 1'b1;
          if (take_q) begin
            pending_q <= 1'b1;
          end
          // A realignment never closes a path held open for continuous reception
          if (resync_q && !continuous_q) begin
            live_q <= 1'b0;
          end
        end
      end
    end

    // Window membership
    logic [DR_WINDOWS-1:0] covered;
    logic open;

    always_comb begin
      for (int w = 0; w < DR_WINDOWS; w++) begin
        if (active_q[w].wraps) begin
          covered[w] = position_q >= active_q[w].start || position_q < active_q[w].stop;
        end else begin
          covered[w] = position_q >= active_q[w].start && position_q < active_q[w].stop;
        end
        covered[w] = active_q[w].used && (active_q[w].full || covered[w]);
      end
    end

    logic [DR_WINDOWS-1:0] used;

    always_comb begin
      for (int w = 0; w < DR_WINDOWS; w++) begin
        used[w] = active_q[w].used;
      end
    end

    assign open = live_q && (continuous_q || !(|used) || !(|covered));

    // Side register
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        rx_side[p]   <= '0;
        rx_switch[p] <= 1'b0;
      end else begin
        rx_side[p].window <= open;
        rx_side[p].frame_start <= switch_q;
        rx_side[p].epoch <= rx_side[p].epoch ^ commit_q;
        rx_switch[p] <= commit_q;
      end
    end

`ifndef SYNTHESIS
    // Settle count of the path's timing
    logic [SETTLE_W-1:0] timing_settle;
    dr_rx_timing_t timing_prev;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        timing_settle <= '0;
        timing_prev   <= '0;
      end else begin
        timing_prev <= timing[p];
        if (timing[p] != timing_prev) begin
          timing_settle <= '0;
        end else if (timing_settle != SETTLE_W'(SETTLE)) begin
          timing_settle <= timing_settle + 1'b1;
        end
      end
    end

    // The staged windows were recomputed since the last table or timing
    // change, which the offset range guarantees
    a_settled_at_switch :
    assert property (@(posedge clk) disable iff (!rst_n)
        fire |-> table_settle == SETTLE_W'(SETTLE) && timing_settle == SETTLE_W'(SETTLE));

    // One countdown at a time
    a_one_countdown :
    assert property (@(posedge clk) disable iff (!rst_n) boundary_q && !resync_q |-> !counting_q);

    // A take never lands on the last countdown cycles of its own switch
    a_take_apart :
    assert property (@(posedge clk) disable iff (!rst_n) fire |-> !take_q);

    a_switch_at_frame_start :
    assert property (@(posedge clk) disable iff (!rst_n) rx_switch[p] |-> rx_side[p].frame_start);

    // Continuous reception rides through a realignment. The antecedent is
    // registered here, because Verilator mixed the paths of a |=> on the
    // block's own signals and fired on TDD paths.
    logic held_open_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        held_open_q <= 1'b0;
      end else begin
        held_open_q <= live_q && continuous_q;
      end
    end

    a_continuous_stays_live :
    assert property (@(posedge clk) disable iff (!rst_n) held_open_q |-> live_q);

    a_frame_start_live :
    assert property (@(posedge clk) disable iff (!rst_n) switch_q |-> live_q);

    a_position_in_period :
    assert property (@(posedge clk) disable iff (!rst_n) live_q |-> position_q <= last_q);
`endif
  end

endmodule
