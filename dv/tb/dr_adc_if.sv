// Receive ADC and attenuator of one path
interface dr_adc_if (
    input logic clk,
    input logic rst_n
);
  timeunit 1ps; timeprecision 1ps;

  logic [1:0][31:0] data;
  logic             valid;
  logic             overrange;
  logic [5:0]       atten;
endinterface
