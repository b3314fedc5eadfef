// Receive register pages, one per path, behind a forwarded request port.
// Shadow settings copy to the committed set when the timer takes a commit, and
// the committed set feeds the receive paths and the timer's receive side.
// Shadow writes wait while a taken commit holds them, as in dr_regs. Each
// request is answered one cycle after it is taken, from a registered read mux.
module dr_regs_rx
  import dr_pkg::*;
#(
    parameter dr_cfg_t CFG = DR_CFG_DEFAULT,
    parameter type reg_req_t = dr_reg_req_t,
    parameter type reg_rsp_t = dr_reg_rsp_t,
    localparam int unsigned DATA_W = 32
) (
    input logic clk,
    input logic rst_n,

    // Forwarded page accesses
    input  logic     req_valid,
    output logic     req_ready,
    input  reg_req_t req,
    output logic     rsp_valid,
    output reg_rsp_t rsp,

    // Commit
    input logic decision_slot,
    input logic commit_armed,
    input logic builds_busy,
    input logic commit_take,
    input logic commit_apply,

    // Receive paths
    output dr_rx_cfg_t    [CFG.paths-1:0] cfg,
    input  dr_rx_event_t  [CFG.paths-1:0] events,
    input  dr_rx_status_t [CFG.paths-1:0] status,
    input  logic          [CFG.paths-1:0] epoch,

    output logic irq
);

  if (CFG.rx_chains != 0) begin : g_page
    localparam int unsigned COUNTERS = 16;
    localparam int unsigned COUNT_OVERRANGE = 0;
    localparam int unsigned COUNT_VALID_DROP = 1;
    localparam int unsigned COUNT_ATTACK = 2;
    localparam int unsigned COUNT_RELEASE = 3;
    localparam int unsigned COUNT_OVERLOAD = 4;
    localparam int unsigned COUNT_FIFO_DROP = 8;
    localparam int unsigned COUNT_SATURATION = 12;
    localparam int unsigned IRQ_W = 16;
    localparam int unsigned IRQ_VALID_DROP = 0;
    localparam int unsigned IRQ_OVERLOAD = 1;
    localparam int unsigned IRQ_OVERRANGE = 2;
    localparam int unsigned IRQ_ATTACK = 3;
    localparam int unsigned IRQ_RELEASE = 4;
    localparam int unsigned IRQ_FIFO_DROP = 8;
    localparam int unsigned IRQ_SATURATION = 12;
    localparam logic [IRQ_W-1:0] IRQ_MASK = 16'hFF1F;

    typedef enum logic [3:0] {
      RX_NONE,
      RX_CTRL,
      RX_GUARD,
      RX_OFFSET,
      RX_CAR_CFG,
      RX_CAR_NCO,
      RX_AGC_CTRL,
      RX_AGC_HIGH,
      RX_AGC_LOW,
      RX_AGC_STEP,
      RX_STATUS,
      RX_IRQ_STATUS,
      RX_IRQ_ENABLE,
      RX_COUNTER
    } rx_reg_e;

    typedef struct packed {
      rx_reg_e              id;
      logic [DR_PATH_W-1:0] path;
      logic [3:0]           index;
    } rx_sel_t;

    // Page decode
    rx_sel_t sel;
    logic [7:0] offset;

    assign offset = req.addr[7:0];

    always_comb begin
      sel = '0;
      sel.id = RX_NONE;
      sel.path = req.addr[8+:DR_PATH_W];
      if (req.addr[11] == 1'b0 && 32'(req.addr[8+:DR_PATH_W]) < CFG.paths &&
          offset[1:0] == 2'b00) begin
        unique casez (offset)
          8'h00:   sel.id = RX_CTRL;
          8'h04:   sel.id = RX_GUARD;
          8'h08:   sel.id = RX_OFFSET;
          8'h50:   sel.id = RX_AGC_CTRL;
          8'h54:   sel.id = RX_AGC_HIGH;
          8'h58:   sel.id = RX_AGC_LOW;
          8'h5C:   sel.id = RX_AGC_STEP;
          8'h80:   sel.id = RX_STATUS;
          8'h84:   sel.id = RX_IRQ_STATUS;
          8'h88:   sel.id = RX_IRQ_ENABLE;
          8'b0001_??00, 8'b0010_??00, 8'b0011_??00, 8'b0100_??00: begin
            sel.id = offset[2] ? RX_CAR_NCO : RX_CAR_CFG;
            sel.index = {2'b00, 2'(offset[5:4] - 2'd1)};
            if (offset[3] == 1'b1) begin
              sel.id = RX_NONE;
            end
          end
          8'b11??_??00: begin
            sel.index = offset[5:2];
            if (offset[5:2] <= 4'(COUNT_OVERLOAD) || offset[5:2] >= 4'(COUNT_FIFO_DROP)) begin
              sel.id = RX_COUNTER;
            end
          end
          default: sel.id = RX_NONE;
        endcase
      end
    end

    // Commit hold, the same rule as the shadows of dr_regs. We rebuild the
    // timer's take from its decision slot and the flops of dr_regs, so that
    // req_ready has no path through dr_tdd.
    logic taken_q;
    logic applied_q;
    logic take_copy;
    logic hold;
    logic shadowed;
    logic take_req;
    logic take_write;

    assign take_copy = decision_slot && commit_armed && !builds_busy;
    assign hold = taken_q || take_copy;
    assign shadowed = sel.id inside {RX_CTRL, RX_GUARD, RX_OFFSET, RX_CAR_CFG, RX_CAR_NCO,
                                     RX_AGC_CTRL, RX_AGC_HIGH, RX_AGC_LOW, RX_AGC_STEP};
    assign req_ready = !(req.write && shadowed && hold);
    assign take_req = req_valid && req_ready;
    assign take_write = take_req && req.write;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        taken_q   <= 1'b0;
        applied_q <= 1'b0;
      end else begin
        applied_q <= commit_apply;
        if (commit_take) begin
          taken_q <= 1'b1;
        end else if (applied_q) begin
          taken_q <= 1'b0;
        end
      end
    end

    // Shadow and committed settings
    dr_rx_cfg_t [CFG.paths-1:0] shadow_q;
    dr_rx_cfg_t [CFG.paths-1:0] committed_q;
    logic [DATA_W-1:0] data;
    logic [1:0] car;

    assign data = req.wdata;
    assign car  = sel.index[1:0];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        shadow_q <= '0;
      end else if (take_write) begin
        unique case (sel.id)
          RX_CTRL: begin
            shadow_q[sel.path].enable <= data[0];
            shadow_q[sel.path].timing.continuous <= data[1];
            shadow_q[sel.path].ddc.nco_sync_enable <= data[4];
            shadow_q[sel.path].ddc.nco_sync_path <= data[7:5];
          end
          RX_GUARD: begin
            shadow_q[sel.path].timing.guard_tx_rx <= data[DR_RX_GUARD_W-1:0];
            shadow_q[sel.path].timing.guard_rx_tx <= data[16+:DR_RX_GUARD_W];
          end
          RX_OFFSET: shadow_q[sel.path].timing.offset <= data[DR_RX_OFFSET_W-1:0];
          RX_CAR_CFG: begin
            shadow_q[sel.path].ddc.carrier[car].enable <= data[0];
            shadow_q[sel.path].ddc.carrier[car].rate   <= dr_rate_e'(data[2:1]);
            shadow_q[sel.path].ddc.carrier[car].gain   <= data[31:16];
          end
          RX_CAR_NCO: shadow_q[sel.path].ddc.carrier[car].nco_step <= data;
          RX_AGC_CTRL: begin
            shadow_q[sel.path].agc.manual <= data[0];
            shadow_q[sel.path].agc.manual_code <= data[8+:DR_ATTEN_W];
            shadow_q[sel.path].agc.block_log2 <= data[19:16];
            shadow_q[sel.path].agc.analog_latency <= data[31:24];
          end
          RX_AGC_HIGH: shadow_q[sel.path].agc.high_threshold <= data;
          RX_AGC_LOW: shadow_q[sel.path].agc.low_threshold <= data;
          RX_AGC_STEP: begin
            shadow_q[sel.path].agc.attack_step  <= data[DR_ATTEN_W-1:0];
            shadow_q[sel.path].agc.release_step <= data[8+:DR_ATTEN_W];
            shadow_q[sel.path].agc.quiet_blocks <= data[23:16];
          end
          default: ;
        endcase
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        committed_q <= '0;
      end else if (commit_take) begin
        committed_q <= shadow_q;
      end
    end

    assign cfg = committed_q;

    // Events enter one register late, as the path events of dr_regs do
    dr_rx_event_t [CFG.paths-1:0] events_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        events_q <= '0;
      end else begin
        events_q <= events;
      end
    end

    // Counters and interrupt bits
    logic [CFG.paths-1:0][COUNTERS-1:0][DATA_W-1:0] counts;
    logic [CFG.paths-1:0][IRQ_W-1:0] irq_status_q;
    logic [CFG.paths-1:0][IRQ_W-1:0] irq_enable_q;
    logic [CFG.paths-1:0] irq_paths;

    for (genvar p = 0; p < CFG.paths; p++) begin : g_path
      logic [COUNTERS-1:0] increments;
      logic [COUNTERS-1:0] clears;
      logic [IRQ_W-1:0] irq_set;
      logic [IRQ_W-1:0] irq_clear;
      logic selected;

      assign selected = take_req && sel.path == DR_PATH_W'(p);

      always_comb begin
        increments = '0;
        increments[COUNT_OVERRANGE] = events_q[p].adc_overrange;
        increments[COUNT_VALID_DROP] = events_q[p].valid_drop;
        increments[COUNT_ATTACK] = events_q[p].attack;
        increments[COUNT_RELEASE] = events_q[p].release_step;
        increments[COUNT_OVERLOAD] = events_q[p].overload;
        increments[COUNT_FIFO_DROP+:DR_MAX_CARRIERS] = events_q[p].fifo_drop;
        increments[COUNT_SATURATION+:DR_MAX_CARRIERS] = events_q[p].saturation;
        clears = '0;
        if (selected && !req.write && sel.id == RX_COUNTER) begin
          clears[sel.index] = 1'b1;
        end

        irq_set = '0;
        irq_set[IRQ_VALID_DROP] = events_q[p].valid_drop;
        irq_set[IRQ_OVERLOAD] = events_q[p].overload;
        irq_set[IRQ_OVERRANGE] = events_q[p].adc_overrange;
        irq_set[IRQ_ATTACK] = events_q[p].attack;
        irq_set[IRQ_RELEASE] = events_q[p].release_step;
        irq_set[IRQ_FIFO_DROP+:DR_MAX_CARRIERS] = events_q[p].fifo_drop;
        irq_set[IRQ_SATURATION+:DR_MAX_CARRIERS] = events_q[p].saturation;
        irq_clear = '0;
        if (selected && req.write && sel.id == RX_IRQ_STATUS) begin
          irq_clear = data[IRQ_W-1:0];
        end
      end

      for (genvar k = 0; k < COUNTERS; k++) begin : g_counter
        if (k <= COUNT_OVERLOAD || k >= COUNT_FIFO_DROP) begin : g_used
          dr_regs_counter #(
              .WIDTH(DATA_W)
          ) u_counter (
              .clk      (clk),
              .rst_n    (rst_n),
              .increment(increments[k]),
              .clear    (clears[k]),
              .count    (counts[p][k])
          );
        end else begin : g_gap
          assign counts[p][k] = '0;
        end
      end

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          irq_status_q[p] <= '0;
          irq_enable_q[p] <= '0;
        end else begin
          irq_status_q[p] <= (irq_status_q[p] & ~irq_clear) | irq_set;
          if (selected && req.write && sel.id == RX_IRQ_ENABLE) begin
            irq_enable_q[p] <= data[IRQ_W-1:0] & IRQ_MASK;
          end
        end
      end

      assign irq_paths[p] = |(irq_status_q[p] & irq_enable_q[p]);

      // Counter indices 5 to 7 are a gap in the map
      logic unused_gap;
      assign unused_gap = ^{increments[COUNT_FIFO_DROP-1:COUNT_OVERLOAD+1],
                            clears[COUNT_FIFO_DROP-1:COUNT_OVERLOAD+1]};
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        irq <= 1'b0;
      end else begin
        irq <= |irq_paths;
      end
    end

    // Read mux
    dr_rx_cfg_t read_shadow;
    logic [DATA_W-1:0] read_data;

    assign read_shadow = shadow_q[sel.path];

    always_comb begin
      read_data = '0;
      unique case (sel.id)
        RX_CTRL: begin
          read_data[0]   = read_shadow.enable;
          read_data[1]   = read_shadow.timing.continuous;
          read_data[4]   = read_shadow.ddc.nco_sync_enable;
          read_data[7:5] = read_shadow.ddc.nco_sync_path;
        end
        RX_GUARD: begin
          read_data[DR_RX_GUARD_W-1:0] = read_shadow.timing.guard_tx_rx;
          read_data[16+:DR_RX_GUARD_W] = read_shadow.timing.guard_rx_tx;
        end
        RX_OFFSET: read_data[DR_RX_OFFSET_W-1:0] = read_shadow.timing.offset;
        RX_CAR_CFG: begin
          read_data[0] = read_shadow.ddc.carrier[car].enable;
          read_data[2:1] = read_shadow.ddc.carrier[car].rate;
          read_data[31:16] = read_shadow.ddc.carrier[car].gain;
        end
        RX_CAR_NCO: read_data = read_shadow.ddc.carrier[car].nco_step;
        RX_AGC_CTRL: begin
          read_data[0] = read_shadow.agc.manual;
          read_data[8+:DR_ATTEN_W] = read_shadow.agc.manual_code;
          read_data[19:16] = read_shadow.agc.block_log2;
          read_data[31:24] = read_shadow.agc.analog_latency;
        end
        RX_AGC_HIGH: read_data = read_shadow.agc.high_threshold;
        RX_AGC_LOW: read_data = read_shadow.agc.low_threshold;
        RX_AGC_STEP: begin
          read_data[DR_ATTEN_W-1:0] = read_shadow.agc.attack_step;
          read_data[8+:DR_ATTEN_W] = read_shadow.agc.release_step;
          read_data[23:16] = read_shadow.agc.quiet_blocks;
        end
        RX_STATUS: begin
          read_data[DR_ATTEN_W-1:0] = status[sel.path].atten;
          read_data[8] = status[sel.path].overload;
          read_data[9] = epoch[sel.path];
        end
        RX_IRQ_STATUS: read_data[IRQ_W-1:0] = irq_status_q[sel.path];
        RX_IRQ_ENABLE: read_data[IRQ_W-1:0] = irq_enable_q[sel.path];
        RX_COUNTER: read_data = counts[sel.path][sel.index];
        default: read_data = '0;
      endcase
    end

    // Response register
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        rsp_valid <= 1'b0;
        rsp <= '0;
      end else begin
        rsp_valid <= take_req;
        if (take_req) begin
          rsp.error <= sel.id == RX_NONE;
          rsp.rdata <= req.write ? '0 : read_data;
        end
      end
    end

`ifndef SYNTHESIS
    a_request_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
        req_valid && !req_ready |=> req_valid && $stable(
        req
    ));

    a_take_copy :
    assert property (@(posedge clk) disable iff (!rst_n) take_copy == commit_take);

    a_no_shadow_write_in_hold :
    assert property (@(posedge clk) disable iff (!rst_n) take_write && shadowed |-> !hold);

    // The committed set changes only at the end of a taking cycle
    a_committed_only_at_take :
    assert property (@(posedge clk) disable iff (!rst_n) !$past(
        commit_take
    ) |-> $stable(
        committed_q
    ));
`endif
  end else begin : g_none
    // Without receive chains every page address reads zero and answers OKAY
    assign req_ready = 1'b1;
    assign cfg = '0;
    assign irq = 1'b0;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        rsp_valid <= 1'b0;
      end else begin
        rsp_valid <= req_valid;
      end
    end

    assign rsp = '0;

    logic unused;
    assign unused = ^{req, decision_slot, commit_armed, builds_busy, commit_take, commit_apply,
                      events, status, epoch};
  end

endmodule
