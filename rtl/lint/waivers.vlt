`verilator_config
// Shared include files declare every field; each module uses only a few of them.
lint_off -rule UNUSEDPARAM -file "*" -match "Parameter is not used: 'MCH_*'"
