rtl/common/gtm_pkg.sv
rtl/sched/gtm_sched_arb.sv
dv/unit/sched/tb_sched.sv
