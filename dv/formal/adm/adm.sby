[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 5
cover: mode cover
cover: depth 24

[engines]
smtbmc bitwuzla

[script]
read_slang -DFORMAL gtm_pkg.sv gtm_adm_count.sv gtm_adm_eval.sv gtm_adm_hdrm.sv gtm_adm.sv fv_adm_order.sv --top fv_adm_order
prep -top fv_adm_order
flatten
opt
opt_clean -purge

[files]
../../../rtl/common/gtm_pkg.sv
../../../rtl/adm/gtm_adm_count.sv
../../../rtl/adm/gtm_adm_eval.sv
../../../rtl/adm/gtm_adm_hdrm.sv
../../../rtl/adm/gtm_adm.sv
fv_adm_order.sv
