// Actuator port of dr_regs and the per-path LUT access registers.
// A LUT, structure or bank-commit write stays in the write slot while this
// block offers its request to the addressed path, waits for the response and
// reports the refusal flag back to the slot. Refusals also set sticky bits
// per path, which software clears by writing ones.
module dr_regs_actuator
  import dr_pkg::*;
  import dr_regs_pkg::*;
#(
    parameter dr_cfg_t CFG = DR_CFG_DEFAULT,
    parameter type req_t = dr_dpd_req_t,
    parameter type rsp_t = dr_dpd_rsp_t,
    localparam int unsigned DATA_W = 32,
    localparam int unsigned SOURCE_W = $bits(dr_index_source_e)
) (
    input logic clk,
    input logic rst_n,

    // Write slot
    input  logic                  slot_valid,
    input  reg_sel_t              slot_sel,
    input  logic     [DATA_W-1:0] slot_data,
    input  logic                  slot_fire,
    output logic                  slot_done,
    output logic                  slot_refused,

    // Actuator requests
    output logic [CFG.paths-1:0] dpd_req_valid,
    input  logic [CFG.paths-1:0] dpd_req_ready,
    output req_t                 dpd_req,
    input  logic [CFG.paths-1:0] dpd_rsp_valid,
    input  rsp_t [CFG.paths-1:0] dpd_rsp,

    // Register values
    output logic [CFG.paths-1:0][       DR_BIN_W-1:0]                 lut_bin,
    output logic [CFG.paths-1:0][    DR_BRANCH_W-1:0]                 lut_branch,
    output logic [CFG.paths-1:0]                                      lut_bank,
    output logic [CFG.paths-1:0][DR_MAX_BRANCHES-1:0][DR_DELAY_W-1:0] sample_delay,
    output logic [CFG.paths-1:0][DR_MAX_BRANCHES-1:0][DR_DELAY_W-1:0] bin_delay,
    output logic [CFG.paths-1:0][DR_MAX_BRANCHES-1:0][  SOURCE_W-1:0] source,
    output logic [CFG.paths-1:0][                2:0]                 refused
);

  typedef enum logic [1:0] {
    ACT_ISSUE,
    ACT_WAIT,
    ACT_DONE
  } act_state_e;

  act_state_e act_state;
  logic act_refused;

  assign slot_done = act_state == ACT_DONE;
  assign slot_refused = act_refused;

  // Request of the slot
  logic act_slot;
  logic act_handshake;
  logic act_response;

  assign act_slot = slot_valid && is_actuator(slot_sel.id);
  assign act_handshake = act_state == ACT_ISSUE && act_slot && dpd_req_ready[slot_sel.path];
  assign act_response = act_slot && act_state != ACT_DONE && dpd_rsp_valid[slot_sel.path];

  always_comb begin
    dpd_req_valid = '0;
    if (act_slot && act_state == ACT_ISSUE) begin
      dpd_req_valid[slot_sel.path] = 1'b1;
    end
  end

  always_comb begin
    dpd_req = '0;
    dpd_req.bank = lut_bank[slot_sel.path];
    dpd_req.branch = lut_branch[slot_sel.path];
    dpd_req.bin = lut_bin[slot_sel.path];
    dpd_req.value = slot_data;
    unique case (slot_sel.id)
      REG_STRUCT_WRITE: begin
        dpd_req.op = DR_DPD_OP_STRUCT;
        dpd_req.bank = slot_data[8];
        dpd_req.structure.enable = slot_data[DR_MAX_BRANCHES-1:0];
        dpd_req.structure.sample_delay = sample_delay[slot_sel.path];
        dpd_req.structure.bin_delay = bin_delay[slot_sel.path];
        for (int k = 0; k < DR_MAX_BRANCHES; k++) begin
          dpd_req.structure.source[k] = dr_index_source_e'(source[slot_sel.path][k]);
        end
      end
      REG_DPD_COMMIT: begin
        dpd_req.op = DR_DPD_OP_COMMIT;
        dpd_req.bank = slot_data[0];
        dpd_req.at_strobe = slot_data[1];
      end
      default: dpd_req.op = DR_DPD_OP_LUT;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      act_state   <= ACT_ISSUE;
      act_refused <= 1'b0;
    end else if (slot_fire) begin
      act_state   <= ACT_ISSUE;
      act_refused <= 1'b0;
    end else if (act_response && (act_state == ACT_WAIT || act_handshake)) begin
      act_state   <= ACT_DONE;
      act_refused <= dpd_rsp[slot_sel.path].refused;
    end else if (act_handshake) begin
      act_state <= ACT_WAIT;
    end
  end

  // LUT address, structure and refusal registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lut_bin <= '0;
      lut_branch <= '0;
      lut_bank <= '0;
      sample_delay <= '0;
      bin_delay <= '0;
      source <= '0;
      refused <= '0;
    end else begin
      if (slot_fire) begin
        unique case (slot_sel.id)
          REG_LUT_ADDR: begin
            lut_bin[slot_sel.path] <= slot_data[DR_BIN_W-1:0];
            lut_branch[slot_sel.path] <= slot_data[10:8];
            lut_bank[slot_sel.path] <= slot_data[12];
          end
          REG_LUT_DATA: lut_bin[slot_sel.path] <= lut_bin[slot_sel.path] + 1'b1;
          REG_STRUCT_SAMPLE_DELAY: sample_delay[slot_sel.path] <= slot_data;
          REG_STRUCT_BIN_DELAY: bin_delay[slot_sel.path] <= slot_data;
          REG_STRUCT_SOURCE: source[slot_sel.path] <= slot_data[DR_MAX_BRANCHES*SOURCE_W-1:0];
          REG_DPD_REFUSED: refused[slot_sel.path] <= refused[slot_sel.path] & ~slot_data[2:0];
          default: ;
        endcase
      end
      // A refusal sets its bit after the clear of the same cycle
      if (act_response && dpd_rsp[slot_sel.path].refused) begin
        unique case (slot_sel.id)
          REG_LUT_DATA: refused[slot_sel.path][0] <= 1'b1;
          REG_STRUCT_WRITE: refused[slot_sel.path][1] <= 1'b1;
          default: refused[slot_sel.path][2] <= 1'b1;
        endcase
      end
    end
  end

  logic unused;
  assign unused = ^slot_sel.index;

`ifndef SYNTHESIS
  a_one_actuator_request :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(dpd_req_valid));

  a_actuator_response_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      |dpd_rsp_valid |-> act_slot && act_state != ACT_DONE);

  a_request_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      |(dpd_req_valid & ~dpd_req_ready) |=> $stable(
      dpd_req
  ) && $stable(
      dpd_req_valid
  ));
`endif

endmodule
