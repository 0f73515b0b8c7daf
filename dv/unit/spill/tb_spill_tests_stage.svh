// Tests of record padding and segment release, included in tb_spill after the main tests.

  // RECORD PADDING
  // Every frame's tlast beat carries 0xA5 in the bytes past its count. The
  // records are built here from the frames as sent (header, client bytes,
  // zero bytes up to the next lane) and compared with the ring in the HBM
  // model lane by lane. Lengths 61 and 189 end on the first beat of a staging
  // word and 125 and 67 on the second.
  function automatic logic [63:0] ring_lane(input int stream_lane);
    int                    block;
    int                    lane;
    logic [HBM_ADDR_W-1:0] addr;
    logic [DATA_W-1:0]     beat;
    block = stream_lane / RECORD_LANES;
    lane = stream_lane % RECORD_LANES + 1;
    addr = cfg.hbm_base + HBM_ADDR_W'(block * BLOCK_BYTES + (lane / 8) * BEAT_BYTES);
    beat = u_hbm.peek(addr);
    return beat[(lane%8)*64+:64];
  endfunction

  function automatic logic [63:0] record_lane(input int id, input int index);
    logic [63:0] value;
    int          len;
    len = frames[id].len;
    if (index == 0) begin
      return record_header(frames[id].cls, len);
    end
    value = '0;
    for (int k = 0; k < 8; k++) begin
      int byte_index;
      byte_index = (index - 1) * 8 + k;
      if (byte_index < len) begin
        logic [DATA_W-1:0] data;
        data = beat_data(id, len, byte_index / BEAT_BYTES);
        value[k*8+:8] = data[(byte_index%BEAT_BYTES)*8+:8];
      end
    end
    return value;
  endfunction

  task automatic check_records(input int cls, output int pad_bytes, output int wrong_lanes);
    pad_bytes = 0;
    wrong_lanes = 0;
    foreach (pack_ids[cls][i]) begin
      int id;
      id = pack_ids[cls][i];
      for (int index = 0; index < record_lanes(frames[id].len); index++) begin
        logic [63:0] want;
        logic [63:0] seen;
        want = record_lane(id, index);
        seen = ring_lane(frames[id].rec_start + index);
        if (seen != want) begin
          wrong_lanes++;
          fail($sformatf("class %0d frame %0d (%0d bytes): record lane %0d holds %h, %h expected", cls, id,
                         frames[id].len, index, seen, want));
        end
      end
      pad_bytes += round8(frames[id].len) - frames[id].len;
    end
  endtask

  task automatic test_null_padding();
    int lens[4] = '{61, 125, 189, 67};
    int pad_bytes;
    int wrong_lanes;
    start();
    entry_mode[2] = 1;
    track_packing = 1'b1;
    null_fill = 8'hA5;
    hold_ring(2);
    foreach (lens[i]) begin
      push_frame(2, lens[i]);
    end
    wait_sent();
    wait_for_flush();
    if (seg_of_class[2].size() != 1 || !seg_of_class[2].exists(0)) begin
      fail("class 2 did not write its records to segment 0");
    end
    check_records(2, pad_bytes, wrong_lanes);
    if (wrong_lanes == 0) begin
      $display("%0d records match the frames, %0d padding bytes zero", pack_ids[2].size(), pad_bytes);
    end
    release_ring(2);
    finish_test();
  endtask

  // SEGMENT RELEASE IN AN IDLE UNIT
  // Class 0 fills its first segment to the last lane of block 255, the other
  // classes take the rest of the nine-segment area, and the later frames of
  // class 0 are dropped for want of a segment. Once the rings drain, class 0
  // keeps that segment as its newest until its next record takes another, so
  // nothing is pending that needs the clock. The next record of class 0 must
  // then release it.
  function automatic int free_segments();
    return int'(cfg.seg_count) - int'(u_dut.u_seg.fresh_r) + int'(u_dut.u_seg.stored)
           + int'(u_dut.u_seg.ready_valid_r);
  endfunction

  task automatic expect_idle_unit(input string step);
    int waited;
    waited = 0;
    while (clk_en) begin
      @(posedge clk);
      waited++;
      if (waited > 2000) begin
        fail($sformatf("%s: o_clk_en still high 2000 cycles after the rings drained (segment manager busy %b)",
                       step, u_dut.u_seg.o_busy));
      end
    end
    repeat (200) begin
      @(posedge clk);
      if (clk_en) begin
        fail($sformatf("%s: o_clk_en rose while idle", step));
      end
    end
    if (int'(seg_used) != NUM_CLASSES || free_segments() != int'(cfg.seg_count) - NUM_CLASSES) begin
      fail($sformatf("%s: %0d segments in use and %0d free of %0d, one held by each of the %0d classes expected",
                     step, seg_used, free_segments(), cfg.seg_count, NUM_CLASSES));
    end
    $display("%s: o_clk_en low %0d cycles after the drain, %0d segments in use, %0d free", step, waited,
             seg_used, free_segments());
  endtask

  task automatic test_seg_release_idle();
    start();
    cfg.seg_count <= SEG_CNT_W'(SEG_AREA_MIN);
    allow_loss = 1'b1;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      entry_mode[c] = 1;
      hold_ring(c);
    end

    // 6 x 1,153 + 1,018 = 7,936 record lanes, exactly one segment
    for (int i = 0; i < 6; i++) begin
      push_frame(0, MAX_FRAME_BYTES);
    end
    push_frame(0, 8136);
    wait_sent();
    wait_cycles(2000);
    for (int i = 0; i < 8; i++) begin
      for (int c = 1; c < NUM_CLASSES; c++) begin
        push_frame(c, MAX_FRAME_BYTES);
      end
    end
    push_frame(0, 1000);
    push_frame(0, 1000);
    wait_sent();
    wait_for_flush();
    if (seg_of_class[0].size() != 1) begin
      fail($sformatf("class 0 wrote to %0d segments, one expected", seg_of_class[0].size()));
    end
    if (drop_charge[0] != longint'(2 * charge_of(1000))) begin
      fail($sformatf("class 0 returned %0d bytes as dropped, its two last frames hold %0d", drop_charge[0],
                     2 * charge_of(1000)));
    end
    for (int c = 0; c < NUM_CLASSES; c++) begin
      release_ring(c);
    end
    wait_quiet(400_000);
    settle_losses();
    $display("%0d frames dropped for want of a segment", ev_seg_drop);
    expect_idle_unit("after the drops");

    // the next record of class 0 takes a new segment and frees the full one,
    // with local TX paused so that the frame cannot drain through
    hold_ring(0);
    push_frame(0, 1000);
    wait_sent();
    wait_for_flush();
    release_ring(0);
    wait_quiet(200_000);
    if (seg_of_class[0].size() != 2) begin
      fail($sformatf("class 0 wrote to %0d segments after its next record, two expected",
                     seg_of_class[0].size()));
    end
    expect_idle_unit("after the next record");
    if (lost_frames != ev_seg_drop) begin
      fail($sformatf("%0d frames lost for %0d seg_drop events", lost_frames, ev_seg_drop));
    end
    finish_test();
  endtask
