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
    localparam int unsigned TILE_DEPTH = macro_depth(MACRO);
    localparam int unsigned TILE_WIDTH = macro_width(MACRO);
    localparam int unsigned TILE_ADDR_W = $clog2(TILE_DEPTH);
    localparam int unsigned ROWS = tiles_deep(MACRO, DEPTH);
    localparam int unsigned COLUMNS = tiles_wide(MACRO, WIDTH);
    localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int unsigned PADDED_W = COLUMNS * TILE_WIDTH;

    logic [      ROW_W-1:0] row;
    logic [      ROW_W-1:0] read_row;
    logic [TILE_ADDR_W-1:0] tile_addr;
    logic [   PADDED_W-1:0] padded_wdata;
    logic [   PADDED_W-1:0] row_rdata    [ROWS];

    assign padded_wdata = PADDED_W'(wdata);

    if (ROWS > 1) begin : g_rows
      assign row       = ROW_W'(addr >> TILE_ADDR_W);
      assign tile_addr = addr[TILE_ADDR_W-1:0];
    end else begin : g_one_row
      assign row       = '0;
      assign tile_addr = TILE_ADDR_W'(addr);
    end

    // The read mux select follows the macro read by one cycle
    always_ff @(posedge clk) begin
      if (en && !we) begin
        read_row <= row;
      end
    end

    for (genvar r = 0; r < ROWS; r++) begin : g_row
      for (genvar c = 0; c < COLUMNS; c++) begin : g_column
        dr_ram_1rw_macro #(
            .MACRO(MACRO)
        ) u_tile (
            .clk  (clk),
            .en   (en && (row == ROW_W'(r))),
            .we   (we),
            .addr (tile_addr),
            .wdata(padded_wdata[c*TILE_WIDTH+:TILE_WIDTH]),
            .rdata(row_rdata[r][c*TILE_WIDTH+:TILE_WIDTH])
        );
      end
    end

    assign rdata = WIDTH'(row_rdata[read_row]);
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
