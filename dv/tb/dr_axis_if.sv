// One carrier stream, I in tdata[15:0] and Q in tdata[31:16]
interface dr_axis_if (
    input logic clk,
    input logic rst_n
);
  timeunit 1ps; timeprecision 1ps;

  logic        tvalid;
  logic        tready;
  logic [31:0] tdata;
endinterface
