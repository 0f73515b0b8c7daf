`verilator_config
// Reserved fields of the shared structures are carried to every unit, which
// reads only its own part.
lint_off -rule UNUSEDSIGNAL -file "*/rtl/top/gtm_top.sv" -match "*_unused*"
