// Actuator request arbiter of one path, between dr_regs and the loop. A
// software request waits in a one-entry register, so its ready leaves a flop
// and never follows the loop. The held request goes to the actuator only while
// the loop offers nothing and the lock is low, and is refused here when the
// lock is high. The actuator answers exactly one cycle after it accepts, so a
// registered owner bit routes each answer back to its requester.
module dr_dpd_arb
  import dr_pkg::*;
#(
    parameter type req_t = dr_dpd_req_t,
    parameter type rsp_t = dr_dpd_rsp_t
) (
    input logic clk,
    input logic rst_n,

    input logic lock,

    // Software, from dr_regs
    input  logic sw_req_valid,
    output logic sw_req_ready,
    input  req_t sw_req,
    output logic sw_rsp_valid,
    output rsp_t sw_rsp,

    // Loop, from dr_adapt
    input  logic loop_req_valid,
    output logic loop_req_ready,
    input  req_t loop_req,
    output logic loop_rsp_valid,
    output rsp_t loop_rsp,

    // Actuator
    output logic act_req_valid,
    input  logic act_req_ready,
    output req_t act_req,
    input  logic act_rsp_valid,
    input  rsp_t act_rsp
);

  logic sw_empty_q;
  logic sw_empty_d;
  req_t sw_held_q;
  logic sw_take;
  logic sw_grant;
  logic sw_accept;
  logic sw_refuse;
  logic loop_accept;
  logic sw_owner_q;
  logic sw_refused_q;

  // Software holding register
  assign sw_req_ready = sw_empty_q;
  assign sw_take = sw_req_valid && sw_empty_q;
  assign sw_empty_d = sw_empty_q ? !sw_req_valid : sw_accept || sw_refuse;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sw_empty_q <= 1'b1;
      sw_held_q  <= '0;
    end else begin
      sw_empty_q <= sw_empty_d;
      if (sw_take) begin
        sw_held_q <= sw_req;
      end
    end
  end

  // Request side
  assign sw_grant = !sw_empty_q && !lock && !loop_req_valid;
  assign act_req_valid = loop_req_valid || sw_grant;
  assign act_req = loop_req_valid ? loop_req : sw_held_q;
  assign loop_req_ready = act_req_ready;

  assign loop_accept = loop_req_valid && act_req_ready;
  assign sw_accept = sw_grant && act_req_ready;
  assign sw_refuse = !sw_empty_q && lock;

  // Answer routing
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sw_owner_q   <= 1'b0;
      sw_refused_q <= 1'b0;
    end else begin
      sw_owner_q   <= sw_accept;
      sw_refused_q <= sw_refuse;
    end
  end

  always_comb begin
    sw_rsp = act_rsp;
    if (sw_refused_q) begin
      sw_rsp = '0;
      sw_rsp.refused = 1'b1;
    end
  end

  assign sw_rsp_valid = (act_rsp_valid && sw_owner_q) || sw_refused_q;
  assign loop_rsp_valid = act_rsp_valid && !sw_owner_q;
  assign loop_rsp = act_rsp;

`ifndef SYNTHESIS
  logic loop_owner_q;
  logic ready_next_q;
  logic sw_owed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loop_owner_q <= 1'b0;
      ready_next_q <= 1'b1;
      sw_owed_q    <= 1'b0;
    end else begin
      loop_owner_q <= loop_accept;
      ready_next_q <= sw_empty_d;
      sw_owed_q    <= sw_take || (sw_owed_q && !sw_rsp_valid);
    end
  end

  a_ready_from_flop :
  assert property (@(posedge clk) disable iff (!rst_n) sw_req_ready == ready_next_q);

  a_one_grant :
  assert property (@(posedge clk) disable iff (!rst_n) !(loop_accept && sw_accept));

  a_answer_follows_accept :
  assert property (@(posedge clk) disable iff (!rst_n)
      act_rsp_valid == (sw_owner_q || loop_owner_q));

  a_sw_answer_owed :
  assert property (@(posedge clk) disable iff (!rst_n) sw_rsp_valid |-> sw_owed_q);

  a_sw_one_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) sw_take |-> !sw_owed_q || sw_rsp_valid);

  a_sw_answered_once :
  assert property (@(posedge clk) disable iff (!rst_n) !(sw_owner_q && sw_refused_q));

  a_locked_never_reaches :
  assert property (@(posedge clk) disable iff (!rst_n) lock && !loop_req_valid |-> !act_req_valid);

  a_loop_wins :
  assert property (@(posedge clk) disable iff (!rst_n)
      loop_req_valid |-> act_req_valid && act_req == loop_req && loop_req_ready == act_req_ready);

  a_loop_request_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      loop_req_valid && !loop_req_ready |=> loop_req_valid && $stable(
      loop_req
  ));
`endif

endmodule
