Formal proofs
=============

Three units are proved with SymbiYosys by ``make formal``: the reorder
buffer at depths of 2 and 4 entries, the escalation scheduler with two
engines and a queue of two, and the multiplicity assigner's pass budget at
its real size with constrained commands. The scheduler and assigner proofs
are described in their own sections below.

The reorder buffer harness ``dv/formal/cbt_rob_formal.sv`` instantiates
``cbt_rob`` with three data sources, drives its inputs freely under a set of
assumptions, and replaces the output DMA by a small abstract model of its
record side. A scoreboard in the harness follows every word from allocation
to retirement, and the properties compare the buffer against it.

Every property is written as one Boolean expression in a clocked
``assert property``, because that is all Yosys takes. The same properties are
written again as concurrent SVA in the bound checker
``rtl/sva/cbt_rob_formal_sva.sv``, which runs in simulation against the real
output DMA.

Harness
-------

The scoreboard has one row per entry. A row is filled when word entry takes
the entry and holds the word's sequence number, tag, result status, whether
its result is final, whether a data response came back with a bus error or
poison, how many data writes are outstanding, and whether its record has been
taken by the DMA. The row is cleared when the DMA reports the record answered
OKAY. Three counters run beside it: words allocated, words retired and the
sequence number of the next record the DMA should take. A rewind sets the
last one back to the number retired.

The abstract DMA takes a record whenever the reorder buffer offers one and a
free input (``dma_accept``) allows it. Records in flight are answered in
order, each OKAY or with an error. An error halts the output, answers after
it are dropped, and a rewind may then come once no record is in flight. While
halted, and in the rewind cycle, no record is taken. The rewind is also
allowed while the output runs, provided no record is in flight, because
``cbt_out_dma`` can give a second rewind just after a halt ends when
``flush_restart`` is held across its rewind cycle.

The design starts in reset for the first cycle and never resets again.

Assumptions
-----------

These rules describe what word entry, the decoders and the output DMA do. In
simulation the checker asserts each of them under the same name.

.. list-table::
   :header-rows: 1

   * - name
     - rule
   * - ``a_hard_live``, ``a_soft_live``
     - a result names an entry that holds a word whose result is not yet
       final
   * - ``a_results_distinct``
     - the hard and soft paths never finish the same entry in one cycle
   * - ``a_enq_live``
     - a data write is queued only for a word in flight, no later than the
       cycle its result arrives
   * - ``a_resp_outstanding``
     - a data response names a word with a write outstanding
   * - ``a_enq_capacity``
     - no entry has more than three data writes outstanding, which is what
       its 2-bit counter holds

Properties
----------

The results are for ``make formal``. A proof by k-induction holds for traces of
any length, and the table gives the induction depth.

.. list-table::
   :header-rows: 1

   * - name
     - property
     - result at depth 2 and 4
   * - ``p_alloc_free``
     - an entry is given out only when its row is free (exclusive ownership)
     - proved unbounded, induction depth 4
   * - ``p_alloc_seq``
     - allocated sequence numbers run without a gap
     - proved unbounded, induction depth 4
   * - ``p_in_use``
     - words in flight never exceed the depth
     - proved unbounded, induction depth 4
   * - ``p_alloc_ready``
     - word entry is refused exactly when the buffer is full
     - proved unbounded, induction depth 4
   * - ``p_rec_order``
     - every record taken carries the next sequence number, and after a
       rewind the oldest one not answered OKAY
     - proved unbounded, induction depth 4
   * - ``p_rec_live``
     - every record taken belongs to a word in flight (nothing invented)
     - proved unbounded, induction depth 4
   * - ``p_rec_done``
     - a record is taken only once its result is final and every data write
       of its word has been answered
     - proved unbounded, induction depth 4
   * - ``p_rec_fields``
     - the record carries its word's tag, and status FAILED if a data
       response failed, else the result's status
     - proved unbounded, induction depth 4
   * - ``p_retire_live``
     - a word retired is the oldest in flight and its record was taken, and
       its row is then cleared (nothing lost, nothing retired twice)
     - proved unbounded, induction depth 4
   * - ``p_offered``
     - records taken never run ahead of the words allocated
     - proved unbounded, induction depth 4
   * - ``p_offer_next``
     - a record whose word was done in the cycle before is on offer, with no
       rewind in between, also right after the previous record left
     - proved unbounded, induction depth 4
   * - ``p_leave_bound``
     - a record whose word is done leaves no later than the cycle after the
       first cycle in which the DMA would take it
     - proved unbounded, induction depth 4

Together, ``p_alloc_free``, ``p_retire_live`` and ``p_rec_order`` mean that
no word is skipped, retired twice or overwritten before its record is
answered OKAY. ``p_offer_next`` and ``p_leave_bound`` add the progress bound,
so every word that finishes gets its record offered. For example, when
record 5 is next and its word is final with no data outstanding in cycle 10,
the buffer loads record 5 in cycle 10 and offers it in cycle 11, and a DMA
willing in both cycles takes it in cycle 11. If the DMA takes record 4 in
cycle 10, record 5 is still on offer in cycle 11.

The induction closes with helper assertions (``h_*``) that tie the buffer's
counters, head record and entry state to the scoreboard. They are proved in
the same run.

Runs
----

.. list-table::
   :header-rows: 1

   * - task
     - engine
     - result
     - run time
   * - ``prove_depth2``
     - smtbmc yices, k-induction
     - PASS
     - 3 s
   * - ``prove_depth4``
     - smtbmc yices, k-induction
     - PASS
     - 19 s
   * - ``cover_depth4``
     - smtbmc yices, 24 steps
     - PASS, all 6 covers reached
     - 4 s
   * - ``prove_depth8``
     - smtbmc yices, k-induction
     - PASS
     - 177 s

The times are wall-clock times of ``make formal`` on a shared 2-core
machine. ``prove_depth8`` is not in the default task list because of its run
time, and runs with ``make formal FORMAL_TASKS=prove_depth8``. We tried
``abc pdr`` on an early version of the depth-4 harness without helpers and
stopped it after about two minutes with no result, so the proofs use
k-induction with helpers instead.

The covers show that the assumptions leave the interesting cases reachable:
a full buffer refusing a word, a record taken again after a rewind, a
second lap of the sequence numbers, a data write queued in the cycle its
result arrives, three writes outstanding on one entry, and a FAILED record
after a failed data response.

Planted faults
--------------

``make formal-faults`` copies ``cbt_rob`` once for each row of
``dv/formal/faults.csv``, changes one line, and runs a 16-step bounded check
of the properties without the helpers. The target fails unless each fault
breaks the properties named in its row. All 13 faults are caught, and every
property is broken by at least one of them. The run took 12 minutes while a
simulation shared the machine.

.. list-table::
   :header-rows: 1

   * - fault
     - properties that failed
   * - entry given out when full
     - ``p_alloc_free``, ``p_alloc_ready``, ``p_in_use``, ``p_rec_live``,
       ``p_retire_live``
   * - sequence number steps when entry is refused
     - ``p_alloc_seq``, ``p_alloc_free``, ``p_offered``, ``p_rec_live``,
       ``p_retire_live``
   * - head ready without the pending check
     - ``p_rec_done``, ``p_rec_fields``
   * - entry state not cleared at allocation
     - ``p_rec_done``, ``p_rec_fields``
   * - rewind to one past the oldest record
     - ``p_rec_order``, ``p_rec_live``, ``p_retire_live``, ``p_offer_next``,
       ``p_leave_bound``
   * - rewind to one before the oldest record
     - ``p_rec_order``, ``p_rec_live``, ``p_offered``, ``p_retire_live``,
       ``p_offer_next``, ``p_leave_bound``
   * - record sequence number one ahead
     - ``p_rec_order``, ``p_rec_live``, ``p_rec_done``, ``p_rec_fields``,
       ``p_retire_live``, ``p_offer_next``
   * - head always counted as allocated
     - ``p_offered``, ``p_in_use``, ``p_rec_live``, ``p_rec_done``,
       ``p_rec_fields``, ``p_retire_live``
   * - poison left out of the record status
     - ``p_rec_fields``
   * - no record loaded while one leaves
     - ``p_offer_next``
   * - a data response without an enqueue not counted
     - ``p_offer_next``, ``p_leave_bound``, ``p_rec_done``, ``p_rec_fields``
   * - full test on the entry bits only
     - ``p_offer_next``, ``p_leave_bound``
   * - record offered only for even issue pointers
     - ``p_offer_next``, ``p_leave_bound``

Depth parameter
---------------

``cbt_rob`` sizes itself from ``ROB_DEPTH`` in ``cbt_pkg``, so the proofs run
on a copy that takes a ``DEPTH`` parameter (default ``ROB_DEPTH``, a power of
two). ``dv/formal/cbt_rob_depth.patch`` makes that copy. It sizes the entry
arrays and the occupancy counter by ``DEPTH``, takes the entry index from the
low ``$clog2(DEPTH)`` bits of the sequence number, and zero-extends the index
that word entry sees to ``ROB_IDX_W`` bits. Ports keep their widths. At the
default depth the logic is unchanged, and Verilator and slang lint the
patched top with its checkers clean. ``cbt_rob_sva`` and
``cbt_rob_formal_sva`` are bound at the package depth, so their binds would
need the depth passed on before ``cbt_rob`` is used at another depth in
simulation. Once the change is in ``rtl/cbt_rob.sv`` the Makefile uses the
file as it is.

Simulation
----------

``cbt_rob_formal_sva`` binds to ``cbt_rob`` at the package depth and keeps
the same scoreboard. It asserts the assumptions above, checks
``a_ready_with_valid`` and ``a_rewind_quiet`` (the DMA takes a record only
while one is offered, and never in a rewind cycle, when it also reports no
record answered), and asserts every property except ``p_leave_bound`` with
``|->`` and ``|=>``. ``p_leave_bound`` needs the DMA's willingness to take a
record, which is internal to ``cbt_out_dma``. In simulation the bound follows
from ``p_offer_next`` and from ``a_rec_hold`` in ``cbt_rob_sva``, which holds
a record on offer until it is taken.

The checker has to be listed in ``rtl/sva.f`` and among the sources of the
``rob`` suite to run in CI. With it added to a copy of the repository, the
``rob`` suite passed all 12 tests on Poppy (seed 1) with no assertion
failure, and a copy with ``p_rec_order`` deliberately off by one failed
``test_alloc_full`` on that assertion. The ``top`` suite with the checker in
``rtl/sva.f`` passed 38 tests with no assertion failure. Its two known issues
(``test_random_bus_errors`` and ``test_words_entered_output_halted``) failed
their own checks as they do without the checker.

Findings
--------

The proofs found no fault in ``cbt_rob``. Two weaknesses were found by
reading while the harness was written, and neither was run:

* ``cbt_out_dma`` sets ``restart_pending_q`` again when ``flush_restart`` is
  still high in its rewind cycle, so it rewinds a second time one cycle
  after the halt ends. This is harmless because a record must be on offer for
  ``SETTLE_CYCLES`` before the DMA takes it, so none can be taken between the
  two rewinds. ``cbt_top`` ties ``flush_restart`` to 0 today.
* ``a_enq_no_overflow`` in ``cbt_rob_sva`` checks each source on its own, so
  two sources queueing writes for one entry in the same cycle could wrap its
  2-bit counter unnoticed. ``a_enq_capacity`` checks the sum.

Escalation scheduler
--------------------

The harness ``dv/formal/cbt_esc_sched_formal.sv`` instantiates
``cbt_esc_sched`` with ``ENGINES`` = 2 and ``QUEUE_DEPTH`` = 2, the RTL's own
parameters (the product uses 2 and 8). The queue depth must be a power of
two for the harness's offset arithmetic. The correction stream, the two
engines and ``flush_abort`` are free inputs, and the watchdog setting is any
value from 1 to 3, held. As in the reorder buffer proof, reset is applied in
the first cycle only.

Each engine is modelled by the harness as busy from its start handshake to
its done handshake or, after an abort pulse, to its first ``start_ready``.
The assumptions describe what a soft engine and the top level do:

.. list-table::
   :header-rows: 1

   * - name
     - rule
   * - ``a_pass_running``, ``a_done_running``
     - pass starts and done beats come only while the engine runs and has
       not been aborted
   * - ``a_done_hold``
     - a done beat is held until taken, unless the engine is aborted
   * - ``a_done_soft``
     - a done result has path soft and is not ABORTED
   * - ``a_dma_running``, ``a_dma_last``
     - data bytes come only while the engine runs, never in its abort cycle
       (the top level masks them there)
   * - ``a_abort_idle``
     - ``start_ready`` comes at most ``ENGINE_ABORT_CYCLES`` = 16 cycles
       after the abort pulse
   * - ``a_ready_hold``
     - an idle engine keeps ``start_ready`` until it is started
   * - ``a_req_window``, ``a_req_new``
     - a request names a rob index below 16 and a retention slot that no
       word held by the scheduler uses
   * - ``a_watchdog``
     - the watchdog register is 1 to 3 and does not change

The 16 rob indices are more than the scheduler can hold at once (2 queued,
2 running, 3 completion registers and the output register), so the window
refuses no request that the scheduler could take.

The scoreboard keeps one row per rob index: whether the word is held, its
retention slot, whether it was bypassed and, for a queued word, its number
in accept order.

.. list-table::
   :header-rows: 1

   * - name
     - property
   * - ``p_located``
     - every held word sits in exactly one place (queue entry, engine,
       completion register or output register), and no place holds a word
       that is not held (nothing lost or duplicated inside)
   * - ``p_place_fields``
     - every place carries its word's own retention slot
   * - ``p_result_once``
     - every result is for a held word, which the result then releases, so
       each accepted word completes once
   * - ``p_release``
     - the slot release comes with every result, and only then, with the
       word's own slot
   * - ``p_bypass_path``
     - a result has path bypass exactly when its word was taken into a full
       queue
   * - ``p_order``
     - dispatch and the flush drain take the queue in accept order
   * - ``p_dispatch_idle``
     - a word is started only on an engine that is idle in the engine
       model
   * - ``p_watchdog_due``, ``p_watchdog_only``
     - with a pass start in cycle c and no pass start, byte or done beat in
       cycles c + 1 to c + WATCHDOG, the abort pulse comes in cycle
       c + WATCHDOG + 1, and an abort comes only then or one cycle after
       ``flush_abort``
   * - ``p_grant_wait``
     - a full completion register is granted within 2 cycles (SOURCES - 1)
   * - ``p_done_register``, ``p_bypass_register``
     - a done handshake and a bypass accept put the word in its completion
       register in the next cycle
   * - ``p_abort_leave``
     - an aborted word leaves its engine at most ``ENGINE_ABORT_CYCLES``
       cycles after the pulse

Together these give the completion bound. A word whose pass stalls with no
byte and no done beat for WATCHDOG cycles is aborted in the next cycle
(``p_watchdog_due``), leaves the engine at most 16 cycles later
(``p_abort_leave``) and waits at most 2 cycles for the grant
(``p_grant_wait``), and the output register shows it in the cycle after the
grant. So its result comes at most WATCHDOG + 1 + 16 + 3 cycles after its
last pass start. A done beat or a bypass word reaches the reorder buffer at
most 4 cycles after its handshake, as the latency table in
``doc/design.rst`` states. For example, with WATCHDOG = 2000 and a pass
started in cycle 100 that never ends, the abort pulse comes in cycle 2101
and the FAILED result with the timeout flag by cycle 2120. The words that a
flush takes from the queue are covered by ``p_located``, ``p_order`` and
``p_result_once``, but their drain time is not bounded by a property.

The proof is k-induction at depth 6 with bitwuzla. Helper assertions
(``h_*``) tie the scheduler's engine states, watchdog counters, queue
pointers, completion paths and queue order to the harness, and are proved
in the same run. Yices did not finish the induction step within ten minutes
while bitwuzla took seconds, and a bounded check beyond about 8 steps
without the helpers was slow with either solver.

Multiplicity assigner
---------------------

``cbt_mult_assign`` has no size parameters, so the harness
``dv/formal/cbt_mult_assign_formal.sv`` proves it at its real size (the
greedy queue of 139 entries, 128 open lanes) with the command constrained to
what a profile allows: 1 <= k < n <= 255, n - k from 2 to 32 and list size
1 to 4. The budget is free (0 to 2,047), and so are the list and
reliability memory data, the parity inputs, both ready inputs and the
``clear`` input. The harness computes the pass budget C_L of
``doc/soft_pass.rst`` from the command register itself.

.. list-table::
   :header-rows: 1

   * - name
     - property
     - result
   * - ``p_budget_value``
     - from the start of the greedy to the end of the rows, the pass budget
       register equals C_L = min(B, (k - 1)(L + 1)(L + 2)/2 - 1), or B when
       k = 1
     - proved unbounded, induction depth 4
   * - ``p_cost_budget``
     - the cost never exceeds the pass budget during the pass
     - proved unbounded, induction depth 4
   * - ``p_result_budget``
     - the cost in the result never exceeds the pass budget in the result
     - proved unbounded, induction depth 4
   * - ``p_capacity``
     - the coefficients that K = cost - k m_R (m_R + 1)/2 constraints need
       never exceed the 256 of the interpolation memory
     - not proved (task ``prove_capacity``, undecided)

The helpers (``h_cmd``, ``h_bound``, ``h_new_cost``, ``h_budget_ok`` and
``h_state``) hold the command register legal through the pass and tie the
step's new cost and budget check to the cost register.

The capacity property fails the induction step at depth 4. The step relies
on the limits that ``cbt_mult_limit`` finds by its binary search, and an
induction needs helpers that hold each stored limit to the capacity
formula, which have not been written. A bounded check cannot stand in for
it here, because the capacity binds only after about a hundred greedy
steps at large k, far beyond any depth a bounded check reaches on this
unit. The task stays in ``dv/formal/cbt_mult_assign.sby`` as
``prove_capacity`` and is not in the default list, because an undecided
proof fails the target. The capacity is asserted in simulation by
``a_constraints_in_capacity``.

Bound checkers
--------------

Every scheduler and assigner property above is also written as a concurrent
assertion in the unit's bound checker and runs in the unit and top-level
suites. The scheduler checker ``rtl/sva/cbt_esc_sched_sva.sv`` had most of
them already (``a_accept_new``, ``a_result_once``, ``a_release_*``,
``a_bypass_path``, ``a_dispatch_order``, ``a_dispatch_idle``,
``a_abort_due``, ``a_abort_only_due``, ``a_abort_idle_bound``), and now
also checks ``a_located`` (the count of held words equals the count of
occupied places), ``a_flush_order``, ``a_grant_wait``,
``a_bypass_register``, ``a_done_register`` and ``a_abort_leave``. The
assigner checker ``rtl/sva/cbt_mult_assign_sva.sv`` had
``a_cost_in_budget`` and ``a_constraints_in_capacity`` and now also checks
``a_budget_value`` and ``a_result_budget``.

Not proved
----------

* The assigner's capacity property is not proved (see above).
* The scheduler is proved with two engines and a queue of two, not the
  product's queue of eight, with rob indices below 16 and a watchdog of 1
  to 3. The engines are abstract, so the proof holds for any engine that
  keeps the assumptions, which the simulation checkers assert against the
  real engines.
* How long a word waits in the scheduler's queue depends on the engines'
  word times and is not bounded by a proof, nor is the time of a flush
  drain. A word whose engine has started its data output is no longer
  watched by the watchdog, by design, so its completion then depends on
  the output DMA.
* ``cbt_mult_limit`` is not proved on its own.
* ``cbt_out_dma`` is abstracted. The assumptions, ``a_ready_with_valid`` and
  ``a_rewind_quiet`` are asserted against it in simulation only. The other
  rules of the abstract DMA (answers in order, no record taken while halted,
  and a rewind only with no record in flight) are checked nowhere.
* The proofs run at depths 2, 4 and 8 with three data sources, not at the
  shipped depth of 64, and reset is applied only at the start.
* The record fields other than the sequence number, tag and status, and the
  statistics and interrupt outputs, are not checked by the proofs.
