// Cancellation generators and main-path delay of one CFR stage.
// Each busy generator reads two pulse taps per cycle and multiplies them by its
// peak weight, and the sum of all generators is subtracted from the delayed
// pair. The pulse is split into even and odd taps and each half into blocks of
// eight entries, one RAM per block, so generators that started at least eight
// cycles apart never read the same RAM in one cycle. The RAMs sit in
// dr_cfr_table, which both stages share.
module dr_cfr_gen
  import dr_pkg::*;
  import dr_cfr_pkg::*;
#(
    parameter dr_cfg_t CFG = DR_CFG_DEFAULT,
    parameter int unsigned LATENCY = DR_CFR_STAGE_LATENCY,
    parameter type table_req_t = dr_cfr_table_req_t,
    parameter type table_rsp_t = dr_cfr_table_rsp_t
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  dr_pair_t                          main_pair,
    input  logic                              main_enable,
    input  logic         [CFG.generators-1:0] assign_onehot,
    input  dr_cfr_peak_t                      assign_peak,
    output logic         [CFG.generators-1:0] generator_free,
    output table_req_t                        table_req,
    input  table_rsp_t                        table_rsp,
    output dr_pair_t                          out
);

  localparam int unsigned GENERATORS = CFG.generators;
  localparam int unsigned PHASE_W = 8;
  localparam int unsigned INDEX_W = 7;
  localparam int unsigned BANK_W = 4;
  localparam int unsigned OFFSET_W = 3;
  localparam int unsigned TAP_BITS = $bits(dr_iq_t);
  localparam int unsigned CONTRIB_W = 18;
  localparam int unsigned SUM_W = 21;
  localparam int unsigned DELAY_DEPTH = 128;
  localparam int unsigned ADDR_W = 7;
  localparam int unsigned SIDE_BITS = $bits(dr_side_t) + 1;
  localparam int unsigned TREE = 8;

  typedef logic signed [2*DR_SAMPLE_W:0] wide_t;
  typedef logic signed [CONTRIB_W-1:0] contrib_t;
  typedef logic signed [SUM_W-1:0] sum_t;
  typedef logic signed [SUM_W:0] difference_t;

  typedef struct packed {
    logic   lane;
    logic   window_seq;
    dr_iq_t weight;
  } meta_t;

  // Generator state
  logic         [GENERATORS-1:0][PHASE_W-1:0] phase_q;
  dr_cfr_peak_t [GENERATORS-1:0]              peak_q;
  logic         [GENERATORS-1:0][PHASE_W-1:0] phase_next;
  dr_cfr_peak_t [GENERATORS-1:0]              peak_next;

  always_comb begin
    for (int g = 0; g < GENERATORS; g++) begin
      phase_next[g] = phase_q[g];
      peak_next[g]  = peak_q[g];
      if (assign_onehot[g]) begin
        phase_next[g] = PHASE_W'(1);
        peak_next[g]  = assign_peak;
      end else if (phase_q[g] == PHASE_W'(DR_CFR_BUSY_CYCLES)) begin
        phase_next[g] = '0;
      end else if (phase_q[g] != '0) begin
        phase_next[g] = phase_q[g] + PHASE_W'(1);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) phase_q <= '0;
    else phase_q <= phase_next;
  end

  always_ff @(posedge clk) begin
    peak_q <= peak_next;
  end

  always_comb begin
    for (int g = 0; g < GENERATORS; g++) begin
      generator_free[g] = phase_q[g] == '0 || phase_q[g] == PHASE_W'(DR_CFR_BUSY_CYCLES);
    end
  end

  // Read requests
  // A lane-0 peak plays pair j in phase j+1 and a lane-1 peak in phase j+2.
  // The request is decoded from the next phase and registered beside the
  // table, because decoding it from the current phase left the bank select
  // and the RAM read mux in one cycle, which missed timing.
  logic [GENERATORS-1:0]              reading;
  logic [GENERATORS-1:0][INDEX_W-1:0] even_index;
  logic [GENERATORS-1:0][INDEX_W-1:0] odd_index;
  logic [GENERATORS-1:0]              odd_reading;

  always_comb begin
    for (int g = 0; g < GENERATORS; g++) begin
      logic [PHASE_W-1:0] position;
      position = phase_next[g] - PHASE_W'(1) - PHASE_W'(peak_next[g].lane);
      if (peak_next[g].lane) reading[g] = phase_next[g] >= PHASE_W'(2);
      else reading[g] = phase_next[g] != '0 && phase_next[g] <= PHASE_W'(DR_CFR_HALF_TAPS);
      even_index[g] = position[INDEX_W-1:0];
      if (peak_next[g].lane) begin
        odd_index[g]   = position[INDEX_W-1:0];
        odd_reading[g] = reading[g] && position != PHASE_W'(DR_CFR_HALF_TAPS - 1);
      end else begin
        odd_index[g]   = position[INDEX_W-1:0] - INDEX_W'(1);
        odd_reading[g] = reading[g] && position != '0;
      end
    end
  end

  // Pulse RAMs, an even and an odd block per block index
  logic [DR_CFR_BANKS-1:0][GENERATORS-1:0] even_hit;
  logic [DR_CFR_BANKS-1:0][GENERATORS-1:0] odd_hit;
  logic [DR_CFR_BANKS-1:0][    OFFSET_W:0] even_address;
  logic [DR_CFR_BANKS-1:0][    OFFSET_W:0] odd_address;

  always_comb begin
    for (int b = 0; b < DR_CFR_BANKS; b++) begin
      even_address[b] = '0;
      odd_address[b]  = '0;
      for (int g = 0; g < GENERATORS; g++) begin
        even_hit[b][g] = reading[g] && even_index[g][INDEX_W-1:OFFSET_W] == BANK_W'(b);
        odd_hit[b][g]  = odd_reading[g] && odd_index[g][INDEX_W-1:OFFSET_W] == BANK_W'(b);
        if (even_hit[b][g]) begin
          even_address[b] |= {peak_next[g].bank, even_index[g][OFFSET_W-1:0]};
        end
        if (odd_hit[b][g]) begin
          odd_address[b] |= {peak_next[g].bank, odd_index[g][OFFSET_W-1:0]};
        end
      end
    end
  end

  logic  [  GENERATORS-1:0]                 reading_q;
  logic  [  GENERATORS-1:0][    BANK_W-1:0] even_bank_q;
  logic  [  GENERATORS-1:0][    BANK_W-1:0] odd_bank_q;
  logic  [  GENERATORS-1:0]                 odd_reading_q;
  meta_t [  GENERATORS-1:0]                 read_meta_q;
  logic  [DR_CFR_BANKS-1:0][GENERATORS-1:0] even_hit_q;
  logic  [DR_CFR_BANKS-1:0][GENERATORS-1:0] odd_hit_q;
  logic  [DR_CFR_BANKS-1:0][    OFFSET_W:0] even_address_q;
  logic  [DR_CFR_BANKS-1:0][    OFFSET_W:0] odd_address_q;
  logic  [DR_CFR_BANKS-1:0][  TAP_BITS-1:0] even_data;
  logic  [DR_CFR_BANKS-1:0][  TAP_BITS-1:0] odd_data;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reading_q     <= '0;
      odd_reading_q <= '0;
      even_hit_q    <= '0;
      odd_hit_q     <= '0;
    end else begin
      reading_q     <= reading;
      odd_reading_q <= odd_reading;
      even_hit_q    <= even_hit;
      odd_hit_q     <= odd_hit;
    end
  end

  always_ff @(posedge clk) begin
    for (int g = 0; g < GENERATORS; g++) begin
      even_bank_q[g] <= even_index[g][INDEX_W-1:OFFSET_W];
      odd_bank_q[g] <= odd_index[g][INDEX_W-1:OFFSET_W];
      read_meta_q[g] <= '{
          lane: peak_next[g].lane,
          window_seq: peak_next[g].window_seq,
          weight: peak_next[g].weight
      };
    end
    even_address_q <= even_address;
    odd_address_q  <= odd_address;
  end

  always_comb begin
    for (int b = 0; b < DR_CFR_BANKS; b++) begin
      table_req.even_en[b]   = |even_hit_q[b];
      table_req.even_addr[b] = even_address_q[b];
      table_req.odd_en[b]    = |odd_hit_q[b];
      table_req.odd_addr[b]  = odd_address_q[b];
      even_data[b]           = table_rsp.even_data[b];
      odd_data[b]            = table_rsp.odd_data[b];
    end
  end

  // Tap select
  meta_t [GENERATORS-1:0]             data_meta;
  logic  [GENERATORS-1:0]             data_active;
  logic  [GENERATORS-1:0]             data_odd_valid;
  logic  [GENERATORS-1:0][BANK_W-1:0] data_even_bank;
  logic  [GENERATORS-1:0][BANK_W-1:0] data_odd_bank;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      data_active <= '0;
      data_odd_valid <= '0;
    end else begin
      data_active <= reading_q;
      data_odd_valid <= odd_reading_q;
    end
  end

  always_ff @(posedge clk) begin
    for (int g = 0; g < GENERATORS; g++) begin
      data_meta[g].lane       <= read_meta_q[g].lane;
      data_meta[g].window_seq <= read_meta_q[g].window_seq;
      data_meta[g].weight     <= read_meta_q[g].weight;
      data_even_bank[g]       <= even_bank_q[g];
      data_odd_bank[g]        <= odd_bank_q[g];
    end
  end

  // The taps go straight into the product's input register
  meta_t  [GENERATORS-1:0]               tap_meta;
  dr_iq_t [GENERATORS-1:0][DR_LANES-1:0] tap_q;

  always_comb begin
    for (int g = 0; g < GENERATORS; g++) begin
      dr_iq_t even_tap;
      dr_iq_t odd_tap;
      even_tap = data_active[g] ? dr_iq_t'(even_data[data_even_bank[g]]) : '0;
      odd_tap = data_odd_valid[g] ? dr_iq_t'(odd_data[data_odd_bank[g]]) : '0;
      tap_meta[g] = data_meta[g];
      tap_q[g][0] = data_meta[g].lane ? even_tap : odd_tap;
      tap_q[g][1] = data_meta[g].lane ? odd_tap : even_tap;
    end
  end

  // Weight times tap
  localparam int unsigned PRODUCT_LATENCY = 3;

  meta_t [PRODUCT_LATENCY:1][GENERATORS-1:0] product_meta;
  logic  [PRODUCT_LATENCY:1][GENERATORS-1:0] product_active;
  wide_t [   GENERATORS-1:0][  DR_LANES-1:0] real_q;
  wide_t [   GENERATORS-1:0][  DR_LANES-1:0] imag_q;
  meta_t [   GENERATORS-1:0]                 complex_meta;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      product_active <= '0;
    end else begin
      product_active[1] <= data_active;
      for (int s = 2; s <= PRODUCT_LATENCY; s++) product_active[s] <= product_active[s-1];
    end
  end

  always_ff @(posedge clk) begin
    for (int g = 0; g < GENERATORS; g++) begin
      product_meta[1][g].lane       <= tap_meta[g].lane;
      product_meta[1][g].window_seq <= tap_meta[g].window_seq;
      product_meta[1][g].weight     <= tap_meta[g].weight;
      for (int s = 2; s <= PRODUCT_LATENCY; s++) begin
        product_meta[s][g].lane       <= product_meta[s-1][g].lane;
        product_meta[s][g].window_seq <= product_meta[s-1][g].window_seq;
        product_meta[s][g].weight     <= product_meta[s-1][g].weight;
      end
    end
  end

  assign complex_meta = product_meta[PRODUCT_LATENCY];

  for (genvar g = 0; g < GENERATORS; g++) begin : g_generator
    for (genvar l = 0; l < DR_LANES; l++) begin : g_lane
      dr_cmul3 #(
          .A_W(DR_SAMPLE_W),
          .B_W(DR_SAMPLE_W)
      ) u_product (
          .clk  (clk),
          .rst_n(rst_n),
          .a_re (tap_meta[g].weight.i),
          .a_im (tap_meta[g].weight.q),
          .b_re (tap_q[g][l].i),
          .b_im (tap_q[g][l].q),
          .p_re (real_q[g][l]),
          .p_im (imag_q[g][l])
      );
    end
  end

  // Main and sideband delay lines
  logic [ADDR_W-1:0] write_pointer;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) write_pointer <= '0;
    else write_pointer <= write_pointer + ADDR_W'(1);
  end

  logic [2*TAP_BITS-1:0] delayed_lanes;
  logic [ SIDE_BITS-1:0] delayed_side;

  dr_ram_1r1w #(
      .DEPTH(DELAY_DEPTH),
      .WIDTH(2 * TAP_BITS)
  ) u_main_delay (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (1'b1),
      .wr_addr(write_pointer),
      .wr_data(main_pair.lane),
      .rd_en  (1'b1),
      .rd_addr(write_pointer - ADDR_W'(LATENCY - 3)),
      .rd_data(delayed_lanes)
  );

  // The sideband is too narrow for a macro, and as a flop RAM its read select
  // fans out to every entry, so it is a plain shift register instead
  dr_delay #(
      .T    (logic [SIDE_BITS-1:0]),
      .DEPTH(LATENCY - 4)
  ) u_side_delay (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_data ({main_pair.side, main_enable}),
      .out_data(delayed_side)
  );

  // Only the window flags gate the contributions
  /* verilator lint_off UNUSEDSIGNAL */
  dr_side_t side_gate;
  /* verilator lint_on UNUSEDSIGNAL */
  assign side_gate = delayed_side[SIDE_BITS-1:1];

  // Round and gate each contribution by the window of the corrected pair
  contrib_t [GENERATORS-1:0][DR_LANES-1:0] re_contrib_q;
  contrib_t [GENERATORS-1:0][DR_LANES-1:0] im_contrib_q;
  logic [SIDE_BITS-1:0] side_5;

  always_ff @(posedge clk) begin
    side_5 <= delayed_side;
    for (int g = 0; g < GENERATORS; g++) begin
      for (int l = 0; l < DR_LANES; l++) begin
        if (product_active[PRODUCT_LATENCY][g] && side_gate.window &&
            side_gate.window_seq == complex_meta[g].window_seq) begin
          re_contrib_q[g][l] <= contrib_t'((real_q[g][l] + wide_t'(8192)) >>> 14);
          im_contrib_q[g][l] <= contrib_t'((imag_q[g][l] + wide_t'(8192)) >>> 14);
        end else begin
          re_contrib_q[g][l] <= '0;
          im_contrib_q[g][l] <= '0;
        end
      end
    end
  end

  // Sum of the generators, two levels, then subtract both halves
  sum_t [ DR_LANES-1:0][1:0] re_half_q;
  sum_t [ DR_LANES-1:0][1:0] im_half_q;
  logic [SIDE_BITS-1:0]      side_6;

  always_ff @(posedge clk) begin
    side_6 <= side_5;
    for (int l = 0; l < DR_LANES; l++) begin
      sum_t [TREE-1:0] re_leaf;
      sum_t [TREE-1:0] im_leaf;
      for (int g = 0; g < TREE; g++) begin
        re_leaf[g] = '0;
        im_leaf[g] = '0;
        if (g < GENERATORS) begin
          re_leaf[g] = sum_t'(re_contrib_q[g][l]);
          im_leaf[g] = sum_t'(im_contrib_q[g][l]);
        end
      end
      for (int h = 0; h < 2; h++) begin
        re_half_q[l][h] <= re_leaf[4*h] + re_leaf[4*h+1] + re_leaf[4*h+2] + re_leaf[4*h+3];
        im_half_q[l][h] <= im_leaf[4*h] + im_leaf[4*h+1] + im_leaf[4*h+2] + im_leaf[4*h+3];
      end
    end
  end

  logic [ADDR_W:0] fill_q;
  logic            filled;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) fill_q <= '0;
    else if (!filled) fill_q <= fill_q + 1'b1;
  end

  assign filled = fill_q == (ADDR_W + 1)'(LATENCY - 1);

  dr_pair_t result;
  dr_iq_t [DR_LANES-1:0] delayed;

  assign delayed = delayed_lanes;

  always_comb begin
    result.side = side_6[SIDE_BITS-1:1];
    for (int l = 0; l < DR_LANES; l++) begin
      if (side_6[0]) begin
        result.lane[l].i = dr_saturate(64'(difference_t'(difference_t'(delayed[l].i) -
            difference_t'(re_half_q[l][0]) - difference_t'(re_half_q[l][1]))));
        result.lane[l].q = dr_saturate(64'(difference_t'(difference_t'(delayed[l].q) -
            difference_t'(im_half_q[l][0]) - difference_t'(im_half_q[l][1]))));
      end else begin
        result.lane[l] = delayed[l];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) out <= '0;
    else out <= filled ? result : '0;
  end

`ifndef SYNTHESIS
  initial begin
    assert (LATENCY <= DELAY_DEPTH && LATENCY > 8)
    else $fatal(1, "dr_cfr_gen: latency %0d out of range", LATENCY);
  end

  for (genvar b = 0; b < DR_CFR_BANKS; b++) begin : g_conflict
    a_even_bank :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(even_hit[b]))
    else $error("dr_cfr_gen: two generators read even bank %0d", b);

    a_odd_bank :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(odd_hit[b]))
    else $error("dr_cfr_gen: two generators read odd bank %0d", b);
  end

  a_assign_idle :
  assert property (@(posedge clk) disable iff (!rst_n) (assign_onehot & ~generator_free) == '0)
  else $error("dr_cfr_gen: busy generator reassigned");
`endif

`ifdef FORMAL
  always_comb begin
    for (int b = 0; b < DR_CFR_BANKS; b++) begin
      if (rst_n)
        assert ((even_hit[b] & (even_hit[b] - 1'b1)) == '0 && (odd_hit[b] & (odd_hit[b] - 1'b1)) == '0);
    end
  end
`endif

endmodule
