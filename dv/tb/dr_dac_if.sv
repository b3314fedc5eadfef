// DAC port of one path, lane 0 is the earlier sample
interface dr_dac_if (
    input logic clk,
    input logic rst_n
);
  timeunit 1ps; timeprecision 1ps;

  logic [1:0][31:0] data;
  logic             valid;
endinterface
