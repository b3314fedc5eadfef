// Adaptation engine registers and the capture-buffer window. One request is
// taken at a time and decoded as it is accepted. A plain register answers two
// cycles after the handshake, while coefficient and reference-gain writes wait
// for dr_loop to take their command and buffer reads wait for dr_cap's answer.
module dr_adapt_regs
  import dr_pkg::*;
#(
    parameter dr_cfg_t CFG = DR_CFG_DEFAULT,
    parameter type reg_req_t = dr_reg_req_t,
    parameter type reg_rsp_t = dr_reg_rsp_t
) (
    input logic clk,
    input logic rst_n,

    // Forwarded accesses from dr_regs
    input  logic     reg_req_valid,
    output logic     reg_req_ready,
    input  reg_req_t reg_req,
    output logic     reg_rsp_valid,
    output reg_rsp_t reg_rsp,

    // Loop settings, commands and status
    output dr_adapt_cfg_t    cfg,
    output logic             cmd_valid,
    input  logic             cmd_ready,
    output dr_loop_cmd_t     cmd,
    input  dr_adapt_status_t status,

    // Software read port of dr_cap
    output logic                   buf_valid,
    input  logic                   buf_ready,
    output logic [DR_CAP_ADDR_W:0] buf_addr,
    input  logic                   buf_rsp_valid,
    input  logic [           31:0] buf_rsp_data
);

  localparam int unsigned PATH_COUNTERS = 4;
  localparam int unsigned COUNT_ITER = 0;
  localparam int unsigned COUNT_DIVERGE = 1;
  localparam int unsigned COUNT_CAP_REJECT = 2;
  localparam int unsigned COUNT_SOLVE_FAIL = 3;
  localparam logic [5:0] ENGINE_PAGE = 6'h09;
  localparam logic [11:0] PATH_FIRST = 12'h100;
  localparam logic [11:0] PATH_LAST = 12'h2FF;

  typedef enum logic [5:0] {
    ENG_NONE,
    ENG_CTRL,
    ENG_STATUS,
    ENG_STEP,
    ENG_RHO,
    ENG_FLOOR,
    ENG_CAP_LENGTH,
    ENG_CAP_TRIGGER,
    ENG_CAP_LOOP_DELAY,
    ENG_CAP_POWER_FLOOR,
    ENG_CAP_RETRIES,
    ENG_SWITCH_SETTLE,
    ENG_NMSE_MARGIN,
    ENG_NMSE_CEILING,
    ENG_NMSE_TARGET,
    ENG_CONVERGE_COUNT,
    ENG_TRACK_INTERVAL,
    ENG_SOLVE_CYCLES,
    ENG_ITER_CYCLES,
    ENG_LAST_REJECT,
    ENG_CNT_EVENT,
    ENG_BRANCH,
    ENG_SAMPLE_DELAY,
    ENG_BIN_DELAY,
    ENG_ORDER,
    ENG_PATH_NMSE,
    ENG_PATH_REF_GAIN,
    ENG_PATH_STATUS,
    ENG_CNT_PATH,
    ENG_COEFF_ADDR,
    ENG_COEFF_RE,
    ENG_COEFF_IM,
    ENG_COEFF_LOAD,
    ENG_BUFFER
  } eng_reg_e;

  typedef struct packed {
    eng_reg_e             id;
    logic [DR_PATH_W-1:0] path;
    logic [2:0]           index;
  } eng_sel_t;

  typedef enum logic [1:0] {
    ST_IDLE,
    ST_ACCESS,
    ST_COMMAND,
    ST_BUFFER
  } state_e;

  function automatic eng_sel_t decode(input logic [17:0] addr);
    eng_sel_t sel;
    logic [11:0] offset;
    logic [8:0] path_offset;
    sel = '0;
    sel.id = ENG_NONE;
    offset = addr[11:0];
    path_offset = 9'(offset - PATH_FIRST);
    if (addr[1:0] != 2'b00) begin
      sel.id = ENG_NONE;
    end else if (addr[17:16] == 2'b01) begin
      if (32'(addr[14:2]) < CFG.capture_depth) begin
        sel.id = ENG_BUFFER;
      end
    end else if (addr[17:12] == ENGINE_PAGE) begin
      unique case (offset)
        12'h000: sel.id = ENG_CTRL;
        12'h004: sel.id = ENG_STATUS;
        12'h008: sel.id = ENG_STEP;
        12'h00C: sel.id = ENG_RHO;
        12'h010: sel.id = ENG_FLOOR;
        12'h014: sel.id = ENG_CAP_LENGTH;
        12'h018: sel.id = ENG_CAP_TRIGGER;
        12'h01C: sel.id = ENG_CAP_LOOP_DELAY;
        12'h020: sel.id = ENG_CAP_POWER_FLOOR;
        12'h024: sel.id = ENG_CAP_RETRIES;
        12'h028: sel.id = ENG_SWITCH_SETTLE;
        12'h02C: sel.id = ENG_NMSE_MARGIN;
        12'h030: sel.id = ENG_NMSE_CEILING;
        12'h034: sel.id = ENG_NMSE_TARGET;
        12'h038: sel.id = ENG_CONVERGE_COUNT;
        12'h03C: sel.id = ENG_TRACK_INTERVAL;
        12'h040: sel.id = ENG_SOLVE_CYCLES;
        12'h044: sel.id = ENG_ITER_CYCLES;
        12'h048: sel.id = ENG_LAST_REJECT;
        12'h400: sel.id = ENG_COEFF_ADDR;
        12'h404: sel.id = ENG_COEFF_RE;
        12'h408: sel.id = ENG_COEFF_IM;
        12'h40C: sel.id = ENG_COEFF_LOAD;
        default: begin
          if (offset >= 12'h080 && offset <= 12'h09C) begin
            sel.id = ENG_CNT_EVENT;
            sel.index = offset[4:2];
          end else if (offset >= PATH_FIRST && offset <= PATH_LAST &&
                       32'(path_offset[8:6]) < CFG.paths) begin
            sel.path = path_offset[8:6];
            unique case (path_offset[5:0])
              6'h00:   sel.id = ENG_BRANCH;
              6'h04:   sel.id = ENG_SAMPLE_DELAY;
              6'h08:   sel.id = ENG_BIN_DELAY;
              6'h0C:   sel.id = ENG_ORDER;
              6'h10:   sel.id = ENG_PATH_NMSE;
              6'h14:   sel.id = ENG_PATH_REF_GAIN;
              6'h18:   sel.id = ENG_PATH_STATUS;
              6'h1C, 6'h20, 6'h24, 6'h28: begin
                sel.id = ENG_CNT_PATH;
                sel.index = 3'(path_offset[5:2] - 4'd7);
              end
              default: sel.id = ENG_NONE;
            endcase
          end
        end
      endcase
    end
    return sel;
  endfunction

  // Port enable after reset
  logic port_live;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_live <= 1'b0;
    end else begin
      port_live <= 1'b1;
    end
  end

  // Request stage
  state_e state;
  eng_sel_t sel_q;
  logic write_q;
  logic [31:0] wdata_q;
  logic [DR_CAP_ADDR_W:0] buf_addr_q;
  logic accept;
  eng_sel_t sel_in;
  logic load_coeff;
  logic load_apply;

  assign reg_req_ready = port_live && state == ST_IDLE;
  assign accept = reg_req_valid && reg_req_ready;
  assign sel_in = decode(reg_req.addr);
  assign load_coeff = sel_in.id == ENG_COEFF_LOAD && reg_req.wdata[0];
  assign load_apply = sel_in.id == ENG_COEFF_LOAD && reg_req.wdata[1];

  // Commands
  logic command_apply;
  logic command_more;
  logic command_done;
  logic buf_sent;
  logic buffer_done;

  assign command_done = cmd_valid && cmd_ready && !command_more;
  assign buffer_done = state == ST_BUFFER && buf_rsp_valid && (buf_sent || (buf_valid && buf_ready));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= ST_IDLE;
      sel_q <= '0;
      write_q <= 1'b0;
      wdata_q <= '0;
      buf_addr_q <= '0;
      command_apply <= 1'b0;
      command_more <= 1'b0;
      buf_sent <= 1'b0;
    end else begin
      unique case (state)
        ST_IDLE: begin
          if (accept) begin
            sel_q <= sel_in;
            write_q <= reg_req.write;
            wdata_q <= reg_req.wdata;
            buf_addr_q <= {reg_req.addr[15], reg_req.addr[DR_CAP_ADDR_W+1:2]};
            buf_sent <= 1'b0;
            command_apply <= load_apply && !load_coeff;
            command_more <= load_apply && load_coeff;
            state <= ST_ACCESS;
            if (reg_req.write && sel_in.id == ENG_PATH_REF_GAIN) begin
              state <= ST_COMMAND;
            end else if (reg_req.write && (load_coeff || load_apply)) begin
              state <= ST_COMMAND;
            end else if (!reg_req.write && sel_in.id == ENG_BUFFER) begin
              state <= ST_BUFFER;
            end
          end
        end
        ST_ACCESS: state <= ST_IDLE;
        ST_COMMAND: begin
          if (cmd_valid && cmd_ready) begin
            if (command_more) begin
              command_more  <= 1'b0;
              command_apply <= 1'b1;
            end else begin
              state <= ST_IDLE;
            end
          end
        end
        ST_BUFFER: begin
          if (buf_valid && buf_ready) begin
            buf_sent <= 1'b1;
          end
          if (buffer_done) begin
            state <= ST_IDLE;
          end
        end
        default:   state <= ST_IDLE;
      endcase
    end
  end

  // Settings
  dr_adapt_cfg_t cfg_q;
  logic [DR_COEFF_W-1:0] coeff_index_q;
  logic [DR_PATH_W-1:0] coeff_path_q;
  dr_float_t coeff_re_q;
  dr_float_t coeff_im_q;
  logic write_now;

  assign write_now = state == ST_ACCESS && write_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_q <= '0;
      coeff_index_q <= '0;
      coeff_path_q <= '0;
      coeff_re_q <= '0;
      coeff_im_q <= '0;
    end else begin
      if (write_now) begin
        unique case (sel_q.id)
          ENG_CTRL: begin
            cfg_q.loop_enable <= wdata_q[0];
            cfg_q.path_enable[CFG.paths-1:0] <= wdata_q[8+:CFG.paths];
          end
          ENG_STEP: cfg_q.step <= wdata_q;
          ENG_RHO: cfg_q.rho <= wdata_q;
          ENG_FLOOR: cfg_q.pivot_floor <= wdata_q;
          ENG_CAP_LENGTH: cfg_q.cap_length_log2 <= wdata_q[DR_CAP_LEN_W-1:0];
          ENG_CAP_TRIGGER: cfg_q.cap_trigger <= wdata_q[DR_TIME_W-1:0];
          ENG_CAP_LOOP_DELAY: cfg_q.cap_loop_delay <= wdata_q[DR_LOOP_DELAY_W-1:0];
          ENG_CAP_POWER_FLOOR: cfg_q.cap_power_floor <= wdata_q;
          ENG_CAP_RETRIES: cfg_q.cap_retries <= wdata_q[3:0];
          ENG_SWITCH_SETTLE: cfg_q.switch_settle <= wdata_q[15:0];
          ENG_NMSE_MARGIN: cfg_q.nmse_margin <= wdata_q;
          ENG_NMSE_CEILING: cfg_q.nmse_ceiling <= wdata_q;
          ENG_NMSE_TARGET: cfg_q.nmse_target <= wdata_q;
          ENG_CONVERGE_COUNT: cfg_q.converge_count <= wdata_q[7:0];
          ENG_TRACK_INTERVAL: cfg_q.track_interval <= wdata_q;
          ENG_BRANCH: cfg_q.basis[sel_q.path].structure.enable <= wdata_q[DR_MAX_BRANCHES-1:0];
          ENG_SAMPLE_DELAY: cfg_q.basis[sel_q.path].structure.sample_delay <= wdata_q;
          ENG_BIN_DELAY: cfg_q.basis[sel_q.path].structure.bin_delay <= wdata_q;
          ENG_ORDER: cfg_q.basis[sel_q.path].order <= wdata_q;
          ENG_COEFF_ADDR: begin
            coeff_index_q <= wdata_q[DR_COEFF_W-1:0];
            coeff_path_q  <= wdata_q[8+:DR_PATH_W];
          end
          ENG_COEFF_RE: coeff_re_q <= wdata_q;
          ENG_COEFF_IM: coeff_im_q <= wdata_q;
          default: ;
        endcase
      end

      // The index moves on once dr_loop has taken the coefficient
      if (cmd_valid && cmd_ready && cmd.op == DR_LOOP_CMD_COEFF) begin
        coeff_index_q <= coeff_index_q + 1'b1;
      end
    end
  end

  assign cfg = cfg_q;

  // Command to dr_loop
  assign cmd_valid = state == ST_COMMAND;

  always_comb begin
    cmd = '0;
    if (sel_q.id == ENG_PATH_REF_GAIN) begin
      cmd.op = DR_LOOP_CMD_REF_GAIN;
      cmd.path = sel_q.path;
      cmd.value.re = wdata_q;
    end else begin
      cmd.op = command_apply ? DR_LOOP_CMD_APPLY : DR_LOOP_CMD_COEFF;
      cmd.path = coeff_path_q;
      cmd.index = coeff_index_q;
      cmd.value.re = coeff_re_q;
      cmd.value.im = coeff_im_q;
    end
  end

  // Capture-buffer read
  assign buf_valid = state == ST_BUFFER && !buf_sent;
  assign buf_addr  = buf_addr_q;

  // Counters
  logic [DR_ADAPT_EVENTS-1:0][31:0] event_counts;
  logic [CFG.paths-1:0][PATH_COUNTERS-1:0][31:0] path_counts;
  logic read_now;
  logic [DR_ADAPT_EVENTS-1:0] event_clear;
  logic [CFG.paths-1:0][PATH_COUNTERS-1:0] path_clear;

  assign read_now = state == ST_ACCESS && !write_q;

  // Each counter gets its own clear flop, set at the accept of a read and
  // high in exactly the access cycle, so no decode net reaches all 40
  // counters.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_clear <= '0;
      path_clear  <= '0;
    end else begin
      event_clear <= '0;
      path_clear  <= '0;
      if (state == ST_IDLE && accept && !reg_req.write) begin
        for (int e = 0; e < DR_ADAPT_EVENTS; e++) begin
          event_clear[e] <= sel_in.id == ENG_CNT_EVENT && sel_in.index == 3'(e);
        end
        for (int p = 0; p < CFG.paths; p++) begin
          for (int k = 0; k < PATH_COUNTERS; k++) begin
            path_clear[p][k] <= sel_in.id == ENG_CNT_PATH && sel_in.path == DR_PATH_W'(p)
                && sel_in.index == 3'(k);
          end
        end
      end
    end
  end

  for (genvar e = 0; e < DR_ADAPT_EVENTS; e++) begin : g_event_counter
    dr_regs_counter #(
        .WIDTH(32)
    ) u_counter (
        .clk      (clk),
        .rst_n    (rst_n),
        .increment(status.event_pulse[e]),
        .clear    (event_clear[e]),
        .count    (event_counts[e])
    );
  end

  for (genvar p = 0; p < CFG.paths; p++) begin : g_path_counters
    logic [PATH_COUNTERS-1:0] events;
    logic selected;

    assign selected = status.event_path == DR_PATH_W'(p);
    assign events[COUNT_ITER] = selected && status.event_pulse.iter_done;
    assign events[COUNT_DIVERGE] = selected && status.event_pulse.diverged;
    assign events[COUNT_CAP_REJECT] = selected && status.event_pulse.cap_rejected;
    assign events[COUNT_SOLVE_FAIL] = selected && status.event_pulse.solve_failed;

    for (genvar k = 0; k < PATH_COUNTERS; k++) begin : g_counter
      dr_regs_counter #(
          .WIDTH(32)
      ) u_counter (
          .clk(clk),
          .rst_n(rst_n),
          .increment(events[k]),
          .clear(path_clear[p][k]),
          .count(path_counts[p][k])
      );
    end
  end

  // Read data
  logic [31:0] read_data;
  logic [DR_PATH_W-1:0] rp;

  assign rp = sel_q.path;

  always_comb begin
    read_data = '0;
    unique case (sel_q.id)
      ENG_CTRL: begin
        read_data[0] = cfg_q.loop_enable;
        read_data[8+:DR_MAX_PATHS] = cfg_q.path_enable;
      end
      ENG_STATUS: begin
        read_data[0] = status.busy;
        read_data[3:1] = status.path;
        read_data[6:4] = status.phase;
        read_data[8+:DR_MAX_PATHS] = status.converged;
      end
      ENG_STEP: read_data = cfg_q.step;
      ENG_RHO: read_data = cfg_q.rho;
      ENG_FLOOR: read_data = cfg_q.pivot_floor;
      ENG_CAP_LENGTH: read_data[DR_CAP_LEN_W-1:0] = cfg_q.cap_length_log2;
      ENG_CAP_TRIGGER: read_data[DR_TIME_W-1:0] = cfg_q.cap_trigger;
      ENG_CAP_LOOP_DELAY: read_data[DR_LOOP_DELAY_W-1:0] = cfg_q.cap_loop_delay;
      ENG_CAP_POWER_FLOOR: read_data = cfg_q.cap_power_floor;
      ENG_CAP_RETRIES: read_data[3:0] = cfg_q.cap_retries;
      ENG_SWITCH_SETTLE: read_data[15:0] = cfg_q.switch_settle;
      ENG_NMSE_MARGIN: read_data = cfg_q.nmse_margin;
      ENG_NMSE_CEILING: read_data = cfg_q.nmse_ceiling;
      ENG_NMSE_TARGET: read_data = cfg_q.nmse_target;
      ENG_CONVERGE_COUNT: read_data[7:0] = cfg_q.converge_count;
      ENG_TRACK_INTERVAL: read_data = cfg_q.track_interval;
      ENG_SOLVE_CYCLES: read_data = status.solve_cycles;
      ENG_ITER_CYCLES: read_data = status.iter_cycles;
      ENG_LAST_REJECT: begin
        read_data[2:0] = status.last_reject;
        read_data[6:4] = status.last_reject_path;
      end
      ENG_CNT_EVENT: read_data = event_counts[sel_q.index];
      ENG_BRANCH: read_data[DR_MAX_BRANCHES-1:0] = cfg_q.basis[rp].structure.enable;
      ENG_SAMPLE_DELAY: read_data = cfg_q.basis[rp].structure.sample_delay;
      ENG_BIN_DELAY: read_data = cfg_q.basis[rp].structure.bin_delay;
      ENG_ORDER: read_data = cfg_q.basis[rp].order;
      ENG_PATH_NMSE: read_data = status.nmse[rp];
      ENG_PATH_REF_GAIN: read_data = status.ref_gain[rp];
      ENG_PATH_STATUS: begin
        read_data[0] = status.converged[rp];
        read_data[1] = status.good_valid[rp];
        read_data[2] = status.newer[rp];
      end
      ENG_CNT_PATH: read_data = path_counts[rp][sel_q.index[1:0]];
      ENG_COEFF_ADDR: begin
        read_data[DR_COEFF_W-1:0] = coeff_index_q;
        read_data[8+:DR_PATH_W]   = coeff_path_q;
      end
      ENG_COEFF_RE: read_data = coeff_re_q;
      ENG_COEFF_IM: read_data = coeff_im_q;
      default: read_data = '0;
    endcase
  end

  // Response
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_rsp_valid <= 1'b0;
      reg_rsp <= '0;
    end else begin
      reg_rsp_valid <= 1'b0;
      if (state == ST_ACCESS) begin
        reg_rsp_valid <= 1'b1;
        reg_rsp.error <= sel_q.id == ENG_NONE || sel_q.id == ENG_BUFFER;
        reg_rsp.rdata <= (write_q || sel_q.id == ENG_NONE) ? '0 : read_data;
      end else if (command_done) begin
        reg_rsp_valid <= 1'b1;
        reg_rsp.error <= 1'b0;
        reg_rsp.rdata <= '0;
      end else if (buffer_done) begin
        reg_rsp_valid <= 1'b1;
        reg_rsp.error <= 1'b0;
        reg_rsp.rdata <= buf_rsp_data;
      end
    end
  end

`ifndef SYNTHESIS
  a_one_response :
  assert property (@(posedge clk) disable iff (!rst_n) reg_rsp_valid |-> state == ST_IDLE);

  a_command_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_valid && !cmd_ready |=> cmd_valid && $stable(
      cmd
  ));

  a_buffer_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      buf_valid && !buf_ready |=> buf_valid && $stable(
      buf_addr
  ));

  a_buffer_answer_expected :
  assert property (@(posedge clk) disable iff (!rst_n) buf_rsp_valid |-> state == ST_BUFFER);

  a_no_accept_while_busy :
  assert property (@(posedge clk) disable iff (!rst_n) accept |-> state == ST_IDLE);

  a_clear_in_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      (|event_clear || |path_clear) |-> read_now && (sel_q.id inside {ENG_CNT_EVENT, ENG_CNT_PATH}));
`endif

endmodule
