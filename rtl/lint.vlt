`verilator_config

// Shared packages hold the whole register map and every unit's sizes, and each build uses part of them
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/*"
