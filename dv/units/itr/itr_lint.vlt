`verilator_config
// =============================================================================
// itr_lint.vlt : lint waivers for the sx_itr unit build
// =============================================================================

// sx_bdc is linted by its own unit, only its ports matter here
lint_off -file "*rtl/sx_bdc*.v"
lint_off -file "*rtl/include/sx_bdc.vh"

// Include files and tables hold constants for every unit
lint_off -rule UNUSEDPARAM -file "*rtl/include/*"
lint_off -rule UNUSEDPARAM -file "*rtl/tables/*"
