// LUT writer of dr_loop_regen. Final Horner sums are rounded to Q2.14 LUT
// codes and queued, and a load job sends them, then the structure and an
// immediate commit, to the idle bank of its path, one actuator request at a
// time. It also ends every job with job_done, its per-path copy and the
// refusal flag.
module dr_loop_writer
  import dr_pkg::*;
#(
    parameter dr_cfg_t CFG = DR_CFG_DEFAULT,
    parameter type dpd_req_t = dr_dpd_req_t,
    parameter type dpd_rsp_t = dr_dpd_rsp_t,
    parameter int unsigned DEPTH = 32,
    localparam int unsigned P = CFG.paths
) (
    input logic clk,
    input logic rst_n,

    input logic                           start,
    input logic                           start_load,
    input logic           [DR_PATH_W-1:0] start_path,
    input logic           [DR_PATH_W-1:0] path,
    input dr_dpd_struct_t                 structure,
    input logic                           loading,
    input logic                           build_end,
    input logic                           horner_drained,

    input  logic                         lut_valid,
    input  dr_cfloat_t                   lut_value,
    input  logic       [DR_BRANCH_W-1:0] lut_branch,
    input  logic       [   DR_BIN_W-1:0] lut_bin,
    output logic                         entry_pop,

    output logic         job_done,
    output logic [P-1:0] job_done_path,
    output logic         job_refused,
    output logic         job_bank,

    input  dr_dpd_status_t [P-1:0] dpd_status,
    output logic           [P-1:0] dpd_req_valid,
    input  logic           [P-1:0] dpd_req_ready,
    output dpd_req_t               dpd_req,
    input  logic           [P-1:0] dpd_rsp_valid,
    input  dpd_rsp_t       [P-1:0] dpd_rsp,
    output logic           [P-1:0] dpd_lock
);

  typedef struct packed {
    logic [DR_BRANCH_W-1:0] branch;
    logic [DR_BIN_W-1:0]    bin;
    dr_iq_t                 value;
  } entry_t;

  // LUT code: Q2.14, magnitude rounded half away from zero, then saturated
  // to the 16-bit range
  typedef struct packed {
    logic sign;
    logic zero;
    logic saturate;
    logic [16:0] shifted;
  } code_part_t;

  function automatic code_part_t code_shift(dr_float_t value);
    logic [23:0] significand;
    logic [ 4:0] shift;
    significand = {1'b1, value.fraction};
    code_shift.sign = value.sign;
    code_shift.saturate = value.exponent >= 8'd128;
    code_shift.zero = value.exponent < 8'd112;
    shift = 5'(8'd135 - value.exponent);
    code_shift.shifted = 17'(significand >> shift);
  endfunction

  function automatic dr_real_t code_round(code_part_t part);
    logic [15:0] magnitude;
    logic [16:0] rounded;
    rounded   = (part.shifted + 17'd1) >> 1;
    magnitude = rounded[15:0];
    if (part.zero) begin
      code_round = '0;
    end else if (part.saturate || rounded[16] || rounded[15]) begin
      if (part.sign) begin
        code_round = (part.saturate || rounded > 17'd32768) ? 16'sh8000 : -$signed(magnitude);
      end else begin
        code_round = 16'sd32767;
      end
    end else begin
      code_round = part.sign ? -$signed(magnitude) : $signed(magnitude);
    end
  endfunction

  logic convert_valid;
  code_part_t convert_re;
  code_part_t convert_im;
  logic [DR_BRANCH_W-1:0] convert_branch;
  logic [DR_BIN_W-1:0] convert_bin;
  logic entry_valid;
  entry_t entry;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      convert_valid <= 1'b0;
      entry_valid   <= 1'b0;
    end else begin
      convert_valid <= lut_valid;
      entry_valid   <= convert_valid;
    end
  end

  always_ff @(posedge clk) begin
    convert_re <= code_shift(lut_value.re);
    convert_im <= code_shift(lut_value.im);
    convert_branch <= lut_branch;
    convert_bin <= lut_bin;
    entry.value.i <= code_round(convert_re);
    entry.value.q <= code_round(convert_im);
    entry.branch <= convert_branch;
    entry.bin <= convert_bin;
  end

  logic   fifo_in_ready;
  logic   fifo_valid;
  entry_t fifo_entry;

  dr_fifo #(
      .T    (entry_t),
      .DEPTH(DEPTH)
  ) u_entry_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (entry_valid),
      .in_ready (fifo_in_ready),
      .in_data  (entry),
      .out_valid(fifo_valid),
      .out_ready(entry_pop),
      .out_data (fifo_entry)
  );

  // Actuator writer
  typedef enum logic [1:0] {
    W_IDLE,
    W_REQUEST,
    W_RESPONSE,
    W_SETTLE
  } writer_e;

  localparam int unsigned STATUS_SETTLE = 4;
  localparam int unsigned SETTLE_W = 3;

  writer_e writer_state;
  logic [SETTLE_W-1:0] settle_count;
  logic aborted;
  logic horner_empty;
  logic [P-1:0] path_onehot;
  logic request_valid;
  logic request_ready;
  logic response_valid;
  logic response_refused;
  logic bank;
  logic bank_known;
  logic idle_bank;
  logic bank_busy;

  // The bank is chosen at the first request, once the raised lock has kept
  // software requests away for a cycle, so a software commit that raced the
  // start of the load cannot make the chosen bank active.
  assign idle_bank = !dpd_status[path].active_bank;
  assign bank_busy = |dpd_status[path].bank_pending;
  assign job_bank = bank;

  assign horner_empty = horner_drained && !convert_valid && !entry_valid && !fifo_valid;
  assign entry_pop = fifo_valid && (writer_state == W_IDLE);

  always_comb begin
    path_onehot = '0;
    path_onehot[path] = 1'b1;
  end

  assign dpd_req_valid    = request_valid ? path_onehot : '0;
  assign request_ready    = |(dpd_req_ready & path_onehot);
  assign response_valid   = |(dpd_rsp_valid & path_onehot);
  assign response_refused = dpd_rsp[path].refused;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      writer_state <= W_IDLE;
      settle_count <= '0;
      request_valid <= 1'b0;
      dpd_req <= '0;
      aborted <= 1'b0;
      bank <= 1'b0;
      bank_known <= 1'b0;
      dpd_lock <= '0;
      job_done <= 1'b0;
      job_done_path <= '0;
      job_refused <= 1'b0;
    end else begin
      // job_done_path copies job_done for each path, so that the set
      // registers of a path in dr_loop_sets see an enable of their own
      job_done <= 1'b0;
      job_done_path <= '0;
      if (start) begin
        aborted <= 1'b0;
        bank_known <= 1'b0;
        if (start_load) begin
          dpd_lock[start_path] <= 1'b1;
        end
      end
      if (build_end) begin
        job_done <= 1'b1;
        job_done_path <= path_onehot;
        job_refused <= 1'b0;
      end
      unique case (writer_state)
        W_IDLE: begin
          if (loading && !job_done) begin
            if (fifo_valid && !aborted) begin
              dpd_req <= '0;
              dpd_req.op <= DR_DPD_OP_LUT;
              dpd_req.bank <= bank_known ? bank : idle_bank;
              dpd_req.branch <= fifo_entry.branch;
              dpd_req.bin <= fifo_entry.bin;
              dpd_req.value <= fifo_entry.value;
              bank <= bank_known ? bank : idle_bank;
              bank_known <= 1'b1;
              if (!bank_known && bank_busy) begin
                aborted <= 1'b1;
              end else begin
                request_valid <= 1'b1;
                writer_state  <= W_REQUEST;
              end
            end else if (horner_empty) begin
              if (aborted || (!bank_known && bank_busy)) begin
                job_done <= 1'b1;
                job_done_path <= path_onehot;
                job_refused <= 1'b1;
                dpd_lock <= '0;
              end else begin
                dpd_req <= '0;
                dpd_req.op <= DR_DPD_OP_STRUCT;
                dpd_req.bank <= bank_known ? bank : idle_bank;
                dpd_req.structure <= structure;
                bank <= bank_known ? bank : idle_bank;
                bank_known <= 1'b1;
                request_valid <= 1'b1;
                writer_state <= W_REQUEST;
              end
            end
          end
        end
        W_REQUEST: begin
          if (request_ready) begin
            request_valid <= 1'b0;
            writer_state  <= W_RESPONSE;
          end
        end
        W_RESPONSE: begin
          if (response_valid) begin
            if (response_refused) begin
              aborted <= 1'b1;
            end
            if (dpd_req.op == DR_DPD_OP_COMMIT || (response_refused
                && dpd_req.op == DR_DPD_OP_STRUCT)) begin
              dpd_lock <= '0;
            end
            if (dpd_req.op == DR_DPD_OP_STRUCT && !response_refused) begin
              dpd_req.op <= DR_DPD_OP_COMMIT;
              dpd_req.at_strobe <= 1'b0;
              request_valid <= 1'b1;
              writer_state <= W_REQUEST;
            end else if (dpd_req.op == DR_DPD_OP_LUT) begin
              writer_state <= W_IDLE;
            end else if (dpd_req.op == DR_DPD_OP_COMMIT && !response_refused) begin
              settle_count <= SETTLE_W'(STATUS_SETTLE);
              writer_state <= W_SETTLE;
            end else begin
              job_done <= 1'b1;
              job_done_path <= path_onehot;
              job_refused <= response_refused;
              writer_state <= W_IDLE;
            end
          end
        end
        // The bank status reaches us through registers, so the job ends only
        // once it can show this commit, to avoid reading a stale bank as lost
        W_SETTLE: begin
          settle_count <= settle_count - SETTLE_W'(1);
          if (settle_count == '0) begin
            job_done <= 1'b1;
            job_done_path <= path_onehot;
            job_refused <= 1'b0;
            writer_state <= W_IDLE;
          end
        end
        default: writer_state <= W_IDLE;
      endcase
    end
  end

`ifndef SYNTHESIS
  logic [1:0] outstanding;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding <= '0;
    end else begin
      outstanding <= outstanding + 2'(|(dpd_req_valid & dpd_req_ready)) - 2'(|dpd_rsp_valid);
    end
  end

  a_one_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n)
      outstanding <= 2'd1 && !(outstanding == 2'd1 && |dpd_req_valid));

  a_idle_bank_only :
  assert property (@(posedge clk) disable iff (!rst_n)
      request_valid && dpd_req.op != DR_DPD_OP_COMMIT |->
      dpd_req.bank != dpd_status[path].active_bank);

  a_request_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      request_valid && !request_ready |=> request_valid && $stable(
      dpd_req
  ));

  a_one_path :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(dpd_req_valid));

  a_done_path_copy :
  assert property (@(posedge clk) disable iff (!rst_n)
      job_done_path == (job_done ? path_onehot : '0));

  a_fifo_room :
  assert property (@(posedge clk) disable iff (!rst_n) entry_valid |-> fifo_in_ready);

  a_lock_covers_request :
  assert property (@(posedge clk) disable iff (!rst_n)
      |dpd_req_valid |-> |(dpd_lock & dpd_req_valid));
`endif

endmodule
