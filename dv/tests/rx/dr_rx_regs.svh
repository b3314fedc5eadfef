// Receive page of one path, as the register section lays it out
class dr_rx_regs;
  localparam bit [17:0] PAGE_BASE = 18'h0A000;
  localparam bit [17:0] PAGE_STRIDE = 18'h00100;

  localparam bit [11:0] RX_CTRL = 12'h000;
  localparam bit [11:0] RX_GUARD = 12'h004;
  localparam bit [11:0] RX_OFFSET = 12'h008;
  localparam bit [11:0] RX_CAR_CFG = 12'h010;
  localparam bit [11:0] RX_CAR_NCO = 12'h014;
  localparam bit [11:0] CAR_STRIDE = 12'h010;
  localparam bit [11:0] AGC_CTRL = 12'h050;
  localparam bit [11:0] AGC_HIGH = 12'h054;
  localparam bit [11:0] AGC_LOW = 12'h058;
  localparam bit [11:0] AGC_STEP = 12'h05C;
  localparam bit [11:0] RX_STATUS = 12'h080;
  localparam bit [11:0] RX_IRQ_STATUS = 12'h084;
  localparam bit [11:0] RX_IRQ_ENABLE = 12'h088;
  localparam bit [11:0] CNT_RX_OVERRANGE = 12'h0C0;
  localparam bit [11:0] CNT_RX_VALID_DROP = 12'h0C4;
  localparam bit [11:0] CNT_RX_ATTACK = 12'h0C8;
  localparam bit [11:0] CNT_RX_RELEASE = 12'h0CC;
  localparam bit [11:0] CNT_RX_OVERLOAD = 12'h0D0;
  localparam bit [11:0] CNT_RX_FIFO_DROP = 12'h0E0;
  localparam bit [11:0] CNT_RX_SAT = 12'h0F0;

  // RX_IRQ_STATUS bits
  localparam int unsigned IRQ_VALID_DROP = 0;
  localparam int unsigned IRQ_OVERLOAD = 1;
  localparam int unsigned IRQ_OVERRANGE = 2;
  localparam int unsigned IRQ_ATTACK = 3;
  localparam int unsigned IRQ_RELEASE = 4;
  localparam int unsigned IRQ_FIFO_DROP = 8;
  localparam int unsigned IRQ_SATURATION = 12;

  // RX_STATUS bits
  localparam int unsigned STATUS_OVERLOAD = 8;
  localparam int unsigned STATUS_EPOCH = 9;

  static function bit [17:0] address(int p, bit [11:0] offset);
    return PAGE_BASE + PAGE_STRIDE * p + 18'(offset);
  endfunction

  static function bit is_page(bit [17:0] addr);
    return addr >= PAGE_BASE && addr < PAGE_BASE + 8 * PAGE_STRIDE;
  endfunction

  // Register words of a whole receive setting, in page order
  static function void words(dr_rx_cfg_t cfg, output bit [11:0] offsets[$],
                             output bit [31:0] values[$]);
    offsets.delete();
    values.delete();
    offsets.push_back(RX_CTRL);
    values.push_back({
                     24'd0,
                     3'(cfg.ddc.nco_sync_path),
                     cfg.ddc.nco_sync_enable,
                     2'd0,
                     cfg.timing.continuous,
                     cfg.enable
                     });
    offsets.push_back(RX_GUARD);
    values.push_back({6'd0, cfg.timing.guard_rx_tx, 6'd0, cfg.timing.guard_tx_rx});
    offsets.push_back(RX_OFFSET);
    values.push_back({22'd0, cfg.timing.offset});
    for (int c = 0; c < DR_MAX_CARRIERS; c++) begin
      offsets.push_back(RX_CAR_CFG + CAR_STRIDE * c);
      values.push_back(
          {cfg.ddc.carrier[c].gain, 13'd0, cfg.ddc.carrier[c].rate, cfg.ddc.carrier[c].enable});
      offsets.push_back(RX_CAR_NCO + CAR_STRIDE * c);
      values.push_back(cfg.ddc.carrier[c].nco_step);
    end
    offsets.push_back(AGC_CTRL);
    values.push_back({
                     cfg.agc.analog_latency,
                     4'd0,
                     cfg.agc.block_log2,
                     2'd0,
                     cfg.agc.manual_code,
                     7'd0,
                     cfg.agc.manual
                     });
    offsets.push_back(AGC_HIGH);
    values.push_back(cfg.agc.high_threshold);
    offsets.push_back(AGC_LOW);
    values.push_back(cfg.agc.low_threshold);
    offsets.push_back(AGC_STEP);
    values.push_back(
        {8'd0, cfg.agc.quiet_blocks, 2'd0, cfg.agc.release_step, 2'd0, cfg.agc.attack_step});
  endfunction

  // A write into a shadow copy, as the page takes it
  static function void write(inout dr_rx_cfg_t cfg, input bit [11:0] offset, input bit [31:0] data);
    case (offset) inside
      RX_CTRL: begin
        cfg.enable = data[0];
        cfg.timing.continuous = data[1];
        cfg.ddc.nco_sync_enable = data[4];
        cfg.ddc.nco_sync_path = data[7:5];
      end
      RX_GUARD: begin
        cfg.timing.guard_tx_rx = data[9:0];
        cfg.timing.guard_rx_tx = data[25:16];
      end
      RX_OFFSET: cfg.timing.offset = data[9:0];
      [RX_CAR_CFG : RX_CAR_CFG + 3 * CAR_STRIDE + 4]: begin
        int c;
        c = (offset - RX_CAR_CFG) / CAR_STRIDE;
        if (offset[3:0] == RX_CAR_CFG[3:0]) begin
          cfg.ddc.carrier[c].enable = data[0];
          cfg.ddc.carrier[c].rate   = dr_rate_e'(data[2:1]);
          cfg.ddc.carrier[c].gain   = data[31:16];
        end else if (offset[3:0] == RX_CAR_NCO[3:0]) begin
          cfg.ddc.carrier[c].nco_step = data;
        end
      end
      AGC_CTRL: begin
        cfg.agc.manual = data[0];
        cfg.agc.manual_code = data[13:8];
        cfg.agc.block_log2 = data[19:16];
        cfg.agc.analog_latency = data[31:24];
      end
      AGC_HIGH:  cfg.agc.high_threshold = data;
      AGC_LOW:   cfg.agc.low_threshold = data;
      AGC_STEP: begin
        cfg.agc.attack_step  = data[5:0];
        cfg.agc.release_step = data[13:8];
        cfg.agc.quiet_blocks = data[23:16];
      end
      default:   ;
    endcase
  endfunction
endclass
