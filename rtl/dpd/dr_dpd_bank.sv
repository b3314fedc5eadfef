// Actuator bank control. Each request is decided against the active, valid
// and pending flags at the start of its cycle and answered one cycle later,
// and a pending commit is applied at the frame strobe. In pair mode every
// commit is held pending, and the pending bank swaps only together with the
// partner's, at a strobe or pair pulse. An accepted LUT write leaves
// registered, and each branch registers it once more before its RAMs.
module dr_dpd_bank
  import dr_pkg::*;
#(
    parameter dr_cfg_t CFG = DR_CFG_DEFAULT,
    parameter type req_t = dr_dpd_req_t,
    parameter type rsp_t = dr_dpd_rsp_t
) (
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             frame_strobe,
    input  logic                             pair,
    input  logic                             pair_swap,
    input  logic                             partner_pending,
    output logic                             pair_pending,
    output logic                             pair_wait,
    input  logic                             req_valid,
    output logic                             req_ready,
    input  req_t                             req,
    output logic                             rsp_valid,
    output rsp_t                             rsp,
    output logic                             active_bank,
    output logic           [            1:0] bank_valid,
    output logic           [            1:0] bank_pending,
    output dr_dpd_struct_t [            1:0] bank_struct,
    output logic                             lut_write,
    output logic                             lut_write_bank,
    output logic           [DR_BRANCH_W-1:0] lut_write_branch,
    output logic           [   DR_BIN_W-1:0] lut_write_bin,
    output dr_iq_t                           lut_write_value
);

  localparam int unsigned BRANCHES = CFG.branches;

  logic accept;
  logic idle_target;
  logic refused;
  logic apply_strobe;
  logic apply_pair;
  logic apply;

  assign accept = req_valid && req_ready;

  // Refusal rules
  assign idle_target = (req.bank != active_bank) && !bank_pending[req.bank];

  always_comb begin
    unique case (req.op)
      DR_DPD_OP_LUT: refused = !idle_target || (32'(req.branch) >= BRANCHES);
      DR_DPD_OP_STRUCT: refused = !idle_target;
      DR_DPD_OP_COMMIT:
      refused = (req.bank == active_bank) || !bank_valid[req.bank] || (|bank_pending);
      default: refused = 1'b1;
    endcase
  end

  // Only one bank can be pending, and never the active one
  assign apply_strobe = !pair && frame_strobe && (|bank_pending);

  // Both sides of a pair judge the flags of the cycle before, so that they
  // see the same two flags and swap in the same cycle. Our own pending
  // state of this cycle is never used, because the partner cannot see it.
  assign apply_pair = pair && pair_pending && partner_pending && (frame_strobe || pair_swap);
  assign apply = apply_strobe || apply_pair;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_ready <= 1'b0;
    end else begin
      req_ready <= 1'b1;
    end
  end

  // Bank state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_bank  <= 1'b0;
      bank_valid   <= '0;
      bank_pending <= '0;
      bank_struct  <= '0;
    end else begin
      if (apply) begin
        active_bank  <= bank_pending[1];
        bank_pending <= '0;
      end

      if (accept && !refused) begin
        unique case (req.op)
          DR_DPD_OP_LUT: bank_valid[req.bank] <= 1'b0;
          DR_DPD_OP_STRUCT: begin
            bank_struct[req.bank] <= req.structure;
            bank_valid[req.bank]  <= 1'b1;
          end
          DR_DPD_OP_COMMIT: begin
            if (req.at_strobe || pair) begin
              bank_pending[req.bank] <= 1'b1;
            end else begin
              active_bank <= req.bank;
            end
          end
          default: ;
        endcase
      end
    end
  end

  // Pair flags, the pending one goes to the partner
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pair_pending <= 1'b0;
      pair_wait    <= 1'b0;
    end else begin
      pair_pending <= pair && (|bank_pending) && !apply;
      pair_wait    <= pair && (|bank_pending) && !apply && !partner_pending;
    end
  end

  // Response
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_valid <= 1'b0;
      rsp       <= '0;
    end else begin
      rsp_valid   <= accept;
      rsp         <= '0;
      rsp.refused <= refused;
    end
  end

  // LUT write, one cycle after the request
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lut_write <= 1'b0;
    end else begin
      lut_write <= accept && !refused && (req.op == DR_DPD_OP_LUT);
    end
  end

  always_ff @(posedge clk) begin
    lut_write_bank   <= req.bank;
    lut_write_branch <= req.branch;
    lut_write_bin    <= req.bin;
    lut_write_value  <= req.value;
  end

`ifndef SYNTHESIS
  logic past_accept;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      past_accept <= 1'b0;
    end else begin
      past_accept <= accept;
    end
  end

  a_one_response :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_valid == past_accept);

  a_single_pending :
  assert property (@(posedge clk) disable iff (!rst_n) !(&bank_pending));

  a_pending_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !bank_pending[active_bank]);

  a_write_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    lut_write |-> (lut_write_bank != active_bank) && !bank_pending[lut_write_bank]);

  a_active_valid_after_commit :
  assert property (@(posedge clk) disable iff (!rst_n)
    accept && !refused && (req.op == DR_DPD_OP_COMMIT) && !req.at_strobe && !pair
    |=> bank_valid[active_bank]);

  a_pair_commit_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
    accept && !refused && (req.op == DR_DPD_OP_COMMIT) && pair |=> bank_pending[$past(
      req.bank
  )]);

  a_pair_flag_pending :
  assert property (@(posedge clk) disable iff (!rst_n) pair_pending |-> |bank_pending);

  a_pair_swap_needs_partner :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      pair
  ) && $changed(
      active_bank
  ) |-> $past(
      pair_pending && partner_pending
  ));
`endif

`ifdef FORMAL
  `include "dr_formal_reset.svh"

  // Writes reach only the idle bank
  f_write_idle :
  assert property (@(posedge clk)
    !rst_n || !lut_write || ((lut_write_bank != active_bank) && !bank_pending[lut_write_bank]));

  f_pending_idle :
  assert property (@(posedge clk) !rst_n || !bank_pending[active_bank]);

  f_pair_flag_pending :
  assert property (@(posedge clk) !rst_n || !pair_pending || (|bank_pending));
`endif

endmodule
