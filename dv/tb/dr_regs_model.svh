// Register file model for the register, commit and reset tests
//
// It predicts the read value of every register whose content depends only on
// the AXI traffic (identity, RW shadows, W1P reading zero) and the response of
// every address. Status, interrupt and counter values depend on the transmit
// path, so their read mask is zero unless a test sets an expectation.
class dr_regs_model;
  int unsigned        paths;
  bit          [31:0] build_value;

  // The adaptation engine and the capture buffers answer
  bit                 adapt_built            = 1;
  bit                 capture_built          = 1;

  bit          [31:0] shadow[bit    [17:0]];

  function new(int unsigned paths, bit [31:0] build_value);
    this.paths = paths;
    this.build_value = build_value;
    dr_reg_map::build();
    reset();
  endfunction

  function void reset();
    shadow.delete();
    foreach (dr_reg_map::defs[i]) begin
      dr_reg_def_t def = dr_reg_map::defs[i];
      for (int p = 0; p < (def.per_path ? paths : 1); p++)
      for (int e = 0; e < def.count; e++) shadow[dr_reg_map::address(def.name, p, e)] = def.reset;
    end
  endfunction

  // Finds the register at an address, fails for unmapped addresses
  function bit decode(bit [17:0] addr, output dr_reg_def_t def, output int path,
                      output int element);
    bit [17:0] offset;
    path = 0;
    element = 0;
    if (addr[1:0] != 0) return 0;
    if (addr >= dr_reg_map::PATH_BASE && addr < dr_reg_map::ADAPT_BASE) begin
      path = (addr - dr_reg_map::PATH_BASE) / dr_reg_map::PATH_STRIDE;
      if (path >= paths) return 0;
      offset = (addr - dr_reg_map::PATH_BASE) % dr_reg_map::PATH_STRIDE;
    end else begin
      offset = addr;
    end
    foreach (dr_reg_map::defs[i]) begin
      dr_reg_def_t candidate = dr_reg_map::defs[i];
      if (candidate.per_path != (addr >= dr_reg_map::PATH_BASE && addr < dr_reg_map::ADAPT_BASE))
        continue;
      for (int e = 0; e < candidate.count; e++) begin
        if (candidate.offset + candidate.stride * e == offset) begin
          def = candidate;
          element = e;
          return 1;
        end
      end
    end
    return 0;
  endfunction

  // Buffer reads answer, buffer writes do not. Engine registers of a path
  // that the build does not have answer SLVERR.
  function bit [1:0] response(bit [17:0] addr, bit write = 0);
    dr_reg_def_t def;
    int path;
    int element;
    if (addr >= dr_reg_map::REF_BUFFER_BASE)
      return capture_built && !write && addr[1:0] == 0 ? 2'b00 : 2'b10;
    if (addr >= dr_reg_map::ADAPT_BASE && addr < dr_reg_map::ADAPT_BASE + 18'h1000) begin
      if (!adapt_built || !decode(addr, def, path, element)) return 2'b10;
      return def.stride == 18'h40 && element >= paths ? 2'b10 : 2'b00;
    end
    return decode(addr, def, path, element) ? 2'b00 : 2'b10;
  endfunction

  // Bits of a register that hold what is written. PATH_ENABLE and the path
  // bits of ADAPT_CTRL exist only for the paths that the build has, and a
  // PAIR_CTRL bit only for a pair whose odd path the build has.
  function bit [31:0] field_mask(dr_reg_def_t def);
    if (def.name == "PATH_ENABLE") return def.fields & ((32'h1 << paths) - 1);
    if (def.name == "PAIR_CTRL") return def.fields & ((32'h1 << (paths / 2)) - 1);
    if (def.name == "ADAPT_CTRL") return def.fields & (32'h1 | (((32'h1 << paths) - 1) << 8));
    return def.fields;
  endfunction

  // A write the design accepts with OKAY
  function void write(bit [17:0] addr, bit [31:0] data);
    dr_reg_def_t def;
    int path;
    int element;
    if (!decode(addr, def, path, element)) return;
    case (def.access)
      DR_ACCESS_RW: begin
        if (def.name == "CTRL") begin
          if (data[dr_reg_map::CTRL_COMMIT_ARM]) shadow[addr][dr_reg_map::CTRL_COMMIT_ARM] = 1;
        end else begin
          shadow[addr] = data & field_mask(def);
        end
      end
      default: ;
    endcase
  endfunction

  // The design applied the armed commit
  function void commit_applied();
    shadow[dr_reg_map::address("CTRL")][dr_reg_map::CTRL_COMMIT_ARM] = 0;
  endfunction

  // Expected read value and the bits of it that are predicted
  function void predict_read(bit [17:0] addr, output bit [31:0] expected, output bit [31:0] mask);
    dr_reg_def_t def;
    int path;
    int element;
    expected = 0;
    mask = 0;
    if (response(addr) != 2'b00) begin
      mask = '1;
      return;
    end
    if (!decode(addr, def, path, element)) return;
    case (def.access)
      DR_ACCESS_RW: begin
        // PATH_REF_GAIN reads the loop's reference gain, not the last write
        if (def.name == "PATH_REF_GAIN") return;
        expected = shadow[addr];
        mask = field_mask(def);
      end
      DR_ACCESS_W1P: begin
        mask = '1;
      end
      DR_ACCESS_RO: begin
        if (def.name == "ID") begin
          expected = dr_reg_map::ID_VALUE;
          mask = '1;
        end else if (def.name == "BUILD") begin
          expected = build_value;
          mask = '1;
        end
      end
      default: ;
    endcase
  endfunction
endclass
