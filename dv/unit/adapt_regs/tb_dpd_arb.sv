// dr_dpd_arb against the outcomes for software and the loop on one actuator
module tb_dpd_arb;
  import dr_pkg::*;

  localparam int CYCLES = 40000;
  localparam int PHASE_CYCLES = 400;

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

  // Traffic mix of one phase, as chances out of 256 per cycle
  class arb_phase;
    rand int unsigned ready_chance;
    rand int unsigned lock_chance;
    rand int unsigned loop_chance;
    rand int unsigned sw_chance;
    rand bit sw_streams;

    constraint c_chances {
      ready_chance inside {[64 : 256]};
      lock_chance inside {[0 : 24]};
      loop_chance inside {[0 : 224]};
      sw_chance inside {[32 : 256]};
      sw_streams dist {
        0 := 2,
        1 := 1
      };
    }
  endclass

  // Inputs of one cycle
  class arb_cycle;
    rand bit [7:0] ready_draw;
    rand bit [7:0] lock_draw;
    rand bit [7:0] loop_draw;
    rand bit [7:0] sw_draw;
    rand bit act_refuses;
    rand dr_dpd_req_t loop_item;
    rand dr_dpd_req_t sw_item;
  endclass

  arb_phase phase = new();
  arb_cycle item = new();

  covergroup sw_answer_cg with function sample (bit refused_by_lock, int wait_cycles, bit streamed);
    cp_refused: coverpoint refused_by_lock;
    cp_wait: coverpoint wait_cycles {
      bins first = {0}; bins short_wait = {[1 : 3]}; bins long_wait = {[4 : $]};
    }
    cp_streamed: coverpoint streamed;
    x_refused_wait: cross cp_refused, cp_wait;
  endgroup

  sw_answer_cg sw_answer_cov = new();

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

  // Holding register as the rule defines it
  bit held = 1'b0;
  dr_dpd_req_t held_req;
  int held_wait;
  bit held_streamed;
  bit take_now;

  // Answers due in the next cycle
  bit sw_due = 1'b0;
  bit sw_due_refused;
  bit loop_due = 1'b0;
  bit loop_due_refused;
  bit next_sw_due;
  bit next_sw_refused;
  bit next_loop_due;
  bit next_loop_refused;

  bit sw_waiting = 1'b0;
  int sw_serial = 0;
  bit sw_offer_now;
  int phase_count = 0;
  int loop_serial = 0;

  int sw_accepted_first = 0;
  int sw_accepted_later = 0;
  int refused_first = 0;
  int refused_later = 0;
  int contested = 0;
  int taken_in_answer = 0;
  int loop_reached = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      // Ready and request side of this cycle
      check(sw_req_ready == !held, $sformatf(
            "software ready %0d with the register %s", sw_req_ready, held ? "full" : "empty"));
      if (loop_req_valid) begin
        check(act_req_valid && act_req == loop_req, "loop request did not reach the actuator");
        check(loop_req_ready == act_req_ready, "loop ready differs from the actuator ready");
      end else if (held && !lock) begin
        check(act_req_valid && act_req == held_req, "held software request not offered");
      end else begin
        check(!act_req_valid, "actuator request with nothing to offer");
      end

      // Answers due from the previous cycle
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

      // Outcomes at the end of this cycle
      next_sw_due = 1'b0;
      next_sw_refused = 1'b0;
      next_loop_due = 1'b0;
      next_loop_refused = 1'b0;
      if (loop_req_valid && act_req_ready) begin
        next_loop_due = 1'b1;
        next_loop_refused = item.act_refuses;
        loop_reached++;
      end
      take_now = sw_req_valid && !held;
      if (take_now && sw_due) taken_in_answer++;
      if (held) begin
        if (loop_req_valid && !lock) contested++;
        if (lock) begin
          next_sw_due = 1'b1;
          next_sw_refused = 1'b1;
          if (held_wait == 0) refused_first++;
          else refused_later++;
          sw_answer_cov.sample(1'b1, held_wait, held_streamed);
          held = 1'b0;
        end else if (!loop_req_valid && act_req_ready) begin
          next_sw_due = 1'b1;
          next_sw_refused = item.act_refuses;
          if (held_wait == 0) sw_accepted_first++;
          else sw_accepted_later++;
          sw_answer_cov.sample(1'b0, held_wait, held_streamed);
          held = 1'b0;
        end else begin
          held_wait++;
        end
      end
      if (take_now) begin
        held = 1'b1;
        held_req = sw_req;
        held_wait = 0;
        held_streamed = phase.sw_streams;
      end
      sw_due = next_sw_due;
      sw_due_refused = next_sw_refused;
      loop_due = next_loop_due;
      loop_due_refused = next_loop_refused;

      // Actuator stand-in answers one cycle after it accepts
      act_rsp_valid   <= act_req_valid && act_req_ready;
      act_rsp.refused <= item.act_refuses;
    end else begin
      held = 1'b0;
      sw_due = 1'b0;
      loop_due = 1'b0;
    end
  end

  // Stimulus: the loop streams requests, software waits for each answer as
  // dr_regs does, or in streaming phases offers the next one at once
  always @(posedge clk) begin
    if (rst_n) begin
      if (cycle % PHASE_CYCLES == 0) begin
        phase_count++;
        if (!phase.randomize() with {
              phase_count % 4 == 0 -> loop_chance == 0;
              phase_count % 4 == 1 -> lock_chance == 0;
              phase_count % 4 == 2 -> ready_chance == 256;
            }) begin
          errors++;
        end
      end
      // Per-cycle draws stay unconstrained, because a solver call in every
      // cycle would take most of the run time
      if (!item.randomize()) errors++;
      item.loop_item.value.q = FROM_LOOP;
      item.loop_item.value.i = 16'(loop_serial);
      item.sw_item.value.q   = FROM_SW;
      item.sw_item.value.i   = 16'(sw_serial);

      act_req_ready <= int'(item.ready_draw) < phase.ready_chance;
      if (int'(item.lock_draw) < phase.lock_chance) lock <= !lock;

      if (loop_req_valid && loop_req_ready) loop_req_valid <= 1'b0;
      if ((!loop_req_valid || loop_req_ready) && int'(item.loop_draw) < phase.loop_chance) begin
        loop_req_valid <= 1'b1;
        loop_req <= item.loop_item;
        loop_serial++;
      end

      if (sw_rsp_valid) sw_waiting <= 1'b0;
      if (sw_req_valid && sw_req_ready) begin
        sw_req_valid <= 1'b0;
        sw_waiting   <= 1'b1;
      end
      if (phase.sw_streams ? !sw_req_valid || sw_req_ready :
          !sw_req_valid && (!sw_waiting || sw_rsp_valid)) begin
        sw_offer_now = int'(item.sw_draw) < phase.sw_chance;
      end else begin
        sw_offer_now = 1'b0;
      end
      if (sw_offer_now) begin
        sw_req_valid <= 1'b1;
        sw_req <= item.sw_item;
        sw_serial++;
      end
    end
  end

  initial begin
    if (!phase.randomize()) errors++;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (CYCLES) @(posedge clk);
    $display("loop requests %0d", loop_reached);
    $display("software accepted first %0d, later %0d, refused first %0d, later %0d",
             sw_accepted_first, sw_accepted_later, refused_first, refused_later);
    $display("contested cycles %0d, taken in the answer cycle %0d", contested, taken_in_answer);
    check(
        loop_reached > 1000 && sw_accepted_first > 100 && sw_accepted_later > 100 &&
              refused_first > 100 && refused_later > 20 && contested > 100 &&
              taken_in_answer > 100,
        "a case was not reached");
    $display("%0d checks, %0d errors", checks, errors);
    if (errors == 0) $display("PASS");
    else $display("FAIL");
    $finish;
  end

endmodule
