Design review
=============

The plan was reviewed before design work by reviewers who had no part in it.
They worked concrete cases through it and reported only faults they could
show. A second reading of the plan against the requirements added the cases
marked R. Each row gives the failing case, its severity, the fix, and the
test or run that covers it in this repository. A test named here is in the
suite and passes unless the row says otherwise.

Top-level tests live in ``dv/top``, ``dv/top_random``, ``dv/top_soft`` and
``dv/top_combine`` and run with ``make test SUITE=top``, ``top_random``,
``top_soft`` and ``top_combine``. The ``top_combine`` suite runs the tests of
``dv/top/test_top_combine.py``, ``top_flush`` those of
``dv/top/test_top_flush.py`` and ``top_parity`` those of
``test_top_parity.py`` and ``test_top_parity_rows.py``. Unit suites run
with ``make test SUITE=<name>``. The soft-pass model tests run with
``make test SUITE=model``. A test is named as ``suite::test``. Note that
``top_flush`` and ``top`` (from ``test_top_flush_smoke``) both have a
``test_flush_under_traffic`` and a ``test_flush_halted_output``.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 26 26

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - DR-1
     - A word's hard data is held by a closed ring window, the screen
       escalates it, the engine's data is held too, and when the window opens
       the soft write goes out first and the stale hard write second. The slot
       then holds the miscorrection under an OK soft record.
     - critical
     - The DMA queues whole words of data in production order and issues them
       in that order on one AXI ID.
     - ``rob::test_dr1_soft_after_held_hard`` (unit),
       ``top::test_slow_consumer_ring_window`` and
       ``top_soft::test_slow_consumer_screened_escalations``.
   * - DR-2
     - AXI ``wready`` low for 1,000 cycles stalls the correction stream while
       entry keeps going, and a fifth word overwrites the hard word buffer and
       the solver results of a word still being read.
     - major
     - Entry takes a hard-path credit per word covering the word buffer and
       the key-equation and Chien stages.
     - ``top::test_long_bus_stalls`` and the credit assertions in
       ``cbt_word_entry_sva``.
   * - DR-3
     - At RS(40,32) n - tau = t, so rule A always escalates to the maximum
       list size, where the old release rule failed every word. Rule B failed
       a word whose first pass was empty and whose second found a codeword.
     - major
     - Stopping rules only decide whether to raise L. The best candidate is
       released when the rule stops or at the maximum list size.
     - Specified in ``soft_pass.rst``. ``model::test_rule_a_runs_to_maximum_on_hard_failure``,
       ``model::test_rule_b_needs_two_agreeing_passes`` and
       ``model::test_stopping_rules_and_release_on_hard_failures`` cover
       both rules, ``make rescue`` measures the model's rescue fraction, and
       ``top_soft::test_rescue_rs40_32`` runs the block against the model
       (480 words in ``make regress``, the first 168 in ``make test``,
       4,000 with ``make rescue-block``).
   * - DR-4
     - One uniform multiplicity over R never raises R above 1 at cost 640 and
       k = 223, and skipping that step overflows two 256-coefficient
       polynomials.
     - major
     - Greedy over R's hard decisions and the other positions' candidates,
       the transform takes the smallest R multiplicity, the excess becomes
       component constraints, a capacity cap ends the assignment, identical
       passes are reused.
     - Specified in ``soft_pass.rst`` with the capacity figure (127
       constraints at RS(255,223), budget 640).
       ``model::test_cost_and_capacity_bounds`` and
       ``model::test_capacity_figures_rs255_223`` check the model. The bound
       checker of ``cbt_mult_assign`` asserts the cost and capacity limits
       and that of ``cbt_interp`` asserts that no polynomial overflows, in
       every suite that holds them. ``engine::test_rs255_cycles`` runs the
       cost-640 passes. The proof of the cost bound has not been done.
   * - DR-5
     - A data write answered SLVERR halted the DMA, and a flush could neither
       finish nor avoid releasing the bad slot as OK. The rest of a frame in
       read-out was neither completed nor counted.
     - critical
     - A data write error completes the word FAILED with the bus-error flag.
       Only a record write error halts the DMA, and the flush restarts it and
       issues the record again.
     - ``top::test_data_write_slverr`` and ``top::test_record_write_slverr``.
       ``top_flush::test_flush_halted_output`` covers the flush
       half: a record write answered SLVERR halts the DMA at record 3, the
       flush restarts it, record 3 is the first record written after the
       flush write, and traffic after the flush completes as the model says.
   * - DR-6
     - Late and duplicate copies were judged by copy number, so a second copy
       0 after release duplicated the frame's completions and a copy 1 before
       copy 0 was dropped as late.
     - critical
     - Superseded by R-4: only copy 0 opens a slot, and any other copy
       without a resident slot is late.
     - ``top_combine::test_late_duplicate_mismatch`` sends a second copy 0
       and a copy 1 after the release, both dropped as late with one set of
       completions, and a copy 1 before its copy 0, dropped as late, with
       every record and slot compared with the model.
       ``combine::test_drop_rules`` and ``combine::test_two_to_four_copies``
       check the rules at unit level.
   * - DR-7
     - A reset of the block alone with a burst half sent leaves W beats and B
       responses in the fabric, which land as the next word's data.
     - critical
     - ``rst_n`` resets the whole clock domain, the attached bus included, and
       the flush is the recovery under traffic.
     - ``top::test_reset_mid_traffic`` resets the bus models with the block.
   * - DR-8
     - Start of frame was ignored inside an open frame, so a frame that lost
       its ``tlast`` swallowed the next frame.
     - major
     - A start-of-frame beat closes an open frame short, and after a long
       close beats are dropped only up to the next start of frame.
     - ``top::test_missing_tlast``, ``top::test_early_sof``,
       ``top::test_long_frame`` and the ingest unit suite.
   * - DR-9
     - After reset the profile table is empty, so frames accepted at once were
       dropped, and frames for a profile being recompiled were dropped too.
     - major
     - The input enable resets to 0, and a frame whose profile is compiling
       waits.
     - ``top::test_first_cycle_access_every_port`` and
       ``top::test_compiling_profile_waits``.
   * - DR-10
     - Measured per word, codewords 1 to 7 of a depth-8 frame exceed 600
       cycles from their last input symbol.
     - critical if read per word
     - Latency is read per frame, from the frame's last beat to the first
       data beat of its first codeword. The per-word figure is reported beside
       it.
     - ``top::test_line_rate_255_223_depth8`` reports both.
   * - DR-11
     - Two idle cycles per word at entry made a bank's read-out longer than
       the next fill, so the input stalled every frame.
     - major
     - No bubble at entry, and the frame buffer takes the next frame's first
       beats while its last codeword is still read.
     - ``top::test_line_rate_255_223_depth8`` (acceptance ratio),
       ``ingest::test_full_rate_255_223_depth8`` and
       ``top_soft::test_line_rate_with_escalations`` (``tready`` never drops
       after the first frame with one word in 16 escalating).
   * - DR-12
     - With escalations placed at random at 1/16 and 4,000-cycle passes, 19
       of 1,000 modelled runs stalled entry.
     - minor
     - The list-size-1 pass is planned at 3,700 cycles, the requirement's
       test places one escalation in every 16 words, and a random-placement
       run is reported as a figure.
     - ``top_soft::test_line_rate_with_escalations`` reports a
       random-placement run (3 escalations in 64 words, no input stall at
       seed 1). ``make placement`` computes 1,000 runs from the engine times
       that ``engine::test_rs255_list1_occupancy`` measures on the RTL
       (2,806 to 3,837 cycles per word): the queue filled or entry would
       stall in 0 of 1,000 runs of 64, 1,024 and 4,096 words. With every
       word at 4,000 cycles it is 11 of 1,000 runs of 4,096 words. The 1,000
       runs are a queueing computation, not a simulation of the block.
   * - R-1
     - RS(255,223) at depth 8 with ``tlast`` on the fourth beat: codewords 4
       to 7 are all-zero padding, which is a codeword, so they completed OK
       with 223 bytes never received.
     - critical
     - A codeword with any position that the frame did not supply is never
       decoded and completes FAILED with path none and the length-error flag.
     - ``top::test_truncated_frame_not_ok`` and the ingest unit suite
       (incomplete flag).
   * - R-2
     - A faded RS(255,223) word at L = 1, cost 256, spends the budget on
       second increments of strong positions, leaves m_R at 0 and needs 256
       constraints, over twice the pass limit.
     - major
     - When C_L is at least k, every R hard decision gets multiplicity 1
       before the greedy starts.
     - Specified in ``soft_pass.rst``. ``model::test_cost_256_pass_at_rs255_223``
       checks the pass, the ``softfe`` suite checks the assigner's
       pre-assignment against the model, ``engine::test_rs255_cycles`` keeps
       the pass under 4,000 cycles and ``top_soft::test_faded_word_pass_time``
       runs faded words through the block.
   * - R-3
     - A flush dropped codewords that were accepted but had no sequence
       number yet, so software could not tell which tags were lost.
     - major
     - During a flush every accepted codeword still in the frame buffer, a
       partial frame or a combining slot gets a sequence number and completes
       ABORTED.
     - ``top_flush::test_flush_under_traffic`` flushes in the middle
       of a frame while released codewords wait in the frame buffer without
       sequence numbers, both engines hold a word and further escalations
       wait.
       Every word gets one record in sequence order and the words the flush
       releases complete ABORTED. ``top_flush::test_flush_end_every_port``
       checks that every codeword of the frame cut by the flush is ABORTED.
       ``top_flush::test_flush_slots_resident``,
       ``test_flush_copy_waiting`` and ``test_flush_released_tags`` flush with
       combining slots resident (while single copies stream, with a copy
       waiting in the frame buffer, and with four slots full) and check that
       each slot's codewords complete ABORTED in opening order with their
       COPIES, and that the flushed tags then count as released.
   * - R-4
     - A late copy of a tag that had left the 16-entry released table opened a
       new slot and produced a second set of completions.
     - critical
     - Only copy 0 opens a slot and must be sent first. Any other copy without
       a resident slot is late and dropped, however late it is.
     - ``top_combine::test_late_duplicate_mismatch`` pushes a released tag out
       of the table with 16 further slot releases, then sends its copy 1,
       which is dropped as late, and its copy 0, which opens a new slot.
       ``top_combine::test_reset_with_slots_resident`` checks that a reset
       empties the table. ``combine::test_drop_rules`` and
       ``combine::test_released_table_holds_sixteen`` cover the same rules at
       unit level.
   * - R-5
     - A profile committed while the encoder was inside a message changed the
       generator half way, and the parity belonged to neither code.
     - major
     - The encoder snapshots n, k, the field constants and the generator on
       the first message byte and holds its input while that profile compiles.
     - ``top::test_encoder_recommit_during_message``,
       ``top::test_encoder_invalid_and_compiling_profile`` and the encoder unit
       suite.

Extrinsic output
----------------

The extrinsic output changed the architecture, so its plan went through the
same review before its RTL was written. The cases below are marked E. A
later reading of the specification section found the faults listed after
them, which were fixed in ``interface.rst`` before the tests were written.
The extrinsic suites run with ``make test SUITE=top_ext`` and
``top_ext_faults``, and the datapath's own suite with ``SUITE=ext``.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 26 26

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - E-1
     - A hard-final word with BETA 16 and a bit with lambda +31 decided 0 got
       -15, telling the inner decoder 1 about a bit of a confirmed codeword.
       BETA 0 returned the channel negated, and a competitor 300 away with
       lambda +100 gave 27 where 127 was due.
     - serious
     - With no competitor in the list the value is s BETA with lambda not
       subtracted. With one, the metric difference is kept at full width,
       lambda subtracted, and only the result saturated.
     - ``model::test_extrinsic`` works the specification's examples, ties,
       saturation both ways and BETA 0 and 127 by hand. ``ext::test_directed``
       and ``ext::test_random`` check the datapath against that reference,
       and ``top_ext::test_ext_hard_beta_and_shapes``,
       ``test_ext_hard_copies_extreme_lambda`` and
       ``test_ext_soft_ties_and_far_competitors`` check every byte of the
       block's output against the model.
   * - E-2
     - A stored flip in a retention slot under a hard-final word was read
       again at the same address, failed again, and the word completed OK
       with its extrinsic merely marked invalid, against the rule that a
       parity error retries once and then poisons.
     - serious
     - Extrinsic reads follow the word's parity rules. The correction stream
       runs the word again from the retention store once, the engine's check
       covers every read of its release stream and restarts the word once,
       and a second error completes it FAILED and poisoned.
     - ``top_ext_faults::test_ext_parity_hard_retention_once``,
       ``test_ext_parity_hard_retention_twice``,
       ``test_ext_parity_soft_retention_in_check``,
       ``test_ext_parity_soft_competitor_in_check`` and
       ``test_ext_parity_soft_released_parity_positions``, with
       ``correct::test_ext_parity`` and ``engine_faults::test_ext_parity`` at unit
       level.
   * - E-3
     - While an engine streamed its release, the correction stream kept
       producing, the write channel was asked for 111% for about 255 cycles,
       and a 16-beat engine burst ahead of codeword 0's data pushed the frame
       latency from 589 to 605 cycles or more.
     - serious
     - Records and data bursts go first at every burst issue, extrinsic
       bursts are at most 8 beats with one not yet buffered at a time, and
       the latency target is measured with escalation traffic.
     - ``top_ext_faults::test_ext_line_rate_255_223_depth8`` (acceptance,
       worst frame latency and input stalls with one word in 16 escalating),
       ``rob_ext::test_ext_line_rate`` and ``rob::test_ext_class_order`` at unit
       level, and the DMA checker's ``a_data_behind_one_ext``.
   * - E-4
     - The candidate set was defined both as the last pass's candidates and
       as the selector's slots, which differ when the running best came from
       an earlier pass.
     - minor
     - C is d, the running best, together with the last pass's kept
       candidates, a duplicate counting once.
     - ``engine::test_ext_cases`` and
       ``top_ext::test_ext_soft_list_sizes_and_rules`` include rule-B words
       whose released word came from an earlier pass than the last.
   * - E-5
     - The inner decoder resent an iterated frame under its old tag, which,
       as copy 0 of a recently released tag, was dropped as late with no
       completion.
     - minor
     - The specification requires a new tag for each iteration and says
       which resends under an old tag are dropped.
     - ``top_ext::test_ext_iteration_resent`` sends the iteration under its
       old tag (dropped and counted in ``COPIES_LATE``) and under a new tag
       (decoded).
   * - E-6
     - One shared extrinsic datapath would stall the correction stream
       during every engine release.
     - minor
     - One ``cbt_extrinsic`` in the correction stream and one in each engine.
     - ``top_ext_faults::test_ext_line_rate_255_223_depth8`` and
       ``correct::test_ext_throughput``.
   * - E-7
     - An engine that completes a word FAILED was said to write no
       extrinsic, while a word poisoned in its release stream still sends
       all n symbols.
     - minor
     - The engine starts an extrinsic write only for a word it releases OK,
       and a parity error in that release completes it FAILED after the
       whole write.
     - ``engine_faults::test_ext_parity`` (poisoned in the stream, k bytes and n
       symbols sent) and ``engine::test_ext_mixed`` (no symbol for a FAILED
       word).
   * - E-8
     - The hard path's d was undefined for a word whose locator was
       rejected, and the specification did not say which words the hard path
       writes, which a testbench counting bursts needs.
     - minor
     - The hard path writes the extrinsic of exactly the words whose data it
       writes, with d the word it sends.
     - The bench's burst monitor checks one whole hard write for every word
       not aborted, poisoned or in bus error, in every ``top_ext`` test.
   * - E-9
     - A data burst behind an unbuffered extrinsic burst could also wait for
       a record that won the issue first, 13 beats rather than the 12 the
       specification gave.
     - minor
     - The specification names what a ready data burst's W beats follow
       (the records and data bursts ready with it, the rest of one
       extrinsic burst and the W buffer) and gives no beat count.
     - ``rob_ext::test_ext_backpressure`` measures the extrinsic beats ahead of
       a data burst (at most 12, the record excluded).
   * - E-10
     - With the consumer 40 records behind on a ring of 64, words past the
       consumer window took sequence numbers and queued their hard-path
       writes, which waited on the window at the head of the DMA's queues.
       An escalated word's engine writes waited behind them, and its record,
       which software needed before it could move ``CONS_IDX``, never came.
       Release 1.0 had the same hang for data writes alone. The top-level
       test of the extrinsic ring found it.
     - critical
     - A codeword gets its sequence number only when it lies inside the
       consumer window, so every queued write can issue.
     - ``top_ext::test_ext_ring_wrap_lagging_consumer``.

Erasure flags
-------------

The erasure flags changed the architecture as well, and their plan went
through the same review before the RTL was written. The cases are marked X.
The erasure suites run with ``make test SUITE=top_erase`` and
``top_erase_random``, the wrong-word cases with ``SUITE=top_soft_wrong_word``,
and the solver's own bench with ``SUITE=kes``.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 26 26

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - X-1
     - RS(255,223) at depth 8 with ERASE_MAX 32: a 256-beat lock loss gives
       each word 32 erasures, and a lock detector one beat late leaves one
       wrong symbol that is not flagged. Erasure decoding fills the 32
       positions from the other 223, the output syndromes are zero by
       construction, the screen sees no correction outside the erasures,
       and the word completes OK with wrong data. Escalating it fails the
       same way, because the engine's re-encoded word then agrees with every
       informative hard decision.
     - critical
     - ERASE_MAX is at most n - k - 2 at commit, and a word with more
       erasures completes FAILED with the erasure-limit flag and never
       escalates.
     - ``top_soft_wrong_word::test_erase_wrong_word_within_limit`` (f =
       ERASE_MAX with zero and one unflagged wrong symbol, ERASE_MAX + 1 with
       zero to two, no wrong word OK, every record equal to the model),
       ``regs::test_reject_erase_max`` and ``top::test_profile_compile_reject_rules`` for rule 8.
   * - X-2
     - One 200-beat lock loss gave all eight words of a depth-8 frame 25
       erasures, over ERASE_MAX 16, and all eight escalated. Two engines
       need about 16,800 cycles for them, the reorder buffer fills and the
       input stalls, and a second lock loss overflows the queue.
     - major
     - Words over ERASE_MAX complete FAILED and never escalate, and the
       line-rate target states the bursts it assumes.
     - ``top_erase::test_erase_line_rate_255_223_depth8`` and
       ``test_erase_line_rate_255_223_depth8_extrinsic`` (acceptance, input
       stalls after the first frame and the worst frame latency), and
       ``top_erase::test_erase_bursts_depth8``.
   * - X-3
     - Rule A counted erased positions as disagreements, since the hard
       decision there is meaningless, so an RS(40,32) word with 5 erasures
       found at L = 1 ran on to L = 4, and at RS(255,223) every word with
       more than 17 erasures would.
     - minor
     - Rule A counts disagreements over positions that are not erased and
       compares them with n' - tau' for n' = n - f.
     - ``top_erase::test_erase_soft_rules`` (rules A and B at list sizes 1
       to 4, list size and passes equal to the model),
       ``factor::test_stop_rule_a_erasures``, ``engine::test_erasures_rule_a``
       and the model suite's ``test_model_erasures.py``.
   * - X-4
     - The screen needs the erasure marks, but the plan kept the hard word
       buffer at 16 bits, and reliability 0 cannot stand for the mark
       because an in-lock symbol with one zero bit LLR has it too.
     - minor
     - The hard word buffer holds one more bit per symbol, rebuilt from the
       zero sums on a retry from the retention store.
     - ``top_erase::test_erase_screen``, ``top_erase::test_erase_in_lock_zero_llrs``,
       ``top_erase::test_erase_parity_hard_buffer_retry``,
       ``correct::test_erasure_screen`` and
       ``correct::test_erasure_parity_retry``.

Test-pattern fallback
---------------------

The test-pattern fallback changed the architecture, and its plan went
through the same review before the RTL was written. The cases are marked
TP. The fallback's top-level suites run with ``make test SUITE=top_tp`` and
``top_tp_faults``, the decoder's own benches with ``SUITE=tp`` (the whole
decoder), ``tp_front``, ``tp_core``, ``tp_release`` and ``tp_smoke``, and the
scheduler's with ``SUITE=sched``.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 26 26

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - TP-1
     - On a list-size-0 profile at one word in four, a fallback that took a
       word every 1,020 cycles matched the arrival rate exactly. Words 0 to
       3 of a frame escalating back to back left word 3 facing a full queue
       of two: FAILED on a bypass profile, a 255-cycle stall on a stall
       profile, and a backlog that never drains.
     - major
     - A take interval of at most 680 cycles, with load and release
       overlapping the patterns of the neighbouring words, a fallback queue
       of four and 22 retention slots.
     - ``top_tp::test_list_zero_line_rate`` (every escalated word takes
       route 2, acceptance, stalls and frame latency),
       ``top_tp::test_burst_of_eight`` and
       ``top_tp::test_list_zero_random_placement`` (reported as a figure).
       The take interval is measured by ``tp::test_cycles_back_to_back`` and
       ``tp_core::test_cycles_late_roots``.
   * - TP-2
     - With the engine queue driven full on a bypass profile, a queued word
       waits for eight engine completions, runs for about 4,200 cycles and
       holds its reorder buffer entry for about 21,600 cycles, over 64 word
       times, so entry stalls and "the input never stalls" cannot hold.
     - major
     - The bypass target asks that every word meeting the full engine queue
       gets a test-pattern pass while the fallback has room and that every
       word completes once in order. The accepted fraction is reported, not
       required.
     - ``top_tp::test_bypass_route`` (every record against the model for
       its path, acceptance reported) and
       ``top_tp_faults::test_queue_full_bypass``.
   * - TP-3
     - An engine retried a word after a retention parity error, found no
       candidate and handed it over. A parity error in the fallback's copy
       then restarted it a second time, and it could complete OK, against
       the rule of one retry and then FAILED and poisoned.
     - major
     - The request carries the retried flag through the hand-over, and the
       fallback restarts only a word not yet retried.
     - ``top_tp_faults::test_engine_then_fallback_parity``,
       ``top_tp_faults::test_fallback_parity_engine_route``,
       ``top_tp_faults::test_fallback_parity``, ``tp::test_parity_restart``,
       ``tp::test_parity_retried_request`` and ``sched`` and ``engine``
       tests of the hand-over's retried flag.
   * - TP-4
     - A bound of 1,500 cycles from take to the reorder buffer included the
       release stream, which waits on AXI backpressure, and a parity restart
       doubles the run, so an assertion of it fired in legal operation. A
       restart during the stream also broke the engine's rule that an error
       after the release check poisons.
     - minor
     - The bound runs from the take to the selection and allows one
       restart. A release check precedes the stream, and later errors
       poison the word.
     - ``cbt_tp_sva``'s selection bound, which pauses while the output holds
       the release stream, in every ``tp`` test with output back-pressure
       and in ``tp::test_cycles`` (with a restart);
       ``tp::test_parity_after_selection`` and
       ``tp_release::test_parity_poison`` (a flip in the stream).
   * - TP-5
     - RS(3,1) (k = 1, n = 2t + 1) with TP_ETA 4 has three positions, so
       test position 3 and patterns 8 to 15 were undefined, and RS(33,1)
       with ERASE_MAX 30 fails the same way at f = 30.
     - minor
     - The compiler checks TP_ETA <= n - ERASE_MAX, and TP_ETA <= n without
       ERASE_EN.
     - ``regs::test_reject_tp_eta``, ``top_tp_faults::test_commit_tp_eta``
       (the bound and one past it, and an RS(3,1) word with eta 3 through
       the fallback) and ``tp::test_rs3_1``.

The review also recomputed the fallback's cycle budget, the retention slot
count, the reorder buffer's occupancy at the list-size-0 target, the write
channel's load and the record's room for the new fields, and found them as
the plan states. It noted that "aborted" means aborted by a flush, since a
watchdog abort now hands the word to the fallback.

Cases found after release 1.3
-----------------------------

Three faults were found at the ports of release 1.3 by measurement and by
a directed case, each with its failing input (X-5, A-1 and A-2). They are
fixed in the RTL and the specification, and each has a test that fails on
the release 1.3 RTL. Rows A-3 to A-8 come from the hard path for codes of
n <= 8 that followed release 1.3.1. A-3 to A-5 are fixed in the RTL, and
A-6 to A-11 needed no change. The test of A-7 at RS(9,1) fails and is
listed as a known issue, and the limits of A-10 and A-11 are listed there
too.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 26 26

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - X-5
     - RS(40,32) with ERASE_MAX 6 and f = 6: two wrong symbols that the
       lock detector did not flag leave the informative positions one
       symbol from another codeword, whose correction lies on a weak
       position. Errors-and-erasures decoding accepts it (2e + f = 8), the
       screen passes it, and the word completes OK with wrong data. An
       engine under rule A and the fallback release the same words.
     - critical
     - The erasure guard (``interface.rst``, Erasures): on a word with
       f >= 1 every decoder takes a codeword only when it differs from the
       hard decisions in at most n - k - 2 - f informative positions, so a
       wrong release needs three unflagged wrong symbols, and a word at
       f = n - k - 2 that is not final as OK never escalates.
     - ``top_soft_wrong_word::test_erase_guard_reported_word`` (the six
       words of the case, none OK), ``test_erase_wrong_word_two_unflagged``,
       ``test_erase_guard_engine_beyond_g`` and
       ``test_erase_guard_fallback_beyond_g``, the unit tests
       ``correct::test_erasure_guard``, ``correct::test_erasure_guard_decide``,
       ``factor::test_erasure_guard_select`` and ``tp_core::test_erasure_guard``,
       and the model suite's ``test_model_erasure_guard.py``.
   * - A-1
     - RS(255,223) at depth 8 with two copies per tag back to back: the
       combining store held each judgment until the previous frame's writes
       were done and started an add's slot read only at its judgment, so
       every copy cost about five cycles beyond its beats. The frame latency
       grew by 5 cycles a tag (10 with three copies, 15 with four), passed
       600 at the seventh tag and the input stalled once both frame banks
       were full.
     - major
     - The next frame is judged in the cycle the previous frame takes its
       last symbol, a write queue keeps each slot's pending writes
       (``cbt_combine_write``), and the slot reader reads ahead for the next
       add and for the slot that the next copy 0 evicts.
     - ``top_line_rate::test_copies_two_per_tag`` and its variants with three
       and four copies, EXT_EN 0, MAX_LIST 0 and TP_ETA 0 (latency of every
       tag, no stall), and ``combine::test_read_out_two_copies`` to
       ``test_read_out_with_timeouts``.
   * - A-2
     - Single copies of RS(16,8) back to back took a beat in 45.5% of input
       cycles, because the Chien stage took a word only when its Forney
       pipeline was empty (about 42 + n/8 cycles a word), four hard word
       buffer slots held too few short words, the solver took k = 1 words
       every n + 1 cycles, and frames of a few beats waited four cycles for
       a bank every other frame.
     - major
     - The Chien stage takes the next word in its last scan cycle, and roots
       carry their bank through the Forney pipeline (eight root banks, a
       store of six headers, 16 since A-3), with eight hard word buffer
       slots. The solver takes the next syndromes in the cycle its result
       is taken, and a frame of at most 512 beats takes one sub-bank of the
       frame buffer.
     - ``top_line_rate::test_short_*`` (input rate of 21 codes from RS(3,1)
       to RS(255,223) in 31 tests), ``correct::test_word_rate`` and
       ``test_word_rate_short``, ``kes::test_period_k1_codes`` and
       ``ingest::test_short_code_rate``. Codes with n of 8 or less are row
       A-3.
   * - A-3
     - Single copies of RS(3,1) back to back took a beat in 43% of input
       cycles and RS(4,2) in 57%, because the Chien stage took seven cycles
       a word. RS(8,4) at depth 2 fell to 95.6% in the last quarter, because
       its words in flight outnumbered the eight hard slots. With the set-up
       shortened and the ring in place, six Chien headers held RS(3,1) at
       about 5.7 cycles a word.
     - major
     - The Chien columns are aligned to X^(n-k) Psi(X^-1), so a word of
       n <= 8 takes clog2(n - k + 1) set-up steps. Words of n <= 8 take n
       entries of a 128-entry ring of the hard word buffer and one of 16
       short root banks, and the Chien stage keeps 16 headers in a RAM (split
       between flops and the RAM by A-4).
     - ``top_line_rate::test_short_rs3_1_depth1``, ``_depth8``,
       ``test_short_rs4_2_depth1`` and ``test_short_rs8_4_depth2``,
       ``correct::test_word_rate_short`` and ``test_chien_period_short``,
       ``entry::test_ring_credit`` and ``test_mixed_ring_and_slots``, and the
       ring checks in ``cbt_correct_sva``.
   * - A-4
     - The Chien header RAM held the whole header, and a parity error there
       only marked the word poisoned. A flip in the reorder-buffer index, a
       slot, n, k, the sequence number, the tag or the bank then sent the
       result to another word, lost a completion and hung the block, freed
       a retention slot still in use or moved the ring pointer by the wrong
       n. The error was not counted in ``PARITY_ERRORS`` either.
     - major
     - Every steering and record field stays in flops, and the RAM holds
       only the syndromes and the profile fields that shape the decode. A
       first parity error reads the entry again and a second one poisons
       the word. Every erroneous read counts.
     - ``correct::test_header_parity`` (bits 0 and 8 of an entry and a
       syndrome bit, flipped once and for good, at RS(3,1), RS(16,8) and
       RS(255,223)). On the RTL before the fix it hangs at the first case.
   * - A-5
     - Reads of the 24 root banks and of a one-entry header store could
       pass the end of their arrays, which simulation reads as x and the
       equivalence check of a netlist treats strictly, so that it gives no
       answer.
     - minor
     - Such arrays are read through views padded with zeros to every value
       of the index.
     - ``make elab`` and ``make pnr-synth UNIT=cbt_chien`` report no
       SV-276 finding in ``cbt_chien`` or ``cbt_correct``.
   * - A-6
     - A hard word buffer parity error on the last symbol of a short word
       runs the word again. Its ring entries must come back once, and the
       next word must not read the entries of the word before it.
     - major
     - No change was needed. The erroneous item is dropped before the
       correction stage, so the credit goes with the last symbol of the
       second run, and the ring pointer moves at the take. The checkers
       bound the free count and allow no ring credit without a ring word
       in flight.
     - ``correct::test_ring_retry_last`` (60 RS(3,1) words with a flip on
       every tenth word's last symbol, and RS(7,3) words between them, over
       more than one turn of the ring).
   * - A-7
     - Codes of n = 9 to 16 take hard slots and were not measured after the
       short-code change. RS(9,1) was estimated at exactly eight slots of
       words in flight, and RS(9,3) and RS(10,2) close to it.
     - minor
     - No change. RS(9,1) holds a slot for up to 73 cycles (8.1 slots) and
       enters at 9.04 cycles a word on the unit testbench, while the top
       level keeps at least 98% of input cycles for every code.
     - ``top_line_rate::test_short_rs9_1_depth1`` to
       ``test_short_rs16_2_depth8`` (eight codes at depths 1 and 8).
       ``correct::test_word_rate_mid`` fails at RS(9,1) and is listed as a
       known issue.
   * - A-8
     - The test-pattern decoder's Chien searches name their own bank count
       and get no short banks, so a short word in the fallback must take a
       full bank.
     - minor
     - No change. With no short banks a word of n <= 8 is not treated as
       short in the search and takes a full bank.
     - ``tp_core::test_rs3_1`` and ``test_codeword`` and the RS(3,1) cases
       of ``tp::`` tests.
   * - A-9
     - A long word (RS(255,223)) followed by short words: the short words'
       syndromes complete while the solver and the Chien stage still hold
       the long word, and word entry, which has ring room and credits,
       could overwrite the syndrome unit's full output register.
     - none
     - No change. The syndrome unit holds a word's last symbol while its
       output register is full, so word entry waits there.
     - ``top_short_mixed::test_mixed_backpressure`` and
       ``test_mixed_always_ready`` (short frames right after RS(255,223) at
       depth 8, every record and slot against the model).
   * - A-10
     - At RS(3,1) a word completes every three cycles and brings the output
       DMA a data burst and a record. A new data head, a new record and a
       new word at word entry each waited two cycles for the window test, so
       every class went out at most every third cycle, the word pace itself,
       and a cycle lost on the bus was never made up. With the write
       response in the cycle after the last W beat the input took a beat in
       about 0.91 of input cycles at depth 1 and depth 8, and with eight
       outstanding bursts a response more than about 7 cycles after the last
       W beat held the input back further (0.49 at 20 cycles). With EXT_EN a
       short word needs more W beats than it takes input cycles.
     - major
     - The window test runs ahead of the issue (two stages in front of the
       data head, and a test of the next three sequence numbers for records
       and word entry), addresses take one stage with a carry select, and 32
       bursts can be outstanding. EXT_EN on short codes is left as a limit
       of the W channel (README known issues).
     - ``top_line_rate::test_short_rs3_1_depth1`` and ``_depth8`` with the
       immediate response, ``top_line_rate::test_response_*`` (RS(3,1) at
       depths 1 and 8 with responses 0 to 20, 30 and 40 cycles later, RS(4,2), RS(9,1)
       and RS(8,4) at 0 and 20), ``rob::test_issue_rate_short_words``,
       ``test_issue_catch_up``, ``test_response_delay_sweep`` and
       ``test_outstanding_bursts_limit``.
   * - A-11
     - After a long frame the first short words wait for the solver and the
       Chien stage to finish the long word, which costs a switch from long
       to short codes some tens of input cycles that are not made up.
     - minor
     - No change. The specification sets no rate for mixed traffic.
     - ``top_short_mixed::test_mixed_always_ready`` reports the input
       fractions and the longest wait at a frame's first beat.
   * - A-12
     - With records free to go out in every cycle, a word held in an engine
       for thousands of cycles releases a run of some 20 ready records when
       it completes. A record won over data, so codeword 0's data word of a
       frame waited for the whole run, which by reasoning takes the frame
       latency to 589 to 625 cycles against 600.
     - major
     - When the last burst issued was a record, a ready data burst goes
       before the next record, so a ready data burst waits behind at most
       one record, also when AW stalls between them.
     - ``rob::test_data_behind_record_run`` (a run of 22 held records
       released while a data word becomes ready after 1, 4 or 9 of them)
       and the formal task ``cbt_out_dma:one_record`` (12 steps, with AW
       stalls), which found the AW stall case in a first version.
   * - A-13
     - The record's window test looks ahead, but a record address formed
       once from the counter would give a record issued in the cycle after
       another its predecessor's entry, overwriting it.
     - major
     - The record address is formed for the counter and the counter plus
       one and picked by whether a record was issued in the previous cycle.
     - ``rob::test_back_to_back_record_addresses`` (runs after a held word,
       after a restart and after a response stall, across the ring's wrap
       and an address carry).
   * - A-14
     - A base or RING_LOG2 written while a word waits in a stage would go
       out at an address formed before the write, and a carry select whose
       plus-one register follows the base a cycle later could mix old and
       new upper bits. The interface gave no cycle bound.
     - minor
     - Every stage forms its address again in every cycle from the current
       bases, and the interface bounds the change to bursts issued from the
       fourth cycle after the APB write.
     - ``rob::test_base_change_timing`` (bases moved three cycles before a
       held record and data word go out).
   * - A-15
     - While short-code data streams (a data word on its way to the head in
       nearly every cycle at RS(3,1)), extrinsic is never issued, so an
       engine's extrinsic word from an earlier frame waits and its record
       holds the reorder buffer. A new extrinsic chunk also waits two cycles
       at its head, which limits chunks of one or two beats.
     - minor
     - No change. The specification sets no rate for mixed traffic, and
       short codes with EXT_EN are limited by the W channel anyway (README
       known issues).
     - Not measured.
