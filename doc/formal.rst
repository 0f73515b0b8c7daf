Formal proofs
-------------

We prove with SymbiYosys, at small sizes, the properties that simulation
misses most easily. These are proved:

- the spill ordering rule of ``adm_s2l``;
- one writer per tail in the cell pool;
- append progress in the cell pool with joins;
- one writer per tail across the hand-over of a class in pool B;
- occupancy and data order of the FIFO wrapper.

Cell conservation closes by k-induction only on the condition that every
write finds a ready cell, which is not proved, and is otherwise checked to a
bounded depth. The read order across a hand-over is checked only to a bounded
depth, below the reachable diameter.

``make formal`` runs every task of every ``.sby`` file one folder below
``dv/formal``, three at a time (``FORMAL_JOBS``), prints one line a proof
and fails on any proof that fails, is left undecided, errors or runs past
1,800 s (``FORMAL_TIMEOUT``).

Yosys reads the designs through ``read_slang``, which takes only immediate
assertions. Every property is therefore written twice, once as an immediate
assertion in the proof harness, with the little history it needs kept in
registers, and once as concurrent SVA in a checker module that is bound into
the design for simulation.

Note that ``read_slang`` defines ``SYNTHESIS``, which
hides every assertion the RTL keeps under ``ifndef SYNTHESIS``, its
``FORMAL`` branches included. The tasks listed below read the design with
``--no-synthesis-define`` instead, so those branches of ``gtm_cell``,
``gtm_cell_alloc``, ``gtm_cell_bank`` and ``gtm_cell_scrap`` are asserted
too. ``gtm_fifo`` keeps concurrent assertions there that ``read_slang``
cannot read, so these tasks read it through ``dv/formal/common/fv_fifo_rtl.sv``,
which defines ``SYNTHESIS`` around it alone. The FIFO has proofs of its own.

- ``cell_alloc``: the release, take and count checks of
  ``gtm_cell_alloc``, proved.
- ``cell_cell_conserve`` and ``cell_handover_conserve``: the conservation
  and ready-cell checks of ``gtm_cell``, the checks of both allocators, the
  read and push checks of both banks and the overflow check of the scrap
  record, bounded like the tasks.

The tasks with cut points remove the RTL's assertions, because a cut net
breaks them, and assert only what the harness states.

Spill ordering rule
~~~~~~~~~~~~~~~~~~~

The harness ``dv/formal/adm/fv_adm_order.sv`` drives one ``gtm_adm`` with
``DEEP`` set. It sends frames of one to three beats of two classes, with any
idle cycles between and inside frames, any last-beat byte count and any error
flag. The pool state, the spill settings, the enable and the staging room are
free inputs, so every steering and drop decision at SOF can happen.

The spill unit is modelled abstractly as one FIFO of frames per class, four
frames deep. A good frame enters it at its EOF on ``o_spill``. After any
delay the oldest frame leaves, either appended to pool B or dropped, and its
charge is returned on ``i_spill_ret`` in that cycle. One drop return may cover
the two oldest frames, as a skipped run of records does. The harness computes
each charge from the beats it sees, as ``8 + roundup8(L)``. A good frame on
``o_pool`` is appended to pool B at its EOF. The staging room given to the
unit counts every frame that may still reach the model, so the model never
overflows (this is asserted too).

The harness marks two frames in their payload: X is any frame, and Y is any
later frame of the same class. Since X and Y are chosen freely, a property
proved for them holds for every pair of frames of a class.

.. list-table::
   :header-rows: 1

   * - Property
     - Assertion
   * - Order: Y is never appended while X can still be appended
     - ``a_order``
   * - Exactly once: X and Y are each appended at most once, X is never
       appended after it was dropped, and until X is appended or dropped it is
       either in the unit or in the ring model
     - ``a_x_once``, ``a_y_once``, ``a_x_not_after_done``, ``a_inv_x_where``
   * - No ingress frame of a class is appended while the class has a frame in
       the ring model
     - ``a_ring_empty_on_append``
   * - Frames pass whole, on one path, two cycles after arrival, with class,
       byte count, error flag and mark unchanged
     - ``a_one_path``, ``a_beat_*``
   * - The spill bit is set with every beat sent to the staging
     - ``a_mode_with_beat``
   * - The outstanding ring charge equals the charges of the frames in the
       ring model, allowing for the add and subtract pipelines
     - ``a_ring_charge``
   * - Exit progress: a class with nothing at the ingress, in the unit or in
       the ring for two cycles has left spill mode
     - ``a_exit``

The proof is by k-induction (``smtbmc`` with bitwuzla, k = 5), so it is
unbounded at these sizes. One run by hand at five frames a class and frames of
up to four beats (``-G RING_DEPTH=5 -G MAX_BEATS=4`` on the ``read_slang``
line) also passed, in 5 min 42 s, which is too long for ``make formal``.

Induction needs the long-lived state tied together, because a frame may stay
open at the ingress for any number of idle cycles and a frame may stay in the
ring for ever. The ``a_inv_*`` assertions do this and are proved with
the rest. The main ones say that a pool frame in flight implies an empty
ring and a clear spill bit, that a clear spill bit implies an empty ring and a
zero charge, and where X and Y can be. A cover task (depth 24) shows that the
case the rule exists for is reached: X leaves through the ring, the class
leaves spill mode, and Y is then appended from the ingress.

A bounded model check of the same harness is not usable past about eight
cycles, because ``a_ring_charge`` compares sums built in different orders.
Induction needs only one step of that arithmetic.

What the proof leaves out:

- Classes 2 to 7. Their inputs are held at zero and their spill bits and
  charges are asserted to stay clear.
- Lossy classes. Every class is lossless, because a lossy drop at SOF takes
  the same path through the steering stage as a drop for lack of room, which
  the free room inputs already cover.
- Frames longer than three beats, and more than four frames a class in the
  ring.
- A reset of the unit alone. Reset may come in any cycle, but it clears the
  ring model together with the unit, as a reset of the whole instance does.
  The 10-cycle minimum reset length is not needed for the steering stage and
  is not assumed.
- The scheduler credit ``i_deq`` (held low) and everything behind ``o_use``,
  ``o_xoff`` and the thresholds, which do not reach the steering stage when
  every class is lossless.
- Returns out of ring order. The spill unit returns a segment drop when it
  packs the frame, which can be before an older frame of the class is
  appended. The exit test sums charges, so this cannot clear a bit early, but
  the model does not produce it.
- The pool append itself. The model appends an ingress frame at its EOF on
  ``o_pool`` and a ring frame at its return, while pool B appends after its
  write queue and returns one cycle after the append. Both differences make
  the real order safer, not weaker.

Planted faults
^^^^^^^^^^^^^^

Each of these one-line faults was applied to a copy of ``gtm_adm.sv``. The
proof task gave a counterexample from reset in the base case for every one.
We then ran each copy again as a bounded check with the ``a_inv_*``,
``a_beat_*``, ``a_one_path``, ``a_mode_with_beat`` and ``a_ring_charge``
assertions disabled, to see which ordering property the fault breaks.

.. list-table::
   :header-rows: 1

   * - Fault
     - First failing assertion
     - Ordering property broken (cycle)
   * - Exit test ignores a spilled EOF one stage on (``!spill_pend``)
     - ``a_mode_with_beat``
     - ``a_ring_empty_on_append`` (5)
   * - Exit test ignores an open spilled frame (``!spill_open``)
     - ``a_inv_spill_open``
     - ``a_order``, ``a_ring_empty_on_append`` (6)
   * - Exit test ignores a spilled SOF in the same cycle (``!spill_sof``)
     - ``a_inv_spill_open``
     - ``a_ring_empty_on_append`` (6)
   * - Steering ignores the spill bit once set
     - ``a_inv_pool_open``
     - ``a_order``, ``a_ring_empty_on_append`` (4)
   * - Charge rounding adds 7 instead of 8
     - ``a_ring_charge``
     - ``a_ring_empty_on_append`` (9)

Cell pool
~~~~~~~~~

The harness ``dv/formal/cell/fv_cell.sv`` drives one ``gtm_cell`` at 32
cells, four a class, with both writers and frames of at most four cells
(``FRAME_CELLS`` 4). Sixteen of the cells are the main and side tails of the
eight classes, so 16 are free after reset. Payloads and byte counts are fixed,
and the RAM model in ``dv/formal/cell`` stores only the narrow arrays, because
data never steers the pool. The environment follows the rules of the design
notes:

- Every frame runs from SOF to EOF on its writer. Writer 1 may change class
  at any beat, with at most one open frame a class, and holds an offered beat
  until it is taken.
- A writer-0 SOF needs four available cells, or eight when writer 1 took a
  SOF in the last two cycles. A writer-1 SOF needs eight. ``i_ext_resv``
  carries the rest of every open writer-1 frame, as the spill unit does.
- In the conserve, count and list tasks, a writer-0 SOF also needs four
  available cells besides those released in the last three cycles. The
  reason is given under conservation below.
- The spill exit rule: no writer-0 SOF of a class that has a writer-1 frame
  between its SOF and ``o_wr1_append``.
- No writer-1 SOF of a class while a writer-0 frame of that class is open.
  The pool has no class lock, so this rule comes from the environment. In
  the system it follows from spill mode and the epoch rule.
- The hand-over is tied off: ``i_join`` is held low and every beat carries
  epoch 0, so no frame goes to a side tail and no join is taken. The
  progress task is the exception. It takes ``i_join`` and the epoch of every
  ingress SOF as free inputs, with none of the rules of the spill unit, so
  side runs fill and join entries pass through the append FIFO.
- The reader dequeues any class with a complete frame and enables reads in
  any cycle. Reset may come in any cycle.

.. list-table::
   :header-rows: 1

   * - Property
     - Assertion
     - Task
   * - Conservation: free cells, cells waiting for release and every class's
       cells plus its two unwritten cells (main and side tail, or the next
       cell of the frame open on that tail) add up to the pool, the free count
       equals the two banks, no main tail is open on both writers, the 16
       unwritten cells are distinct, every allocation finds a ready cell, the
       free count never exceeds 16, no read meets a blocked bank, no write
       queue or scrap record overflows
     - ``a_conservation``, ``a_free_banks``, ``a_open_exclusive``,
       ``a_unwritten_distinct``, ``a_alloc_ready``, ``a_free_bound``,
       ``a_read_allowed``, ``a_queue_room``, ``a_scrap_room``
     - ``cell_cell_conserve``
   * - Writer state agrees with the pool: open flags and class, the cell
       count of the open ingress frame and its scrap record, busy writer-1
       frames, and class counts that cover the open frames
     - ``a_inv_wr0_open``, ``a_inv_wr1_open``, ``a_inv_wr0_cells``,
       ``a_inv_scrap_frame``, ``a_inv_busy_open``, ``a_inv_open_cells``
     - ``cell_cell_conserve``
   * - The cell count and the free count alone (the first two above)
     - ``a_count``, ``a_count_banks``
     - ``cell_cell_count``
   * - One writer per tail from SOF to EOF beat: no class is open on both
       writers, the pool never has the main tail of a class open on both
       writers, no writer-1 SOF is taken while the pool has a writer-0 main
       frame of the class open, and no writer-0 main SOF is taken while the
       pool has a writer-1 frame of the class open
     - ``a_open_one_writer``, ``a_main_one_writer``, ``a_wr1_not_on_wr0``,
       ``a_wr0_not_on_wr1``
     - ``cell_cell_writer``
   * - The side state keeps its reset values under the tie-off (list epochs,
       side and run-head tails, run counts, side cells, join requests, hop
       marks, and no writer-0 side frame)
     - ``a_side_quiet``
     - conserve, count and writer
   * - Progress: every frame of either writer, and every join entry, is
       appended at most 24 cycles after its EOF or join, an entry leaves the
       append FIFO only by its append, and the append FIFO always has room
       for an EOF or a join
     - ``a_append_bound_wr0``, ``a_append_bound_wr1``, ``a_pop_is_append``,
       ``a_pend_room``
     - ``cell_cell_progress``

The bound of 24 cycles is ``QUEUE_DEPTH * (AGE_LIMIT + 1)`` of ``gtm_cell``.
The writer proof watches one class, given on a free input that stays fixed,
so it holds for every class.

With ``i_join`` low and one epoch, the side tails of this harness sit unused
at their reset cells in every task but progress, so conservation counts them
but never sees a side run move, and the writer proof never sees a side tail
held. The hand-over has a harness of its own, described below.

A writer holds a tail only from SOF to EOF beat, and a writer-1 frame may
start while a writer-0 frame of its class waits in the append FIFO, so no
property says that a class has frames of only one writer between SOF and
append. Note that ``a_wr1_not_on_wr0`` checks the pool's own open state
against an environment rule. With that rule removed, the pool lets writer 1
onto a main tail held by writer 0, and the task fails ``a_wr1_not_on_wr0`` at
step 2 as a bounded check.

Cut points
^^^^^^^^^^

The writer and progress tasks remove any assertion of the RTL and replace a
few nets with free values
(``cutpoint``). A cut only adds behaviour, so a property proved with it holds
for the design.

- Writer: the append condition ``pend_done``, ``wr1_room``, ``avail_r`` and
  the reader's head flags. Appends may then come in any cycle that has a
  waiting frame, and writer 1 is offered the port in any cycle without an
  ingress beat.
- Progress: the beat's cell ``wr_cell`` (so a beat may go to either bank),
  the reader's next cell, frame flag and command valid (so it may read any
  bank the bank does not block), ``wr1_room``, ``avail_r`` and the head
  flags.

The writer task also takes three facts of the append FIFO as assumptions,
each proved by another task:

- it has room for every EOF (``a_pend_room`` of the progress task);
- a frame of the watched class and writer leaves it only while one is
  waiting, and
- the frames of the watched class waiting in it are no more than its count.

The last two hold because the append FIFO is a ``gtm_fifo`` of 32 entries,
which ``fifo_fifo_depth32`` proves returns the words pushed, in order, and
never holds more than 32.

Induction
^^^^^^^^^

Both proofs close by k-induction with k = 1. The assertions are placed in
``always_comb`` blocks so that each one checks the current state. The
invariants are proved with the properties:

- Writer: the open flags of the pool match the harness, each writer's frames
  are its open frame plus those waiting in the append FIFO, and the busy
  count the environment keeps from ``o_wr1_append`` equals the frames of
  writer 1 plus a pending report. The side state is held by ``a_side_quiet``.
  The waiting frames are taken from the FIFO facts above, because counting
  them from the FIFO's stored words did not finish in 15 minutes.
- Progress: each bank queue holds at most seven entries, its head has waited
  at most ``AGE_LIMIT`` cycles, and its push count less its write count is
  its fill. Each waiting frame has an age, which is larger than that of the
  frame behind it and at least the number of frames from it to the tail. A
  frame with ``r`` cells still queued in a bank has age plus ``3r`` at most
  22 plus the wait of that bank's head, and a frame with no cells left in a
  bank has seen at most its age in writes since. A frame is therefore done
  by age 22, the frame ahead of it is older and left earlier, and it leaves
  by age 24. The append FIFO holds at most 24 frames.

The writer proof also needs ``a_side_quiet``. The progress proof does not,
because the age of a slot is set by a join's push as well as by an EOF, and
with ``i_join`` and the epochs free it closes at k = 1. A join pushes only in
a cycle without a beat of either writer, so pushes come at most one a cycle
and a join entry, which waits for the link of one hop cell, is bounded like a
one-cell frame.

Conservation
^^^^^^^^^^^^

Conservation is stated over every cell. A cell is in exactly one of these
places:

- free in its bank, in the bitmap or the ready queue of ``gtm_cell_alloc``,
- one of the 16 unwritten cells (main and side tail of each class, or the
  next cell of the frame open on that tail),
- read and on its way back (``rd_rel_valid``),
- waiting in the scrap record, or on its way back from it,
- held by a class: in its list, a side run, a write queue or an open frame.

``gtm_cell`` keeps, for checks only, the class of the last write to every
cell. Its check ``a_cell_places`` marks the first four places from the
allocators, the tails, the reader and the scrap record, fails if any cell is
marked twice, and compares the held cells of each class with that class's
count. ``a_issue_held`` requires every cell the reader issues to be held by
the class it is read for. Both are concurrent assertions in simulation. The
list task below asserts the same signals (``places_ok``, ``issue_held``)
from its harness. They are left out of the RTL's formal branch, because
``cell_cell_conserve`` at depth 7 did not finish its step 6 in 15 min with
them, against about 5 min without. Together with the free count they give
``a_conservation``, and they rule out a read of a class whose count is zero,
the state from which induction with the writer invariants alone fails its
step.

The induction harness is ``fv_cell`` with ``FV_LIST`` defined (the
``cell_cell_conserve`` environment, with the hand-over tied off). It keeps
these ghost values and states how the pool's state agrees with them:

- per class, the number of good EOFs, appends, dequeues and frame starts by
  the reader, modulo 64,
- per cell, the frame number and the place in the frame of its last write,
  and the bank push number of that write,
- per append FIFO slot, the frame number of the frame it carries.

.. list-table::
   :header-rows: 1

   * - Invariant
     - Assertions
   * - Link: the link word of a held cell (the newest write still in its
       bank queue, else the link RAM) names a held cell of its class, in the
       same frame at the next place, or after an EOF in the next frame at
       place 0, or the class's unwritten main cell when that frame has not
       started. The link the reader gets back for the cell it read last
       cycle obeys the same rule.
     - ``a_inv_link``, ``a_inv_rd1_link``
   * - Reader: the cell it holds and the cell it read last cycle are of the
       frame it started last in their class, the head of every class it is
       not reading is the first cell of the next frame or the unwritten cell,
       the commands queued per class equal dequeues less starts, the frame
       count equals appends less dequeues and the frames in its head, next
       and table slots, and it never issues a cell with a write still queued
     - ``a_inv_hold_cell``, ``a_inv_rd1_cell``, ``a_inv_head``,
       ``a_inv_commands``, ``a_inv_frames``, ``a_inv_reader_frames``,
       ``a_issue_written``
   * - Append FIFO: its list entries of a class carry consecutive frame
       numbers from the next one to append, their number is EOFs less
       appends, and every queued cell of a waiting frame was pushed before
       the EOF that made its entry, so a frame is never appended with a
       cell still queued
     - ``a_inv_waiting_slots``, ``a_inv_slot_frame``, ``a_inv_cell_push``,
       ``a_inv_pushed_before_eof``, ``a_inv_slot_kind``
   * - Open frames: the class tail is the first cell of an open frame, the
       scrap record's frame region holds the other cells taken by the open
       ingress frame, in order and distinct, its last entry being the next
       cell, and the harness's beat counts match the open flags
     - ``a_inv_wr0_first``, ``a_inv_wr1_first``, ``a_inv_scrap_held``,
       ``a_inv_scrap_next``, ``a_inv_scrap_pointers``, ``a_inv_wr1_count``
   * - Shapes: FIFO pointers and fills of the command queue, the append
       FIFO, both bank queues and both ready queues
     - ``a_inv_pend_pointers`` and unnamed checks beside it

The room in the append FIFO for every EOF is taken as an assumption in this
task, because ``cell_cell_progress`` proves it.

Allocator timing
""""""""""""""""

``a_alloc_ready`` requires every write to find a ready cell. A released cell
counts in ``o_avail_cells`` one cycle after its release but reaches a ready
queue four cycles after it (bitmap, summary, search, queue). With the
admission rule of the design notes alone (four available cells at a
writer-0 SOF), ``abc bmc3`` finds a trace of 18 cycles in which it fails
(task ``no_lag`` of ``dv/formal/cell/induction/ready.sby``, run by hand).
Four cells are available at the SOF, two of them in the ready queues and two
released by the reader and the scrap record in the cycle before. The SOF
and the next beat take the two ready cells and the third beat finds both
queues empty, one cycle before the released cells arrive.

At full size this cannot happen in the same way. Admission asks for
``MAX_FRAME_CELLS`` (144) available cells, and at two releases a cycle at most
six of them can be released cells still on their way to a ready queue. The
search refills each bank's ready queue at one cell a cycle, faster than the one
write a cycle takes them. The proof size shrinks the frame and keeps the lag,
so the conserve, count and list tasks admit an ingress frame only with
``FRAME_CELLS`` available besides the cells released in the last three cycles.
With that rule, ``a_alloc_ready`` alone passed a bounded check to depth 18
(task ``lag``, steps 0 to 17, ``abc bmc3``, 24 min, stopped by a time-out while
on step 18). ``gtm_cell`` accepts any ``FRAME_CELLS`` from 2, so a reduced pool
with an admission threshold near the lag is exposed to this. We propose that
``gtm_cell`` check ``FRAME_CELLS`` against the lag in its parameter assertion,
or that the pool count a release as available only once it is in a ready queue.
Neither is done here.

The allocator timing invariant that induction needs, relating the ready
queues, the search pipeline and the recent releases to the cells the open
frames may still take, is not written. The list task asserts
``a_alloc_ready`` (through the RTL's formal branch) and leaves it to
induction like the rest.

Result
""""""

The induction tasks are in ``dv/formal/cell/induction/list.sby`` and run by
hand (``sby -f list.sby list`` in that folder). They are not in
``make formal``, which only runs the ``.sby`` files one folder below
``dv/formal``, because ``list`` does not pass. Both are k-induction with
k = 2 (``smtbmc`` with bitwuzla). The times are wall times on the shared
machine at a load of about 20.

.. list-table::
   :header-rows: 1

   * - Task
     - Result
     - Time
   * - ``list``: every assertion of the conserve task and the list
       invariants
     - base case passes, the induction step fails on ``a_alloc_ready``
     - 13.5 min
   * - ``assumed``: the same, with ``a_alloc_ready`` and the allocators'
       take check turned into assumptions
     - base case passes, the induction step fails (see below)
     - 12.0 min

A counterexample to the induction step names only the assertions it breaks,
so the failure of ``list`` on ``a_alloc_ready`` does not show that the rest
is inductive. The ``assumed`` task turns that check into an assumption to
find out. Its ``chformal`` line names the two ready checks by source line
(``gtm_cell.sv`` and ``gtm_cell_alloc.sv``), so it must follow those files.
The link rule ties the last written cell of an open frame to the harness's
beat count, and the pool's cell count of the open ingress frame
(``wr0_cells_r``) is tied to the harness's. ``assumed`` fails the step on the
reader's return-slot rule (a table fetch returns only while the class has its
head slot and not its next slot), from a state in which a fetch is in flight
for a class whose slots do not allow it. The fetch in flight is not tied to
the class's slot and table counts (``fetch_valid_r``, ``fetch_class_r``,
``stored_r``). Conservation at four cells per class is therefore not proved
by induction. Both tasks pass the base case at depth 2 with every invariant
above. Every step failure found has been a missing tie between ghost and
pool state rather than a fault of the pool, except ``a_alloc_ready``, which
needs the allocator timing invariant.

About half of each run is spent reading the harness, whose per-cell and
per-slot loops unroll to a large netlist.

In ``make formal`` conservation stays a bounded check, with
``cell_cell_conserve`` to depth 7 with the RTL's formal checks,
``cell_cell_count`` to depth 8 and ``cell_handover_conserve`` to depth 8, all
far below the reachable diameter.

No RTL parameter shortens the reachable diameter at this size. The harness
runs the smallest pool ``gtm_cell`` accepts (``NUM_CELLS`` 32), the number
of classes is a package constant, and the sequence count width (``SEQ_W``
8, which gives a diameter of at least 256 cycles) and the queue depths are
fixed inside ``gtm_cell``. Induction does not depend on the diameter, which
is why the list task was built on invariants rather than a deeper bound.

With the writer invariants alone (``a_inv_*`` of the conserve task), the
induction step fails on ``a_conservation`` and ``a_unwritten_distinct`` from
a state in which the reader issues a cell of a class whose count is zero.
``abc pdr`` on the count task, run by hand for 6 min, proved one of three
assertions and reached frame 10 (RTL of 8a86aec).

With the hand-over, conservation is checked by ``cell_handover_conserve``,
which asserts the RTL's own formal checks in the hand-over harness with one
class carrying traffic, side runs filling and joins taken, to the depth given
in the results below. An induction with hand-overs would also need the side
runs, the hop cells and the join entries tied to the frame numbers, and is not
attempted.

Planted faults
^^^^^^^^^^^^^^

The three deliberate faults of the simulation checkers below were also run,
each in a copy of ``gtm_cell.sv``, against the task that covers them, as
bounded checks from reset.

.. list-table::
   :header-rows: 1

   * - Fault (deliberate, in a copy)
     - Task
     - First failing assertion (step)
   * - Writer 1 never waits for a class held by writer 0 (a class lock,
       which the RTL does not have)
     - ``cell_cell_writer``, depth 8
     - ``a_wr1_not_on_wr0`` (2)
   * - The free count misses the release of a scrapped cell
     - ``cell_cell_conserve``, depth 6
     - ``a_conservation``, ``a_free_banks`` (4)
   * - A frame is not appended while the reader issues a cell
     - ``cell_cell_progress``, depth 8
     - ``a_pop_is_append`` (3)

These faults ran on the RTL of 204e303, without the hand-over, and have
not been run on the RTL with it, where the first has no counterpart. With
only ``a_free_bound`` asserted, the second fault passed a check to depth 9.
On the RTL of 5edb109, with the hand-over, a harness that counts one tail a
class fails ``a_conservation`` at step 1.

Hand-over
^^^^^^^^^

The harness ``dv/formal/cell/fv_handover.sv`` drives the same ``gtm_cell`` as
``fv_cell`` (32 cells, both writers, frames of at most four cells) with the
hand-over inputs free: ``i_join``, the epoch of every writer-0 frame, writer-1
frames of the older epoch still arriving after the switch, and writer-0 side
frames. It keeps the three epochs of a class that the system keeps
(admission's, the spill unit's and the list epoch ``o_epoch``), and its
environment follows the admission and spill notes:

- A writer-0 SOF carries admission's epoch. It may toggle that epoch (a
  hand-over) only while admission's epoch equals the list epoch, and then
  needs one available cell more, for the join.
- A writer-0 SOF that is not a hand-over and is in the list epoch needs every
  writer-1 frame of that epoch appended. This is the idle clear of the spill
  bit, which needs the ring charge to be zero.
- Writer 1 starts a frame only in the list epoch and only while the spill
  unit's epoch equals it, so never between a join request and its join. Its
  beats carry the list epoch.
- ``i_join[c]`` is a single pulse, raised only while the spill unit's epoch
  differs from admission's and no writer-1 frame of the class is open or
  offered. The spill unit then takes admission's epoch.
- No writer-1 SOF of a class while a writer-0 frame of the class in the list
  epoch is open, because staging holds the spilled frame until then.
- Framing, room, handshakes and the reader are as in ``fv_cell``.

The environment compares with the current list epoch, where admission uses it
one cycle late, and allows a hand-over at any SOF, not only in spill mode.
Both only add behaviour.

Two frames of the watched class are marked. X is any frame on either writer,
and Y any frame of the class admitted after X. A writer-1 frame that starts
after X was admitted before X only while X is a writer-0 side frame whose run
has not joined, so such a frame is never taken as Y. Each marked frame is
followed by its first cell. It is read when the reader issues that cell, and
after the read the cell is watched until it is allocated again. Marked
writer-0 frames end without an error, because an errored ingress frame is
released unread. Other frames may be errored, including one open at a join.

.. list-table::
   :header-rows: 1

   * - Property
     - Assertion
     - Task
   * - Order: Y is never read before X
     - ``a_order``
     - ``cell_handover_order``
   * - Exactly once: after its read, the first cell of X or Y is not read
       again before it is allocated again, and X is read before Y
     - ``a_x_once``, ``a_y_once``, ``a_order``
     - ``cell_handover_order``
   * - List position: X is read as frame start number ``n`` of its class,
       where ``n`` good frames of the class are ahead of it in list order
     - ``a_x_position``
     - ``cell_handover_order``
   * - The side run is hidden: a side frame is read only after a join of its
       class that came after its SOF
     - ``a_side_hidden``, ``a_x_side_hidden``
     - ``cell_handover_order``
   * - One writer per tail with the join: no main tail is open on both
       writers, no SOF of either writer finds its main tail open on the other,
       a join never meets a frame open on its main tail, and a join is not
       requested again before it is taken
     - ``a_main_one_writer``, ``a_wr1_not_on_wr0``, ``a_wr0_not_on_wr1``,
       ``a_join_no_open``, ``a_join_once``
     - ``cell_handover_writer``, also asserted in ``cell_handover_order``
       and ``cell_handover_conserve``
   * - Join after the append: no join of a class while a writer-1 frame of
       that class has ended and is not yet appended
     - ``a_join_after_append``
     - ``cell_handover_writer``

List order is counted in the harness. A good frame that ends on the main tail
takes the next number of the main list at its EOF. A good side frame takes
the next number of its run, and the join adds the run behind the main list
as it stood. A frame open on the side tail at its join goes on as a main
frame and is numbered at its EOF, behind the run. The harness marks the
first cell of every frame when it is pushed and counts the frame starts the
reader issues in the class. ``a_x_position`` then asserts that X is read
after exactly ``n`` frame starts. Since X is any good frame, a frame lost,
read twice or read out of place ahead of X makes it fail.

Note that "exactly once" is still shown only as far as later reads go. Every
frame read is read once and at its place, and a frame is read whenever a
later frame is read, but no task shows that the last frame written is read
at all, because the reader is a free input that may stop.

The writer task is proved by k-induction (k = 2) with the cut points and the
append FIFO facts of ``cell_cell_writer``. Room in the append FIFO for every
EOF is one of these facts. ``cell_cell_progress`` proves it with ``i_join``
and the ingress epochs free, so it holds with joins. The invariants of the
task say that the pool's open flags match the harness, that the pool's side
flag of an open writer-0 frame is set exactly when that frame's epoch is not
the list epoch, that a join request is pending exactly while the spill unit's
epoch differs from the list epoch, that the spill unit's epoch equals the list
epoch whenever admission's does, that the open writer-0 frame carries
admission's epoch, and that the writer-1 frames of the class counted per epoch
add up to those between SOF and ``o_wr1_append``, with an open one in the list
epoch. For ``a_join_after_append`` the harness counts the watched class's
writer-1 frames in the append FIFO from its pushes and pops, under the FIFO
facts above, and ``a_wr1_wait`` says that pool B's own count of them, which
gates the join, equals it. The cut of ``pend_done`` lets an append come in
any cycle or wait for ever, so the proof does not rest on the 24-cycle append
bound. The RTL carries the concurrent form in ``gtm_cell``, which reads the
append FIFO's store itself rather than the count. The cover task reaches
``c_join_held`` at step 4, a requested join held back by a waiting writer-1
frame.

The order task is a bounded check to depth 10, steps 0 to 9 (``smtbmc`` with
bitwuzla), and carries only the watched class's traffic. The other classes
stay idle, to keep the unrolled model small. The cover task
``cell_handover_cover`` (depth 10) reaches ``c_side_read`` and ``c_run_read``
at step 9. X went through writer 1 before the switch, Y started the side
run, the join wrote the hop cell, and the reader took X and then Y behind
the hop cell. In ``c_run_read`` Y is a one-cell frame and the last frame of
the list, so the side run has been read whole. Depth 10 is therefore the
first depth that reaches a complete read of a side run after its join, and
the order task checks every property on every trace up to it. It also
reaches reads that come too early in shorter traces, which is where the
planted fault of the side flag below shows.

The task ``cell_handover_conserve`` reads the same harness with the RTL's
formal branches, with one class carrying traffic and no marked frames. It
asserts the conservation check of ``gtm_cell``, which counts side runs and
side tails, with the checks of the allocators, banks and scrap record and
the writer properties above, to depth 8. The cover ``c_join_run`` shows a
join that moves a side run as early as step 3, so these traces contain
joins and the cycles after them, but not the read of a side run, which
comes at step 9 at the earliest. A run to depth 10 by hand spent 3.4 min on
step 8 alone on a machine with a load of about 20.

The four tasks, run on the RTL of c4a6aeb on a machine with a load of 10
to 15, some of them side by side:

.. list-table::
   :header-rows: 1

   * - Proof
     - Result
     - Wall time
     - Processor time
   * - ``cell_handover_writer``
     - proved, k-induction with k = 2
     - 18 s
     - 13 s
   * - ``cell_handover_cover``
     - every cover reached, ``c_join_held`` at step 4
     - 270 s
     - 149 s
   * - ``cell_handover_order``
     - bounded, depth 10
     - 1,780 s (run at low priority)
     - 706 s
   * - ``cell_handover_conserve``
     - bounded, depth 8
     - 92 s
     - 88 s

Without the join test of 5cbee66 the order task took 799 s of processor
time on the same machine, so the test does not slow it down. Its wall time
depends on the load, and at low priority it came within 20 s of the 1,800 s
limit. ``cell_cell_progress``, whose joins are free, was proved in 614 s in
the same runs.

A run of the order task without ``a_x_position`` to depth 12 by hand (RTL of
cb24a3e) passed steps 0 to 8 in 6 min and then spent 15 min on step 9
without finishing it on a machine with a load of about 20, and was stopped.
``abc pdr`` on the order task ran for 6 min and reached frame 4 before it was
stopped.

k-induction of the order task was not attempted. It would need the same
invariant over every cell of the lists as conservation. The reachable
diameter of this harness is at least 256 cycles, for the reason given under
conservation, and the bound of the order task is far below it.

Planted faults
""""""""""""""

These are deliberate test bugs, each applied to a copy of ``gtm_cell.sv`` unless
the row names another file.

.. list-table::
   :header-rows: 1

   * - Fault (deliberate, in a copy)
     - Task
     - Result
   * - A writer-0 SOF goes to the side tail when its epoch equals the list
       epoch (``!=`` made ``==`` in ``wr0_side``)
     - ``cell_handover_writer``
     - Induction fails on ``a_wr0_side``. As a bounded check to depth 8,
       ``a_wr0_not_on_wr1`` fails at step 2.
   * - Side frames enter the append FIFO unmarked, so each is appended to
       the list at its own EOF (``side`` of the append entry tied low)
     - ``cell_handover_order``
     - ``a_x_side_hidden`` fails at step 6, where a side frame is read
       before any join of its class.
   * - The reader starts a frame of the class it has just finished at the
       old head, not at the link it has just read (``same_class`` bypass
       left out of ``start_cell``, in ``gtm_cell_reader.sv``)
     - ``cell_handover_order``
     - ``a_x_once`` fails at step 6. With ``a_x_once``, ``a_y_once`` and
       ``a_order`` removed, ``a_x_position`` fails at step 7.
   * - The join does not wait for the class's writer-1 appends (count test
       left out of ``join_ready``, in ``gtm_cell_join.sv``)
     - ``cell_handover_writer``
     - Induction fails on ``a_join_after_append``. As a bounded check to
       depth 10 it fails at step 4.

Bank allocator
^^^^^^^^^^^^^^

The harness ``dv/formal/cell/fv_cell_alloc.sv`` drives one
``gtm_cell_alloc`` of 16 cells with any takes of a ready cell and any releases
of held cells. It proves by k-induction (k = 6) that every cell is in exactly
one place (held outside, free in the bitmap, or once in the ready queue), that
the ready queue never hands out a held cell and that the free count is right.
The allocator's own checks are proved with them: no release of a cell that
is free or queued, no two releases of one cell, no take without a ready
cell, and a free count equal to the bitmap plus the queue. Two of them (two
releases of one cell, a take without a ready cell) restate assumptions of the
harness, so the proof adds nothing for those two.

FIFO wrapper
~~~~~~~~~~~~

The harness ``dv/formal/fifo/fv_fifo.sv`` drives ``gtm_fifo`` (4 bits wide)
with any pushes, pops and resets. It keeps a shadow count and follows one
freely chosen word with the number of words ahead of it.

- The count equals the shadow count, which never exceeds ``DEPTH``.
- ``o_push_ready`` is low exactly when full, and ``o_pop_valid`` is low
  exactly when empty, so the FIFO can neither overflow nor underflow.
- The chosen word leaves when the words ahead of it have left, with its data
  unchanged. Since the word is chosen freely, this is data order for all
  words.

It is proved with ``abc pdr`` at ``DEPTH`` 4, at ``DEPTH`` 3, where the
pointers wrap before a power of two, and at ``DEPTH`` 32, the size of the
pool's append FIFO, for the writer proof of the cell pool. A copy with the read
pointer wrapping at the power of two fails ``a_order`` at ``DEPTH`` 3.
``NEVER_FULL`` is not proved.

Simulation checkers
~~~~~~~~~~~~~~~~~~~

``dv/formal/sva`` holds the concurrent forms of the properties:

- ``gtm_fifo_sva`` checks count, ready, valid and data order of every
  ``gtm_fifo`` against its own shadow FIFO;
- ``gtm_adm_order_sva`` checks, at the ports of every ``gtm_adm``, that frames
  pass whole on one path at the fixed latency, and for ``adm_s2l`` that no
  ingress frame is appended while its class has ring charge outstanding, that
  no return exceeds the outstanding charge, that the spill bit covers every
  staging beat, that ``ring_r`` equals the charge seen on the ports, and that
  a quiet class leaves spill mode within two cycles.
- ``gtm_cell_sva`` checks in every ``gtm_cell`` that the free cells, the cells
  waiting for release and the class counts (side runs included, each plus one
  tail a writer, so two in pool B) add up to the pool (``p_conservation``),
  that the free count stays below the pool less the tails, that no main tail
  is open on both writers and no SOF of either writer finds its main tail
  open on the other, that every frame is appended at most 24 cycles after its
  EOF and every join entry at most 24 cycles after its join
  (``p_append_bound``), and that ``o_wr1_append`` follows every writer-1
  append by one cycle. It reads the scrap count, the two release strobes and
  the append FIFO head inside the pool, and keeps the waiting EOFs and joins
  in a queue, because entries are appended in the order they were pushed.
  An ingress frame counts as on the main tail while the epoch of its SOF
  equals ``o_epoch`` of its class, which also moves a side frame open at its
  join to the main tail.
- ``gtm_cell_sva`` also checks the hand-over. Every join starts a generation
  of its class. A writer-1 frame belongs to the list's generation, and an
  ingress frame to the next one when its epoch is not the list epoch. Each
  cell keeps the generation and class of its last write, whether a frame
  starts in it and whether it is still unread. A read must find its cell
  unread and of its own class (``p_read_once``, ``p_read_class``), never of a
  generation that has not joined (``p_side_hidden``), and a frame start never
  of an older generation than the last frame start read in its class
  (``p_handover_order``). A join must meet no frame open on its main tail
  (``p_join_no_open``), and a join request must not repeat before its join
  (``p_join_once``). Every good frame is also numbered in list order as in
  the proof harness, a side frame by its place in the run plus the length
  of the main list at its join, and every frame start read must be the next
  number of its class (``p_read_position``). These are the concurrent forms
  of the hand-over properties above, for every pair of frames at once. They
  read the write, push, read-issue and join signals inside the pool.

The ring account of the checker is kept in charge, not in frames, because the
spill unit may return a skipped run of several frames at once and a segment
drop out of ring order.

``gtm_formal_bind.sv`` binds the checkers into every instance. A testbench
includes them by adding ``-f dv/formal/sva/sva.f`` to its Verilator command
line after its own file list, as the top-level testbench does. On the RTL
and checkers of 204e303 we ran:

- The top-level tests ``smoke``, ``bad_frames``, ``reset_mid``,
  ``deep_spill``, ``deep_exit_inflight``, ``deep_wr_err`` and
  ``deep_line_rate_small``: all pass, so no checker fires in pool A or pool B.
- ``unit-cell`` with ``gtm_fifo_sva``, ``gtm_cell_sva`` and their two binds
  added by hand to the bench's file list: all 39 tests pass.
- ``unit-cell`` on three copies of ``gtm_cell.sv``, each with one deliberate
  fault and the RTL's own assertions compiled out (``SYNTHESIS`` defined). The
  checkers find each fault on their own:

.. list-table::
   :header-rows: 1

   * - Fault (deliberate, in a copy)
     - Checker that fires
     - Tests
   * - Writer 1 never waits for a class held by writer 0
       (``wr1_class_held`` tied low)
     - ``p_wr1_not_on_wr0``
     - ``lock_b``, ``lock_s``, ``two_writers_b_1``
   * - The free count misses the release of a scrapped cell
     - ``p_conservation``
     - ``errors_a``, ``errors_s``
   * - A frame is not appended while the reader issues a cell
     - ``p_append_bound``
     - ``b2b_a``, ``drain_rate_a``, ``drain_rate_b``

The bench itself reports the first fault in the same cycle and stops, so its
two checks of a writer-1 SOF on a held class were also removed from that copy.
With the third fault, ``pressure_b`` and ``random_s_1`` stop earlier on the
bench's own head-length check.

On the RTL and checkers of 8bf861d, with the cell checker following the
hand-over, we ran the top-level tests ``smoke``, ``handover_exit_60`` and
``handover_join_before_append`` with every checker bound. No checker and no
assertion of ``gtm_cell`` fired. ``smoke`` passed. The other two failed on
their own listed known failures, and each left spill mode once by a
hand-over. The unit and other top-level runs above have not been run with
that checker.

On cb24a3e, with the hand-over checks in ``gtm_cell_sva``, ``unit-cell``
with ``gtm_fifo_sva``, ``gtm_cell_sva`` and their two binds added by hand
passed all 44 tests. That bench holds ``i_join`` low and every epoch at zero, so it
exercises the read checks but no join. The top-level bench with every checker
bound ran ``smoke``, ``deep_spill``, ``deep_exit_inflight``, ``handover_60``,
``handover_mix``, ``handover_after_entry`` and
``handover_join_before_append``. No checker fired. The first three passed,
and the four hand-over tests failed only on their own listed known failures,
after leaving spill mode by hand-overs (nine of them in
``handover_after_entry``). The hand-over checks have not been run against a
planted fault in simulation.

On 0432dca, with ``p_read_position`` and with join entries in the queue of
``p_append_bound``, ``unit-cell`` with the same checkers added by hand passed
all 44 tests. That bench takes no join, so these two checks have not met a
hand-over in simulation. The top-level bench with these checkers passes the
Verilator lint of its file list, and no top-level test has been run with
them.

Runs with the FIFO and ``gtm_adm`` checkers only, on the RTL of 0926f9d,
without the hand-over:

- ``unit-adm``: all 33 tests pass with the checkers bound.
- ``unit-spill``: 24 tests pass. ``drain_steady_60`` and ``drain_steady_1500``
  fail on the bench's own load checks, and no checker assertion fires in them.
  Both tests belong to the drain-through hold, which the RTL does not have,
  and the spill bench has not been run with the checkers bound on the RTL
  with the hand-over. The checker's rule that a spill bit is set with every beat at the staging does
  not hold across a hand-over, so ``s2l_handover`` would fail it.
- ``unit-adm`` with the ``!spill_pend`` fault above and the RTL's own
  assertions compiled out (``SYNTHESIS`` defined): ``p_mode_with_beat`` fires
  in ``s2l_spill_set``, ``s2l_spill_exit`` and ``s2l_random_1``, the three
  tests run, so the checkers find the fault on their own.

Results
~~~~~~~

``make formal`` ran the 14 proofs of e0bd57f two at a time
(``FORMAL_JOBS=2``) on the shared machine at a load of about 20 on 8 cores,
with bench builds, other proofs and a layout beside it. Every proof passed
and the whole target took 38 min 14 s. The times below are wall times from
that run. ``cell_cell_conserve`` took 735 s against 304 s on d5f0125, which
lacks the release-lag rule of the harness, at a load of about 16, and we did
not separate the effect of the load from that of the rule. The time-out
of each proof is 1,800 s, because CI runs the proofs beside the bench
builds.

.. list-table::
   :header-rows: 1

   * - Proof
     - Engine
     - Result
     - Time
   * - ``adm_adm_prove``
     - smtbmc bitwuzla
     - proved, k-induction with k = 5
     - 71 s
   * - ``adm_adm_cover``
     - smtbmc bitwuzla
     - every cover reached by depth 24
     - 22 s
   * - ``cell_alloc``
     - smtbmc bitwuzla
     - proved, k-induction with k = 6, with the RTL's checks
     - 84 s
   * - ``cell_cell_conserve``
     - smtbmc bitwuzla
     - bounded, depth 7, with the RTL's checks
     - 735 s
   * - ``cell_cell_count``
     - smtbmc bitwuzla
     - bounded, depth 8
     - 169 s
   * - ``cell_cell_writer``
     - smtbmc bitwuzla
     - proved, k-induction with k = 1
     - 26 s
   * - ``cell_cell_progress``
     - smtbmc bitwuzla
     - proved, k-induction with k = 1, joins free
     - 724 s
   * - ``cell_handover_writer``
     - smtbmc bitwuzla
     - proved, k-induction with k = 2
     - 28 s
   * - ``cell_handover_order``
     - smtbmc bitwuzla
     - bounded, depth 10
     - 1459 s
   * - ``cell_handover_cover``
     - smtbmc bitwuzla
     - ``c_join_run`` reached at step 3, ``c_side_read`` and ``c_run_read``
       at step 9
     - 317 s
   * - ``cell_handover_conserve``
     - smtbmc bitwuzla
     - bounded, depth 8, with the RTL's checks
     - 352 s
   * - ``fifo_fifo_depth4``
     - abc pdr
     - proved
     - 4 s
   * - ``fifo_fifo_depth3``
     - abc pdr
     - proved
     - 25 s
   * - ``fifo_fifo_depth32``
     - smtbmc bitwuzla
     - proved, k-induction with k = 1
     - 3 s
