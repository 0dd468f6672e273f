Formal proofs
=============

Six units are proved with SymbiYosys by ``make formal``: the reorder
buffer at depths of 2 and 4 entries, the escalation scheduler with two
engines, the product's queue of eight and the test-pattern fallback's
queue, the multiplicity assigner's pass budget and interpolation capacity
at its real size with constrained commands, the output DMA's write order at
small sizes, and the Chien stage and correction stream for the decoding
bound and the erasure limit. The fallback's selection bound is checked on
the whole fallback by a bounded check of one word at the smallest code,
which is not a proof for traces of any length, and runs only when
``FORMAL_TASKS`` names it. The scheduler, fallback, assigner, output DMA
and decoding bound checks are described in their own sections below.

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

Extrinsic writes
~~~~~~~~~~~~~~~~

The harness drives ``dma_rob_ext_enq_valid`` and ``dma_rob_ext_enq_idx``
under the same rule as data writes (``a_ext_enq_live``), and the scoreboard
counts both kinds in one row counter. ``a_enq_capacity`` now allows 34
outstanding writes per entry (two data words and 2 x 16 extrinsic chunks),
which is what the 6-bit counter must hold. The scoreboard keeps ``ext_en``
from allocation, and ``p_rec_fields`` also checks that EXT_VALID equals
(expected status OK) and ``ext_en``. ``c_ext_valid_record`` shows a record
with EXT_VALID set, and ``c_pending_full`` now reaches 34. With these inputs,
``make formal`` proved depth 2 in 2 s and depth 4 in 13 s on a shared
machine.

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
   * - ``cbt_rob:prove_depth2``
     - smtbmc yices, k-induction
     - PASS
     - 9 s
   * - ``cbt_rob:prove_depth4``
     - smtbmc yices, k-induction
     - PASS
     - 38 s
   * - ``cbt_rob:cover_depth4``
     - smtbmc yices, 24 steps
     - PASS, all 6 covers reached
     - 7 s
   * - ``cbt_esc_sched:prove``
     - smtbmc bitwuzla, k-induction depth 6, queue of eight
     - PASS
     - 254 s
   * - ``cbt_esc_sched:cover``
     - smtbmc bitwuzla, 14 steps, queue of eight
     - PASS, all 11 covers reached by step 10
     - 30 s
   * - ``cbt_mult_assign:prove_capacity``
     - smtbmc bitwuzla, k-induction depth 4, queue outputs cut
     - PASS
     - 27 s
   * - ``cbt_mult_assign:prove_capacity_whole``
     - smtbmc bitwuzla, k-induction depth 4
     - PASS
     - 76 s
   * - ``cbt_mult_assign:prove_budget``
     - smtbmc bitwuzla, k-induction depth 4
     - PASS (earlier run, not repeated)
     - 28 s
   * - ``cbt_rob:prove_depth8``
     - smtbmc yices, k-induction
     - PASS (earlier run, not repeated)
     - 177 s

The first six tasks are in the default list of ``make formal`` with
``cbt_out_dma:prove_order``, ``cbt_out_dma:one_record``,
``cbt_chien:prove`` and ``cbt_correct:prove`` (see their sections). In
release 1.3.2's ``.ci/run`` the list of ten passed in 503 s beside the test
suites (``cbt_rob`` 3, 16 and 5 s, ``cbt_esc_sched`` 155 and 44 s,
``cbt_mult_assign`` 55 s, ``cbt_out_dma`` 59 and 25 s, ``cbt_chien`` 79 s
and ``cbt_correct`` 62 s). The times in the table above are from an earlier
run of the list with the fallback routes in the scheduler proof, in which
``make formal`` passed the nine tasks of the list then in 416 s of wall time, one task after the other on the
8-core machine shared with other jobs (load average about 15).
``/usr/bin/time`` counted 243 s of user and 7 s of system time, which
leaves out solver processes that the tools do not wait for, so the CPU
time is somewhat higher. The other three took 20, 5 and 26 s there. Before
the fallback routes the list took about 161 s, of which the scheduler
proof was 47 s. The formal job of ``.ci/run`` runs the list on one core
beside the test suites, so the extra 3.5 minutes stay well within its 30
minutes, but ``.ci/run`` itself was not run. The tools it needs (sby, yosys, yices and
bitwuzla) are checked first, and a missing one fails the target. The other
tasks run with ``FORMAL_TASKS``, for example ``make formal
FORMAL_TASKS=cbt_rob:prove_depth8``. ``prove_capacity_whole`` proves the
same properties as ``prove_capacity`` on the whole assigner and was left
out of the default list for its time, which ranged from 68 to 126 s in our
runs on the loaded machine. Its 76 s is from a run of sby on the prepared
folder of ``make formal`` just after the default list. ``prove_budget`` checks only the budget
properties, which ``prove_capacity`` also proves. The times of
``prove_depth8`` and ``prove_budget`` are from earlier runs. We tried
``abc pdr`` on an early version of the depth-4 harness without helpers and
stopped it after about two minutes with no result, and on
``prove_capacity_whole`` with its helpers, where it had no result after
seven minutes. Yices and boolector had no result on
``prove_capacity_whole`` after five minutes, where bitwuzla took about a
minute.

The reorder buffer covers show that its assumptions leave the interesting
cases reachable: a full buffer refusing a word, a record taken again after a
rewind, a second lap of the sequence numbers, a data write queued in the
cycle its result arrives, three writes outstanding on one entry, and a
FAILED record after a failed data response. The scheduler covers reach a
bypass result, a timeout result, an ABORTED word from an engine and one
from the queue, all four completion registers full at once, a fallback
result and an ABORTED one from the fallback queue, a word turned away, a
taken ask, a watchdog hand-over and a result of the engine route.

Planted faults
--------------

The rows of ``dv/formal/faults.csv`` are deliberate test bugs. For each
row, ``make formal-faults`` copies the proof sources, changes one line of
the named unit in the copy, and runs a bounded check of that unit's
properties. The target fails unless each fault breaks the properties named
in its row, and ``FAULT_UNITS`` picks the units to run. The reorder buffer
check runs 16 steps without the helpers, as written for its 13 faults. The
scheduler check runs 12 steps with a queue of two and the assigner checks
12 steps, all with the helpers, with bitwuzla, because the scheduler's
bounded check without them slowed to minutes per step after about 8 steps.
The assigner's budget faults run without the capacity property and its
helpers (task ``faults_budget``), and the capacity faults of
``cbt_mult_limit`` run with them on the whole assigner (task
``faults_capacity``).

A check stops as soon as every property named in its row has failed. The
scheduler and assigner tasks run with ``--keep-going``, which otherwise
goes on to the last step for the properties that the fault leaves intact,
and with the fallback routes in the scheduler proof that took up to 15
minutes per scheduler fault. The lists of failed properties that the
target prints are therefore the ones seen up to that point. ``--fault
NAME`` of ``dv/formal/faults.py`` runs single rows.

Every fault in the table is caught. ``make formal-faults`` ran the 24 rows
of that time one after the other in 1,097 s, on the shared 8-core
machine. In an earlier run with ``FAULT_UNITS`` set to one unit at a time
and the three runs side by side, the 13 reorder buffer faults took 551 s,
the 5 scheduler faults 247 s and the 4 assigner budget faults 124 s. The 2
capacity faults alone (``FAULT_UNITS=cbt_mult_limit``) took 208 to 235 s
beside other proofs.

With the fallback routes in the scheduler proof the scheduler has ten
rows, five of them for the routes and the slot owners. ``make formal-faults
FAULT_UNITS="cbt_esc_sched cbt_chien"`` caught all ten and the three Chien
faults, each on the properties of its row, in 461 s on the shared machine,
stopping each check once its row's properties had failed. Of the scheduler
properties, ``p_place_fields``, ``p_result_once``, ``p_bypass_path``,
``p_tp_fresh``, ``p_tp_route``, ``p_tp_flush``, ``p_watchdog_only``,
``p_grant_wait``, ``p_done_register`` and ``p_abort_leave`` are named in no
row, and neither is the assigner's ``p_result_budget``. Nor are
``p_capacity`` and the capacity helpers other than ``h_limit_tables`` and
``h_limit_count``. The other units' rows were not run again after the
change to ``dv/formal/faults.py``.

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

The faults of the scheduler, the assigner and its limit unit:

.. list-table::
   :header-rows: 1

   * - fault
     - unit
     - expected to fail
   * - the flush drain does not advance the queue
     - ``cbt_esc_sched``
     - ``p_located``
   * - a bypass word never enters its completion register
     - ``cbt_esc_sched``
     - ``p_located``, ``p_bypass_register``
   * - the watchdog expires one cycle late
     - ``cbt_esc_sched``
     - ``p_watchdog_due``
   * - a timed-out word completes before its engine is idle
     - ``cbt_esc_sched``
     - ``p_dispatch_idle``
   * - dispatch from the queue's tail
     - ``cbt_esc_sched``
     - ``p_order``
   * - a watchdog hand-over leaves the engine busy
     - ``cbt_esc_sched``
     - ``p_slot_owner``, ``p_located``
   * - a flushed word handed over to the fallback
     - ``cbt_esc_sched``
     - ``p_tp_entry``
   * - a taken ask that does not enter the fallback queue
     - ``cbt_esc_sched``
     - ``p_ask_entry``, ``p_located``
   * - the fallback started from the queue's tail
     - ``cbt_esc_sched``
     - ``p_tp_order``
   * - every R position preassigned, even when C_L < k
     - ``cbt_mult_assign``
     - ``p_cost_budget``
   * - bound (k - 1)(L + 1)(L + 2)/2 not lowered by one
     - ``cbt_mult_assign``
     - ``p_budget_value``
   * - list size 1 bound of 2(k - 1) - 1 instead of 3(k - 1) - 1
     - ``cbt_mult_assign``
     - ``p_budget_value``
   * - the bound applied at k = 1
     - ``cbt_mult_assign``
     - ``p_budget_value``
   * - the room of the elements above the floor without their degrees
       (256 instead of 256 - k a (a + 1)/2)
     - ``cbt_mult_limit``
     - ``h_limit_tables``
   * - one element too few counted at each trial value
     - ``cbt_mult_limit``
     - ``h_limit_count``

A greedy step with no budget check is not in the table. The first step
waits for the first capacity limit, about 35 cycles after the command, and
the bounded check of that fault had reached only step 29 after six
minutes when we stopped it, with no result.

Both capacity faults raise the limits, so a pass could take steps beyond
the capacity of the interpolation memory. They break the limit helpers in
the first trial of the search, at steps 9 and 10 of the bounded check.
``p_capacity`` itself would fail only once a pass reaches a limit, which
takes the 26 cycles of the first search, the load of the queue and then
tens of greedy steps. A bounded check of 20 steps of the room fault slowed
to about 35 s a step by step 11, and we stopped it, so the table expects
only the helpers. A fault in the take stage's capacity test is not in the
table for the same reason.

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
``rob`` suite passed all 12 tests on the simulator (seed 1) with no assertion
failure, and a copy with ``p_rec_order`` deliberately off by one failed
``test_alloc_full`` on that assertion. The ``top`` suite with the checker in
``rtl/sva.f`` passed 38 tests with no assertion failure. Its two known issues
(``test_random_bus_errors`` and ``test_words_entered_output_halted``) failed
their own checks as they do without the checker.

Findings
--------

The proofs found no fault in ``cbt_rob``. Two weaknesses were found by
reading while the harness was written:

* ``cbt_out_dma`` sets ``restart_pending_q`` again when ``flush_restart`` is
  still high in its rewind cycle, so it rewinds a second time one cycle
  after the halt ends. This is harmless because the DMA's record window is
  not trusted in the two cycles after a rewind, so no record can be taken
  between the two rewinds. The output DMA proof holds that window to its
  rewinds (``h_rec_window``) and reaches two rewinds two cycles apart
  (``c_rewind_twice``). ``cbt_top`` drives ``flush_restart`` with the
  one-cycle pulse of a ``CTRL.FLUSH`` write, so the second rewind needs a
  second write that lands in the rewind cycle.
* ``a_enq_no_overflow`` in ``cbt_rob_sva`` checks each source on its own, so
  two sources queueing writes for one entry in the same cycle could wrap its
  2-bit counter unnoticed. ``a_enq_capacity`` checks the sum.

Escalation scheduler
--------------------

The harness ``dv/formal/cbt_esc_sched_formal.sv`` instantiates
``cbt_esc_sched`` with ``ENGINES`` = 2 and its own ``QUEUE_DEPTH`` parameter,
which defaults to 2 like the RTL's. The prove and cover tasks set it to 8,
the product's depth, with the ``-G QUEUE_DEPTH=8`` option of ``read_slang``.
The fault task keeps 2, because with 8 the bounded check of 12 steps
never fills the queue. In a trial run of ``dv/formal/faults.py`` on a copy
of the task file set to 8, four of the five scheduler faults were caught in
506 s, and the fault that drops bypass words was not. The queue depth must be a power of two for the
harness's offset arithmetic. The correction stream, the two
engines (their asks and word requests included), the fallback and
``flush_abort`` are free inputs, and the watchdog setting is any
value from 1 to 3, held. So words reach the fallback queue by all three
routes, from the stream, by an engine's ask and by a watchdog hand-over. As
in the reorder buffer proof, reset is applied in the first cycle only.

Each engine is modelled by the harness as busy from its start handshake to
its done handshake, to an ask that the scheduler takes or, after an abort
pulse, to its first ``start_ready``. The fallback is modelled as a set of
words it has taken and not yet answered.
The assumptions describe what a soft engine, the fallback and the top level
do:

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
   * - ``a_ask_running``
     - an ask comes only while the engine runs, never with a pass start, a
       data byte or a done beat
   * - ``a_ask_hold``, ``a_ask_answered``
     - an ask and its result are held until answered, unless the engine is
       aborted, and the ask drops after the answer
   * - ``a_word_req``
     - from its first start, the engine's word request is the request it
       was last started with, except for its flags
   * - ``a_tp_done_word``, ``a_tp_done_hold``
     - a fallback result names a word the fallback has taken, with its
       slot, path soft and a route, and is held until taken

The harness names words by rob indices below 16, so at most 16 words are
in the scheduler and the fallback at once. Before the fallback that was
more than the scheduler could hold (8 queued, 2 running, the completion
registers and the output register). With the fallback queue of four and
the words the fallback holds it is not, so the proof does not reach a state
in which the engine queue, the fallback queue, both engines and every
completion register are full at once, nor one with more than 16 words
beyond the correction stream. The order numbers of the scoreboard count
modulo 16, so the 8 words of the engine queue and the 4 of the fallback
queue always carry distinct numbers.

The scoreboard keeps one row per rob index: whether the word is held, its
retention slot, whether it was bypassed, whether it entered the fallback
queue, whether the fallback holds it and, for a word in either queue, its
number in entry order. A second table has one row per retention slot, set
at the accept and cleared at the release, with the word that owns it.

.. list-table::
   :header-rows: 1

   * - name
     - property
   * - ``p_located``
     - every held word sits in exactly one place (engine queue entry,
       engine, fallback queue entry, the fallback, completion register or
       output register), and no place holds a word that is not held
       (nothing lost or duplicated inside, whichever route it takes)
   * - ``p_slot_owner``
     - every place and every word the fallback holds carries an owned slot
       whose row names its word, and every owned slot names a held word
       with that slot, so a released slot is carried by none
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
     - dispatch and the flush drain take the engine queue in accept order
   * - ``p_tp_order``
     - the fallback and the flush drain take the fallback queue in entry
       order, whichever route each word came by
   * - ``p_tp_entry``
     - a word enters the fallback queue from the stream on the bypass or
       list-size-0 route, or from the engine that holds it on the engine
       route with TP_ETA 1 or more, when its ask is taken or after a
       watchdog abort, never after a flush abort
   * - ``p_ask_entry``
     - a taken ask moves the engine's word into the fallback queue in the
       same cycle
   * - ``p_tp_route``, ``p_tp_fresh``, ``p_tp_flush``
     - a result carries a route exactly when its word entered the fallback
       queue, the fallback is never started on a word it holds, and nothing
       enters the fallback queue or starts in the fallback during a flush
   * - ``p_dispatch_idle``
     - a word is started only on an engine that is idle in the engine
       model
   * - ``p_watchdog_due``, ``p_watchdog_only``
     - with a pass start in cycle c and no pass start, byte or done beat in
       cycles c + 1 to c + WATCHDOG, the abort pulse comes in cycle
       c + WATCHDOG + 1, and an abort comes only then or one cycle after
       ``flush_abort``
   * - ``p_grant_wait``
     - a full completion register is granted within 3 cycles (SOURCES - 1)
   * - ``p_done_register``, ``p_bypass_register``
     - a done handshake and a bypass accept put the word in its completion
       register in the next cycle
   * - ``p_abort_leave``
     - an aborted word leaves its engine at most ``ENGINE_ABORT_CYCLES`` +
       ENGINES - 1 cycles after the pulse

Together these give the completion bound. A word whose pass stalls with no
byte and no done beat for WATCHDOG cycles is aborted in the next cycle
(``p_watchdog_due``), leaves the engine at most 17 cycles later
(``p_abort_leave``) and waits at most 3 cycles for the grant
(``p_grant_wait``), and the output register shows it in the cycle after the
grant. So its result comes at most WATCHDOG + 1 + 17 + 4 cycles after its
last pass start, unless it is handed to the fallback, which it then enters
at most WATCHDOG + 1 + 17 cycles after that pass start. A done beat or a
bypass word reaches the reorder buffer at most 5 cycles after its
handshake, as the latency table in ``doc/design.rst`` states. For example,
with WATCHDOG = 2000 and a pass started in cycle 100 that never ends, the
abort pulse comes in cycle 2101 and the FAILED result with the timeout flag
by cycle 2122.

The extra cycle of ``p_abort_leave`` was found by this proof once the
hand-overs were free. When both engines' aborts end in the same cycle and
both words are to be handed over, engine 0's word enters first and engine
1's waits a cycle, which is the fallback queue's one entry per cycle. With
an engine that takes all 16 cycles to go idle, engine 1's word then leaves
17 cycles after its pulse. The bound of 16 held before only because the
harness tied the hand-over off. This is the behaviour that
``doc/design.rst`` (Fallback queue and hand-over) specifies: one word
enters per cycle, a lower engine's hand-over goes first and the other waits
a cycle. The 16 cycles of ``ENGINE_ABORT_CYCLES`` there are the engine's
time to go idle, not the time the word takes to leave, so the design and
its specification agree and the bound of the property and of
``a_abort_leave`` is now ``ENGINE_ABORT_CYCLES`` + ENGINES - 1. The real
soft engine is idle 2 cycles after the pulse, so no test reaches the 17th
cycle.

Together, ``p_located``, ``p_slot_owner``, ``p_result_once`` and
``p_release`` mean that nothing is lost or duplicated across the engines,
the fallback queue and the fallback, and that each slot is owned by one
place at a time until its release. Every owner of a slot carries the word
that the slot's row names, and ``p_located`` puts that word in exactly one
place, so no slot has two owners. The simulation checker tests the same
thing directly, by counting the owners of each slot (``a_slot_owner``). We
first wrote the proof's property that way too, and its induction step had
no result after 15 minutes. They are safety properties. That every
accepted word gets its result at all also needs the fallback to answer
every word it takes, which this harness does not assume, and the engine
queue to drain, which depends on the engines' word times. The words that a
flush takes from the queue are covered by ``p_located``, ``p_order`` and
``p_result_once``, but their drain time is not bounded by a property.

The proof is k-induction at depth 6 with bitwuzla. Helper assertions
(``h_*``) tie the scheduler's engine states, watchdog counters, queue
pointers, completion paths, queue order and slot rows to the harness, and
are proved in the same run. ``h_grant_order`` says that a full completion
register plus its distance from the round-robin pointer never exceeds
SOURCES - 1 cycles of wait, because each grant that passes over it moves
the pointer closer. Yices did not finish the induction step within five
minutes while bitwuzla took seconds, and a bounded check beyond about 8
steps without the helpers was slow with either solver.

The hand-over routes made the proof slower. Before them it took 16 s with
a queue of two and 47 s with eight. With them, and with the slot rows and
``h_grant_order``, sby took 3.5 min with a queue of two and 5.6 min with
eight on the shared machine (load average about 15). Without
``h_grant_order`` the queue of two took 5.5 min. Induction at depth 3 or 4
fails on helpers that need the longer window (``p_grant_wait`` without
``h_grant_order``, then ``h_abort_wait`` and ``h_flushed``), so the depth
stays 6.

The proof found no fault in the scheduler. While the harness was written,
the first bounded runs failed only on slips of the harness itself (a pass
start and a done beat in one cycle, and a done result whose path the
engine left free), which were corrected in the harness. With the hand-overs
free it found the extra cycle of ``p_abort_leave`` described above, which
the specification allows.

Fallback selection bound
------------------------

The fallback must reach its choice of winner within B = 3n - 2k +
ceil(n/8) + 75 + 2^eta T cycles of taking a word when it is idle, and within
B + w I with w words ahead of it (``doc/interface.rst``, Parity, flush and
timing). The harness ``dv/formal/cbt_tp_formal.sv`` checks this on the
whole ``cbt_tp`` by a bounded check from reset. Its ``p_selection_bound``
is ``a_selection_bound`` of ``rtl/sva/cbt_tp_sva.sv`` written again as one
expression, with the same functions for B, T and I, the same counter per
word from its take to the collector's offer, paused in every cycle in which
the output holds the release stream or a result, and the same choice of the
largest B and I among the word and the words ahead. A restart counts as a
take of its own, as in the checker. ``p_offer_has_word`` checks that no
offer comes without a word taken.

The control of every stage is kept exactly: the state machines and
counters of the load, the deltas, the pattern stage with its solver and
three Chien stages, the collector and the release stage, their FIFOs and
every handshake between them. The datapath is cut, so the following take
any value in every cycle:

* the product of every field multiplier (``cbt_gf_mul``) and the value out
  of every field inverter (``cbt_gf_inv``), whose valid and tag pipeline is
  kept
* the word read from a copy bank (``read_word_q`` of ``cbt_ram_sp``), so
  the read data and its parity error are free, the latter only in a cycle
  after a read
* the solver's results to the Chien stages (locator, evaluator, syndromes,
  length and erasure count), while its valid and ready timing is kept
* the lane hits and lane values of the three Chien stages, as in the Chien
  stage's own harness
* the collector's codeword signatures and the metric of each difference
  and codeword (``metric_s4`` and ``metric_acc_q``)

Every trace of the real unit is also a trace of the cut one, so a bound
that holds on the cut unit holds on the real one for the same inputs. The
specification makes the time depend only on n, k and eta, so a correct
design meets the bound whatever values the cuts take. A failure could
also come from values that the real datapath never produces, and its trace
would need a look before the design is blamed. The inputs are free under
these rules:

.. list-table::
   :header-rows: 1

   * - name
     - rule
   * - (driven)
     - the retention store answers every read in the next cycle, with free
       data and parity, as the read return register of ``cbt_retention``
       does
   * - ``a_offer_hold``
     - the fallback queue's offer stays up until taken, as the scheduler
       holds it (its data may change, which only adds traces)
   * - ``a_offer_count``
     - the scheduler offers ``OFFERS`` words after reset, one in the task
   * - ``a_profile``
     - every word has the task's n, k and TP_ETA, with n - k and t to
       match, and a legal profile otherwise (poly[0] set, ERASE_MAX + 2 <=
       n - k, a route)
   * - (tied)
     - ``flush_abort`` is 0, and the output readies are free

The tasks of ``dv/formal/cbt_tp.sby`` run on RS(3, 1) with eta 1, the
smallest code a profile allows, where B = 125 and I = 46. The ``bmc`` and
``reach`` tasks run ``abc bmc3`` to a depth of 140 steps. The ``prove``
tasks run ABC's property-directed reachability (``abc pdr``, IC3), which
has no depth and would cover a take in any cycle, each under a time limit
set in the task (SymbiYosys ``timeout``). The sizes are constants of the
harness (parameters ``N``, ``K`` and ``ETA``), so the solver keeps only
the counters that these sizes need.

.. list-table::
   :header-rows: 1

   * - task
     - what it checks
     - result
   * - ``cbt_tp:bmc_n3_eta1``
     - ``p_selection_bound`` and ``p_offer_has_word``, output readies free
     - no result: stopped at step 95 after 29 minutes, at about 100 s a
       step, with no failure up to there. The bound cannot fail before
       step 127, so this run checks nothing of it
   * - ``cbt_tp:bmc_n3_eta1_first_word``
     - the same with the output never stalled (``a_no_stall``) and the
       release stage held off (``a_release_held``)
     - PASS, no failure in 140 steps (811 s, and 930 s in a second run,
       one core of the shared machine)
   * - ``cbt_tp:reach_n3_eta1``
     - ``r_no_offer``, which must fail, so that a word is known to reach
       the offer under the rules above
     - FAIL as expected in step 45, so the earliest offer comes 43 cycles
       after a take in step 1, against B = 125 (218 s)
   * - ``cbt_tp:prove_n3_eta1_first_word``
     - the assertions and assumptions of ``bmc_n3_eta1_first_word``, by
       ``abc pdr`` with a limit of 2,700 s
     - no result: TIMEOUT after 2,700 s, no further than frame 98, with
       the bound undecided
   * - ``cbt_tp:prove_n3_eta1``
     - the assertions and assumptions of ``bmc_n3_eta1``, by ``abc pdr``
       with a limit of 1,200 s
     - no result: stopped by hand after 789 s in frame 36, at about two
       minutes a frame, with neither property decided

The two assumptions of ``bmc_n3_eta1_first_word`` only remove traces that
cannot break the bound of the one word offered. Before that word reaches the
release stage there is no output, so ``a_no_stall`` changes nothing up to
then. ``a_release_held`` ends every trace in the cycle in which the word
would enter the release stage, which is never before the collector's
offer, so a trace in which the word is late is kept. The only other take
would be a restart, which needs the word in the release stage. Without
them the solver spent most of its time on the release stream, restarts
and stalls after the offer, which cannot affect this word's bound. A run
with ``a_no_stall`` alone reached step 88 in 14 minutes and was stopped.

The bound is not proved. What passes is the bounded check, which is not a
proof for every trace. Its word is the only one offered (``OFFERS`` = 1),
so it finds the fallback idle, and the bound of a word taken in cycle c is
checked only if c + 126 <= 140. Only B is checked, and the w I part of the
bound is not. With words offered freely the solver slowed to over a minute
a step by step 60. It does not reach a restart's own bound, a flush or the
product's sizes.

Neither ``prove`` task closed, and both count as failed. After folding,
the first-word model still has about 13,900 latches and 26,200 inputs. A
first run of the first-word task with a limit of 1,200 s reached frame 119
and ended TIMEOUT, and its last passes of pdr each gave up on
``p_selection_bound`` in frame 118. The run with 2,700 s reached only
frame 98. ABC reported ``p_offer_has_word`` proved (converged in an early
frame) in both first-word runs, but SymbiYosys records no status for a
task that times out, so it is not counted as proved either. With the
stalls free, pdr was still in frame 36 when it was stopped.

No k-induction proof has been run. Without helpers we expect the
induction step to start from unreachable states, such as a stage stuck in
the middle of a word, and a take into such a state can come at any step,
so no depth alone would close it. The helpers would have to tie the state
machines and counters of the load, the deltas, the solver, the three Chien
stages and the collector to the word's age in the monitor. For the first
word alone it would do to show that all 239 bits of flops with a reset in
``cbt_tp`` hold their reset values until the first take, but the
induction would then need a depth above B, which costs about as much as
the bounded check of 140 steps. These helpers have not been written. None
of the five tasks is in the default list of ``make formal``, because none
proves the bound.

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
     - proved unbounded, induction depth 4

The need in ``p_capacity`` is the sum over instantiated elements of
``doc/soft_pass.rst``, computed by the harness from k, L, the ``m_r_q``
register and K. A K above 4,095 counts as too large, so a cost below the
uniform part, which would wrap K, cannot pass the property. The only
assumption is the legal command above.

The budget helpers (``h_cmd``, ``h_bound``, ``h_new_cost``, ``h_budget_ok``
and ``h_state``) hold the command register legal through the pass and tie
the step's new cost and budget check to the cost register. The capacity
proof needs a second group, which follows each limit from its search in
``cbt_mult_limit`` to the take stage of the assigner:

.. list-table::
   :header-rows: 1

   * - helper
     - what it holds
   * - ``h_limit_inputs``, ``h_limit_state``
     - while the search runs and in its done cycle, its k and floor are the
       command's k and the chain's floor, and the elements above the floor
       number L - f. The state register holds one of its six states
   * - ``h_limit_sums``, ``h_limit_tables``
     - the search's tables are k - 1, k a (a + 1)/2, the thresholds
       (k - 1) i and the room 256 - k a (a + 1)/2
   * - ``h_limit_count``, ``h_limit_product``
     - the count and product stages hold the element count, the trial value
       plus one, the product and the room of the current trial value
   * - ``h_limit_fits``
     - the value the search has kept needs at most 256 coefficients at its
       floor, from the first trial to the done cycle
   * - ``h_limit_chain``, ``h_limit_order``, ``h_limit_start``,
       ``h_limit_quiet``, ``h_limit_cmd``
     - the chain runs from its first floor up to L on a legal command, never
       writes a floor twice, starts the search only while it is idle, and
       is idle from the command to the start of the pass
   * - ``h_stored_limit``, ``h_limit_valid_range``
     - during the pass, every stored limit of a floor f <= L needs at most
       256 coefficients, and no floor above 4 is marked
   * - ``h_floor``, ``h_uniform``, ``h_uniform_next``
     - the floors are min(m_R, L) and min(m_R + 1, L), the uniform part is
       k m_R (m_R + 1)/2 and at most the cost, and its step is k (m_R + 1)
   * - ``h_constraints_in_limit``
     - K is 0, or at most the stored limit of the current floor
   * - ``h_fit_same``, ``h_fit_raise``
     - in the take stage, a valid capacity test compares the step's K with
       the stored limit of its floor

The step then goes as follows. A step is taken only when its new K is within
the stored limit of the floor after the step (``h_fit_same`` or
``h_fit_raise``), and that limit fits (``h_stored_limit``). For a fixed
floor the need grows with K, so the constraints after the step fit too. The
solver proves that growth, and that the search's element count matches the
basis table of ``doc/soft_pass.rst``, in the induction step itself. Neither
is assumed. For example, at RS(255,223) and L = 4 the search gives 127 for
floor 1, where g_0 and g_1 need 2 x 128 = 256 coefficients. A step to
K = 128 fails its test and ends the pass.

``prove_capacity`` cuts the three outputs of the greedy queue (head entry,
head valid and full) with Yosys's ``cutpoint``, so they take any value in
every cycle. Every trace of the real assigner is also a trace of the cut
one, so a property proved on the cut assigner holds on the real one. The
capacity argument never uses which entry the queue offers. The cut proof
took 66 s against 76 s for the whole assigner in the runs of the table,
and between 50 and 57 s in earlier runs.
``prove_capacity_whole`` runs the same proof on the whole assigner and
passed as well. No helper constrains the design, because each is an
assertion proved in the same run.

Output DMA write order
----------------------

The harness ``dv/formal/cbt_out_dma_formal.sv`` instantiates ``cbt_out_dma``
with two sources, two word slots and two extrinsic chunk slots per source,
and at most four bursts outstanding, where the product has 16. Every input
is free under the assumptions below, including the bytes, symbols, sequence
numbers, ``CONS_IDX``, word entry, the offered records and the AXI ready
and response signals. The design starts in reset for the first cycle and
never resets again.

The harness keeps three logs of its own. The data log takes a word when the
source handshake of its last byte fires, and the extrinsic log takes a chunk
when its sixteenth symbol or the word's last symbol is taken, in source
order within a cycle. The issue log takes every burst the DMA issues, with
its class, its length and the address it must carry, which the harness
works out from the sequence number and chunk index in its own log and the
ring set-up. For a record it also keeps the record taken.

Beside the logs, the harness follows the reorder buffer's next record
number. It starts at 0, steps with every record taken and goes back to
``PROD_IDX`` at a rewind. The harness also keeps ``CONS_IDX`` of the last
two cycles and does the window test itself. A data burst counts as ready
when the oldest word of the data log not yet issued is at the data head and
inside the window taken against ``CONS_IDX`` of two cycles before, which is
when the two-stage test of ``doc/design.rst`` (Output queues and issue
order) lets it go.

Assumptions
~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - name
     - rule
   * - ``a_setup_stable``
     - ``SLOT_BASE``, ``RING_BASE``, ``EXT_BASE`` and ``RING_LOG2`` do not
       change after reset
   * - ``a_setup_legal``
     - the bases have their low bits zero as the register map defines, and
       ``RING_LOG2`` is 6 to 16
   * - ``a_quiet_start``
     - no byte, symbol or record is offered in the first three cycles after
       reset
   * - ``a_rec_stable``
     - an offered record stays the same until the DMA takes it or the offer
       is withdrawn
   * - ``a_rec_seq``
     - an offered record carries the reorder buffer's next record number
   * - ``a_entry_step``
     - word entry's sequence number steps by one in the cycle after an
       allocation and holds otherwise
   * - ``a_resp_owed``
     - a write response comes only for a burst whose last W beat has been
       sent

``a_quiet_start`` is needed because the ring mask register follows
``RING_LOG2`` one cycle after reset. A word that got its address over that
cycle would go out with the address carry of the reset mask. In the chip no
word or record reaches the DMA that early.

The DMA forms a record's address from its own record count, not from the
record's SEQ field, so ``a_rec_seq`` is what makes the two agree. It is
what ``cbt_rob`` is proved to do (``p_rec_order`` above), and the checker
``rtl/sva/cbt_out_dma_sva.sv`` asserts it in simulation as ``a_rec_seq``.
``a_entry_step`` is how ``cbt_rob`` hands out its numbers to word entry,
and only the helpers of the entry window rest on it.

Properties
~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - name
     - property
   * - ``p_data_order``
     - a data burst is issued for the oldest word of the data log not yet
       issued, from its source and with its sequence number
   * - ``p_ext_order``
     - an extrinsic burst is issued for the oldest chunk of the extrinsic
       log not yet issued, with its source, sequence number and chunk index
   * - ``p_aw_order``
     - every AW handshake carries the next burst of the issue log, at the
       address and with the length that its word, chunk or record needs
   * - ``p_rec_order``
     - a W beat of a record burst is a last beat and carries the record
       taken for that burst, so records leave in the order they were taken
   * - ``p_ext_unbuffered``
     - at most one extrinsic burst has beats that have not yet been read
       into the W buffer
   * - ``p_data_first``
     - no extrinsic burst is issued while a data burst is ready, nor while
       the data head is empty and a word of the data log is not yet issued
   * - ``p_data_after_record``
     - in the cycle after a record is taken, no record is taken while a
       data burst is ready

A beat counts as in the W buffer once it has been read from its queue under
a W buffer credit, so the stage register counts as part of the 4-beat
buffer. With ``p_data_first``, ``p_ext_unbuffered`` says that a ready data
burst waits behind at most one extrinsic burst that is not yet fully in the
W buffer, as ``doc/interface.rst`` (Write order) requires. For example, if
chunk 3 has issued and two of its eight beats are read when data word 12
becomes ready at the head, word 12 is issued before chunk 4, and chunk 4
could not have issued before chunk 3 was fully read. ``p_data_first`` also
covers a word on its way. When the head is empty, every word not yet issued
is in the take or test stage or waits in a packer for its ticket, and
extrinsic must wait for it. A head that the window holds lets extrinsic go,
and so do the words behind it.

``p_data_after_record`` is the exception to the class order. If record 7
is taken in cycle 20 and word 12 is ready in cycle 21, record 8 is not
taken in cycle 21, and with room on AW word 12 goes out in that cycle. The
DMA keeps that priority until the next burst issues, so a cycle with no
room on AW between the two does not let record 8 pass.

At most one record ahead of data
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``doc/interface.rst`` (Write order) also says that a ready data burst goes
out behind at most one record. ``p_data_behind_one_record`` states that,
counting the records taken while the same data burst is ready. It has its
own bounded task, ``one_record`` (12 steps, no helpers), in the default
list. On an earlier RTL that gave data only the cycle right after a record
issue, it failed at step 11: a record was taken in the cycle a data burst
became ready, nothing could be issued in the next cycle because the AW
slice was full after ``awready`` was low, and the next record was taken
ahead of the data burst in the cycle after that. The DMA now keeps the
priority until the next burst issues, and the task passes in 21 s. The
``rob`` bench's ``test_data_behind_record_run`` checks the same rule with
the AW channel always ready.

Helpers
~~~~~~~

The induction closes with helper assertions, proved in the same run.

.. list-table::
   :header-rows: 1

   * - helpers
     - hold
   * - ``h_chain``, ``h_bursts``, ``h_burst_count``, ``h_burst_row``,
       ``h_fifo_pointers``, ``h_w_room``, ``h_w_lasts``, ``h_read_beat``,
       ``h_ext_open``
     - the burst queue, W queue and stage register hold the issue log's
       rows between issue, beat read, last W beat and response, and the
       outstanding count and the open extrinsic burst follow the log
   * - ``h_quiet``, ``h_mask``
     - nothing is queued or issued before the ring mask is valid, and the
       mask then follows ``RING_LOG2``
   * - ``h_data_stages``, ``h_data_rows``, ``h_word_row``,
       ``h_data_queued``, ``h_data_slots``
     - the head, test and take stages hold the oldest words of the data log
       not yet issued, head first, the words queued in the packers follow
       them in ticket order, and every packer's slot count covers its queued
       words, its words in the stages and its bursts not yet read
   * - ``h_data_test_window``, ``h_data_head_window``
     - a word in the test stage or at the head has its distance to
       ``CONS_IDX`` of the cycle before, and the head's window result is the
       test against ``CONS_IDX`` of two cycles before
   * - ``h_rec_seq``
     - the DMA's record count is the reorder buffer's next record number,
       and its last step is the last record taken
   * - ``h_rec_window``, ``h_entry_window``
     - each ``cbt_seq_window`` holds the steps of the last two cycles, the
       distance from its number one cycle back and the three results from
       the number two cycles back, and is trusted from the third cycle after
       reset or a rewind, when its result is the test of its current number
   * - ``h_ext_rows``, ``h_ext_head``, ``h_chunk_row``, ``h_ext_queued``,
       ``h_ext_slots``
     - the extrinsic head and queued chunks are the extrinsic log's rows
       not yet issued, in ticket order, with their slots counted
   * - ``h_data_addr``, ``h_rec_addr``, ``h_ext_addr``, ``h_aw_slice``
     - every data stage holds the low address sum of its own word, the two
       record sums are those of the record count one cycle back and the
       number after it, the registers of the upper base bits plus one follow
       their bases, and the AW slice holds the issue log's next addresses
   * - ``h_stage``, ``h_rec_queue``, ``h_rec_row``, ``h_w_row``
     - a record waits in the record queue from its issue until its beat is
       staged, and the beats in the W queue carry the records of their rows

Tasks
~~~~~

.. list-table::
   :header-rows: 1

   * - task
     - what it proves
     - engine
     - result
     - run time
   * - ``cbt_out_dma:prove_order``
     - all but ``p_rec_order``, unbounded
     - smtbmc bitwuzla, k-induction depth 4
     - PASS
     - 31 s
   * - ``cbt_out_dma:prove_buffer``
     - ``p_ext_unbuffered``, ``p_data_first`` and ``p_data_after_record``,
       unbounded
     - smtbmc bitwuzla, k-induction depth 4
     - PASS
     - 48 s
   * - ``cbt_out_dma:prove``
     - all seven properties, unbounded
     - smtbmc bitwuzla, k-induction depth 4
     - PASS
     - 157 s
   * - ``cbt_out_dma:bmc``
     - ``p_rec_order``, ``p_ext_unbuffered``, ``p_data_first`` and
       ``p_data_after_record`` without helpers
     - smtbmc bitwuzla, 16 steps
     - PASS
     - 176 s
   * - ``cbt_out_dma:cover``
     - the seven covers below
     - smtbmc bitwuzla, 18 steps
     - PASS, all reached
     - 630 s
   * - ``cbt_out_dma:one_record``
     - ``p_data_behind_one_record`` without helpers
     - smtbmc bitwuzla, 12 steps
     - PASS
     - 21 s

The times of the first five tasks are from one ``make formal`` run of them
one after the other (``prove_order``, ``prove_buffer``, ``bmc``, ``cover``
and ``prove``), which took 1,042 s on the shared 8-core machine at a load
average of 1 to 5. ``one_record`` ran on its own afterwards. Only
``cbt_out_dma:prove_order`` is in the default list of ``make formal``.
``prove_buffer`` leaves out the extrinsic order, address and record data
helpers, and ``prove`` adds ``p_rec_order`` and its helpers to
``prove_order``.

The covers show records taken in consecutive cycles (reached in step 6),
chunks of both sources finishing in the same cycle (step 5), a data burst
issued right after a record while the next record waits (step 9), a record
issued right behind a data burst (step 10), a data burst issued behind one
unbuffered extrinsic burst (step 10), two rewinds two cycles apart (step
14), and an extrinsic burst issued in the cycle the previous one is fully
read (step 16).

Planted faults
~~~~~~~~~~~~~~

The planted faults of the DMA are deliberate test bugs in a copy of the
RTL. They run a bounded check of 16 steps without the helpers (task
``faults``), except ``ext_behind_open_ext``, which needs a first chunk of
at least five beats held by a stalled W channel and is only reached at step
19. It runs 20 steps with ``p_ext_unbuffered``, ``p_data_first`` and
``p_data_after_record`` alone (task ``faults_buffer``, named in its row as
``cbt_out_dma:faults_buffer``). Both tasks write no VCD trace, because
dumping the queue RAMs took minutes per fault. The Yosys witness of each
failure is still written. ``make formal-faults FAULT_UNITS="cbt_out_dma
cbt_ext_queue"`` caught all seven,
each on the property of its row, in 1,218 s of wall time on the shared
machine. The solver took about 18 minutes of that on
``ext_behind_open_ext`` and at most a minute on each of the others.

.. list-table::
   :header-rows: 1

   * - fault
     - line changed
     - failed
     - step
   * - ``data_ticket_ignored``
     - a queued word is taken whatever its ticket (``take_match``)
     - ``p_data_order``
     - 9
   * - ``chunk_ticket_ignored``
     - a queued chunk goes to the extrinsic head whatever its ticket
       (``cbt_ext_queue``)
     - ``p_ext_order``
     - 9
   * - ``ext_passes_ready_data``
     - extrinsic no longer waits for data that is ready or on its way
     - ``p_data_first``
     - 9
   * - ``ext_behind_open_ext``
     - extrinsic no longer waits for the open extrinsic burst's last read
     - ``p_ext_unbuffered``
     - 19
   * - ``record_carry_dropped``
     - the record address always takes the base's upper bits, without the
       carry
     - ``p_aw_order``
     - 7
   * - ``record_popped_by_data``
     - the record queue pops at every staged beat
     - ``p_rec_order``
     - 13
   * - ``record_before_ready_data``
     - the record issue no longer gives way to a ready data burst after a
       record
     - ``p_data_after_record``
     - 9

Simulation
~~~~~~~~~~

In simulation, every property but ``p_data_behind_one_record`` runs as a
concurrent assertion of ``rtl/sva/cbt_out_dma_sva.sv``. ``p_ext_order``,
``p_ext_unbuffered``, ``p_data_first`` and ``p_data_after_record`` are
``a_ext_order``, ``a_ext_unbuffered`` with ``a_data_behind_one_ext``,
``a_data_before_ext`` and ``a_data_after_record``. The last two state the
rules on the DMA's own head, stages and window result, and
``a_data_head_window`` checks that result against ``CONS_IDX`` of two
cycles before. ``p_data_order``, ``p_aw_order`` and ``p_rec_order`` are
``a_data_order``, ``a_aw_order`` and ``a_rec_order``. The checker keeps its
own logs for them, like the harness. Data words enter a log when the source
handshake of their last byte fires (``a_word_done`` ties this to the DMA's
own word count), and every issued burst records the address and length that
its word, chunk or record needs, computed from the ring set-up at issue,
with the record itself for a record burst. The assertions use only
implications, because Verilator does not check the sequence operators
``or``, ``within`` and ``[->N]``. The ``rob`` unit bench still checks data
order, every address and every record beat on its own.

Four of the planted faults were run in copies of the repository through
``make test SUITE=rob,rob_ext SEED=1`` on the simulator, whose 34 tests all
pass without a fault. The table gives one test for each and what fired
first in it.

.. list-table::
   :header-rows: 1

   * - fault
     - failed tests
     - example and what fired
   * - ``data_ticket_ignored``
     - 8
     - ``test_ring_sizes_wrap``: ``a_one_head``, then
       ``a_data_take_order``, ``a_data_test_order`` and ``a_data_order``
   * - ``record_carry_dropped``
     - 2
     - ``test_address_carry``: ``a_aw_order``, then the bench's address
       check
   * - ``record_popped_by_data``
     - 32
     - ``test_ext_backpressure``: ``a_rec_order``, then the bench's record
       check
   * - ``record_before_ready_data``
     - 17
     - ``test_data_behind_record_run``: ``a_data_after_record``, then the
       bench's check of records ahead of the data burst

The bench's own checks stop a test at the first wrong address or record
beat, and in most tests with ``record_popped_by_data``, and in
``test_back_to_back_record_addresses`` with ``record_carry_dropped``, they
stopped it before any assertion failed. ``test_ext_backpressure`` passed
with ``data_ticket_ignored`` and fired nothing, so its traffic does not
expose that fault.

Decoding bound and erasure limit
--------------------------------

Two rules of the erasure feature (``doc/interface.rst``, Erasures) are
proved on the two units that decide them. A word whose profile has
ERASE_EN and whose erasure count f is over ERASE_MAX never reaches the
escalation queue, and no word completes OK on the hard path unless its
errata count L, as accepted by the Chien stage, has 2L - f <= n - k (that
is 2e + f <= n - k with e = L - f errors) and, with ERASE_EN, f <=
ERASE_MAX. The Chien stage checks the bound and the limit when it accepts a
locator, and the correction stream completes a word OK only when its
locator was accepted and keeps a word over the limit off the queue, so the
proof is split at the Chien stage's header.

``dv/formal/cbt_chien_formal.sv`` instantiates ``cbt_chien`` with every
input free, the hard path's 16 headers and 24 root banks, and the header
RAM as the wrapper's behavioural array. The script cuts ``lane_q`` and
``lane_hit``, so the root hits and the locator's degree check take any
value in every cycle. This removes
the field arithmetic from the model, and the proof then holds for any
locator and any root pattern. ``dv/formal/cbt_correct_formal.sv``
instantiates ``cbt_correct`` with its Chien inputs, its hard word buffer
writes (ring or slot), memory read data and output readies free. The
decision registers that its helpers read sit in
``cbt_correct_decide`` inside it. Its one assumption,
``a_accepted_bound``, is ``p_accept_bound`` of the Chien harness. The harness takes the count L of
the word at the head of the word queue when its last symbol leaves the
correction stage, and checks the result against it. The profile fields
(n - k, ERASE_EN and ERASE_MAX) of a result are read from the escalation
request register, which holds the word's context from its last symbol
until the next word's last symbol, and f is the result's own erasure count.
Both designs start in reset for the first cycle and never reset again.

.. list-table::
   :header-rows: 1

   * - name
     - unit
     - property
   * - ``p_accept_bound``
     - ``cbt_chien``
     - a header offered as accepted has 2L <= (n - k) + f, and f <=
       ERASE_MAX if its profile has ERASE_EN
   * - ``p_esc_erase_limit``
     - ``cbt_correct``
     - an escalation request whose profile has ERASE_EN carries f <=
       ERASE_MAX
   * - ``p_ok_bound``
     - ``cbt_correct``
     - a result with status OK has 2L <= (n - k) + f, and f <= ERASE_MAX if
       its profile has ERASE_EN

The induction closes with helpers. The bounds read n - k, f, ERASE_EN and
ERASE_MAX from the header fields that stay in flops, so the Chien helpers
need the header RAM only for its bookkeeping:

.. list-table::
   :header-rows: 1

   * - helper
     - holds
   * - ``h_state``
     - the lanes' state is one of its three values
   * - ``h_held``
     - at most 16 headers are held, all of them scanned but the one in the
       lanes while the lanes are busy, and the load pointer is ahead of the
       take pointer by the held count
   * - ``h_fetched``
     - while the read register counts as fetched, a header is held and the
       RAM's read register equals the entry at the take pointer
   * - ``h_checked``
     - a header is marked checked only once it is fetched
   * - ``h_pointers``, ``h_scan_entry``
     - the load, scan and take pointers are below 16, and the scan pointer
       equals the load pointer while the lanes are idle and is one behind
       it otherwise
   * - ``h_scan_fields``
     - the scan's own n - k, ERASE_EN, ERASE_MAX and f equal those of its
       header entry
   * - ``h_locator``
     - an accepted locator meets the bound and the limit of its word
   * - ``h_entry_accepted``
     - every entry marked accepted meets the bound and the limit for its
       root count

In the correction
harness they keep the bound on every word held in the word queue
(``h_word_pointers``, ``h_word_bound``) and on the word in the decision
registers (``h_decided``, ``h_fin_bound``), and tie the escalation request
and the result to those registers (``h_decision_state``, ``h_esc_record``,
``h_esc_limit``, ``h_result_record``). With them both prove tasks pass by
k-induction at depth 4, so the three properties hold for traces of any
length.

.. list-table::
   :header-rows: 1

   * - task
     - engine
     - result
     - run time
   * - ``cbt_chien:prove``
     - smtbmc bitwuzla, k-induction depth 4, lanes cut
     - PASS
     - 137 s
   * - ``cbt_chien:cover``
     - smtbmc bitwuzla, 12 steps, lanes cut
     - PASS, ``c_accepted_with_erasures`` reached in step 10 (before the
       header RAM)
     - 20 s
   * - ``cbt_correct:prove``
     - smtbmc bitwuzla, k-induction depth 4
     - PASS
     - 84 s
   * - ``cbt_correct:cover``
     - smtbmc bitwuzla, 8 steps
     - PASS, ``c_escalated_with_erasures`` (f = ERASE_MAX) and
       ``c_ok_with_erasures`` reached in step 6 (before the ring)
     - 232 s

The prove times are from ``make formal`` runs of the two prove tasks
(``FORMAL_TASKS=cbt_chien:prove`` and ``cbt_correct:prove``) on the RTL with
the header RAM and the ring, on the shared 8-core machine. The cover times
are from ``make formal FORMAL_TASKS="cbt_chien:cover cbt_correct:cover"`` on
the RTL before the short-code hard path. Most of the correction cover's time
goes into writing its two traces of the whole unit. Both prove tasks are in
the default list of ``make formal``, which adds about four minutes (221 s in
the runs above) to the formal job of ``.ci/run``. That job keeps one core
beside the test suites, which take far longer, so the list should still fit
the CI time, but the default list and ``.ci/run`` have not been run with the
new tasks.

The planted faults of the two units are deliberate test bugs, run by
``make formal-faults`` as a bounded check of 12 steps (``cbt_chien``) and
10 steps (the correction harness) without the helpers and with no trace
written. The correction stream's three faults are in its decision stage, so
they are planted in ``cbt_correct_decide``.

.. list-table::
   :header-rows: 1

   * - fault
     - unit
     - expected to fail
   * - the erasure limit left out of the locator check
     - ``cbt_chien``
     - ``p_accept_bound``
   * - every erasure counted twice in the bound (2L <= (n - k) + 2f)
     - ``cbt_chien``
     - ``p_accept_bound``
   * - a header accepted on the root count alone, without the locator check
     - ``cbt_chien``
     - ``p_accept_bound``
   * - a word over the erasure limit escalated
     - ``cbt_correct_decide``
     - ``p_esc_erase_limit``
   * - a word completed OK without an accepted locator
     - ``cbt_correct_decide``
     - ``p_ok_bound``
   * - a result's erasure count written as 0
     - ``cbt_correct_decide``
     - ``p_ok_bound``

``make formal-faults FAULT_UNITS="cbt_chien cbt_correct"`` caught all six
in 228 s, each on its expected property, before the decision stage became
a module of its own. After the split, ``make formal-faults
FAULT_UNITS=cbt_correct_decide`` caught its three in 256 s, each on its
expected property, and ``make formal FORMAL_TASKS="cbt_chien:prove
cbt_correct:prove"`` passed both tasks (13 s and 81 s), both with a
simulation beside them. A first version of the correction task that kept
the helpers and wrote its traces took over four minutes for the first
fault alone, which is why the fault tasks of both units leave them out.

The three ``cbt_chien`` rows of ``dv/formal/faults.csv`` plant the same
faults on the unit's current lines, which read the scan's fields from
registers of their own (``nk_q``, ``erase_max_q``) and write the acceptance
into ``header_accepted_q``. ``make formal-faults FAULT_UNITS=cbt_chien``
caught all three on ``p_accept_bound`` in 85 s.

The same rules run in simulation as concurrent assertions.
``rtl/sva/cbt_chien_sva.sv`` has ``a_accepted_within_bound`` and
``a_accepted_within_erase_limit`` on the accepted header. In
``rtl/sva/cbt_correct_sva.sv``, ``a_esc_within_erase_limit`` (already
there) checks the escalation request, and ``a_ok_within_bound`` and
``a_ok_within_erase_limit`` check a result with status OK against the count
of the word last decided, which the checker registers when the word's last
symbol leaves the correction stage. With them, ``make test SUITE=correct`` passed its 20 tests and ``make test
SUITE=top_erase`` its 18 tests on the simulator at seed 1 with no assertion
failure (250 s and 371 s). In a copy of the repository with the fault
``ok_erasures_dropped``, ``test_erasure_reach`` of the ``correct`` suite
failed on ``a_ok_within_bound``, and with ``erase_limit_dropped`` on
``a_accepted_within_erase_limit`` and ``a_ok_within_erase_limit``. With
``erasures_counted_twice`` the same test passed and no assertion fired.
The words of that test beyond reach are probably rejected on their root
count as well, which we did not look into. No test is known to make the
Chien stage's bound check the deciding one, so only the proof shows that
it holds. The suites were not run under Verilator with the new assertions.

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

For the fallback routes the scheduler checker adds ``a_word_located`` and
``a_slot_owner``, which find every word and every retention slot held in
the scheduler by name (engine queue entry, engine, completion register,
output register, fallback queue entry, or the fallback) and fail when one
is missing or found twice, ``a_tp_entry`` and ``a_ask_entry`` for the
routes into the fallback queue, and ``a_ask_alone`` and ``a_word_req`` for
the two engine assumptions of the proof that no checker asserted before.
Its ``a_abort_leave`` allows ``ENGINE_ABORT_CYCLES`` + ENGINES - 1 cycles,
as the proof does. With these, ``make test SUITE=sched JOBS=1`` passed its
18 tests on the simulator (20 s) and under Verilator (56 s), ``make test
SUITE=tp,tp_release JOBS=1`` its 27 tests on the simulator (65 s) and
under Verilator (177 s), and ``make test SUITE=top_tp,top_tp_faults
JOBS=1`` its 24 tests on the simulator (305 s), all at seed 1 with no
assertion failure, ``test_bypass_route_flush`` of ``top_tp_faults``
among them. The
``tp`` and ``tp_release`` benches do not hold the scheduler, so there only
``cbt_tp_sva`` with its unchanged ``a_selection_bound`` ran. The top-level
suites were not run under Verilator.

The capacity helpers run in simulation too, each under its harness name with
``a_`` in place of ``h_``. The assigner checker has ``a_limit_chain``,
``a_limit_order``, ``a_limit_cmd``, ``a_limit_quiet``, ``a_stored_limit``
(one per floor), ``a_limit_valid_range``, ``a_floor``, ``a_uniform``,
``a_uniform_next``, ``a_constraints_in_limit``, ``a_fit_same`` and
``a_fit_raise``. The search helpers are in a new checker,
``rtl/sva/cbt_mult_limit_sva.sv``, bound to ``cbt_mult_limit``
(``a_limit_state``, ``a_limit_start``, ``a_limit_inputs``,
``a_limit_sums``, ``a_limit_tables``, ``a_limit_count``,
``a_limit_product`` and ``a_limit_fits``), where the command and floor are
the unit's own inputs. Like the other checkers they
are disabled in reset and in a cycle of ``clear``. The new checker is in
``rtl/sva.f`` and among the sources of the ``softfe`` and ``engine``
suites, which hold the assigner's unit tests. With it, ``make test
SUITE=softfe`` passed its 10 tests on the simulator and under Verilator at seed 1,
and ``make test SUITE=engine`` its 14 tests on the simulator, with no assertion
failure. ``make test SUITE=top_soft``, which binds it through
``rtl/sva.f``, passed its 11 tests on the simulator in 476 s with no assertion
failure. The other top-level suites were not run with it.

With the new assertions, the ``sched`` (10 tests), ``softfe`` (10) and
``engine`` (12) suites passed on the simulator at seed 1 with no assertion failure.
The ``top_soft`` suite ran its 7 tests with no assertion failure, but each
test failed its own check on a register read of 0x0D4
(``FRAMES_UNCOMBINED``), which the testbench model reads and the register
block answers with PSLVERR. In a copy with the bypass fault of the table
below, the ``sched`` suite stopped on ``a_located`` and
``a_bypass_register``.

Not proved
----------

* The hard word buffer's ring is checked by assertions in simulation only
  (``cbt_correct_sva``, ``cbt_word_entry_sva``). The correction harness
  leaves the ring's writes free, and no property is about the ring.
* The assigner's capacity property is proved against the ``m_r_q``
  register. That this register is the smallest multiplicity on R is
  asserted in simulation (``a_m_r_floor`` and ``a_m_r_top``), not proved.
* Only the soundness of each capacity limit is proved (its need is at most
  256), not that it is the largest K that fits. A limit that was too small
  would end passes early. The unit and top-level suites compare the
  assignment with the model, which would show that on the words they run.
* No planted fault makes ``p_capacity`` itself fail in a bounded check,
  because the capacity binds only after tens of greedy steps (see Planted
  faults). The two capacity faults are caught by the limit helpers.
* The assigner harness has no cover task, so no formal run shows a pass
  reaching its capacity limit under the harness's assumption. Such passes
  run in simulation, where ``test_rs255_223`` of the ``softfe`` suite
  compares passes at budget 640 that end on the capacity test with the
  model.
* The scheduler is proved with two engines and the product's queue of
  eight, with rob indices below 16 and a watchdog of 1 to 3. With the
  fallback queue, 16 names are fewer than the places, so states with every
  place full are not reached (see Escalation scheduler). Its planted faults
  run with a queue of two. The engines and the fallback are abstract, so
  the proof holds for any engine and fallback that keep the assumptions.
  The simulation checkers assert them against the real units
  (``a_ask_alone``, ``a_word_req``, ``a_ask_hold`` and ``a_tp_done_held``
  in ``cbt_esc_sched_sva``, ``a_ask_answered`` in ``cbt_soft_engine_sva``
  and ``a_done_stable`` and ``a_result_soft`` in ``cbt_tp_sva``).
* That every word the fallback takes gets its result is not proved by the
  scheduler harness, whose fallback may hold a word for ever. The
  selection bound is not proved. A bounded check shows B for one word at
  RS(3, 1) with eta 1, taken by an idle fallback within 14 cycles of reset,
  with the output never stalled, and without a restart or a flush (see
  Fallback selection bound). The part w I for words ahead, the restart,
  eta above 1 and every larger code are asserted in simulation only. The
  release stream after the selection is outside the bound and is not
  bounded by any check.
* The fallback harness takes the retention store's answer one cycle after
  each read as given. ``cbt_retention`` answers that way by construction,
  but no assertion checks it at the fallback's port.
* How long a word waits in the scheduler's queue depends on the engines'
  word times and is not bounded by a proof, nor is the time of a flush
  drain. A word whose engine has started its data output is no longer
  watched by the watchdog, by design, so its completion then depends on
  the output DMA.
* ``cbt_mult_limit`` is proved only inside the assigner, with its inputs
  as the assigner drives them.
* ``cbt_out_dma`` is abstracted. The assumptions, ``a_ready_with_valid`` and
  ``a_rewind_quiet`` are asserted against it in simulation only. The other
  rules of the abstract DMA (answers in order, no record taken while halted,
  and a rewind only with no record in flight) are checked nowhere.
* The proofs run at depths 2, 4 and 8 with three data sources, not at the
  shipped depth of 64, and reset is applied only at the start.
* The record fields other than the sequence number, tag and status, and the
  statistics and interrupt outputs, are not checked by the proofs.
* The decoding bound is proved in two parts joined by an assumption.
  ``cbt_correct`` is proved under ``a_accepted_bound``, which is proved on
  ``cbt_chien`` alone and asserted in simulation where the two units meet.
  Nothing proves that the accepted locator's degree is the number of errata
  in the word, or that the Chien stage finds every root, because the lanes
  are cut. The unit and top-level suites compare decoded words with the
  model.
* The erasure count f is taken as the correction stream receives it. That
  it is the number of erased positions of the word, and 0 without
  ERASE_EN, is not proved.
* The correction harness runs at the product's sizes (n - k up to 32, a
  word queue of two), with n, k and every profile field free. Neither
  harness bounds how long a word takes to decide.
* The output DMA is proved with two sources, two word and two chunk slots
  and four bursts outstanding, with the ring set-up held still. Base
  changes with words in flight, which ``doc/interface.rst`` lets apply from
  the fourth cycle after the APB write, are left out of the harness. The
  ``rob`` bench's ``test_base_change_timing`` checks them in simulation.
  Of the beats on W, only record beats are compared with what was taken,
  not the data and extrinsic bytes.
* That a ready data burst goes out behind at most one record does not hold
  on the present RTL (``p_data_behind_one_record``, see Output DMA write
  order).
