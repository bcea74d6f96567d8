`verilator_config

// Netlists keep no parameters. gfl_regs is synthesized with NUM_LANES 8, the
// value tb_top gives gfl_top, so the override in gfl_top has nothing to set.
lint_off -rule PINNOTFOUND -file "*rtl/gfl_top.v" -match "Parameter not found: 'NUM_LANES'"
