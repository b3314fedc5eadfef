// Two one-branch actuators wired as a dual-band pair, for the proof that both
// make every bank swap in the same cycle
module dr_dpd_pair_formal
  import dr_pkg::*;
(
    input logic              clk,
    input logic              rst_n,
    input logic              frame_strobe,
    input logic              pair,
    input logic              pair_swap,
    input logic        [1:0] bypass,
    input dr_pair_t    [1:0] in,
    input logic        [1:0] req_valid,
    input dr_dpd_req_t [1:0] req
);

  localparam dr_cfg_t SMALL_CFG = '{
      paths: 2,
      carriers: 1,
      generators: 1,
      pulse_taps: 1,
      branches: 1,
      lut_bins: 128,
      coeffs: 1,
      capture_depth: 8192,
      memory_depth: 16,
      rx_chains: 1
  };
  localparam int unsigned SIDES = 2;

  dr_dpd_power_t  [SIDES-1:0] partner_power;
  logic           [SIDES-1:0] pair_pending;
  dr_dpd_status_t [SIDES-1:0] status;
  dr_pair_t       [SIDES-1:0] out;
  logic           [SIDES-1:0] req_ready;
  logic           [SIDES-1:0] rsp_valid;
  dr_dpd_rsp_t    [SIDES-1:0] rsp;
  logic           [SIDES-1:0] saturation;

  // Side 0 is band A on the even path, side 1 band B
  for (genvar side = 0; side < SIDES; side++) begin : g_side
    dr_dpd_act #(
        .CFG  (SMALL_CFG),
        .req_t(dr_dpd_req_t),
        .rsp_t(dr_dpd_rsp_t)
    ) u_act (
        .clk             (clk),
        .rst_n           (rst_n),
        .bypass          (bypass[side]),
        .frame_strobe    (frame_strobe),
        .pair            (pair),
        .pair_swap       (pair_swap),
        .partner_pending (pair_pending[1-side]),
        .pair_pending    (pair_pending[side]),
        .partner_power_in(partner_power[1-side]),
        .partner_power   (partner_power[side]),
        .in              (in[side]),
        .out             (out[side]),
        .req_valid       (req_valid[side]),
        .req_ready       (req_ready[side]),
        .req             (req[side]),
        .rsp_valid       (rsp_valid[side]),
        .rsp             (rsp[side]),
        .status          (status[side]),
        .saturation      (saturation[side])
    );
  end

  // Active banks and pair mode of the cycle before
  logic [SIDES-1:0] previous_bank;
  logic             previous_pair;
  logic [SIDES-1:0] swapped;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      previous_bank <= '0;
      previous_pair <= 1'b0;
    end else begin
      previous_bank <= {status[1].active_bank, status[0].active_bank};
      previous_pair <= pair;
    end
  end

  assign swapped = {status[1].active_bank, status[0].active_bank} ^ previous_bank;

  // A swap decided in pair mode happens on both sides or on neither
  f_pair_common_swap :
  assert property (@(posedge clk) !rst_n || !previous_pair || (swapped[0] == swapped[1]));

  // The exchanged flags say exactly whether a bank was pending
  f_pair_flag_a :
  assert property (@(posedge clk) !rst_n || !pair_pending[0] || (|status[0].bank_pending));

  f_pair_flag_b :
  assert property (@(posedge clk) !rst_n || !pair_pending[1] || (|status[1].bank_pending));

endmodule
