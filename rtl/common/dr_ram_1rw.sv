// Single-port RAM wrapper with one cycle of read latency. Arrays above
// DR_RAM_FLOP_MAX_BITS are tiled from the ASAP7 single-port macro of least
// total area, smaller ones are flops. Read data is defined only in the cycle
// after a read (en high, we low).
module dr_ram_1rw
  import dr_ram_pkg::*;
#(
    parameter  int unsigned DEPTH  = 128,
    parameter  int unsigned WIDTH  = 32,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              en,
    input  logic              we,
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] wdata,
    output logic [ WIDTH-1:0] rdata
);

  localparam dr_macro_e MACRO = pick_macro(1'b0, DEPTH, WIDTH);

  if (MACRO == DR_MACRO_NONE) begin : g_flops
    logic [WIDTH-1:0] storage[DEPTH];

    always_ff @(posedge clk) begin
      if (en && we) begin
        storage[addr] <= wdata;
      end
      if (en && !we) begin
        rdata <= storage[addr];
      end
    end
  end else begin : g_macros
    dr_ram_tiles #(
        .MACRO(MACRO),
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_tiles (
        .clk    (clk),
        .wr_en  (en && we),
        .wr_addr(addr),
        .wr_mask('1),
        .wr_data(wdata),
        .rd_en  (en && !we),
        .rd_addr(addr),
        .rd_data(rdata)
    );
  end

`ifndef SYNTHESIS
  a_control_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(en) && (!en || !$isunknown(we)));

  a_addr_known :
  assert property (@(posedge clk) disable iff (!rst_n) en |-> !$isunknown(addr));

  a_addr_range :
  assert property (@(posedge clk) disable iff (!rst_n) en |-> 32'(addr) < DEPTH);
`endif

endmodule
