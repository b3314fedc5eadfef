// Two-port RAM wrapper (one write port, one read port) with a bit write mask
// and one cycle of read latency. Arrays above DR_RAM_FLOP_MAX_BITS, and
// smaller ones when PREFER_MACRO is set, are tiled from the ASAP7
// register-file macro of least total area. Other arrays are flops. A read of
// the word written in the same cycle returns the old word.
module dr_ram_1r1w_mask
  import dr_ram_pkg::*;
#(
    parameter  int unsigned DEPTH        = 128,
    parameter  int unsigned WIDTH        = 64,
    parameter  bit          PREFER_MACRO = 1'b0,
    localparam int unsigned ADDR_W       = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              wr_en,
    input  logic [ADDR_W-1:0] wr_addr,
    input  logic [ WIDTH-1:0] wr_mask,
    input  logic [ WIDTH-1:0] wr_data,
    input  logic              rd_en,
    input  logic [ADDR_W-1:0] rd_addr,
    output logic [ WIDTH-1:0] rd_data
);

  localparam dr_macro_e MACRO = pick_macro(1'b1, DEPTH, WIDTH, PREFER_MACRO);

  if (MACRO == DR_MACRO_NONE) begin : g_flops
    logic [WIDTH-1:0] storage[DEPTH];

    always_ff @(posedge clk) begin
      if (wr_en) begin
        for (int b = 0; b < WIDTH; b++) begin
          if (wr_mask[b]) storage[wr_addr][b] <= wr_data[b];
        end
      end
      if (rd_en) begin
        rd_data <= storage[rd_addr];
      end
    end
  end else begin : g_macros
    dr_ram_tiles #(
        .MACRO(MACRO),
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_tiles (
        .clk    (clk),
        .wr_en  (wr_en),
        .wr_addr(wr_addr),
        .wr_mask(wr_mask),
        .wr_data(wr_data),
        .rd_en  (rd_en),
        .rd_addr(rd_addr),
        .rd_data(rd_data)
    );
  end

`ifndef SYNTHESIS
  a_control_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(wr_en) && !$isunknown(rd_en));

  a_addr_known :
  assert property (@(posedge clk) disable iff (!rst_n) (!wr_en || !$isunknown(
      wr_addr
  )) && (!rd_en || !$isunknown(
      rd_addr
  )));

  a_addr_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!wr_en || 32'(wr_addr) < DEPTH) && (!rd_en || 32'(rd_addr) < DEPTH));
`endif

endmodule
