dv/formal/sva/gtm_fifo_sva.sv
dv/formal/sva/gtm_adm_order_sva.sv
dv/formal/sva/gtm_cell_sva.sv
dv/formal/sva/gtm_formal_bind.sv
