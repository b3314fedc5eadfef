// Sixteen complex MACs of dr_corr and the store of their sums.
// Every basis sample picks conj(phi_s) and phi_t, or e, for each MAC from the
// pass configuration of its bank, and the products accumulate at full width.
// The last pair of a pass copies the sums into a hold register, which is
// written to the entry RAM one sum per cycle while the next pass runs.
module dr_corr_mac
  import dr_pkg::*;
#(
    parameter int unsigned SLOTS = DR_COEFF_MAX,
    parameter int unsigned MACS = 16,
    parameter int unsigned ACC_W = DR_ENERGY_W,
    parameter type tag_t = logic,
    parameter type pass_cfg_t = logic,
    parameter type entry_t = logic
) (
    input  logic                                        clk,
    input  logic                                        rst_n,
    input  logic                                        clear,
    input  pass_cfg_t   [           1:0]                pass_cfg,
    input  logic                                        in_valid,
    input  dr_iq_t      [     SLOTS-1:0]                in_basis,
    input  logic signed [           1:0][DR_SAMPLE_W:0] in_error,
    input  logic        [DR_POWER_W-1:0]                in_power,
    input  tag_t                                        in_tag,
    output logic                                        accumulate_valid,
    output logic                                        accumulate_bank,
    output logic                                        accumulate_last,
    output logic                                        capture,
    output logic                                        store_busy,
    output logic                                        entry_wr_en,
    output entry_t                                      entry_wr_addr,
    output logic        [   2*ACC_W-1:0]                entry_wr_data,
    output logic        [     ACC_W-1:0]                matrix_magnitude,
    output logic        [     ACC_W-1:0]                vector_magnitude,
    output logic        [     ACC_W-1:0]                error_energy,
    output logic        [     ACC_W-1:0]                reference_energy
);

  localparam int unsigned INDEX_W = $clog2(SLOTS);
  localparam int unsigned MAC_W = $clog2(MACS);
  localparam int unsigned OPERAND_W = DR_SAMPLE_W + 1;
  localparam int unsigned PRODUCT_W = 2 * OPERAND_W + 1;
  localparam int unsigned CMUL_LATENCY = 3;

  typedef logic [INDEX_W-1:0] index_t;
  typedef logic signed [ACC_W-1:0] acc_t;

  // Operand selection, conj(phi_s) against phi_t or e
  logic select_valid;
  tag_t select_tag;
  logic signed [MACS-1:0][1:0][OPERAND_W-1:0] operand_a;
  logic signed [MACS-1:0][1:0][OPERAND_W-1:0] operand_b;
  logic signed [1:0][DR_SAMPLE_W:0] select_error;
  logic [DR_POWER_W-1:0] select_power;
  logic basis_vector;
  index_t [MACS-1:0] basis_row;
  index_t [MACS-1:0] basis_col;

  always_comb begin
    basis_vector = pass_cfg[in_tag.bank].vector;
    for (int mac = 0; mac < MACS; mac++) begin
      basis_row[mac] = pass_cfg[in_tag.bank].mac[mac].row;
      basis_col[mac] = pass_cfg[in_tag.bank].mac[mac].col;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) select_valid <= 1'b0;
    else select_valid <= in_valid;
  end

  always_ff @(posedge clk) begin
    for (int mac = 0; mac < MACS; mac++) begin
      operand_a[mac][0] <= OPERAND_W'(in_basis[basis_row[mac]].i);
      operand_a[mac][1] <= -OPERAND_W'(in_basis[basis_row[mac]].q);
      if (basis_vector) begin
        operand_b[mac] <= in_error;
      end else begin
        operand_b[mac][0] <= OPERAND_W'(in_basis[basis_col[mac]].i);
        operand_b[mac][1] <= OPERAND_W'(in_basis[basis_col[mac]].q);
      end
    end
    select_tag   <= in_tag;
    select_error <= in_error;
    select_power <= in_power;
  end

  // Products
  logic signed [MACS-1:0][1:0][PRODUCT_W-1:0] product;

  for (genvar mac = 0; mac < MACS; mac++) begin : g_mac
    dr_cmul3 #(
        .A_W(OPERAND_W),
        .B_W(OPERAND_W)
    ) u_cmul (
        .clk  (clk),
        .rst_n(rst_n),
        .a_re (operand_a[mac][0]),
        .a_im (operand_a[mac][1]),
        .b_re (operand_b[mac][0]),
        .b_im (operand_b[mac][1]),
        .p_re (product[mac][0]),
        .p_im (product[mac][1])
    );
  end

  // Error and reference energy, in step with the products
  logic [CMUL_LATENCY-1:0] product_valid_pipe;
  tag_t product_tag_pipe[CMUL_LATENCY];
  logic [1:0][2*DR_SAMPLE_W+1:0] error_square;
  logic [2*DR_SAMPLE_W+2:0] error_energy_sum;
  logic [2*DR_SAMPLE_W+2:0] error_energy_sample;
  logic [DR_POWER_W-1:0] power_pipe[CMUL_LATENCY];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      product_valid_pipe <= '0;
    end else begin
      product_valid_pipe <= {product_valid_pipe[CMUL_LATENCY-2:0], select_valid};
    end
  end

  always_ff @(posedge clk) begin
    product_tag_pipe[0] <= select_tag;
    power_pipe[0] <= select_power;
    error_square[0] <= (2 * DR_SAMPLE_W + 2)'($signed(select_error[0]) * $signed(select_error[0]));
    error_square[1] <= (2 * DR_SAMPLE_W + 2)'($signed(select_error[1]) * $signed(select_error[1]));
    error_energy_sample <= error_energy_sum;
    error_energy_sum <= (2 * DR_SAMPLE_W + 3)'(error_square[0])
        + (2 * DR_SAMPLE_W + 3)'(error_square[1]);
    for (int stage = 1; stage < CMUL_LATENCY; stage++) begin
      product_tag_pipe[stage] <= product_tag_pipe[stage-1];
      power_pipe[stage] <= power_pipe[stage-1];
    end
  end

  // Accumulators
  pass_cfg_t accumulate_cfg;
  tag_t accumulate_tag;
  acc_t [MACS-1:0][1:0] accumulator;
  acc_t [MACS-1:0][1:0] accumulator_next;

  assign accumulate_valid = product_valid_pipe[CMUL_LATENCY-1];
  assign accumulate_tag   = product_tag_pipe[CMUL_LATENCY-1];
  assign accumulate_cfg   = pass_cfg[accumulate_tag.bank];
  assign accumulate_bank  = accumulate_tag.bank;
  assign accumulate_last  = accumulate_tag.last;

  always_comb begin
    for (int mac = 0; mac < MACS; mac++) begin
      for (int part = 0; part < 2; part++) begin
        accumulator_next[mac][part] = (accumulate_tag.first ? '0 : $signed(accumulator[mac][part]))
            + ACC_W'($signed(product[mac][part]));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (accumulate_valid && accumulate_tag.accumulate) begin
      accumulator <= accumulator_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      error_energy <= '0;
      reference_energy <= '0;
    end else if (clear) begin
      error_energy <= '0;
      reference_energy <= '0;
    end else if (accumulate_valid && accumulate_tag.accumulate && accumulate_cfg.energy) begin
      error_energy <= error_energy + ACC_W'(error_energy_sample);
      reference_energy <= reference_energy + ACC_W'(power_pipe[CMUL_LATENCY-1]);
    end
  end

  // End of pass: hold the sums, then write them out one per cycle
  acc_t [MACS-1:0][1:0] held;
  logic [MACS-1:0] held_enable;
  logic held_vector;
  entry_t held_base;
  logic [MAC_W:0] store_index;

  assign capture = accumulate_valid && accumulate_tag.accumulate && accumulate_tag.last;

  always_ff @(posedge clk) begin
    if (capture) begin
      held <= accumulator_next;
      held_vector <= accumulate_cfg.vector;
      held_base <= accumulate_cfg.base;
      for (int mac = 0; mac < MACS; mac++) held_enable[mac] <= accumulate_cfg.mac[mac].enable;
    end
  end

  acc_t store_re;
  acc_t store_im;
  logic [ACC_W-1:0] store_magnitude;

  always_comb begin
    store_re = held[store_index[MAC_W-1:0]][0];
    store_im = held[store_index[MAC_W-1:0]][1];
    store_magnitude = (store_re[ACC_W-1] ? ACC_W'(-store_re) : ACC_W'(store_re))
        | (store_im[ACC_W-1] ? ACC_W'(-store_im) : ACC_W'(store_im));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      store_busy <= 1'b0;
      store_index <= '0;
      entry_wr_en <= 1'b0;
      matrix_magnitude <= '0;
      vector_magnitude <= '0;
    end else begin
      entry_wr_en <= 1'b0;
      if (clear) begin
        matrix_magnitude <= '0;
        vector_magnitude <= '0;
      end
      if (capture) begin
        store_busy  <= 1'b1;
        store_index <= '0;
      end else if (store_busy) begin
        store_index <= store_index + (MAC_W + 1)'(1);
        if (store_index == (MAC_W + 1)'(MACS - 1)) store_busy <= 1'b0;
        if (held_enable[store_index[MAC_W-1:0]]) begin
          entry_wr_en <= 1'b1;
          if (held_vector) vector_magnitude <= vector_magnitude | store_magnitude;
          else matrix_magnitude <= matrix_magnitude | store_magnitude;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    entry_wr_addr <= held_base + entry_t'(store_index);
    entry_wr_data <= {store_im, store_re};
  end

`ifndef SYNTHESIS
  // A hold is never overwritten
  assert property (@(posedge clk) disable iff (!rst_n) capture |-> !store_busy);
`endif

endmodule
