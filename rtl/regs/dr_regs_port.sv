// AXI4-Lite request channels of dr_regs with registered ready signals.
// Each of the address, data and read address channels has one holding
// register behind a ready flop. A transfer goes straight on when the write
// slot or the read stage takes it in its handshake cycle, and waits in the
// holding register otherwise, so a ready only falls the cycle after a stall.
module dr_regs_port #(
    localparam int unsigned ADDR_W = 18,
    localparam int unsigned DATA_W = 32
) (
    input logic clk,
    input logic rst_n,

    // Request channels
    input  logic                s_axil_awvalid,
    output logic                s_axil_awready,
    input  logic [  ADDR_W-1:0] s_axil_awaddr,
    input  logic                s_axil_wvalid,
    output logic                s_axil_wready,
    input  logic [  DATA_W-1:0] s_axil_wdata,
    input  logic [DATA_W/8-1:0] s_axil_wstrb,
    input  logic                s_axil_arvalid,
    output logic                s_axil_arready,
    input  logic [  ADDR_W-1:0] s_axil_araddr,

    // Write to the slot
    output logic                write_valid,
    output logic [  ADDR_W-1:0] write_addr,
    output logic [  DATA_W-1:0] write_data,
    output logic [DATA_W/8-1:0] write_strb,
    input  logic                write_take,

    // Read to the address stage
    output logic              read_valid,
    output logic [ADDR_W-1:0] read_addr,
    input  logic              read_take
);

  logic aw_accept;
  logic w_accept;
  logic ar_accept;
  logic write_fire;
  logic read_fire;

  assign aw_accept = s_axil_awvalid && s_axil_awready;
  assign w_accept  = s_axil_wvalid && s_axil_wready;
  assign ar_accept = s_axil_arvalid && s_axil_arready;

  // Holding registers
  logic aw_held;
  logic w_held;
  logic ar_held;
  logic [ADDR_W-1:0] aw_held_addr;
  logic [DATA_W-1:0] w_held_data;
  logic [DATA_W/8-1:0] w_held_strb;
  logic [ADDR_W-1:0] ar_held_addr;

  // Offers, the held transfer first because it is the older one
  assign write_valid = (aw_held || aw_accept) && (w_held || w_accept);
  assign write_addr  = aw_held ? aw_held_addr : s_axil_awaddr;
  assign write_data  = w_held ? w_held_data : s_axil_wdata;
  assign write_strb  = w_held ? w_held_strb : s_axil_wstrb;
  assign write_fire  = write_valid && write_take;

  assign read_valid  = ar_held || ar_accept;
  assign read_addr   = ar_held ? ar_held_addr : s_axil_araddr;
  assign read_fire   = read_valid && read_take;

  // Next occupancy. A ready is low while its register is full, so a full
  // register never meets a new handshake and a fire always empties it.
  logic aw_held_next;
  logic w_held_next;
  logic ar_held_next;

  assign aw_held_next = !write_fire && (aw_held || aw_accept);
  assign w_held_next  = !write_fire && (w_held || w_accept);
  assign ar_held_next = !read_fire && (ar_held || ar_accept);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_held <= 1'b0;
      w_held <= 1'b0;
      ar_held <= 1'b0;
      s_axil_awready <= 1'b0;
      s_axil_wready <= 1'b0;
      s_axil_arready <= 1'b0;
    end else begin
      aw_held <= aw_held_next;
      w_held <= w_held_next;
      ar_held <= ar_held_next;
      s_axil_awready <= !aw_held_next;
      s_axil_wready <= !w_held_next;
      s_axil_arready <= !ar_held_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_held_addr <= '0;
      w_held_data  <= '0;
      w_held_strb  <= '0;
      ar_held_addr <= '0;
    end else begin
      if (aw_accept) begin
        aw_held_addr <= s_axil_awaddr;
      end
      if (w_accept) begin
        w_held_data <= s_axil_wdata;
        w_held_strb <= s_axil_wstrb;
      end
      if (ar_accept) begin
        ar_held_addr <= s_axil_araddr;
      end
    end
  end

`ifndef SYNTHESIS
  // Each ready is a flop: compare it with a registered copy of its next
  // value, which a combinational term from an input would break
  logic awready_copy;
  logic wready_copy;
  logic arready_copy;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      awready_copy <= 1'b0;
      wready_copy  <= 1'b0;
      arready_copy <= 1'b0;
    end else begin
      awready_copy <= !aw_held_next;
      wready_copy  <= !w_held_next;
      arready_copy <= !ar_held_next;
    end
  end

  a_awready_registered :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_awready == awready_copy);

  a_wready_registered :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_wready == wready_copy);

  a_arready_registered :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_arready == arready_copy);

  // No transfer is taken into a full register, and none is lost
  a_aw_no_overrun :
  assert property (@(posedge clk) disable iff (!rst_n) aw_accept |-> !aw_held);

  a_w_no_overrun :
  assert property (@(posedge clk) disable iff (!rst_n) w_accept |-> !w_held);

  a_ar_no_overrun :
  assert property (@(posedge clk) disable iff (!rst_n) ar_accept |-> !ar_held);

  a_aw_held_until_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      aw_held && !write_fire |=> aw_held && $stable(
      aw_held_addr
  ));

  a_w_held_until_taken :
  assert property (@(posedge clk) disable iff (!rst_n) w_held && !write_fire |=> w_held && $stable(
      w_held_data
  ));

  a_ar_held_until_taken :
  assert property (@(posedge clk) disable iff (!rst_n) ar_held && !read_fire |=> ar_held && $stable(
      ar_held_addr
  ));
`endif

endmodule
