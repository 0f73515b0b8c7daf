// Tests of record padding, included in tb_spill after the main tests.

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
