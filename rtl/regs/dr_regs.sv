// AXI4-Lite register file with shadow commit, interrupts and counters.
// Writes pass through a one-entry slot that executes in the cycle after the
// handshake, and reads through a two-stage pipeline, so either channel takes a
// new transfer every cycle while its responses are taken. The TDD timer decides
// and times the commit. This block freezes the shadows while a taken commit
// waits and copies them to the active set on the timer's apply pulse. Engine
// and capture-buffer addresses are forwarded to dr_adapt and wait for its answer.
// Every output comes from flops, and none follows an input in the same cycle.
module dr_regs
  import dr_pkg::*;
  import dr_regs_pkg::*;
#(
    parameter dr_cfg_t CFG = DR_CFG_DEFAULT,
    parameter type req_t = dr_dpd_req_t,
    parameter type rsp_t = dr_dpd_rsp_t,
    parameter type reg_req_t = dr_reg_req_t,
    parameter type reg_rsp_t = dr_reg_rsp_t,
    localparam int unsigned AXIL_DATA_W = 32
) (
    input logic clk,
    input logic rst_n,

    // Register port
    input  logic                     s_axil_awvalid,
    output logic                     s_axil_awready,
    input  logic [  AXIL_ADDR_W-1:0] s_axil_awaddr,
    input  logic                     s_axil_wvalid,
    output logic                     s_axil_wready,
    input  logic [  AXIL_DATA_W-1:0] s_axil_wdata,
    input  logic [AXIL_DATA_W/8-1:0] s_axil_wstrb,
    output logic                     s_axil_bvalid,
    input  logic                     s_axil_bready,
    output logic [              1:0] s_axil_bresp,
    input  logic                     s_axil_arvalid,
    output logic                     s_axil_arready,
    input  logic [  AXIL_ADDR_W-1:0] s_axil_araddr,
    output logic                     s_axil_rvalid,
    input  logic                     s_axil_rready,
    output logic [  AXIL_DATA_W-1:0] s_axil_rdata,
    output logic [              1:0] s_axil_rresp,

    output logic irq,

    // Configuration
    output dr_path_cfg_t [CFG.paths-1:0] path_cfg,
    output dr_duc_cfg_t  [CFG.paths-1:0] shadow_carriers,
    output logic                         commit,
    output logic         [CFG.paths-1:0] build_start,
    input  logic         [CFG.paths-1:0] build_busy,

    // TDD timer
    output dr_tdd_cfg_t                 shadow_table,
    output logic        [CFG.paths-1:0] shadow_path_enable,
    output logic                        commit_armed,
    output logic                        builds_busy,
    input  logic                        commit_take,
    input  logic                        commit_apply,
    input  logic                        timer_sync,
    input  logic                        commit_deferred,
    input  logic                        table_late,
    input  logic                        strobe_mismatch,
    input  logic                        strobe_missing,

    // Actuator requests
    output logic [CFG.paths-1:0] dpd_req_valid,
    input  logic [CFG.paths-1:0] dpd_req_ready,
    output req_t                 dpd_req,
    input  logic [CFG.paths-1:0] dpd_rsp_valid,
    input  rsp_t [CFG.paths-1:0] dpd_rsp,

    // Engine window
    output logic            reg_req_valid,
    input  logic            reg_req_ready,
    output reg_req_t        reg_req,
    input  logic            reg_rsp_valid,
    input  reg_rsp_t        reg_rsp,
    input  dr_adapt_event_t event_pulse,

    // Receive pages
    output logic     rx_req_valid,
    input  logic     rx_req_ready,
    output reg_req_t rx_req,
    input  logic     rx_rsp_valid,
    input  reg_rsp_t rx_rsp,

    // Path status and events
    input  dr_dpd_status_t [CFG.paths-1:0]                    dpd_status,
    input  logic           [CFG.paths-1:0]                    protect,
    input  logic           [CFG.paths-1:0][DR_CFR_STAGES-1:0] pulse_valid,
    input  logic           [CFG.paths-1:0][ CFG.carriers-1:0] underflow,
    input  logic           [CFG.paths-1:0]                    combiner_sat,
    input  logic           [CFG.paths-1:0][DR_CFR_STAGES-1:0] cfr_dropped,
    input  logic           [CFG.paths-1:0]                    dpd_sat,
    input  logic           [CFG.paths-1:0]                    tx_sat,
    input  logic           [CFG.paths-1:0]                    protect_event,
    input  logic           [CFG.paths-1:0][   DR_POWER_W-1:0] meter_avg,
    input  logic           [CFG.paths-1:0][   DR_POWER_W-1:0] meter_peak,
    output logic           [CFG.paths-1:0]                    protect_clear,
    output logic           [CFG.paths-1:0]                    meter_peak_clear
);

  localparam logic [31:0] ID_VALUE = 32'h4452_4645;
  localparam int unsigned COUNTERS = 10;
  localparam int unsigned COUNT_COMBINER = 4;
  localparam int unsigned COUNT_DROPPED = 5;
  localparam int unsigned COUNT_DPD_SAT = 7;
  localparam int unsigned COUNT_TX_SAT = 8;
  localparam int unsigned COUNT_PROTECT = 9;
  // Register stages from a build request to its busy flag at our input:
  // build_start here, then the start copy and the busy flag of dr_path
  localparam int unsigned BUSY_RETURN = 3;
  // Paths that have a partner, so the last path of an odd build is left out
  localparam int unsigned PAIRED_PATHS = CFG.paths & ~1;
  localparam int unsigned SOURCE_W = $bits(dr_index_source_e);

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  // Register state
  dr_path_cfg_t [CFG.paths-1:0] shadow_q;
  dr_path_cfg_t [CFG.paths-1:0] active_q;
  dr_tdd_cfg_t table_q;
  logic [CFG.paths-1:0] enable_q;
  logic arm_q;
  logic taken_q;
  logic epoch_q;
  logic [CFG.paths-1:0][COUNTERS-1:0][31:0] counts;

  logic hold;

  // Taken commits freeze the shadows from the decision cycle on
  assign hold = taken_q || commit_take;

  // Request channels
  logic write_offer;
  logic [AXIL_ADDR_W-1:0] write_addr;
  logic [AXIL_DATA_W-1:0] write_data;
  logic [AXIL_DATA_W/8-1:0] write_strb;
  logic slot_free;
  logic read_offer;
  logic [AXIL_ADDR_W-1:0] read_offer_addr;
  logic read_free;

  dr_regs_port u_port (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_araddr (s_axil_araddr),
      .write_valid   (write_offer),
      .write_addr    (write_addr),
      .write_data    (write_data),
      .write_strb    (write_strb),
      .write_take    (slot_free),
      .read_valid    (read_offer),
      .read_addr     (read_offer_addr),
      .read_take     (read_free)
  );

  // Write slot
  logic slot_valid;
  reg_sel_t slot_sel;
  logic [AXIL_DATA_W-1:0] slot_data;
  logic act_done;
  logic act_refused;
  logic slot_ready;
  logic slot_fire;
  logic b_free;
  logic write_accept;
  logic write_shadow;
  logic [1:0] slot_resp;
  logic [AXIL_ADDR_W-1:0] slot_addr;
  logic engine_write_done;
  logic engine_write_error;
  logic rx_write_done;
  logic rx_write_error;

  assign b_free = !s_axil_bvalid || s_axil_bready;

  always_comb begin
    slot_ready = 1'b1;
    slot_resp  = RESP_OKAY;
    if (slot_sel.id == REG_NONE) begin
      slot_resp = RESP_SLVERR;
    end else if (slot_sel.id == REG_ENGINE) begin
      slot_ready = engine_write_done;
      slot_resp  = engine_write_error ? RESP_SLVERR : RESP_OKAY;
    end else if (slot_sel.id == REG_RX) begin
      slot_ready = rx_write_done;
      slot_resp  = rx_write_error ? RESP_SLVERR : RESP_OKAY;
    end else if (is_actuator(slot_sel.id)) begin
      slot_ready = act_done;
      slot_resp  = act_refused ? RESP_SLVERR : RESP_OKAY;
    end else if (is_shadow(slot_sel.id)) begin
      slot_ready = !hold;
    end
  end

  assign slot_fire = slot_valid && slot_ready && b_free;
  assign slot_free = !slot_valid || slot_fire;
  assign write_accept = write_offer && slot_free;
  assign write_shadow = slot_fire && is_shadow(slot_sel.id);

  // A write with a byte strobe low is decoded as unmapped, so it answers
  // SLVERR and reaches nothing, the engine window included.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_valid <= 1'b0;
      slot_sel   <= '0;
      slot_data  <= '0;
      slot_addr  <= '0;
    end else if (write_accept) begin
      slot_valid <= 1'b1;
      slot_sel   <= &write_strb ? decode(write_addr, 4'(CFG.paths)) : '0;
      slot_data  <= write_data;
      slot_addr  <= write_addr;
    end else if (slot_fire) begin
      slot_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s_axil_bvalid <= 1'b0;
      s_axil_bresp  <= RESP_OKAY;
    end else if (slot_fire) begin
      s_axil_bvalid <= 1'b1;
      s_axil_bresp  <= slot_resp;
    end else if (s_axil_bready) begin
      s_axil_bvalid <= 1'b0;
    end
  end

  // Actuator requests and LUT access registers
  logic [CFG.paths-1:0][DR_BIN_W-1:0] lut_bin_q;
  logic [CFG.paths-1:0][DR_BRANCH_W-1:0] lut_branch_q;
  logic [CFG.paths-1:0] lut_bank_q;
  logic [CFG.paths-1:0][DR_MAX_BRANCHES-1:0][DR_DELAY_W-1:0] sample_delay_q;
  logic [CFG.paths-1:0][DR_MAX_BRANCHES-1:0][DR_DELAY_W-1:0] bin_delay_q;
  logic [CFG.paths-1:0][DR_MAX_BRANCHES-1:0][SOURCE_W-1:0] source_q;
  logic [CFG.paths-1:0][2:0] refused_q;

  dr_regs_actuator #(
      .CFG  (CFG),
      .req_t(req_t),
      .rsp_t(rsp_t)
  ) u_actuator (
      .clk          (clk),
      .rst_n        (rst_n),
      .slot_valid   (slot_valid),
      .slot_sel     (slot_sel),
      .slot_data    (slot_data),
      .slot_fire    (slot_fire),
      .slot_done    (act_done),
      .slot_refused (act_refused),
      .dpd_req_valid(dpd_req_valid),
      .dpd_req_ready(dpd_req_ready),
      .dpd_req      (dpd_req),
      .dpd_rsp_valid(dpd_rsp_valid),
      .dpd_rsp      (dpd_rsp),
      .lut_bin      (lut_bin_q),
      .lut_branch   (lut_branch_q),
      .lut_bank     (lut_bank_q),
      .sample_delay (sample_delay_q),
      .bin_delay    (bin_delay_q),
      .source       (source_q),
      .refused      (refused_q)
  );

  // Commit sequencing
  logic arm_write;
  logic arm_rise;
  logic arm_next;
  logic taken_next;

  assign arm_write = write_shadow && slot_sel.id == REG_CTRL && slot_data[0];
  assign arm_rise  = arm_write && !arm_q;

  always_comb begin
    arm_next   = arm_q;
    taken_next = taken_q;
    if (commit_take) begin
      taken_next = 1'b1;
    end else if (commit) begin
      taken_next = 1'b0;
    end
    if (commit) begin
      arm_next = 1'b0;
    end else if (arm_write) begin
      arm_next = 1'b1;
    end
  end

  // COMMIT_ARM stays set until the apply cycle, one cycle past the strobe.
  // Mask it from the take on, or a strobe that finds the timer unsynchronized
  // would take the same commit again.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arm_q <= 1'b0;
      taken_q <= 1'b0;
      epoch_q <= 1'b0;
      commit <= 1'b0;
      commit_armed <= 1'b0;
    end else begin
      arm_q <= arm_next;
      taken_q <= taken_next;
      commit <= commit_apply;
      commit_armed <= arm_next && !taken_next;
      if (commit) begin
        epoch_q <= !epoch_q;
      end
    end
  end

  // Shadow registers
  logic [1:0] slot_index;

  assign slot_index = slot_sel.index[1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_q <= '0;
      table_q  <= '0;
      enable_q <= '0;
    end else if (write_shadow) begin
      unique case (slot_sel.id)
        REG_PATH_ENABLE: enable_q <= slot_data[CFG.paths-1:0];
        REG_PAIR_CTRL: begin
          for (int p = 0; p < PAIRED_PATHS; p++) begin
            shadow_q[p].pair <= slot_data[p/2];
          end
        end
        REG_FRAME_LENGTH: table_q.frame_length <= slot_data[DR_TIME_W-1:0];
        REG_PERIOD: table_q.period <= slot_data[DR_TIME_W-1:0];
        REG_RAMP: table_q.ramp_log2 <= slot_data[3:0];
        REG_WIN_START: begin
          table_q.window[slot_index].enable <= slot_data[31];
          table_q.window[slot_index].start  <= slot_data[DR_TIME_W-1:0];
        end
        REG_WIN_STOP: table_q.window[slot_index].stop <= slot_data[DR_TIME_W-1:0];
        REG_PATH_CTRL: begin
          shadow_q[slot_sel.path].dpd_enable <= slot_data[0];
          shadow_q[slot_sel.path].cfr.stages <= slot_data[2:1];
          shadow_q[slot_sel.path].duc.nco_sync_enable <= slot_data[4];
          shadow_q[slot_sel.path].duc.nco_sync_path <= slot_data[7:5];
        end
        REG_CAR_CFG: begin
          shadow_q[slot_sel.path].duc.carrier[slot_index].enable <= slot_data[0];
          shadow_q[slot_sel.path].duc.carrier[slot_index].rate   <= dr_rate_e'(slot_data[2:1]);
          shadow_q[slot_sel.path].duc.carrier[slot_index].gain   <= slot_data[31:16];
        end
        REG_CAR_NCO: shadow_q[slot_sel.path].duc.carrier[slot_index].nco_step <= slot_data;
        REG_CFR_CFG: begin
          shadow_q[slot_sel.path].cfr.stage[slot_sel.index[0]].threshold   <= slot_data[15:0];
          shadow_q[slot_sel.path].cfr.stage[slot_sel.index[0]].half_window <= slot_data[21:16];
        end
        REG_CLIP_CFG: shadow_q[slot_sel.path].cfr.clip_threshold <= slot_data[15:0];
        REG_TX_GAIN: begin
          shadow_q[slot_sel.path].txout.gain <= slot_data[15:0];
          shadow_q[slot_sel.path].txout.backoff_gain <= slot_data[31:16];
        end
        REG_PROTECT_THRESHOLD: shadow_q[slot_sel.path].txout.protect_threshold <= slot_data;
        REG_METER_CFG: shadow_q[slot_sel.path].txout.meter_log2 <= slot_data[3:0];
        default: ;
      endcase
    end
  end

  // Active set
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= '0;
    end else if (commit_apply) begin
      for (int p = 0; p < CFG.paths; p++) begin
        active_q[p] <= shadow_q[p];
        active_q[p].enable <= enable_q[p];
      end
    end
  end

  assign path_cfg = active_q;
  assign shadow_table = table_q;
  assign shadow_path_enable = enable_q;

  always_comb begin
    for (int p = 0; p < CFG.paths; p++) begin
      shadow_carriers[p] = shadow_q[p].duc;
    end
  end

  // Pulse builds
  logic [CFG.paths-1:0] carrier_write;
  logic [CFG.paths-1:0] build_request;

  always_comb begin
    carrier_write = '0;
    if (write_shadow && (slot_sel.id == REG_CAR_CFG || slot_sel.id == REG_CAR_NCO)) begin
      carrier_write[slot_sel.path] = 1'b1;
    end
    for (int p = 0; p < CFG.paths; p++) begin
      build_request[p] = arm_rise || (arm_q && carrier_write[p]);
    end
  end

  // The busy flags come back BUSY_RETURN cycles after a request and enter
  // builds_busy one register later. A request counts as busy until then, so
  // the decision never takes a commit whose build has not shown up yet.
  logic [CFG.paths-1:0][BUSY_RETURN-2:0] start_recent;
  logic [CFG.paths-1:0] busy_paths;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_recent <= '0;
    end else begin
      for (int p = 0; p < CFG.paths; p++) begin
        start_recent[p] <= {start_recent[p][BUSY_RETURN-3:0], build_request[p]};
      end
    end
  end

  always_comb begin
    for (int p = 0; p < CFG.paths; p++) begin
      build_start[p] = start_recent[p][0];
      busy_paths[p]  = build_busy[p] || |start_recent[p];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      builds_busy <= 1'b0;
    end else begin
      builds_busy <= |busy_paths || |build_request;
    end
  end

  // Interrupt and event status
  logic [AXIL_DATA_W-1:0] irq_status;
  logic [AXIL_DATA_W-1:0] irq_enable;
  logic [AXIL_DATA_W-1:0] event_status;

  dr_regs_irq #(
      .CFG(CFG)
  ) u_irq (
      .clk            (clk),
      .rst_n          (rst_n),
      .slot_fire      (slot_fire),
      .slot_sel       (slot_sel),
      .slot_data      (slot_data),
      .protect_event  (protect_event),
      .commit         (commit),
      .commit_deferred(commit_deferred),
      .table_late     (table_late),
      .strobe_mismatch(strobe_mismatch),
      .strobe_missing (strobe_missing),
      .event_pulse    (event_pulse),
      .irq            (irq),
      .irq_status     (irq_status),
      .irq_enable     (irq_enable),
      .event_status   (event_status)
  );

  // Path commands
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      protect_clear <= '0;
    end else begin
      protect_clear <= '0;
      if (slot_fire && slot_sel.id == REG_PATH_CMD) begin
        protect_clear[slot_sel.path] <= slot_data[0];
      end
    end
  end

  // Read pipeline
  logic read_valid;
  reg_sel_t read_sel;
  logic read_move;
  logic read_accept;
  logic [AXIL_DATA_W-1:0] read_data;
  logic [AXIL_ADDR_W-1:0] read_addr;
  logic read_engine;
  logic read_peak;
  logic peak_ready;
  logic peak_prepare;
  logic engine_read_done;
  logic engine_read_error;
  logic [AXIL_DATA_W-1:0] engine_read_data;
  logic read_rx;
  logic rx_read_done;
  logic rx_read_error;
  logic [AXIL_DATA_W-1:0] rx_read_data;

  // A peak-meter read spends one extra cycle in the address stage, in which
  // the registered clear is sent, because the clear must reach dr_txout in
  // the cycle that samples the meter. It prepares only when the response
  // register will be free, so the move in the next cycle is certain.
  assign read_engine = read_sel.id == REG_ENGINE;
  assign read_peak = read_sel.id == REG_METER_PEAK;
  assign read_rx = read_sel.id == REG_RX;
  assign read_move = read_valid && (!s_axil_rvalid || s_axil_rready) &&
      (!read_engine || engine_read_done) && (!read_rx || rx_read_done) &&
      (!read_peak || peak_ready);
  assign peak_prepare = read_valid && read_peak && !peak_ready &&
      !(s_axil_rvalid && !s_axil_rready);
  assign read_free = !read_valid || read_move;
  assign read_accept = read_offer && read_free;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid <= 1'b0;
      read_sel   <= '0;
      read_addr  <= '0;
    end else if (read_accept) begin
      read_valid <= 1'b1;
      read_sel   <= decode(read_offer_addr, 4'(CFG.paths));
      read_addr  <= read_offer_addr;
    end else if (read_move) begin
      read_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      peak_ready <= 1'b0;
      meter_peak_clear <= '0;
    end else begin
      peak_ready <= peak_prepare;
      meter_peak_clear <= '0;
      if (peak_prepare) begin
        meter_peak_clear[read_sel.path] <= 1'b1;
      end
    end
  end

  // Read data
  dr_path_cfg_t read_shadow;
  logic [DR_PATH_W-1:0] rp;
  logic [1:0] rw;
  logic [1:0] rc;

  assign rp = read_sel.path;
  assign rw = read_sel.index[1:0];
  assign rc = read_sel.index[1:0];
  assign read_shadow = shadow_q[rp];

  always_comb begin
    read_data = '0;
    unique case (read_sel.id)
      REG_ID: read_data = ID_VALUE;
      REG_BUILD: begin
        read_data[3:0]   = 4'(CFG.paths);
        read_data[7:4]   = 4'(CFG.carriers);
        read_data[11:8]  = 4'(CFG.generators);
        read_data[15:12] = 4'(CFG.branches);
      end
      REG_CTRL: read_data[0] = arm_q;
      REG_STATUS: begin
        read_data[0] = arm_q;
        read_data[1] = taken_q;
        read_data[2] = timer_sync;
        read_data[3] = epoch_q;
        read_data[4+:CFG.paths] = busy_paths;
      end
      REG_IRQ_STATUS: read_data = irq_status;
      REG_IRQ_ENABLE: read_data = irq_enable;
      REG_EVENT_STATUS: read_data = event_status;
      REG_PATH_ENABLE: read_data[CFG.paths-1:0] = enable_q;
      REG_PAIR_CTRL: begin
        for (int p = 0; p < PAIRED_PATHS; p += 2) begin
          read_data[p/2] = shadow_q[p].pair;
        end
      end
      REG_FRAME_LENGTH: read_data[DR_TIME_W-1:0] = table_q.frame_length;
      REG_PERIOD: read_data[DR_TIME_W-1:0] = table_q.period;
      REG_RAMP: read_data[3:0] = table_q.ramp_log2;
      REG_WIN_START: begin
        read_data[31] = table_q.window[rw].enable;
        read_data[DR_TIME_W-1:0] = table_q.window[rw].start;
      end
      REG_WIN_STOP: read_data[DR_TIME_W-1:0] = table_q.window[rw].stop;
      REG_PATH_CTRL: begin
        read_data[0]   = read_shadow.dpd_enable;
        read_data[2:1] = read_shadow.cfr.stages;
        read_data[4]   = read_shadow.duc.nco_sync_enable;
        read_data[7:5] = read_shadow.duc.nco_sync_path;
      end
      REG_CAR_CFG: begin
        read_data[0] = read_shadow.duc.carrier[rc].enable;
        read_data[2:1] = read_shadow.duc.carrier[rc].rate;
        read_data[31:16] = read_shadow.duc.carrier[rc].gain;
      end
      REG_CAR_NCO: read_data = read_shadow.duc.carrier[rc].nco_step;
      REG_CFR_CFG: begin
        read_data[15:0]  = read_shadow.cfr.stage[read_sel.index[0]].threshold;
        read_data[21:16] = read_shadow.cfr.stage[read_sel.index[0]].half_window;
      end
      REG_CLIP_CFG: read_data[15:0] = read_shadow.cfr.clip_threshold;
      REG_TX_GAIN: begin
        read_data[15:0]  = read_shadow.txout.gain;
        read_data[31:16] = read_shadow.txout.backoff_gain;
      end
      REG_PROTECT_THRESHOLD: read_data = read_shadow.txout.protect_threshold;
      REG_METER_CFG: read_data[3:0] = read_shadow.txout.meter_log2;
      REG_PATH_STATUS: begin
        read_data[0]   = dpd_status[rp].active_bank;
        read_data[2:1] = dpd_status[rp].bank_valid;
        read_data[4:3] = dpd_status[rp].bank_pending;
        read_data[5]   = protect[rp];
        read_data[7:6] = pulse_valid[rp];
        read_data[8]   = active_q[rp].pair;
      end
      REG_LUT_ADDR: begin
        read_data[DR_BIN_W-1:0] = lut_bin_q[rp];
        read_data[10:8] = lut_branch_q[rp];
        read_data[12] = lut_bank_q[rp];
      end
      REG_STRUCT_SAMPLE_DELAY: read_data = sample_delay_q[rp];
      REG_STRUCT_BIN_DELAY: read_data = bin_delay_q[rp];
      REG_STRUCT_SOURCE: read_data[DR_MAX_BRANCHES*SOURCE_W-1:0] = source_q[rp];
      REG_DPD_REFUSED: read_data[2:0] = refused_q[rp];
      REG_COUNTER: read_data = counts[rp][read_sel.index];
      REG_METER_AVG: read_data = meter_avg[rp];
      REG_METER_PEAK: read_data = meter_peak[rp];
      REG_ENGINE: read_data = engine_read_data;
      REG_RX: read_data = rx_read_data;
      default: read_data = '0;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s_axil_rvalid <= 1'b0;
      s_axil_rdata  <= '0;
      s_axil_rresp  <= RESP_OKAY;
    end else if (read_move) begin
      s_axil_rvalid <= 1'b1;
      s_axil_rdata <= read_data;
      s_axil_rresp  <= (read_sel.id == REG_NONE || (read_engine && engine_read_error) ||
          (read_rx && rx_read_error)) ? RESP_SLVERR : RESP_OKAY;
    end else if (s_axil_rready) begin
      s_axil_rvalid <= 1'b0;
    end
  end

  // Counters
  for (genvar p = 0; p < CFG.paths; p++) begin : g_path_counters
    logic [COUNTERS-1:0] events;
    logic [COUNTERS-1:0] clears;

    always_comb begin
      events = '0;
      events[CFG.carriers-1:0] = underflow[p];
      events[COUNT_COMBINER] = combiner_sat[p];
      events[COUNT_DROPPED+:DR_CFR_STAGES] = cfr_dropped[p];
      events[COUNT_DPD_SAT] = dpd_sat[p];
      events[COUNT_TX_SAT] = tx_sat[p];
      events[COUNT_PROTECT] = protect_event[p];
      clears = '0;
      if (read_move && read_sel.id == REG_COUNTER && read_sel.path == DR_PATH_W'(p)) begin
        clears[read_sel.index] = 1'b1;
      end
    end

    for (genvar k = 0; k < COUNTERS; k++) begin : g_counter
      dr_regs_counter #(
          .WIDTH(32)
      ) u_counter (
          .clk      (clk),
          .rst_n    (rst_n),
          .increment(events[k]),
          .clear    (clears[k]),
          .count    (counts[p][k])
      );
    end
  end

  // Engine window
  dr_regs_forward #(
      .reg_req_t(reg_req_t),
      .reg_rsp_t(reg_rsp_t)
  ) u_forward (
      .clk          (clk),
      .rst_n        (rst_n),
      .write_valid  (slot_valid && slot_sel.id == REG_ENGINE),
      .write_addr   (slot_addr),
      .write_data   (slot_data),
      .write_done   (engine_write_done),
      .write_error  (engine_write_error),
      .write_release(slot_fire && slot_sel.id == REG_ENGINE),
      .read_valid   (read_valid && read_engine),
      .read_addr    (read_addr),
      .read_done    (engine_read_done),
      .read_error   (engine_read_error),
      .read_data    (engine_read_data),
      .read_release (read_move && read_engine),
      .reg_req_valid(reg_req_valid),
      .reg_req_ready(reg_req_ready),
      .reg_req      (reg_req),
      .reg_rsp_valid(reg_rsp_valid),
      .reg_rsp      (reg_rsp)
  );

  // Receive pages
  dr_regs_forward #(
      .reg_req_t(reg_req_t),
      .reg_rsp_t(reg_rsp_t)
  ) u_forward_rx (
      .clk          (clk),
      .rst_n        (rst_n),
      .write_valid  (slot_valid && slot_sel.id == REG_RX),
      .write_addr   (slot_addr),
      .write_data   (slot_data),
      .write_done   (rx_write_done),
      .write_error  (rx_write_error),
      .write_release(slot_fire && slot_sel.id == REG_RX),
      .read_valid   (read_valid && read_rx),
      .read_addr    (read_addr),
      .read_done    (rx_read_done),
      .read_error   (rx_read_error),
      .read_data    (rx_read_data),
      .read_release (read_move && read_rx),
      .reg_req_valid(rx_req_valid),
      .reg_req_ready(rx_req_ready),
      .reg_req      (rx_req),
      .reg_rsp_valid(rx_rsp_valid),
      .reg_rsp      (rx_rsp)
  );

  logic unused;
  // PATH_ENABLE and PAIR_CTRL read back from their own registers
  assign unused = read_shadow.enable ^ read_shadow.pair;

`ifndef SYNTHESIS
  // AXI4-Lite handshakes
  a_aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_awvalid && !s_axil_awready |=> s_axil_awvalid && $stable(
      s_axil_awaddr
  ));

  a_w_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_wvalid && !s_axil_wready |=> s_axil_wvalid && $stable(
      s_axil_wdata
  ));

  a_ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_arvalid && !s_axil_arready |=> s_axil_arvalid && $stable(
      s_axil_araddr
  ));

  a_b_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(
      s_axil_bresp
  ));

  a_r_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(
      s_axil_rdata
  ));

  // Ready and valid outputs come from flops (the readies in dr_regs_port).
  // Each output is compared with a registered copy of its next value.
  logic commit_armed_copy;
  logic builds_busy_copy;
  logic [CFG.paths-1:0] peak_clear_copy;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_armed_copy <= 1'b0;
      builds_busy_copy  <= 1'b0;
      peak_clear_copy   <= '0;
    end else begin
      commit_armed_copy <= arm_next && !taken_next;
      builds_busy_copy  <= |busy_paths || |build_request;
      peak_clear_copy   <= peak_prepare ? CFG.paths'(1) << read_sel.path : '0;
    end
  end

  a_commit_armed_registered :
  assert property (@(posedge clk) disable iff (!rst_n) commit_armed == commit_armed_copy &&
      commit_armed == (arm_q && !taken_q));

  a_builds_busy_registered :
  assert property (@(posedge clk) disable iff (!rst_n) builds_busy == builds_busy_copy);

  a_peak_clear_registered :
  assert property (@(posedge clk) disable iff (!rst_n) meter_peak_clear == peak_clear_copy);

  // The peak clear reaches dr_txout in the cycle in which the read samples
  // the meter, and a prepared read always moves
  a_peak_clear_with_sample :
  assert property (@(posedge clk) disable iff (!rst_n)
      |meter_peak_clear |-> read_move && read_peak && meter_peak_clear[read_sel.path]);

  a_peak_ready_moves :
  assert property (@(posedge clk) disable iff (!rst_n) peak_ready |-> read_move);

  // A build request is busy from the next cycle until its flag is back, so
  // a commit is never taken before its build has started and finished
  a_request_busy :
  assert property (@(posedge clk) disable iff (!rst_n) |build_request |=> builds_busy);

  a_in_flight_busy :
  assert property (@(posedge clk) disable iff (!rst_n) |start_recent |=> builds_busy);

  a_take_without_build :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_take |-> !(|build_busy) && !(|start_recent));

  // One response per request
  a_write_response :
  assert property (@(posedge clk) disable iff (!rst_n) slot_fire |-> slot_valid);

  a_no_accept_while_busy :
  assert property (@(posedge clk) disable iff (!rst_n) write_accept |-> !slot_valid || slot_fire);

  a_no_read_while_busy :
  assert property (@(posedge clk) disable iff (!rst_n) read_accept |-> !read_valid || read_move);

  a_read_one_response :
  assert property (@(posedge clk) disable iff (!rst_n) read_move |-> read_valid);

  a_hold_shadow :
  assert property (@(posedge clk) disable iff (!rst_n) hold |-> !write_shadow);

  // Both paths of a pair always agree, and a path without a partner is never paired
  for (genvar p = 0; p < CFG.paths; p++) begin : g_pair_check
    if (p < PAIRED_PATHS) begin : g_paired
      a_pair_agrees :
      assert property (@(posedge clk) disable iff (!rst_n)
          active_q[p].pair == active_q[p^1].pair && shadow_q[p].pair == shadow_q[p^1].pair);
    end else begin : g_alone
      a_alone_unpaired :
      assert property (@(posedge clk) disable iff (!rst_n) !active_q[p].pair && !shadow_q[p].pair);
    end
  end

  // One take per armed commit
  a_take_once_per_arm :
  assert property (@(posedge clk) disable iff (!rst_n) commit_take |-> arm_q && !taken_q);
`endif

endmodule
