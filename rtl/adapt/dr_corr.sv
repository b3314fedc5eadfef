// Gram matrix and cross-correlation vector of the predistorter basis.
// A request fixes the basis, then every pass asks for the aligned pairs once
// more and sixteen complex MACs accumulate sixteen entries over it, diagonal
// first, then the lower triangle, then the vector with the error energies.
// Entries are kept at full width and sent to dr_solve at the end with one
// block exponent for the matrix and one for the vector.
module dr_corr
  import dr_pkg::*;
#(
    parameter dr_cfg_t CFG = DR_CFG_DEFAULT,
    parameter type req_t = dr_corr_req_t,
    parameter type rsp_t = dr_corr_rsp_t,
    parameter type pair_t = dr_align_pair_t,
    parameter type solve_t = dr_solve_req_t
) (
    input  logic   clk,
    input  logic   rst_n,
    input  logic   req_valid,
    output logic   req_ready,
    input  req_t   req,
    output logic   pass_valid,
    input  logic   pass_ready,
    input  logic   pair_valid,
    output logic   pair_ready,
    input  pair_t  pair,
    output logic   solve_valid,
    input  logic   solve_ready,
    output solve_t solve_req,
    output logic   rsp_valid,
    input  logic   rsp_ready,
    output rsp_t   rsp
);

  localparam int unsigned SLOTS = CFG.coeffs;
  localparam int unsigned INDEX_W = $clog2(SLOTS);
  localparam int unsigned MACS = 16;
  localparam int unsigned MAC_W = $clog2(MACS);
  localparam int unsigned ACC_W = DR_ENERGY_W;
  localparam int unsigned ENTRY_DEPTH = SLOTS * (SLOTS + 1) / 2 + SLOTS;
  localparam int unsigned ENTRY_W = $clog2(ENTRY_DEPTH);
  localparam int unsigned COUNT_W = $clog2(CFG.capture_depth) + 1;
  localparam int unsigned HISTORY = 1 << DR_DELAY_W;
  localparam int unsigned OUT_DEPTH = 4;
  localparam int unsigned MANTISSA_TOP = DR_BFP_W - 3;
  localparam int unsigned LEAD_W = $clog2(ACC_W);
  localparam int signed SAMPLE_PRODUCT_EXP = -2 * (DR_SAMPLE_W - 1);

  typedef logic [INDEX_W-1:0] index_t;
  typedef logic [ENTRY_W-1:0] entry_t;
  typedef logic signed [ACC_W-1:0] acc_t;

  typedef enum logic [1:0] {
    WALK_DIAGONAL,
    WALK_LOWER,
    WALK_VECTOR,
    WALK_DONE
  } walk_phase_e;

  typedef struct packed {
    walk_phase_e phase;
    index_t      row;
    index_t      col;
  } walk_t;

  typedef struct packed {
    logic   enable;
    index_t row;
    index_t col;
  } mac_cfg_t;

  typedef struct packed {
    mac_cfg_t [MACS-1:0] mac;
    logic                vector;
    logic                energy;
    entry_t              base;
  } pass_cfg_t;

  typedef struct packed {
    logic bank;
    logic accumulate;
    logic first;
    logic last;
  } tag_t;

  typedef enum logic [2:0] {
    S_IDLE,
    S_SETUP,
    S_FILL,
    S_REQUEST,
    S_STREAM,
    S_DRAIN,
    S_OUTPUT,
    S_RESPOND
  } state_e;

  // Entry order: diagonal, lower triangle by rows, then the vector
  function automatic walk_t walk_next(walk_t walk, index_t last);
    walk_next = walk;
    unique case (walk.phase)
      WALK_DIAGONAL: begin
        walk_next.row = walk.row + index_t'(1);
        walk_next.col = walk.col + index_t'(1);
        if (walk.row == last) begin
          walk_next = '{
              phase: (last == '0) ? WALK_VECTOR : WALK_LOWER,
              row: index_t'(last != '0),
              col: '0
          };
        end
      end
      WALK_LOWER: begin
        walk_next.col = walk.col + index_t'(1);
        if (walk.col + index_t'(1) == walk.row) begin
          walk_next.row = walk.row + index_t'(1);
          walk_next.col = '0;
          if (walk.row == last) walk_next = '{phase: WALK_VECTOR, row: '0, col: '0};
        end
      end
      WALK_VECTOR: begin
        walk_next.row = walk.row + index_t'(1);
        if (walk.row == last) walk_next.phase = WALK_DONE;
      end
      default: walk_next = walk;
    endcase
  endfunction

  // Control state
  state_e state;
  req_t setup;
  logic [DR_BRANCH_W:0] setup_branch;
  logic [DR_ORDER_W-1:0] setup_power;
  logic [INDEX_W:0] size;
  index_t last_index;
  logic [SLOTS-1:0][DR_BRANCH_W-1:0] slot_branch;
  logic [SLOTS-1:0][DR_ORDER_W-1:0] slot_power;

  // Pass configuration, two banks
  pass_cfg_t [1:0] pass_cfg;
  logic [1:0] pass_filled;
  logic fill_bank;
  logic fill_busy;
  logic [MAC_W:0] fill_count;
  walk_t fill_walk;
  entry_t fill_entry;
  logic stream_bank;
  logic [COUNT_W-1:0] pair_count;

  // Requests wait one cycle after reset so none is taken in the release cycle
  logic out_of_reset;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) out_of_reset <= 1'b0;
    else out_of_reset <= 1'b1;
  end

  assign req_ready = out_of_reset && (state == S_IDLE);

  // Basis
  logic pair_fire;
  tag_t pair_tag;
  logic basis_valid;
  dr_iq_t [SLOTS-1:0] basis;
  logic signed [1:0][DR_SAMPLE_W:0] basis_error;
  logic [DR_POWER_W-1:0] basis_power;
  tag_t basis_tag;

  assign pair_ready = (state == S_STREAM);
  assign pair_fire = pair_valid && pair_ready;
  assign pair_tag = '{
          bank: stream_bank,
          accumulate: pair_count >= COUNT_W'(HISTORY - 1),
          first: pair_count == COUNT_W'(HISTORY - 1),
          last: pair.last
      };

  dr_corr_basis #(
      .SLOTS(SLOTS),
      .tag_t(tag_t)
  ) u_basis (
      .clk           (clk),
      .rst_n         (rst_n),
      .in_valid      (pair_fire),
      .in_reference  (pair.actuator_input),
      .in_observation(pair.observation),
      .in_tag        (pair_tag),
      .sample_delay  (setup.structure.sample_delay),
      .bin_delay     (setup.structure.bin_delay),
      .slot_branch   (slot_branch),
      .slot_power    (slot_power),
      .out_valid     (basis_valid),
      .out_basis     (basis),
      .out_error     (basis_error),
      .out_power     (basis_power),
      .out_tag       (basis_tag)
  );

  // MACs and store
  logic accumulate_valid;
  logic accumulate_bank;
  logic accumulate_last;
  logic capture;
  logic store_busy;
  logic entry_wr_en;
  entry_t entry_wr_addr;
  logic [2*ACC_W-1:0] entry_wr_data;
  logic [ACC_W-1:0] matrix_magnitude;
  logic [ACC_W-1:0] vector_magnitude;
  logic [ACC_W-1:0] error_energy;
  logic [ACC_W-1:0] reference_energy;

  dr_corr_mac #(
      .SLOTS     (SLOTS),
      .MACS      (MACS),
      .ACC_W     (ACC_W),
      .tag_t     (tag_t),
      .pass_cfg_t(pass_cfg_t),
      .entry_t   (entry_t)
  ) u_mac (
      .clk             (clk),
      .rst_n           (rst_n),
      .clear           (state == S_SETUP),
      .pass_cfg        (pass_cfg),
      .in_valid        (basis_valid),
      .in_basis        (basis),
      .in_error        (basis_error),
      .in_power        (basis_power),
      .in_tag          (basis_tag),
      .accumulate_valid(accumulate_valid),
      .accumulate_bank (accumulate_bank),
      .accumulate_last (accumulate_last),
      .capture         (capture),
      .store_busy      (store_busy),
      .entry_wr_en     (entry_wr_en),
      .entry_wr_addr   (entry_wr_addr),
      .entry_wr_data   (entry_wr_data),
      .matrix_magnitude(matrix_magnitude),
      .vector_magnitude(vector_magnitude),
      .error_energy    (error_energy),
      .reference_energy(reference_energy)
  );

  // Entry storage
  logic entry_rd_en;
  entry_t entry_rd_addr;
  logic [2*ACC_W-1:0] entry_rd_data;

  dr_ram_1r1w #(
      .DEPTH(ENTRY_DEPTH),
      .WIDTH(2 * ACC_W)
  ) u_entry_ram (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (entry_wr_en),
      .wr_addr(entry_wr_addr),
      .wr_data(entry_wr_data),
      .rd_en  (entry_rd_en),
      .rd_addr(entry_rd_addr),
      .rd_data(entry_rd_data)
  );

  // Block exponents: keep the largest magnitude below 2^30
  function automatic logic [LEAD_W-1:0] shift_for(logic [ACC_W-1:0] magnitude);
    shift_for = '0;
    for (int bit_index = MANTISSA_TOP + 1; bit_index < ACC_W; bit_index++) begin
      if (magnitude[bit_index]) shift_for = LEAD_W'(bit_index - MANTISSA_TOP);
    end
  endfunction

  logic [LEAD_W-1:0] matrix_shift;
  logic [LEAD_W-1:0] vector_shift;

  function automatic logic signed [DR_BFP_W-1:0] scale_down(acc_t value, logic [LEAD_W-1:0] shift);
    acc_t rounded;
    rounded = value;
    if (shift != '0) rounded = value + (acc_t'(1) <<< (shift - LEAD_W'(1)));
    return DR_BFP_W'(rounded >>> shift);
  endfunction

  // Output of the entries to dr_solve
  walk_t out_walk;
  entry_t out_entry;
  logic [$clog2(OUT_DEPTH):0] out_credit;
  logic read_valid;
  walk_t read_walk;
  logic fifo_in_valid;
  logic fifo_in_ready;
  solve_t fifo_in_data;
  logic out_fire;
  logic out_issue;

  assign out_issue = (state == S_OUTPUT) && (out_walk.phase != WALK_DONE) && (out_credit != '0);
  assign entry_rd_en = out_issue;
  assign entry_rd_addr = out_entry;
  assign out_fire = solve_valid && solve_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) read_valid <= 1'b0;
    else read_valid <= out_issue;
  end

  always_ff @(posedge clk) begin
    read_walk <= out_walk;
  end

  always_comb begin
    acc_t value_re;
    acc_t value_im;
    logic [LEAD_W-1:0] shift;
    value_re = entry_rd_data[ACC_W-1:0];
    value_im = entry_rd_data[2*ACC_W-1:ACC_W];
    shift = (read_walk.phase == WALK_VECTOR) ? vector_shift : matrix_shift;
    fifo_in_data = '0;
    fifo_in_data.op = (read_walk.phase == WALK_VECTOR) ? DR_SOLVE_VECTOR : DR_SOLVE_MATRIX;
    fifo_in_data.row = DR_COEFF_W'(read_walk.row);
    fifo_in_data.col = (read_walk.phase == WALK_VECTOR) ? '0 : DR_COEFF_W'(read_walk.col);
    fifo_in_data.value.re = scale_down(value_re, shift);
    fifo_in_data.value.im = scale_down(value_im, shift);
  end

  assign fifo_in_valid = read_valid;

  dr_fifo #(
      .T    (solve_t),
      .DEPTH(OUT_DEPTH)
  ) u_out_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (fifo_in_valid),
      .in_ready (fifo_in_ready),
      .in_data  (fifo_in_data),
      .out_valid(solve_valid),
      .out_ready(solve_ready),
      .out_data (solve_req)
  );

  // Sequencer
  walk_t fill_walk_next;
  logic fill_stop;
  logic fill_pending;
  logic tail_pending;
  logic tail_done;
  logic [COUNT_W:0] in_flight;
  logic drained;

  assign tail_done = accumulate_valid && accumulate_last;
  assign drained   = (in_flight == '0) && !store_busy && !capture && !entry_wr_en;

  always_comb begin
    fill_walk_next = walk_next(fill_walk, last_index);
    fill_stop = (fill_count == (MAC_W + 1)'(MACS)) || (fill_walk.phase == WALK_DONE)
        || (fill_count != '0 && (fill_walk.phase == WALK_VECTOR) != pass_cfg[fill_bank].vector);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_flight <= '0;
      tail_pending <= 1'b0;
    end else begin
      in_flight <= in_flight + (COUNT_W + 1)'(pair_fire) - (COUNT_W + 1)'(accumulate_valid);
      if (pair_fire && pair.last) tail_pending <= 1'b1;
      else if (tail_done) tail_pending <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= S_IDLE;
      setup <= '0;
      setup_branch <= '0;
      setup_power <= '0;
      size <= '0;
      last_index <= '0;
      slot_branch <= '0;
      slot_power <= '0;
      pass_cfg <= '0;
      pass_filled <= '0;
      fill_bank <= 1'b0;
      fill_busy <= 1'b0;
      fill_pending <= 1'b0;
      fill_count <= '0;
      fill_walk <= '0;
      fill_entry <= '0;
      stream_bank <= 1'b0;
      pair_count <= '0;
      out_walk <= '0;
      out_entry <= '0;
      out_credit <= ($clog2(OUT_DEPTH) + 1)'(OUT_DEPTH);
      matrix_shift <= '0;
      vector_shift <= '0;
      pass_valid <= 1'b0;
      rsp_valid <= 1'b0;
      rsp <= '0;
    end else begin
      out_credit <= out_credit - ($clog2(
          OUT_DEPTH
      ) + 1)'(out_issue) + ($clog2(
          OUT_DEPTH
      ) + 1)'(out_fire);

      // The other bank is refilled once the previous pass has left the pipeline
      if (fill_pending && !tail_pending) begin
        fill_pending <= 1'b0;
        fill_busy <= 1'b1;
        fill_count <= '0;
        pass_cfg[fill_bank].mac <= '0;
        pass_filled[fill_bank] <= 1'b0;
      end

      // Pass configuration fill, one entry per cycle
      if (fill_busy) begin
        if (fill_stop) begin
          fill_busy <= 1'b0;
          pass_filled[fill_bank] <= (fill_count != '0);
        end else begin
          if (fill_count == '0) begin
            pass_cfg[fill_bank].vector <= (fill_walk.phase == WALK_VECTOR);
            pass_cfg[fill_bank].energy <= (fill_walk.phase == WALK_VECTOR) && (fill_walk.row == '0);
            pass_cfg[fill_bank].base <= fill_entry;
          end
          pass_cfg[fill_bank].mac[fill_count[MAC_W-1:0]] <= '{
              enable: 1'b1,
              row: fill_walk.row,
              col: fill_walk.col
          };
          fill_walk <= fill_walk_next;
          fill_entry <= fill_entry + entry_t'(1);
          fill_count <= fill_count + (MAC_W + 1)'(1);
        end
      end

      unique case (state)
        S_IDLE: begin
          if (req_valid && req_ready) begin
            setup <= req;
            setup_branch <= '0;
            setup_power <= '0;
            size <= '0;
            slot_branch <= '0;
            slot_power <= '0;
            state <= S_SETUP;
          end
        end

        // Map slot t to (branch, power), branch by branch
        S_SETUP: begin
          if (setup_branch == (DR_BRANCH_W + 1)'(DR_MAX_BRANCHES)
              || size == (INDEX_W + 1)'(SLOTS)) begin
            last_index <= index_t'(size - (INDEX_W + 1)'(1));
            fill_walk <= '{phase: WALK_DIAGONAL, row: '0, col: '0};
            fill_entry <= '0;
            fill_bank <= 1'b0;
            fill_pending <= 1'b1;
            pass_cfg <= '0;
            pass_filled <= '0;
            stream_bank <= 1'b0;
            state <= S_FILL;
          end else if (!setup.structure.enable[setup_branch[DR_BRANCH_W-1:0]]
                       || setup_power == setup.order[setup_branch[DR_BRANCH_W-1:0]]) begin
            setup_branch <= setup_branch + (DR_BRANCH_W + 1)'(1);
            setup_power  <= '0;
          end else begin
            slot_branch[size[INDEX_W-1:0]] <= setup_branch[DR_BRANCH_W-1:0];
            slot_power[size[INDEX_W-1:0]] <= setup_power;
            setup_power <= setup_power + DR_ORDER_W'(1);
            size <= size + (INDEX_W + 1)'(1);
          end
        end

        // Wait for the configuration of the next pass
        S_FILL: begin
          if (!fill_busy && !fill_pending) begin
            if (pass_filled[stream_bank] && size != '0) begin
              pass_valid <= 1'b1;
              state <= S_REQUEST;
            end else begin
              state <= S_DRAIN;
            end
          end
        end

        S_REQUEST: begin
          if (pass_ready) begin
            pass_valid <= 1'b0;
            pair_count <= '0;
            pass_filled[stream_bank] <= 1'b0;
            fill_bank <= ~stream_bank;
            fill_pending <= 1'b1;
            state <= S_STREAM;
          end
        end

        S_STREAM: begin
          if (pair_fire) begin
            pair_count <= pair_count + COUNT_W'(1);
            if (pair.last) begin
              stream_bank <= ~stream_bank;
              state <= S_FILL;
            end
          end
        end

        S_DRAIN: begin
          if (drained && !tail_pending) begin
            matrix_shift <= shift_for(matrix_magnitude);
            vector_shift <= shift_for(vector_magnitude);
            out_walk <= '{phase: (size == '0) ? WALK_DONE : WALK_DIAGONAL, row: '0, col: '0};
            out_entry <= '0;
            state <= S_OUTPUT;
          end
        end

        S_OUTPUT: begin
          if (out_issue) begin
            out_walk  <= walk_next(out_walk, last_index);
            out_entry <= out_entry + entry_t'(1);
          end
          if (out_walk.phase == WALK_DONE && !read_valid && out_credit == ($clog2(
                  OUT_DEPTH
              ) + 1)'(OUT_DEPTH)) begin
            rsp_valid <= 1'b1;
            rsp <= '0;
            rsp.size <= DR_SIZE_W'(size);
            rsp.matrix_exp <= DR_BFP_EXP_W'($signed({1'b0, matrix_shift}) + SAMPLE_PRODUCT_EXP);
            rsp.vector_exp <= DR_BFP_EXP_W'($signed({1'b0, vector_shift}) + SAMPLE_PRODUCT_EXP);
            rsp.error_energy <= error_energy;
            rsp.reference_energy <= reference_energy;
            state <= S_RESPOND;
          end
        end

        S_RESPOND: begin
          if (rsp_ready) begin
            rsp_valid <= 1'b0;
            state <= S_IDLE;
          end
        end

        default: state <= S_IDLE;
      endcase
    end
  end

`ifndef SYNTHESIS
  // Handshakes
  assert property (@(posedge clk) disable iff (!rst_n) pass_valid && !pass_ready |=> pass_valid);
  assert property (@(posedge clk) disable iff (!rst_n)
                   rsp_valid && !rsp_ready |=> rsp_valid && $stable(
      rsp
  ));

  // A pass carries at least a full history before its last pair
  assert property (@(posedge clk) disable iff (!rst_n)
                   pair_fire && pair.last |-> pair_count >= COUNT_W'(HISTORY - 1));

  // The read-out never overflows its FIFO
  assert property (@(posedge clk) disable iff (!rst_n) fifo_in_valid |-> fifo_in_ready);

  // A bank is never refilled while a pass that uses it is in the pipeline
  assert property (@(posedge clk) disable iff (!rst_n)
                   fill_busy && accumulate_valid |-> accumulate_bank != fill_bank);
  assert property (@(posedge clk) disable iff (!rst_n)
                   fill_busy && basis_valid |-> basis_tag.bank != fill_bank);
`endif

endmodule
