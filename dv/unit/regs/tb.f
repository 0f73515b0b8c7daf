rtl/common/gtm_pkg.sv
rtl/regs/gtm_regs_pkg.sv
rtl/common/gtm_clk_gate.sv
rtl/common/gtm_rf_1r1w.sv
rtl/regs/gtm_regs_cnt.sv
rtl/regs/gtm_regs_cfg.sv
rtl/regs/gtm_regs.sv
dv/unit/regs/tb_regs.sv
