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
    logic [   PADDED_W-1:0] padded_wr_mask;
    logic [   PADDED_W-1:0] padded_wr_data;
    logic [   PADDED_W-1:0] row_rd_data    [ROWS];

    assign padded_wr_mask = PADDED_W'(wr_mask);
    assign padded_wr_data = PADDED_W'(wr_data);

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
        dr_ram_1r1w_macro #(
            .MACRO(MACRO)
        ) u_tile (
            .clk    (clk),
            .wr_en  (wr_en && (wr_row == ROW_W'(r))),
            .wr_addr(wr_tile_addr),
            .wr_mask(padded_wr_mask[c*TILE_WIDTH+:TILE_WIDTH]),
            .wr_data(padded_wr_data[c*TILE_WIDTH+:TILE_WIDTH]),
            .rd_en  (rd_en && (rd_row == ROW_W'(r))),
            .rd_addr(rd_tile_addr),
            .rd_data(row_rd_data[r][c*TILE_WIDTH+:TILE_WIDTH])
        );
      end
    end

    assign rd_data = WIDTH'(row_rd_data[read_row]);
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
