// Build settings and receive-page layout shared by the register unit benches
package tb_unit_pkg;
  import dr_pkg::*;

  localparam logic [17:0] RX_PAGE_BASE = 18'h0A000;

  // Shadowed receive-page registers and the bits each one keeps
  localparam int RX_SHADOW_COUNT = 15;
  localparam logic [7:0] RX_SHADOW_OFFSETS[RX_SHADOW_COUNT] = '{
      8'h00,
      8'h04,
      8'h08,
      8'h10,
      8'h14,
      8'h20,
      8'h24,
      8'h30,
      8'h34,
      8'h40,
      8'h44,
      8'h50,
      8'h54,
      8'h58,
      8'h5C
  };
  localparam logic [31:0] RX_SHADOW_MASKS[RX_SHADOW_COUNT] = '{
      32'h0000_00F3,
      32'h03FF_03FF,
      32'h0000_03FF,
      32'hFFFF_0007,
      32'hFFFF_FFFF,
      32'hFFFF_0007,
      32'hFFFF_FFFF,
      32'hFFFF_0007,
      32'hFFFF_FFFF,
      32'hFFFF_0007,
      32'hFFFF_FFFF,
      32'hFF0F_3F01,
      32'hFFFF_FFFF,
      32'hFFFF_FFFF,
      32'h00FF_3F3F
  };

  // The product's units at a bench's own path count
  function automatic dr_cfg_t unit_cfg(int unsigned paths, bit rx_chains);
    dr_cfg_t value;
    value = DR_CFG_DEFAULT;
    value.paths = paths;
    value.rx_chains = rx_chains;
    return value;
  endfunction

  function automatic logic [17:0] rx_page(int p, logic [7:0] offset);
    return RX_PAGE_BASE + 18'(p * 'h100) + 18'(offset);
  endfunction

  // Zero for a register that is not shadowed
  function automatic logic [31:0] rx_field_mask(logic [7:0] offset);
    foreach (RX_SHADOW_OFFSETS[i]) if (RX_SHADOW_OFFSETS[i] == offset) return RX_SHADOW_MASKS[i];
    return 32'h0;
  endfunction
endpackage
