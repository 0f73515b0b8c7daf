rtl/adm/gtm_adm_hdrm.sv
rtl/adm/gtm_adm_count.sv
rtl/adm/gtm_adm_eval.sv
rtl/adm/gtm_adm.sv
