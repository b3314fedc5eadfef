// One receive carrier stream, I in tdata[15:0], Q in tdata[31:16]
interface dr_rx_axis_if (
    input logic clk,
    input logic rst_n
);
  timeunit 1ps; timeprecision 1ps;

  logic        tvalid;
  logic        tready;
  logic [31:0] tdata;
  logic [ 1:0] tuser;

`ifndef SYNTHESIS
  // The first edge can come before the reset edge has reached the flops
  bit started;
  initial started = 0;
  always @(posedge clk) started <= 1'b1;

  // AXI4-Stream handshake, and no beat offered in reset
  a_valid_in_reset :
  assert property (@(posedge clk) started && !rst_n |-> !tvalid);

  a_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n) tvalid && !tready |=> tvalid);

  a_beat_held :
  assert property (@(posedge clk) disable iff (!rst_n) tvalid && !tready |=> $stable(
      tdata
  ) && $stable(
      tuser
  ));
`endif
endinterface
