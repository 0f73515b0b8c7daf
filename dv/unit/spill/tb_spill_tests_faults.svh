// Tests of the failed-write record, included in tb_spill after the main tests.

  // A partial block is flushed, then its rewrite with two more records fails,
  // so HBM keeps the earlier copy, whose header is good. The block is in the
  // failed-write list and its starts are known from the packer, so every
  // record with a byte in it leaves flagged and none is lost. With records of
  // 26 lanes the flushed block is block 1, and the records touching it are
  // the second and the third.
  task automatic test_wr_err_rewrite();
    int failed_block;
    int touching;
    start();
    entry_mode[0] = 1;
    allow_flag = 1'b1;
    allow_loss = 1'b1;
    track_packing = 1'b1;
    hold_ring(0);
    push_frame(0, 200);
    push_frame(0, 200);
    wait_sent();
    wait_for_flush();
    if (write_bursts == 0) begin
      fail("the partial block was not flushed");
    end
    failed_block = pack_lanes[0] / RECORD_LANES;
    bad_block[failed_block] = 1'b1;
    u_hbm.inject_write_error(1);
    push_frame(0, 200);
    push_frame(0, 200);
    wait_sent();
    wait_for_flush();
    if (ev_wr_err != 1) begin
      fail($sformatf("%0d wr_err events for the failed rewrite", ev_wr_err));
    end
    release_ring(0);
    wait_quiet(50_000);
    settle_losses();
    touching = frames_touching_bad_blocks(0);
    $display("failed rewrite of block %0d: %0d frames flagged, %0d lost, %0d touching the block",
             failed_block, flagged_frames, lost_frames, touching);
    if (failed_block != 1 || touching != 2) begin
      fail($sformatf("packing model puts the rewrite in block %0d with %0d records, block 1 and 2 expected",
                     failed_block, touching));
    end
    if (lost_frames != 0 || ev_lost != 0) begin
      fail($sformatf("%0d frames lost in %0d lost events, none expected", lost_frames, ev_lost));
    end
    if (flagged_frames != touching || ev_hbm_err != touching) begin
      fail($sformatf("%0d frames flagged and %0d hbm_err events, %0d expected", flagged_frames, ev_hbm_err,
                     touching));
    end
    finish_test(50_000);
  endtask
