// AXI4-Lite slave port of dr_dfe
interface dr_axil_if (
    input logic clk,
    input logic rst_n
);
  timeunit 1ps; timeprecision 1ps;

  localparam int unsigned ADDR_W = 18;

  logic              awvalid;
  logic              awready;
  logic [ADDR_W-1:0] awaddr;
  logic              wvalid;
  logic              wready;
  logic [      31:0] wdata;
  logic [       3:0] wstrb;
  logic              bvalid;
  logic              bready;
  logic [       1:0] bresp;
  logic              arvalid;
  logic              arready;
  logic [ADDR_W-1:0] araddr;
  logic              rvalid;
  logic              rready;
  logic [      31:0] rdata;
  logic [       1:0] rresp;
endinterface
