// Phase accumulators and sine table lookup for every carrier
//
// Each accumulator advances by twice the step per cycle and is loaded only by
// reset or by the sync rule, one cycle after a commit enables the carrier.
// Lane 1 uses the lane 0 phase plus one step. The top phase bits address an
// octant table, and the cosine and sine leave two cycles after the phase.
module dr_duc_nco
  import dr_pkg::*;
  import dr_duc_pkg::*;
  import dr_duc_tables_pkg::*;
#(
    parameter int unsigned CARRIERS = DR_MAX_CARRIERS
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        commit,
    input  logic                        sync_enable,
    input  logic   [CARRIERS-1:0]       enable,
    input  logic   [CARRIERS-1:0][31:0] step,
    input  logic   [CARRIERS-1:0][31:0] sync_phase,
    output logic   [CARRIERS-1:0][31:0] phase,
    output dr_iq_t [CARRIERS-1:0][ 1:0] rotation
);

  localparam int unsigned OCTANT_W = NCO_PHASE_W - 3;

  typedef logic [NCO_PHASE_W-1:0] index_t;

  logic   [CARRIERS-1:0]       enable_q;
  logic   [CARRIERS-1:0]       sync_load;
  index_t                      index       [CARRIERS][2];
  logic   [CARRIERS-1:0][31:0] lane1_phase;

  function automatic dr_iq_t lookup(input index_t value);
    logic   [         2:0] octant;
    logic   [OCTANT_W-1:0] entry;
    logic   [OCTANT_W-1:0] mirror;
    dr_iq_t                result;
    octant = value[NCO_PHASE_W-1-:3];
    entry  = value[OCTANT_W-1:0];
    mirror = OCTANT_W'(NCO_OCTANT - 1) - entry;
    case (octant)
      3'd0: begin
        result.i = NCO_COS[entry];
        result.q = NCO_SIN[entry];
      end
      3'd1: begin
        result.i = NCO_SIN[mirror];
        result.q = NCO_COS[mirror];
      end
      3'd2: begin
        result.i = -NCO_SIN[entry];
        result.q = NCO_COS[entry];
      end
      3'd3: begin
        result.i = -NCO_COS[mirror];
        result.q = NCO_SIN[mirror];
      end
      3'd4: begin
        result.i = -NCO_COS[entry];
        result.q = -NCO_SIN[entry];
      end
      3'd5: begin
        result.i = -NCO_SIN[mirror];
        result.q = -NCO_COS[mirror];
      end
      3'd6: begin
        result.i = NCO_SIN[entry];
        result.q = -NCO_COS[entry];
      end
      default: begin
        result.i = NCO_COS[mirror];
        result.q = -NCO_SIN[mirror];
      end
    endcase
    return result;
  endfunction

  // Accumulators
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_q <= '0;
      sync_load <= '0;
      phase <= '0;
    end else begin
      enable_q  <= enable;
      sync_load <= {CARRIERS{commit && sync_enable}} & enable & ~enable_q;
      for (int c = 0; c < CARRIERS; c++) begin
        if (sync_load[c]) phase[c] <= sync_phase[c] + {step[c][29:0], 2'b00};
        else phase[c] <= phase[c] + {step[c][30:0], 1'b0};
      end
    end
  end

  // Phase truncation and table lookup
  always_comb begin
    for (int c = 0; c < CARRIERS; c++) lane1_phase[c] = phase[c] + step[c];
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < CARRIERS; c++) begin
      index[c][0] <= phase[c][31-:NCO_PHASE_W];
      index[c][1] <= lane1_phase[c][31-:NCO_PHASE_W];
      rotation[c][0] <= lookup(index[c][0]);
      rotation[c][1] <= lookup(index[c][1]);
    end
  end

`ifndef SYNTHESIS
  // Sync loads expected from the commit, enable and sync inputs alone
  logic [CARRIERS-1:0] enable_seen;
  logic [CARRIERS-1:0] load_expected;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_seen   <= '0;
      load_expected <= '0;
    end else begin
      enable_seen   <= enable;
      load_expected <= {CARRIERS{commit && sync_enable}} & enable & ~enable_seen;
    end
  end

  // Each sample one step ahead of the one before
  for (genvar c = 0; c < CARRIERS; c++) begin : g_continuity
    a_lane1_phase :
    assert property (@(posedge clk) disable iff (!rst_n) lane1_phase[c] == phase[c] + step[c]);

    a_phase_continuous :
    assert property (@(posedge clk) disable iff (!rst_n) !load_expected[c] |=> phase[c] == $past(
        lane1_phase[c] + step[c]
    ));

    a_sync_load :
    assert property (@(posedge clk) disable iff (!rst_n) load_expected[c] |=> phase[c] == $past(
        sync_phase[c] + {step[c][29:0], 2'b00}
    ));

    a_sync_after_commit :
    assert property (@(posedge clk) disable iff (!rst_n) sync_load[c] |-> $past(commit));
  end
`endif

`ifdef FORMAL
  `include "dr_formal_reset.svh"

  // Previous cycle, and the sync loads expected one cycle after the commit
  logic                      formal_past_valid;
  logic [CARRIERS-1:0]       formal_enable_seen;
  logic [CARRIERS-1:0]       formal_load;
  logic [CARRIERS-1:0]       formal_past_load;
  logic [CARRIERS-1:0][31:0] formal_past_lane1;
  logic [CARRIERS-1:0][31:0] formal_past_step;
  logic [CARRIERS-1:0][31:0] formal_past_sync;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      formal_past_valid  <= 1'b0;
      formal_enable_seen <= '0;
      formal_load        <= '0;
      formal_past_load   <= '0;
    end else begin
      formal_past_valid  <= 1'b1;
      formal_enable_seen <= enable;
      formal_load        <= {CARRIERS{commit && sync_enable}} & enable & ~formal_enable_seen;
      formal_past_load   <= formal_load;
    end
  end

  always_ff @(posedge clk) begin
    formal_past_lane1 <= lane1_phase;
    formal_past_step  <= step;
    formal_past_sync  <= sync_phase;
  end

  for (genvar c = 0; c < CARRIERS; c++) begin : g_formal_phase
    f_reset_phase :
    assert property (@(posedge clk) !rst_n || formal_past_valid || phase[c] == '0);

    f_lane1_phase :
    assert property (@(posedge clk) !rst_n || lane1_phase[c] == phase[c] + step[c]);

    f_phase_continuous :
    assert property (@(posedge clk)
      !rst_n || !formal_past_valid || formal_past_load[c] ||
      phase[c] == formal_past_lane1[c] + formal_past_step[c]);

    f_sync_load :
    assert property (@(posedge clk)
      !rst_n || !formal_past_valid || !formal_past_load[c] ||
      phase[c] == formal_past_sync[c] + {formal_past_step[c][29:0], 2'b00});

  end
`endif

endmodule
