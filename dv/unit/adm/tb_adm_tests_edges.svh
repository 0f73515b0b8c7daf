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

  // RESERVE WHILE SPILLING IS DISABLED
  // Class 2 enters spill mode through the reserve and keeps ring data, then
  // enable is cleared. Pool B sits at 300 free cells, between a maximum frame
  // and RESERVE_CELLS (314). In the cycle after a jumbo SOF the spill unit is
  // taken to claim the 169 cells that the RESERVE_CELLS floor allows it in the
  // window (a drain-through frame behind seven one-cell frames, two reads and
  // two cells of guarantee).
  task automatic t_reserve_off();
    int spill_claim;
    spill_claim = 151 + 16 + 2;
    base_cfg(50000000);
    cfg.lossless = 8'hEF;
    scfg.enable = 1'b1;
    scfg.reserve_cells = 13'd314;
    settle_cfg();
    for (int c = 0; c < NUM_CLASSES; c++) deq_en[c] = 1'b0;
    resv_check = 1'b1;

    // class 2 spills with its return held
    ret_hold[2] = 1'b1;
    ext_resv = pool_free - 300;
    wait_cycles(16);
    send(2, 300, 1'b0, 0);
    wait_idle();
    if (!spill_mode[2] || n_spilled[2] != 1) fail("reserve off: class 2 did not spill");
    scfg.enable = 1'b0;
    wait_cycles(4);

    // pool frames of other classes find no room while class 2 spills
    send(3, 9212, 1'b0, 0);
    tick();
    ext_resv += spill_claim;
    wait_idle();
    wait_cycles(40);
    ext_resv -= spill_claim;
    send(1, 60, 1'b0, 12);
    send(4, 60, 1'b0, 12);
    wait_idle();
    wait_cycles(20);
    if (n_overrun[3] != 1 || n_overrun[1] != 1 || n_lossy[4] != 1 || n_accept[3] != 0)
      fail($sformatf("reserve off: overruns %0d %0d and lossy drop %0d, expected 1 1 1",
                     n_overrun[3], n_overrun[1], n_lossy[4]));

    // no hand-over below the reserve, then one with room for its rise above it
    caught_drv[2] = 1'b1;
    wait_cycles(4);
    send(2, 200, 1'b0, 0);
    wait_idle();
    if (n_hand[2] != 0 || n_spilled[2] != 2 || !spill_mode[2])
      fail($sformatf("reserve off: %0d hand-overs below the reserve", n_hand[2]));
    ext_resv = pool_free - (314 + HANDOVER_CELLS + 8);
    wait_cycles(16);
    send(2, 200, 1'b0, 0);
    wait_idle();
    if (n_hand[2] != 1 || spill_mode[2])
      fail($sformatf("reserve off: %0d hand-overs above the reserve", n_hand[2]));

    // the hand-over has not joined, so the reserve still holds
    ext_resv = pool_free - 200;
    wait_cycles(16);
    send(3, 60, 1'b0, 0);
    wait_idle();
    wait_cycles(20);
    if (n_overrun[3] != 2 || n_accept[3] != 0)
      fail($sformatf("reserve off: class 3 accepted %0d before the join", n_accept[3]));

    // joined, nothing live: pool B fills to one maximum frame again
    join_lag = 2;
    wait_cycles(16);
    send(3, 60, 1'b0, 0);
    wait_idle();
    wait_cycles(20);
    if (n_accept[3] != 1 || n_overrun[3] != 2)
      fail($sformatf("reserve off: class 3 accepted %0d after the join, expected 1", n_accept[3]));
    $display("reserve off: overruns of classes 1 and 3 %0d and %0d, lossy drops %0d, hand-overs %0d",
             n_overrun[1], n_overrun[3], n_lossy[4], n_hand[2]);

    caught_drv[2] = 1'b0;
    join_lag = -1;
    ext_resv = 0;
    resv_check = 1'b0;
    drain();
  endtask

  // RAISED ENTRY LEVEL AFTER A HAND-OVER
  // Class 3 spills at 40 cells and refills to 20. After a hand-over it keeps
  // to pool B up to 40 + HANDOVER_CELLS cells, also below 20 cells while the
  // join is held, and falls back to 40 once it has joined below 20 cells. The
  // model decides every frame's target, so each step is checked per frame.
  function automatic int cells_of(int c);
    return class_cells[c];
  endfunction

  task automatic fill_class(int c, int cells);
    while (cells_of(c) < cells) begin
      send(c, 100, 1'b0, 1);
      wait_idle();
    end
  endtask

  task automatic t_raised_level();
    int spilled0;
    base_cfg(50000000);
    cfg.lossless = 8'hFF;
    scfg.enable = 1'b1;
    scfg.spill_cells[3] = 13'd40;
    scfg.refill_cells[3] = 13'd20;
    settle_cfg();
    deq_en[3] = 1'b0;
    ret_hold[3] = 1'b1;

    // entry at the normal level
    fill_class(3, 40);
    send(3, 100, 1'b0, 0);
    wait_idle();
    if (!spill_mode[3] || n_spilled[3] != 1)
      fail($sformatf("raised: class at %0d cells did not spill", cells_of(3)));

    // hand-over with the join held
    caught_drv[3] = 1'b1;
    deq_en[3] = 1'b1;
    while (cells_of(3) >= 40) tick();
    deq_en[3] = 1'b0;
    wait_cycles(8);
    send(3, 100, 1'b0, 0);
    wait_idle();
    if (n_hand[3] != 1 || spill_mode[3])
      fail($sformatf("raised: %0d hand-overs, spill %0b", n_hand[3], spill_mode[3]));

    // no entry between the two levels
    spilled0 = n_spilled[3];
    fill_class(3, 40 + HANDOVER_CELLS - 4);
    if (n_spilled[3] != spilled0 || spill_mode[3])
      fail($sformatf("raised: spilled again at %0d cells, below the raised level", cells_of(3)));

    // still raised below the refill level while the join is held
    deq_en[3] = 1'b1;
    while (cells_of(3) >= 10) tick();
    deq_en[3] = 1'b0;
    wait_cycles(8);
    fill_class(3, 60);
    if (n_spilled[3] != spilled0 || n_rearm[3] != 0)
      fail("raised: level dropped before the join");

    // entry at the raised level clears it
    fill_class(3, 40 + HANDOVER_CELLS);
    send(3, 100, 1'b0, 0);
    wait_idle();
    if (!spill_mode[3] || n_raised_spill[3] != 1)
      fail($sformatf("raised: no entry at %0d cells, %0d entries at the raised level", cells_of(3),
                     n_raised_spill[3]));

    // second hand-over, then the join and a fall below 20 cells re-arm 40
    deq_en[3] = 1'b1;
    while (cells_of(3) >= 30) tick();
    deq_en[3] = 1'b0;
    join_lag = 3;
    wait_cycles(8);
    send(3, 100, 1'b0, 0);
    wait_idle();
    if (n_hand[3] != 2 || spill_mode[3]) fail("raised: second hand-over not taken");
    wait_cycles(8);
    if (n_rearm[3] != 0) fail("raised: level dropped above the refill level");
    deq_en[3] = 1'b1;
    while (cells_of(3) >= 10) tick();
    deq_en[3] = 1'b0;
    wait_cycles(8);
    if (n_rearm[3] != 1) fail("raised: level not dropped after the join below the refill level");
    spilled0 = n_spilled[3];
    fill_class(3, 40);
    send(3, 100, 1'b0, 0);
    wait_idle();
    if (n_spilled[3] != spilled0 + 1 || !spill_mode[3])
      fail($sformatf("raised: no entry at %0d cells after the level dropped", cells_of(3)));
    $display("raised: %0d hand-overs, %0d entries at the raised level, %0d re-arms, %0d frames spilled",
             n_hand[3], n_raised_spill[3], n_rearm[3], n_spilled[3]);

    caught_drv[3] = 1'b0;
    join_lag = -1;
    scfg.spill_cells[3] = '1;
    drain();
  endtask

  // ONE HAND-OVER AT A TIME, WITH ROOM FOR ITS RISE
  // Classes 2 and 3 spill with their returns held. Class 2 hands over with its
  // join held, and class 3 may not hand over until that join. Class 3 then
  // needs RESERVE_CELLS + HANDOVER_CELLS + 1 free cells less reservations.
  task automatic t_handover_room();
    base_cfg(50000000);
    cfg.lossless = 8'hFF;
    scfg.enable = 1'b1;
    scfg.reserve_cells = 13'd100;
    settle_cfg();
    for (int c = 0; c < NUM_CLASSES; c++) deq_en[c] = 1'b0;
    ret_hold[2] = 1'b1;
    ret_hold[3] = 1'b1;

    // both classes enter spill mode
    scfg.spill_cells[2] = '0;
    scfg.spill_cells[3] = '0;
    wait_cycles(2);
    send(2, 300, 1'b0, 0);
    send(3, 300, 1'b0, 0);
    wait_idle();
    scfg.spill_cells[2] = '1;
    scfg.spill_cells[3] = '1;
    wait_cycles(5);
    if (!spill_mode[2] || !spill_mode[3]) fail("hand-over room: classes 2 and 3 not spilling");

    // class 2 hands over and its join is held, so class 3 waits
    caught_drv[2] = 1'b1;
    caught_drv[3] = 1'b1;
    wait_cycles(3);
    send(2, 200, 1'b0, 0);
    wait_idle();
    if (n_hand[2] != 1 || spill_mode[2]) fail("hand-over room: class 2 not handed over");
    send(3, 200, 1'b0, 0);
    send(3, 200, 1'b0, 20);
    wait_idle();
    if (n_hand[3] != 0 || !spill_mode[3])
      fail("hand-over room: class 3 handed over before the join of class 2");

    // joined, but room only for the frame, its join cell and the reserve
    join_lag = 3;
    ext_resv = pool_free - (100 + HANDOVER_CELLS - 20);
    wait_cycles(16);
    send(3, 200, 1'b0, 0);
    wait_idle();
    if (n_hand[3] != 0) fail("hand-over room: class 3 handed over without room for its rise");

    // room for the rise
    ext_resv = pool_free - (100 + HANDOVER_CELLS + 8);
    wait_cycles(16);
    send(3, 200, 1'b0, 0);
    wait_idle();
    if (n_hand[3] != 1 || spill_mode[3])
      fail("hand-over room: class 3 not handed over with room for its rise");
    $display("hand-over room: hand-overs of classes 2 and 3: %0d and %0d, frames spilled %0d and %0d",
             n_hand[2], n_hand[3], n_spilled[2], n_spilled[3]);

    caught_drv[2] = 1'b0;
    caught_drv[3] = 1'b0;
    join_lag = -1;
    ext_resv = 0;
    drain();
  endtask

  // POOL A KEEPS NO RESERVE
  // The spill settings are shared by both units, so adm_l2s sees enable set
  // and a reserve of 432 cells. With no dequeue and no XOFF, maximum frames of
  // one lossless class arrive back to back. Pool A is filled to one maximum
  // frame, so a frame is admitted while the free cells less one are at least
  // MAX_FRAME_CELLS, and every later frame is an overrun.
  task automatic t_no_reserve();
    int sent;
    int fit;
    int free_cells;
    sent = 40;
    base_cfg(1000000);
    scfg.enable = 1'b1;
    scfg.reserve_cells = 13'd432;
    settle_cfg();
    for (int c = 0; c < NUM_CLASSES; c++) deq_en[c] = 1'b0;
    fit = 0;
    free_cells = pool_size;
    while (free_cells - 1 >= MAX_FRAME_CELLS) begin
      fit++;
      free_cells -= MAX_FRAME_CELLS;
    end
    for (int i = 0; i < sent; i++) send(3, MAX_FRAME_BYTES, 1'b0, 0);
    wait_idle();
    wait_cycles(40);
    if (n_accept[3] != fit || n_overrun[3] != sent - fit)
      fail($sformatf("no reserve: class 3 accepted %0d and overran %0d, expected %0d and %0d",
                     n_accept[3], n_overrun[3], fit, sent - fit));
    $display("no reserve: %0d of %0d maximum frames admitted, %0d overruns, %0d cells left free",
             n_accept[3], sent, n_overrun[3], free_cells);
    drain();
  endtask
