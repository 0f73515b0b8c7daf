Admission and accounting
------------------------

Each direction has one admission unit, ``gtm_adm``. ``adm_l2s`` (local to span)
counts 64-byte cells of pool A. ``adm_s2l`` (span to local) counts bytes of the
deep buffer and steers every frame either to pool B or to the spill staging.

The unit decides at a frame's SOF and forwards the whole frame to one target or
drops it whole. It keeps per-class and total use, evaluates the dynamic
thresholds and drives XOFF for its direction. Nothing in it waits, so a beat on
``i_in`` always leaves on ``o_pool`` or ``o_spill`` two cycles later, or is
discarded.

In this section a value "in cycle t" is the value sampled at the clock edge
that ends cycle t.

Charge and credit
~~~~~~~~~~~~~~~~~

A frame of ``L`` client bytes is charged as follows.

.. list-table::
   :header-rows: 1

   * - Unit
     - Charge
   * - ``adm_l2s``
     - ``ceil(L / 64)`` cells
   * - ``adm_s2l``
     - ``8 + roundup8(L)`` bytes (the ring record size)

- A frame is charged at its EOF, to its class and to the total, when it was
  admitted (to either target) and its ``err`` flag is clear. A dropped frame
  and an errored frame are never charged.
- ``i_deq`` credits its class with the charge of its ``bytes`` field, using the
  same formula.
- ``i_spill_ret`` with ``drop`` set credits its class with its ``charge`` field
  as given. A return without ``drop`` (a frame appended to pool B) does not
  change the use, because the frame stays buffered until ``i_deq``.
- An event on ``i_in`` (the EOF beat), ``i_deq`` or ``i_spill_ret`` in cycle
  ``t`` is visible on ``o_use`` and ``o_total`` in cycle ``t+3``. Events of one
  cycle are applied together.
- ``o_total`` is the sum over all eight classes, lossy ones included.
- A credit larger than the count it applies to is an error of the sender. The
  count stops at zero (per class and total independently), and the assertion
  ``a_use_no_underflow`` or ``a_total_no_underflow`` fires in simulation.
- A count never wraps above ``2^32 - 1``.

Shared pool and headroom
~~~~~~~~~~~~~~~~~~~~~~~~

``P`` is ``pool_limit`` and ``H`` is the headroom, shown on ``o_headroom``.

- ``adm_l2s``: ``H = headroom`` (cells), one cycle after the register.
- ``adm_s2l``: ``H = span_km x 122,500 + 18,432 + hdrm_extra`` bytes,
  saturated at ``2^32 - 1``. The product is a pipelined shift-and-add
  (``122,500 = 2^17 - 2^13 - 2^8 - 2^7 + 2^2``). It is recomputed only when
  ``span_km`` or ``hdrm_extra`` changes, and after reset. A change in cycle
  ``t`` is seen on ``o_headroom`` in cycle ``t+4``. After reset ``o_headroom``
  is correct once the reset has lasted at least 10 cycles.

The shared pool is ``S = P - H``, floored at zero.

Dynamic threshold
~~~~~~~~~~~~~~~~~

For class ``c`` with alpha code ``k`` (``alpha[c]``), the threshold is
``T[c] = max(S - U, 0)`` scaled by ``2^(k-6)``. We shift right by ``6 - k``
bits for ``k < 6`` and left by ``k - 6`` bits for ``k >= 6``. Codes 0 to 9 give
alpha from 1/64 to 8. Codes 10 to 15 act as code 9. The left shift keeps all
bits (35-bit threshold), so it never wraps.

XOFF and XON
~~~~~~~~~~~~

For a lossless class ``c`` (``lossless[c]`` set), with ``D = xon_delta``:

- XOFF test: ``U[c] >= T[c]`` or ``U >= S``.
- XON test: ``U[c] < T[c] - D`` and ``U < S - D``. A limit below zero counts
  as zero, so no use is below it.
- ``o_xoff[c]`` is set when the XOFF test holds, cleared when the XON test
  holds and the XOFF test does not, and held otherwise.

A lossy class never raises XOFF, and ``o_xoff[c]`` is clear while
``lossless[c]`` is clear.

Both tests are evaluated for all classes every cycle, from one snapshot of the
counts. ``o_xoff`` in cycle ``n`` is the rule applied to ``o_use`` and
``o_total`` of cycle ``n-3`` and to ``o_xoff`` of cycle ``n-1``. An event on a
port in cycle ``t`` therefore reaches ``o_xoff`` in cycle ``t+6``. This latency
is part of ``HDRM_EXTRA``. The unit testbench (``make unit-adm``, tests
``l2s_latency`` and ``s2l_latency``) measures 6 cycles from an EOF to XOFF and
from a credit to XON.

A configuration field whose write has ``PREADY`` in cycle ``t`` reaches
``o_xoff`` no later than the cycle below.

.. list-table::
   :header-rows: 1

   * - Field
     - ``o_xoff`` by cycle
   * - ``lossless``
     - ``t+1``
   * - ``alpha``
     - ``t+2``
   * - ``xon_delta``
     - ``t+4``
   * - ``pool_limit``
     - ``t+5``
   * - ``headroom`` (``adm_l2s``)
     - ``t+6``
   * - ``span_km``, ``hdrm_extra`` (``adm_s2l``)
     - ``t+9``

Because a class becomes lossless faster than the limits settle, software
should write the limits before the lossless mask. Writing both in one cycle can
raise a short XOFF from the old limits.

Admission at SOF
~~~~~~~~~~~~~~~~

A frame's fate is decided when its SOF beat is on ``i_in`` (cycle ``t``) and
applies to every beat through its EOF.

Room in the pool. ``i_pool_avail`` lags the pool writes, so we count the beats
the unit has sent that the value cannot yet show. The pool has room when::

   i_pool_avail(t-2) - N - 1 >= MAX_FRAME_CELLS (144)

where ``N`` is the number of cycles from ``t-3`` to ``t`` with ``o_pool_valid``
high. A cycle whose beat is the SOF of a hand-over (``adm_s2l``) counts twice,
because a hand-over costs pool B one cell at its join. Pool B reserves that cell
from the cycle the SOF beat reaches it, so its lag is that of a beat.

Room in the staging is ``i_spill_room`` in cycle ``t-1``.

Reserve kept for the spill unit (``adm_s2l`` only). The spill unit claims
pool B cells for refill reads, drain-through frames and guarantees against an
``i_pool_avail`` as old as the one admission uses. The ``RESERVE_CELLS`` floor
covers both sides' claims only while admission keeps the reserve. A class is
live in the spill unit while its spill bit is set or its epoch differs from
``i_pool_epoch`` in cycle ``t-1`` (a hand-over that has not joined). While any
class is live, a frame for pool B also needs::

   i_pool_avail(t-2) - N - 1 >= reserve_cells

While ``enable`` is set this only restates the set rule below, because a SOF
that fails it is steered to the staging. While ``enable`` is clear the frame
cannot spill, so it has no room and is dropped by the table below. With no
class live the reserve is not tested and pool B can be filled to one maximum
frame.

Path (``adm_s2l`` only). The frame goes to the spill staging if the class's
spill bit is set and this SOF does not hand the class over, or if the bit
would be set by this SOF (see below). Otherwise it goes to pool B.
``adm_l2s`` always uses pool A.

``lossless`` and ``enable`` are used as they are in cycle ``t``.
``spill_cells``, ``refill_cells`` and ``reserve_cells`` are used as they were
in cycle ``t-1``.

Drop. The chosen path's room test and the class's threshold test
``U[c] >= T[c]`` (from the same snapshot as ``o_xoff`` in cycle ``t``) decide:

.. list-table::
   :header-rows: 1

   * - Class
     - Condition
     - Outcome
     - Event at EOF
   * - lossy
     - ``U[c] >= T[c]`` or no room on the chosen path
     - Dropped whole
     - ``lossy_drop``
   * - lossless
     - No room on the chosen path
     - Dropped whole (headroom overrun)
     - ``overrun_drop``
   * - any
     - otherwise
     - Forwarded to the chosen path
     - ``accept`` if ``err`` is clear, and ``spilled`` too on the spill path

Every event carries the class and the frame's client bytes and pulses in the
cycle after the EOF beat on ``i_in``. An errored frame is forwarded with
``err`` and the target discards it, so it gives no ``accept`` and no
``spilled`` event. Dropped frames are counted even when errored.

Spill bits
~~~~~~~~~~

``adm_s2l`` keeps one spill bit per class, shown on ``o_spill_mode``, and a
per-class outstanding ring charge. The charge is that of every spilled frame
without ``err``, less every ``i_spill_ret`` charge of the class, appended or
dropped. A
spilled EOF on ``i_in`` in cycle ``t`` and a return in cycle ``t`` both count
from cycle ``t+2``.

Set. At a SOF of class ``c`` in cycle ``t`` that is not dropped, the bit is set
when ``enable`` is set and either ``i_pool_class_cells[c]`` in cycle ``t-1`` is
at least the entry level of ``c``, or ``i_pool_avail(t-2) - N - 1`` (as above)
is below ``reserve_cells`` or below ``MAX_FRAME_CELLS``. The entry level is
``spill_cells[c]``, or ``spill_cells[c] + HANDOVER_CELLS`` while the class's
raised bit is set (see below). The second limit sends a frame to the staging
rather than drop it when pool B cannot take it. The bit shows on
``o_spill_mode`` from cycle ``t+1``, and the frame's SOF beat leaves on
``o_spill_valid`` in cycle ``t+2``.

Hold. While the bit is set every frame of the class goes to the staging.
Clearing ``enable`` stops new classes from spilling but does not release a
class that is already spilling, and pool B keeps its reserve until the last
live class has left spill mode and joined.

Epoch. ``adm_s2l`` keeps one epoch bit per class, shown on
``o_spill_epoch``, and puts the class's epoch on every beat it forwards
(``epoch`` of ``gtm_beat_t``). The epoch toggles only at a hand-over, and a
frame carries the value after any toggle at its own SOF.

Hand-over. At a SOF of class ``c`` in cycle ``t`` that is not dropped, the bit
is cleared and the epoch toggled when all of these hold:

- the spill bit of ``c`` is set;
- ``i_spill_caught[c]`` in cycle ``t-1`` is set;
- ``i_pool_epoch`` in cycle ``t-1`` equals the epochs of all eight classes,
  so every earlier hand-over, of ``c`` or of any other class, has joined;
- the set rule above does not fire for this SOF, and
  ``i_pool_avail(t-2) - N - 1`` is at least ``reserve_cells`` also while
  ``enable`` is clear;
- the pool room test passes with one cell more
  (``i_pool_avail(t-2) - N - 1 >= MAX_FRAME_CELLS + 1``), for the join cell;
- ``i_pool_avail(t-2) - N - 1 >= reserve_cells + HANDOVER_CELLS + 1``, so
  that pool B keeps its reserve after the rise described below.

The last two conditions keep a hand-over from undoing itself. The older
frames that a hand-over lets into pool B lower its free cells, and if they
took pool B below ``reserve_cells`` the pool-low part of the set rule would
send the class, and every other class, back to spill mode at their next SOF.
With one hand-over waiting for its join at a time, two rises never count on
the same free cells. A class that finds no room for its rise stays in spill
mode until there is room or its traffic stops (idle clear).

The frame goes to pool B with the new epoch, and so do the later frames of
the class until the bit is set again. ``o_spill_mode`` and ``o_spill_epoch``
change in cycle ``t+1``. The set rule may fire again at any later SOF of the
class, at the raised entry level, so entry and exit can still follow each
other at any frame boundary.

Frames of the class already steered to the staging are not affected. The spill
unit and pool B keep them ahead of the new frames (see the deep path notes).

Raised entry level. After a hand-over the older frames of the class drain
from the ring into pool B through writer 1 while its new frames build the
side run, and both count in ``i_pool_class_cells``. Under a steady load that
the class's egress carries, the class's cells therefore rise after the
hand-over by up to the ring's backlog and only then fall. With the entry
level left at ``spill_cells[c]`` the class spills again on that rise. This is
worst with 65-byte frames, which take two cells for an 80-byte record, so 64
ring blocks become about 410 cells of pool B. We therefore keep one raised bit
per class in ``adm_s2l``:

- A hand-over of ``c`` in cycle ``t`` sets the bit from cycle ``t+1``.
- The bit is cleared in cycle ``t`` when the hand-over has joined
  (``i_pool_epoch[c]`` in cycle ``t-1`` equals the epoch of ``c``) and
  ``i_pool_class_cells[c]`` in cycle ``t-1`` is below ``refill_cells[c]``
  (used as it was in cycle ``t-1``). It is also cleared when the spill bit
  of ``c`` is set again. A hand-over in the same cycle wins.
- While the bit is set the entry level is ``spill_cells[c]`` plus
  ``HANDOVER_CELLS`` (512 cells).

The rise above ``spill_cells[c]`` is made of three parts:

- At the hand-over the class has fewer than ``spill_cells[c]`` cells, and its
  refill reads in flight can add up to ``max(0, REFILL + 8 - spill_cells[c])``
  more, where ``REFILL`` is the effective refill limit
  ``max(refill_cells[c], 152)``.
- The ring is near, less than 64 blocks of 31 record lanes behind, and records
  of 65 to 72 bytes are the densest in pool B cells (two cells for ten lanes),
  so the ring adds at most ``0.2 x 31 x 64`` plus two cells, 399 cells.
- Older frames that are still in admission's pipeline or in staging add their
  own cells.

With the register values of the reset state the level therefore holds while
at most 56 older 65-byte frames of the class are still staged at the
hand-over, and with ``refill_cells[c] = spill_cells[c] - 1`` while at most 53
are. A steady load that the egress carries keeps far fewer than that in
staging, because the ring must be near for the hand-over.

The level is a design margin, not a bound that holds for every traffic
pattern. If the rise passes it, the class enters spill mode again and hands
over later, as before this rule.

Only the class-cells part of the set rule changes. The pool-low part, the
room and reserve tests and the charges are as before, so the headroom
accounting is unchanged. The order rule holds for any entry level, because
the bit only changes whether the set rule fires at a SOF. A class whose load
exceeds its egress still spills again, at the raised level, and then its bit
is clear, so its next hand-over needs its cells below ``spill_cells[c]`` as
before. The idle clear does not change the raised bit.

Idle clear. In cycle ``t`` the bit of class ``c`` is also cleared, without a
change of epoch, when all of these hold:

- the outstanding charge of ``c`` is zero;
- no spilled frame of ``c`` is between SOF and EOF, and none had its EOF on
  ``i_in`` in cycle ``t-1`` (errored frames included);
- no SOF of ``c`` is on ``i_in`` in cycle ``t`` going to the staging.

"Between SOF and EOF" includes the cycle of the EOF beat. The test and the
clearing are done in the stage that steers the SOF, so a SOF of ``c`` in cycle
``t`` sees the bit set and keeps it, and a SOF in cycle ``t+1`` sees it clear.
``o_spill_mode`` falls in cycle ``t+1``, so it is high with every beat of the
class on ``o_spill_valid``. A return in cycle ``r`` that brings the count to
zero allows the clear from cycle ``r+2`` at the earliest. A return larger than
the outstanding charge is an error of the spill unit. The count stops at zero
and ``a_ring_no_underflow`` fires. With the charge zero no frame of the class
is left in the spill unit, so this clear needs no hand-over. It releases a
class whose traffic stopped while it was spilling.

The staging must account for the beats in flight. Up to 4 beats can reach it
after ``i_spill_room`` was sampled high, so ``i_spill_room`` means room for a
maximum frame plus 4 beats.

Outputs
~~~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Meaning
   * - ``o_pool_valid``, ``o_pool_beat``
     - Beats of admitted frames for the pool, two cycles after ``i_in``
   * - ``o_spill_valid``, ``o_spill_beat``
     - Beats of spilled frames for the staging (``adm_s2l``), same latency
   * - ``o_spill_mode``
     - Spill bits (``adm_s2l``, zero in ``adm_l2s``)
   * - ``o_spill_epoch``
     - Epoch bits (``adm_s2l``, zero in ``adm_l2s``)
   * - ``o_use``, ``o_total``
     - ``U[c]`` and ``U``, cells or bytes
   * - ``o_headroom``
     - ``H``
   * - ``o_xoff``
     - XOFF per class
   * - ``o_evt``
     - ``accept``, ``lossy_drop``, ``overrun_drop`` and ``spilled`` pulses

Reset
~~~~~

Reset clears the counts, the outstanding ring charges, the XOFF, spill, raised
and epoch bits and any frame in progress. A beat after reset that does not
start with a SOF is discarded. The reset must last at least 10 cycles, so that
the sampled inputs, the headroom and the thresholds are valid when it ends.
``i_pool_avail``, ``i_pool_class_cells``, ``i_pool_epoch``, ``i_spill_caught``
and ``i_spill_room`` are sampled in reset too, so the pool and the staging must
drive their reset values while ``i_rst_n`` is low. A SOF in the first cycle
after reset is then admitted by the rules above.

Invariants checked by assertions
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

- No count underflows (use, total, outstanding ring charge).
- A frame goes to one target only, at a fixed latency, and ``o_pool_valid``
  and ``o_spill_valid`` are never high together.
- A lossy frame is admitted only while its threshold test is clear.
- In ``adm_s2l``, a frame goes to pool B while ``enable`` is set or a class
  is live in the spill unit only when the reserve test passes.
- A class whose raised bit is set is not in spill mode.
- A spill bit rises only at a SOF of its class and falls only by a hand-over
  or the idle clear. A frame of a class whose bit is set never goes to the
  pool, and an epoch toggles only with a hand-over.
- A class's bit is set on ``o_spill_mode`` in the cycle before its frame's SOF
  beat on ``o_spill_valid``, and in every cycle with a beat of the class there
  or in the cycle before. A hand-over can clear the bit while the last beats
  of the previous spilled frame are still on their way to the staging.

``U <= S + H`` (headroom not overrun) depends on the sender honouring XOFF, so
we cover it in the unit but do not assert it there. The top-level testbench
checks it.
