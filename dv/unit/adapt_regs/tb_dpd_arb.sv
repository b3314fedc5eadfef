// dr_dpd_arb against the outcomes for software and the loop on one actuator
module tb_dpd_arb;
  import dr_pkg::*;

  localparam int CYCLES = 20000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   cycle = 0;
  int   errors = 0;
  int   checks = 0;

  always #1 clk = !clk;

  always @(posedge clk) cycle <= cycle + 1;

  logic lock = 1'b0;
  logic sw_req_valid = 1'b0;
  logic sw_req_ready;
  dr_dpd_req_t sw_req = '0;
  logic sw_rsp_valid;
  dr_dpd_rsp_t sw_rsp;
  logic loop_req_valid = 1'b0;
  logic loop_req_ready;
  dr_dpd_req_t loop_req = '0;
  logic loop_rsp_valid;
  dr_dpd_rsp_t loop_rsp;
  logic act_req_valid;
  logic act_req_ready = 1'b0;
  dr_dpd_req_t act_req;
  logic act_rsp_valid = 1'b0;
  dr_dpd_rsp_t act_rsp = '0;

  dr_dpd_arb u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .lock          (lock),
      .sw_req_valid  (sw_req_valid),
      .sw_req_ready  (sw_req_ready),
      .sw_req        (sw_req),
      .sw_rsp_valid  (sw_rsp_valid),
      .sw_rsp        (sw_rsp),
      .loop_req_valid(loop_req_valid),
      .loop_req_ready(loop_req_ready),
      .loop_req      (loop_req),
      .loop_rsp_valid(loop_rsp_valid),
      .loop_rsp      (loop_rsp),
      .act_req_valid (act_req_valid),
      .act_req_ready (act_req_ready),
      .act_req       (act_req),
      .act_rsp_valid (act_rsp_valid),
      .act_rsp       (act_rsp)
  );

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      if (errors < 20) $display("ERROR cycle %0d: %s", cycle, what);
    end
  endtask

  // Requests carry their source in value.q and a serial number in value.i
  localparam logic [15:0] FROM_SW = 16'h5157;
  localparam logic [15:0] FROM_LOOP = 16'h1007;

  // Expected answers, one per accepted request, due in the next cycle
  bit sw_due = 1'b0;
  bit sw_due_refused;
  bit loop_due = 1'b0;
  bit loop_due_refused;
  bit sw_waiting = 1'b0;
  int sw_serial = 0;
  int loop_serial = 0;
  int both_offered = 0;
  int refused_by_lock = 0;
  int sw_reached = 0;
  int loop_reached = 0;
  bit answer_refused;

  always @(posedge clk) begin
    if (rst_n) begin
      // Answers of the previous cycle's acceptances
      check(sw_rsp_valid == sw_due, $sformatf(
            "software answer %0d, expected %0d", sw_rsp_valid, sw_due));
      if (sw_rsp_valid && sw_due) begin
        check(sw_rsp.refused == sw_due_refused, "software answer carries the wrong refusal");
      end
      check(loop_rsp_valid == loop_due, $sformatf(
            "loop answer %0d, expected %0d", loop_rsp_valid, loop_due));
      if (loop_rsp_valid && loop_due) begin
        check(loop_rsp.refused == loop_due_refused, "loop answer carries the wrong refusal");
      end
      sw_due = 1'b0;
      loop_due = 1'b0;

      // Actuator stand-in answers one cycle after it accepts
      answer_refused = $urandom_range(1, 0);
      act_rsp_valid   <= act_req_valid && act_req_ready;
      act_rsp.refused <= answer_refused;

      if (loop_req_valid && sw_req_valid && !lock && act_req_ready) both_offered++;
      if (act_req_valid && act_req_ready) begin
        if (act_req.value.q == FROM_LOOP) begin
          check(loop_req_valid && act_req == loop_req, "loop request changed on its way");
          loop_due = 1'b1;
          loop_due_refused = answer_refused;
          loop_reached++;
        end else begin
          check(act_req.value.q == FROM_SW && sw_req_valid && act_req == sw_req,
                "software request changed on its way");
          check(!lock, "software request reached the actuator while locked");
          check(!loop_req_valid, "software request went ahead of the loop");
          sw_due = 1'b1;
          sw_due_refused = answer_refused;
          sw_reached++;
        end
      end
      if (sw_req_valid && sw_req_ready && lock) begin
        sw_due = 1'b1;
        sw_due_refused = 1'b1;
        refused_by_lock++;
      end
      if (loop_req_valid && act_req_ready) begin
        check(loop_req_ready, "loop request not taken by a ready actuator");
      end
    end
  end

  // Stimulus: the loop streams requests, software waits for each answer as dr_regs does
  always @(posedge clk) begin
    if (!rst_n) begin
      act_req_ready <= 1'b0;
    end else begin
      act_req_ready <= $urandom_range(15, 0) != 0;
      if ($urandom_range(40, 0) == 0) lock <= !lock;

      if (loop_req_valid && loop_req_ready) loop_req_valid <= 1'b0;
      if ((!loop_req_valid || loop_req_ready) && $urandom_range(2, 0) == 0) begin
        loop_req_valid <= 1'b1;
        loop_req <= $urandom;
        loop_req.value.q <= FROM_LOOP;
        loop_req.value.i <= 16'(loop_serial++);
      end

      if (sw_rsp_valid) sw_waiting <= 1'b0;
      if (sw_req_valid && sw_req_ready) begin
        sw_req_valid <= 1'b0;
        sw_waiting   <= 1'b1;
      end else if (!sw_req_valid && !sw_waiting && $urandom_range(1, 0) == 0) begin
        sw_req_valid <= 1'b1;
        sw_req <= $urandom;
        sw_req.value.q <= FROM_SW;
        sw_req.value.i <= 16'(sw_serial++);
      end
    end
  end

  initial begin
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (CYCLES) @(posedge clk);
    $display(
        "loop requests %0d, software requests %0d reached, %0d refused by the lock, %0d contested",
        loop_reached, sw_reached, refused_by_lock, both_offered);
    check(loop_reached > 1000 && sw_reached > 100 && refused_by_lock > 100 && both_offered > 100,
          "a case was not reached");
    $display("%0d checks, %0d errors", checks, errors);
    if (errors == 0) $display("PASS");
    else $display("FAIL");
    $finish;
  end

endmodule
