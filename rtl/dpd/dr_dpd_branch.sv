// One actuator branch: picks its sample tap and, from the history of its
// index source, its bin tap, reads its LUT entry from the bank chosen for the
// pair, and forms the exact complex product for both lanes. Both banks are
// read every cycle and the bank tag travels with the pair, so the bank mux
// after the RAM always matches the structure that chose the taps.
module dr_dpd_branch
  import dr_pkg::*;
#(
    parameter int unsigned INDEX        = 0,
    parameter int unsigned HISTORY      = 17,
    parameter int unsigned SOURCES      = 3,
    parameter int unsigned PRODUCT_W    = 33,
    parameter int unsigned CMUL_LATENCY = 3
) (
    input  logic                                                           clk,
    input  logic                                                           rst_n,
    input  logic                                                           select_bank,
    input  logic                                                           select_enable,
    input  logic        [     DR_DELAY_W-1:0]                              select_sample_delay,
    input  logic        [     DR_DELAY_W-1:0]                              select_bin_delay,
    input  logic        [$clog2(SOURCES)-1:0]                              select_source,
    input  dr_iq_t      [        HISTORY-1:0]                              history_sample,
    input  logic        [        SOURCES-1:0][  HISTORY-1:0][DR_BIN_W-1:0] history_bin,
    input  logic        [        HISTORY-1:0]                              history_usable,
    input  logic                                                           lut_write,
    input  logic                                                           lut_write_bank,
    input  logic        [    DR_BRANCH_W-1:0]                              lut_write_branch,
    input  logic        [       DR_BIN_W-1:0]                              lut_write_bin,
    input  dr_iq_t                                                         lut_write_value,
    output logic signed [       DR_LANES-1:0][PRODUCT_W-1:0]               product_re,
    output logic signed [       DR_LANES-1:0][PRODUCT_W-1:0]               product_im,
    output logic                                                           product_bank
);

  localparam int unsigned BANKS = 2;
  localparam int unsigned ENTRY_W = 2 * DR_SAMPLE_W;
  localparam int unsigned LUT_DEPTH = 2 ** DR_BIN_W;

  logic   [DR_LANES-1:0][DR_BIN_W-1:0] read_address;
  dr_iq_t [DR_LANES-1:0]               tap_sample;
  logic   [DR_LANES-1:0]               tap_on;
  logic                                tap_bank;

  dr_iq_t [   BANKS-1:0][DR_LANES-1:0] read_entry;
  dr_iq_t [DR_LANES-1:0]               read_sample;
  logic   [DR_LANES-1:0]               read_on;
  logic                                read_bank;

  dr_iq_t [DR_LANES-1:0]               mult_sample;
  dr_iq_t [DR_LANES-1:0]               mult_entry;
  logic                                mult_bank;

  // Tap selection, lane 1 is the later sample so lane 0 reaches one further
  always_ff @(posedge clk) begin
    for (int lane = 0; lane < DR_LANES; lane++) begin
      int unsigned sample_index;
      int unsigned bin_index;
      sample_index = 32'(select_sample_delay) + 32'(DR_LANES - 1 - lane);
      bin_index = 32'(select_bin_delay) + 32'(DR_LANES - 1 - lane);
      tap_on[lane] <= select_enable && history_usable[sample_index];
      tap_sample[lane] <= (select_enable && history_usable[sample_index]) ?
          history_sample[sample_index] : '0;
      read_address[lane] <= history_usable[bin_index] ? history_bin[select_source][bin_index] : '0;
    end
  end

  // LUT copy per lane, bank 0 in the low half of each word and bank 1 in the
  // high half, so one read returns the entry of both banks.
  // The write is registered here, with one flop per lane and mask half,
  // because the shared write bank fanned out to the mask pins of every macro
  // of the actuator through one inverter. The extra cycle is safe, since a
  // bank takes a structure write and a commit after its last LUT write
  // before any pair reads it.
  logic                             write_here;
  logic   [DR_LANES-1:0][BANKS-1:0] write_half;
  logic   [DR_BIN_W-1:0]            write_bin;
  dr_iq_t                           write_value;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) write_here <= 1'b0;
    else write_here <= lut_write && (32'(lut_write_branch) == INDEX);
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < DR_LANES; lane++) begin
      write_half[lane] <= {lut_write_bank, !lut_write_bank};
    end
    write_bin   <= lut_write_bin;
    write_value <= lut_write_value;
  end

  for (genvar lane = 0; lane < DR_LANES; lane++) begin : g_lane
    logic [BANKS*ENTRY_W-1:0] read_word;
    logic [BANKS*ENTRY_W-1:0] write_mask;

    assign write_mask = {{ENTRY_W{write_half[lane][1]}}, {ENTRY_W{write_half[lane][0]}}};

    dr_ram_1r1w_mask #(
        .DEPTH       (LUT_DEPTH),
        .WIDTH       (BANKS * ENTRY_W),
        .PREFER_MACRO(1'b1)
    ) u_lut (
        .clk    (clk),
        .rst_n  (rst_n),
        .wr_en  (write_here),
        .wr_addr(write_bin),
        .wr_mask(write_mask),
        .wr_data({BANKS{write_value}}),
        .rd_en  (1'b1),
        .rd_addr(read_address[lane]),
        .rd_data(read_word)
    );

    for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
      assign read_entry[bank][lane] = read_word[bank*ENTRY_W+:ENTRY_W];
    end
  end

  always_ff @(posedge clk) begin
    read_sample <= tap_sample;
    read_on     <= tap_on;
  end

  // Bank mux, an idle term multiplies zero by zero
  always_ff @(posedge clk) begin
    for (int lane = 0; lane < DR_LANES; lane++) begin
      mult_sample[lane] <= read_sample[lane];
      mult_entry[lane]  <= read_on[lane] ? read_entry[read_bank][lane] : '0;
    end
  end

  // Complex products
  for (genvar lane = 0; lane < DR_LANES; lane++) begin : g_product
    dr_cmul3 #(
        .A_W(DR_SAMPLE_W),
        .B_W(DR_SAMPLE_W)
    ) u_cmul (
        .clk  (clk),
        .rst_n(rst_n),
        .a_re (mult_sample[lane].i),
        .a_im (mult_sample[lane].q),
        .b_re (mult_entry[lane].i),
        .b_im (mult_entry[lane].q),
        .p_re (product_re[lane]),
        .p_im (product_im[lane])
    );
  end

  // Bank tag, reset so that it is known before the first pair arrives
  logic [CMUL_LATENCY:1] bank_delay;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tap_bank   <= 1'b0;
      read_bank  <= 1'b0;
      mult_bank  <= 1'b0;
      bank_delay <= '0;
    end else begin
      tap_bank      <= select_bank;
      read_bank     <= tap_bank;
      mult_bank     <= read_bank;
      bank_delay[1] <= mult_bank;
      for (int s = 2; s <= CMUL_LATENCY; s++) begin
        bank_delay[s] <= bank_delay[s-1];
      end
    end
  end

  assign product_bank = bank_delay[CMUL_LATENCY];

`ifndef SYNTHESIS
  // The write lands at the same edge as the read of the pair in the tap
  // stage, so that pair must not use the bank being written
  a_write_idle_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_here |-> write_half == {DR_LANES{!tap_bank, tap_bank}});
`endif

endmodule
