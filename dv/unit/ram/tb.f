+define+GTM_ASAP7
rtl/common/gtm_ram_sp_asap7.sv
rtl/common/gtm_ram_rf_asap7.sv
rtl/common/gtm_ram_sp.sv
rtl/common/gtm_rf_1r1w.sv
dv/unit/ram/asap7_macros.sv
dv/unit/ram/asap7_icg.sv
dv/unit/ram/tb_ram.sv
