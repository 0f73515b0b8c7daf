rtl/common/gtm_pkg.sv
rtl/common/gtm_ram_sp.sv
rtl/common/gtm_rf_1r1w.sv
rtl/common/gtm_fifo.sv
rtl/common/gtm_clk_gate.sv
rtl/pfc/gtm_pfc.sv
rtl/adm/gtm_adm.sv
rtl/cell/gtm_cell.sv
rtl/sched/gtm_sched.sv
rtl/spill/gtm_spill.sv
rtl/regs/gtm_regs.sv
rtl/top/gtm_top.sv
