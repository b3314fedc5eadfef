// Four-carrier digital upconverter of one transmit path
//
// Carrier samples are pulled from per-carrier FIFOs on a fixed 12-cycle
// schedule, scaled, and interpolated by one shared half-band engine and one
// x3 polyphase engine to two samples per cycle. Each carrier is then mixed
// with its own NCO, the carriers are summed with saturation, and the
// composite is forced to zero outside the TX window.
module dr_duc
  import dr_pkg::*;
  import dr_duc_pkg::*;
#(
    parameter dr_cfg_t CFG = DR_CFG_DEFAULT
) (
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  dr_duc_cfg_t                             cfg,
    input  logic                                    commit,
    input  logic                                    frame_strobe,
    input  logic        [DR_MAX_CARRIERS-1:0][31:0] nco_sync_phase,
    output logic        [DR_MAX_CARRIERS-1:0][31:0] nco_phase,
    input  logic        [   CFG.carriers-1:0]       s_axis_tvalid,
    output logic        [   CFG.carriers-1:0]       s_axis_tready,
    input  logic        [   CFG.carriers-1:0][31:0] s_axis_tdata,
    input  dr_side_t                                side,
    output dr_pair_t                                out,
    output logic        [   CFG.carriers-1:0]       underflow,
    output logic                                    combiner_sat
);

  localparam int unsigned CARRIERS = CFG.carriers;
  localparam int unsigned CMUL_LATENCY = 3;
  localparam int unsigned PAD = MIX_BUDGET - CMUL_LATENCY;
  localparam int unsigned PRODUCT_W = 2 * DR_SAMPLE_W + 1;

  typedef logic signed [PRODUCT_W-1:0] product_t;
  typedef logic signed [MIX_W-1:0] mix_t;
  typedef logic signed [COMBINE_W-1:0] combine_t;

  logic     [  SLOT_W-1:0]       slot;
  dr_rate_e [CARRIERS-1:0]       rate;
  logic     [CARRIERS-1:0]       enable;
  logic     [CARRIERS-1:0][31:0] step;
  logic     [CARRIERS-1:0][31:0] sync_phase;
  logic     [CARRIERS-1:0][31:0] phase;
  logic     [CARRIERS-1:0]       clear;
  logic     [CARRIERS-1:0]       live;
  dr_iq_t   [CARRIERS-1:0]       sample;
  dr_iq_t   [CARRIERS-1:0][ 1:0] pair;
  dr_iq_t   [CARRIERS-1:0][ 1:0] lane;
  logic     [CARRIERS-1:0]       lane_live;
  dr_iq_t   [CARRIERS-1:0][ 1:0] rotation;

  // Schedule counter
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) slot <= '0;
    else if (slot == SLOT_W'(SCHEDULE - 1)) slot <= '0;
    else slot <= slot + SLOT_W'(1);
  end

  // Carrier feeds
  for (genvar c = 0; c < CARRIERS; c++) begin : g_feed
    // Rate code 3 is unused and runs as 122.88 MS/s
    assign rate[c] = cfg.carrier[c].rate == DR_RATE_30M72 || cfg.carrier[c].rate == DR_RATE_61M44 ?
        cfg.carrier[c].rate : DR_RATE_122M88;
    assign enable[c] = cfg.carrier[c].enable;
    assign step[c] = cfg.carrier[c].nco_step;
    assign sync_phase[c] = nco_sync_phase[c];

    dr_duc_feed #(
        .CARRIER(c)
    ) u_feed (
        .clk         (clk),
        .rst_n       (rst_n),
        .slot        (slot),
        .enable      (cfg.carrier[c].enable),
        .rate        (rate[c]),
        .gain        (cfg.carrier[c].gain),
        .frame_strobe(frame_strobe),
        .s_tvalid    (s_axis_tvalid[c]),
        .s_tready    (s_axis_tready[c]),
        .s_tdata     (s_axis_tdata[c]),
        .sample      (sample[c]),
        .clear       (clear[c]),
        .live        (live[c]),
        .underflow   (underflow[c])
    );
  end

  // Interpolation
  dr_duc_halfband #(
      .CARRIERS(CARRIERS)
  ) u_halfband (
      .clk   (clk),
      .rst_n (rst_n),
      .slot  (slot),
      .rate  (rate),
      .clear (clear),
      .sample(sample),
      .pair  (pair)
  );

  dr_duc_x3 #(
      .CARRIERS(CARRIERS)
  ) u_x3 (
      .clk      (clk),
      .rst_n    (rst_n),
      .slot     (slot),
      .clear    (clear),
      .live     (live),
      .pair     (pair),
      .lane     (lane),
      .lane_live(lane_live)
  );

  // NCO
  dr_duc_nco #(
      .CARRIERS(CARRIERS)
  ) u_nco (
      .clk        (clk),
      .rst_n      (rst_n),
      .commit     (commit),
      .sync_enable(cfg.nco_sync_enable),
      .enable     (enable),
      .step       (step),
      .sync_phase (sync_phase),
      .phase      (phase),
      .rotation   (rotation)
  );

  always_comb begin
    nco_phase = '0;
    for (int c = 0; c < CARRIERS; c++) nco_phase[c] = phase[c];
  end

  // Mixers
  mix_t [CARRIERS-1:0][1:0] mixed_i;
  mix_t [CARRIERS-1:0][1:0] mixed_q;
  logic [CARRIERS-1:0]      mix_live;

  for (genvar c = 0; c < CARRIERS; c++) begin : g_mix
    logic live_pipe[MIX_BUDGET];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        for (int s = 0; s < MIX_BUDGET; s++) live_pipe[s] <= 1'b0;
      end else begin
        live_pipe[0] <= lane_live[c];
        for (int s = 1; s < MIX_BUDGET; s++) live_pipe[s] <= live_pipe[s-1];
      end
    end
    assign mix_live[c] = live_pipe[MIX_BUDGET-1];

    for (genvar n = 0; n < DR_LANES; n++) begin : g_lane
      product_t product_i;
      product_t product_q;
      product_t padded_i  [PAD+1];
      product_t padded_q  [PAD+1];

      dr_cmul3 #(
          .A_W(DR_SAMPLE_W),
          .B_W(DR_SAMPLE_W)
      ) u_cmul (
          .clk  (clk),
          .rst_n(rst_n),
          .a_re (lane[c][n].i),
          .a_im (lane[c][n].q),
          .b_re (rotation[c][n].i),
          .b_im (rotation[c][n].q),
          .p_re (product_i),
          .p_im (product_q)
      );

      // Pad the multiplier to the fixed mixer budget
      assign padded_i[0] = product_i;
      assign padded_q[0] = product_q;
      for (genvar s = 1; s <= PAD; s++) begin : g_pad
        always_ff @(posedge clk) begin
          padded_i[s] <= padded_i[s-1];
          padded_q[s] <= padded_q[s-1];
        end
      end

      // Round, and drop anything computed from a history that was not live
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          mixed_i[c][n] <= '0;
          mixed_q[c][n] <= '0;
        end else if (mix_live[c]) begin
          mixed_i[c][n] <= MIX_W'((padded_i[PAD] + (PRODUCT_W'(1) <<< 14)) >>> 15);
          mixed_q[c][n] <= MIX_W'((padded_q[PAD] + (PRODUCT_W'(1) <<< 14)) >>> 15);
        end else begin
          mixed_i[c][n] <= '0;
          mixed_q[c][n] <= '0;
        end
      end
    end
  end

  // Combiner
  combine_t [1:0][1:0] partial_i;
  combine_t [1:0][1:0] partial_q;
  combine_t [1:0]      sum_i;
  combine_t [1:0]      sum_q;
  dr_iq_t   [1:0]      clipped;
  logic     [1:0]      clipped_flag;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      partial_i <= '0;
      partial_q <= '0;
    end else begin
      for (int n = 0; n < DR_LANES; n++) begin
        for (int h = 0; h < 2; h++) begin
          partial_i[n][h] <= pair_sum(mixed_i, n, h);
          partial_q[n][h] <= pair_sum(mixed_q, n, h);
        end
      end
    end
  end

  function automatic combine_t pair_sum(input mix_t [CARRIERS-1:0][1:0] value, input int n,
                                        input int h);
    combine_t result = '0;
    for (int c = 2 * h; c < 2 * h + 2; c++) begin
      if (c < CARRIERS) result += combine_t'(value[c][n]);
    end
    return result;
  endfunction

  always_comb begin
    for (int n = 0; n < DR_LANES; n++) begin
      sum_i[n] = partial_i[n][0] + partial_i[n][1];
      sum_q[n] = partial_q[n][0] + partial_q[n][1];
      clipped[n].i = dr_saturate(64'(sum_i[n]));
      clipped[n].q = dr_saturate(64'(sum_q[n]));
      clipped_flag[n] = 64'(sum_i[n]) != 64'(clipped[n].i) || 64'(sum_q[n]) != 64'(clipped[n].q);
    end
  end

  // Output register with the window gate
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out <= '0;
      combiner_sat <= 1'b0;
    end else begin
      out.side <= side;
      for (int n = 0; n < DR_LANES; n++) out.lane[n] <= side.window ? clipped[n] : '0;
      combiner_sat <= side.window && (clipped_flag != '0);
    end
  end

`ifndef SYNTHESIS
  a_config_at_commit :
  assert property (@(posedge clk) disable iff (!rst_n) !commit |-> $stable(cfg));
  a_ready_needs_enable :
  assert property (@(posedge clk) disable iff (!rst_n) (s_axis_tready & ~enable) == '0);
`endif

endmodule
