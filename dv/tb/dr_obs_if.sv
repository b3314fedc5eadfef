// Observation switch and receiver port
interface dr_obs_if (
    input logic clk,
    input logic rst_n
);
  timeunit 1ps; timeprecision 1ps;

  logic [2:0]       select;
  logic             select_valid;
  logic [1:0][31:0] data;
  logic             valid;
  logic             overrange;
endinterface
