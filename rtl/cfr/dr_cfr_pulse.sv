// Cancellation pulse builder of one path.
// We walk taps 0 to 127 and, within each tap, the four carrier slots, adding
// gain times prototype times the carrier's phasor into a complex sum. Tap 0
// gives the real centre sum D, whose reciprocal comes from the path's shared
// dr_rsqrt ahead of any detector, and every later tap is scaled by it and
// written twice (tap and its conjugate mirror) into the idle bank of the
// shared table. A new build_start restarts from scratch, and the answers
// still owed to abandoned builds are counted and dropped.
module dr_cfr_pulse
  import dr_pkg::*;
  import dr_cfr_pkg::*;
  import dr_cfr_tables_pkg::*;
#(
    parameter dr_cfg_t CFG = DR_CFG_DEFAULT,
    parameter type root_req_t = dr_cfr_root_req_t,
    parameter type root_rsp_t = dr_cfr_root_rsp_t
) (
    input  logic                              clk,
    input  logic                              rst_n,
    // The NCO sync fields do not shape the pulse
    /* verilator lint_off UNUSEDSIGNAL */
    input  dr_duc_cfg_t                       shadow_carriers,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                              build_start,
    output logic                              build_busy,
    input  logic          [DR_CFR_STAGES-1:0] stage_ready,
    input  logic          [DR_CFR_STAGES-1:0] stage_draining,
    output logic                              bank_clear,
    output logic                              bank_done,
    output logic                              bank_ok,
    output logic                              write_valid,
    output dr_cfr_write_t                     write,
    output logic                              root_req_valid,
    output root_req_t                         root_req,
    input  logic                              root_rsp_valid,
    // Only the top 16 bits of Y are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  root_rsp_t                         root_rsp
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned CARRIERS = DR_MAX_CARRIERS;
  localparam int unsigned TAP_INDEX_W = 7;
  localparam int unsigned PHASE_W = 32;
  localparam int unsigned ACC_W = 34;
  localparam int unsigned SINE_INDEX_W = 12;
  localparam int unsigned QUARTER_W = 10;

  // A build asks for its reciprocal ROOT_GAP cycles after build_start, so two
  // requests are at least that far apart and no more than ROOT_FLIGHT_MAX are
  // in the reciprocal at once.
  localparam int unsigned ROOT_GAP = 10;
  localparam int unsigned ROOT_FLIGHT_MAX = (DR_CFR_RSQRT_LATENCY + ROOT_GAP - 1) / ROOT_GAP;
  localparam int unsigned ROOT_FLIGHT_W = $clog2(ROOT_FLIGHT_MAX + 1);

  typedef enum logic [2:0] {
    BUILD_IDLE   = 3'd0,
    BUILD_CENTRE = 3'd1,
    BUILD_RECIP  = 3'd2,
    BUILD_HOLD   = 3'd3,
    BUILD_TAPS   = 3'd4,
    BUILD_DRAIN  = 3'd5
  } build_state_e;

  typedef logic signed [ACC_W-1:0] acc_t;

  // Settings latched at the start
  logic     [CARRIERS-1:0]                carrier_on_q;
  dr_rate_e [CARRIERS-1:0]                carrier_rate_q;
  logic     [CARRIERS-1:0][DR_GAIN_W-1:0] carrier_gain_q;
  logic     [CARRIERS-1:0][  PHASE_W-1:0] carrier_step_q;

  always_ff @(posedge clk) begin
    if (build_start) begin
      for (int c = 0; c < CARRIERS; c++) begin
        carrier_on_q[c] <= c < CFG.carriers && shadow_carriers.carrier[c].enable &&
            shadow_carriers.carrier[c].rate != 2'd3;
        carrier_rate_q[c] <= shadow_carriers.carrier[c].rate;
        carrier_gain_q[c] <= shadow_carriers.carrier[c].gain;
        carrier_step_q[c] <= shadow_carriers.carrier[c].nco_step;
      end
    end
  end

  // Sequencer
  build_state_e                                state_q;
  logic         [TAP_INDEX_W-1:0]              tap_q;
  logic         [            1:0]              slot_q;
  logic         [   CARRIERS-1:0][PHASE_W-1:0] theta_q;
  logic                                        issue;
  logic                                        hold_release;
  logic                                        last_write;

  assign issue = state_q == BUILD_CENTRE || state_q == BUILD_TAPS;
  // The first write waits for a swap still travelling to stage 1 and for old
  // pulses still playing after a swap
  assign hold_release = state_q == BUILD_HOLD && !(stage_ready[1] && !stage_ready[0]) &&
      stage_draining == '0;

  logic centre_done;
  logic reciprocal_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= BUILD_IDLE;
      tap_q   <= '0;
      slot_q  <= '0;
      theta_q <= '0;
    end else if (build_start) begin
      state_q <= BUILD_CENTRE;
      tap_q   <= '0;
      slot_q  <= '0;
      theta_q <= '0;
    end else begin
      if (issue) begin
        theta_q[slot_q] <= theta_q[slot_q] + carrier_step_q[slot_q];
        slot_q <= slot_q + 2'd1;
        if (slot_q == 2'd3) tap_q <= tap_q + TAP_INDEX_W'(1);
      end
      unique case (state_q)
        BUILD_CENTRE: if (slot_q == 2'd3) state_q <= BUILD_RECIP;
        BUILD_RECIP: if (reciprocal_ready) state_q <= BUILD_HOLD;
        BUILD_HOLD: if (hold_release) state_q <= BUILD_TAPS;
        BUILD_TAPS: begin
          if (slot_q == 2'd3 && tap_q == TAP_INDEX_W'(DR_CFR_HALF_TAPS - 1)) state_q <= BUILD_DRAIN;
        end
        BUILD_DRAIN: if (last_write) state_q <= BUILD_IDLE;
        default: ;
      endcase
    end
  end

  assign build_busy = build_start || state_q != BUILD_IDLE;

  // Table lookups
  function automatic logic signed [15:0] sine_of(input logic [SINE_INDEX_W-1:0] index,
                                                 input logic cosine);
    logic [SINE_INDEX_W-1:0] turned;
    logic [   QUARTER_W-1:0] rest;
    logic [            15:0] up;
    logic [            15:0] down;
    turned = cosine ? index + SINE_INDEX_W'(1 << QUARTER_W) : index;
    rest = turned[QUARTER_W-1:0];
    up = DR_CFR_SINE[{1'b0, rest}];
    down = DR_CFR_SINE[(QUARTER_W+1)'(1<<QUARTER_W)-{1'b0, rest}];
    unique case (turned[SINE_INDEX_W-1:QUARTER_W])
      2'd0: return up;
      2'd1: return down;
      2'd2: return -up;
      default: return -down;
    endcase
  endfunction

  logic                          valid_1;
  logic                          last_1;
  logic        [TAP_INDEX_W-1:0] tap_1;
  logic signed [           15:0] proto_1;
  logic        [  DR_GAIN_W-1:0] gain_1;
  logic signed [           15:0] cos_1;
  logic signed [           15:0] sin_1;

  always_ff @(posedge clk) begin
    logic [1:0] rate;
    rate = carrier_rate_q[slot_q] > DR_RATE_30M72 ? DR_RATE_30M72 : carrier_rate_q[slot_q];
    last_1  <= slot_q == 2'd3;
    tap_1   <= tap_q;
    proto_1 <= DR_CFR_PROTO[rate][tap_q];
    gain_1  <= carrier_on_q[slot_q] ? carrier_gain_q[slot_q] : '0;
    cos_1   <= sine_of(theta_q[slot_q][PHASE_W-1-:SINE_INDEX_W], 1'b1);
    sin_1   <= sine_of(theta_q[slot_q][PHASE_W-1-:SINE_INDEX_W], 1'b0);
  end

  // Gain times prototype
  logic                          valid_2;
  logic                          last_2;
  logic        [TAP_INDEX_W-1:0] tap_2;
  logic signed [           32:0] scaled_2;
  logic signed [           15:0] cos_2;
  logic signed [           15:0] sin_2;

  logic                          valid_3;
  logic                          last_3;
  logic        [TAP_INDEX_W-1:0] tap_3;
  logic signed [           15:0] amplitude_3;
  logic signed [           15:0] cos_3;
  logic signed [           15:0] sin_3;

  always_ff @(posedge clk) begin
    last_2      <= last_1;
    tap_2       <= tap_1;
    scaled_2    <= $signed({1'b0, gain_1}) * proto_1;
    cos_2       <= cos_1;
    sin_2       <= sin_1;

    last_3      <= last_2;
    tap_3       <= tap_2;
    amplitude_3 <= 16'((scaled_2 + 33'sd32768) >>> 16);
    cos_3       <= cos_2;
    sin_3       <= sin_2;
  end

  // Modulate and sum the carriers
  logic                          valid_4;
  logic                          last_4;
  logic        [TAP_INDEX_W-1:0] tap_4;
  logic signed [           31:0] real_4;
  logic signed [           31:0] imag_4;
  logic                          first_5;
  acc_t                          real_5;
  acc_t                          imag_5;
  logic                          done_5;
  logic        [TAP_INDEX_W-1:0] tap_5;

  always_ff @(posedge clk) begin
    last_4 <= last_3;
    tap_4  <= tap_3;
    real_4 <= amplitude_3 * cos_3;
    imag_4 <= amplitude_3 * sin_3;

    tap_5  <= tap_4;
    if (valid_4) begin
      real_5 <= (first_5 ? acc_t'(0) : real_5) + acc_t'(real_4);
      imag_5 <= (first_5 ? acc_t'(0) : imag_5) + acc_t'(imag_4);
    end
  end

  // Pipeline valids, cleared by a restart
  logic valid_6;
  logic valid_7;
  logic valid_8;
  logic valid_9;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_1 <= 1'b0;
      valid_2 <= 1'b0;
      valid_3 <= 1'b0;
      valid_4 <= 1'b0;
      done_5  <= 1'b0;
      first_5 <= 1'b1;
      valid_6 <= 1'b0;
      valid_7 <= 1'b0;
      valid_8 <= 1'b0;
      valid_9 <= 1'b0;
    end else if (build_start) begin
      valid_1 <= 1'b0;
      valid_2 <= 1'b0;
      valid_3 <= 1'b0;
      valid_4 <= 1'b0;
      done_5  <= 1'b0;
      first_5 <= 1'b1;
      valid_6 <= 1'b0;
      valid_7 <= 1'b0;
      valid_8 <= 1'b0;
      valid_9 <= 1'b0;
    end else begin
      valid_1 <= issue;
      valid_2 <= valid_1;
      valid_3 <= valid_2;
      valid_4 <= valid_3;
      done_5  <= valid_4 && last_4;
      if (valid_4) first_5 <= last_4;
      valid_6 <= done_5 && tap_5 != '0;
      valid_7 <= valid_6;
      valid_8 <= valid_7;
      valid_9 <= valid_8;
    end
  end

  // Reciprocal of the centre sum
  assign centre_done = done_5 && tap_5 == '0;

  // The shared reciprocal serves the builder first
  logic                  root_pending_q;
  logic [DR_POWER_W-1:0] root_power_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) root_pending_q <= 1'b0;
    else root_pending_q <= centre_done && !build_start;
  end

  always_ff @(posedge clk) begin
    if (centre_done) root_power_q <= DR_POWER_W'(real_5[31:0]);
  end

  assign root_req_valid = root_pending_q;
  assign root_req.power = root_power_q;
  assign root_req.tag   = '{user: DR_CFR_ROOT_BUILD};

  // The reciprocal answers in order, and a build asks only after its own
  // build_start, so every answer still owed at a restart belongs to an
  // abandoned build. We drop exactly that many before taking one.
  logic                     root_answer;
  logic [ROOT_FLIGHT_W-1:0] root_flight_q;
  logic [ROOT_FLIGHT_W-1:0] root_flight_d;
  logic [ROOT_FLIGHT_W-1:0] root_stale_q;
  logic                     root_accept;

  assign root_answer = root_rsp_valid && root_rsp.tag.user == DR_CFR_ROOT_BUILD;
  assign root_flight_d = root_flight_q + ROOT_FLIGHT_W'(root_req_valid) - ROOT_FLIGHT_W'(root_answer);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      root_flight_q <= '0;
      root_stale_q  <= '0;
    end else begin
      root_flight_q <= root_flight_d;
      if (build_start) root_stale_q <= root_flight_d;
      else if (root_answer && root_stale_q != '0) root_stale_q <= root_stale_q - ROOT_FLIGHT_W'(1);
    end
  end

  assign root_accept = root_answer && root_stale_q == '0 && state_q == BUILD_RECIP;

  logic        square_valid;
  logic [31:0] root_square;
  logic [ 3:0] shift_q;
  logic        ok_q;
  logic [15:0] reciprocal_q;

  always_ff @(posedge clk) begin
    if (root_accept) begin
      root_square <= root_rsp.y[23:8] * root_rsp.y[23:8];
      shift_q     <= root_rsp.shift;
      ok_q        <= !root_rsp.zero;
    end
    if (square_valid) reciprocal_q <= 16'((root_square + 32'd16384) >> 15);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      square_valid     <= 1'b0;
      reciprocal_ready <= 1'b0;
    end else begin
      square_valid     <= root_accept && !build_start;
      reciprocal_ready <= square_valid && !build_start;
    end
  end

  // Normalize
  logic signed [           15:0] real_6;
  logic signed [           15:0] imag_6;
  logic        [TAP_INDEX_W-1:0] tap_6;
  logic signed [           32:0] real_7;
  logic signed [           32:0] imag_7;
  logic        [TAP_INDEX_W-1:0] tap_7;
  dr_iq_t                        tap_value_8;
  logic        [TAP_INDEX_W-1:0] tap_8;
  dr_iq_t                        tap_value_9;
  logic        [TAP_INDEX_W-1:0] tap_9;

  always_ff @(posedge clk) begin
    logic signed [ACC_W+29:0] real_wide;
    logic signed [ACC_W+29:0] imag_wide;
    real_wide = (ACC_W + 30)'(real_5) <<< (2 * shift_q);
    imag_wide = (ACC_W + 30)'(imag_5) <<< (2 * shift_q);
    real_6        <= dr_saturate(64'(real_wide >>> 17));
    imag_6        <= dr_saturate(64'(imag_wide >>> 17));
    tap_6         <= tap_5;

    real_7        <= real_6 * $signed({1'b0, reciprocal_q});
    imag_7        <= imag_6 * $signed({1'b0, reciprocal_q});
    tap_7         <= tap_6;

    tap_value_8.i <= dr_saturate((64'(real_7) + 64'sd8192) >>> 14);
    tap_value_8.q <= dr_saturate((64'(imag_7) + 64'sd8192) >>> 14);
    tap_8         <= tap_7;

    tap_value_9   <= tap_value_8;
    tap_9         <= tap_8;
  end

  // Writes: the centre when the hold releases, then each tap and its mirror
  always_comb begin
    write_valid = 1'b0;
    write       = '0;
    if (hold_release) begin
      write_valid = 1'b1;
      write.tap   = DR_CFR_TAP_W'(DR_CFR_CENTRE);
      write.value = '{i: DR_CFR_UNITY, q: '0};
    end else if (valid_8) begin
      write_valid = 1'b1;
      write.tap   = DR_CFR_TAP_W'(DR_CFR_CENTRE) + DR_CFR_TAP_W'(tap_8);
      write.value = tap_value_8;
    end else if (valid_9) begin
      write_valid   = 1'b1;
      write.tap     = DR_CFR_TAP_W'(DR_CFR_CENTRE) - DR_CFR_TAP_W'(tap_9);
      write.value.i = tap_value_9.i;
      write.value.q = -tap_value_9.q;
    end
  end

  assign last_write = valid_9 && tap_9 == TAP_INDEX_W'(DR_CFR_HALF_TAPS - 1);
  assign bank_clear = hold_release;
  assign bank_done  = last_write && !build_start;
  assign bank_ok    = ok_q;

`ifndef SYNTHESIS
  a_write_while_busy :
  assert property (@(posedge clk) disable iff (!rst_n) write_valid |-> build_busy)
  else $error("dr_cfr_pulse: write outside a build");

  a_done_once :
  assert property (@(posedge clk) disable iff (!rst_n) bank_done |=> !build_busy || build_start)
  else $error("dr_cfr_pulse: build still busy after its last write");

  a_no_write_while_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (write_valid && !bank_clear) |-> stage_ready == '0)
  else $error("dr_cfr_pulse: writing a bank that waits for its swap");

  a_start_busy :
  assert property (@(posedge clk) disable iff (!rst_n) build_start |-> build_busy ##1 build_busy)
  else $error("dr_cfr_pulse: build_start did not raise build_busy");

  // Answers owed to abandoned builds
  a_root_flight_bound :
  assert property (@(posedge clk) disable iff (!rst_n) root_flight_q <= ROOT_FLIGHT_W'(ROOT_FLIGHT_MAX))
  else $error("dr_cfr_pulse: %0d reciprocal requests in flight", root_flight_q);

  a_root_stale_bound :
  assert property (@(posedge clk) disable iff (!rst_n) root_stale_q <= root_flight_q)
  else $error("dr_cfr_pulse: more answers to drop than requests in flight");

  a_root_answer_owed :
  assert property (@(posedge clk) disable iff (!rst_n) root_answer |-> root_flight_q != '0)
  else $error("dr_cfr_pulse: reciprocal answer without a request");

  // Cycles since the last build_start and the last request, saturating
  int unsigned since_start;
  int unsigned since_request;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_start   <= '1;
      since_request <= '1;
    end else begin
      if (build_start) since_start <= 1;
      else if (since_start != '1) since_start <= since_start + 1;
      if (root_req_valid) since_request <= 1;
      else if (since_request != '1) since_request <= since_request + 1;
    end
  end

  a_root_request_gap :
  assert property (@(posedge clk) disable iff (!rst_n) root_req_valid |-> since_request >= ROOT_GAP)
  else $error("dr_cfr_pulse: reciprocal requests %0d cycles apart", since_request);

  // The answer a build takes is the one to its own request, which left
  // ROOT_GAP cycles after its build_start, and it never misses that answer
  a_root_own_answer :
  assert property (@(posedge clk) disable iff (!rst_n)
                   root_accept && !build_start |-> since_start == ROOT_GAP + DR_CFR_RSQRT_LATENCY)
  else $error("dr_cfr_pulse: build took a reciprocal %0d cycles after its start", since_start);

  a_root_own_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
                   state_q == BUILD_RECIP && !build_start &&
                   since_start == ROOT_GAP + DR_CFR_RSQRT_LATENCY |-> root_accept)
  else $error("dr_cfr_pulse: build missed the answer to its own request");

  a_root_fresh_answer :
  assert property (@(posedge clk) disable iff (!rst_n)
                   root_answer && root_stale_q == '0 |-> state_q == BUILD_RECIP)
  else $error("dr_cfr_pulse: answer for no build");
`endif

endmodule
