// Four-carrier channelizing downconverter of one receive path
//
// Each carrier mixes the compensated ADC pair down with its own NCO and runs
// through one shared x3 decimator and one shared half-band decimator, whose
// fixed slots make every carrier's timing independent of the others. A
// start clears the carrier's filter contexts so that its run begins from
// zeros, and the per-carrier output stage applies the gain and feeds the
// AXI4-Stream master. The sideband of each sample's reference cycle is
// picked from one delay line at the latency of the carrier's rate.
module dr_ddc
  import dr_pkg::*;
  import dr_duc_pkg::SCHEDULE;
  import dr_duc_pkg::SLOT_W;
  import dr_ddc_pkg::*;
#(
    parameter dr_cfg_t CFG = DR_CFG_DEFAULT
) (
    input  logic                                                 clk,
    input  logic                                                 rst_n,
    input  dr_ddc_cfg_t                                          cfg,
    input  logic                                                 commit,
    input  dr_rx_pair_t                                          in,
    input  logic        [DR_MAX_CARRIERS-1:0][             31:0] nco_sync_phase,
    output logic        [DR_MAX_CARRIERS-1:0][             31:0] nco_phase,
    output logic        [   CFG.carriers-1:0]                    m_axis_tvalid,
    input  logic        [   CFG.carriers-1:0]                    m_axis_tready,
    output logic        [   CFG.carriers-1:0][             31:0] m_axis_tdata,
    output logic        [   CFG.carriers-1:0][DR_RX_TUSER_W-1:0] m_axis_tuser,
    output logic        [   CFG.carriers-1:0]                    fifo_drop,
    output logic        [   CFG.carriers-1:0]                    saturation
);

  localparam int unsigned CARRIERS = CFG.carriers;
  localparam int unsigned SIDE_DEPTH = DDC_WRITE_DELAY_30M72;
  localparam int unsigned QUIET_FIRST = DDC_CLEAR_DELAY + 1;
  localparam int unsigned RUN_PIPE = DDC_CLEAR_DELAY + DDC_STAGES + 1;
  localparam int unsigned MIX_PRODUCT_W = DDC_WIDE_W + DR_SAMPLE_W + 1;

  typedef logic signed [MIX_PRODUCT_W-1:0] mix_product_t;

  logic [SLOT_W-1:0] slot;

  // Schedule counter
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) slot <= '0;
    else if (slot == SLOT_W'(SCHEDULE - 1)) slot <= '0;
    else slot <= slot + SLOT_W'(1);
  end

  // Runs
  dr_rate_e [CARRIERS-1:0]       rate;
  dr_rate_e [CARRIERS-1:0]       rate_q;
  logic     [CARRIERS-1:0]       enable;
  logic     [CARRIERS-1:0]       enable_q;
  logic     [CARRIERS-1:0]       start;
  logic     [CARRIERS-1:0]       stop;
  logic     [CARRIERS-1:0][31:0] step;
  logic     [CARRIERS-1:0][31:0] sync_phase;
  logic     [CARRIERS-1:0][31:0] phase;
  logic                          start_pipe [CARRIERS][RUN_PIPE];
  logic     [CARRIERS-1:0]       clear;
  logic     [CARRIERS-1:0]       quiet;

  for (genvar c = 0; c < CARRIERS; c++) begin : g_run
    // Rate code 3 is unused and runs as 122.88 MS/s
    assign rate[c] = cfg.carrier[c].rate == DR_RATE_30M72 || cfg.carrier[c].rate == DR_RATE_61M44 ?
        cfg.carrier[c].rate : DR_RATE_122M88;
    assign enable[c] = cfg.carrier[c].enable;
    assign step[c] = cfg.carrier[c].nco_step;
    assign sync_phase[c] = nco_sync_phase[c];
    assign start[c] = enable[c] && (!enable_q[c] || rate[c] != rate_q[c]);
    assign stop[c] = enable_q[c] && (!enable[c] || rate[c] != rate_q[c]);

    // The clear meets the first sample of the run at the x3 history, and the
    // engines write zeros for the results they read before it
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        for (int k = 0; k < RUN_PIPE; k++) start_pipe[c][k] <= 1'b0;
      end else begin
        start_pipe[c][0] <= start[c];
        for (int k = 1; k < RUN_PIPE; k++) start_pipe[c][k] <= start_pipe[c][k-1];
      end
    end

    always_comb begin
      clear[c] = start_pipe[c][DDC_CLEAR_DELAY-1];
      quiet[c] = 1'b0;
      for (int k = QUIET_FIRST - 1; k < RUN_PIPE - 1; k++) quiet[c] |= start_pipe[c][k];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_q <= '0;
      rate_q   <= {CARRIERS{DR_RATE_122M88}};
    end else begin
      enable_q <= enable;
      rate_q   <= rate;
    end
  end

  // NCO
  dr_iq_t [CARRIERS-1:0][1:0] rotation;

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

  // Input delay to meet the table lookup
  dr_rx_iq_t [1:0] lanes;

  dr_delay #(
      .T    (dr_rx_iq_t[1:0]),
      .DEPTH(2)
  ) u_lane_delay (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_data (in.lane),
      .out_data(lanes)
  );

  // Mixers. With I and Q swapped on both sides, x * (C - jS) is the plain
  // product (Q + jI) * (C + jS) with its real and imaginary parts swapped.
  dr_rx_iq_t [CARRIERS-1:0][1:0] mixed;

  // The clips assign instead of returning, because Verilator never counts a
  // branch whose body is a return in its coverage
  function automatic wide_t mix_round(input mix_product_t value);
    mix_product_t shifted = (value + (mix_product_t'(1) <<< (DDC_MIX_SHIFT - 1))) >>> DDC_MIX_SHIFT;
    wide_t rounded = DDC_WIDE_W'(shifted);
    if (shifted > mix_product_t'(2 ** (DDC_WIDE_W - 1) - 1))
      rounded = {1'b0, {(DDC_WIDE_W - 1) {1'b1}}};
    if (shifted < -mix_product_t'(2 ** (DDC_WIDE_W - 1)))
      rounded = {1'b1, {(DDC_WIDE_W - 1) {1'b0}}};
    return rounded;
  endfunction

  for (genvar c = 0; c < CARRIERS; c++) begin : g_mix
    for (genvar n = 0; n < DR_LANES; n++) begin : g_lane
      mix_product_t product_re;
      mix_product_t product_im;

      dr_cmul3 #(
          .A_W(DDC_WIDE_W),
          .B_W(DR_SAMPLE_W)
      ) u_cmul (
          .clk  (clk),
          .rst_n(rst_n),
          .a_re (lanes[n].q),
          .a_im (lanes[n].i),
          .b_re (rotation[c][n].i),
          .b_im (rotation[c][n].q),
          .p_re (product_re),
          .p_im (product_im)
      );

      always_ff @(posedge clk) begin
        mixed[c][n].i <= mix_round(product_im);
        mixed[c][n].q <= mix_round(product_re);
      end
    end
  end

  // Decimation
  ddc_result_t [DDC_X3_UNITS-1:0] x3_result;
  dr_rx_iq_t   [    CARRIERS-1:0] decimated;
  logic        [    CARRIERS-1:0] decimated_valid;

  dr_ddc_x3 #(
      .CARRIERS(CARRIERS)
  ) u_x3 (
      .clk   (clk),
      .rst_n (rst_n),
      .slot  (slot),
      .clear (clear),
      .mixed (mixed),
      .result(x3_result)
  );

  dr_ddc_halfband #(
      .CARRIERS(CARRIERS)
  ) u_halfband (
      .clk         (clk),
      .rst_n       (rst_n),
      .slot        (slot),
      .rate        (rate),
      .clear       (clear),
      .quiet       (quiet),
      .x3_result   (x3_result),
      .sample      (decimated),
      .sample_valid(decimated_valid)
  );

  // Sideband of past cycles, tapped at each rate's write delay
  logic [SIDE_DEPTH-1:0] window_line;
  logic [SIDE_DEPTH-1:0] frame_line;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_line <= '0;
      frame_line  <= '0;
    end else begin
      window_line <= {window_line[SIDE_DEPTH-2:0], in.side.window};
      frame_line  <= {frame_line[SIDE_DEPTH-2:0], in.side.frame_start};
    end
  end

  // Output stages
  for (genvar c = 0; c < CARRIERS; c++) begin : g_out
    logic ref_window;
    logic ref_frame_start;

    assign ref_window = window_line[write_delay(rate[c])-1];
    assign ref_frame_start = frame_line[write_delay(rate[c])-1];

    dr_ddc_out u_out (
        .clk            (clk),
        .rst_n          (rst_n),
        .enable         (enable[c]),
        .start          (start[c]),
        .stop           (stop[c]),
        .rate           (rate[c]),
        .gain           (cfg.carrier[c].gain),
        .sample         (decimated[c]),
        .sample_valid   (decimated_valid[c]),
        .ref_window     (ref_window),
        .ref_frame_start(ref_frame_start),
        .m_axis_tvalid  (m_axis_tvalid[c]),
        .m_axis_tready  (m_axis_tready[c]),
        .m_axis_tdata   (m_axis_tdata[c]),
        .m_axis_tuser   (m_axis_tuser[c]),
        .fifo_drop      (fifo_drop[c]),
        .saturation     (saturation[c])
    );
  end

`ifndef SYNTHESIS
  a_config_at_commit :
  assert property (@(posedge clk) disable iff (!rst_n) !commit |-> $stable(cfg));
  a_slot_range :
  assert property (@(posedge clk) disable iff (!rst_n) slot < SLOT_W'(SCHEDULE));
`endif

endmodule
