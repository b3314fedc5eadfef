// Peak detector of one CFR stage.
// We compare every new sample with the 32 before it and keep a candidate flag
// per sample that later samples within W can kill, so a flag that survives 32
// samples marks a peak. The weight of the peak comes from the path's shared
// dr_rsqrt, and after a fixed delay the peak goes to the lowest free
// generator or is dropped. The pulse bank pointer and the epoch copy of the
// settings live here too, because both change at the detector input.
module dr_cfr_det
  import dr_pkg::*;
  import dr_cfr_pkg::*;
#(
    parameter dr_cfg_t CFG = DR_CFG_DEFAULT,
    parameter int unsigned STAGE = 0,
    parameter int unsigned ASSIGN_DELAY = DR_CFR_STAGE_LATENCY - DR_CFR_LEAD - DR_CFR_GEN_TAIL,
    parameter int unsigned RSQRT_LATENCY = DR_CFR_RSQRT_LATENCY,
    parameter type root_req_t = dr_cfr_root_req_t,
    parameter type root_rsp_t = dr_cfr_root_rsp_t
) (
    input  logic                              clk,
    input  logic                              rst_n,
    // The clip threshold belongs to the clipper
    /* verilator lint_off UNUSEDSIGNAL */
    input  dr_cfr_cfg_t                       cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  dr_pair_t                          in,
    input  logic                              bank_clear,
    input  logic                              bank_done,
    input  logic                              bank_ok,
    output logic                              bank_ready,
    output logic                              bank_draining,
    output logic                              write_bank,
    output logic                              pulse_valid,
    output dr_pair_t                          main_pair,
    output logic                              main_enable,
    input  logic         [CFG.generators-1:0] generator_free,
    output logic         [CFG.generators-1:0] assign_onehot,
    output dr_cfr_peak_t                      assign_peak,
    output logic                              dropped,
    input  logic                              root_free,
    output logic                              root_req_valid,
    output root_req_t                         root_req,
    input  logic                              root_rsp_valid,
    input  root_rsp_t                         root_rsp
);

  localparam int unsigned HISTORY = DR_CFR_WINDOW_MAX;
  localparam int unsigned ALIVE = DR_CFR_WINDOW_MAX + 2;
  localparam int unsigned RECORD_DELAY = 18;
  localparam int unsigned ROOT_WAIT = 3;
  localparam int unsigned ROOT_DELAY = RSQRT_LATENCY + ROOT_WAIT;
  localparam int unsigned WEIGHT_READY = 23 + ROOT_DELAY;
  localparam int unsigned PAD = ASSIGN_DELAY - WEIGHT_READY;
  localparam int unsigned WINDOW_W = 6;

  typedef logic [DR_POWER_W-1:0] power_t;

  typedef struct packed {
    dr_iq_t [DR_LANES-1:0] lane;
    logic [DR_SAMPLE_W-1:0] threshold;
    logic window_seq;
    logic bank;
  } record_t;

  typedef struct packed {
    logic signed [32:0] i;
    logic signed [32:0] q;
    logic lane;
    logic window_seq;
    logic bank;
  } scaled_t;

  typedef struct packed {
    dr_real_t i;
    dr_real_t q;
    logic lane;
    logic window_seq;
    logic bank;
  } scaled_tag_t;

  typedef struct packed {
    dr_real_t i;
    dr_real_t q;
    logic [DR_SAMPLE_W-1:0] threshold;
    logic lane;
    logic window_seq;
    logic bank;
  } peak_tag_t;

  // Epoch copy and pulse banks
  logic                   epoch_q;
  logic [DR_SAMPLE_W-1:0] threshold_q;
  logic [   WINDOW_W-1:0] window_q;
  logic                   active_q;
  logic                   active_bank_q;
  logic                   ready_q;
  logic [            1:0] bank_valid_q;

  logic                   epoch_change;
  logic [DR_SAMPLE_W-1:0] threshold_now;
  logic [   WINDOW_W-1:0] window_now;
  logic [   WINDOW_W-1:0] window_clamped;
  logic                   active_now;
  logic                   swap;
  logic                   bank_now;
  logic                   enable_now;

  always_comb begin
    window_clamped = cfg.stage[STAGE].half_window;
    if (window_clamped < WINDOW_W'(DR_CFR_WINDOW_MIN))
      window_clamped = WINDOW_W'(DR_CFR_WINDOW_MIN);
    if (window_clamped > WINDOW_W'(DR_CFR_WINDOW_MAX))
      window_clamped = WINDOW_W'(DR_CFR_WINDOW_MAX);
  end

  assign epoch_change = in.side.epoch != epoch_q;
  assign threshold_now = epoch_change ? cfg.stage[STAGE].threshold : threshold_q;
  assign window_now = epoch_change ? window_clamped : window_q;
  assign active_now = epoch_change ? (cfg.stages > 2'(STAGE)) : active_q;
  assign swap = epoch_change && ready_q;
  assign bank_now = active_bank_q ^ swap;
  assign enable_now = active_now && bank_valid_q[bank_now];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      epoch_q       <= 1'b0;
      threshold_q   <= '0;
      window_q      <= '0;
      active_q      <= 1'b0;
      active_bank_q <= 1'b0;
      ready_q       <= 1'b0;
      bank_valid_q  <= '0;
    end else begin
      epoch_q     <= in.side.epoch;
      threshold_q <= threshold_now;
      window_q    <= window_now;
      active_q    <= active_now;
      if (swap) begin
        active_bank_q <= ~active_bank_q;
        ready_q       <= 1'b0;
      end
      if (bank_clear) begin
        ready_q <= 1'b0;
        bank_valid_q[~active_bank_q] <= 1'b0;
      end
      if (bank_done) begin
        ready_q <= 1'b1;
        bank_valid_q[~active_bank_q] <= bank_ok;
      end
    end
  end

  assign bank_ready = ready_q;

  // Generators that took a peak before a swap read the old bank until the
  // assignment delay plus a full pulse has passed, so the builder must not
  // write it before then.
  localparam int unsigned DRAIN = ASSIGN_DELAY + DR_CFR_BUSY_CYCLES + 1;
  localparam int unsigned DRAIN_W = $clog2(DRAIN + 1);

  logic [DRAIN_W-1:0] drain_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) drain_q <= '0;
    else if (swap) drain_q <= DRAIN_W'(DRAIN);
    else if (drain_q != '0) drain_q <= drain_q - 1'b1;
  end

  assign bank_draining = drain_q != '0;
  assign write_bank = ~active_bank_q;
  assign pulse_valid = bank_valid_q[active_bank_q];

  // Input register and squares
  dr_pair_t                                   pair_1;
  logic                                       enable_1;
  logic                                       bank_1;
  logic     [DR_SAMPLE_W-1:0]                 threshold_1;
  logic     [   WINDOW_W-1:0]                 window_1;
  logic     [   DR_LANES-1:0][DR_POWER_W-1:0] square_i_1;
  logic     [   DR_LANES-1:0][DR_POWER_W-1:0] square_q_1;
  power_t                                     threshold_square_1;

  always_ff @(posedge clk) begin
    pair_1      <= in;
    threshold_1 <= threshold_now;
    window_1    <= window_now;
    bank_1      <= bank_now;
    for (int l = 0; l < DR_LANES; l++) begin
      square_i_1[l] <= DR_POWER_W'($signed(in.lane[l].i) * $signed(in.lane[l].i));
      square_q_1[l] <= DR_POWER_W'($signed(in.lane[l].q) * $signed(in.lane[l].q));
    end
    threshold_square_1 <= DR_POWER_W'(threshold_now * threshold_now);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) enable_1 <= 1'b0;
    else enable_1 <= enable_now;
  end

  assign main_pair   = pair_1;
  assign main_enable = enable_1;

  // Power
  power_t [DR_LANES-1:0] power_2;
  power_t                threshold_square_2;
  logic   [WINDOW_W-1:0] window_2;
  logic                  enable_2;

  always_ff @(posedge clk) begin
    for (int l = 0; l < DR_LANES; l++) power_2[l] <= square_i_1[l] + square_q_1[l];
    threshold_square_2 <= threshold_square_1;
    window_2           <= window_1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) enable_2 <= 1'b0;
    else enable_2 <= enable_1;
  end

  // Compare with the previous samples
  // History entry 0 is the most recent sample. It is reset to zero because
  // samples before reset count as silence in the peak rule. The two entries
  // past the window hold the power of the pair whose verdict is due.
  power_t [HISTORY+1:0] history_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) history_q <= '0;
    else history_q <= {history_q[HISTORY-1:0], power_2[0], power_2[1]};
  end

  logic [DR_LANES-1:0][HISTORY:1] greater;
  logic [DR_LANES-1:0]            above;

  always_comb begin
    for (int d = 1; d <= HISTORY; d++) begin
      greater[0][d] = power_2[0] > history_q[d-1];
      greater[1][d] = (d == 1) ? power_2[1] > power_2[0] : power_2[1] > history_q[d-2];
    end
    for (int l = 0; l < DR_LANES; l++) above[l] = power_2[l] > threshold_square_2;
  end

  logic [DR_LANES-1:0][HISTORY:1] greater_3;
  logic [DR_LANES-1:0]            above_3;
  logic [WINDOW_W-1:0]            window_3;
  logic                           enable_3;

  always_ff @(posedge clk) begin
    greater_3 <= greater;
    above_3   <= above;
    window_3  <= window_2;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) enable_3 <= 1'b0;
    else enable_3 <= enable_2;
  end

  // Candidate flags
  logic [   HISTORY:1]            in_window;
  logic [DR_LANES-1:0][HISTORY:1] kill;
  logic [DR_LANES-1:0]            candidate;
  logic [   ALIVE-1:0]            alive_q;
  logic [   ALIVE-1:0]            alive_next;

  always_comb begin
    for (int d = 1; d <= HISTORY; d++) in_window[d] = d <= int'(window_3);
    for (int l = 0; l < DR_LANES; l++) begin
      kill[l]      = greater_3[l] & in_window;
      candidate[l] = enable_3 && above_3[l] && &(greater_3[l] | ~in_window);
    end
    alive_next[0] = candidate[1];
    alive_next[1] = candidate[0] && !kill[1][1];
    for (int i = 0; i + 2 < ALIVE; i++) begin
      alive_next[i+2] = alive_q[i];
      if (i + 1 <= HISTORY && kill[0][i+1]) alive_next[i+2] = 1'b0;
      if (i + 2 <= HISTORY && kill[1][i+2]) alive_next[i+2] = 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) alive_q <= '0;
    else alive_q <= alive_next;
  end

  // Records of the pairs waiting for their verdict
  record_t record_in;
  record_t [RECORD_DELAY-1:0] record_q;

  assign record_in = '{
          lane: pair_1.lane,
          threshold: threshold_1,
          window_seq: pair_1.side.window_seq,
          bank: bank_1
      };

  always_ff @(posedge clk) record_q <= {record_q[RECORD_DELAY-2:0], record_in};

  // Entries 32 and 33 are out of reach of every later sample, so they are final
  logic      final_lane;
  record_t   final_record;
  logic      peak_4;
  power_t    power_4;
  peak_tag_t tag_4;

  assign final_lane   = alive_next[ALIVE-2];
  assign final_record = record_q[RECORD_DELAY-1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) peak_4 <= 1'b0;
    else peak_4 <= alive_next[ALIVE-2] || alive_next[ALIVE-1];
  end

  always_ff @(posedge clk) begin
    power_4          <= final_lane ? history_q[HISTORY] : history_q[HISTORY+1];
    tag_4.i          <= final_record.lane[final_lane].i;
    tag_4.q          <= final_record.lane[final_lane].q;
    tag_4.threshold  <= final_record.threshold;
    tag_4.lane       <= final_lane;
    tag_4.window_seq <= final_record.window_seq;
    tag_4.bank       <= final_record.bank;
  end

  // Reciprocal magnitude
  // The shared reciprocal takes this stage's request only in its own slot when
  // the builder is not asking, so a peak waits up to three cycles. The answer
  // is picked out by its tag and held until ROOT_DELAY cycles after the peak.
  logic                       waiting_q;
  logic      [DR_POWER_W-1:0] waiting_power_q;
  logic      [ROOT_DELAY-1:0] root_pending_q;
  peak_tag_t                  root_tag_q      [ROOT_DELAY];
  logic                       root_mine;
  logic                       answer_fresh_q;
  logic                       root_valid;
  peak_tag_t                  root_tag;
  // Only the top 16 bits of Y are used
  /* verilator lint_off UNUSEDSIGNAL */
  root_rsp_t                  answer_q;
  root_rsp_t                  root_answer;
  /* verilator lint_on UNUSEDSIGNAL */

  assign root_req_valid = (peak_4 || waiting_q) && root_free;
  assign root_req.power = waiting_q ? waiting_power_q : power_4;
  assign root_req.tag   = '{user: dr_cfr_root_user_e'(STAGE)};
  assign root_mine      = root_rsp_valid && root_rsp.tag.user == dr_cfr_root_user_e'(STAGE);
  assign root_valid     = root_pending_q[ROOT_DELAY-1];
  assign root_tag       = root_tag_q[ROOT_DELAY-1];
  assign root_answer    = root_mine ? root_rsp : answer_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      waiting_q      <= 1'b0;
      root_pending_q <= '0;
      answer_fresh_q <= 1'b0;
    end else begin
      waiting_q      <= (peak_4 || waiting_q) && !root_free;
      root_pending_q <= {root_pending_q[ROOT_DELAY-2:0], peak_4};
      if (root_mine && !root_valid) answer_fresh_q <= 1'b1;
      else if (root_valid) answer_fresh_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (peak_4) waiting_power_q <= power_4;
    if (root_mine) answer_q <= root_rsp;
    root_tag_q[0] <= tag_4;
    for (int i = 1; i < ROOT_DELAY; i++) root_tag_q[i] <= root_tag_q[i-1];
  end

  // Weight: g = 1 - T/|x| in units of 2^-15
  logic               ratio_valid;
  logic        [31:0] ratio_product;
  logic        [ 3:0] ratio_shift;
  scaled_tag_t        ratio_tag;
  logic               gain_valid;
  logic        [15:0] gain;
  scaled_tag_t        gain_tag;
  logic               scaled_valid;
  scaled_t            scaled;
  logic        [15:0] ratio;

  assign ratio = 16'(({15'd0, ratio_product} << ratio_shift) >> 15);

  always_ff @(posedge clk) begin
    ratio_product        <= root_tag.threshold * root_answer.y[23:8];
    ratio_shift          <= root_answer.shift;
    ratio_tag.i          <= root_tag.i;
    ratio_tag.q          <= root_tag.q;
    ratio_tag.lane       <= root_tag.lane;
    ratio_tag.window_seq <= root_tag.window_seq;
    ratio_tag.bank       <= root_tag.bank;

    gain                 <= 16'(17'h8000 - {1'b0, ratio});
    gain_tag             <= ratio_tag;

    scaled.i             <= $signed(gain_tag.i) * $signed({1'b0, gain});
    scaled.q             <= $signed(gain_tag.q) * $signed({1'b0, gain});
    scaled.lane          <= gain_tag.lane;
    scaled.window_seq    <= gain_tag.window_seq;
    scaled.bank          <= gain_tag.bank;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ratio_valid  <= 1'b0;
      gain_valid   <= 1'b0;
      scaled_valid <= 1'b0;
    end else begin
      ratio_valid  <= root_valid;
      gain_valid   <= ratio_valid;
      scaled_valid <= gain_valid;
    end
  end

  // Round, then pad to the fixed assignment delay
  logic         weighted_valid;
  dr_cfr_peak_t weighted;
  logic         pending_valid;
  dr_cfr_peak_t pending;

  assign weighted_valid      = scaled_valid;
  assign weighted.weight.i   = DR_SAMPLE_W'((scaled.i + 33'sd16384) >>> 15);
  assign weighted.weight.q   = DR_SAMPLE_W'((scaled.q + 33'sd16384) >>> 15);
  assign weighted.lane       = scaled.lane;
  assign weighted.window_seq = scaled.window_seq;
  assign weighted.bank       = scaled.bank;

  if (PAD == 0) begin : g_no_pad
    assign pending_valid = weighted_valid;
    assign pending       = weighted;
  end else begin : g_pad
    logic         [PAD:0] pad_valid;
    dr_cfr_peak_t [PAD:0] pad_peak;

    assign pad_valid[0] = weighted_valid;
    assign pad_peak[0]  = weighted;

    for (genvar p = 1; p <= PAD; p++) begin : g_step
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) pad_valid[p] <= 1'b0;
        else pad_valid[p] <= pad_valid[p-1];
      end

      always_ff @(posedge clk) pad_peak[p] <= pad_peak[p-1];
    end

    assign pending_valid = pad_valid[PAD];
    assign pending       = pad_peak[PAD];
  end

  // Lowest free generator
  logic [CFG.generators-1:0] lowest_free;

  always_comb begin
    lowest_free = '0;
    for (int g = CFG.generators - 1; g >= 0; g--) begin
      if (generator_free[g]) lowest_free = CFG.generators'(1) << g;
    end
  end

  assign assign_onehot = pending_valid ? lowest_free : '0;
  assign assign_peak   = pending;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) dropped <= 1'b0;
    else dropped <= pending_valid && (generator_free == '0);
  end

`ifndef SYNTHESIS
  initial begin
    assert (ASSIGN_DELAY >= WEIGHT_READY)
    else $fatal(1, "dr_cfr_det: assignment delay %0d below %0d", ASSIGN_DELAY, WEIGHT_READY);
  end

  // Every detected peak goes to exactly one generator or is dropped
  a_peak_owned :
  assert property (@(posedge clk) disable iff (!rst_n) pending_valid |-> ($onehot(
      assign_onehot
  ) || generator_free == '0))
  else $error("dr_cfr_det: peak neither assigned nor dropped");

  a_assign_free :
  assert property (@(posedge clk) disable iff (!rst_n) (assign_onehot & ~generator_free) == '0)
  else $error("dr_cfr_det: peak assigned to a busy generator");

  a_one_final :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !(alive_next[ALIVE-2] && alive_next[ALIVE-1]))
  else $error("dr_cfr_det: two peaks in one cycle");

  a_one_request :
  assert property (@(posedge clk) disable iff (!rst_n) !(peak_4 && waiting_q))
  else $error("dr_cfr_det: a peak arrived while the previous one waited for the reciprocal");

  a_root_wait :
  assert property (@(posedge clk) disable iff (!rst_n) !(waiting_q && $past(
      waiting_q
  ) && $past(
      waiting_q, 2
  ) && !root_free))
  else $error("dr_cfr_det: peak waited more than three cycles for the reciprocal");

  a_root_answer :
  assert property (@(posedge clk) disable iff (!rst_n) root_valid |-> root_mine || answer_fresh_q)
  else $error("dr_cfr_det: shared reciprocal answer missing");

  a_power_nonzero :
  assert property (@(posedge clk) disable iff (!rst_n) root_valid |-> !root_answer.zero)
  else $error("dr_cfr_det: zero power at a peak");
`endif

`ifdef FORMAL
  always_comb begin
    if (rst_n)
      assert (!pending_valid || (assign_onehot != '0 && (assign_onehot & (assign_onehot - 1'b1)) == '0) || generator_free == '0);
  end
`endif

endmodule
