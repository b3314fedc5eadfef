// Look-up-table predistorter of one path. Three magnitude bins are computed
// per sample (own, partner and joint power of a dual-band pair) and kept
// with the gated samples in a short history, from which every branch picks
// its own sample tap and a bin tap of its index source. The bank, the
// structure and the choice between LUT path and bypass are fixed for both
// lanes of a pair in one cycle, and travel with the pair to the output.
module dr_dpd_act
  import dr_pkg::*;
#(
    parameter dr_cfg_t CFG = DR_CFG_DEFAULT,
    parameter type req_t = dr_dpd_req_t,
    parameter type rsp_t = dr_dpd_rsp_t
) (
    input  logic           clk,
    input  logic           rst_n,
    input  logic           bypass,
    input  logic           frame_strobe,
    input  logic           pair,
    input  logic           pair_swap,
    input  logic           partner_pending,
    output logic           pair_pending,
    input  dr_dpd_power_t  partner_power_in,
    output dr_dpd_power_t  partner_power,
    input  dr_pair_t       in,
    output dr_pair_t       out,
    input  logic           req_valid,
    output logic           req_ready,
    input  req_t           req,
    output logic           rsp_valid,
    output rsp_t           rsp,
    output dr_dpd_status_t status,
    output logic           saturation
);

  localparam int unsigned BRANCHES = CFG.branches;
  localparam int unsigned HISTORY = 2 ** DR_DELAY_W + 1;
  localparam int unsigned PAST_PAIRS = (HISTORY - 1) / DR_LANES;
  localparam int unsigned TAP_STAGE = 6;
  localparam int unsigned SOURCES = 3;
  localparam int unsigned SOURCE_W = $clog2(SOURCES);
  // Latency of dr_cmul3
  localparam int unsigned CMUL_LATENCY = 3;
  localparam int unsigned PRODUCT_STAGE = TAP_STAGE + 3 + CMUL_LATENCY;
  localparam int unsigned RESULT_STAGE = PRODUCT_STAGE + 3;
  localparam int unsigned OUT_STAGE = DR_LAT_DPD;
  localparam int unsigned PRODUCT_W = 2 * DR_SAMPLE_W + 1;
  localparam int unsigned SUM_W = PRODUCT_W + 3;
  localparam int unsigned ROUND_SHIFT = 14;

  // Bank control
  logic                             active_bank;
  logic           [            1:0] bank_valid;
  logic           [            1:0] bank_pending;
  dr_dpd_struct_t [            1:0] bank_struct;
  logic                             pair_wait;
  logic                             lut_write;
  logic                             lut_write_bank;
  logic           [DR_BRANCH_W-1:0] lut_write_branch;
  logic           [   DR_BIN_W-1:0] lut_write_bin;
  dr_iq_t                           lut_write_value;

  dr_dpd_bank #(
      .CFG  (CFG),
      .req_t(req_t),
      .rsp_t(rsp_t)
  ) u_bank (
      .clk             (clk),
      .rst_n           (rst_n),
      .frame_strobe    (frame_strobe),
      .pair            (pair),
      .pair_swap       (pair_swap),
      .partner_pending (partner_pending),
      .pair_pending    (pair_pending),
      .pair_wait       (pair_wait),
      .req_valid       (req_valid),
      .req_ready       (req_ready),
      .req             (req),
      .rsp_valid       (rsp_valid),
      .rsp             (rsp),
      .active_bank     (active_bank),
      .bank_valid      (bank_valid),
      .bank_pending    (bank_pending),
      .bank_struct     (bank_struct),
      .lut_write       (lut_write),
      .lut_write_bank  (lut_write_bank),
      .lut_write_branch(lut_write_branch),
      .lut_write_bin   (lut_write_bin),
      .lut_write_value (lut_write_value)
  );

  assign status.active_bank  = active_bank;
  assign status.bank_valid   = bank_valid;
  assign status.bank_pending = bank_pending;
  assign status.pair_wait    = pair_wait;

  // Sideband, reset so that the output gate is closed after reset
  dr_side_t [OUT_STAGE:1] side_stage;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      side_stage <= '0;
    end else begin
      side_stage[1] <= in.side;
      for (int s = 2; s <= OUT_STAGE; s++) begin
        side_stage[s] <= side_stage[s-1];
      end
    end
  end

  // Gated samples
  dr_iq_t [RESULT_STAGE:1][DR_LANES-1:0] sample_stage;

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < DR_LANES; lane++) begin
      sample_stage[1][lane] <= in.side.window ? in.lane[lane] : '0;
    end
    for (int s = 2; s <= RESULT_STAGE; s++) begin
      sample_stage[s] <= sample_stage[s-1];
    end
  end

  // Own power and bin
  logic [DR_LANES-1:0][DR_POWER_W-1:0] own_power;
  logic [DR_LANES-1:0][  DR_BIN_W-1:0] own_bin;

  for (genvar lane = 0; lane < DR_LANES; lane++) begin : g_bin
    dr_dpd_bin u_bin (
        .clk   (clk),
        .sample(sample_stage[1][lane]),
        .power (own_power[lane]),
        .bin   (own_bin[lane])
    );
  end

  assign partner_power = own_power;

  // Partner power, registered on arrival, and our own copy to match
  dr_dpd_power_t arrived_power;
  dr_dpd_power_t own_power_late;

  always_ff @(posedge clk) begin
    arrived_power  <= partner_power_in;
    own_power_late <= own_power;
  end

  // Partner and joint bins, one stage behind the own bin
  logic [DR_LANES-1:0][DR_POWER_W-1:0] joint_power;
  logic [DR_LANES-1:0][  DR_BIN_W-1:0] partner_bin;
  logic [DR_LANES-1:0][  DR_BIN_W-1:0] joint_bin;
  logic [DR_LANES-1:0][  DR_BIN_W-1:0] own_bin_late;

  for (genvar lane = 0; lane < DR_LANES; lane++) begin : g_pair_bin
    // Sum halved with the floor, (a + b) / 2 = a / 2 + b / 2 + (a & b & 1)
    assign joint_power[lane] = (own_power_late[lane] >> 1) + (arrived_power[lane] >> 1) +
        DR_POWER_W'(own_power_late[lane][0] & arrived_power[lane][0]);

    dr_dpd_bin_edges u_partner_edges (
        .clk  (clk),
        .power(arrived_power[lane]),
        .bin  (partner_bin[lane])
    );

    dr_dpd_bin_edges u_joint_edges (
        .clk  (clk),
        .power(joint_power[lane]),
        .bin  (joint_bin[lane])
    );
  end

  always_ff @(posedge clk) begin
    own_bin_late <= own_bin;
  end

  // Bins of the three sources at the tap stage, own first
  logic [SOURCES-1:0][DR_LANES-1:0][DR_BIN_W-1:0] bin;

  assign bin = {joint_bin, partner_bin, own_bin_late};

  // History of pairs behind the current one
  dr_iq_t [PAST_PAIRS:1][DR_LANES-1:0]                             past_sample;
  logic   [PAST_PAIRS:1][ SOURCES-1:0][DR_LANES-1:0][DR_BIN_W-1:0] past_bin;

  always_ff @(posedge clk) begin
    past_sample[1] <= sample_stage[TAP_STAGE];
    past_bin[1]    <= bin;
    for (int c = 2; c <= PAST_PAIRS; c++) begin
      past_sample[c] <= past_sample[c-1];
      past_bin[c]    <= past_bin[c-1];
    end
  end

  // Pairs since the window of the current pair opened, saturating
  localparam int unsigned AGE_W = $clog2(PAST_PAIRS + 1);

  logic             current_window;
  logic             window_start;
  logic [AGE_W-1:0] previous_age;
  logic [AGE_W-1:0] window_age;

  assign current_window = side_stage[TAP_STAGE].window;
  assign window_start = current_window && (!side_stage[TAP_STAGE+1].window ||
      (side_stage[TAP_STAGE].window_seq != side_stage[TAP_STAGE+1].window_seq));

  always_comb begin
    if (window_start) begin
      window_age = '0;
    end else if (previous_age == AGE_W'(PAST_PAIRS)) begin
      window_age = previous_age;
    end else begin
      window_age = previous_age + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      previous_age <= '0;
    end else begin
      previous_age <= window_age;
    end
  end

  // Entry e is sample n + 1 - e for lane 1 at n, so the two lanes share it
  dr_iq_t [HISTORY-1:0]                            history_sample;
  logic   [SOURCES-1:0][HISTORY-1:0][DR_BIN_W-1:0] history_bin;
  logic   [HISTORY-1:0]                            history_usable;

  always_comb begin
    for (int e = 0; e < HISTORY; e++) begin
      int unsigned back;
      int unsigned lane;
      back = e / DR_LANES;
      lane = DR_LANES - 1 - (e % DR_LANES);
      if (back == 0) begin
        history_sample[e] = sample_stage[TAP_STAGE][lane];
        for (int source = 0; source < SOURCES; source++) begin
          history_bin[source][e] = bin[source][lane];
        end
      end else begin
        history_sample[e] = past_sample[back][lane];
        for (int source = 0; source < SOURCES; source++) begin
          history_bin[source][e] = past_bin[back][source][lane];
        end
      end
      history_usable[e] = current_window && (e <= 2 * 32'(window_age) + 1);
    end
  end

  // Bank choice for the pair at the bin stage, registered into the tap stage
  // because the partner and joint bins arrive one cycle after the own bin
  dr_dpd_struct_t                              select_struct;
  logic           [BRANCHES-1:0][SOURCE_W-1:0] select_source;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      select_struct <= '0;
    end else begin
      select_struct <= bank_struct[active_bank];
    end
  end

  // The reserved source code reads the own bin
  always_comb begin
    for (int k = 0; k < BRANCHES; k++) begin
      unique case (select_struct.source[k])
        DR_SOURCE_PARTNER: select_source[k] = SOURCE_W'(1);
        DR_SOURCE_JOINT: select_source[k] = SOURCE_W'(2);
        default: select_source[k] = SOURCE_W'(0);
      endcase
    end
  end

  // Choice and bank tag travel with the pair
  logic [RESULT_STAGE:TAP_STAGE] use_lut_stage;
  logic [RESULT_STAGE:TAP_STAGE] bank_stage;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      use_lut_stage <= '0;
      bank_stage    <= '0;
    end else begin
      use_lut_stage[TAP_STAGE] <= !bypass && bank_valid[active_bank];
      bank_stage[TAP_STAGE]    <= active_bank;
      for (int s = TAP_STAGE + 1; s <= RESULT_STAGE; s++) begin
        use_lut_stage[s] <= use_lut_stage[s-1];
        bank_stage[s]    <= bank_stage[s-1];
      end
    end
  end

  // Branches
  logic signed [BRANCHES-1:0][DR_LANES-1:0][PRODUCT_W-1:0] product_re;
  logic signed [BRANCHES-1:0][DR_LANES-1:0][PRODUCT_W-1:0] product_im;
  logic        [BRANCHES-1:0]                              product_bank;

  for (genvar k = 0; k < BRANCHES; k++) begin : g_branch
    dr_dpd_branch #(
        .INDEX       (k),
        .HISTORY     (HISTORY),
        .SOURCES     (SOURCES),
        .PRODUCT_W   (PRODUCT_W),
        .CMUL_LATENCY(CMUL_LATENCY)
    ) u_branch (
        .clk                (clk),
        .rst_n              (rst_n),
        .select_bank        (bank_stage[TAP_STAGE]),
        .select_enable      (select_struct.enable[k]),
        .select_sample_delay(select_struct.sample_delay[k]),
        .select_bin_delay   (select_struct.bin_delay[k]),
        .select_source      (select_source[k]),
        .history_sample     (history_sample),
        .history_bin        (history_bin),
        .history_usable     (history_usable),
        .lut_write          (lut_write),
        .lut_write_bank     (lut_write_bank),
        .lut_write_branch   (lut_write_branch),
        .lut_write_bin      (lut_write_bin),
        .lut_write_value    (lut_write_value),
        .product_re         (product_re[k]),
        .product_im         (product_im[k]),
        .product_bank       (product_bank[k])
    );
  end

  // Sum of the branches, two adder levels per stage
  localparam int unsigned QUADS = 2;

  logic signed [   QUADS-1:0][DR_LANES-1:0][SUM_W-1:0] quad_re;
  logic signed [   QUADS-1:0][DR_LANES-1:0][SUM_W-1:0] quad_im;
  logic signed [DR_LANES-1:0][   SUM_W-1:0]            total_re;
  logic signed [DR_LANES-1:0][   SUM_W-1:0]            total_im;

  function automatic logic signed [SUM_W-1:0] widen(input logic [PRODUCT_W-1:0] product,
                                                    input logic present);
    return present ? SUM_W'($signed(product)) : '0;
  endfunction

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < DR_LANES; lane++) begin
      for (int h = 0; h < QUADS; h++) begin
        logic signed [3:0][SUM_W-1:0] term_re;
        logic signed [3:0][SUM_W-1:0] term_im;
        for (int j = 0; j < 4; j++) begin
          term_re[j] = widen(product_re[(4*h+j)%BRANCHES][lane], (4 * h + j) < BRANCHES);
          term_im[j] = widen(product_im[(4*h+j)%BRANCHES][lane], (4 * h + j) < BRANCHES);
        end
        quad_re[h][lane] <= ($signed(
            term_re[0]
        ) + $signed(
            term_re[1]
        )) + ($signed(
            term_re[2]
        ) + $signed(
            term_re[3]
        ));
        quad_im[h][lane] <= ($signed(
            term_im[0]
        ) + $signed(
            term_im[1]
        )) + ($signed(
            term_im[2]
        ) + $signed(
            term_im[3]
        ));
      end
    end
  end

  // Half an LSB of the output goes in with the last addition
  localparam logic signed [SUM_W-1:0] HALF = SUM_W'(1) << (ROUND_SHIFT - 1);

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < DR_LANES; lane++) begin
      total_re[lane] <= $signed(quad_re[0][lane]) + $signed(quad_re[1][lane]) + HALF;
      total_im[lane] <= $signed(quad_im[0][lane]) + $signed(quad_im[1][lane]) + HALF;
    end
  end

  // Round and saturate
  localparam int unsigned SHIFTED_W = SUM_W - ROUND_SHIFT;
  localparam logic signed [SHIFTED_W-1:0] SAMPLE_MAX = SHIFTED_W'(2 ** (DR_SAMPLE_W - 1) - 1);
  localparam logic signed [SHIFTED_W-1:0] SAMPLE_MIN = -SHIFTED_W'(2 ** (DR_SAMPLE_W - 1));

  logic signed [DR_LANES-1:0][1:0][SHIFTED_W-1:0] shifted;
  logic        [DR_LANES-1:0][1:0]                high;
  logic        [DR_LANES-1:0][1:0]                low;
  dr_iq_t      [DR_LANES-1:0]                     result;
  logic                                           result_saturated;

  always_comb begin
    for (int lane = 0; lane < DR_LANES; lane++) begin
      shifted[lane][0] = SHIFTED_W'($signed(total_re[lane]) >>> ROUND_SHIFT);
      shifted[lane][1] = SHIFTED_W'($signed(total_im[lane]) >>> ROUND_SHIFT);
      for (int part = 0; part < 2; part++) begin
        high[lane][part] = $signed(shifted[lane][part]) > SAMPLE_MAX;
        low[lane][part]  = $signed(shifted[lane][part]) < SAMPLE_MIN;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < DR_LANES; lane++) begin
      result[lane].i <= high[lane][0] ? SAMPLE_MAX[DR_SAMPLE_W-1:0] :
          low[lane][0] ? SAMPLE_MIN[DR_SAMPLE_W-1:0] : shifted[lane][0][DR_SAMPLE_W-1:0];
      result[lane].q <= high[lane][1] ? SAMPLE_MAX[DR_SAMPLE_W-1:0] :
          low[lane][1] ? SAMPLE_MIN[DR_SAMPLE_W-1:0] : shifted[lane][1][DR_SAMPLE_W-1:0];
    end
    result_saturated <= |{high, low};
  end

  // LUT path or bypass, then delay to the fixed latency
  localparam int unsigned PAD = OUT_STAGE - RESULT_STAGE - 2;

  dr_iq_t [PAD:0][DR_LANES-1:0] final_stage;
  logic   [PAD:0]               final_saturated;

  always_ff @(posedge clk) begin
    final_stage[0] <= use_lut_stage[RESULT_STAGE] ? result : sample_stage[RESULT_STAGE];
    final_saturated[0] <= use_lut_stage[RESULT_STAGE] && result_saturated;
    for (int s = 1; s <= PAD; s++) begin
      final_stage[s]     <= final_stage[s-1];
      final_saturated[s] <= final_saturated[s-1];
    end
  end

  // Output gate
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out.lane   <= '0;
      saturation <= 1'b0;
    end else begin
      out.lane   <= side_stage[OUT_STAGE-1].window ? final_stage[PAD] : '0;
      saturation <= side_stage[OUT_STAGE-1].window && final_saturated[PAD];
    end
  end

  assign out.side = side_stage[OUT_STAGE];

`ifndef SYNTHESIS
  // Bank tag of the pair at the product stage, as chosen at the bin stage
  a_one_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
    product_bank == {BRANCHES{bank_stage[PRODUCT_STAGE]}});

  // The write lands at the edge that reads the pair now in the choice
  // register, so that pair must not use the bank being written
  a_read_not_written :
  assert property (@(posedge clk) disable iff (!rst_n)
    lut_write |-> lut_write_bank != bank_stage[TAP_STAGE]);

  a_write_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    lut_write |-> (lut_write_bank != active_bank) && !bank_pending[lut_write_bank]);

  a_saturation_in_window :
  assert property (@(posedge clk) disable iff (!rst_n) saturation |-> out.side.window);

  a_gate :
  assert property (@(posedge clk) disable iff (!rst_n) !out.side.window |-> out.lane == '0);
`endif

`ifdef FORMAL
  f_one_bank :
  assert property (@(posedge clk)
    !rst_n || (product_bank == {BRANCHES{bank_stage[PRODUCT_STAGE]}}));

  f_write_idle :
  assert property (@(posedge clk)
    !rst_n || !lut_write || ((lut_write_bank != active_bank) && !bank_pending[lut_write_bank]
    && (lut_write_bank != bank_stage[TAP_STAGE])));
`endif

endmodule
