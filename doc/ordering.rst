Spill ordering models
---------------------

We model-check the spill ordering protocol with two small Murphi models in
``dv/murphi``, checked with rumur. ``make model`` builds and runs them outside
CI. Each model is run at the smallest size at which requests collide, and each
run must end within five minutes.

- ``spill_msg.m`` is the message model. It follows frames from admission
  through staging, the packer, HBM writes and their responses, refill reads,
  the tracker and the unpacker to pool B, with drain-through, flushes, the
  failed-write list and read errors. A message that a state does not expect is
  an error.
- ``spill_pipe.m`` is the pipeline model. It follows the ``adm_s2l`` steering
  stage cycle by cycle with the spill bits, the outstanding ring charges and
  their add and subtract pipelines, the two-cycle forwarding to pool B and the
  staging, and the per-class writer locks of pool B.

Both models check the same properties.

.. list-table::
   :header-rows: 1

   * - Property
     - Check
   * - Ownership
     - Writer 0 and writer 1 of pool B never hold one class at once, and writer
       0 never finds its class held by writer 1.
   * - Data
     - Every record the unpacker delivers is the one the packer placed there.
       Stale HBM contents are never read as a record.
   * - Exactly once
     - No frame is appended twice. Frames are lost only where a write or read
       error touched them.
   * - Order
     - Frames of a class are appended in arrival order across entry, refill,
       drain-through and exit.
   * - Spill mode
     - A class with a ring frame not yet appended keeps its spill bit, and the
       charge returned never passes the charge sent.
   * - Progress
     - From every state, all frames can be delivered and every class can leave
       spill mode (a rumur liveness property).

Message model
~~~~~~~~~~~~~

The model has two classes and three frames. A record is one or two units, and
a block holds two units, so a two-unit record can cross a block boundary. Each
class has three blocks, there are two read tags, three writes in flight and one
failed-write entry. A run has at most one errored frame, one failed write and
one read error response.

We had to decide these points.

- A unit stands for the lanes of a record. Block headers are not modelled as
  lanes. A block header passes once any write of that block has succeeded,
  which is also what a stale block of an earlier lap looks like.
- HBM contents are undefined until written, and a failed write leaves them
  unchanged. Any read of an unwritten unit is therefore caught.
- A flush may happen whenever a class's partial block holds records that are
  not yet in a queued write. This covers both flush rules of the deep path
  section.
- When a class is caught up, a staged frame may either drain through or be
  packed. Both must keep order.
- The exit test may run in any state, since every rule is atomic.
- Skip runs, the failed-write list and its removal at the last unit of a block
  follow the deep path section. The model carries switches for the three
  alternatives below.

Pipeline model
~~~~~~~~~~~~~~

The model has two classes and three frames of one or two beats. It follows the
timing of the admission section exactly: the spill bit is read and written in
the SOF stage, a spilled frame's charge is added in the cycle after its EOF, a
return is subtracted two cycles after it arrives, and beats reach pool B or the
staging two cycles after ``i_in``. The spill unit is abstract: at any cycle it
may take the oldest staged frame of a class into writer 1 (drain-through or
refill) and append it later, and ``o_ret`` follows one cycle after the append.
Ring order inside the unit is the message model's job.

Results
~~~~~~~

These are the results of ``make model`` on the development machine, with other
jobs running.

.. list-table::
   :header-rows: 1

   * - Configuration
     - States
     - Time
     - Result
   * - ``msg_spec`` (the first deep path specification, before the fixes;
       no longer a target, its failure is kept by a witness run)
     - 1,174,713
     - 179 s
     - Progress violated (finding 2)
   * - ``msg_fixed`` (fixes 2 and 3)
     - 1,717,135
     - 105 s
     - Pass
   * - ``msg_fixed_release`` (also frees a list entry at the end of its write)
     - 1,725,301
     - 70 s
     - Pass
   * - ``pipe_spec`` (admission section as written)
     - 20,509
     - 2 s
     - Pass
   * - ``pipe_four_frames`` (four frames)
     - 252,109
     - 25 s
     - Pass

``make model`` also runs witness configurations, each of which must fail with a
named property, so that every property is shown to be able to fail: the
drain-through rule of finding 1, the two halves of findings 2 and 3, the two
admission guards of finding 4, an exit test that ignores an open frame, a
writer 1 that ignores the writer 0 lock, and an unpacker without the
failed-write list (which reads stale data as a record).

Findings
~~~~~~~~

1. Drain-through must wait for writes in flight.

   - Case: a frame's record exactly fills a block, the block is written and
     its ``BRESP`` is outstanding, then a frame of the same class is staged.
     No committed data is unread, no read is outstanding and the partial block
     is empty.
   - Expected: the second frame is appended after the first.
   - Seen with "caught up" defined as no committed data unread: the second
     frame drains through first.
   - Resolution: the deep path section already defines caught up as the read
     position at the end of the packed data with no write pending. The model
     passes with that rule. Unit test ``drain_behind_write``.

2. A skip run that starts in a class's last block never ends.

   - Case: a class's newest block is bad (a read error, or its write failed).
     The unpacker skips from the first record header in it to the next good
     block's first record, but no later block exists until the class receives
     more frames.
   - Expected: the lost records' charge is returned and the class leaves spill
     mode after the traffic gap.
   - Seen: the charge stays outstanding, so ``adm_s2l`` keeps the spill bit and
     counts the lost bytes in the class's use until the class's next block is
     written.
   - Fix, built: a skip run also ends at the end of a burst whose end was the
     committed pointer when the read was issued. A committed pointer is always
     the end of a record, so the next read starts on a record header. The model
     passes with this fix. Unit tests ``skip_at_ring_end`` and
     ``rd_slverr_newest``.

3. Holding ``BREADY`` low while the failed-write list is full can deadlock.

   - Case: a write fails and fills the list. The failed block's last record
     ends in the next block, so the unpacker can finish that block only after
     the next block's write commits, and that write's ``BRESP`` waits for
     ``BREADY``. In the block this is four failed writes inside one jumbo
     record.
   - Expected: the ring continues (no error stops the ring).
   - Seen: no write commits again and every spilling class stops.
   - Fixes considered: hold ``BREADY`` low only for an error response that
     finds the list full (which needs ``BREADY`` to depend on ``BRESP``), or
     keep one failed block range per class, which needs no limit. The model
     passes with the first. The RTL builds the second (``BREADY`` is never
     held, see the deep path section), which the model does not include. Unit
     test ``wr_err_list_full``.

4. The admission exit test needs both of its guards, read strictly.

   - Case: a two-beat frame of a spilling class starts in the cycle its
     outstanding charge reaches zero, and the next frame of the class starts
     two cycles after its EOF.
   - Expected: the second frame goes to the staging.
   - Seen when the cycle of the EOF beat does not count as "between SOF and
     EOF", or without the "no EOF in cycle ``t-1``" guard: the spill bit is
     cleared while the first frame is still on its way to the staging, and the
     second frame reaches pool B first.
   - Resolution: none needed if "between SOF and EOF" includes the cycle of the
     EOF beat, which the admission section should say. This case belongs to the
     ``adm`` unit bench or the top-level tests.

What the models leave out
~~~~~~~~~~~~~~~~~~~~~~~~~

- Segments, their free list and segment exhaustion, block sequence numbers
  and their wrap at 256, and the previous-lane map.
- Refill limits, pool B reservations, the per-class guarantee, ``HOLD_CYCLES``
  and the four-cycle issue spacing. They only delay events, and every delay is
  already free in the message model.
- Drop returns for segment drops, lossy classes and admission drops.
- Reset and configuration changes.
- More classes, frames or blocks. The message model with four frames ran past
  five minutes and was cut back to three.
- In the pipeline model, the order of frames inside the spill unit.
