// Sequencer of dr_solve. After the trace and the scalars it runs the
// left-looking Cholesky factorization column by column, then forward and back
// substitution, and finally reads the solution out as response beats. It issues
// one MAC operation per cycle in rounds of independent rows, padded so that no
// accumulator is read again before its last result is written back.
module dr_solve_seq
  import dr_pkg::*;
  import dr_solve_pkg::*;
#(
    parameter dr_cfg_t CFG = DR_CFG_DEFAULT,
    parameter type rsp_t = dr_solve_rsp_t
) (
    input logic clk,
    input logic rst_n,

    input  logic                 run_start,
    input  logic [DR_SIZE_W-1:0] run_size,
    input  logic                 load_busy,
    output logic                 idle,

    output logic         issue_valid,
    output dr_solve_op_t issue_op,
    input  logic         mac_out_valid,
    input  logic         mac_overflow,

    output logic                     pivot_check,
    input  logic                     pivot_fail,
    input  logic                     rsqrt_out_valid,
    output logic                     direct_read,
    output dr_solve_acc_addr_t       direct_read_addr,
    input  dr_cfloat_t               output_value,
    input  logic               [1:0] output_saturated,

    output logic        rsp_valid,
    input  logic        rsp_ready,
    output rsp_t        rsp,
    output logic [31:0] solve_cycles
);

  localparam int unsigned SIZE_MAX = CFG.coeffs;
  localparam int unsigned INDEX_W = $clog2(SIZE_MAX);

  // Issue to write-back is the issue register, the RAM read, the operand
  // register and the MAC. A round that touches the same accumulator again must
  // be at least this long.
  localparam int unsigned MAC_LATENCY = 12;
  localparam int unsigned ROUND_MIN = MAC_LATENCY + 4;
  localparam int unsigned SLOT_W = $clog2(SIZE_MAX + ROUND_MIN);
  localparam int unsigned INFLIGHT_W = $clog2(ROUND_MIN + 2);

  typedef logic [INDEX_W-1:0] index_t;

  typedef enum logic [4:0] {
    S_IDLE,
    S_START,
    S_TRACE,
    S_MEAN,
    S_SCALARS,
    S_COL_LOAD,
    S_COL_ROUND,
    S_PIVOT_READ,
    S_PIVOT_CHECK,
    S_RSQRT_WAIT,
    S_COL_SCALE,
    S_FWD_SCALE,
    S_FWD_ROUND,
    S_BACK_SCALE,
    S_BACK_ROUND,
    S_OUT_READ,
    S_OUT_LOAD,
    S_OUT_HOLD,
    S_FAIL_HOLD,
    S_DRAIN
  } state_e;

  function automatic dr_solve_mat_addr_t mat_address(index_t row, index_t col);
    return dr_solve_mat_addr_t'({row, col});
  endfunction

  function automatic dr_solve_acc_addr_t column_address(index_t row);
    return dr_solve_acc_addr_t'({1'b0, row});
  endfunction

  function automatic dr_solve_acc_addr_t vector_address(index_t row);
    return dr_solve_acc_addr_t'({1'b1, row});
  endfunction

  state_e state;
  state_e after_drain;
  logic [DR_SIZE_W-1:0] size;
  index_t last_index;
  index_t column;
  index_t step;
  logic [SLOT_W-1:0] slot;
  logic overflow_seen;
  logic pivot_failed;
  logic [31:0] cycle_count;
  logic [INFLIGHT_W-1:0] inflight;

  assign idle = (state == S_IDLE);

  // Round bookkeeping
  index_t round_length;
  logic [SLOT_W-1:0] round_period;
  logic round_issue;
  logic round_done;
  index_t row;

  always_comb begin
    round_length = '0;
    unique case (state)
      S_COL_LOAD, S_COL_ROUND, S_COL_SCALE: round_length = last_index - column;
      S_FWD_ROUND: round_length = last_index - step - index_t'(1);
      S_BACK_ROUND: round_length = step - index_t'(1);
      default: round_length = '0;
    endcase
    round_issue = (slot <= SLOT_W'(round_length));
    if (state == S_COL_SCALE || SLOT_W'(round_length) >= SLOT_W'(ROUND_MIN - 1)) begin
      round_period = SLOT_W'(round_length);
    end else begin
      round_period = SLOT_W'(ROUND_MIN - 1);
    end
    round_done = (slot == round_period);
  end

  // Operation issue
  always_comb begin
    issue_valid = 1'b0;
    issue_op = '{
        a_source: A_ZERO,
        b_source: B_ONE,
        c_source: C_ZERO,
        conj_a: 1'b0,
        conj_b: 1'b0,
        negate: 1'b0,
        hold_b: 1'b0,
        dest: DEST_NONE,
        keep: KEEP_NONE,
        mat_addr: '0,
        acc_addr: '0
    };
    row = '0;

    unique case (state)
      S_TRACE: begin
        issue_valid = 1'b1;
        issue_op.a_source = A_MAT;
        issue_op.c_source = (column == '0) ? C_ZERO : C_ACC;
        issue_op.mat_addr = mat_address(column, column);
        issue_op.dest = DEST_ACC;
      end

      S_MEAN: begin
        issue_valid = 1'b1;
        issue_op.a_source = A_ACC;
        issue_op.b_source = B_RECIPROCAL;
        issue_op.keep = KEEP_RESULT;
      end

      S_SCALARS: begin
        issue_valid = 1'b1;
        issue_op.a_source = (slot == '0) ? A_RHO : A_FLOOR;
        issue_op.b_source = B_RESULT;
        issue_op.keep = (slot == '0) ? KEEP_LAMBDA : KEEP_FLOOR;
      end

      S_COL_LOAD: begin
        row = column + index_t'(slot);
        issue_valid = round_issue;
        issue_op.a_source = (slot == '0) ? A_LAMBDA : A_ZERO;
        issue_op.c_source = C_MAT;
        issue_op.mat_addr = mat_address(row, column);
        issue_op.acc_addr = column_address(row);
        issue_op.dest = DEST_ACC;
      end

      S_COL_ROUND: begin
        row = column + index_t'(slot);
        issue_valid = round_issue;
        issue_op.a_source = A_MAT;
        issue_op.b_source = (slot == '0) ? B_MAT : B_HELD;
        issue_op.hold_b = (slot == '0);
        issue_op.conj_b = 1'b1;
        issue_op.negate = 1'b1;
        issue_op.c_source = C_ACC;
        issue_op.mat_addr = mat_address(row, step);
        issue_op.acc_addr = column_address(row);
        issue_op.dest = DEST_ACC;
      end

      S_COL_SCALE: begin
        row = column + index_t'(slot);
        issue_valid = round_issue;
        issue_op.a_source = (slot == '0) ? A_INV : A_ACC;
        issue_op.b_source = (slot == '0) ? B_ONE : B_INV;
        issue_op.mat_addr = mat_address(row, column);
        issue_op.acc_addr = column_address(row);
        issue_op.dest = DEST_MAT;
      end

      S_FWD_SCALE, S_BACK_SCALE: begin
        issue_valid = 1'b1;
        issue_op.a_source = A_ACC;
        issue_op.b_source = B_MAT;
        issue_op.mat_addr = mat_address(step, step);
        issue_op.acc_addr = vector_address(step);
        issue_op.dest = DEST_ACC;
        issue_op.keep = KEEP_HELD;
      end

      S_FWD_ROUND: begin
        row = step + index_t'(1) + index_t'(slot);
        issue_valid = round_issue;
        issue_op.a_source = A_MAT;
        issue_op.b_source = B_HELD;
        issue_op.negate = 1'b1;
        issue_op.c_source = C_ACC;
        issue_op.mat_addr = mat_address(row, step);
        issue_op.acc_addr = vector_address(row);
        issue_op.dest = DEST_ACC;
      end

      S_BACK_ROUND: begin
        row = step - index_t'(1) - index_t'(slot);
        issue_valid = round_issue;
        issue_op.a_source = A_MAT;
        issue_op.conj_a = 1'b1;
        issue_op.b_source = B_HELD;
        issue_op.negate = 1'b1;
        issue_op.c_source = C_ACC;
        issue_op.mat_addr = mat_address(step, row);
        issue_op.acc_addr = vector_address(row);
        issue_op.dest = DEST_ACC;
      end

      default: issue_valid = 1'b0;
    endcase
  end

  // Pivot and solution reads outside the operation pipeline
  assign pivot_check = (state == S_PIVOT_CHECK);
  assign direct_read = (state == S_PIVOT_READ) || (state == S_OUT_READ);
  assign direct_read_addr = (state == S_PIVOT_READ) ? column_address(column) : vector_address(step);

  // Sequencer
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= S_IDLE;
      after_drain <= S_IDLE;
      size <= '0;
      last_index <= '0;
      column <= '0;
      step <= '0;
      slot <= '0;
      overflow_seen <= 1'b0;
      pivot_failed <= 1'b0;
      cycle_count <= '0;
      solve_cycles <= '0;
      inflight <= '0;
      rsp_valid <= 1'b0;
      rsp <= '0;
    end else begin
      inflight <= inflight + INFLIGHT_W'(issue_valid) - INFLIGHT_W'(mac_out_valid);
      if (state != S_IDLE) cycle_count <= cycle_count + 32'd1;
      if (mac_out_valid && mac_overflow) overflow_seen <= 1'b1;

      unique case (state)
        S_IDLE: begin
          if (run_start) begin
            size <= run_size;
            last_index <= index_t'(run_size - DR_SIZE_W'(1));
            overflow_seen <= 1'b0;
            pivot_failed <= 1'b0;
            cycle_count <= 32'd1;
            column <= '0;
            state <= S_START;
          end
        end

        S_START: begin
          if (!load_busy) state <= S_TRACE;
        end

        S_TRACE: begin
          state <= S_DRAIN;
          if (column == last_index) begin
            column <= '0;
            after_drain <= S_MEAN;
          end else begin
            column <= column + index_t'(1);
            after_drain <= S_TRACE;
          end
        end

        S_MEAN: begin
          state <= S_DRAIN;
          after_drain <= S_SCALARS;
          slot <= '0;
        end

        S_SCALARS: begin
          if (slot == '0) begin
            slot <= SLOT_W'(1);
          end else begin
            slot <= '0;
            state <= S_DRAIN;
            after_drain <= S_COL_LOAD;
          end
        end

        S_COL_LOAD: begin
          slot <= slot + SLOT_W'(1);
          if (round_done) begin
            slot <= '0;
            step <= '0;
            if (column == '0) begin
              state <= S_DRAIN;
              after_drain <= S_PIVOT_READ;
            end else begin
              state <= S_COL_ROUND;
            end
          end
        end

        S_COL_ROUND: begin
          slot <= slot + SLOT_W'(1);
          if (round_done) begin
            slot <= '0;
            if (step == column - index_t'(1)) begin
              state <= S_DRAIN;
              after_drain <= S_PIVOT_READ;
            end else begin
              step <= step + index_t'(1);
            end
          end
        end

        S_PIVOT_READ: begin
          state <= S_PIVOT_CHECK;
        end

        S_PIVOT_CHECK: begin
          if (pivot_fail) begin
            pivot_failed <= 1'b1;
            rsp_valid <= 1'b1;
            rsp <= '0;
            rsp.index <= DR_COEFF_W'(column);
            rsp.last <= 1'b1;
            rsp.failed <= 1'b1;
            rsp.overflow <= overflow_seen;
            state <= S_FAIL_HOLD;
          end else begin
            state <= S_RSQRT_WAIT;
          end
        end

        S_RSQRT_WAIT: begin
          if (rsqrt_out_valid) begin
            slot  <= '0;
            state <= S_COL_SCALE;
          end
        end

        S_COL_SCALE: begin
          slot <= slot + SLOT_W'(1);
          if (round_done) begin
            slot <= '0;
            if (column == last_index) begin
              step <= '0;
              state <= S_DRAIN;
              after_drain <= S_FWD_SCALE;
            end else begin
              column <= column + index_t'(1);
              state  <= S_COL_LOAD;
            end
          end
        end

        S_FWD_SCALE: begin
          state <= S_DRAIN;
          slot <= '0;
          after_drain <= (step == last_index) ? S_BACK_SCALE : S_FWD_ROUND;
        end

        S_FWD_ROUND: begin
          slot <= slot + SLOT_W'(1);
          if (round_done) begin
            slot  <= '0;
            step  <= step + index_t'(1);
            state <= S_FWD_SCALE;
          end
        end

        S_BACK_SCALE: begin
          state <= S_DRAIN;
          slot <= '0;
          after_drain <= (step == '0) ? S_OUT_READ : S_BACK_ROUND;
        end

        S_BACK_ROUND: begin
          slot <= slot + SLOT_W'(1);
          if (round_done) begin
            slot  <= '0;
            step  <= step - index_t'(1);
            state <= S_BACK_SCALE;
          end
        end

        S_OUT_READ: begin
          state <= S_OUT_LOAD;
        end

        S_OUT_LOAD: begin
          rsp_valid <= 1'b1;
          rsp <= '0;
          rsp.index <= DR_COEFF_W'(step);
          rsp.last <= (step == last_index);
          rsp.overflow <= overflow_seen || (|output_saturated);
          rsp.value <= output_value;
          if (|output_saturated) overflow_seen <= 1'b1;
          state <= S_OUT_HOLD;
        end

        S_OUT_HOLD: begin
          if (rsp_ready) begin
            rsp_valid <= 1'b0;
            if (rsp.last) begin
              solve_cycles <= cycle_count;
              state <= S_IDLE;
            end else begin
              step  <= step + index_t'(1);
              state <= S_OUT_READ;
            end
          end
        end

        S_FAIL_HOLD: begin
          if (rsp_ready) begin
            rsp_valid <= 1'b0;
            solve_cycles <= cycle_count;
            state <= S_IDLE;
          end
        end

        S_DRAIN: begin
          if (inflight == '0) state <= after_drain;
        end

        default: state <= S_IDLE;
      endcase
    end
  end

`ifndef SYNTHESIS
  // Response handshake
  assert property (@(posedge clk) disable iff (!rst_n)
                   rsp_valid && !rsp_ready |=> rsp_valid && $stable(
      rsp
  ));

  // A failed solve gives one beat and no solution
  assert property (@(posedge clk) disable iff (!rst_n) rsp_valid && rsp.failed |-> rsp.last);
  assert property (@(posedge clk) disable iff (!rst_n) rsp_valid && !rsp.failed |-> !pivot_failed);

  // Solution beats come in index order and end at K - 1
  assert property (@(posedge clk) disable iff (!rst_n)
                   rsp_valid && rsp_ready && !rsp.last |=> !rsp_valid ##1 !rsp_valid ##1
                   rsp_valid && rsp.index == $past(
      rsp.index, 3
  ) + DR_COEFF_W'(1));
  assert property (@(posedge clk) disable iff (!rst_n)
                   rsp_valid && !rsp.failed |-> rsp.last == (rsp.index == DR_COEFF_W'(size - 1)));

  // Every issued operation comes back exactly once
  assert property (@(posedge clk) disable iff (!rst_n) mac_out_valid |-> inflight != '0);
  assert property (@(posedge clk) disable iff (!rst_n) inflight <= INFLIGHT_W'(ROUND_MIN));

  // Pivots go to dr_rsqrt one at a time
  assert property (@(posedge clk) disable iff (!rst_n) rsqrt_out_valid |-> state == S_RSQRT_WAIT);

  // A run starts only while idle
  assert property (@(posedge clk) disable iff (!rst_n) run_start |-> state == S_IDLE);
`endif

endmodule
