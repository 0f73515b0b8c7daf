rtl/common/gtm_pkg.sv
+incdir+dv/tb
dv/model/gtm_tb_pkg.sv
dv/bfm/gtm_axis_src.sv
dv/bfm/gtm_axis_sink.sv
dv/bfm/gtm_link_partner.sv
dv/bfm/gtm_apb_bfm.sv
dv/bfm/gtm_hbm_slave.sv
dv/model/gtm_ref_model.sv
dv/tb/tb_top.sv
dv/tb/tb_regs_header.c
dv/unit/ram/asap7_macros.sv
dv/gate/asap7_icg.sv
