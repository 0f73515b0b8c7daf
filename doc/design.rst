Garlic-TM design notes
======================

One instance joins a local 25/50/100 Gb/s port to a 100 Gb/s span port. The
two directions share no buffer and no flow-control state, so no pause cycle can
form through the block.

::

   local RX -> pfc rx (L) -> adm_l2s -> pool A -> sched (span TX) -> pfc tx (S) -> span TX
   span RX  -> pfc rx (S) -> adm_s2l -> pool B -> sched (local TX) -> pfc tx (L) -> local TX
                                  |        ^ refill
                                  +-> spill staging -> packer -> AXI4 -> HBM -> tracker -> unpacker

Everything runs on ``i_clk`` (400 MHz) with one synchronous active-low reset
``i_rst_n``. Shared widths and structures are in ``gtm_pkg``. RAMs, the clock
gate and FIFOs sit behind the wrappers in ``rtl/common``.

Unit interfaces
---------------

Inside the block a frame moves as ``gtm_beat_t`` beats: ``sof``, ``eof``, the
class ``cls`` on every beat, ``nbytes`` (bytes in the beat minus one, 63 except
at ``eof``), ``err`` (valid at ``eof``) and 512 bits of data. A frame starts at
byte 0 of a beat, so a beat is exactly one cell.

Receive to admission
  ``gtm_pfc`` delivers data frames only (no MAC control frames, no runts) with
  a valid strobe and no ready. A giant is cut at its 144th beat, which is sent
  with ``eof`` and ``err`` set. A frame that ended with the MAC error flag has
  ``err`` set at ``eof``. Admission has no backpressure either.

Admission to the pools and staging
  ``gtm_adm`` decides at SOF and forwards the whole frame to exactly one of:
  the pool's writer 0, the spill staging (``adm_s2l`` only) or nowhere (drop).
  Neither target waits. An errored frame is forwarded with ``err`` at ``eof``
  and the target discards it; admission does not charge it.

Pool writer 0 (ingress)
  One beat a cycle at most, never stalls. At ``eof`` the frame is appended to
  its class list once its last cell has left the write queue. If ``err`` is set
  the frame's cells are released and the class tail is unchanged.

Pool writer 1 (unpacker, pool B only)
  Valid/ready. A frame with ``err`` set is kept and later read with its flag,
  because it is an HBM-error frame that must be delivered flagged. When a
  writer-1 frame is appended, ``o_wr1_append`` pulses with its class and client
  bytes. The pool holds a per-class lock from a writer's SOF to the frame's
  append, and writer 1 waits while writer 0 holds the class. Writer 0 never
  finds its class held by writer 1 (the spill exit rule guarantees it), and an
  assertion checks that.

Pool occupancy
  ``o_class_ready[c]``: class ``c`` has at least one complete frame.
  ``o_class_cells[c]``: cells held by the class in its list and in a frame
  being written, excluding the pre-allocated empty tail. ``o_free_cells``:
  free cells. ``o_avail_cells`` (signed): free cells less the ingress
  reservation (``MAX_FRAME_CELLS`` less the cells already written, while a
  writer-0 frame is open) less ``i_ext_resv``. It is registered and reflects
  every event at least ``AVAIL_LAT`` cycles old.

Pool reader
  The scheduler hands a class on ``o_deq_valid``/``o_deq_class`` only when
  ``i_class_ready`` shows a complete frame of that class, and may hand the next
  class while the current frame is still being read. The pool streams the
  frame's cells in order on ``o_rd_valid``/``o_rd_beat``, issuing at most one
  read a cycle and only in cycles with ``i_rd_en`` high. Each read returns
  within ``POOL_RD_LAT`` cycles, so the scheduler keeps ``i_rd_en`` high only
  while its transmit FIFO has room for that many more beats. Cells are released
  as they are read.

Scheduler to admission
  ``o_charge`` pulses once per frame when its last cell has been read, with the
  class and the client bytes. ``adm_l2s`` credits ``ceil(bytes / 64)`` cells,
  ``adm_s2l`` credits ``8 + roundup8(bytes)``.

Scheduler to PFC insertion
  Valid/ready stream of beats. Once a frame has started, ``o_tx_valid`` stays
  high until its ``eof`` beat. PFC insertion switches sources only between
  frames.

Spill unit and admission
  ``o_room``: staging can take one more maximum frame. ``adm_s2l`` sets a
  class's spill bit only at a SOF, and a class's bit is visible on
  ``o_spill_mode`` at least one cycle before the first beat of the frame reaches
  the staging. ``o_ret`` returns the record charge of every frame appended to
  pool B (at its append) and of every frame dropped (``drop`` set, which also
  credits the class's use). ``adm_s2l`` clears a class's spill bit only when
  the charge it sent to the ring equals the charge returned and no frame of the
  class is between SOF and EOF toward the staging, tested in the same stage as
  the SOF steering decision.

Spill unit and pool B reservations
  ``o_pb_resv`` is the spill unit's reservation for outstanding refill reads,
  counted in cells, less the cells already written from them. Pool B subtracts
  it in ``o_avail_cells``.

PFC and the schedulers
  ``o_local_pause`` and ``o_span_pause`` are in class terms: a class is paused
  while any received priority that maps to it has a running timer. The map is
  the PCP map of the receive port of the direction that the paused transmit
  port carries (the span map for local TX, the local map for span TX). XOFF
  vectors from admission are translated the same way into priority enable bits
  (the local map for PFC sent on local TX, the span map for span TX).
