// Clock, reset, frame strobe and interrupt of the testbench
interface dr_sys_if;
  timeunit 1ps; timeprecision 1ps;

  logic clk;
  logic rst_n;
  logic frame_strobe;
  logic irq;
  longint unsigned cycle;

  // Edge count, read just after a rising edge it gives that edge's number
  initial cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;
endinterface
