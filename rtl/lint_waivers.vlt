// Lint waivers

`verilator_config

// Shared package
// The package holds constants for every unit and testbench, so the RTL never reads all of them.
lint_off -rule UNUSEDPARAM -file "*rtl/common/wr_pkg.sv"
// The macro tables are read only by builds that instantiate a RAM wrapper.
lint_off -rule UNUSEDPARAM -file "*rtl/common/sram/wr_sram_pkg.sv"

// Checkers
// The collision checker of wr_ram_2p and the two-port SRAM model count cycles from power-up, so their counters start from
// their declared values.
lint_off -rule PROCASSINIT -file "*rtl/common/wr_ram_2p_checker.sv" -match "*'cycles'*"
lint_off -rule PROCASSINIT -file "*cell_models/wr_sram_2p_model.sv" -match "*'cycles'*"

// The register testbench forces the saturating counters near full scale, which Verilator counts as a
// second writer.
lint_off -rule MULTIDRIVEN -file "*rtl/wr_regs/wr_regs.sv" -match "*_count'*"

// Kit cell models
// The SRAM models carry the names of the kit's macros and leave the unused test ports unread.
lint_off -rule DECLFILENAME -file "*cell_models/wr_sram_macros.sv"
lint_off -rule UNUSEDSIGNAL -file "*cell_models/wr_sram_*_model.sv" -match "*BIST*"
// Both ports of the dual-port model run on A_CLK, because the wrappers tie the two clocks together.
lint_off -rule UNUSEDSIGNAL -file "*cell_models/wr_sram_2p_model.sv" -match "*'B_CLK'*"

// Interfaces
// The tap bus carries the whole token, and only the frame buffer read in wr_ddc uses its bank.
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/wr_tap_if.sv" -match "*'token'[212]*"
// The lock flag travels with each symbol for observation, and frame sync does not need it.
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/wr_symbol_if.sv" -match "*'symbol'[8]*"
// The record writer counts payload beats itself, so it never reads the last-beat flag.
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/wr_payload_if.sv" -match "*'beat_last'*"
