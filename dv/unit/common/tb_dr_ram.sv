// Unit test of the RAM wrappers, flop and macro builds, against a word map
module tb_dr_ram;

  localparam int unsigned OPERATIONS = 30000;
  localparam int unsigned WATCHDOG_CYCLES = 200000;

  logic        rst_n = 1'b0;
  int unsigned errors = 0;
  int unsigned reads_checked = 0;

  `include "tb_clock.svh"

  // Capture buffer bank, 4096 x 32 on two fakeram7_2048x39
  logic        cap_en;
  logic        cap_we;
  logic [11:0] cap_addr;
  logic [31:0] cap_wdata;
  logic [31:0] cap_rdata;

  dr_ram_1rw #(
      .DEPTH(4096),
      .WIDTH(32)
  ) dut_capture (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (cap_en),
      .we   (cap_we),
      .addr (cap_addr),
      .wdata(cap_wdata),
      .rdata(cap_rdata)
  );

  // Small LUT, 128 x 32 in flops
  logic        lut_en;
  logic        lut_we;
  logic [ 6:0] lut_addr;
  logic [31:0] lut_wdata;
  logic [31:0] lut_rdata;

  dr_ram_1rw #(
      .DEPTH(128),
      .WIDTH(32)
  ) dut_lut (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (lut_en),
      .we   (lut_we),
      .addr (lut_addr),
      .wdata(lut_wdata),
      .rdata(lut_rdata)
  );

  // CFR delay line, 128 x 64 on one fakeregfile_128x64
  logic        dly_wr_en;
  logic [ 6:0] dly_wr_addr;
  logic [63:0] dly_wr_data;
  logic        dly_rd_en;
  logic [ 6:0] dly_rd_addr;
  logic [63:0] dly_rd_data;

  dr_ram_1r1w #(
      .DEPTH(128),
      .WIDTH(64)
  ) dut_delay (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (dly_wr_en),
      .wr_addr(dly_wr_addr),
      .wr_data(dly_wr_data),
      .rd_en  (dly_rd_en),
      .rd_addr(dly_rd_addr),
      .rd_data(dly_rd_data)
  );

  // Tiled in depth and width, 256 x 100 on four fakeregfile_128x64
  logic        big_wr_en;
  logic [ 7:0] big_wr_addr;
  logic [99:0] big_wr_data;
  logic        big_rd_en;
  logic [ 7:0] big_rd_addr;
  logic [99:0] big_rd_data;

  dr_ram_1r1w #(
      .DEPTH(256),
      .WIDTH(100)
  ) dut_tiled (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (big_wr_en),
      .wr_addr(big_wr_addr),
      .wr_data(big_wr_data),
      .rd_en  (big_rd_en),
      .rd_addr(big_rd_addr),
      .rd_data(big_rd_data)
  );

  // 1R1W in flops, 64 x 16
  logic        small_wr_en;
  logic [ 5:0] small_wr_addr;
  logic [15:0] small_wr_data;
  logic        small_rd_en;
  logic [ 5:0] small_rd_addr;
  logic [15:0] small_rd_data;

  dr_ram_1r1w #(
      .DEPTH(64),
      .WIDTH(16)
  ) dut_small (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (small_wr_en),
      .wr_addr(small_wr_addr),
      .wr_data(small_wr_data),
      .rd_en  (small_rd_en),
      .rd_addr(small_rd_addr),
      .rd_data(small_rd_data)
  );

  // Masked 1R1W, 128 x 64 on one fakeregfile_128x64 and 64 x 16 in flops
  logic        mask_wr_en;
  logic [ 6:0] mask_wr_addr;
  logic [63:0] mask_wr_mask;
  logic [63:0] mask_wr_data;
  logic        mask_rd_en;
  logic [ 6:0] mask_rd_addr;
  logic [63:0] mask_rd_data;
  logic [63:0] mask_flop_rd_data;

  dr_ram_1r1w_mask #(
      .DEPTH(128),
      .WIDTH(64)
  ) dut_masked (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (mask_wr_en),
      .wr_addr(mask_wr_addr),
      .wr_mask(mask_wr_mask),
      .wr_data(mask_wr_data),
      .rd_en  (mask_rd_en),
      .rd_addr(mask_rd_addr),
      .rd_data(mask_rd_data)
  );

  dr_ram_1r1w_mask #(
      .DEPTH(64),
      .WIDTH(16)
  ) dut_masked_flops (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (mask_wr_en),
      .wr_addr(mask_wr_addr[5:0]),
      .wr_mask(mask_wr_mask[15:0]),
      .wr_data(mask_wr_data[15:0]),
      .rd_en  (mask_rd_en),
      .rd_addr(mask_rd_addr[5:0]),
      .rd_data(mask_flop_rd_data[15:0])
  );

  assign mask_flop_rd_data[63:16] = '0;

  // Mapping as planned
  initial begin
    if (dut_capture.MACRO != dr_ram_pkg::DR_MACRO_RAM_2048X39 ||
        dut_delay.u_ram.MACRO != dr_ram_pkg::DR_MACRO_RF_128X64 ||
        dut_tiled.u_ram.MACRO != dr_ram_pkg::DR_MACRO_RF_128X64 ||
        dut_lut.MACRO != dr_ram_pkg::DR_MACRO_NONE ||
        dut_small.u_ram.MACRO != dr_ram_pkg::DR_MACRO_NONE ||
        dut_masked.MACRO != dr_ram_pkg::DR_MACRO_RF_128X64 ||
        dut_masked_flops.MACRO != dr_ram_pkg::DR_MACRO_NONE) begin
      errors++;
      $display("unexpected macro choice %0d %0d %0d %0d %0d", dut_capture.MACRO,
               dut_delay.u_ram.MACRO, dut_tiled.u_ram.MACRO, dut_lut.MACRO, dut_small.u_ram.MACRO);
    end
  end


  // Reference contents, only written words are compared
  logic [31:0] cap_model  [int];
  logic [31:0] lut_model  [int];
  logic [63:0] dly_model  [int];
  logic [99:0] big_model  [int];
  logic [15:0] small_model[int];
  logic [63:0] mask_model [int];
  logic [15:0] flop_model [int];

  task automatic compare(input string name, input logic [127:0] got, input logic [127:0] want);
    reads_checked++;
    if (got !== want) begin
      errors++;
      if (errors < 10) begin
        $display("%s read %h, want %h", name, got, want);
      end
    end
  endtask

  initial begin
    bit                 cap_read_pending;
    bit                 lut_read_pending;
    bit                 dly_read_pending;
    bit                 big_read_pending;
    bit                 small_read_pending;
    bit                 mask_read_pending;
    bit                 flop_read_pending;
    int unsigned        mask_kind;
    logic        [63:0] mask_expect;
    logic        [15:0] flop_expect;
    logic        [31:0] cap_expect;
    logic        [31:0] lut_expect;
    logic        [63:0] dly_expect;
    logic        [99:0] big_expect;
    logic        [15:0] small_expect;

    cap_read_pending = 0;
    lut_read_pending = 0;
    dly_read_pending = 0;
    big_read_pending = 0;
    small_read_pending = 0;
    mask_read_pending = 0;
    flop_read_pending = 0;
    mask_wr_en = 0;
    mask_rd_en = 0;
    cap_en = 0;
    lut_en = 0;
    dly_wr_en = 0;
    dly_rd_en = 0;
    big_wr_en = 0;
    big_rd_en = 0;
    small_wr_en = 0;
    small_rd_en = 0;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;

    for (int op = 0; op < OPERATIONS; op++) begin
      // Check reads issued in the last cycle
      if (cap_read_pending) compare("capture", 128'(cap_rdata), 128'(cap_expect));
      if (lut_read_pending) compare("lut", 128'(lut_rdata), 128'(lut_expect));
      if (dly_read_pending) compare("delay", 128'(dly_rd_data), 128'(dly_expect));
      if (big_read_pending) compare("tiled", 128'(big_rd_data), 128'(big_expect));
      if (small_read_pending) compare("small", 128'(small_rd_data), 128'(small_expect));
      if (mask_read_pending) compare("masked", 128'(mask_rd_data), 128'(mask_expect));
      if (flop_read_pending) compare("masked flops", 128'(mask_flop_rd_data), 128'(flop_expect));
      mask_read_pending = 0;
      flop_read_pending = 0;
      cap_read_pending = 0;
      lut_read_pending = 0;
      dly_read_pending = 0;
      big_read_pending = 0;
      small_read_pending = 0;

      // Single-port: write, read a written word, or idle. Early on mostly
      // writes, and addresses near the tile boundary often.
      cap_en    = ($urandom % 4) != 0;
      cap_we    = (op < 3000) ? (($urandom % 4) != 0) : (($urandom % 3) == 0);
      cap_addr  = (($urandom % 3) == 0) ? 12'(2046 + $urandom % 4) : 12'($urandom);
      cap_wdata = $urandom;
      if (cap_en && !cap_we) begin
        if (cap_model.exists(int'(cap_addr))) begin
          cap_read_pending = 1;
          cap_expect = cap_model[int'(cap_addr)];
        end
      end else if (cap_en && cap_we) begin
        cap_model[int'(cap_addr)] = cap_wdata;
      end

      lut_en    = ($urandom % 4) != 0;
      lut_we    = ($urandom % 2) == 0;
      lut_addr  = 7'($urandom);
      lut_wdata = $urandom;
      if (lut_en && !lut_we) begin
        if (lut_model.exists(int'(lut_addr))) begin
          lut_read_pending = 1;
          lut_expect = lut_model[int'(lut_addr)];
        end
      end else if (lut_en && lut_we) begin
        lut_model[int'(lut_addr)] = lut_wdata;
      end

      // Two-port: a read in the cycle of a write to the same word sees the old word
      dly_wr_en   = ($urandom % 3) != 0;
      dly_wr_addr = 7'($urandom);
      dly_wr_data = {$urandom, $urandom};
      dly_rd_en   = ($urandom % 3) != 0;
      dly_rd_addr = (($urandom % 4) == 0) ? dly_wr_addr : 7'($urandom);
      if (dly_rd_en && dly_model.exists(int'(dly_rd_addr))) begin
        dly_read_pending = 1;
        dly_expect = dly_model[int'(dly_rd_addr)];
      end
      if (dly_wr_en) dly_model[int'(dly_wr_addr)] = dly_wr_data;

      big_wr_en   = ($urandom % 3) != 0;
      big_wr_addr = 8'($urandom);
      big_wr_data = {$urandom, $urandom, $urandom, $urandom};
      big_rd_en   = ($urandom % 3) != 0;
      big_rd_addr = (($urandom % 4) == 0) ? big_wr_addr : 8'($urandom);
      if (big_rd_en && big_model.exists(int'(big_rd_addr))) begin
        big_read_pending = 1;
        big_expect = big_model[int'(big_rd_addr)];
      end
      if (big_wr_en) big_model[int'(big_wr_addr)] = big_wr_data;

      small_wr_en   = ($urandom % 3) != 0;
      small_wr_addr = 6'($urandom);
      small_wr_data = 16'($urandom);
      small_rd_en   = ($urandom % 3) != 0;
      small_rd_addr = (($urandom % 4) == 0) ? small_wr_addr : 6'($urandom);
      if (small_rd_en && small_model.exists(int'(small_rd_addr))) begin
        small_read_pending = 1;
        small_expect = small_model[int'(small_rd_addr)];
      end
      if (small_wr_en) small_model[int'(small_wr_addr)] = small_wr_data;

      // Masked: the first write of a word is whole, later ones write one
      // half, as the actuator does, or random bits
      mask_wr_en   = ($urandom % 3) != 0;
      mask_wr_addr = 7'($urandom);
      mask_wr_data = {$urandom, $urandom};
      mask_kind    = $urandom % 3;
      unique case (mask_kind)
        0: mask_wr_mask = {32'h0, 32'hffff_ffff};
        1: mask_wr_mask = {32'hffff_ffff, 32'h0};
        default: mask_wr_mask = {$urandom, $urandom};
      endcase
      if (!mask_model.exists(int'(mask_wr_addr))) mask_wr_mask = '1;
      mask_rd_en   = ($urandom % 3) != 0;
      mask_rd_addr = (($urandom % 4) == 0) ? mask_wr_addr : 7'($urandom);
      if (mask_rd_en && mask_model.exists(int'(mask_rd_addr))) begin
        mask_read_pending = 1;
        mask_expect = mask_model[int'(mask_rd_addr)];
      end
      if (mask_rd_en && flop_model.exists(int'(mask_rd_addr[5:0]))) begin
        flop_read_pending = 1;
        flop_expect = flop_model[int'(mask_rd_addr[5:0])];
      end
      if (mask_wr_en) begin
        if (!mask_model.exists(int'(mask_wr_addr))) mask_model[int'(mask_wr_addr)] = '0;
        mask_model[int'(mask_wr_addr)] = (mask_model[int'(mask_wr_addr)] & ~mask_wr_mask) |
            (mask_wr_data & mask_wr_mask);
        if (flop_model.exists(int'(mask_wr_addr[5:0]))) begin
          flop_model[int'(mask_wr_addr[5:0])] = (flop_model[int'(mask_wr_addr[5:0])] &
              ~mask_wr_mask[15:0]) | (mask_wr_data[15:0] & mask_wr_mask[15:0]);
        end else if (mask_wr_mask[15:0] == '1) begin
          flop_model[int'(mask_wr_addr[5:0])] = mask_wr_data[15:0];
        end
      end

      @(negedge clk);
    end

    $display("reads checked %0d, errors %0d", reads_checked, errors);
    finish_test(errors == 0 && reads_checked > OPERATIONS);
  end

endmodule
