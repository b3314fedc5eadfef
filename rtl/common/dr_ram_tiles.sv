// Grid of ASAP7 macros behind one RAM wrapper. The address is split into a
// row of tiles and an address inside the tile, narrow words are padded up to
// whole tiles, and the read data is muxed by the row read one cycle earlier.
// A single-port macro takes the write address in a write cycle and the read
// address otherwise, so its wrapper must never enable both in one cycle.
module dr_ram_tiles
  import dr_ram_pkg::*;
#(
    parameter  dr_macro_e   MACRO  = DR_MACRO_RF_128X64,
    parameter  int unsigned DEPTH  = 128,
    parameter  int unsigned WIDTH  = 64,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              wr_en,
    input  logic [ADDR_W-1:0] wr_addr,
    // The single-port macros have no mask, and their wrapper ties it high
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [ WIDTH-1:0] wr_mask,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [ WIDTH-1:0] wr_data,
    input  logic              rd_en,
    input  logic [ADDR_W-1:0] rd_addr,
    output logic [ WIDTH-1:0] rd_data
);

  localparam bit TWO_PORT = macro_two_port(MACRO);
  localparam int unsigned TILE_DEPTH = macro_depth(MACRO);
  localparam int unsigned TILE_WIDTH = macro_width(MACRO);
  localparam int unsigned TILE_ADDR_W = $clog2(TILE_DEPTH);
  localparam int unsigned ROWS = tiles_deep(MACRO, DEPTH);
  localparam int unsigned COLUMNS = tiles_wide(MACRO, WIDTH);
  localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int unsigned PADDED_W = COLUMNS * TILE_WIDTH;

  logic [      ROW_W-1:0] wr_row;
  logic [      ROW_W-1:0] rd_row;
  logic [      ROW_W-1:0] read_row;
  logic [TILE_ADDR_W-1:0] wr_tile_addr;
  logic [TILE_ADDR_W-1:0] rd_tile_addr;
  logic [   PADDED_W-1:0] padded_wr_data;
  logic [   PADDED_W-1:0] row_rd_data    [ROWS];

  assign padded_wr_data = PADDED_W'(wr_data);

  // Row and tile address
  if (ROWS > 1) begin : g_rows
    assign wr_row       = ROW_W'(wr_addr >> TILE_ADDR_W);
    assign rd_row       = ROW_W'(rd_addr >> TILE_ADDR_W);
    assign wr_tile_addr = wr_addr[TILE_ADDR_W-1:0];
    assign rd_tile_addr = rd_addr[TILE_ADDR_W-1:0];
  end else begin : g_one_row
    assign wr_row       = '0;
    assign rd_row       = '0;
    assign wr_tile_addr = TILE_ADDR_W'(wr_addr);
    assign rd_tile_addr = TILE_ADDR_W'(rd_addr);
  end

  // The read mux select follows the macro read by one cycle
  always_ff @(posedge clk) begin
    if (rd_en) begin
      read_row <= rd_row;
    end
  end

  for (genvar r = 0; r < ROWS; r++) begin : g_row
    for (genvar c = 0; c < COLUMNS; c++) begin : g_column
      if (TWO_PORT) begin : g_two_port
        dr_ram_1r1w_macro #(
            .MACRO(MACRO)
        ) u_tile (
            .clk    (clk),
            .wr_en  (wr_en && (wr_row == ROW_W'(r))),
            .wr_addr(wr_tile_addr),
            .wr_mask(TILE_WIDTH'(PADDED_W'(wr_mask) >> (c * TILE_WIDTH))),
            .wr_data(padded_wr_data[c*TILE_WIDTH+:TILE_WIDTH]),
            .rd_en  (rd_en && (rd_row == ROW_W'(r))),
            .rd_addr(rd_tile_addr),
            .rd_data(row_rd_data[r][c*TILE_WIDTH+:TILE_WIDTH])
        );
      end else begin : g_one_port
        dr_ram_1rw_macro #(
            .MACRO(MACRO)
        ) u_tile (
            .clk  (clk),
            .en   ((wr_en && (wr_row == ROW_W'(r))) || (rd_en && (rd_row == ROW_W'(r)))),
            .we   (wr_en),
            .addr (wr_en ? wr_tile_addr : rd_tile_addr),
            .wdata(padded_wr_data[c*TILE_WIDTH+:TILE_WIDTH]),
            .rdata(row_rd_data[r][c*TILE_WIDTH+:TILE_WIDTH])
        );
      end
    end
  end

  assign rd_data = WIDTH'(row_rd_data[read_row]);

endmodule
