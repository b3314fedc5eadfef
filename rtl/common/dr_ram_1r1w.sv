// Two-port RAM wrapper that writes whole words
module dr_ram_1r1w #(
    parameter  int unsigned DEPTH        = 128,
    parameter  int unsigned WIDTH        = 64,
    parameter  bit          PREFER_MACRO = 1'b0,
    localparam int unsigned ADDR_W       = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              wr_en,
    input  logic [ADDR_W-1:0] wr_addr,
    input  logic [ WIDTH-1:0] wr_data,
    input  logic              rd_en,
    input  logic [ADDR_W-1:0] rd_addr,
    output logic [ WIDTH-1:0] rd_data
);

  dr_ram_1r1w_mask #(
      .DEPTH       (DEPTH),
      .WIDTH       (WIDTH),
      .PREFER_MACRO(PREFER_MACRO)
  ) u_ram (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (wr_en),
      .wr_addr(wr_addr),
      .wr_mask('1),
      .wr_data(wr_data),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data(rd_data)
  );

endmodule
