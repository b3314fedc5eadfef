// Digital compensation of the attenuator. We keep the recent code changes in
// a short queue, each with its age, and pick for every pair the code that the
// converter applied to it, the analog latency and the port registers before
// it arrived. The pair is then scaled by 10^(a/40) from the constant table. A
// pair enters one cycle after the ADC port and leaves on out four cycles
// later.
module dr_rx_agc_comp
  import dr_pkg::*;
  import dr_rx_tables_pkg::*;
#(
    parameter  int unsigned PORT_DELAY = 0,
    localparam int unsigned LATENCY_W  = 8
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic        [DR_ATTEN_W-1:0] atten,
    input  logic        [ LATENCY_W-1:0] analog_latency,
    input  dr_iq_t      [  DR_LANES-1:0] sample,
    input  dr_rx_side_t                  side,
    output dr_rx_pair_t                  out
);

  localparam int unsigned PRODUCT_W = DR_SAMPLE_W + ATTEN_MANTISSA_W;
  localparam int unsigned SHIFTED_W = DR_RX_WIDE_W + 1;

  // Queue depth, the most code changes that the control rules allow in any
  // SPAN cycles. Releases need a block end each (at least 8 cycles apart)
  // plus one carried in, attacks are a hold-off of at least PORT_DELAY + 15
  // apart, and a manual code changes only at a commit, at least 44 cycles
  // apart.
  localparam int unsigned SPAN = (1 << LATENCY_W) - 1;
  localparam int unsigned BLOCK_CYCLES_MIN = 8;
  localparam int unsigned HOLDOFF_MIN = PORT_DELAY + 15;
  localparam int unsigned COMMIT_SPACING_MIN = 44;
  localparam int unsigned RELEASES_MAX = (SPAN - 1) / BLOCK_CYCLES_MIN + 2;
  localparam int unsigned ATTACKS_MAX = (SPAN - 1) / HOLDOFF_MIN + 1;
  localparam int unsigned COMMITS_MAX = (SPAN - 1) / COMMIT_SPACING_MIN + 1;
  localparam int unsigned DEPTH = RELEASES_MAX + ATTACKS_MAX + COMMITS_MAX;
  localparam logic [LATENCY_W-1:0] AGE_SPENT = LATENCY_W'(SPAN - 1);

  // Code as the converter sees it, PORT_DELAY cycles late
  logic [DR_ATTEN_W-1:0] written_code;

  if (PORT_DELAY == 0) begin : g_code_now
    assign written_code = atten;
  end else begin : g_code_late
    dr_delay #(
        .T    (logic [DR_ATTEN_W-1:0]),
        .DEPTH(PORT_DELAY),
        .RESET(1'b1)
    ) u_code_delay (
        .clk     (clk),
        .rst_n   (rst_n),
        .in_data (atten),
        .out_data(written_code)
    );
  end

  // Change queue, entry 0 is the newest. An entry of age k holds a change
  // that the pair of this cycle sees with an analog latency of k or less.
  // Ages stop at 255, where every latency sees the change. The oldest entry
  // drops into base when a change finds the queue full. Within the bound it
  // is at least AGE_SPENT old by then, so every latency already sees it.
  // Only the valid bits are reset, because no other field is read while its
  // entry is empty.
  logic [DR_ATTEN_W-1:0]                 base;
  logic [     DEPTH-1:0][DR_ATTEN_W-1:0] entry_code;
  logic [     DEPTH-1:0][ LATENCY_W-1:0] entry_age;
  logic [     DEPTH-1:0]                 entry_valid;

  logic [DR_ATTEN_W-1:0]                 latest;
  logic                                  push;
  logic                                  drop;

  assign latest = entry_valid[0] ? entry_code[0] : base;
  assign push   = written_code != latest;
  assign drop   = push && entry_valid[DEPTH-1];

  function automatic logic [LATENCY_W-1:0] older(input logic [LATENCY_W-1:0] age);
    logic [LATENCY_W:0] next = age + 1'b1;
    return next[LATENCY_W-1:0] | {LATENCY_W{next[LATENCY_W]}};
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      base        <= '0;
      entry_valid <= '0;
    end else begin
      if (drop) begin
        base <= entry_code[DEPTH-1];
      end
      if (push) begin
        entry_valid <= {entry_valid[DEPTH-2:0], 1'b1};
      end
    end
  end

  always_ff @(posedge clk) begin
    if (push) begin
      entry_code[0] <= written_code;
      entry_age[0]  <= '0;
      for (int k = 1; k < DEPTH; k++) begin
        entry_code[k] <= entry_code[k-1];
        entry_age[k]  <= older(entry_age[k-1]);
      end
    end else begin
      for (int k = 0; k < DEPTH; k++) begin
        entry_age[k] <= older(entry_age[k]);
      end
    end
  end

  // Code of this pair, the newest change old enough for the latency. Ages
  // rise with the index, so the entries old enough are the oldest ones and
  // exactly one of them borders on a younger entry or the queue head.
  logic [     DEPTH-1:0] applied;
  logic [     DEPTH-1:0] newest_applied;
  logic [DR_ATTEN_W-1:0] applied_code;
  logic [DR_ATTEN_W-1:0] history_code;

  always_comb begin
    for (int k = 0; k < DEPTH; k++) begin
      applied[k] = entry_valid[k] && entry_age[k] >= analog_latency;
    end
    newest_applied = applied & ~(applied << 1);
    applied_code   = (applied == '0) ? base : '0;
    for (int k = 0; k < DEPTH; k++) begin
      applied_code |= newest_applied[k] ? entry_code[k] : '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      history_code <= '0;
    end else begin
      history_code <= applied_code;
    end
  end

  // Sample and sideband pipeline
  dr_iq_t      [DR_LANES-1:0] sample_code;
  dr_iq_t      [DR_LANES-1:0] sample_table;
  dr_rx_side_t                side_code;
  dr_rx_side_t                side_table;
  dr_rx_side_t                side_product;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sample_code  <= '0;
      sample_table <= '0;
      side_code    <= '0;
      side_table   <= '0;
      side_product <= '0;
    end else begin
      sample_code  <= sample;
      sample_table <= sample_code;
      side_code    <= side;
      side_table   <= side_code;
      side_product <= side_table;
    end
  end

  // Table lookup
  logic [ATTEN_MANTISSA_W-1:0] mantissa;
  logic [   ATTEN_SHIFT_W-1:0] shift;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mantissa <= ATTEN_MANTISSA[0];
      shift    <= ATTEN_SHIFT[0];
    end else begin
      mantissa <= ATTEN_MANTISSA[history_code];
      shift    <= ATTEN_SHIFT[history_code];
    end
  end

  // Scale
  logic signed [     DR_LANES-1:0][1:0][PRODUCT_W-1:0] product;
  logic        [ATTEN_SHIFT_W-1:0]                     product_shift;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      product       <= '0;
      product_shift <= ATTEN_SHIFT[0];
    end else begin
      for (int lane = 0; lane < DR_LANES; lane++) begin
        product[lane][0] <= sample_table[lane].i * $signed({1'b0, mantissa});
        product[lane][1] <= sample_table[lane].q * $signed({1'b0, mantissa});
      end
      product_shift <= shift;
    end
  end

  // Round half up. Shifting by s - 1 first leaves a single rounding bit, and
  // the result always fits the 22-bit sample.
  logic signed [DR_LANES-1:0][1:0][SHIFTED_W-1:0] shifted;
  logic signed [DR_LANES-1:0][1:0][SHIFTED_W-1:0] rounded;

  always_comb begin
    for (int lane = 0; lane < DR_LANES; lane++) begin
      for (int part = 0; part < 2; part++) begin
        shifted[lane][part] = SHIFTED_W'($signed(product[lane][part]) >>> (product_shift - 1'b1));
        rounded[lane][part] = $signed(shifted[lane][part] + 1'b1) >>> 1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out <= '0;
    end else begin
      out.side <= side_product;
      for (int lane = 0; lane < DR_LANES; lane++) begin
        out.lane[lane].i <= rounded[lane][0][DR_RX_WIDE_W-1:0];
        out.lane[lane].q <= rounded[lane][1][DR_RX_WIDE_W-1:0];
      end
    end
  end

`ifndef SYNTHESIS
  a_dropped_change_spent :
  assert property (@(posedge clk) disable iff (!rst_n) drop |-> entry_age[DEPTH-1] >= AGE_SPENT);

  a_one_code_applied :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      newest_applied
  ) && (newest_applied != '0) == (applied != '0));

  for (genvar k = 1; k < DEPTH; k++) begin : g_entry_check
    a_ages_rise :
    assert property (@(posedge clk) disable iff (!rst_n) entry_valid[k] |->
        entry_valid[k-1] && (entry_age[k] > entry_age[k-1] || entry_age[k-1] == '1));
  end

  a_shift_range :
  assert property (@(posedge clk) disable iff (!rst_n) product_shift >= ATTEN_SHIFT_W'(10));

  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      rounded[0][0][SHIFTED_W-1] == rounded[0][0][SHIFTED_W-2] &&
      rounded[0][1][SHIFTED_W-1] == rounded[0][1][SHIFTED_W-2] &&
      rounded[1][0][SHIFTED_W-1] == rounded[1][0][SHIFTED_W-2] &&
      rounded[1][1][SHIFTED_W-1] == rounded[1][1][SHIFTED_W-2]);

  a_outside_window_zero :
  assert property (@(posedge clk) disable iff (!rst_n) !out.side.window |-> out.lane == '0);

  a_out_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(out));
`endif

endmodule
