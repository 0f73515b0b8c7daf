rtl/sched/gtm_sched_arb.sv
rtl/sched/gtm_sched.sv
