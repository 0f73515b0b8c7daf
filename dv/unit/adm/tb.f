+incdir+dv/unit/adm
rtl/common/gtm_pkg.sv
rtl/adm/gtm_adm_hdrm.sv
rtl/adm/gtm_adm_count.sv
rtl/adm/gtm_adm_eval.sv
rtl/adm/gtm_adm.sv
dv/unit/adm/tb_adm_env.sv
dv/unit/adm/tb_adm.sv
