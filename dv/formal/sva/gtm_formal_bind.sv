// Binds the concurrent forms of the formal properties into the design.
bind gtm_fifo gtm_fifo_sva #(
  .WIDTH (WIDTH),
  .DEPTH (DEPTH)
) u_fifo_sva (
  .i_clk        (i_clk),
  .i_rst_n      (i_rst_n),
  .i_push_valid (i_push_valid),
  .o_push_ready (o_push_ready),
  .i_push_data  (i_push_data),
  .o_pop_valid  (o_pop_valid),
  .i_pop_ready  (i_pop_ready),
  .o_pop_data   (o_pop_data),
  .o_count      (o_count)
);

bind gtm_adm gtm_adm_order_sva #(
  .DEEP (DEEP)
) u_adm_order_sva (
  .i_clk         (i_clk),
  .i_rst_n       (i_rst_n),
  .i_in_valid    (i_in_valid),
  .i_in_beat     (i_in_beat),
  .o_pool_valid  (o_pool_valid),
  .o_pool_beat   (o_pool_beat),
  .o_spill_valid (o_spill_valid),
  .o_spill_beat  (o_spill_beat),
  .i_spill_ret   (i_spill_ret),
  .o_spill_mode  (o_spill_mode),
  .i_pool_epoch  (i_pool_epoch),
  .o_spill_epoch (o_spill_epoch),
  .ring_r        (ring_r)
);

bind gtm_cell gtm_cell_sva #(
  .NUM_CELLS   (NUM_CELLS),
  .NUM_WRITERS (NUM_WRITERS),
  .FRAME_CELLS (FRAME_CELLS)
) u_cell_sva (
  .i_clk           (i_clk),
  .i_rst_n         (i_rst_n),
  .i_wr0_valid     (i_wr0_valid),
  .i_wr0_beat      (i_wr0_beat),
  .i_wr1_valid     (i_wr1_valid),
  .o_wr1_ready     (o_wr1_ready),
  .i_wr1_beat      (i_wr1_beat),
  .o_wr1_append    (o_wr1_append),
  .o_epoch         (o_epoch),
  .o_class_cells   (o_class_cells),
  .o_free_cells    (o_free_cells),
  .o_avail_cells   (o_avail_cells),
  .scrap_held      (scrap_held),
  .rd_rel_valid    (rd_rel_valid),
  .scrap_rel_valid (scrap_rel_valid),
  .append          (append),
  .append_cls      (pend_head.cls),
  .append_writer   (pend_head.writer),
  .i_join          (i_join),
  .wr_go           (wr_go),
  .wr_sel          (wr_sel),
  .wr_beat         (wr_beat),
  .wr_cell         (wr_cell),
  .push_go         (push_go),
  .push_cell       (push_cell),
  .rd_issue        (rd_issue),
  .rd_issue_cell   (rd_issue_cell),
  .rd_issue_class  (rd_issue_class),
  .join_go         (join_go),
  .join_class      (join_class),
  .join_pend_r     (join_pend_r)
);
