// Register map decode shared by the dr_regs channels
package dr_regs_pkg;

  import dr_pkg::*;

  localparam int unsigned AXIL_ADDR_W = 18;
  localparam logic [3:0] ENGINE_BLOCK = 4'h9;
  localparam logic [3:0] RX_BLOCK = 4'hA;

  typedef enum logic [5:0] {
    REG_NONE,
    REG_ID,
    REG_BUILD,
    REG_CTRL,
    REG_STATUS,
    REG_IRQ_STATUS,
    REG_IRQ_ENABLE,
    REG_EVENT_STATUS,
    REG_PATH_ENABLE,
    REG_PAIR_CTRL,
    REG_FRAME_LENGTH,
    REG_PERIOD,
    REG_RAMP,
    REG_WIN_START,
    REG_WIN_STOP,
    REG_PATH_CTRL,
    REG_CAR_CFG,
    REG_CAR_NCO,
    REG_CFR_CFG,
    REG_CLIP_CFG,
    REG_TX_GAIN,
    REG_PROTECT_THRESHOLD,
    REG_METER_CFG,
    REG_PATH_STATUS,
    REG_PATH_CMD,
    REG_LUT_ADDR,
    REG_LUT_DATA,
    REG_STRUCT_SAMPLE_DELAY,
    REG_STRUCT_BIN_DELAY,
    REG_STRUCT_WRITE,
    REG_DPD_COMMIT,
    REG_DPD_REFUSED,
    REG_STRUCT_SOURCE,
    REG_COUNTER,
    REG_METER_AVG,
    REG_METER_PEAK,
    REG_ENGINE,
    REG_RX
  } reg_e;

  typedef struct packed {
    reg_e                 id;
    logic [DR_PATH_W-1:0] path;
    logic [3:0]           index;
  } reg_sel_t;

  function automatic reg_sel_t decode(input logic [AXIL_ADDR_W-1:0] addr, input logic [3:0] paths);
    reg_sel_t sel;
    logic [11:0] offset;
    logic [3:0] block;
    sel = '0;
    sel.id = REG_NONE;
    offset = addr[11:0];
    block = addr[15:12];
    if (addr[AXIL_ADDR_W-1:16] == 2'b01 && addr[1:0] == 2'b00) begin
      sel.id = REG_ENGINE;
    end else if (addr[AXIL_ADDR_W-1:16] == '0 && addr[1:0] == 2'b00) begin
      if (block == ENGINE_BLOCK) begin
        sel.id = REG_ENGINE;
      end else if (block == RX_BLOCK) begin
        sel.id = REG_RX;
      end else if (block == 4'd0) begin
        unique case (offset)
          12'h000: sel.id = REG_ID;
          12'h004: sel.id = REG_BUILD;
          12'h008: sel.id = REG_CTRL;
          12'h00C: sel.id = REG_STATUS;
          12'h010: sel.id = REG_IRQ_STATUS;
          12'h014: sel.id = REG_IRQ_ENABLE;
          12'h018: sel.id = REG_EVENT_STATUS;
          12'h01C: sel.id = REG_PATH_ENABLE;
          12'h020: sel.id = REG_PAIR_CTRL;
          12'h100: sel.id = REG_FRAME_LENGTH;
          12'h104: sel.id = REG_PERIOD;
          12'h108: sel.id = REG_RAMP;
          default: begin
            if (offset >= 12'h110 && offset <= 12'h12C) begin
              sel.id = offset[2] ? REG_WIN_STOP : REG_WIN_START;
              sel.index = 4'((offset - 12'h110) >> 3);
            end
          end
        endcase
      end else if (block <= paths) begin
        sel.path = DR_PATH_W'(block - 1'b1);
        unique case (offset)
          12'h000: sel.id = REG_PATH_CTRL;
          12'h050: sel.id = REG_CFR_CFG;
          12'h054: begin
            sel.id = REG_CFR_CFG;
            sel.index = 4'd1;
          end
          12'h058: sel.id = REG_CLIP_CFG;
          12'h060: sel.id = REG_TX_GAIN;
          12'h064: sel.id = REG_PROTECT_THRESHOLD;
          12'h068: sel.id = REG_METER_CFG;
          12'h080: sel.id = REG_PATH_STATUS;
          12'h084: sel.id = REG_PATH_CMD;
          12'h090: sel.id = REG_LUT_ADDR;
          12'h094: sel.id = REG_LUT_DATA;
          12'h098: sel.id = REG_STRUCT_SAMPLE_DELAY;
          12'h09C: sel.id = REG_STRUCT_BIN_DELAY;
          12'h0A0: sel.id = REG_STRUCT_WRITE;
          12'h0A4: sel.id = REG_DPD_COMMIT;
          12'h0A8: sel.id = REG_DPD_REFUSED;
          12'h0AC: sel.id = REG_STRUCT_SOURCE;
          12'h140: sel.id = REG_METER_AVG;
          12'h144: sel.id = REG_METER_PEAK;
          default: begin
            if (offset >= 12'h010 && offset <= 12'h044 && offset[3:0] == 4'h0) begin
              sel.id = REG_CAR_CFG;
              sel.index = 4'(offset[7:4] - 4'd1);
            end else if (offset >= 12'h010 && offset <= 12'h044 && offset[3:0] == 4'h4) begin
              sel.id = REG_CAR_NCO;
              sel.index = 4'(offset[7:4] - 4'd1);
            end else if (offset >= 12'h100 && offset <= 12'h124) begin
              sel.id = REG_COUNTER;
              sel.index = offset[5:2];
            end
          end
        endcase
      end
    end
    return sel;
  endfunction

  function automatic logic is_shadow(input reg_e id);
    return id inside {REG_PATH_ENABLE, REG_PAIR_CTRL, REG_FRAME_LENGTH, REG_PERIOD, REG_RAMP,
                      REG_WIN_START, REG_WIN_STOP, REG_PATH_CTRL, REG_CAR_CFG,
                      REG_CAR_NCO, REG_CFR_CFG, REG_CLIP_CFG, REG_TX_GAIN,
                      REG_PROTECT_THRESHOLD, REG_METER_CFG, REG_CTRL};
  endfunction

  function automatic logic is_actuator(input reg_e id);
    return id inside {REG_LUT_DATA, REG_STRUCT_WRITE, REG_DPD_COMMIT};
  endfunction

endpackage
