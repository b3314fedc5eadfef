// Gain, output queue and AXI4-Stream master of one DDC carrier
//
// The decimated sample is scaled by the carrier gain, rounded and clipped to
// 16 bits, and offered to a queue of nine beats: eight in a FIFO and the
// presented beat in the output register. The chain cannot wait, so a sample
// that finds the queue full is dropped and counted. When the carrier stops,
// the presented beat stays until it is taken and the FIFO behind it is
// drained and counted one sample per cycle.
module dr_ddc_out
  import dr_pkg::*;
  import dr_ddc_pkg::*;
(
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          enable,
    input  logic                          start,
    input  logic                          stop,
    input  dr_rate_e                      rate,
    input  logic      [    DR_GAIN_W-1:0] gain,
    input  dr_rx_iq_t                     sample,
    input  logic                          sample_valid,
    input  logic                          ref_window,
    input  logic                          ref_frame_start,
    output logic                          m_axis_tvalid,
    input  logic                          m_axis_tready,
    output logic      [             31:0] m_axis_tdata,
    output logic      [DR_RX_TUSER_W-1:0] m_axis_tuser,
    output logic                          fifo_drop,
    output logic                          saturation
);

  localparam int unsigned FIFO_DEPTH = DDC_QUEUE_DEPTH - 1;
  localparam int unsigned SCALED_W = DDC_WIDE_W + DR_GAIN_W + 1;

  typedef logic signed [SCALED_W-1:0] scaled_t;

  typedef struct packed {
    logic [DR_RX_TUSER_W-1:0] user;
    dr_iq_t                   data;
  } beat_t;

  // Cycles since the start of the run
  logic [DDC_AGE_W-1:0] age;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) age <= '0;
    else if (start) age <= DDC_AGE_W'(1);
    else if (age != '1) age <= age + DDC_AGE_W'(1);
  end

  // Gain, then round and clip
  scaled_t scaled_i;
  scaled_t scaled_q;
  logic    scaled_valid;
  dr_iq_t  rounded;
  logic    rounded_clipped;
  logic    rounded_valid;

  function automatic scaled_t round_half(input scaled_t value);
    return (value + (scaled_t'(1) <<< (DDC_GAIN_SHIFT - 1))) >>> DDC_GAIN_SHIFT;
  endfunction

  function automatic logic clipped(input scaled_t value);
    return 64'(round_half(value)) != 64'(dr_saturate(64'(round_half(value))));
  endfunction

  always_ff @(posedge clk) begin
    scaled_i <= sample.i * $signed({1'b0, gain});
    scaled_q <= sample.q * $signed({1'b0, gain});
    rounded.i <= dr_saturate(64'(round_half(scaled_i)));
    rounded.q <= dr_saturate(64'(round_half(scaled_q)));
    rounded_clipped <= clipped(scaled_i) || clipped(scaled_q);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scaled_valid  <= 1'b0;
      rounded_valid <= 1'b0;
    end else begin
      scaled_valid  <= sample_valid;
      rounded_valid <= scaled_valid;
    end
  end

  // Offer to the queue
  logic offer;
  logic frame_pending;
  logic frame_flag;
  logic fifo_in_ready;
  logic push;
  logic drop_full;

  assign offer = rounded_valid && enable && !start && int'(age) >= write_delay(rate);
  assign frame_flag = frame_pending || ref_frame_start;
  assign push = offer && fifo_in_ready;
  assign drop_full = offer && !fifo_in_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) frame_pending <= 1'b0;
    else if (start || push) frame_pending <= 1'b0;
    else frame_pending <= frame_flag;
  end

  beat_t fifo_in;
  beat_t fifo_out;
  logic  fifo_out_valid;
  logic  fifo_out_ready;
  logic  flushing;
  logic  flush_now;
  logic  load;

  assign fifo_in.user[DR_RX_TUSER_WINDOW] = ref_window;
  assign fifo_in.user[DR_RX_TUSER_FRAME_START] = frame_flag;
  assign fifo_in.data = rounded;

  dr_fifo #(
      .T    (beat_t),
      .DEPTH(FIFO_DEPTH)
  ) u_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (push),
      .in_ready (fifo_in_ready),
      .in_data  (fifo_in),
      .out_valid(fifo_out_valid),
      .out_ready(fifo_out_ready),
      .out_data (fifo_out)
  );

  // Drain after a stop, and the output register
  assign flush_now = stop || flushing;
  assign load = fifo_out_valid && !flush_now && (!m_axis_tvalid || m_axis_tready);
  assign fifo_out_ready = flush_now || load;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flushing      <= 1'b0;
      m_axis_tvalid <= 1'b0;
    end else begin
      flushing <= flush_now && fifo_out_valid;
      if (load) m_axis_tvalid <= 1'b1;
      else if (m_axis_tready) m_axis_tvalid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      m_axis_tdata <= fifo_out.data;
      m_axis_tuser <= fifo_out.user;
    end
  end

  // Events
  always_comb begin
    fifo_drop  = drop_full || (flush_now && fifo_out_valid);
    saturation = offer && rounded_clipped;
  end

`ifndef SYNTHESIS
  a_tvalid_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid);
  a_tdata_held :
  assert property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid && !m_axis_tready |=> $stable(
      m_axis_tdata
  ) && $stable(
      m_axis_tuser
  ));
  a_no_valid_in_reset :
  assert property (@(posedge clk) !rst_n |-> !m_axis_tvalid);
  a_tdata_known :
  assert property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid |-> !$isunknown(
      {m_axis_tdata, m_axis_tuser}
  ));
  a_no_write_while_draining :
  assert property (@(posedge clk) disable iff (!rst_n) !(offer && flush_now));
  a_full_means_presented :
  assert property (@(posedge clk) disable iff (!rst_n) !fifo_in_ready |-> m_axis_tvalid);
  a_offer_known :
  assert property (@(posedge clk) disable iff (!rst_n) offer |-> !$isunknown(rounded));
`endif

endmodule
