// Digital compensation of the attenuator. We keep the last 256 attenuator
// codes in a small RAM and read the code that the converter applied to each
// pair, the analog latency and the port registers before it arrived, then
// scale the pair by 10^(a/40) from the constant table. A pair enters one cycle after the ADC port and
// leaves on out four cycles later.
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

  localparam int unsigned HISTORY = 1 << LATENCY_W;
  localparam int unsigned FILL_W = LATENCY_W + 1;
  localparam int unsigned PRODUCT_W = DR_SAMPLE_W + ATTEN_MANTISSA_W;
  localparam int unsigned SHIFTED_W = DR_RX_WIDE_W + 1;

  // Code history, one entry per cycle. The code is written PORT_DELAY cycles
  // late, which moves every read back by the registers outside the unit.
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

  logic [ LATENCY_W-1:0] write_pointer;
  logic [    FILL_W-1:0] filled;
  logic [ LATENCY_W-1:0] read_pointer;
  logic [DR_ATTEN_W-1:0] history_code;
  logic                  history_empty;

  assign read_pointer = write_pointer - 1'b1 - analog_latency;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_pointer <= '0;
      filled        <= '0;
      history_empty <= 1'b1;
    end else begin
      write_pointer <= write_pointer + 1'b1;
      if (filled != FILL_W'(HISTORY)) begin
        filled <= filled + 1'b1;
      end
      history_empty <= FILL_W'(analog_latency) >= filled;
    end
  end

  dr_ram_1r1w #(
      .DEPTH(HISTORY),
      .WIDTH(DR_ATTEN_W)
  ) u_history (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (1'b1),
      .wr_addr(write_pointer),
      .wr_data(written_code),
      .rd_en  (1'b1),
      .rd_addr(read_pointer),
      .rd_data(history_code)
  );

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

  // Table lookup, codes from before the end of reset count as zero
  logic [      DR_ATTEN_W-1:0] code;
  logic [ATTEN_MANTISSA_W-1:0] mantissa;
  logic [   ATTEN_SHIFT_W-1:0] shift;

  assign code = history_empty ? '0 : history_code;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mantissa <= ATTEN_MANTISSA[0];
      shift    <= ATTEN_SHIFT[0];
    end else begin
      mantissa <= ATTEN_MANTISSA[code];
      shift    <= ATTEN_SHIFT[code];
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
