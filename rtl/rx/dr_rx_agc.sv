// Receive gain control of one path. The meter reports the peak and mean power
// of each block of counted ADC samples, and the control stage six cycles
// after the ADC port raises the attenuator code on an overrange or a high
// block, and lowers it one step after a run of quiet blocks at the window
// close (or at the block end in continuous reception). The compensation
// scales every pair back by the code it was sampled with.
module dr_rx_agc
  import dr_pkg::*;
#(
    // Registers on the ADC inputs and rx_atten outside this unit
    parameter int unsigned PORT_DELAY = 0
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  dr_agc_cfg_t                    cfg,
    input  logic                           enable,
    input  logic                           continuous,
    input  logic                           commit,
    input  dr_rx_side_t                    side,
    input  dr_iq_t        [  DR_LANES-1:0] adc_data,
    input  logic                           adc_valid,
    input  logic                           adc_overrange,
    output logic          [DR_ATTEN_W-1:0] rx_atten,
    output dr_rx_pair_t                    out,
    output dr_rx_event_t                   events,
    output dr_rx_status_t                  status
);

  localparam int unsigned DECISION_STAGE = 6;
  localparam int unsigned BLOCK_LOG2_MIN = 4;
  localparam int unsigned HOLDOFF_W = 16;
  localparam int unsigned QUIET_W = 8;
  localparam int unsigned CODE_SUM_W = DR_ATTEN_W + 1;
  localparam logic [DR_ATTEN_W-1:0] CODE_MAX = DR_ATTEN_W'(DR_ATTEN_MAX);

  // Input register, samples outside the window or not valid enter as zero
  dr_iq_t      [DR_LANES-1:0] sample;
  dr_rx_side_t                side_in;
  logic                       counted;
  logic                       hit;
  logic                       window_in;
  logic                       valid_in;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sample    <= '0;
      side_in   <= '0;
      counted   <= 1'b0;
      hit       <= 1'b0;
      window_in <= 1'b0;
      valid_in  <= 1'b0;
    end else begin
      sample    <= (side.window && adc_valid) ? adc_data : '0;
      side_in   <= side;
      counted   <= side.window && adc_valid;
      hit       <= side.window && adc_valid && adc_overrange;
      window_in <= side.window;
      valid_in  <= adc_valid;
    end
  end

  // Edges against the previous input cycle
  typedef struct packed {
    logic live;
    logic hit;
    logic close;
    logic drop;
  } flags_t;

  logic                      window_last;
  logic                      valid_last;
  flags_t [DECISION_STAGE:2] flags;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_last <= 1'b0;
      valid_last  <= 1'b0;
      flags       <= '0;
    end else begin
      window_last    <= window_in;
      valid_last     <= valid_in;
      flags[2].live  <= !commit;
      flags[2].hit   <= hit;
      flags[2].close <= window_last && !window_in;
      flags[2].drop  <= valid_last && !valid_in;
      for (int s = 3; s <= DECISION_STAGE; s++) begin
        flags[s]      <= flags[s-1];
        flags[s].live <= flags[s-1].live && !commit;
      end
    end
  end

  // Block measurement
  logic block_end;
  logic block_high;
  logic block_quiet;

  dr_rx_agc_meter u_meter (
      .clk           (clk),
      .rst_n         (rst_n),
      .clear         (commit),
      .block_log2    (cfg.block_log2),
      .high_threshold(cfg.high_threshold),
      .low_threshold (cfg.low_threshold),
      .sample        (sample),
      .counted       (counted),
      .block_end     (block_end),
      .block_high    (block_high),
      .block_quiet   (block_quiet)
  );

  // Hold-off reload, analog latency and port registers plus one block plus
  // the loop delay
  logic [HOLDOFF_W-1:0] holdoff_reload;
  logic [          3:0] block_log2_used;

  assign block_log2_used = (cfg.block_log2 < 4'(BLOCK_LOG2_MIN)) ?
      4'(BLOCK_LOG2_MIN) : cfg.block_log2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      holdoff_reload <= '0;
    end else begin
      holdoff_reload <= HOLDOFF_W'(cfg.analog_latency) + HOLDOFF_W'(PORT_DELAY) +
          (HOLDOFF_W'(1) << (block_log2_used - 1'b1)) + HOLDOFF_W'(DECISION_STAGE);
    end
  end

  // Decision
  logic [DR_ATTEN_W-1:0] code;
  logic [ HOLDOFF_W-1:0] holdoff;
  logic [   QUIET_W-1:0] quiet_count;
  logic                  release_due;
  logic                  overload;

  logic                  automatic_mode;
  logic                  trigger;
  logic                  block_live;
  logic [   QUIET_W-1:0] quiet_needed;
  logic                  quiet_full;
  logic                  due_now;
  logic                  release_point;
  logic                  attack_take;
  logic                  attack_raise;
  logic                  attack_overload;
  logic                  release_take;
  logic                  release_lower;
  logic                  measure_stop;
  logic [CODE_SUM_W-1:0] raised;
  logic [CODE_SUM_W-1:0] lowered;

  assign automatic_mode = !commit && enable && !cfg.manual;
  assign block_live = flags[DECISION_STAGE].live && block_end;
  assign trigger = flags[DECISION_STAGE].live && (flags[DECISION_STAGE].hit ||
      (block_end && block_high));
  assign quiet_needed = (cfg.quiet_blocks == '0) ? QUIET_W'(1) : cfg.quiet_blocks;
  assign quiet_full = block_live && block_quiet && (quiet_count + 1'b1 == quiet_needed);
  assign due_now = release_due || quiet_full;
  assign release_point = continuous ? block_live : flags[DECISION_STAGE].close;

  assign attack_take = automatic_mode && trigger && (holdoff == '0);
  assign attack_raise = attack_take && (code != CODE_MAX);
  assign attack_overload = attack_take && (code == CODE_MAX);
  assign release_take = automatic_mode && !trigger && due_now && release_point;
  assign release_lower = release_take && (code != '0);
  assign measure_stop = !automatic_mode || trigger;

  assign raised = CODE_SUM_W'(code) + CODE_SUM_W'(cfg.attack_step);
  assign lowered = CODE_SUM_W'(code) - CODE_SUM_W'(cfg.release_step);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      code <= '0;
    end else if (commit) begin
      if (enable && cfg.manual) begin
        code <= cfg.manual_code;
      end
    end else if (enable && cfg.manual) begin
      code <= cfg.manual_code;
    end else if (attack_raise) begin
      code <= raised[DR_ATTEN_W] ? CODE_MAX : raised[DR_ATTEN_W-1:0];
    end else if (release_lower) begin
      code <= lowered[DR_ATTEN_W] ? '0 : lowered[DR_ATTEN_W-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      holdoff <= '0;
    end else if (attack_take) begin
      holdoff <= holdoff_reload;
    end else if (holdoff != '0) begin
      holdoff <= holdoff - 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quiet_count <= '0;
      release_due <= 1'b0;
    end else if (measure_stop) begin
      quiet_count <= '0;
      release_due <= 1'b0;
    end else begin
      if (block_live) begin
        quiet_count <= (block_quiet && !quiet_full) ? quiet_count + 1'b1 : '0;
      end
      release_due <= due_now && !release_take;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      overload <= 1'b0;
    end else if (commit || release_lower) begin
      overload <= 1'b0;
    end else if (attack_overload) begin
      overload <= 1'b1;
    end
  end

  assign rx_atten = code;
  assign status.atten = code;
  assign status.overload = overload;

  // Events, one cycle after the decision
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      events <= '0;
    end else begin
      events.fifo_drop     <= '0;
      events.saturation    <= '0;
      events.adc_overrange <= enable && flags[DECISION_STAGE].hit;
      events.valid_drop    <= enable && flags[DECISION_STAGE].drop;
      events.attack        <= attack_raise;
      events.overload      <= attack_overload;
      events.release_step  <= release_lower;
    end
  end

  // Compensation
  dr_rx_agc_comp #(
      .PORT_DELAY(PORT_DELAY)
  ) u_comp (
      .clk           (clk),
      .rst_n         (rst_n),
      .atten         (code),
      .analog_latency(cfg.analog_latency),
      .sample        (sample),
      .side          (side_in),
      .out           (out)
  );

`ifndef SYNTHESIS
  a_one_action :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {events.attack, events.overload, events.release_step}
  ));

  a_attack_raises :
  assert property (@(posedge clk) disable iff (!rst_n) events.attack |-> rx_atten > $past(
      rx_atten
  ) || $past(
      cfg.attack_step
  ) == '0);

  a_release_lowers :
  assert property (@(posedge clk) disable iff (!rst_n) events.release_step |-> rx_atten < $past(
      rx_atten
  ) || $past(
      cfg.release_step
  ) == '0);

  a_holdoff_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) attack_take |=> !attack_take);

  a_manual_code :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n && enable && cfg.manual
  ) |-> rx_atten == $past(
      cfg.manual_code
  ));

  a_tdd_release_outside :
  assert property (@(posedge clk) disable iff (!rst_n)
      release_take && !continuous |-> flags[DECISION_STAGE].close);

  a_code_moves_by_rule :
  assert property (@(posedge clk) disable iff (!rst_n) rx_atten != $past(
      rx_atten
  ) |-> $past(
      commit || (enable && cfg.manual)
  ) || events.attack || events.release_step);

  a_outputs_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {rx_atten, events, status, out.side}
  ));
`endif

endmodule
