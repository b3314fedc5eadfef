// One 1R1W ASAP7 register-file macro, picked by MACRO
module dr_ram_1r1w_macro
  import dr_ram_pkg::*;
#(
    parameter  dr_macro_e   MACRO  = DR_MACRO_RF_128X64,
    localparam int unsigned ADDR_W = $clog2(macro_depth(MACRO)),
    localparam int unsigned WIDTH  = macro_width(MACRO)
) (
    input  logic              clk,
    input  logic              wr_en,
    input  logic [ADDR_W-1:0] wr_addr,
    input  logic [ WIDTH-1:0] wr_mask,
    input  logic [ WIDTH-1:0] wr_data,
    input  logic              rd_en,
    input  logic [ADDR_W-1:0] rd_addr,
    output logic [ WIDTH-1:0] rd_data
);

  case (MACRO)
    DR_MACRO_RF_128X64: begin : g_128x64
      fakeregfile_128x64 u_macro (
          .wclk     (clk),
          .wen_in   (wr_en),
          .waddr_in (wr_addr),
          .wdata_in (wr_data),
          .wmask_in (wr_mask),
          .rclk     (clk),
          .ren_in   (rd_en),
          .raddr_in (rd_addr),
          .rdata_out(rd_data)
      );
    end
    DR_MACRO_RF_64X64: begin : g_64x64
      fakeregfile_64x64 u_macro (
          .wclk     (clk),
          .wen_in   (wr_en),
          .waddr_in (wr_addr),
          .wdata_in (wr_data),
          .wmask_in (wr_mask),
          .rclk     (clk),
          .ren_in   (rd_en),
          .raddr_in (rd_addr),
          .rdata_out(rd_data)
      );
    end
    DR_MACRO_RF_32X46: begin : g_32x46
      fakeregfile_32x46 u_macro (
          .wclk     (clk),
          .wen_in   (wr_en),
          .waddr_in (wr_addr),
          .wdata_in (wr_data),
          .wmask_in (wr_mask),
          .rclk     (clk),
          .ren_in   (rd_en),
          .raddr_in (rd_addr),
          .rdata_out(rd_data)
      );
    end
    default:
    begin : g_unknown
      $error("dr_ram_1r1w_macro: no register-file macro %0d", MACRO);
    end
  endcase

endmodule
