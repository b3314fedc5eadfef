// Interrupt and event status of dr_regs
module dr_regs_irq
  import dr_pkg::*;
  import dr_regs_pkg::*;
#(
    parameter dr_cfg_t CFG = DR_CFG_DEFAULT,
    localparam int unsigned DATA_W = 32
) (
    input logic clk,
    input logic rst_n,

    // Write slot
    input logic                  slot_fire,
    input reg_sel_t              slot_sel,
    input logic     [DATA_W-1:0] slot_data,

    // Sources
    input logic            [CFG.paths-1:0] protect_event,
    input logic                            commit,
    input logic                            commit_deferred,
    input logic                            table_late,
    input logic                            strobe_mismatch,
    input logic                            strobe_missing,
    input dr_adapt_event_t                 event_pulse,

    output logic              irq,
    output logic [DATA_W-1:0] irq_status,
    output logic [DATA_W-1:0] irq_enable,
    output logic [DATA_W-1:0] event_status
);

  localparam int unsigned IRQ_COMMIT_APPLIED = 8;
  localparam int unsigned IRQ_COMMIT_DEFERRED = 9;
  localparam int unsigned IRQ_TABLE_LATE = 10;
  localparam int unsigned IRQ_STROBE_MISMATCH = 11;
  localparam int unsigned IRQ_STROBE_MISSING = 12;
  localparam int unsigned IRQ_ADAPT = 16;
  localparam int unsigned IRQ_W = IRQ_ADAPT + DR_ADAPT_EVENTS;
  localparam logic [IRQ_W-1:0] IRQ_MASK =
      {{DR_ADAPT_EVENTS{1'b1}}, {IRQ_ADAPT{1'b0}}} | IRQ_W'({(IRQ_STROBE_MISSING + 1) {1'b1}});
  localparam int unsigned EVENT_W = 4;

  logic [  IRQ_W-1:0] irq_status_q;
  logic [  IRQ_W-1:0] irq_enable_q;
  logic [EVENT_W-1:0] event_status_q;
  logic [  IRQ_W-1:0] irq_set;
  logic [  IRQ_W-1:0] irq_clear;
  logic [EVENT_W-1:0] event_set;
  logic [EVENT_W-1:0] event_clear;

  always_comb begin
    irq_set = '0;
    irq_set[CFG.paths-1:0] = protect_event;
    irq_set[IRQ_COMMIT_APPLIED] = commit;
    irq_set[IRQ_COMMIT_DEFERRED] = commit_deferred;
    irq_set[IRQ_TABLE_LATE] = table_late;
    irq_set[IRQ_STROBE_MISMATCH] = strobe_mismatch;
    irq_set[IRQ_STROBE_MISSING] = strobe_missing;
    irq_set[IRQ_ADAPT+:DR_ADAPT_EVENTS] = event_pulse;
    event_set = {strobe_missing, strobe_mismatch, table_late, commit_deferred};
    irq_clear = '0;
    event_clear = '0;
    if (slot_fire && slot_sel.id == REG_IRQ_STATUS) begin
      irq_clear = slot_data[IRQ_W-1:0];
    end
    if (slot_fire && slot_sel.id == REG_EVENT_STATUS) begin
      event_clear = slot_data[EVENT_W-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status_q <= '0;
      irq_enable_q <= '0;
      event_status_q <= '0;
      irq <= 1'b0;
    end else begin
      irq_status_q   <= (irq_status_q & ~irq_clear) | irq_set;
      event_status_q <= (event_status_q & ~event_clear) | event_set;
      if (slot_fire && slot_sel.id == REG_IRQ_ENABLE) begin
        irq_enable_q <= slot_data[IRQ_W-1:0] & IRQ_MASK;
      end
      irq <= |(irq_status_q & irq_enable_q);
    end
  end

  assign irq_status   = DATA_W'(irq_status_q);
  assign irq_enable   = DATA_W'(irq_enable_q);
  assign event_status = DATA_W'(event_status_q);

  logic unused;
  assign unused = ^{slot_sel.path, slot_sel.index, slot_data[DATA_W-1:IRQ_W]};

endmodule
