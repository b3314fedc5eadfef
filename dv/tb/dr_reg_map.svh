// Register map of the Darter-DFE interface specification, section Registers

typedef enum {
  DR_ACCESS_RW,
  DR_ACCESS_RO,
  DR_ACCESS_W1C,
  DR_ACCESS_W1P,
  DR_ACCESS_RC
} dr_access_e;

typedef struct {
  string              name;
  bit                 per_path;
  bit [17:0]          offset;
  int                 count;
  bit [17:0]          stride;
  dr_access_e access;
  bit                 shadowed;
  bit [31:0]          reset;
  bit [31:0]          fields;
  bit                 engine;
} dr_reg_def_t;

class dr_reg_map;
  localparam bit [17:0] PATH_BASE = 18'h01000;
  localparam bit [17:0] PATH_STRIDE = 18'h01000;
  localparam bit [17:0] ADAPT_BASE = 18'h09000;
  localparam bit [17:0] REF_BUFFER_BASE = 18'h10000;
  localparam bit [17:0] OBS_BUFFER_BASE = 18'h18000;
  localparam bit [31:0] ID_VALUE = 32'h44524645;

  // CTRL
  localparam int unsigned CTRL_COMMIT_ARM = 0;

  // STATUS
  localparam int unsigned STATUS_ARMED = 0;
  localparam int unsigned STATUS_TAKEN = 1;
  localparam int unsigned STATUS_SYNCED = 2;
  localparam int unsigned STATUS_EPOCH = 3;
  localparam int unsigned STATUS_BUILD_BUSY = 4;

  // IRQ_STATUS and IRQ_ENABLE
  localparam int unsigned IRQ_PROTECT = 0;
  localparam int unsigned IRQ_COMMIT_APPLIED = 8;
  localparam int unsigned IRQ_COMMIT_DEFERRED = 9;
  localparam int unsigned IRQ_TABLE_LATE = 10;
  localparam int unsigned IRQ_STROBE_MISMATCH = 11;
  localparam int unsigned IRQ_STROBE_MISSING = 12;
  localparam bit [31:0] IRQ_TRANSMIT_BITS = 32'h0000_1fff;
  localparam int unsigned IRQ_ENGINE = 16;
  localparam bit [31:0] IRQ_ENGINE_BITS = 32'h00ff_0000;

  // EVENT_STATUS
  localparam int unsigned EVENT_COMMIT_DEFERRED = 0;
  localparam int unsigned EVENT_TABLE_LATE = 1;
  localparam int unsigned EVENT_STROBE_MISMATCH = 2;
  localparam int unsigned EVENT_STROBE_MISSING = 3;

  // DPD_REFUSED
  localparam int unsigned REFUSED_LUT = 0;
  localparam int unsigned REFUSED_STRUCT = 1;
  localparam int unsigned REFUSED_COMMIT = 2;

  static dr_reg_def_t defs          [$];
  static int          index[string];

  static function void add(string name, bit per_path, bit [17:0] offset, dr_access_e access,
                           bit shadowed, bit [31:0] fields, bit [31:0] reset = 0, int count = 1,
                           bit [17:0] stride = 0);
    dr_reg_def_t def;
    def.name = name;
    def.per_path = per_path;
    def.offset = offset;
    def.count = count;
    def.stride = stride;
    def.access = access;
    def.shadowed = shadowed;
    def.reset = reset;
    def.fields = fields;
    index[name] = defs.size();
    defs.push_back(def);
  endfunction

  static function void build();
    if (defs.size() != 0) return;

    // Global control and status
    add("ID", 0, 18'h000, DR_ACCESS_RO, 0, 32'hffff_ffff, ID_VALUE);
    add("BUILD", 0, 18'h004, DR_ACCESS_RO, 0, 32'h0000_ffff);
    add("CTRL", 0, 18'h008, DR_ACCESS_RW, 0, 32'h0000_0001);
    add("STATUS", 0, 18'h00c, DR_ACCESS_RO, 0, 32'h0000_0fff);
    add("IRQ_STATUS", 0, 18'h010, DR_ACCESS_W1C, 0, IRQ_TRANSMIT_BITS | IRQ_ENGINE_BITS);
    add("IRQ_ENABLE", 0, 18'h014, DR_ACCESS_RW, 0, IRQ_TRANSMIT_BITS | IRQ_ENGINE_BITS);
    add("EVENT_STATUS", 0, 18'h018, DR_ACCESS_W1C, 0, 32'h0000_000f);
    add("PATH_ENABLE", 0, 18'h01c, DR_ACCESS_RW, 1, 32'h0000_00ff);
    add("PAIR_CTRL", 0, 18'h020, DR_ACCESS_RW, 1, 32'h0000_000f);

    // TDD window table
    add("TDD_FRAME_LENGTH", 0, 18'h100, DR_ACCESS_RW, 1, 32'h003f_ffff);
    add("TDD_PERIOD", 0, 18'h104, DR_ACCESS_RW, 1, 32'h003f_ffff);
    add("TDD_RAMP", 0, 18'h108, DR_ACCESS_RW, 1, 32'h0000_000f);
    add("WIN_START", 0, 18'h110, DR_ACCESS_RW, 1, 32'h803f_ffff, 0, 4, 18'h8);
    add("WIN_STOP", 0, 18'h114, DR_ACCESS_RW, 1, 32'h003f_ffff, 0, 4, 18'h8);

    // Path blocks
    add("PATH_CTRL", 1, 18'h000, DR_ACCESS_RW, 1, 32'h0000_00f7);
    add("CAR_CFG", 1, 18'h010, DR_ACCESS_RW, 1, 32'hffff_0007, 0, 4, 18'h10);
    add("CAR_NCO", 1, 18'h014, DR_ACCESS_RW, 1, 32'hffff_ffff, 0, 4, 18'h10);
    add("CFR1_CFG", 1, 18'h050, DR_ACCESS_RW, 1, 32'h003f_ffff);
    add("CFR2_CFG", 1, 18'h054, DR_ACCESS_RW, 1, 32'h003f_ffff);
    add("CLIP_CFG", 1, 18'h058, DR_ACCESS_RW, 1, 32'h0000_ffff);
    add("TX_GAIN", 1, 18'h060, DR_ACCESS_RW, 1, 32'hffff_ffff);
    add("PROTECT_THRESHOLD", 1, 18'h064, DR_ACCESS_RW, 1, 32'hffff_ffff);
    add("METER_CFG", 1, 18'h068, DR_ACCESS_RW, 1, 32'h0000_000f);
    add("PATH_STATUS", 1, 18'h080, DR_ACCESS_RO, 0, 32'h0000_01ff);
    add("PATH_CMD", 1, 18'h084, DR_ACCESS_W1P, 0, 32'h0000_0001);
    add("LUT_ADDR", 1, 18'h090, DR_ACCESS_RW, 0, 32'h0000_177f);
    add("LUT_DATA", 1, 18'h094, DR_ACCESS_W1P, 0, 32'hffff_ffff);
    add("STRUCT_SAMPLE_DELAY", 1, 18'h098, DR_ACCESS_RW, 0, 32'hffff_ffff);
    add("STRUCT_BIN_DELAY", 1, 18'h09c, DR_ACCESS_RW, 0, 32'hffff_ffff);
    add("STRUCT_WRITE", 1, 18'h0a0, DR_ACCESS_W1P, 0, 32'h0000_01ff);
    add("DPD_COMMIT", 1, 18'h0a4, DR_ACCESS_W1P, 0, 32'h0000_0003);
    add("DPD_REFUSED", 1, 18'h0a8, DR_ACCESS_W1C, 0, 32'h0000_0007);
    add("STRUCT_SOURCE", 1, 18'h0ac, DR_ACCESS_RW, 0, 32'h0000_ffff);
    add("CNT_UNDERFLOW", 1, 18'h100, DR_ACCESS_RC, 0, 32'hffff_ffff, 0, 4, 18'h4);
    add("CNT_COMBINER_SAT", 1, 18'h110, DR_ACCESS_RC, 0, 32'hffff_ffff);
    add("CNT_CFR_DROPPED", 1, 18'h114, DR_ACCESS_RC, 0, 32'hffff_ffff, 0, 2, 18'h4);
    add("CNT_DPD_SAT", 1, 18'h11c, DR_ACCESS_RC, 0, 32'hffff_ffff);
    add("CNT_TX_SAT", 1, 18'h120, DR_ACCESS_RC, 0, 32'hffff_ffff);
    add("CNT_PROTECT", 1, 18'h124, DR_ACCESS_RC, 0, 32'hffff_ffff);
    add("METER_AVG", 1, 18'h140, DR_ACCESS_RO, 0, 32'hffff_ffff);
    add("METER_PEAK", 1, 18'h144, DR_ACCESS_RC, 0, 32'hffff_ffff);

    build_engine();
  endfunction

  // Engine registers sit at absolute addresses, and a per-path one has one
  // element per path
  static function void add_engine(string name, bit [17:0] address, dr_access_e access,
                                  bit [31:0] fields, int count = 1, bit [17:0] stride = 0);
    add(name, 0, address, access, 0, fields, 0, count, stride);
    defs[$].engine = 1;
  endfunction

  static function void build_engine();
    add_engine("ADAPT_CTRL", 18'h09000, DR_ACCESS_RW, 32'h0000_ff01);
    add_engine("ADAPT_STATUS", 18'h09004, DR_ACCESS_RO, 32'h0000_ff7f);
    add_engine("ADAPT_STEP", 18'h09008, DR_ACCESS_RW, 32'hffff_ffff);
    add_engine("SOLVE_RHO", 18'h0900c, DR_ACCESS_RW, 32'hffff_ffff);
    add_engine("SOLVE_FLOOR", 18'h09010, DR_ACCESS_RW, 32'hffff_ffff);
    add_engine("CAP_LENGTH", 18'h09014, DR_ACCESS_RW, 32'h0000_000f);
    add_engine("CAP_TRIGGER", 18'h09018, DR_ACCESS_RW, 32'h003f_ffff);
    add_engine("CAP_LOOP_DELAY", 18'h0901c, DR_ACCESS_RW, 32'h0000_03ff);
    add_engine("CAP_POWER_FLOOR", 18'h09020, DR_ACCESS_RW, 32'hffff_ffff);
    add_engine("CAP_RETRIES", 18'h09024, DR_ACCESS_RW, 32'h0000_000f);
    add_engine("SWITCH_SETTLE", 18'h09028, DR_ACCESS_RW, 32'h0000_ffff);
    add_engine("NMSE_MARGIN", 18'h0902c, DR_ACCESS_RW, 32'hffff_ffff);
    add_engine("NMSE_CEILING", 18'h09030, DR_ACCESS_RW, 32'hffff_ffff);
    add_engine("NMSE_TARGET", 18'h09034, DR_ACCESS_RW, 32'hffff_ffff);
    add_engine("CONVERGE_COUNT", 18'h09038, DR_ACCESS_RW, 32'h0000_00ff);
    add_engine("TRACK_INTERVAL", 18'h0903c, DR_ACCESS_RW, 32'hffff_ffff);
    add_engine("SOLVE_CYCLES", 18'h09040, DR_ACCESS_RO, 32'hffff_ffff);
    add_engine("ITER_CYCLES", 18'h09044, DR_ACCESS_RO, 32'hffff_ffff);
    add_engine("ADAPT_LAST_REJECT", 18'h09048, DR_ACCESS_RO, 32'h0000_0077);
    add_engine("CNT_EVENT", 18'h09080, DR_ACCESS_RC, 32'hffff_ffff, 8, 18'h4);
    add_engine("ADAPT_BRANCH", 18'h09100, DR_ACCESS_RW, 32'h0000_00ff, 8, 18'h40);
    add_engine("ADAPT_SAMPLE_DELAY", 18'h09104, DR_ACCESS_RW, 32'hffff_ffff, 8, 18'h40);
    add_engine("ADAPT_BIN_DELAY", 18'h09108, DR_ACCESS_RW, 32'hffff_ffff, 8, 18'h40);
    add_engine("ADAPT_ORDER", 18'h0910c, DR_ACCESS_RW, 32'hffff_ffff, 8, 18'h40);
    add_engine("PATH_NMSE", 18'h09110, DR_ACCESS_RO, 32'hffff_ffff, 8, 18'h40);
    add_engine("PATH_REF_GAIN", 18'h09114, DR_ACCESS_RW, 32'hffff_ffff, 8, 18'h40);
    add_engine("PATH_ADAPT_STATUS", 18'h09118, DR_ACCESS_RO, 32'h0000_0007, 8, 18'h40);
    add_engine("CNT_ITER", 18'h0911c, DR_ACCESS_RC, 32'hffff_ffff, 8, 18'h40);
    add_engine("CNT_DIVERGE", 18'h09120, DR_ACCESS_RC, 32'hffff_ffff, 8, 18'h40);
    add_engine("CNT_CAP_REJECT", 18'h09124, DR_ACCESS_RC, 32'hffff_ffff, 8, 18'h40);
    add_engine("CNT_SOLVE_FAIL", 18'h09128, DR_ACCESS_RC, 32'hffff_ffff, 8, 18'h40);
    add_engine("COEFF_ADDR", 18'h09400, DR_ACCESS_RW, 32'h0000_071f);
    add_engine("COEFF_RE", 18'h09404, DR_ACCESS_RW, 32'hffff_ffff);
    add_engine("COEFF_IM", 18'h09408, DR_ACCESS_RW, 32'hffff_ffff);
    add_engine("COEFF_LOAD", 18'h0940c, DR_ACCESS_W1P, 32'h0000_0003);
  endfunction

  static function dr_reg_def_t get(string name);
    build();
    if (!index.exists(name)) $fatal(1, "unknown register %s", name);
    return defs[index[name]];
  endfunction

  static function bit [17:0] address(string name, int path = 0, int element = 0);
    dr_reg_def_t def = get(name);
    bit [17:0] addr = def.offset + def.stride * element;
    if (element >= def.count) $fatal(1, "register %s has no element %0d", name, element);
    if (def.per_path) addr += PATH_BASE + PATH_STRIDE * path;
    return addr;
  endfunction

  // Value of BUILD for a configuration
  static function bit [31:0] build_value(int paths, int carriers, int generators, int branches);
    return {16'h0, 4'(branches), 4'(generators), 4'(carriers), 4'(paths)};
  endfunction
endclass
