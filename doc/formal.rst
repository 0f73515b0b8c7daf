Formal proofs
-------------

We prove with SymbiYosys, at small sizes, the properties that simulation
misses most easily: the spill ordering rule of ``adm_s2l``, and occupancy and
data order of the FIFO wrapper. The cell pool proofs live in
``dv/formal/cell`` and belong to the pool. ``make formal`` runs every task of
every ``.sby`` file under ``dv/formal``, prints one line a proof and fails on
any proof that fails, is left undecided, errors or runs past five minutes.

Yosys reads the designs through ``read_slang``, which takes only immediate
assertions. Every property is therefore written twice: as an immediate
assertion in the proof harness, with the little history it needs kept in
registers, and as concurrent SVA in a checker module that is bound into the
design for simulation. Note that ``read_slang`` drops the concurrent
assertions inside the RTL, so the proofs do not cover them.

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

Induction needs the long-lived state tied together: a frame may stay open at
the ingress for any number of idle cycles, and a frame may stay in the ring
for ever. The ``a_inv_*`` assertions do this and are proved with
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

It is proved with ``abc pdr`` at ``DEPTH`` 4 and at ``DEPTH`` 3, where the
pointers wrap before a power of two. A copy with the read pointer wrapping at
the power of two fails ``a_order`` at ``DEPTH`` 3. ``NEVER_FULL`` is not
proved.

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

The ring account of the checker is kept in charge, not in frames, because the
spill unit may return a skipped run of several frames at once and a segment
drop out of ring order.

``gtm_formal_bind.sv`` binds both checkers into every instance. A testbench
includes them by adding ``-f dv/formal/sva/sva.f`` to its Verilator command
line after its own file list. The top-level testbench does not include them
yet. We ran two unit benches this way, built in ``build/formal``:

- ``unit-adm``: all 33 tests pass with the checkers bound.
- ``unit-spill``: 24 tests pass. ``drain_steady_60`` and ``drain_steady_1500``
  fail on the bench's own load checks, and no checker assertion fires in them.
  Both tests went with the drain-through hold, and these runs with the
  checkers bound have not been repeated since the hand-over was built. The
  checker's rule that a spill bit is set with every beat at the staging does
  not hold across a hand-over, so ``s2l_handover`` would fail it.
- ``unit-adm`` with the ``!spill_pend`` fault above and the RTL's own
  assertions compiled out (``SYNTHESIS`` defined): ``p_mode_with_beat`` fires
  in ``s2l_spill_set``, ``s2l_spill_exit`` and ``s2l_random_1``, the three
  tests run, so the checkers find the fault on their own.

Results
~~~~~~~

``make formal`` runs the proofs one after another on one core. The times are
from one run. The two pool proofs are listed for completeness and are
described with the pool.

.. list-table::
   :header-rows: 1

   * - Proof
     - Engine
     - Result
     - Time
   * - ``adm_adm_prove``
     - smtbmc bitwuzla
     - proved, k-induction with k = 5
     - 43 s
   * - ``adm_adm_cover``
     - smtbmc bitwuzla
     - every cover reached by depth 24
     - 7 s
   * - ``fifo_fifo_depth4``
     - abc pdr
     - proved
     - 3 s
   * - ``fifo_fifo_depth3``
     - abc pdr
     - proved
     - 2 s
   * - ``cell_alloc`` (pool)
     - smtbmc yices
     - proved, k-induction with k = 6
     - 31 s
   * - ``cell_cell`` (pool)
     - abc bmc3
     - bounded, depth 11
     - 16 s

The whole target took 1 min 41 s.
