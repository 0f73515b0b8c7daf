rtl/pfc/gtm_pfc_pkg.sv
rtl/pfc/gtm_pfc_quanta.sv
rtl/pfc/gtm_pfc_rx.sv
rtl/pfc/gtm_pfc_timers.sv
rtl/pfc/gtm_pfc_tx.sv
rtl/pfc/gtm_pfc.sv
