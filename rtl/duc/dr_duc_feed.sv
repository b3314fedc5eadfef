// Carrier FIFO, pull schedule, underflow debt and gain for one carrier
//
// Samples wait in an 8-entry FIFO and are pulled on the carrier's own slots of
// the 12-cycle schedule. A start (enable, rate change, or a carrier still
// underflowing at a frame strobe) flushes the FIFO and holds the filter histories clear for
// 12 cycles, then the first pull waits for a prefill of four samples.
module dr_duc_feed
  import dr_pkg::*;
  import dr_duc_pkg::*;
#(
    parameter int unsigned CARRIER = 0
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic     [   SLOT_W-1:0] slot,
    input  logic                     enable,
    input  dr_rate_e                 rate,
    input  logic     [DR_GAIN_W-1:0] gain,
    input  logic                     frame_strobe,
    input  logic                     s_tvalid,
    output logic                     s_tready,
    input  logic     [         31:0] s_tdata,
    output dr_iq_t                   sample,
    output logic                     clear,
    output logic                     live,
    output logic                     underflow
);

  localparam rate_masks_t PULL_MASKS = pull_masks(CARRIER);
  localparam int unsigned ROUND_SHIFT = 14;
  localparam int unsigned GAIN_PRODUCT_W = DR_SAMPLE_W + DR_GAIN_W + 1;
  localparam logic signed [63:0] ROUND_HALF = 64'sd1 <<< (ROUND_SHIFT - 1);

  logic                   enable_q;
  dr_rate_e               rate_q;
  logic                   strobe_q;
  logic                   running;
  logic     [  AGE_W-1:0] age;
  logic     [COUNT_W-1:0] count;
  logic     [FIFO_AW-1:0] write_ptr;
  logic     [FIFO_AW-1:0] read_ptr;
  logic     [ DEBT_W-1:0] debt;
  logic                   missed;

  logic                   handshake;
  logic                   push;
  logic                   discard;
  logic                   pull_slot;
  logic                   pop;
  logic                   miss;
  logic                   filled;
  logic                   start;
  dr_iq_t                 head;

  // Start and handshake
  assign start = enable && (!enable_q || rate != rate_q || (strobe_q && missed));
  assign s_tready = enable && !start && count < COUNT_W'(FIFO_DEPTH);
  assign handshake = s_tvalid && s_tready;
  // A sample arriving in the cycle of its own missed slot is late as well
  assign push = handshake && debt == '0 && !miss;
  assign discard = handshake && (debt != '0 || miss);

  // Pull decision
  assign pull_slot = enable && !start && PULL_MASKS[rate][slot];
  assign filled = age >= AGE_W'(CLEAR_CYCLES) && count >= COUNT_W'(PREFILL);
  assign pop = pull_slot && (running ? count != '0 : filled);
  assign miss = pull_slot && running && count == '0;

  assign clear = !enable || start || (!running && age < AGE_W'(CLEAR_CYCLES));
  assign live = enable && !start;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_q <= 1'b0;
      rate_q   <= DR_RATE_122M88;
      strobe_q <= 1'b0;
    end else begin
      enable_q <= enable;
      rate_q   <= rate;
      strobe_q <= frame_strobe;
    end
  end

  // FIFO and debt state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running <= 1'b0;
      age <= '0;
      count <= '0;
      write_ptr <= '0;
      read_ptr <= '0;
      debt <= '0;
      missed <= 1'b0;
      underflow <= 1'b0;
    end else begin
      underflow <= miss;
      if (!enable || start) begin
        running <= 1'b0;
        age <= start ? AGE_W'(1) : '0;
        count <= '0;
        write_ptr <= '0;
        read_ptr <= '0;
        debt <= '0;
        missed <= 1'b0;
      end else begin
        if (pop) running <= 1'b1;
        if (pull_slot && running) missed <= miss;
        if (age < AGE_W'(CLEAR_CYCLES)) age <= age + AGE_W'(1);
        count <= count + COUNT_W'(push) - COUNT_W'(pop);
        if (push) write_ptr <= write_ptr + FIFO_AW'(1);
        if (pop) read_ptr <= read_ptr + FIFO_AW'(1);
        if (miss && !discard && debt != '1) debt <= debt + DEBT_W'(1);
        else if (discard && !miss) debt <= debt - DEBT_W'(1);
      end
    end
  end

  dr_ram_1r1w #(
      .DEPTH(FIFO_DEPTH),
      .WIDTH(32)
  ) u_storage (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (push),
      .wr_addr(write_ptr),
      .wr_data(s_tdata),
      .rd_en  (pop),
      .rd_addr(read_ptr),
      .rd_data(head)
  );

  // Gain pipeline: read, multiply, round
  logic                             head_valid;
  logic        [     DR_GAIN_W-1:0] head_gain;
  logic signed [GAIN_PRODUCT_W-1:0] product_i;
  logic signed [GAIN_PRODUCT_W-1:0] product_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) head_valid <= 1'b0;
    else head_valid <= pop;
  end

  always_ff @(posedge clk) begin
    head_gain <= gain;
    if (head_valid) begin
      product_i <= head.i * $signed({1'b0, head_gain});
      product_q <= head.q * $signed({1'b0, head_gain});
    end else begin
      product_i <= '0;
      product_q <= '0;
    end
    if (clear) begin
      sample <= '0;
    end else begin
      sample.i <= dr_saturate((64'(product_i) + ROUND_HALF) >>> ROUND_SHIFT);
      sample.q <= dr_saturate((64'(product_q) + ROUND_HALF) >>> ROUND_SHIFT);
    end
  end

`ifndef SYNTHESIS
  // FIFO, debt and handshake invariants
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> count < COUNT_W'(FIFO_DEPTH));
  a_no_underrun :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> count != '0);
  a_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n) count <= COUNT_W'(FIFO_DEPTH));
  a_debt_empty :
  assert property (@(posedge clk) disable iff (!rst_n) debt != '0 |-> count == '0);
  a_disabled_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !enable |-> !s_tready && !pop);
  a_fill_before_run :
  assert property (@(posedge clk) disable iff (!rst_n)
      pop && !running |-> count >= COUNT_W'(PREFILL));
`endif

endmodule
