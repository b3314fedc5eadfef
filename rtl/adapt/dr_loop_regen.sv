// Coefficient store and LUT regeneration for dr_loop.
// A build job walks a basis branch by branch and power by power and writes a
// new set (c + mu * dc, a copy, a remap or the identity) into one slot of the
// coefficient RAM. A load job evaluates every enabled branch of a slot at the
// 128 bin centres by Horner's rule, sixteen bins interleaved through one float
// MAC, and dr_loop_writer turns the sums into LUT writes to the idle bank.
module dr_loop_regen
  import dr_pkg::*;
#(
    parameter dr_cfg_t CFG = DR_CFG_DEFAULT,
    parameter type job_t = dr_loop_job_t,
    parameter type dpd_req_t = dr_dpd_req_t,
    parameter type dpd_rsp_t = dr_dpd_rsp_t,
    localparam int unsigned P = CFG.paths
) (
    input logic clk,
    input logic rst_n,

    input logic job_valid,
    output logic job_ready,
    input job_t job,
    output logic job_done,
    output logic [P-1:0] job_done_path,
    output logic job_refused,
    output logic job_bank,

    input logic                        coeff_write,
    input logic       [ DR_PATH_W-1:0] coeff_path,
    input logic       [DR_COEFF_W-1:0] coeff_index,
    input dr_cfloat_t                  coeff_value,

    input logic                        dc_write,
    input logic       [DR_COEFF_W-1:0] dc_index,
    input dr_cfloat_t                  dc_value,

    input  logic       scalar_valid,
    input  dr_cfloat_t scalar_a,
    input  dr_cfloat_t scalar_b,
    input  dr_cfloat_t scalar_c,
    output logic       scalar_done,
    output dr_cfloat_t scalar_result,

    input  dr_dpd_status_t [P-1:0] dpd_status,
    output logic           [P-1:0] dpd_req_valid,
    input  logic           [P-1:0] dpd_req_ready,
    output dpd_req_t               dpd_req,
    input  logic           [P-1:0] dpd_rsp_valid,
    input  dpd_rsp_t       [P-1:0] dpd_rsp,
    output logic           [P-1:0] dpd_lock
);

  localparam int unsigned SLOT_WORDS = DR_COEFF_MAX;
  localparam int unsigned RAM_DEPTH = P * DR_LOOP_SLOTS * SLOT_WORDS;
  localparam int unsigned RAM_ADDR_W = $clog2(RAM_DEPTH);
  localparam int unsigned WORD_W = $bits(dr_cfloat_t);
  localparam int unsigned GROUP = 16;
  localparam int unsigned GROUP_W = $clog2(GROUP);
  localparam int unsigned GROUPS = 128 / GROUP;
  localparam int unsigned GROUPS_W = $clog2(GROUPS);
  localparam int unsigned MAX_POWER = 15;
  localparam int unsigned FIFO_DEPTH = 2 * GROUP;
  localparam int unsigned CREDIT_W = $clog2(FIFO_DEPTH + 1);
  localparam int unsigned INFLIGHT_W = 6;
  localparam int unsigned T_W = DR_SIZE_W;
  localparam dr_float_t FLOAT_ONE = '{sign: 1'b0, exponent: 8'd127, fraction: '0};

  typedef logic [RAM_ADDR_W-1:0] ram_addr_t;

  typedef struct packed {
    logic                   scalar;
    logic                   build;
    logic                   last;
    logic [GROUP_W-1:0]     lane;
    logic [DR_BRANCH_W-1:0] branch;
    logic [DR_BIN_W-1:0]    bin;
    logic [DR_COEFF_W-1:0]  index;
  } tag_t;

  function automatic ram_addr_t coeff_addr(
      logic [DR_PATH_W-1:0] path, logic [DR_LOOP_SLOT_W-1:0] slot, logic [DR_COEFF_W-1:0] index);
    coeff_addr = RAM_ADDR_W'({path, slot, index});
  endfunction

  // Bin centre (2b + 1) / 256 as an exact float
  function automatic dr_float_t bin_centre(logic [DR_BIN_W-1:0] bin);
    logic [ 7:0] odd;
    logic [ 2:0] top;
    /* verilator lint_off UNUSEDSIGNAL */
    logic [23:0] aligned;
    /* verilator lint_on UNUSEDSIGNAL */
    odd = {bin, 1'b1};
    top = '0;
    for (int i = 0; i < 8; i++) begin
      if (odd[i]) begin
        top = 3'(i);
      end
    end
    aligned = 24'(odd) << (5'd23 - 5'(top));
    bin_centre.sign = 1'b0;
    bin_centre.exponent = 8'd119 + 8'(top);
    bin_centre.fraction = aligned[22:0];
  endfunction

  // Job register, whose load bit is kept in loading
  /* verilator lint_off UNUSEDSIGNAL */
  job_t job_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic building;
  logic loading;

  assign job_ready = !building && !loading;

  // Build walk over every branch and power
  logic [DR_BRANCH_W-1:0] walk_branch;
  logic [DR_ORDER_W-1:0] walk_power;
  logic [T_W-1:0] walk_index;
  logic [T_W-1:0] source_offset;
  logic walk_active;
  logic walk_take;
  logic walk_from_source;
  logic [T_W-1:0] source_index;
  logic walk_end;
  logic [T_W-1:0] branch_order;
  logic [T_W-1:0] source_order;

  assign branch_order = job_q.basis.structure.enable[walk_branch] ?
      T_W'(job_q.basis.order[walk_branch]) : '0;
  assign source_order = job_q.source_basis.structure.enable[walk_branch] ?
      T_W'(job_q.source_basis.order[walk_branch]) : '0;



  always_comb begin
    source_index = source_offset + T_W'(walk_power);
    walk_take = walk_active && (T_W'(walk_power) < branch_order) && (walk_index < T_W'(CFG.coeffs));
    walk_from_source = (job_q.mode != DR_LOOP_BUILD_IDENTITY)
        && (T_W'(walk_power) < source_order) && (source_index < T_W'(CFG.coeffs));
    walk_end = (walk_branch == DR_BRANCH_W'(DR_MAX_BRANCHES - 1))
        && (walk_power == DR_ORDER_W'(MAX_POWER - 1));
  end

  // Horner sequencer
  typedef enum logic [2:0] {
    H_IDLE,
    H_BRANCH,
    H_FETCH,
    H_LATCH,
    H_ISSUE,
    H_DRAIN
  } horner_e;

  horner_e horner_state;
  logic [DR_BRANCH_W-1:0] horner_branch;
  logic branch_last;
  logic [T_W-1:0] horner_offset;
  logic horner_enabled;
  logic [T_W-1:0] horner_order;
  logic [T_W-1:0] horner_top;
  logic [DR_ORDER_W-1:0] horner_step;
  logic [GROUPS_W-1:0] horner_group;
  logic [GROUP_W-1:0] horner_lane;
  logic [T_W-1:0] fetch_index;
  logic fetch_zero;
  logic step_last;
  dr_cfloat_t horner_coeff;
  logic [CREDIT_W-1:0] credits;
  logic fifo_pop;

  // An enabled branch of order zero still takes one Horner step, with a zero
  // coefficient, so that every bin of it is written and its LUT is defined
  assign horner_enabled = job_q.basis.structure.enable[horner_branch];
  assign horner_order = horner_enabled ? T_W'(job_q.basis.order[horner_branch]) : '0;
  assign horner_top = (horner_order == '0) ? '0 : horner_order - T_W'(1);
  assign branch_last = (horner_branch == DR_BRANCH_W'(CFG.branches - 1));
  assign fetch_index = horner_offset + horner_top - T_W'(horner_step);
  assign step_last = (T_W'(horner_step) == horner_top);

  // Coefficient RAM
  logic ram_wr_en;
  ram_addr_t ram_wr_addr;
  dr_cfloat_t ram_wr_data;
  logic ram_rd_en;
  ram_addr_t ram_rd_addr;
  dr_cfloat_t ram_rd_data;

  logic dc_rd_en;
  dr_cfloat_t dc_rd_data;

  // MAC
  logic mac_valid;
  dr_cfloat_t mac_a;
  dr_cfloat_t mac_b;
  dr_cfloat_t mac_c;
  tag_t mac_tag;
  logic result_valid;
  dr_cfloat_t result;
  tag_t result_tag;
  logic [INFLIGHT_W-1:0] inflight;

  // Build read stage
  logic build_read_valid;
  logic build_read_source;
  logic build_read_one;
  logic [DR_COEFF_W-1:0] build_read_index;
  logic build_end;

  assign build_end = building && !walk_active && !build_read_valid && !mac_valid && inflight == '0;

  always_comb begin
    ram_rd_en = 1'b0;
    ram_rd_addr = '0;
    dc_rd_en = 1'b0;
    if (walk_take) begin
      ram_rd_en = walk_from_source;
      ram_rd_addr = coeff_addr(job_q.path, job_q.source, DR_COEFF_W'(source_index));
      dc_rd_en = (job_q.mode == DR_LOOP_BUILD_UPDATE);
    end else if (horner_state == H_FETCH) begin
      ram_rd_en   = !fetch_zero;
      ram_rd_addr = coeff_addr(job_q.path, job_q.source, DR_COEFF_W'(fetch_index));
    end
  end

  assign fetch_zero = (fetch_index >= T_W'(CFG.coeffs)) || (horner_order == '0);

  dr_ram_1r1w #(
      .DEPTH(RAM_DEPTH),
      .WIDTH(WORD_W)
  ) u_coeff_ram (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (ram_wr_en),
      .wr_addr(ram_wr_addr),
      .wr_data(ram_wr_data),
      .rd_en  (ram_rd_en),
      .rd_addr(ram_rd_addr),
      .rd_data(ram_rd_data)
  );

  // The step buffer is small enough for flops, but there one address bit fans
  // out to half the read multiplexer, so it goes into a register-file macro.
  dr_ram_1r1w #(
      .DEPTH       (DR_COEFF_MAX),
      .WIDTH       (WORD_W),
      .PREFER_MACRO(1'b1)
  ) u_dc_ram (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (dc_write),
      .wr_addr(dc_index),
      .wr_data(dc_value),
      .rd_en  (dc_rd_en),
      .rd_addr(walk_index[DR_COEFF_W-1:0]),
      .rd_data(dc_rd_data)
  );

  // Results go back to the RAM, to the Horner lanes or to the LUT converter
  always_comb begin
    ram_wr_en   = 1'b0;
    ram_wr_addr = coeff_addr(coeff_path, DR_LOOP_SLOT_W'(DR_LOOP_SLOTS - 1), coeff_index);
    ram_wr_data = coeff_value;
    if (result_valid && result_tag.build) begin
      ram_wr_en   = 1'b1;
      ram_wr_addr = coeff_addr(job_q.path, job_q.target, result_tag.index);
      ram_wr_data = result;
    end else if (coeff_write) begin
      ram_wr_en = 1'b1;
    end
  end

  // Job control and walk
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_q <= '0;
      building <= 1'b0;
      loading <= 1'b0;
      walk_active <= 1'b0;
      walk_branch <= '0;
      walk_power <= '0;
      walk_index <= '0;
      source_offset <= '0;
      build_read_valid <= 1'b0;
      build_read_source <= 1'b0;
      build_read_one <= 1'b0;
      build_read_index <= '0;
    end else begin
      if (job_valid && job_ready) begin
        job_q <= job;
        building <= !job.load;
        loading <= job.load;
        walk_active <= !job.load;
        walk_branch <= '0;
        walk_power <= '0;
        walk_index <= '0;
        source_offset <= '0;
      end

      if (walk_active) begin
        if (walk_take) begin
          walk_index <= walk_index + T_W'(1);
        end
        if (walk_power == DR_ORDER_W'(MAX_POWER - 1)) begin
          walk_power <= '0;
          walk_branch <= walk_branch + DR_BRANCH_W'(1);
          source_offset <= source_offset + source_order;
        end else begin
          walk_power <= walk_power + DR_ORDER_W'(1);
        end
        if (walk_end) begin
          walk_active <= 1'b0;
        end
      end

      build_read_valid <= walk_take;
      build_read_source <= walk_from_source;
      build_read_one <= (job_q.mode == DR_LOOP_BUILD_IDENTITY) && (walk_branch == '0)
          && (walk_power == '0);
      build_read_index <= walk_index[DR_COEFF_W-1:0];

      if (build_end) begin
        building <= 1'b0;
      end
      if (loading && job_done) begin
        loading <= 1'b0;
      end
    end
  end

  // Horner sequencer
  logic [GROUP_W-1:0] lane_last;
  assign lane_last = GROUP_W'(GROUP - 1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      horner_state <= H_IDLE;
      horner_branch <= '0;
      horner_offset <= '0;
      horner_step <= '0;
      horner_group <= '0;
      horner_lane <= '0;
      horner_coeff <= '0;
      credits <= CREDIT_W'(FIFO_DEPTH);
    end else begin
      if (fifo_pop) begin
        credits <= credits + CREDIT_W'(1);
      end
      unique case (horner_state)
        H_IDLE: begin
          if (job_valid && job_ready && job.load) begin
            horner_state  <= H_BRANCH;
            horner_branch <= '0;
            horner_offset <= '0;
          end
        end
        H_BRANCH: begin
          horner_step  <= '0;
          horner_group <= '0;
          horner_lane  <= '0;
          if (horner_enabled) begin
            horner_state <= H_FETCH;
          end else if (branch_last) begin
            horner_state <= H_DRAIN;
          end else begin
            horner_branch <= horner_branch + DR_BRANCH_W'(1);
          end
        end
        H_FETCH: begin
          horner_state <= H_LATCH;
        end
        H_LATCH: begin
          horner_coeff <= fetch_zero ? '0 : ram_rd_data;
          if (!step_last || credits >= CREDIT_W'(GROUP)) begin
            horner_state <= H_ISSUE;
            if (step_last) begin
              credits <= credits - CREDIT_W'(GROUP) + CREDIT_W'(fifo_pop);
            end
          end
        end
        H_ISSUE: begin
          horner_lane <= horner_lane + GROUP_W'(1);
          if (horner_lane == lane_last) begin
            horner_state <= H_FETCH;
            if (!step_last) begin
              horner_step <= horner_step + DR_ORDER_W'(1);
            end else begin
              horner_step  <= '0;
              horner_group <= horner_group + GROUPS_W'(1);
              if (horner_group == GROUPS_W'(GROUPS - 1)) begin
                horner_offset <= horner_offset + horner_order;
                if (branch_last) begin
                  horner_state <= H_DRAIN;
                end else begin
                  horner_branch <= horner_branch + DR_BRANCH_W'(1);
                  horner_state  <= H_BRANCH;
                end
              end
            end
          end
        end
        H_DRAIN: begin
          if (job_done) begin
            horner_state <= H_IDLE;
          end
        end
        default: horner_state <= H_IDLE;
      endcase
    end
  end

  // Horner lanes hold the partial sums of the sixteen bins in flight
  dr_cfloat_t lane_sum[GROUP];

  always_ff @(posedge clk) begin
    if (result_valid && !result_tag.scalar && !result_tag.build && !result_tag.last) begin
      lane_sum[result_tag.lane] <= result;
    end
  end

  // MAC inputs, registered from build, Horner and scalar requests
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mac_valid <= 1'b0;
    end else begin
      mac_valid <= build_read_valid || (horner_state == H_ISSUE) || scalar_valid;
    end
  end

  always_ff @(posedge clk) begin
    mac_tag <= '0;
    if (build_read_valid) begin
      mac_a <= '0;
      mac_a.re <= (job_q.mode == DR_LOOP_BUILD_UPDATE) ? job_q.step : '0;
      mac_b <= (job_q.mode == DR_LOOP_BUILD_UPDATE) ? dc_rd_data : '0;
      mac_c <= '0;
      if (build_read_source) begin
        mac_c <= ram_rd_data;
      end else if (build_read_one) begin
        mac_c.re <= FLOAT_ONE;
      end
      mac_tag.build <= 1'b1;
      mac_tag.index <= build_read_index;
    end else if (horner_state == H_ISSUE) begin
      mac_a <= (horner_step == '0) ? '0 : lane_sum[horner_lane];
      mac_b <= '0;
      mac_b.re <= bin_centre({horner_group, horner_lane});
      mac_c <= horner_coeff;
      mac_tag.last <= step_last;
      mac_tag.lane <= horner_lane;
      mac_tag.branch <= horner_branch;
      mac_tag.bin <= {horner_group, horner_lane};
    end else begin
      mac_a <= scalar_a;
      mac_b <= scalar_b;
      mac_c <= scalar_c;
      mac_tag.scalar <= 1'b1;
    end
  end

  /* verilator lint_off PINCONNECTEMPTY */
  dr_fp_cmac #(
      .tag_t(tag_t)
  ) u_mac (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (mac_valid),
      .a        (mac_a),
      .b        (mac_b),
      .c        (mac_c),
      .conj_a   (1'b0),
      .conj_b   (1'b0),
      .negate   (1'b0),
      .in_tag   (mac_tag),
      .out_valid(result_valid),
      .result   (result),
      .overflow (),
      .out_tag  (result_tag)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inflight <= '0;
    end else begin
      inflight <= inflight + INFLIGHT_W'(mac_valid) - INFLIGHT_W'(result_valid);
    end
  end

  assign scalar_done   = result_valid && result_tag.scalar;
  assign scalar_result = result;

  // LUT codes and actuator requests
  logic lut_valid;
  logic horner_drained;

  assign lut_valid = result_valid && !result_tag.scalar && !result_tag.build && result_tag.last;
  assign horner_drained = (horner_state == H_DRAIN) && (inflight == '0) && !mac_valid;

  dr_loop_writer #(
      .CFG      (CFG),
      .dpd_req_t(dpd_req_t),
      .dpd_rsp_t(dpd_rsp_t),
      .DEPTH    (FIFO_DEPTH)
  ) u_writer (
      .clk           (clk),
      .rst_n         (rst_n),
      .start         (job_valid && job_ready),
      .start_load    (job.load),
      .start_path    (job.path),
      .path          (job_q.path),
      .structure     (job_q.basis.structure),
      .loading       (loading),
      .build_end     (build_end),
      .horner_drained(horner_drained),
      .lut_valid     (lut_valid),
      .lut_value     (result),
      .lut_branch    (result_tag.branch),
      .lut_bin       (result_tag.bin),
      .entry_pop     (fifo_pop),
      .job_done      (job_done),
      .job_done_path (job_done_path),
      .job_refused   (job_refused),
      .job_bank      (job_bank),
      .dpd_status    (dpd_status),
      .dpd_req_valid (dpd_req_valid),
      .dpd_req_ready (dpd_req_ready),
      .dpd_req       (dpd_req),
      .dpd_rsp_valid (dpd_rsp_valid),
      .dpd_rsp       (dpd_rsp),
      .dpd_lock      (dpd_lock)
  );

`ifndef SYNTHESIS
  a_scalar_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      scalar_valid |-> job_ready && !build_read_valid && horner_state != H_ISSUE);

  a_write_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      coeff_write |-> !(result_valid && result_tag.build));

  a_inflight_bound :
  assert property (@(posedge clk) disable iff (!rst_n) inflight <= INFLIGHT_W'(20));
`endif

endmodule
