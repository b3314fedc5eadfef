// Forwarding of the engine and capture-buffer window to dr_adapt. The write
// slot and the read address stage each offer one access, and one request at a
// time goes out through a registered port. When both channels wait, the one
// that was not served last goes first. The answer is held for its channel
// until that channel completes the AXI4-Lite transfer.
module dr_regs_forward
  import dr_pkg::*;
#(
    parameter type reg_req_t = dr_reg_req_t,
    parameter type reg_rsp_t = dr_reg_rsp_t,
    localparam int unsigned ADDR_W = 18,
    localparam int unsigned DATA_W = 32
) (
    input logic clk,
    input logic rst_n,

    // Write slot
    input  logic              write_valid,
    input  logic [ADDR_W-1:0] write_addr,
    input  logic [DATA_W-1:0] write_data,
    output logic              write_done,
    output logic              write_error,
    input  logic              write_release,

    // Read address stage
    input  logic              read_valid,
    input  logic [ADDR_W-1:0] read_addr,
    output logic              read_done,
    output logic              read_error,
    output logic [DATA_W-1:0] read_data,
    input  logic              read_release,

    // Engine port
    output logic     reg_req_valid,
    input  logic     reg_req_ready,
    output reg_req_t reg_req,
    input  logic     reg_rsp_valid,
    input  reg_rsp_t reg_rsp
);

  typedef enum logic [1:0] {
    ACCESS_OPEN,
    ACCESS_SENT,
    ACCESS_DONE
  } access_state_e;

  access_state_e write_state;
  access_state_e read_state;
  logic outstanding;
  logic owner_read;
  logic last_read;
  logic write_wants;
  logic read_wants;
  logic issue;
  logic issue_read;
  logic answer;

  assign write_wants = write_valid && write_state == ACCESS_OPEN;
  assign read_wants = read_valid && read_state == ACCESS_OPEN;
  assign issue = !outstanding && (write_wants || read_wants);
  assign issue_read = read_wants && (!write_wants || !last_read);
  assign answer = outstanding && !reg_req_valid && reg_rsp_valid;

  // Request register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_req_valid <= 1'b0;
      reg_req <= '0;
      outstanding <= 1'b0;
      owner_read <= 1'b0;
      last_read <= 1'b0;
    end else begin
      if (issue) begin
        reg_req_valid <= 1'b1;
        reg_req.write <= !issue_read;
        reg_req.addr <= issue_read ? read_addr : write_addr;
        reg_req.wdata <= issue_read ? '0 : write_data;
        outstanding <= 1'b1;
        owner_read <= issue_read;
        last_read <= issue_read;
      end else if (reg_req_valid && reg_req_ready) begin
        reg_req_valid <= 1'b0;
      end else if (answer) begin
        outstanding <= 1'b0;
      end
    end
  end

  // Channel states
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_state <= ACCESS_OPEN;
      read_state  <= ACCESS_OPEN;
      write_error <= 1'b0;
      read_error  <= 1'b0;
      read_data   <= '0;
    end else begin
      if (write_release) begin
        write_state <= ACCESS_OPEN;
      end else if (issue && !issue_read) begin
        write_state <= ACCESS_SENT;
      end else if (answer && !owner_read) begin
        write_state <= ACCESS_DONE;
        write_error <= reg_rsp.error;
      end

      if (read_release) begin
        read_state <= ACCESS_OPEN;
      end else if (issue && issue_read) begin
        read_state <= ACCESS_SENT;
      end else if (answer && owner_read) begin
        read_state <= ACCESS_DONE;
        read_error <= reg_rsp.error;
        read_data  <= reg_rsp.rdata;
      end
    end
  end

  assign write_done = write_state == ACCESS_DONE;
  assign read_done  = read_state == ACCESS_DONE;

`ifndef SYNTHESIS
  a_request_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      reg_req_valid && !reg_req_ready |=> reg_req_valid && $stable(
      reg_req
  ));

  // Responses come only for an accepted request, at least a cycle later
  a_response_expected :
  assert property (@(posedge clk) disable iff (!rst_n) reg_rsp_valid |-> outstanding && !reg_req_valid);

  a_release_after_done :
  assert property (@(posedge clk) disable iff (!rst_n) write_release |-> write_done);

  a_read_release_after_done :
  assert property (@(posedge clk) disable iff (!rst_n) read_release |-> read_done);

  a_one_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(write_state == ACCESS_SENT && read_state == ACCESS_SENT));
`endif

endmodule
