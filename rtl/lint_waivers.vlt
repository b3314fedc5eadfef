`verilator_config

// Assertions read rst_n in their disable clauses, which Verilator counts as a
// synchronous use of a net that also resets flops asynchronously
lint_off -rule SYNCASYNCNET

// The shared package holds constants for every unit and configuration, and a
// single build never uses all of them
lint_off -rule UNUSEDPARAM -file "*rtl/common/dr_pkg.sv"

// dr_delay reads rst_n only when built with RESET = 1
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/dr_delay.sv" -match "*rst_n*"

// The capture read types keep the specification's field name "reference",
// which Verilator only renames in its generated C++
lint_off -rule SYMRSVDWORD -file "*rtl/common/dr_pkg.sv" -match "*reference*"

// The DUC and DDC packages and the receive table hold the constants of their
// own unit, which a build of another sub-top (dr_path without the receive
// chain, dr_rx_path without the DUC) reads in but never uses
lint_off -rule UNUSEDPARAM -file "*rtl/duc/dr_duc_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/duc/dr_duc_tables_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/rx/dr_ddc_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/rx/dr_rx_tables_pkg.sv"
