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
- ``spill_pipe.m`` is the pipeline model. It follows one class cycle by cycle
  through the ``adm_s2l`` steering stage with its spill bit, epoch and
  outstanding ring charge, the two-cycle forwarding to pool B and the staging,
  the spill unit's drain-through, unpacker and join request, and pool B with
  both writers, the main and side tails, the append FIFO and the join.

Both models check the same properties.

.. list-table::
   :header-rows: 1

   * - Property
     - Check
   * - Ownership
     - Writer 0 and writer 1 of pool B never hold one tail at once, writer 0
       never finds its tail held by writer 1, and a join never falls inside a
       writer-1 frame.
   * - Data
     - Every record the unpacker delivers is the one the packer placed there.
       Stale HBM contents are never read as a record.
   * - Exactly once
     - No frame is appended twice. Frames are lost only where a write or read
       error touched them.
   * - Order
     - Frames of a class become visible to the reader in arrival order across
       entry, refill, drain-through, hand-over and re-entry.
   * - Spill mode
     - In the message model, a class with a ring frame not yet appended keeps
       its spill bit. In the pipeline model, writer 1 takes only frames of the
       epoch of the class list, and at most one hand-over is in progress. In
       both, the charge returned never passes the charge sent.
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
  follow the deep path section, and so does the bad block range a failed write
  widens when the list is full. A block in the range is bad whatever its
  header says. The range is retired by the same unpacked-burst rule as in the
  deep path section. The model carries switches for the alternatives below.

Pipeline model
~~~~~~~~~~~~~~

The model has one class and three frames of one or two beats, of which one
may end with the error flag and one may have an idle cycle between its beats.
It follows the admission notes cycle by cycle:

- the spill bit and the epoch are read and written in the SOF stage;
- ``i_spill_caught`` and ``i_pool_epoch`` are used one cycle late;
- a spilled frame's charge is added in the cycle after its EOF, and a return
  is subtracted two cycles after it arrives;
- beats reach pool B or the staging two cycles after ``i_in``.

The caught-up bit is registered in the spill unit, so admission sees the ring
two cycles late. ``o_pb_join`` and ``o_epoch`` are registered.

In every cycle the model may start a frame, fire the entry rule at its SOF,
end a frame with an error, pack the staged head frame, drain it through,
unpack the ring's head frame, offer a writer-1 beat, take a join and append
the head of the append FIFO. Writer 0 never waits. The ring is a queue of
frames, because ring order inside the unit is the message model's job.

A record carries no epoch, so the packer marks the epoch boundary in the
ring, and the unit gives each ring frame the epoch of the records past the
boundary, or its own epoch of the class before it. The
unpacker's writer-1 gate and the join request use that derived epoch, and the
boundary is retired once the pool's epoch equals that of the records past it.
The run starts with the last packed record of either epoch, because a
boundary rule that compares with the previous record (witness
``pipe_boundary_prev``) fails from a state in which that record is of the
other epoch, and that state is otherwise reached only after a full
hand-over.

We also tried a test that keeps writer 1 off a class while writer 0 holds
its main tail. The model reaches the same 399,090 states with and without it
and passes both ways, because staging holds a frame until its EOF. The design
leaves the test out and keeps the assertion.

Each case below is a rumur cover in the model, and a run fails if one of its
covers is never reached:

- a SOF of the class in the cycle of a join request;
- a hand-over while the frame that entered spill mode just before is still in
  admission's pipeline;
- the append of an older frame in the cycle of a side-run EOF (writer 0 and
  writer 1 share the write port, so their EOF beats never share a cycle);
- a join with a side-run frame open, which needs an idle cycle inside a frame
  on ``i_in``, so only ``pipe_spec`` has it;
- an errored side-run frame;
- re-entry before the join, as after a pause during the hand-over;
- an epoch boundary recorded in the ring;
- the idle clear.

Results
~~~~~~~

These are the results of ``make model`` on the development machine, with other
jobs running. Every witness run of the same ``make model`` found its
counterexample.

.. list-table::
   :header-rows: 1

   * - Configuration
     - States
     - Time
     - Result
   * - ``msg_spec`` (the message model without fixes 2 and 3, not a target
       of ``make model``, which keeps its failure in the witness
       ``msg_skip_to_next_block``)
     - 1,174,713
     - 179 s
     - Progress violated (finding 2)
   * - ``msg_fixed`` (fixes 2 and 3, failed write kept in the list)
     - 1,717,135
     - 52 s
     - Pass
   * - ``msg_fixed_range`` (the failed write widens the class's bad range)
     - 1,725,301
     - 93 s
     - Pass
   * - ``msg_fixed_release`` (also frees a list entry at the end of its write)
     - 1,725,301
     - 57 s
     - Pass
   * - ``pipe_spec`` (hand-over as written in the admission and deep path
       notes, with the epoch boundary, three frames)
     - 58,116
     - 25 s
     - Pass
   * - ``pipe_near`` (a hand-over may start in any state of the ring, three
       frames)
     - 49,138
     - 49 s
     - Pass
   * - ``pipe_four_frames`` (four frames, no idle cycle inside a frame; not
       in the default runs)
     - 399,090
     - 99 s
     - No error, with the side-run cover, which is unreachable without idle
       cycles, still in the configuration and so reported as a fail. The
       configuration leaves that cover out, and with it a run on the loaded
       machine went past 300 s

With one failed write the range behaves as a list entry freed at the end of
its write, which is why ``msg_fixed_range`` and ``msg_fixed_release`` reach
the same states.

``make model`` also runs witness configurations, each of which must fail with a
named property, so that every property is shown to be able to fail. The
witnesses are the drain-through rule of finding 1, the two halves of findings 2
and 3, the two idle-clear guards of finding 4, the join request of finding 5,
the writer-1 epoch gate, a hand-over that does not wait for the previous join,
the lock held to the append of finding 6, the boundary against the previous
record of finding 7 (``pipe_boundary_prev``), an exit test that ignores an open
frame, a writer 1 that ignores the writer 0 lock, and an unpacker without the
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
   - Fix, built: a failed write that finds the list full widens a bad block
     range of its class, and ``BREADY`` is never held (see the deep path
     section). The model carries it as ``FWL_FULL``. ``msg_fixed`` keeps the
     run's one failed write in the list, and ``msg_fixed_range`` gives the list
     no free entry, so that write goes to the range. Holding ``BREADY`` low
     only for an error response that finds the list full was the other fix
     considered. It needs ``BREADY`` to depend on ``BRESP`` and is not
     modelled. Unit test ``wr_err_list_full``.

4. The admission exit test needs both of its guards, read strictly.

   - Case: a two-beat frame of a spilling class starts in the cycle its
     outstanding charge reaches zero, and the next frame of the class starts
     two cycles after its EOF.
   - Expected: the second frame goes to the staging.
   - Seen when the cycle of the EOF beat does not count as "between SOF and
     EOF", or without the "no EOF in cycle ``t-1``" guard: the spill bit is
     cleared while the first frame is still on its way to the staging, and the
     second frame reaches pool B first.
   - Resolution: "between SOF and EOF" includes the cycle of the EOF beat, as
     the admission notes say. These guards belong to the idle clear.
     In the pipeline model with the hand-over, either missing guard shows as
     one writer of pool B finding the class's main tail held by the other.
     This case belongs to the ``adm`` unit bench or the top-level tests.

5. The join request must count a frame on the staging input.

   - Case: a frame of the class enters spill mode at its SOF, and the next
     frame of the class starts in the following cycle and hands the class over
     (the ring is empty, so it is caught up). Two cycles later the first
     frame's SOF beat is on the staging input while the spill unit already sees
     the new epoch.
   - Expected: the join waits for the first frame, which is of the older epoch.
   - Seen when the request counts only stored frames: the join is requested at
     once, the list epoch toggles, and the older frame is written on writer 1
     after the side run has joined, behind a newer frame.
   - Fix, in the deep path notes: the request counts a SOF beat on the staging
     input in the same cycle. Witness ``pipe_join_stored_only``. Directed test
     ``handover_after_entry``.

6. A tail must be held only to the EOF beat, not to the append.

   - Case: the last older frame's EOF beat is written on writer 1, the join
     follows while that frame still waits in the append FIFO, and the next
     writer-0 frame of the class starts on the merged main tail.
   - Expected: writer 0 writes its frame, which is appended after the older
     frame and the side run.
   - Seen with the lock held from SOF to append: one writer finds the main
     tail held by the other. With four frames it was writer 0 after a join,
     which cannot wait. With three it is writer 1 behind a writer-0 frame that
     has ended but is not yet appended, and a waiting writer 1 holds back
     every class.
   - Fix, in the design notes: a writer holds its tail from the SOF beat to
     the EOF beat. The append FIFO keeps the order of EOF beats, so the later
     frame is still appended after the earlier one. Witness
     ``pipe_lock_to_append``. Pool B also waits for that append before it
     takes the join (see the join rule below), so the RTL does not reach the
     case and only the model covers it. Directed test
     ``handover_join_before_append``.

7. The epoch boundary must be measured against the unit's own epoch.

   - Case: the ring's last record is of epoch 0 and the class is in epoch 1
     after a complete hand-over. A frame enters spill mode in epoch 1 and
     drains through. The next frame hands the class over (epoch 0) and goes
     to the side run, and the frame after it enters spill mode again in epoch
     0 and is packed while the drained frame is still on writer 1.
   - Expected: the packed frame waits for the join, behind the side run.
   - Seen with the boundary at the first record whose epoch differs from the
     previous record's: no boundary is recorded, the packed frame is taken
     for a frame of the unit's own epoch, and writer 1 writes it to the class
     list ahead of the side run.
   - Fix, in the deep path notes: the boundary is the first record whose
     epoch differs from the unit's own epoch of the class. Witness
     ``pipe_boundary_prev``. Directed test ``handover_epoch_no_record``.

8. A hand-over does not need the ring caught up.

   - Case: under steady load the ring is never caught up, so admission never
     hands the class over (seen in simulation, not in the models).
   - Question: does order depend on the caught-up bit?
   - Result: ``pipe_near`` lets admission see the bit set in every state,
     while drain-through keeps the exact condition, and passes. The bit only
     keeps the side run short, and the deep path notes set it while the ring
     is near.

Join after the last older append
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Pool B takes the join of class ``c`` only in a cycle in which no writer-1
frame of ``c`` has had its EOF beat and is still waiting in the append FIFO.
Without this test the join can come first. The spill unit raises the request
once writer 1 has taken the EOF beat of the last older frame, while the
append of that frame waits until both banks have written its cells, and bank
reads can hold those writes back. A cover run of the pool B hand-over
harness without the test reached a join in the cycle of that append at
step 7. Order never depended on it, because the join entry enters the append
FIFO behind the frame (finding 6), but without the test the state has one
more interleaving that no test reaches.

With the test, every older writer-1 frame of a class is appended before its
join, which the hand-over proof shows (``a_join_after_append``). Writer 1
starts no frame of a class between its join request and the join, so the
class's count of waiting writer-1 frames only falls once the request is
raised. A class whose count is not zero is passed over by the round robin,
as if it had no join pending, so it never holds up the joins of other
classes.

The bound of the join includes this wait. A frame is appended at most 24 cycles
after its EOF beat (``QUEUE_DEPTH x (AGE_LIMIT + 1)`` of the cell pool), and
that beat is taken before the request, so the count is zero at most 24
cycles after ``o_pb_join``. From then the round robin takes the join within
24 cycles, three for each of the eight classes. A join is therefore taken
at most 48 cycles after ``o_pb_join``, the figure of the deep path notes.

The pipeline model lets the join overtake the append, so it checks more
interleavings than the RTL has.

What the models leave out
~~~~~~~~~~~~~~~~~~~~~~~~~

- Segments, their free list and segment exhaustion, block sequence numbers
  and their wrap at 256, and the previous-lane map.
- Refill limits, pool B reservations, the per-class guarantee and the
  four-cycle issue spacing. They only delay events, and every delay is
  already free in the message model.
- Drop returns for segment drops, lossy classes and admission drops.
- Reset and configuration changes.
- More classes, frames or blocks. The message model runs with three frames,
  because with four it runs past five minutes. The pipeline model runs with
  three frames. Four frames without idle cycles are left out of the default runs (see
  the results), and only the witness of a hand-over that does not wait for the
  previous join uses them, because two hand-overs need four frames. The
  pipeline model has one class, so it does not show that other classes never
  wait for a class that is handing over. That follows from the writer-1 gate
  and the drain-through rule, which never hold a frame.
- Widening the bad range by a second failed write. The message model allows
  one write error, so ``msg_fixed_range`` sends that one to the range.
- The hand-over in the message model, which leaves spill mode by the charge
  test alone. The epoch boundary is checked only in the pipeline model, at
  frame granularity, so the start map kept for the boundary block, a bad block
  at the boundary and reads that stop inside a block are not model-checked.
- In the pipeline model, the order of frames inside the spill unit, the cells
  of pool B (the hop cell, its frame table entry and the reader) and the write
  port's arbitration beyond writer 0 first, the join second and writer 1 last.
  The side run is appended at the join entry, which is the fix of the design
  review's case of a side frame still in the append FIFO, but the case of an
  errored side frame open at the join has no frame table to break here.
- Refill limits and pool B room, so the counting of the side run in the
  refill limit and the reservation of the join cell are not model-checked,
  and neither is the join of several classes.
