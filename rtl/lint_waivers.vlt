`verilator_config
// Reserved fields of the shared structures are carried to every unit, which
// reads only its own part.
lint_off -rule UNUSEDSIGNAL -file "*/rtl/top/gtm_top.sv" -match "*_unused*"
// The scheduler drops the epoch bit of the pool beat, which only pool B reads.
lint_off -rule UNUSEDSIGNAL -file "*rtl/sched/gtm_sched.sv" -match "*signal are not used: 'i_rd_beat'*"
