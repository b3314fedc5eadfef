// One single-port ASAP7 macro, picked by MACRO
module dr_ram_1rw_macro
  import dr_ram_pkg::*;
#(
    parameter  dr_macro_e   MACRO  = DR_MACRO_RAM_2048X39,
    localparam int unsigned ADDR_W = $clog2(macro_depth(MACRO)),
    localparam int unsigned WIDTH  = macro_width(MACRO)
) (
    input  logic              clk,
    input  logic              en,
    input  logic              we,
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] wdata,
    output logic [ WIDTH-1:0] rdata
);

  case (MACRO)
    DR_MACRO_RAM_2048X39: begin : g_2048x39
      fakeram7_2048x39 u_macro (
          .clk    (clk),
          .ce_in  (en),
          .we_in  (we),
          .addr_in(addr),
          .wd_in  (wdata),
          .rd_out (rdata)
      );
    end
    DR_MACRO_RAM_256X32: begin : g_256x32
      fakeram7_256x32 u_macro (
          .clk    (clk),
          .ce_in  (en),
          .we_in  (we),
          .addr_in(addr),
          .wd_in  (wdata),
          .rd_out (rdata)
      );
    end
    DR_MACRO_RAM_256X34: begin : g_256x34
      fakeram7_256x34 u_macro (
          .clk    (clk),
          .ce_in  (en),
          .we_in  (we),
          .addr_in(addr),
          .wd_in  (wdata),
          .rd_out (rdata)
      );
    end
    DR_MACRO_RAM_128X64: begin : g_128x64
      fakeram7_128x64 u_macro (
          .clk    (clk),
          .ce_in  (en),
          .we_in  (we),
          .addr_in(addr),
          .wd_in  (wdata),
          .rd_out (rdata)
      );
    end
    DR_MACRO_RAM_64X256: begin : g_64x256
      fakeram7_64x256 u_macro (
          .clk    (clk),
          .ce_in  (en),
          .we_in  (we),
          .addr_in(addr),
          .wd_in  (wdata),
          .rd_out (rdata)
      );
    end
    DR_MACRO_RAM_256X256: begin : g_256x256
      fakeram7_256x256 u_macro (
          .clk    (clk),
          .ce_in  (en),
          .we_in  (we),
          .addr_in(addr),
          .wd_in  (wdata),
          .rd_out (rdata)
      );
    end
    default:
    begin : g_unknown
      $error("dr_ram_1rw_macro: no single-port macro %0d", MACRO);
    end
  endcase

endmodule
