// Adaptation engine registers and the capture-buffer window. One request is
// taken at a time and decoded as it is accepted into one select flop per
// register, so no decode net reaches more than one register. A plain register
// answers two cycles after the handshake, coefficient and reference-gain
// writes wait for dr_loop to take their command, and buffer reads answer in
// dr_cap's fixed latency.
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
    input  logic                   buf_rsp_error,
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

  // One-hot selects, grouped as the registers are
  typedef struct packed {
    logic ctrl;
    logic step;
    logic rho;
    logic pivot_floor;
    logic cap_length;
    logic cap_trigger;
    logic cap_loop_delay;
    logic cap_power_floor;
    logic cap_retries;
    logic switch_settle;
    logic nmse_margin;
    logic nmse_ceiling;
    logic nmse_target;
    logic converge_count;
    logic track_interval;
    logic coeff_addr;
    logic coeff_re;
    logic coeff_im;
  } setting_sel_t;

  typedef struct packed {
    setting_sel_t setting;
    logic         status;
    logic         solve_cycles;
    logic         iter_cycles;
    logic         last_reject;
  } global_sel_t;

  typedef struct packed {
    logic branch;
    logic sample_delay;
    logic bin_delay;
    logic order;
  } basis_sel_t;

  typedef struct packed {
    basis_sel_t basis;
    logic       nmse;
    logic       ref_gain;
    logic       status;
  } path_sel_t;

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

  function automatic global_sel_t global_onehot(input eng_reg_e id);
    global_sel_t sel;
    sel.setting.ctrl = id == ENG_CTRL;
    sel.setting.step = id == ENG_STEP;
    sel.setting.rho = id == ENG_RHO;
    sel.setting.pivot_floor = id == ENG_FLOOR;
    sel.setting.cap_length = id == ENG_CAP_LENGTH;
    sel.setting.cap_trigger = id == ENG_CAP_TRIGGER;
    sel.setting.cap_loop_delay = id == ENG_CAP_LOOP_DELAY;
    sel.setting.cap_power_floor = id == ENG_CAP_POWER_FLOOR;
    sel.setting.cap_retries = id == ENG_CAP_RETRIES;
    sel.setting.switch_settle = id == ENG_SWITCH_SETTLE;
    sel.setting.nmse_margin = id == ENG_NMSE_MARGIN;
    sel.setting.nmse_ceiling = id == ENG_NMSE_CEILING;
    sel.setting.nmse_target = id == ENG_NMSE_TARGET;
    sel.setting.converge_count = id == ENG_CONVERGE_COUNT;
    sel.setting.track_interval = id == ENG_TRACK_INTERVAL;
    sel.setting.coeff_addr = id == ENG_COEFF_ADDR;
    sel.setting.coeff_re = id == ENG_COEFF_RE;
    sel.setting.coeff_im = id == ENG_COEFF_IM;
    sel.status = id == ENG_STATUS;
    sel.solve_cycles = id == ENG_SOLVE_CYCLES;
    sel.iter_cycles = id == ENG_ITER_CYCLES;
    sel.last_reject = id == ENG_LAST_REJECT;
    return sel;
  endfunction

  function automatic path_sel_t path_onehot(input eng_reg_e id);
    path_sel_t sel;
    sel.basis.branch = id == ENG_BRANCH;
    sel.basis.sample_delay = id == ENG_SAMPLE_DELAY;
    sel.basis.bin_delay = id == ENG_BIN_DELAY;
    sel.basis.order = id == ENG_ORDER;
    sel.nmse = id == ENG_PATH_NMSE;
    sel.ref_gain = id == ENG_PATH_REF_GAIN;
    sel.status = id == ENG_PATH_STATUS;
    return sel;
  endfunction

  function automatic logic [31:0] pick(input logic select, input logic [31:0] word);
    return word & {32{select}};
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
  eng_reg_e access_id;
  logic [DR_PATH_W-1:0] access_path;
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
      access_id <= ENG_NONE;
      access_path <= '0;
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
            access_id <= sel_in.id;
            access_path <= sel_in.path;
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

  // One-hot selects, set at the accept and high exactly in the access cycle.
  // Counter reads use the clear flops of their counter as read select.
  global_sel_t global_in;
  path_sel_t path_in;
  global_sel_t global_read;
  setting_sel_t setting_write;
  path_sel_t [CFG.paths-1:0] path_read;
  basis_sel_t [CFG.paths-1:0] basis_write;
  logic [DR_ADAPT_EVENTS-1:0] event_clear;
  logic [CFG.paths-1:0][PATH_COUNTERS-1:0] path_clear;

  assign global_in = global_onehot(sel_in.id);
  assign path_in   = path_onehot(sel_in.id);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      global_read <= '0;
      setting_write <= '0;
      path_read <= '0;
      basis_write <= '0;
      event_clear <= '0;
      path_clear <= '0;
    end else begin
      global_read <= '0;
      setting_write <= '0;
      path_read <= '0;
      basis_write <= '0;
      event_clear <= '0;
      path_clear <= '0;
      if (accept && reg_req.write) begin
        setting_write <= global_in.setting;
        for (int p = 0; p < CFG.paths; p++) begin
          if (sel_in.path == DR_PATH_W'(p)) basis_write[p] <= path_in.basis;
        end
      end
      if (accept && !reg_req.write) begin
        global_read <= global_in;
        for (int p = 0; p < CFG.paths; p++) begin
          if (sel_in.path == DR_PATH_W'(p)) path_read[p] <= path_in;
        end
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

  // Settings
  dr_adapt_cfg_t cfg_q;
  logic [DR_COEFF_W-1:0] coeff_index_q;
  logic [DR_PATH_W-1:0] coeff_path_q;
  dr_float_t coeff_re_q;
  dr_float_t coeff_im_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_q <= '0;
      coeff_index_q <= '0;
      coeff_path_q <= '0;
      coeff_re_q <= '0;
      coeff_im_q <= '0;
    end else begin
      if (setting_write.ctrl) begin
        cfg_q.loop_enable <= wdata_q[0];
        cfg_q.path_enable[CFG.paths-1:0] <= wdata_q[8+:CFG.paths];
      end
      if (setting_write.step) cfg_q.step <= wdata_q;
      if (setting_write.rho) cfg_q.rho <= wdata_q;
      if (setting_write.pivot_floor) cfg_q.pivot_floor <= wdata_q;
      if (setting_write.cap_length) cfg_q.cap_length_log2 <= wdata_q[DR_CAP_LEN_W-1:0];
      if (setting_write.cap_trigger) cfg_q.cap_trigger <= wdata_q[DR_TIME_W-1:0];
      if (setting_write.cap_loop_delay) cfg_q.cap_loop_delay <= wdata_q[DR_LOOP_DELAY_W-1:0];
      if (setting_write.cap_power_floor) cfg_q.cap_power_floor <= wdata_q;
      if (setting_write.cap_retries) cfg_q.cap_retries <= wdata_q[3:0];
      if (setting_write.switch_settle) cfg_q.switch_settle <= wdata_q[15:0];
      if (setting_write.nmse_margin) cfg_q.nmse_margin <= wdata_q;
      if (setting_write.nmse_ceiling) cfg_q.nmse_ceiling <= wdata_q;
      if (setting_write.nmse_target) cfg_q.nmse_target <= wdata_q;
      if (setting_write.converge_count) cfg_q.converge_count <= wdata_q[7:0];
      if (setting_write.track_interval) cfg_q.track_interval <= wdata_q;
      for (int p = 0; p < CFG.paths; p++) begin
        if (basis_write[p].branch) begin
          cfg_q.basis[p].structure.enable <= wdata_q[DR_MAX_BRANCHES-1:0];
        end
        if (basis_write[p].sample_delay) cfg_q.basis[p].structure.sample_delay <= wdata_q;
        if (basis_write[p].bin_delay) cfg_q.basis[p].structure.bin_delay <= wdata_q;
        if (basis_write[p].order) cfg_q.basis[p].order <= wdata_q;
      end
      if (setting_write.coeff_addr) begin
        coeff_index_q <= wdata_q[DR_COEFF_W-1:0];
        coeff_path_q  <= wdata_q[8+:DR_PATH_W];
      end
      if (setting_write.coeff_re) coeff_re_q <= wdata_q;
      if (setting_write.coeff_im) coeff_im_q <= wdata_q;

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
    if (access_id == ENG_PATH_REF_GAIN) begin
      cmd.op = DR_LOOP_CMD_REF_GAIN;
      cmd.path = access_path;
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

  assign read_now = state == ST_ACCESS && !write_q;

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
  logic [31:0] ctrl_word;
  logic [31:0] status_word;
  logic [31:0] last_reject_word;
  logic [31:0] coeff_addr_word;
  logic [31:0] read_data;

  always_comb begin
    ctrl_word = '0;
    ctrl_word[0] = cfg_q.loop_enable;
    ctrl_word[8+:DR_MAX_PATHS] = cfg_q.path_enable;
    status_word = '0;
    status_word[0] = status.busy;
    status_word[3:1] = status.path;
    status_word[6:4] = status.phase;
    status_word[8+:DR_MAX_PATHS] = status.converged;
    last_reject_word = '0;
    last_reject_word[2:0] = status.last_reject;
    last_reject_word[6:4] = status.last_reject_path;
    coeff_addr_word = '0;
    coeff_addr_word[DR_COEFF_W-1:0] = coeff_index_q;
    coeff_addr_word[8+:DR_PATH_W] = coeff_path_q;
  end

  always_comb begin
    read_data = pick(global_read.setting.ctrl, ctrl_word);
    read_data |= pick(global_read.status, status_word);
    read_data |= pick(global_read.setting.step, cfg_q.step);
    read_data |= pick(global_read.setting.rho, cfg_q.rho);
    read_data |= pick(global_read.setting.pivot_floor, cfg_q.pivot_floor);
    read_data |= pick(global_read.setting.cap_length, 32'(cfg_q.cap_length_log2));
    read_data |= pick(global_read.setting.cap_trigger, 32'(cfg_q.cap_trigger));
    read_data |= pick(global_read.setting.cap_loop_delay, 32'(cfg_q.cap_loop_delay));
    read_data |= pick(global_read.setting.cap_power_floor, 32'(cfg_q.cap_power_floor));
    read_data |= pick(global_read.setting.cap_retries, 32'(cfg_q.cap_retries));
    read_data |= pick(global_read.setting.switch_settle, 32'(cfg_q.switch_settle));
    read_data |= pick(global_read.setting.nmse_margin, cfg_q.nmse_margin);
    read_data |= pick(global_read.setting.nmse_ceiling, cfg_q.nmse_ceiling);
    read_data |= pick(global_read.setting.nmse_target, cfg_q.nmse_target);
    read_data |= pick(global_read.setting.converge_count, 32'(cfg_q.converge_count));
    read_data |= pick(global_read.setting.track_interval, cfg_q.track_interval);
    read_data |= pick(global_read.solve_cycles, status.solve_cycles);
    read_data |= pick(global_read.iter_cycles, status.iter_cycles);
    read_data |= pick(global_read.last_reject, last_reject_word);
    read_data |= pick(global_read.setting.coeff_addr, coeff_addr_word);
    read_data |= pick(global_read.setting.coeff_re, coeff_re_q);
    read_data |= pick(global_read.setting.coeff_im, coeff_im_q);

    for (int e = 0; e < DR_ADAPT_EVENTS; e++) begin
      read_data |= pick(event_clear[e], event_counts[e]);
    end

    for (int p = 0; p < CFG.paths; p++) begin
      read_data |= pick(path_read[p].basis.branch, 32'(cfg_q.basis[p].structure.enable));
      read_data |= pick(path_read[p].basis.sample_delay, cfg_q.basis[p].structure.sample_delay);
      read_data |= pick(path_read[p].basis.bin_delay, cfg_q.basis[p].structure.bin_delay);
      read_data |= pick(path_read[p].basis.order, cfg_q.basis[p].order);
      read_data |= pick(path_read[p].nmse, status.nmse[p]);
      read_data |= pick(path_read[p].ref_gain, status.ref_gain[p]);
      read_data |= pick(
          path_read[p].status, {29'd0, status.newer[p], status.good_valid[p], status.converged[p]}
      );
      for (int k = 0; k < PATH_COUNTERS; k++) begin
        read_data |= pick(path_clear[p][k], path_counts[p][k]);
      end
    end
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
        reg_rsp.error <= access_id == ENG_NONE || access_id == ENG_BUFFER;
        reg_rsp.rdata <= read_data;
      end else if (command_done) begin
        reg_rsp_valid <= 1'b1;
        reg_rsp.error <= 1'b0;
        reg_rsp.rdata <= '0;
      end else if (buffer_done) begin
        reg_rsp_valid <= 1'b1;
        reg_rsp.error <= buf_rsp_error;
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
      (|event_clear || |path_clear) |-> read_now && (access_id inside {ENG_CNT_EVENT, ENG_CNT_PATH}));

  // At most one select in the access cycle, and none outside it
  a_one_select :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {global_read, setting_write, path_read, basis_write, event_clear, path_clear}
  ));

  a_select_in_access :
  assert property (@(posedge clk) disable iff (!rst_n)
      (|{global_read, setting_write, path_read, basis_write}) |-> state == ST_ACCESS);
`endif

endmodule
