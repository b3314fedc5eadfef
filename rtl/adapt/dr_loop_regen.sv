// Coefficient store and LUT regeneration for dr_loop.
// A build job walks a basis branch by branch and power by power and writes a
// new set (c + mu * dc, a copy, a remap or the identity) into one slot of the
// coefficient RAM. A load job evaluates every enabled branch of a slot at the
// 128 bin centres by Horner's rule, sixteen bins interleaved through one float
// MAC, and writes the LUTs, the structure and an immediate commit to the idle
// bank of the path, one actuator request at a time.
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

  typedef struct packed {
    logic [DR_BRANCH_W-1:0] branch;
    logic [DR_BIN_W-1:0]    bin;
    dr_iq_t                 value;
  } entry_t;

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
  logic [T_W-1:0] horner_order;
  logic [DR_ORDER_W-1:0] horner_step;
  logic [GROUPS_W-1:0] horner_group;
  logic [GROUP_W-1:0] horner_lane;
  logic [T_W-1:0] fetch_index;
  logic fetch_zero;
  logic step_last;
  dr_cfloat_t horner_coeff;
  logic [CREDIT_W-1:0] credits;
  logic fifo_pop;

  assign horner_order = job_q.basis.structure.enable[horner_branch] ?
      T_W'(job_q.basis.order[horner_branch]) : '0;
  assign branch_last = (horner_branch == DR_BRANCH_W'(CFG.branches - 1));
  assign fetch_index = horner_offset + horner_order - T_W'(1) - T_W'(horner_step);
  assign step_last = (T_W'(horner_step) == horner_order - T_W'(1));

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

  assign fetch_zero = (fetch_index >= T_W'(CFG.coeffs));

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

      if (building && !walk_active && !build_read_valid && !mac_valid && inflight == '0) begin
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
          if (horner_order != '0) begin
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
      convert_valid <= result_valid && !result_tag.scalar && !result_tag.build && result_tag.last;
      entry_valid   <= convert_valid;
    end
  end

  always_ff @(posedge clk) begin
    convert_re <= code_shift(result.re);
    convert_im <= code_shift(result.im);
    convert_branch <= result_tag.branch;
    convert_bin <= result_tag.bin;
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
      .DEPTH(FIFO_DEPTH)
  ) u_entry_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (entry_valid),
      .in_ready (fifo_in_ready),
      .in_data  (entry),
      .out_valid(fifo_valid),
      .out_ready(fifo_pop),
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
  assign idle_bank = !dpd_status[job_q.path].active_bank;
  assign bank_busy = |dpd_status[job_q.path].bank_pending;
  assign job_bank = bank;

  assign horner_empty = (horner_state == H_DRAIN) && (inflight == '0) && !mac_valid
      && !convert_valid && !entry_valid && !fifo_valid;
  assign fifo_pop = fifo_valid && (writer_state == W_IDLE);

  always_comb begin
    path_onehot = '0;
    path_onehot[job_q.path] = 1'b1;
  end

  assign dpd_req_valid    = request_valid ? path_onehot : '0;
  assign request_ready    = |(dpd_req_ready & path_onehot);
  assign response_valid   = |(dpd_rsp_valid & path_onehot);
  assign response_refused = dpd_rsp[job_q.path].refused;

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
      if (job_valid && job_ready) begin
        aborted <= 1'b0;
        bank_known <= 1'b0;
        if (job.load) begin
          dpd_lock[job.path] <= 1'b1;
        end
      end
      if (building && !walk_active && !build_read_valid && !mac_valid && inflight == '0) begin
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
                dpd_req.structure <= job_q.basis.structure;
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
      dpd_req.bank != dpd_status[job_q.path].active_bank);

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

  a_scalar_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      scalar_valid |-> job_ready && !build_read_valid && horner_state != H_ISSUE);

  a_write_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      coeff_write |-> !(result_valid && result_tag.build));

  a_lock_covers_request :
  assert property (@(posedge clk) disable iff (!rst_n)
      |dpd_req_valid |-> |(dpd_lock & dpd_req_valid));

  a_inflight_bound :
  assert property (@(posedge clk) disable iff (!rst_n) inflight <= INFLIGHT_W'(20));
`endif

endmodule
