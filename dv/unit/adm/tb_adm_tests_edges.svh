// Directed tests of admission boundaries, included in tb_adm_env after the main tests.

  // POOL ROOM AT EXACTLY ONE MAXIMUM FRAME
  // One-cell frames with long gaps, so no beat is in flight at a SOF and the
  // pool has room while avail - 1 >= MAX_FRAME_CELLS. Starting from avail
  // MAX_FRAME_CELLS + 6, exactly six frames fit and the seventh finds avail
  // MAX_FRAME_CELLS.
  task automatic t_room_edge();
    int sent;
    int fit;
    sent = 10;
    fit = 6;
    base_cfg(DEEP ? 50000000 : 100000);
    cfg.lossless = 8'h0F;
    settle_cfg();
    for (int c = 0; c < NUM_CLASSES; c++) deq_en[c] = 1'b0;

    // lossless class: the frames past the edge are overruns
    ext_resv = pool_size - (MAX_FRAME_CELLS + fit);
    wait_cycles(16);
    for (int i = 0; i < sent; i++) send(1, 60, 1'b0, 12);
    wait_idle();
    wait_cycles(40);
    if (n_accept[1] != fit || n_overrun[1] != sent - fit)
      fail($sformatf("room edge: class 1 accepted %0d and overran %0d, expected %0d and %0d",
                     n_accept[1], n_overrun[1], fit, sent - fit));

    // lossy class: the same edge gives tail drops
    ext_resv = pool_size - fit - (MAX_FRAME_CELLS + 2);
    wait_cycles(16);
    for (int i = 0; i < sent; i++) send(5, 60, 1'b0, 12);
    wait_idle();
    wait_cycles(40);
    if (n_accept[5] != 2 || n_lossy[5] != sent - 2)
      fail($sformatf("room edge: class 5 accepted %0d and dropped %0d, expected 2 and %0d",
                     n_accept[5], n_lossy[5], sent - 2));

    // a frame of several cells at the edge reserves a whole maximum frame
    ext_resv = pool_size - fit - 2 - (MAX_FRAME_CELLS + 1);
    wait_cycles(16);
    send(2, 9212, 1'b0, 12);
    send(2, 60, 1'b0, 12);
    wait_idle();
    wait_cycles(40);
    if (n_accept[2] != 1 || n_overrun[2] != 1)
      fail($sformatf("room edge: class 2 accepted %0d and overran %0d, expected 1 and 1",
                     n_accept[2], n_overrun[2]));
    $display("room edge: classes 1, 5 and 2 admitted %0d, %0d and %0d frames", n_accept[1],
             n_accept[5], n_accept[2]);
    ext_resv = 0;
    drain();
  endtask
