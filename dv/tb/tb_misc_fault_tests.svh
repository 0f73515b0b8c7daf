  // POOL A FILLED WITHOUT XOFF
  localparam int NO_RESERVE_FRAMES = 250;
  localparam int NO_RESERVE_BYTES = 1500;
  localparam int NO_RESERVE_PRIO = 3;
  localparam int NO_RESERVE_LIMIT = 1_000_000;  // cells, far above pool A, so no XOFF
  localparam int POOL_ROOM_CELLS = MAX_FRAME_CELLS + 1;  // room test with no beat in flight

  // Span TX holds one lossless class while the local switch sends it back to
  // back. Only the room test of admission can end its admission, which leaves
  // pool A between one frame below the room level and the room level, and every
  // later frame is an overrun drop. Pool A keeps no reserve for the spill unit,
  // whatever SPILL_CTRL holds.
  task automatic test_adm_l2s_no_reserve();
    int          cells = cells_of(NO_RESERVE_BYTES);
    logic [31:0] free_cells;
    logic [31:0] total;
    logic [31:0] xoff;
    logic [5:0]  status;
    longint      accepted;
    longint      overruns;
    start_test();
    set_span_km(0);
    set_pool_limit(DIR_L2S, NO_RESERVE_LIMIT);
    apb_sync();
    expect_value("SPILL_CTRL", REG_SPILL_CTRL, 32'h1);
    model.expect_overrun = 1'b1;

    send_pfc_wait(PORT_SPAN, 8'(1 << NO_RESERVE_PRIO), one_time(NO_RESERVE_PRIO, 65535));
    wait_cycles(50);
    for (int i = 0; i < NO_RESERVE_FRAMES; i++)
      u_local.queue_frame(new_frame(DIR_L2S, NO_RESERVE_BYTES, NO_RESERVE_PRIO));
    while (u_local.pending() > 0) wait_cycles(100);
    wait_cycles(200);

    // Fill level, counts and interrupt while the class is still held
    reg_read(REG_POOL_A_FREE, free_cells);
    reg_read(REG_L2S_TOTAL, total);
    reg_read(REG_XOFF, xoff);
    read_class_counter(CNT_ADM_BASE[DIR_L2S], NO_RESERVE_PRIO, accepted);
    read_class_counter(CNT_ADM_BASE[DIR_L2S] + CNT_OVERRUN_DROP, NO_RESERVE_PRIO, overruns);
    read_irq(status);
    $display("adm l2s no reserve: %0d frames of %0d cells accepted, %0d overrun drops, POOL_A_FREE %0d, L2S_TOTAL %0d, IRQ_STATUS %b",
             accepted, cells, overruns, free_cells[12:0], total, status);
    if (int'(free_cells[12:0]) > POOL_ROOM_CELLS - 1 || int'(free_cells[12:0]) < POOL_ROOM_CELLS - cells)
      tb_error($sformatf("POOL_A_FREE %0d after the flood, expected %0d to %0d", free_cells[12:0],
                         POOL_ROOM_CELLS - cells, POOL_ROOM_CELLS - 1));
    if (longint'(total) + longint'(free_cells[12:0]) != POOL_CELLS - NUM_CLASSES)
      tb_error($sformatf("L2S_TOTAL %0d and POOL_A_FREE %0d do not add up to %0d", total, free_cells[12:0],
                         POOL_CELLS - NUM_CLASSES));
    if (longint'(total) != accepted * cells)
      tb_error($sformatf("L2S_TOTAL %0d, expected %0d accepted frames of %0d cells", total, accepted, cells));
    if (accepted + overruns != NO_RESERVE_FRAMES)
      tb_error($sformatf("%0d accepted and %0d overrun drops of %0d frames", accepted, overruns, NO_RESERVE_FRAMES));
    if (overruns == 0) tb_error("pool A never ran out of room");
    if (xoff[7:0] != 0 || model.tx_pfc[PORT_LOCAL] != 0)
      tb_error($sformatf("l2s XOFF %b and %0d PFC frames on local TX, expected none", xoff[7:0],
                         model.tx_pfc[PORT_LOCAL]));
    if (status != 6'b000001) tb_error($sformatf("IRQ_STATUS %b, expected only l2s_overrun", status));
    if (irq !== 1'b0) tb_error("o_irq high with IRQ_ENABLE zero");
    irq_write(REG_IRQ_ENABLE, 32'h1, 1'b1);

    // Release: the accepted frames leave span TX once and in order
    send_pfc_wait(PORT_SPAN, 8'(1 << NO_RESERVE_PRIO), one_time(NO_RESERVE_PRIO, 0));
    drain(100_000);
    $display("adm l2s no reserve: %0d frames left span TX, %0d missing", model.tx_data[PORT_SPAN],
             model.overrun_drops[DIR_L2S][NO_RESERVE_PRIO]);
    if (model.overrun_drops[DIR_L2S][NO_RESERVE_PRIO] != overruns)
      tb_error($sformatf("%0d frames missing at span TX, L2S_OVERRUN_DROP is %0d",
                         model.overrun_drops[DIR_L2S][NO_RESERVE_PRIO], overruns));
    check_class_counters(1'b1);
    irq_write(REG_IRQ_STATUS, 32'h1, 1'b0);
    read_irq(status);
    if (status != 0) tb_error($sformatf("IRQ_STATUS %b after write one to clear", status));
    check_idle();
  endtask

  // IDLE AFTER SEGMENT DROPS
  localparam int SEG_IDLE_FRAMES = 300;
  localparam int SEG_IDLE_BYTES_LOW = 1000;  // about 190 KB a class, three segments' worth
  localparam int SEG_IDLE_CYCLES = 12_000;
  localparam int SEG_IDLE_REFILL = 448;
  localparam int SEG_IDLE_SPILL_LOW = 449;
  localparam int SEG_IDLE_SPILL_HIGH = 468;
  localparam logic [15:0] REG_HBM_BASE_LO = 16'h050C;
  localparam logic [15:0] REG_HBM_BASE_HI = 16'h0510;

  // The smallest ring area and pool B settings, every class held on local TX
  // while frames of every class arrive, so that some classes find no free
  // segment. Once the rings have drained and the block has been idle, the
  // spill unit is empty and its clock enable low, so the ring area can be
  // enlarged.
  task automatic test_deep_seg_drop_idle();
    logic [31:0] mode;
    logic [31:0] dummy;
    longint      drops = 0;
    longint      spilled_total = 0;
    longint      refilled_total = 0;
    deep_setup();
    reg_write(REG_SEG_COUNT, 32'(SEG_COUNT_LEAST));
    reg_write(REG_RESERVE_CELLS, 32'(RESERVE_CELLS_LEAST));
    model.cfg.spill.seg_count = SEG_CNT_W'(SEG_COUNT_LEAST);
    model.cfg.spill.reserve_cells = CELL_CNT_W'(RESERVE_CELLS_LEAST);
    for (int c = 0; c < NUM_CLASSES; c++) begin
      int spill = $urandom_range(SEG_IDLE_SPILL_LOW, SEG_IDLE_SPILL_HIGH);
      reg_write(16'h0540 + 16'(4 * c), 32'(SEG_IDLE_REFILL));
      reg_write(16'h0520 + 16'(4 * c), 32'(spill));
      model.cfg.spill.refill_cells[c] = CELL_CNT_W'(SEG_IDLE_REFILL);
      model.cfg.spill.spill_cells[c] = CELL_CNT_W'(spill);
    end
    apb_sync();
    model.expect_hbm_err = 1'b1;
    model.hbm_err_loose = 1'b1;
    model.tail_loss_ok = 1'b1;

    // Every class held while the frames arrive
    u_local.send_pfc(8'hFF, all_times(65535));
    wait_cycles(300);
    for (int i = 0; i < SEG_IDLE_FRAMES; i++)
      u_span.queue_frame(new_frame(DIR_S2L, $urandom_range(SEG_IDLE_BYTES_LOW, MAX_FRAME_BYTES),
                                   $urandom_range(NUM_PRIOS - 1)));
    while (u_span.pending() > 0) wait_cycles(200);
    wait_cycles(2000);
    u_local.send_pfc(8'hFF, all_times(0));
    drain(200_000);
    wait_cycles(SEG_IDLE_CYCLES);

    // Idle block: no spill bit, clock enable low, pool B empty
    reg_read(REG_SPILL_MODE, mode);
    if (mode[8:0] != 0) tb_error($sformatf("SPILL_MODE %h after %0d idle cycles, expected 0", mode, SEG_IDLE_CYCLES));
    expect_reg("POOL_B_FREE", REG_POOL_B_FREE, 32'h1FFF, 32'(POOL_CELLS - 2 * NUM_CLASSES));
    expect_reg("S2L_TOTAL", REG_L2S_TOTAL + 16'd4, 32'hFFFF_FFFF, 32'h0);

    // Every spilled frame refilled or dropped for want of a segment
    for (int c = 0; c < NUM_CLASSES; c++) begin
      longint spilled;
      longint refilled;
      longint dropped;
      read_class_counter(CNT_SPILL_FRAMES, c, spilled);
      read_class_counter(CNT_REFILL_FRAMES, c, refilled);
      read_class_counter(CNT_SEG_DROP_FRAMES, c, dropped);
      if (refilled != spilled - dropped)
        tb_error($sformatf("class %0d: %0d refilled, expected %0d spilled less %0d dropped", c, refilled, spilled,
                           dropped));
      spilled_total += spilled;
      refilled_total += refilled;
      drops += dropped;
    end
    print_hbm("deep seg drop idle");
    $display("deep seg drop idle: %0d frames spilled, %0d refilled, %0d dropped for want of a segment, %0d frames missing at local TX, %0d flagged, SPILL_MODE %h",
             spilled_total, refilled_total, drops, model.hbm_gap_frames, model.hbm_err_seen, mode);
    if (drops == 0) tb_error("no frame was dropped for want of a segment");
    if (drops != model.hbm_gap_frames)
      tb_error($sformatf("SEG_DROP_FRAMES is %0d, %0d frames missing", drops, model.hbm_gap_frames));
    if (model.hbm_err_seen != 0) tb_error($sformatf("%0d frames left with the error flag", model.hbm_err_seen));
    expect_irq(IRQ_SEG_DROP, 1'b1);
    expect_irq(IRQ_HBM_RD_ERR, 1'b0);
    expect_irq(IRQ_FRAMES_LOST, 1'b0);

    // The ring area takes writes again
    apb_expect(1'b1, REG_HBM_BASE_LO, 32'h0040_0000, 1'b0, dummy);
    apb_expect(1'b1, REG_HBM_BASE_HI, 32'h0000_0001, 1'b0, dummy);
    apb_expect(1'b1, REG_SEG_COUNT, 32'd1024, 1'b0, dummy);
    expect_value("HBM_BASE_LO", REG_HBM_BASE_LO, 32'h0040_0000);
    expect_value("HBM_BASE_HI", REG_HBM_BASE_HI, 32'h0000_0001);
    expect_value("SEG_COUNT", REG_SEG_COUNT, 32'd1024);
    check_idle();
  endtask

  initial begin
    known_tests.push_back("adm_l2s_no_reserve");
    known_tests.push_back("deep_seg_drop_idle");
  end

  initial begin
    wait (test_started);
    if (test_name == "adm_l2s_no_reserve") begin
      test_adm_l2s_no_reserve();
      report();
    end
  end

  initial begin
    wait (test_started);
    if (test_name == "deep_seg_drop_idle") begin
      test_deep_seg_drop_idle();
      report();
    end
  end
