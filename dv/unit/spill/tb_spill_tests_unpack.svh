// Unpacker tests of failed record headers and bad blocks, included in tb_spill.

  // SLVERR ON THE LAST BEAT OF ONE READ
  // The model answers a whole burst with one response, so the bench changes
  // the response of the last beat once the third beat is on the bus.
  logic [HBM_ADDR_W-1:0] last_beat_err_addr = '0;
  bit                    last_beat_err_armed = 1'b0;

  always @(negedge clk) begin
    if (last_beat_err_armed && u_hbm.r_active && u_hbm.r_cur.addr == last_beat_err_addr
        && u_hbm.r_beat == 2 && u_hbm.o_rvalid) begin
      u_hbm.r_cur.resp = 2'b10;
      last_beat_err_armed = 1'b0;
    end
  end

  function automatic logic [HBM_ADDR_W-1:0] block_addr(input int block);
    return cfg.hbm_base + HBM_ADDR_W'(block) * HBM_ADDR_W'(BLOCK_BYTES);
  endfunction

  function automatic logic [HBM_ADDR_W-1:0] lane_addr(input int stream_lane);
    int lane;
    lane = stream_lane % RECORD_LANES + 1;
    return block_addr(stream_lane / RECORD_LANES) + HBM_ADDR_W'((lane / 8) * BEAT_BYTES);
  endfunction

  function automatic int block_lane(input int stream_lane);
    return stream_lane % RECORD_LANES + 1;
  endfunction

  // Holds class 0 in its ring with the packing model on
  task automatic hold_tracked_ring();
    start();
    entry_mode[0] = 1;
    allow_flag = 1'b1;
    allow_loss = 1'b1;
    track_packing = 1'b1;
    hold_ring(0);
  endtask

  task automatic expect_delivered_clean(input int index);
    int id;
    id = pack_ids[0][index];
    if (frames[id].state != F_APPENDED || frames[id].flagged) begin
      fail($sformatf("frame %0d (record %0d of the ring) not delivered clean", id, index));
    end
  endtask

  // FIRST RECORD HEADER OF A GOOD BLOCK FAILS
  // Blocks 0 to 2 hold one 240-byte record each. The next record runs into
  // block 4 up to lane 2 (or 30), so the record after it starts block 4's
  // records at lane 3 (or 31), the lane named by its first field. Its header
  // is then broken in HBM, by a check bit or by a good header of class 1. The
  // record is skipped to the first field of block 5, which is the start of
  // the following record, and nothing else is lost.
  task automatic test_first_hdr_fail(input bit at_lane31, input bit other_class);
    int                    id;
    int                    start_lane;
    int                    next_lane;
    int                    want_lane;
    logic [HBM_ADDR_W-1:0] addr;
    logic [DATA_W-1:0]     beat;
    logic [63:0]           header;
    string                 how;
    hold_tracked_ring();
    repeat (3) push_frame(0, 240);
    push_frame(0, at_lane31 ? 480 : 250);
    push_frame(0, at_lane31 ? 100 : 300);
    repeat (20) push_frame(0, random_len(60, 1500));
    wait_sent();
    wait_for_flush();
    check_block_headers(0);

    id = pack_ids[0][4];
    start_lane = frames[id].rec_start;
    next_lane = frames[pack_ids[0][5]].rec_start;
    want_lane = at_lane31 ? 31 : 3;
    if (start_lane / RECORD_LANES != 4 || block_lane(start_lane) != want_lane
        || first_lane(start_map(0, 4)) != want_lane || next_lane / RECORD_LANES != 5) begin
      fail($sformatf("record header at block %0d lane %0d, next at block %0d, block 4 lane %0d expected",
                     start_lane / RECORD_LANES, block_lane(start_lane), next_lane / RECORD_LANES, want_lane));
    end

    addr = lane_addr(start_lane);
    beat = u_hbm.peek(addr);
    header = beat[(block_lane(start_lane) % 8)*64+:64];
    if (header != record_header(0, frames[id].len)) begin
      fail($sformatf("record header %h in HBM, %h expected", header, record_header(0, frames[id].len)));
    end
    if (other_class) begin
      header = record_header(1, frames[id].len);
    end else begin
      header[62] = ~header[62];
    end
    if (record_header_ok(header, 0)) begin
      fail("the broken record header still passes for class 0");
    end
    beat[(block_lane(start_lane) % 8)*64+:64] = header;
    u_hbm.preload(addr, beat);
    how = other_class ? "class 1 header" : "check bit 62";
    $display("record header at block 4 lane %0d broken (%s), next record at block 5 lane %0d", want_lane, how,
             block_lane(next_lane));

    release_ring(0);
    wait_quiet(100_000);
    settle_losses();
    expect_error_outcome(0, 1, 8 * (next_lane - start_lane), 0);
    if (frames[id].state != F_LOST) begin
      fail($sformatf("frame %0d with the broken header was not the one lost", id));
    end
    expect_delivered_clean(3);
    expect_delivered_clean(5);
    finish_test(100_000);
  endtask

  // RECORD HEADER IN LANE 31 OF A BAD BLOCK
  // Block 3 holds a 232-byte record in lanes 1 to 30 and the header of a
  // 64-byte record in lane 31, whose bytes lie in lanes 1 to 8 of block 4.
  // The read of block 3 returns SLVERR on its last beat with the data intact.
  // Both records leave flagged with their own lengths.
  task automatic test_hdr_lane31_slverr();
    int id;
    hold_tracked_ring();
    repeat (3) push_frame(0, 240);
    push_frame(0, 232);
    push_frame(0, 64);
    repeat (10) push_frame(0, random_len(60, 600));
    wait_sent();
    wait_for_flush();
    check_block_headers(0);
    id = pack_ids[0][4];
    if (frames[id].rec_start != 3 * RECORD_LANES + 30) begin
      fail($sformatf("64-byte record at block %0d lane %0d, block 3 lane 31 expected",
                     frames[id].rec_start / RECORD_LANES, block_lane(frames[id].rec_start)));
    end
    last_beat_err_addr = block_addr(3);
    last_beat_err_armed = 1'b1;
    release_ring(0);
    wait_quiet(100_000);
    settle_losses();
    if (last_beat_err_armed || bad_block.size() != 1 || !bad_block.exists(3)) begin
      fail($sformatf("SLVERR not on the read of block 3 alone (%0d bad blocks)", bad_block.size()));
    end
    expect_error_outcome(2, 0, 0, 1);
    if (!frames[pack_ids[0][3]].flagged || !frames[id].flagged) begin
      fail("a record of block 3 left without the error flag");
    end
    expect_delivered_clean(2);
    expect_delivered_clean(5);
    finish_test(100_000);
  endtask
