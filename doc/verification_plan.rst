Verification plan
=================

The whole block is checked by one cocotb testbench on ``cbt_top`` (suite
``dv/top``) against a transaction-level Python model in ``dv/model``. The
model and the tests are written from the interface specification alone. No
expected value is taken from the design.

Run its directed tests with ``make test SUITE=top,top_parity,top_flush`` on
the simulator, or with ``SIM=verilator`` added. The model's own tests run with
``make test SUITE=model``.

Reference model
---------------

.. list-table::
   :header-rows: 1

   * - file
     - content
   * - ``profiles.py``
     - profile fields and their PCODE and PSOFT images, the seven compile
       rules in checking order, and the derived roots and generator
   * - ``field.py``
     - GF(2^8) tables built from the field polynomial
   * - ``encoder.py``
     - systematic encoder and the encoder port's short, long and invalid
       message rules
   * - ``hard.py``
     - syndromes, Berlekamp-Massey, roots below n, Forney, re-check and
       screen, with the outcome and the data slot content of each case
   * - ``records.py``
     - record packing and unpacking by field, reserved bits
   * - ``channel.py``
     - BPSK over AWGN with 6-bit LLRs at 0.5 nat per LSB, clean words and
       planted symbol errors of a chosen reliability
   * - ``top_model.py``
     - the block: frame rules (short, long, dropped beats, invalid profile,
       incomplete codewords, multi-copy frames), sequence numbers, records,
       data slots, statistics counters and interrupt status bits
   * - ``parity.py``
     - the parity rule of each hard-path memory (read again, or run again
       from the retention store) with the outcome and the PARITY_ERRORS of
       one or two failing reads, and the reads that a flip which stays meets

The model is driven by the beats that the monitor sees accepted, in order, so
the expected words exist before the design can write them. Bus errors and
parity faults that a test injects are applied to the model word when it is
entered.

The model is checked against galois and reedsolo by ``dv/model/tests``:
encoding on every shape used at the top level, syndromes, hard decoding for 0
to t errors and beyond t, the primitive polynomial rule over all 256 values
and the generator polynomial. The record layout and the frame rules are
checked against small cases worked by hand.

Testbench
---------

``dv/top/tb.py`` holds the bench. It has these parts:

* AxiStreamSource models on both inputs and an AxiStreamSink on the encoder
  output (cocotbext-axi), each with optional random pauses,
* a small AXI write subordinate with random and scheduled stalls on
  ``awready``, ``wready`` and ``bvalid``, a hold on chosen responses and
  SLVERR injection by slot or ring entry,
* a small APB4 driver that counts wait states and reports ``pslverr``
  (cocotbext-apb raises on an unexpected error and cannot start an access in
  the first cycle after reset),
* one monitor coroutine per cycle that records every handshake with its cycle,
* a checker that compares each data burst and each record with the model.

The checker requires, for every burst, ``awid`` 0, INCR, ``awcache`` 4'b0011,
``awsize`` 4 and ``wlast`` on the last beat. A data burst must go to the slot
of its sequence number with ceil(k/16) beats, the strobes of k bytes and the
model's message bytes. A record must go to its ring entry in sequence order,
equal the model's record field by field with reserved bits 0, and be issued
after every data write of its word has been answered. Every write must lie
inside the window given by ``CONS_IDX``. At the end of a test the bench checks
that every word got exactly one data write and one record, and compares
``PROD_IDX``, every statistics counter and ``IRQ_STATUS`` with the model.
A wait that sees no handshake on any port for a bound of cycles fails the
test.

The bench drives ``rst_n`` high and then low before the clock starts, so the
first reset reaches the block as an edge and no checker samples the random
start state outside reset.

Tests
-----

.. list-table::
   :header-rows: 1

   * - module
     - test
     - covers
   * - ``test_top_regs``
     - ``test_register_reset_values``
     - every register and all 64 profile registers after reset
   * -
     - ``test_register_access``
     - writable bits and reserved bits of every RW register, read-only
       registers ignoring writes, RING_LOG2 range, ``pslverr`` for unmapped
       addresses and partial strobes, ``paddr[1:0]`` ignored, no wait states
   * -
     - ``test_irq_w1c``
     - events of RECORD, FAILED, DROP and COMPILE_DONE, the ``irq`` line
       against the enables, write 1 to clear, and a sweep of a record's
       response around the clear
   * -
     - ``test_profile_compile_accept``
     - PROFILE_COMMIT read-back, compile time, and the derived constants
       through encoding and decoding
   * -
     - ``test_profile_compile_reject_rules``
     - each reject reason, rule order where several rules break, and recovery
       by a later good commit
   * -
     - ``test_commit_while_busy``
     - BUSY and COMPILE_BUSY, ``pslverr`` on a second commit, staging writes
       during a compile
   * -
     - ``test_first_cycle_access_after_reset``
     - reads and writes whose setup phase is in the first cycle after reset
   * - ``test_top_encoder``
     - ``test_encoder_all_profiles``
     - 16 profiles with 16 field polynomials, shortened and full, k = 1 with
       n = 2t + 1, n - k = 32, against reedsolo and the model
   * -
     - ``test_encoder_backpressure``
     - gapless output, input not ready during parity, random pauses
   * -
     - ``test_encoder_wrong_length``
     - early and missing ``tlast``, ENC_LENGTH_ERRORS
   * -
     - ``test_encoder_invalid_and_compiling_profile``
     - dropped message, ENC_INVALID and DROP, a message held for a compile
   * -
     - ``test_encoder_recommit_during_message``
     - a started codeword keeps its snapshot, the next one takes the new FCR
   * -
     - ``test_encoder_reset_mid_codeword``
     - reset during output, then clean codewords
   * -
     - ``test_encoded_words_decode_clean``
     - encoder output sent through the soft input decodes with 0 corrections
   * - ``test_top_hard``
     - ``test_hard_profile_shapes``
     - 16 profiles, n - k from 2 to 32, depth 1 to 8, 0 to 2t errors
   * -
     - ``test_already_codeword_weak_positions_not_screened``
     - a codeword with weak and zero LLRs at ``SCREEN_THR`` 0
   * -
     - ``test_screen_fires``
     - corrections on reliable positions give FAILED with the screened flag
   * - ``test_top_line_rate``
     - ``test_line_rate_255_223_depth8``
     - four back-to-back RS(255,223) frames at depth 8, accept fraction and
       latency
   * - ``test_top_stalls``
     - ``test_long_bus_stalls``
     - ``wready``, ``awready`` and ``bvalid`` held for 1,000 cycles each
   * -
     - ``test_slow_consumer_ring_window``
     - 112 words through a 64-entry ring with a slow consumer
   * - ``test_top_bus_errors``
     - ``test_data_write_slverr``
     - three words FAILED with the bus-error flag, the others unaffected
   * -
     - ``test_record_write_slverr``
     - halt, PROD_IDX, DMA_ERR_SEQ, DMA_HALTED and DMA_ERROR
   * - ``test_top_frames``
     - ``test_missing_tlast``, ``test_early_sof``, ``test_long_frame``
     - long and short closes, dropped beats, length-error flags
   * -
     - ``test_truncated_frame_not_ok``
     - ``tlast`` on beat 4 of a depth-8 RS(255,223) frame
   * -
     - ``test_invalid_profile_dropped``
     - stray beats, frames of invalid profiles, an invalid frame cut by SOF
   * -
     - ``test_compiling_profile_waits``
     - recommit with a new FCR under traffic
   * -
     - ``test_input_enable_pause``
     - IN_EN cleared inside a frame and set again
   * - ``test_top_soft_ready``
     - ``test_soft_ready_ignores_idle_inputs``
     - one scenario run four times from reset with the idle ``tdata``,
       ``tuser`` and ``tlast`` at 0, at X, at new random values every cycle,
       and with SOF set for a valid, compiling or invalid profile and
       ``tlast`` high. It covers a compile with no frame open, an SOF held by
       the compile, a recommit during a frame with gaps, an invalid frame, a
       held output that fills the frame buffer and IN_EN cleared in a frame.
       ``tready`` is sampled every cycle and must never be unknown and must
       equal the run with 0
   * - ``test_top_reset``
     - ``test_reset_mid_traffic``
     - three resets at random points under traffic on every port
   * -
     - ``test_first_cycle_access_every_port``
     - APB access and beats on both inputs from the first cycle after reset
   * -
     - ``test_reset_engines_busy``
     - reset under traffic with both engines busy and four words in the
       escalation queue, then every port in the first cycle after reset
   * -
     - ``test_reset_halted_output``
     - reset of an output halted by a record SLVERR, then every port in the
       first cycle after reset
   * - ``test_top_parity``
     - ``test_parity_frame_buffer``, ``_not_escalated``
     - a stored flip in the frame buffer fails the read and the read again,
       so the word is poisoned with path hard, also when it would escalate
   * -
     - ``test_parity_hard_buffer_retry``, ``_escalates``
     - a flip in the hard word buffer is retried from the retention store,
       and the word is decoded as usual with the retried flag
   * -
     - ``test_parity_hard_buffer_and_retention``
     - flips in both memories give FAILED with poisoned and retried
   * -
     - ``test_parity_retention_once``, ``_twice``
     - a flip in the retention store that the engine reads once (restored
       after the parity interrupt) or twice (left in place)
   * -
     - ``test_parity_engine0_*_once``, ``test_parity_engine1_*_once``,
       ``test_parity_engine0_*_twice``
     - a flip in every engine RAM, once or again after the restart. Word 0
       is flipped after each write until the expected interrupts have come,
       in every RAM except two. The histogram bin is flipped just before
       the prefix walk reads it, and the node RAM flips words that the
       engine wrote, one at a time
   * -
     - ``test_parity_data_queue_hard``, ``_engine``
     - flips in the output data queue of the hard path and of engine 0
   * -
     - ``test_parity_ring_rs3_once``, ``_stays``,
       ``test_parity_ring_rs8_depth2_once``, ``_stays``
     - 14 words of RS(3,1), or of RS(8,4) at depth 2, sent back to back,
       with the ring entries of word 3's first symbol and word 9's last
       symbol flipped after their write. Each word is run again from the
       retention store and completes with the retried flag, and
       PARITY_ERRORS is 2. The flips are put back after their reads, or
       stay, which the second run must not read
   * -
     - ``test_parity_ring_rs3_across_end``
     - as ``_stays`` over 48 RS(3,1) words, with word 21's first symbol
       (entry 63) and word 42's last symbol, which wraps to entry 0
   * -
     - ``test_parity_chien_header_rs3``, ``_rs3_second_turn``,
       ``_rs8_depth2``, ``test_parity_chien_header_rs40_not_escalated``
     - the Chien header entry of one word flipped after its load and left
       flipped, among 14 short words (24 for word 20, whose entry was used
       before), or 6 RS(40,32) words at depth 2. The read and the read again
       fail, so the word completes FAILED with path hard and poisoned, and
       PARITY_ERRORS is 2. The RS(40,32) word has five errors on a profile
       with MAX_LIST 2 and must not escalate
   * - ``test_top_parity_rows``
     - ``test_parity_node_rows_same_cycle``
     - rows 0 and 1 of engine 0's node RAM flipped on every write from a
       column on, alone and together, one RS(40,32) word that meets an error
       in its pass and in its restart. The runs alone show both rows' first
       failing reads in the same cycles, so together PARITY_ERRORS must be
       their sum
   * - ``test_top_flush``
     - ``test_flush_nothing_in_flight``
     - a flush with nothing in flight ends within 64 cycles
   * -
     - ``test_flush_under_traffic``
     - back-to-back RS(255,223) depth-8 frames with escalations, flushed
       with a frame partly received, a frame in read-out, words in the
       escalation queue and both engines busy, and a second flush write
   * -
     - ``test_flush_halted_output``
     - a flush of an output halted by a record SLVERR issues the failed
       record again first
   * -
     - ``test_flush_end_every_port``
     - back-to-back APB reads, a soft beat and an encoder byte offered in
       the first cycle after the flush ends
   * - ``test_top_irq``
     - ``test_irq_reset_values``
     - COAL registers after reset and their field widths, one RECORD per
       record 4 cycles after its response
   * -
     - ``test_irq_count_reached``
     - IRQ_COAL_COUNT of 3 over eight records, clears between events
   * -
     - ``test_irq_time_reached``
     - IRQ_COAL_TIME of 150 from the oldest record counted, records answered
       on and one edge after the edge where the time runs out
   * -
     - ``test_irq_count_and_time_same_cycle``
     - the third record completes the count on the edge where the time
       runs out, one event, and the next record starts a new count
   * -
     - ``test_irq_clear_meets_event``
     - a RECORD clear one cycle before, on and one cycle after the edge of
       the event
   * -
     - ``test_irq_lower_below_pending``
     - IRQ_COAL_COUNT lowered to 2 and to 0, IRQ_COAL_TIME lowered, set to
       0 and the count then lowered, each below what is pending
   * -
     - ``test_irq_reset_with_records_pending``
     - a reset with two records counted, which must not count afterwards
   * -
     - ``test_irq_failed_and_error_responses``
     - FAILED set by its record while RECORD waits for the count, and a
       record answered SLVERR left out of the count

Interrupt coalescing
--------------------

``dv/model/coalesce.py`` steps IRQ_STATUS.RECORD one rising edge at a time.
After each edge the rules are checked over the records whose B handshake is
two edges back or earlier, with the register values written up to that edge,
and a check that fires sets RECORD two edges later, where a clear on the
same edge loses. A record therefore sets RECORD 4 edges after its handshake,
and a register write that lowers a limit below what is pending sets it 2
edges after the write. ``test_top_irq`` holds each record's B response so that the handshake
lands on a planned edge, times its APB writes to planned edges, and samples
``irq`` and both handshakes at every falling edge, so every cycle of ``irq``
is compared with the model (only RECORD is enabled). A test also checks that
each planned edge was met, so a collision the test aims at really happens.

The Interrupts section of ``interface.rst`` gives the 4 edges from a
handshake but says only "at once" for a lowered register, and leaves open
which count takes a record answered next to the edge where the time rule
runs out. The model follows the split of the 4 edges in ``design.rst``
(Interrupts): a lowered register sets RECORD 2 edges after the edge that
takes the APB write, a record answered on the edge where the oldest reaches
IRQ_COAL_TIME is counted in that event, and one answered an edge later opens
the next count.

Combining store unit suite
--------------------------

``dv/unit/combine`` (``make test SUITE=combine``) runs the ingest bench
(ingest, frame buffer and combining store) with a reference that applies the
combining rules to the frames in read-out order. Every test compares every
word (header, sums and poison flags) and the copy, slot, drop and parity
events with the reference. The reference cannot know on its own which frame a
timeout falls before, so the timeout cases either make the order certain by
waiting or take it from the store's timeout pulse and the judgments before it.

.. list-table::
   :header-rows: 1

   * - test
     - stimulus
   * - ``test_two_to_four_copies``
     - tags of one to four copies on two codes, an odd n, single copies
       between, random ``tvalid`` and ``comb_entry_ready``
   * - ``test_copy_three_and_short_copies``
     - copy 3 without LAST_COPY, short copies and the incomplete rule
   * - ``test_drop_rules``
     - late, duplicate and mismatched copies, a copy after release, a copy 0
       of a released tag and a single copy of it
   * - ``test_recommit_between_copies``
     - a recommit with another n, depth or field polynomial between copy 0
       and copy 1 drops copy 1 as a mismatch, and a copy 2 taken after a
       recommit with copy 0's values is added
   * - ``test_released_table_holds_sixteen``
     - a copy 0 of the 17th last released tag opens, of the 16th is late
   * - ``test_eviction_replay_under_backpressure``
     - five tags at RS(255,223) depth 8, ``comb_entry_ready`` at 25%, writes
       into the evicted slot behind its replay are seen
   * - ``test_deferred_release_behind_replay``
     - a timeout replay held by word entry, a last copy and a single copy
       judged behind it go through slots in decision order
   * - ``test_random_copies``
     - 200 frames over six live tags on two codes, random copy numbers,
       duplicates, copies under a third profile index (mismatches), reuse of
       old tags, short frames and backpressure, then a flush
   * - ``test_random_copies_with_timeouts``
     - the same stream with a 1,500-cycle residency limit
   * - ``test_timeout_release``
     - a lone copy 0 times out and its copy 1 is late
   * - ``test_flush_drain``
     - three resident slots released in opening order, uncounted, then
       ``combine_idle``
   * - ``test_slot_parity_reread_recovers``, ``test_slot_parity_poison``
     - a parity flip in a slot word, once and twice
   * - ``test_slot_parity_both_readers``
     - every pair word of two slots flipped while one is replayed and the
       other added to, so both readers meet errors in the same cycles, and
       every failed read counts
   * - ``test_rate_*``
     - the input rate figures below

In the ``regs`` suite, ``test_statistics_parity_count`` drives the parity
count with every value of its field beside single pulses of another counter,
and steps across the 16-bit boundary of the counter's halves with every step
size.

The ``ingest`` suite runs on the same bench and reference, and its random mix
includes copies. Its ``test_idle_ready_ignores_beat_fields`` changes
``tuser``, ``tdata`` and ``tlast`` many times within one cycle while
``tvalid`` is low, in the idle, open, discarding and overrun states and with
both frame buffer banks taken, and ``tready`` must not move. The test also
drives X there, but both simulators read an X on those inputs as 0, so the
X itself never reaches the design in this bench. At the top level, ``top_combine`` and the random suites
send copies through the block and compare every record with the model.

Measured figures
----------------

``make test SUITE=combine TESTS=rate`` prints lines that begin with
``COMBINE_RATE``, with ``comb_entry_ready`` held at 1. On the simulator with
seed 1 the soft input took a beat in every cycle (target at least 98%) with
RS(255,223) at depth 8, two to four copies per tag and a single copy after
each: 48,960 beats with no replay, 46,920 beats with five evictions, 32,640
beats with one timeout and 36,720 beats with six timeouts, four of them in a
row.

``make test SUITE=top TESTS=test_line_rate_255_223_depth8`` prints the
figures in lines that begin with ``LINE_RATE``. On the simulator with seed 1:

.. list-table::
   :header-rows: 1

   * - figure
     - target
     - measured
   * - input cycles that accept a beat
     - at least 98%
     - 100% (8,160 beats in 8,160 cycles)
   * - frame latency, last beat in to first W beat of codeword 0
     - at most 600 cycles
     - 582 to 587 cycles
   * - word latency, last symbol of a codeword to its first W beat
     - none set
     - 589 to 2,372 cycles

Line rate with copies and on short codes
----------------------------------------

The suite ``dv/top_line_rate`` measures the input rate and the output
latency from the ports in two shapes that the line-rate tests above do not
reach: long runs of combined copies, and short codes at one symbol per
cycle. It runs on the shared ``cbt_top`` build and the bench of ``dv/top``,
so every record, data slot, extrinsic slot and counter is compared with the
model. AW and W are always ready, and ``CONS_IDX`` follows the answered
records. Every frame is queued before the first beat, so the source never
leaves a cycle idle. Run it with ``make test SUITE=top_line_rate``
(``SIZE=full`` for the full counts).

The bench's AXI subordinate raises ``bvalid`` ``b_latency`` cycles after the
cycle that follows the rising edge taking a burst's last W beat. With
``b_latency`` 0 it is high in that very cycle and the next edge takes it,
which is the earliest a response can come. We call that the immediate
response and count a response delay from it. The copies tests use
``b_latency`` 1 (one cycle late). The short-code and response-delay tests
use the immediate response and the delays listed below.
``test_response_timing_immediate`` and ``test_response_timing_three_late``
confirm this on the pins. They read ``wvalid``, ``wready``, ``wlast``,
``bvalid`` and ``bready`` at the falling edge, independently of the
monitor, and check for every burst of 24 RS(3,1) frames that ``bvalid``
rises exactly ``b_latency + 1`` edges after the last W beat and is taken at
once, and that the monitor saw the same edges.

Copies per tag
~~~~~~~~~~~~~~

``test_copies_rate.py`` sends tags 0, 1, 2 and so on, each as copies 0 to
c - 1 of 2,040 beats with LAST_COPY on the last. Profile 0 is RS(255,223)
with POLY 0x1D, FCR 1 and depth 8, BUDGET 256, MAX_LIST 1, the stall
policy, TP_ETA 4 and EXT_EN 1 with BETA 32. Every copy of a word for the hard
path carries its own 0 to t weak errors (magnitude 2 against 20). Every 16th
released word escalates. Its copies share out the LLRs of one word, so that
the sums are exactly a word that the models decode as planned: the engine
rescues it at MAX_LIST 1, and at MAX_LIST 0 the fallback's first test
position repairs it on route 2. Equal copies would not do, because the
engine does not rescue the same errors at twice their weight. The test
checks that exactly the planned words escalate and that every word
completes OK.

.. list-table::
   :header-rows: 1

   * - test
     - copies a tag
     - tags, full size and CI size
     - profile
   * - ``test_copies_two_per_tag``
     - 2
     - 48 and 10
     - profile 0
   * - ``test_copies_three_per_tag``
     - 3
     - 32 and 6
     - profile 0
   * - ``test_copies_four_per_tag``
     - 4
     - 24 and 4
     - profile 0
   * - ``test_copies_two_per_tag_no_extrinsic``
     - 2
     - 24 and 8
     - EXT_EN 0
   * - ``test_copies_two_per_tag_list_size_zero``
     - 2
     - 24 and 8
     - MAX_LIST 0
   * - ``test_copies_two_per_tag_no_fallback``
     - 2
     - 24 and 8
     - TP_ETA 0

Each test asserts the figures of use case 3 below. Lines that begin with
``COPY_RATE`` give them, every tag's latency and the first tag over the
target.

.. list-table::
   :header-rows: 1

   * - figure
     - target
   * - input cycles that accept a beat, first beat to last
     - at least 98%
   * - cycles without a beat after the first frame
     - none
   * - tag latency, last beat of the tag's last copy to the first W beat of
       its codeword 0, for every tag
     - at most 600 cycles

Short codes
~~~~~~~~~~~

``test_short_codes_rate.py`` holds one test per code, named
``test_short_rsN_K_depthD``. Each sends single copies (COPY 0, LAST_COPY 1)
of profile 0 back to back, with POLY 0x1D, FCR 1, EXT_EN 0, MAX_LIST 0 and
TP_ETA 0, and 0 to t weak errors in every word. Every write response is
immediate. The first two frames fill
the two frame buffer banks without a stall, so the test sends two frames
more than it measures: at least 24 measured frames and at least 2,000 input
cycles (48 frames and 8,000 cycles at the full size). RS(40,8) at depth 8
kept every cycle for its first 14 frames and then fell, which a shorter run
does not show. ``CONS_IDX`` is written every 4 cycles,
because a small code completes a word every few cycles.

The 31 tests cover these codes:

* RS(3,1) at depth 1 and 8, RS(4,2) at depth 1 and RS(8,4) at depth 2,
  which take the ring of the hard word buffer,
* RS(9,1), RS(9,3), RS(10,2), RS(11,1), RS(12,4), RS(13,1), RS(15,1) and
  RS(16,2), each at depth 1 and 8, which take hard slots and keep the most
  of them in flight,
* RS(16,8) at depth 8 and 1, RS(16,14) at depth 8, RS(32,16) at depth 1,
  RS(32,30) at depth 8, RS(33,1) at depth 4, RS(40,8), RS(48,16), RS(64,32)
  and RS(128,96) at depth 8, and RS(255,223) at depth 1.

.. list-table::
   :header-rows: 1

   * - check
     - target
   * - input cycles that accept a beat after the first two frames, over
       every frame, and over the last quarter of the measured beats
     - at least 98% each
   * - words that escalate or complete other than OK
     - none (a check of the stimulus)
   * - ring entries in use when a record is issued
     - at most half the ring, so that the consumer never holds the output
       back (a check of the bench)

Lines that begin with ``SHORT_RATE`` give the fractions, the fraction in each
quarter of the measured beats, the cycles without a beat and the ring use of
each code.

Response delay
~~~~~~~~~~~~~~

The output DMA has to keep up with a data burst and a record every three
cycles at RS(3,1) while each burst waits for its response.
``test_response_delay_rate.py`` sends the short-code tests' traffic with the
write responses delayed. Its tests are named
``test_response_rsN_K_depthD_delayNN``, where NN is the delay in cycles
after the immediate response:

* RS(3,1) at depth 1 and at depth 8, at every delay from 0 to 20 and at
  30 and 40,
* RS(4,2) at depth 1, RS(9,1) at depth 1 and RS(8,4) at depth 2, at 0 and
  20.

A run is 1,000 frames at the full size. At the CI size it is 300 frames at
depth 1, 150 at depth 2 and 100 at depth 8. That is long enough for the
rate to settle: on the RTL whose DMA issued each class at most every third
cycle, the CI size failed the same tests as the full size at seed 1. Each
test checks the same three
fractions against 98% and the same stimulus and ring checks as the
short-code tests, and the bench checks every record and data slot against
the model. A bench check also confirms that every response was raised at
its planned delay, or as soon as the response before it was taken. Lines
that begin with ``RESPONSE_RATE`` give the fractions and the range of
response delays seen, and a line after each run gives the worst run so far
in the simulation.

Figures
~~~~~~~

At seed 1 and the CI size, ``make test SUITE=top_line_rate`` gives the
figures below. Every test meets its target.

.. list-table::
   :header-rows: 1

   * - test
     - input cycles that accept a beat
     - tag latency (cycles)
   * - ``test_copies_two_per_tag``, ``three`` and ``four``, and the three
       variants with two copies
     - 100%, no stall after the first frame
     - 569 at every tag

.. list-table::
   :header-rows: 1

   * - codes, with the immediate response
     - input cycles that accept a beat
   * - RS(3,1) at depths 1 and 8, RS(4,2) at depth 1 and RS(8,4) at depth 2
     - 1.0000 after the first two frames, over every frame and in every
       quarter
   * - RS(9,1) at depth 1
     - 0.9980 after the first two frames, 0.9926 in the last quarter
   * - RS(9,1) at depth 8, and the other seven codes of n = 9 to 16 at depth
       1 and 8
     - 1.0000
   * - the ten codes of n = 16 to 255
     - 1.0000

With the responses delayed, RS(3,1) at depths 1 and 8 takes a beat in
1.0000 of input cycles after the first two frames, over every frame and in
every quarter at every delay from 0 to 20 cycles and at 30 and 40 cycles.
RS(4,2) at depth 1 and RS(8,4) at depth 2 give 1.0000 at 0 and 20 cycles.
RS(9,1) at depth 1 gives 0.9941 over every frame and 0.9867 in the last
quarter at 20 cycles, the worst of the 52 runs.

On the RTL whose DMA issued a record and a data burst at most every third
cycle each and held at most eight bursts, RS(3,1) took a beat in 0.9088 of
input cycles at depth 1 and 0.9036 at depth 8 with the immediate response,
1.0000 at only a few delays, and 0.4919 at 20 cycles (full size).

RS(9,1) at depth 1 is the closest to the target. Its words hold a hard slot
for up to 73 cycles on the unit testbench, about eight slots' worth
(``doc/design.rst``, Short codes), and the README lists it as a known issue.

At the full size (``make test SUITE=top_line_rate SIZE=full``), on the RTL
before short frames took one sub-bank each, two copies a tag climbed by 5
cycles a tag to 759 cycles at the 38th tag and then held at 760. The input
dropped ``tready`` for 49 cycles after the first frame, and 99.97% of input
cycles accepted a beat.

On a machine with a load of six to eight, the copies tests took 470 s of
simulation on one core at the CI size and the short codes 370 s, before
the 16 tests of codes of n = 9 to 16 were added.

Short codes mixed with long ones
--------------------------------

The line-rate tests send one profile at a time. The suite
``dv/top_short_mixed`` sends frames of short codes (n of 8 or less) between
frames of long codes with no idle cycle at the input, so that in every unit
of the hard path a short word sits next to words of other lengths, depths,
field polynomials and FCRs. A fault that puts one word's symbols into another
word's slot, or decodes a word with another word's constants, shows up as a
wrong record or wrong slot bytes. The suite runs on the shared ``cbt_top``
build and the bench of ``dv/top``, so every record, data slot, extrinsic
slot and counter is also compared with the model. Run it with ``make test
SUITE=top_short_mixed`` (``SIZE=full`` for the full counts).

Profiles
~~~~~~~~

Every short code has a field polynomial and an FCR of its own. All
profiles use the stall policy, so the only outcome that depends on load is
the fallback turning away a word that an engine gave up on, which the
record shows and the bench admits.

.. list-table::
   :header-rows: 1

   * - profile
     - code
     - depth
     - POLY, FCR
     - MAX_LIST, TP_ETA
     - other fields
   * - 0
     - RS(255,223)
     - 8
     - 0x1D, 0
     - 0, 4
     - BUDGET 256
   * - 1
     - RS(40,32)
     - 1
     - 0x4D, 3
     - 1, 0
     - BUDGET 256
   * - 2
     - RS(16,8)
     - 4
     - 0x2B, 1
     - 1, 4
     - BUDGET 256, EXT_EN 1, BETA 20
   * - 3, 4, 5
     - RS(3,1)
     - 1, 2, 8
     - 0x63, 200; 0x5F, 7; 0x1D, 255
     - 1, 0; 0, 3; 0, 0
     - BUDGET 20
   * - 6, 7, 8
     - RS(4,2)
     - 1, 2, 8
     - 0x65, 254; 0x69, 0; 0x71, 120
     - 0, 4; 1, 4; 0, 0
     - BUDGET 64, EXT_EN 1 and BETA 12 on profile 7
   * - 9, 10, 11
     - RS(6,2)
     - 1, 2, 8
     - 0x87, 5; 0x8D, 33; 0xA9, 1
     - 0, 0; 1, 0; 0, 4
     - BUDGET 64, EXT_EN 1 and BETA 12 on profile 11
   * - 12, 13, 14
     - RS(8,4)
     - 1, 2, 8
     - 0xC3, 99; 0xCF, 2; 0xE7, 77
     - 1, 4; 0, 4; 1, 0
     - BUDGET 64

RS(3,1) takes TP_ETA 3 at most, so profile 4 has 3 where the others have 4.
In the erasure test profiles 3 to 14 also have ERASE_EN 1 and ERASE_MAX n -
k - 2, which is 0 for RS(3,1) and RS(4,2) and 2 for RS(6,2) and RS(8,4).

Stimulus
~~~~~~~~

Each frame has a tag of its own. Each word is a random message encoded by
reedsolo, sent with LLRs of magnitude 20 and 0 to t weak errors (magnitude
2). One word in five (one in seven in the erasure test) instead carries
t + 1 to 2t weak errors, and one in forty (one in 53) on RS(255,223), so
that it escalates or fails on the hard path. The frames
come in runs of six short frames drawn at random from profiles 3 to 14, with
one long frame between two runs, RS(255,223), RS(40,32) and RS(16,8) in
turn. Every frame is queued before the first beat, so the source never
leaves a cycle idle. ``CONS_IDX`` follows the answered records every 8
cycles, and the ring has 128 entries. The CI size sends a prefix of the
full stimulus.

In the erasure test a word of an ERASE_EN profile gets 0 to ERASE_MAX + 1
flagged symbols with random LLRs, and its errors are drawn up to the hard
path's reach beside them (2e + f <= n - k, and at most n - k - 2 - f with
erasures). Half of the long frames carry a lock loss over two symbols of
every word, with their LLRs as sent. Their profiles have no ERASE_EN, so
the block must decode those beats as received.

Checks
~~~~~~

Beside the bench's own checks, every test checks the following.

.. list-table::
   :header-rows: 1

   * - check
     - why
   * - the records, in sequence order from 0, carry the tag, profile and
       codeword index of the frames that the soft input took, D words per
       frame in frame order, and no word has two records
     - a word lost, repeated or swapped with a word of another frame fails
       here, whatever the model says
   * - every word planned within the hard path's reach completes OK, and
       its last data write holds the message that reedsolo encoded
     - compares the block with an independent encoder, so that a fault the
       model shares cannot pass
   * - ERASED and ERASE_LIMIT follow from the flags sent (erasure test)
     - the erasure count travels with the word through word entry
   * - at least one short word escalated and one failed on the hard path
     - a check of the stimulus

Tests
~~~~~

.. list-table::
   :header-rows: 1

   * - test
     - what it does
     - why
   * - ``test_mixed_backpressure``
     - mixed frames with AW, W and B each stalled in 20% of cycles at
       random
     - words complete out of their decoding order on the bus while the
       hard path keeps taking short words
   * - ``test_mixed_always_ready``
     - mixed frames with AW and W always ready and B one cycle after the
       last W beat, and the input figures below
     - the hard path at its own pace, with no output stall to space the
       words
   * - ``test_mixed_erasures``
     - the mixed frames with erasure flags, AXI stalled in 10% of cycles
     - erased and over-limit short words next to long words
   * - ``test_mixed_reset_short_traffic``
     - 20 short frames queued, ``rst_n`` pulled low at a random point in
       the cycle once 60% of their beats are in, a frame offered from the
       first cycle after the release and an ID read set up in that cycle,
       then set-up and mixed traffic again with RS(40,32) and RS(16,8) as
       the long codes
     - the read must take two wait states, both inputs stay not ready,
       no write is issued for a word from before the reset, PROD_IDX,
       STATUS, IRQ_STATUS, WORDS_ENTERED, FRAMES_ACCEPTED and every PSTATE
       read their reset values, and the traffic after it decodes
   * - ``test_mixed_flush``
     - mixed frames with a flush written a quarter into the first short
       frame of 16 beats or more after a long frame (once at the CI size,
       after each of the first three long frames at the full size), AXI
       stalled in 10% of cycles
     - the flush flags, no beat taken during the flush, the flush model's
       ABORTED or normal outcome of each word, one record per word in order
       across the flush, and the counters between the flush bounds

Figures
~~~~~~~

``test_mixed_always_ready`` logs the fraction of input cycles that took a
beat, over all frames, over the long and the short frames, and per code. A
frame's span runs from the cycle after the last beat of the frame before it
to its own last beat, so a wait at its SOF counts against it. The
specification sets no target for mixed traffic, so these are reported and
not asserted. The targets of each short code alone are asserted in
``top_line_rate``. At seed 1 the figures were these, at the CI size from
``make test SUITE=top_short_mixed`` and at the full size from the same with
``SIZE=full``.

.. list-table::
   :header-rows: 1

   * - frames
     - CI size (27 frames)
     - full size (111 frames)
   * - all
     - 50.9% (2,474 beats in 4,857 cycles)
     - 50.8% (12,367 beats in 24,370 cycles)
   * - long
     - 100%
     - 96.5%, RS(255,223) 99.2%, RS(16,8) 94.7%, RS(40,32) 40.7%
   * - short
     - 12.2% (330 beats in 2,713 cycles)
     - 12.4% (1,647 beats in 13,258 cycles)
   * - longest wait at a SOF
     - 2,028 cycles, the second short frame after RS(255,223)
     - 2,041 cycles

At the CI size most of the short frames' span is one wait. The second short
frame after RS(255,223), an RS(4,2) frame at depth 2, waited 2,028 cycles at
its SOF. Frames take the two frame buffer banks in turn, so that frame is
placed in a sub-bank of the bank that the RS(255,223) frame still holds, and
a frame that is not small hands a sub-bank back only once its last codeword
has passed it, near the end of its 2,040-cycle read-out at depth 8. That is
read from the frame buffer's rules and was not traced in a waveform, and the
README lists the wait as a known issue. Per code, RS(3,1) at depth 1 took a
beat in 14.6% of its cycles (6 beats in 41), RS(4,2) at depth 2 in 1.4% (32
in 2,315, the wait above), RS(8,4) at depth 1 in 33.0% (32 in 97), and every
other code in 100%.

The whole suite passed on the current RTL at both sizes. ``make test
SUITE=top_short_mixed JOBS=2`` took 98 s (16 to 24 s a test) and, in a
second run on a machine with a load of nine, 117 s (18 to 28 s a test). The
suite is one simulation, so it keeps one core busy. With ``SIZE=full`` it
took 270 s (26 to 73 s a test), and 350 s in the second run.

Hard path of short codes
------------------------

Words of n <= 8 take a ring of the hard word buffer, a short root bank and a
Chien header (``doc/design.rst``, Short codes). The unit suites ``correct``
and ``entry`` test these resources at their limits, and the figures of the
word rate tests are in ``doc/design.rst`` (Word rate, Short codes). Run them
with ``make test SUITE=correct,entry``.

.. list-table::
   :header-rows: 1

   * - test
     - what it does
     - checks
   * - ``correct::test_word_rate_short``
     - words of RS(3,1), RS(4,2), RS(6,2), RS(7,3) and RS(8,4) back to back
       from word entry, with the solver model taking a word every cycle
     - at most n cycles per word at entry, the last word's last symbol
       through the correction stream at most n cycles a word plus one word's
       latency after the first word entered, and every word equal to the
       testbench's reference
   * - ``correct::test_word_rate_mid``
     - the same for RS(9,1), RS(9,3), RS(10,2), RS(11,1), RS(12,4),
       RS(13,1), RS(15,1) and RS(16,2), which take hard slots
     - the same. It fails at RS(9,1), whose words enter every 9.04 cycles,
       and is listed in the suite's ``KNOWN_FAIL``
   * - ``correct::test_chien_period_short``
     - six words of each of RS(3,1), RS(4,2), RS(6,2), RS(7,3), RS(8,4) and
       RS(16,8) held at the solver and then let go at once
     - Chien loads at most clog2(n - k + 1) + 1 cycles apart for n <= 8 and
       6 + ceil(n/8) above
   * - ``correct::test_header_parity``
     - a flip in the Chien header RAM on the middle one of five words at
       RS(3,1), RS(16,8) and RS(255,223): bit 8 kept, bit 0 gone before the
       second read, and a syndrome bit both ways
     - a flip that is gone decodes as usual, one that is kept completes
       FAILED with path hard and the poisoned flag, the words around it
       decode, every erroneous read pulses the Chien stage's parity port,
       and the hard word buffer's count stays 0
   * - ``correct::test_ring_retry_last``
     - 60 RS(3,1) words with a hard word buffer flip on the last symbol of
       one word in ten, and four RS(7,3) words with the same flip between
       them, over more than one turn of the ring
     - every flipped word runs again from the retention store with the
       retried flag, every word gives its ring entries back once, and all
       128 entries are free at the end
   * - ``entry::test_ring_credit``
     - words of n = 3 to 8 with no ring entry given back
     - words enter until fewer than eight entries are free, the next waits
       at its first symbol, every short word's hard slot is 0, and all
       words enter once the entries come back
   * - ``entry::test_mixed_ring_and_slots``
     - 150 words of n = 3, 4, 7, 8, 9, 16 and 40 with credits returned 150 to
       400 cycles late and the input valid in 90% of cycles
     - every word enters, and the bench's per-cycle checks hold: a first
       symbol is taken only with its own resource free (eight ring entries
       or a hard slot), and no cycle is lost while every resource is free

The ring is also checked by assertions in every suite that holds the unit.
``cbt_correct_sva`` follows each ring entry from its write to its word's
credit (a write finds the entry free, a read finds it written, both step in
order) and allows no ring credit without a ring word between take and
credit, and ``cbt_word_entry_sva`` bounds the free count by 128. At the top
level, ``top_line_rate`` (above) and ``top_short_mixed`` run short words
through the whole block. ``top_parity`` flips no bit of the Chien header
RAM or of the ring, so the header's read again, the ring's retry and the
header's count in ``PARITY_ERRORS`` are tested on the unit bench only.

Issue rate of the output DMA
----------------------------

At RS(3,1) a word brings a data burst and a record every three cycles, and
the DMA must issue each kind in every cycle and hold 32 bursts outstanding
(``doc/design.rst``, Output queues and issue order). The tests of
``dv/unit/rob/test_rob_rate.py`` run in the ``rob`` suite on the reorder
buffer and DMA bench (``make test SUITE=rob TESTS=test_rob_rate``).

Their word entry offers a word a fixed number of cycles after it took the
previous one and takes it only while the DMA's ``entry_window_open`` is
high, as word entry does. The bench gates its allocation with that signal
only when its ``entry_window_en`` input is set, which these tests alone do.
Every word has k = 1, sends its byte from source 0 in the cycle after its
allocation, and gets a hard OK result in the cycle after that. AWREADY and
WREADY are high, software reads every record as soon as ``PROD_IDX`` shows
it, and the subordinate answers each burst a fixed number of cycles after
its last W beat.

The subordinate completes a burst in the cycle of its last W handshake, or
of its AW handshake if that comes later, and queues the response for that
cycle plus the delay. It raises ``bvalid`` in the first cycle after the
completion in which the queued time has come and no earlier response is
still waiting for ``bready``. A delay of 0 and a delay of 1 therefore both
answer in the cycle after the last W beat, which is the earliest that AXI
allows. The tests check this timing on every burst and log how many bursts
had their W beat first.

The reference for a record's issue time is a word that has the block to
itself. Each run starts with three such words, and its latency from
allocation to the record's AW handshake is the largest of the three. The
margins below cover the wait of a data burst behind a record of another
word in the same cycle and the response of that burst coming a cycle later,
which is what the specification's issue order allows when the DMA is not
behind. The word counts below are those of the CI size (see Test sizes).

.. list-table::
   :header-rows: 1

   * - test
     - what it does
     - checks
   * - ``test_issue_rate_short_words``
     - 300 words offered every 3 cycles, then 300 every 2 cycles, each
       answered in the cycle after its last W beat
     - after the first 16 words no offered word is refused, and every
       record is issued within the lone word's latency plus two word
       periods of its allocation
   * - ``test_issue_catch_up``
     - 300 words every 3 cycles with AWREADY low in every seventh cycle,
       which falls on each phase of a word in turn
     - the same, with three word periods of margin
   * - ``test_outstanding_bursts_limit``
     - responses held for 600 cycles while 40 words of 1 to 16 bytes come
       one a cycle, then held again under a word with 16 extrinsic chunks
       and a data word that comes after the chunks are issued
     - exactly 32 bursts outstanding (AW handshakes less B handshakes) while
       held, no AW handshake beyond them, never more than 32, at most 30
       extrinsic chunks outstanding, and the later data burst issued while
       the responses are held
   * - ``test_response_delay_sweep``
     - 200 words every 3 cycles at each response delay from 1 to 20 cycles
       after the last W beat
     - after the first 16 words, word entry takes the word in at least 98%
       of the cycles it is offered, and the mean spacing of the records is
       at most 3 / 0.98 cycles

The lone word's latency is a measurement of the design, not a figure of
the specification, so the latency bounds check that the DMA does not fall
behind, not how fast it is. The sweep's 98% is the pace target of the
line-rate tests. At a delay of 20 cycles a burst counts for about 24
cycles, so 16 bursts would be needed for the two bursts of a word every
three cycles, and the DMA's 32 leave room to spare.

Cover points
------------

``dv/top/cover_points.py`` samples every checked record for the profile shape
(n - k, shortened or full, depth, k = 1), status, path, corrections, flags and
erasures, the compile reason of every commit and the kinds of stall a test
applied. The database is written to ``coverage_top.yml`` in the suite's build
folder.

Test-pattern fallback
~~~~~~~~~~~~~~~~~~~~~

Every checked record with TP_ROUTE set is sampled for its route and outcome,
the word's TP_ETA, TP_FOUND and, for a word released OK, the lowest pattern
that found the winner in the model's ``TpResult``. The outcome is read from
the record as follows:

.. list-table::
   :header-rows: 1

   * - outcome
     - record
   * - ``ok``
     - status OK
   * - ``poisoned``
     - status FAILED with the poisoned flag
   * - ``screened``
     - status FAILED, not poisoned, TP_FOUND at least 1 and the screened flag
   * - ``failed``
     - any other FAILED record, in practice TP_FOUND 0
   * - ``aborted``
     - ABORTED, sampled by the bench (below)

A winner that fails the syndrome re-check on a word that the hard path had
screened would also read as ``screened``. Only a fault after the release
check causes that, and no top-level test has one. An ABORTED record carries
TP_ROUTE 0, so ``HeldWatch`` in ``test_tp_faults.py`` takes the sequence
number and route of every push into the fallback queue from the scheduler's
``tp_push_req``. A word pushed before a flush whose record is ABORTED was
held by the fallback, because a word that the fallback had finished is final
and keeps its result. The watch also gives the model route 1 at the push,
where the record would give it too late for a parity error or a flush. The
full queue is sampled by the queue probes of both suites, on a stall profile
when a request of the correction stream waits with four words queued, and on
a bypass profile when a word is turned away against four.

The specification rules out none of the fifteen pairs of route and outcome,
so the cross has no excluded bin. Every route takes any escalation,
including a word whose hard result the screen refused, so the fallback's
screen can refuse a winner on each of them. Two parity errors in the
fallback's copy poison a word of any route, and a flush aborts every word
that the fallback holds. The route 3 words under the screen reach the
fallback after a watchdog abort (WATCHDOG 8), which hands over every word.

.. list-table::
   :header-rows: 1

   * - cover point
     - bins
     - hit by (``top_tp_faults`` unless named)
   * - ``top.tp.route_x_outcome``
     - routes 1 to 3 by the five outcomes (15), with the points
       ``top.tp.route`` and ``top.tp.outcome``
     - route 1: ``test_bypass_route_outcomes`` (ok, failed, screened,
       poisoned) and ``test_bypass_route_flush`` (aborted). Route 2:
       ``test_codewords_found`` (ok, failed, screened),
       ``test_fallback_parity`` (poisoned), ``test_flush_fallback_busy``
       (aborted). Route 3: ``test_handover_engine_failure`` (ok, failed),
       ``test_engine_route_screen_flush`` (screened, aborted),
       ``test_engine_then_fallback_parity`` (poisoned)
   * - ``top.tp.eta``
     - 1 to 4
     - ``test_codewords_found``
   * - ``top.tp.found``
     - 0 to 16
     - ``test_codewords_found``
   * - ``top.tp.winner``
     - 1 to 15
     - ``test_codewords_found``
   * - ``top.tp.queue_full``
     - stall, bypass
     - ``test_queue_full_stall``, ``test_queue_full_bypass``, and the
       bypass bin in ``top_tp``

Route 1 with ``aborted`` is hit by ``test_bypass_route_flush`` alone.

Pattern 0 never wins a word that the fallback releases, so it has no bin.
Pattern 0 decodes the hard decisions with the hard path's own decoder, so a
word whose pattern 0 decodes reached the fallback only because the screen
refused that codeword, and the fallback's screen refuses it again when it
wins.

``test_codewords_found`` draws words on list-size-0 profiles RS(40,38),
RS(128,126), RS(192,190) and RS(255,253) with eta 4, each a codeword with
two wrong symbols and four positions holding one weak bit, at magnitude 28
elsewhere, which is above SCREEN_THR. It keeps a word when the model gives
it a TP_FOUND, a winner or an outcome not yet drawn, until all are there (28
words at seed 1), and adds a word released OK on RS(40,38) with eta 1, 2
and 3. The route 1 tests send ten words that the engines decode on a bypass
profile with MAX_LIST 4, enough for both engines and their queue of eight,
and the words under test right behind them. The poisoned word takes two
copy flips, a restart and then the poison.

Open items
----------

* After a flush, WORDS_SCREENED and WORDS_ESCALATED are checked between
  bounds, because an ABORTED word may or may not have been screened or
  handed to an engine.
* The set-against-clear sweep of IRQ_STATUS shows the offset where a record
  response stops being cleared, but the bench cannot see the internal cycle
  in which the event lands, so it checks only that the bit is cleared before
  and kept after.
* The parity tests deposit flips into the storage arrays of the RAM
  wrappers. Their paths are kept in one table, ``MEMORIES`` in
  ``test_top_parity.py``, and an engine RAM whose path is gone is found by
  its instance name below the engine. A frame buffer flip stays in the array,
  so the read again fails too, and a single frame buffer error that the read
  again clears is not produced.
* Every histogram read is followed by a write of the same bin, so a flip
  made after a count is often rewritten before a checked read meets it. The
  histogram test therefore flips a counted bin, other than the first, in the
  cycle before the prefix walk reads it, and puts it back after that read. It
  reads the sort unit's state, prefix bin, key range and written-bin flags by
  name.
* The other engine RAMs but one have a word that the engine always reads
  after its last write: stream index 0 of the position RAM and of the
  by-stream RAM, rank 0 of the sorted list and of the result RAM, the first
  kept row of the row RAM and symbol 0 of the released word RAM slot. Their
  tests invert the parity of word 0 after every write of it until the
  expected parity interrupts have come, so the last read before the restart
  always meets a flip, and the first one that does ends the pass. The node
  RAM has no such word that we can name without its bank layout, so its test
  still flips a written word and gives up on a word that is written again
  before a read, and a timing change can leave it without an error. Every
  parity test stops with "no read met a flipped word" when ``PARITY_ERRORS``
  is 0 after the drain.
* The ring tests find a flipped symbol's entry by its value, so the
  symbol carries a reliability (13 or 14) that no other symbol of the
  traffic has, and every ring entry is cleared first. The header tests
  cannot predict an entry's content, so they clear all 16 entries, give
  every word at least one error, and take the entry of the (w + 1)-th
  change as word w's. The "once" ring tests put a flip back when
  PARITY_ERRORS shows its read, which an APB read sees a few cycles late.
  Since the second run does not read the ring, that delay does not change
  the outcome.
* A Chien header error that the read again clears is not produced at the
  top level, because the read again follows the first read too closely for
  the bench to put the flip back. Only the model's unit test
  (``test_header_read_again_clears``) has that case.
* The same-cycle parity tests of ``top_combine`` expect an exact count
  whatever the timing, because every read of a flipped word fails and is
  read again once. The bench cannot see the cycle of each error, so the
  same cycle is reached by flipping whole frames and slots. The frame buffer
  and slot test counts 516 instead of 768 on a block that counts one error a
  cycle. The two slot readers overlap for about 290 cycles, and since each
  issues at most every other cycle they can keep to opposite cycles, so that
  test runs three times with copy 1 sent 0, 1 and 2 cycles later. On a block
  that counts one error a cycle the second run counts 188 instead of 256.
* The simulator reads an X driven on an input as 0 in the RTL runs, so the
  X run of ``test_soft_ready_ignores_idle_inputs`` equals the run with 0.
  The random and SOF runs carry the check there. It has not been run on a
  netlist.
* In ``test_parity_node_rows_same_cycle`` the first run after the bench
  starts is released a cycle later than the others, so it only warms up.
* The data slot of a bus-error word is not compared, and neither is the slot
  of an ABORTED word, which the specification leaves undefined.
* A word that had a sequence number at a flush may complete with its normal
  outcome or ABORTED, and the bench cannot see which words had one, so every
  word released before the flush write and without a record is allowed both.
  WORDS_SCREENED and WORDS_ESCALATED are then checked between bounds.
* The encoder's input window during parity is checked after moving it back by
  the measured input-to-output latency, because a gapless output needs the
  next message's first byte before the last parity byte leaves.
* The requirements' rescue, AWGN and 4,000-word runs need the soft engine and
  are not part of this suite.

Coverage
--------

``make coverage`` measures line and branch coverage of the shipped RTL, the
files of ``rtl/cbt_top.f``, and checks the cover points of the top-level
suites. Of the Verilator suites that compile at least one of those files, it
runs with ``make test SIM=verilator COVERAGE=1`` only those that reach a line
point, branch arm or cover bin that no other suite of the run reaches, unit
and top-level suites alike. Six of them are cut to fewer tests
(``FILTERED`` in ``dv/rtl_coverage/report.py``) and run in a second pass
with those tests alone. Four keep only the tests that reach what the rest
miss, and ``top_erase`` and ``top_ext`` leave out their longest tests, which
reach nothing more. The other 26 suites are left out (``LEFT_OUT`` in the
same file), each with its reason in a comment there.
They still run in ``make test``, and the head of the report lists them
beside the tests that the cut suites ran.

.. list-table::
   :header-rows: 1

   * - suite
     - tests run
     - what no other suite or test of the run reaches
   * - ``combine``
     - all
     - 11 arms of ``cbt_combine`` and ``cbt_combine_read``
   * - ``encoder``
     - all
     - 1 arm of ``cbt_encoder``
   * - ``engine``
     - all
     - 2 arms of ``cbt_soft_engine`` and ``cbt_soft_rows``
   * - ``engine_faults``
     - ``test_parity_word_ram``
     - 2 arms of ``cbt_soft_engine``
   * - ``factor``
     - all
     - 7 arms of ``cbt_factor`` and ``cbt_select``
   * - ``ingest``
     - all
     - 7 arms of ``cbt_ingest`` and ``cbt_deinterleave``
   * - ``reenc``
     - all
     - 2 arms of ``cbt_reencode``
   * - ``regs``
     - all
     - 1 arm of ``cbt_stats``
   * - ``sched``
     - all
     - 1 arm of ``cbt_esc_sched`` (a flush that empties the fallback queue)
   * - ``softfe``
     - all
     - 3 arms of ``cbt_mult_assign`` and ``cbt_rel_sort``
   * - ``tp_core``
     - all
     - 1 arm of ``cbt_tp_collect``
   * - ``tp_front``
     - all
     - 1 arm of ``cbt_tp_delta``
   * - ``tp_release``
     - all
     - 4 arms of ``cbt_tp_release``
   * - ``tp_smoke``
     - all
     - 3 arms of ``cbt_tp``, ``cbt_tp_release`` and ``cbt_fifo``
   * - ``top``
     - all
     - 29 bins (compile reasons 1 to 9, stall kinds, shapes, TP_ROUTE 2)
       and 5 arms of ``cbt_out_dma`` and ``cbt_rob``
   * - ``top_erase``
     - all but the two line-rate tests
     - 15 bins of the erasure points and 2 arms of ``cbt_correct`` and
       ``cbt_syndrome``
   * - ``top_ext``
     - all but ``test_ext_soft_list_sizes_and_rules``
     - 11 bins of the extrinsic points and 1 arm of ``cbt_soft_feed``
   * - ``top_flush``
     - ``test_flush_slots_resident``
     - 1 arm of ``cbt_flush`` and the bin ``('full', 2)`` of
       ``top.word.n_x_status``
   * - ``top_parity``
     - ``test_parity_engine0_node_ram_once``
     - 1 arm of ``cbt_factor`` (a parity error of its RAM)
   * - ``top_soft_faults``
     - all (one test)
     - the bins ``timeout`` of ``top.word.flag`` and 2 of ``top.word.path``
   * - ``top_tp_faults``
     - ``test_handover_engine_failure``, ``test_handover_watchdog``,
       ``test_bypass_route``
     - the bins 1 and 3 of ``top.word.tp_route``

The counts are from the run of ``make coverage JOBS=6`` below. The release
1.2 set was picked from the per-suite coverage files of a full-size run of
the 31 suites that the target ran then, and from single tests of the
suites that are cut. For the fallback we ran ``make coverage`` with that set
and every new suite whole, then the 25 suites it left out with ``make test
SIM=verilator COVERAGE=1`` (the second pass of ``COV_ALL=1``), and the three
chosen tests of ``top_tp_faults`` alone, and compared the per-suite files
with the merging code of ``report.py``. The chosen suites and tests reach
exactly the 3,999 line points and branch arms and the 125 bins that all of
them reach together, and each reaches something that the others miss. A
suite is cut only where a few tests reach all that it adds. ``engine``,
``top``, ``top_erase`` and ``top_ext`` need more tests than that, so they run
whole.

The comparison changed the set as follows:

* ``tp`` reaches nothing that ``tp_core``, ``tp_front``, ``tp_release``
  and ``tp_smoke`` miss, and ``top_tp`` nothing that ``top_tp_faults`` and
  the unit suites miss, so both are left out. ``tp`` took 237 s under
  Verilator in the first run, ``tp_core`` and ``tp_front`` 130 s together
  in the second pass, both beside other suites.
* ``fifo`` is left out, because ``tp_smoke`` now reaches its one arm.
* ``sched`` is back in the run. It is the only suite that flushes the
  scheduler with words in the fallback queue (the ``tp_flush_pop`` arm of
  ``cbt_esc_sched``, 15 lines). The run without it missed them.
* ``top_tp_faults`` runs twelve of its sixteen tests: the two hand-over
  tests and ``test_bypass_route`` for TP_ROUTE 3 and 1, and nine that hit the
  fallback's cover bins. Its other four tests reach nothing more.
  ``top_tp_targets`` is left out, and reaches nothing more.

For release 1.3.1 the run leaves out ``top_line_rate``, and runs
``top_erase`` without its two line-rate tests and ``top_ext`` without
``test_ext_soft_list_sizes_and_rules``. In the CI run of release 1.3.1
these took 838 s, 96 s and 260 s under Verilator, and ``make coverage
COV_ALL=1`` (below) shows that they reach nothing that the rest of the
selection misses.

``make coverage JOBS=6`` at the CI size with seed 1, with every Verilator
model built from scratch and no other work on the machine, ran these suites
and tests in 5 min 58 s of wall time and 1,793 CPU seconds (user and
system). It gave 99.7% of lines (6,337 of 6,359), 99.4% of branches (3,121
of 3,139) and 125 of 125 bins, the figures of all suites together. The
scored code grew by 1,153 lines and 543 branches. The fallback's six files
hold 1,028 lines and 491 branches, of which 6 lines and 6 branches are not
reached: the default arms of the state cases of
``cbt_tp_load`` (line 141), ``cbt_tp_collect`` (line 609) and
``cbt_tp_release`` (line 261), the read past the list in ``cbt_tp_collect``
(line 685), and an abort and a wait for ``finish`` in ``cbt_tp_release``
(lines 247 and 259). They are the whole drop from 99.5% of branches. We
have not checked whether the default arms can be excluded, so none of them
is in ``exclusions.txt``. The other files miss 16 lines and 12 branches
(16 and 13 before). The same set of suites with ``tp``,
``top_tp``, ``fifo`` and all of ``top_tp_faults`` in and ``sched`` out
took 11 min 32 s and 3,335 CPU seconds, beside other work and partly beside
the second pass above.

Every top-level suite shares one build group (toplevel, sources and
parameters), so ``cbt_top`` is built once, and the report fails if a
top-level suite ever needs a build of its own.

``make coverage COV_ALL=1`` runs the same selection, copies the files of the
cut suites to ``build/coverage/selection``, and then runs the left-out suites
and the other tests of the cut suites. It fails when any of them reaches a
line point, branch arm or cover bin that the selection missed, and the report
gives for each of them the count of each kind. Such a suite or test must go
back into the run. Its figures count every suite and test. For the
selection of release 1.3.1 we ran ``make coverage COV_ALL=1 JOBS=3`` at the
CI size and seed 1, with the ``cbt_top`` build already made and other work
on the machine (load average 4 to 15). It passed: the 26 left-out suites
and the other tests of the six cut suites each reach 0 line points, 0
branch arms and 0 bins that the selection misses, and all of them together
give 99.7% of lines (6,508 of 6,529), 99.5% of branches (3,218 of 3,235)
and 186 of 186 bins, the figures of the CI run before the change. It took
86 minutes and 12,697 CPU seconds, most of it in the left-out suites.

A test name of a cut suite filters the left-out suites as well, because
the Makefile passes one pattern to every suite of the last pass. The three
tests of ``top_tp`` that share their names with kept tests of
``top_tp_faults`` (``test_bypass_route``, ``test_queue_full_stall`` and
``test_queue_full_bypass``) therefore never run under ``COV_ALL=1``, so
that check does not cover them.

Each suite writes ``coverage.dat`` into its build folder under
``build/verilator``. ``dv/rtl_coverage/report.py`` merges
them with ``verilator_coverage``, scores each file, applies
``dv/rtl_coverage/exclusions.txt`` and writes ``report.txt``, ``merged.dat``,
``merged.info`` (lcov) and an annotated source tree into ``build/coverage``.

The target fails when any of these holds:

* the total line or branch figure is under 90%,
* an exclusion is malformed, has no reason, matches nothing or matches code
  that ran,
* a suite's coverage file or a top-level suite's cover point database is
  missing, unreadable or older than the run,
* a cover point bin is not hit in the sum over the top-level suites,
* a cut suite ran other tests than ``FILTERED`` gives, or, under
  ``COV_ALL=1``, its second pass ran one of them or none,
* a test failed (the report is printed first).

CI runs ``make coverage`` beside the other targets, and its test results
stand as CI's Verilator run of the suites and tests it includes (see Time in
CI below). The left-out suites and tests run in CI on the simulator only.

The packages (``cbt_pkg``, ``cbt_gf_pkg`` and the soft packages), the
testbench tops and the bound checkers under ``rtl/sva`` are not scored. The
packages with coverage points are printed for information below the total.
``cbt_gf_mul`` holds only continuous assignments without a condition, so it
has no coverage points.

Counting
~~~~~~~~

The suites are built with ``--coverage-line``, which gives Verilator 5.052's
``line`` and ``branch`` points. Branch points are the two arms of an
``if``/``else`` and of a ``?:`` (comments ``if``, ``else``, ``cond_then``,
``cond_else``), where an ``if`` without ``else`` still has its empty ``else``
arm. Verilator files some arms as line points instead: every case item
(``case``), the arms of an ``if``/``else if`` chain ahead of the last one
(``elsif``) and a few ``if``/``else`` arms inside loops. We count all of
these as branches, so the branch figure covers every arm of every decision.
For example, the ingest next-state logic

.. code-block:: systemverilog

   if (close_due_q) begin          // line point, elsif
     ...
   end else if (beat_sof) begin    // line point, elsif
     ...
   end else if (state_q == INGEST_OPEN) begin  // branch points, if and else
     ...
   end

gives four arms, one per path through the chain.

A source line counts once. It is covered when every line or branch point
whose line range contains it has run, which is the rule that
``verilator_coverage --annotate`` uses for "lines with all attached points
covered". Points are merged over instances and suites by their place in the
source, so an arm is covered when any instance in any suite ran it. Code that
elaboration removes, such as a generate branch that a parameter turns off,
has no points and is neither counted nor excluded.

Exclusions
~~~~~~~~~~

Each line of ``exclusions.txt`` names a file, a line, a line range or a
pattern on the source line, optionally one point comment after ``@`` (for
example ``@cond_then`` for one arm of a ``?:``), and a reason of at least two
words. Only code that cannot run in this build may be excluded. The list
holds 16 lines:

.. list-table::
   :header-rows: 1

   * - file
     - code
     - reason
   * - ``cbt_profile_compile``, ``cbt_encoder`` (two), ``cbt_kes``,
       ``cbt_chien``, ``cbt_mult_limit``, ``cbt_mult_assign``,
       ``cbt_interp``, ``cbt_factor``, ``cbt_rebuild``, ``cbt_select``
     - ``default`` of the state case
     - the state is an enumeration with fewer members than its encoding
       holds, every assignment names a member, and the case sits in a
       clocked block behind the asynchronous reset, so the spare encodings
       never reach it
   * - ``cbt_ingest``, ``cbt_rel_sort``, ``cbt_soft_feed``
     - ``default`` of the state case
     - the members fill the encoding (four of 2 bits, eight of 3 bits), so
       the case is full
   * - ``cbt_kes``
     - ``in_nk == '0`` arm of the start
     - compile rejects n - k below 2 and ingest takes frames of compiled
       profiles only, so n - k of 0 never reaches the key equation
   * - ``cbt_chien``
     - body of ``lane_step``
     - a constant function called only for a localparam, so it never runs
       in simulation

A default of a state case in a combinational block is not excluded, because
the random start state before the first reset can reach it. The one that did
not run (``cbt_esc_sched``, below) stays in the count.

Results
~~~~~~~

``make coverage JOBS=2`` with seed 1 ran 25 suites
(``combine``, ``correct``, ``encoder``, ``engine``, ``entry``, ``factor``,
``fifo``, ``gf``, ``ingest``, ``interp``, ``kes``, ``ram``, ``reenc``,
``regs``, ``rob``, ``sched``, ``softfe``, ``syndrome``, ``top``,
``top_combine``, ``top_random``, ``top_random_bus``, ``top_random_frames``,
``top_soft``, ``top_soft_faults``) on the RTL after the soft engine's split
into ``cbt_soft_feed``, ``cbt_soft_rows``, ``cbt_soft_chunks`` and
``cbt_soft_table``. The figures are after the exclusions:

.. list-table::
   :header-rows: 1

   * - module
     - lines
     - branches
   * - ``cbt_gf_inv``
     - 41/41
     - 10/10
   * - ``cbt_ram_sp``
     - 12/12
     - 6/6
   * - ``cbt_ram_1r1w``
     - 13/13
     - 7/7
   * - ``cbt_fifo``
     - 18/18
     - 19/19
   * - ``cbt_reg_slice``
     - 16/16
     - 13/13
   * - ``cbt_reset_sync``
     - 5/5
     - 2/2
   * - ``cbt_profile_compile``
     - 94/94
     - 45/45
   * - ``cbt_irq``
     - 42/42
     - 26/26
   * - ``cbt_stats``
     - 12/12
     - 12/12
   * - ``cbt_regs``
     - 160/160
     - 86/86
   * - ``cbt_encoder``
     - 88/88
     - 56/56
   * - ``cbt_ingest``
     - 139/139
     - 60/60
   * - ``cbt_deinterleave``
     - 111/111
     - 49/49
   * - ``cbt_combine_read``
     - 47/49
     - 25/26
   * - ``cbt_combine``
     - 322/322
     - 129/129
   * - ``cbt_word_entry``
     - 82/82
     - 34/34
   * - ``cbt_retention``
     - 45/45
     - 19/19
   * - ``cbt_syndrome``
     - 21/21
     - 11/11
   * - ``cbt_kes_pe``
     - 7/7
     - 5/5
   * - ``cbt_kes``
     - 46/46
     - 27/27
   * - ``cbt_chien``
     - 169/169
     - 84/84
   * - ``cbt_hard_buf``
     - 4/4
     - 4/4
   * - ``cbt_correct``
     - 139/139
     - 63/63
   * - ``cbt_rel_frontend``
     - 162/162
     - 68/68
   * - ``cbt_rel_sort``
     - 129/129
     - 67/67
   * - ``cbt_mult_limit``
     - 68/69
     - 35/36
   * - ``cbt_mult_queue``
     - 41/41
     - 21/21
   * - ``cbt_mult_assign``
     - 243/245
     - 150/151
   * - ``cbt_reencode_chain``
     - 28/28
     - 18/18
   * - ``cbt_reencode``
     - 197/197
     - 93/93
   * - ``cbt_interp_weight``
     - 125/125
     - 55/55
   * - ``cbt_interp``
     - 250/253
     - 140/142
   * - ``cbt_factor_roots``
     - 75/75
     - 42/42
   * - ``cbt_factor``
     - 318/320
     - 151/152
   * - ``cbt_rebuild``
     - 197/197
     - 87/88
   * - ``cbt_select``
     - 171/173
     - 115/116
   * - ``cbt_soft_table``
     - 28/28
     - 17/17
   * - ``cbt_soft_rows``
     - 91/91
     - 45/45
   * - ``cbt_soft_feed``
     - 92/93
     - 61/62
   * - ``cbt_soft_chunks``
     - 41/41
     - 22/22
   * - ``cbt_soft_engine``
     - 201/201
     - 140/140
   * - ``cbt_esc_sched``
     - 194/196
     - 95/96
   * - ``cbt_dma_pack``
     - 18/18
     - 14/14
   * - ``cbt_rob``
     - 125/125
     - 49/49
   * - ``cbt_out_dma``
     - 167/167
     - 67/67
   * - ``cbt_flush``
     - 14/14
     - 18/19
   * - ``cbt_top``
     - 32/32
     - no branches
   * - total
     - 4,640/4,655 (99.7%)
     - 2,362/2,373 (99.5%)

Without the exclusions the totals are 4,639 of 4,676 lines (99.2%) and
2,362 of 2,388 branches (98.9%). The report passed its own checks (figures,
exclusions, cover points), but the target exited non-zero because one test
failed under Verilator (``top::test_parity_engine0_histogram_once``, a
record without the retried flag). Its stimulus was changed on the main line
after this run so that the flip meets its read on every seed, and the run
has not been repeated with that change.

The ``cbt_correct`` row was measured before its decision stage moved into
``cbt_correct_decide``, and it counts the code of both. In the release 1.2
``.ci/run`` after the split, ``cbt_correct`` had 100% of its 124 lines and
64 branches and ``cbt_correct_decide`` 100% of its 73 lines and 25
branches.

``test_last_symbol_while_held`` of the ``correct`` suite brings a word's
last symbol while the outcome of the word before it is still held for the
DMA's takes. It streams k = 1 words of RS(17,1) and RS(33,1) back to back,
and the bench keeps every last byte waiting 120 cycles, then every last
extrinsic symbol, with extrinsic and plain words in turn. The scoreboard
checks every word's bytes, extrinsic symbols and outcome, and the test
checks that no word's last symbol passed before the word ahead of it was
decided. It counts the waits of a last symbol at a held stage through the
hierarchy and requires one behind every word of the first half but the
first, and one behind every extrinsic word of the second half. At seed 1 on
the simulator (``make test SUITE=correct``) it saw 11 waits on the data
output and 6 on the extrinsic output, and the suite passed all 21 tests.

Before this test, in a copy of the RTL with the hold taken out of the
decision stage's free flag (a deliberate test bug), the 20 tests of the
suite all passed at seed 1, so ``a_decide_when_free`` and ``a_one_word``
never met the case. The new test fails on that copy at seed 1. The first
word to pass behind a held outcome fires ``a_one_word``, 11 outcomes sent
ahead of their word's last byte fire ``a_outcome_after_data`` of the
stream's checker, and the bench's cycle watchdog ends the test with words
still in flight after 60,000 cycles. The proof of ``cbt_correct:prove`` on
that copy ended UNKNOWN, with ``h_decision_state`` failed in the induction
step, so ``make formal`` would fail on it as well. The fault is not a row of
the mutant table.

These arms were not reached and are not excluded:

.. list-table::
   :header-rows: 1

   * - file
     - code
     - what we know
   * - ``cbt_combine_read``
     - a parity retry that does not get the read port in its cycle
     - reachable when the other slot reader holds the port, not aimed at
       by any test
   * - ``cbt_flush``
     - ``FLUSH_CLOSE`` waiting for the input to go idle
     - every flush in the tests found the input idle in the next cycle
   * - ``cbt_esc_sched``
     - ``default`` of the engine state case (combinational) and one line
       of the engine generate loop
     - the default needs a spare encoding, seen only before reset. The
       generate line was not looked into
   * - ``cbt_mult_assign``, ``cbt_select``
     - parity error seen in the assigner and in the selection's series
     - no test flips a bit in those memories at a read
   * - ``cbt_mult_limit``, ``cbt_interp`` (two), ``cbt_factor``,
       ``cbt_rebuild``, ``cbt_soft_feed``
     - one arm each (list bound below the try value, a root item with no
       root sweeps, an overflow flag, an empty block, the selection not
       ready for the rebuild, a pass with no rows)
     - not analysed for reachability

The run took 56 min 18 s of wall time with two suites at once on 8 cores
shared with other work (load average 7 to 14), of which the Verilator build
of ``cbt_top`` with coverage took 11 min.

Cover points
~~~~~~~~~~~~

Every suite with ``cbt_top`` as its top writes ``coverage_top.yml`` into its
build folder, at the end of every test that calls ``finish()`` and again
when the simulator ends, so a test that checks without ``finish()`` still
counts. The report sums the hits of each bin over those files, which must
name the same cover points and bins, and fails on any bin not hit.
``dv/top/test_top_cover.py`` holds three cases for bins that the other tests
left to chance: a profile with n - k of 24 beside an encoder output paused
half of the cycles (``sink_pause``), one profile for every even n - k, and a
flush in the middle of a frame of an n = 100 profile (ABORTED in the
``long`` class). The same run hit all 85 bins:

.. list-table::
   :header-rows: 1

   * - cover point
     - bins hit
   * - ``top.compile.reason``
     - 8/8
   * - ``top.stall.kind``
     - 7/7
   * - ``top.word.corrected``
     - 18/18
   * - ``top.word.depth``
     - 8/8
   * - ``top.word.flag``
     - 7/7
   * - ``top.word.k_one``
     - 2/2
   * - ``top.word.n``
     - 3/3
   * - ``top.word.n_x_status``
     - 9/9
   * - ``top.word.nk``
     - 16/16
   * - ``top.word.path``
     - 4/4
   * - ``top.word.status``
     - 3/3

The extrinsic output adds seven cover points. Six are sampled at every
record with EXT_VALID set, once its slot has been compared with the model,
and the seventh at the block's AXI ports. The candidate-set points take
their counts from the model (``competition`` in ``dv/model/extrinsic.py``,
over the same candidate set as the expected values), never from the design.
A competitor is a word of C other than d, counted once however often it was
found, so the hard path always gives 0. A tie is a word with at least one
bit whose value came from D = 0. ``top.ext.meet`` is taken from the AW and
W handshakes that the bench records at ``cbt_top``'s ports, and reads no
signal inside the DMA. It is a data burst whose AW handshake came while the
burst before it on AW was an extrinsic burst with W beats still to send, so
the data burst waits behind that extrinsic burst on the W channel.

.. list-table::
   :header-rows: 1

   * - cover point
     - bins
     - tests that hit the bins
   * - ``top.ext.kind``
     - ``hard_beta``, ``soft_beta``, ``soft_competed``
     - ``top_ext``, ``top_ext_faults``
   * - ``top.ext.saturated``
     - ``none``, ``both`` (a word at one end alone is sampled but not
       required)
     - ``top_ext``, ``top_ext_faults``
   * - ``top.ext.beta``
     - 0, 1, 64, 127, other
     - ``top_ext``
   * - ``top.ext.n_odd``
     - true, false
     - ``top_ext``, ``top_ext_faults``
   * - ``top.ext.competitors``
     - 0, 1, 2, 3, 4
     - 0 and 1 in ``top_ext`` and ``top_ext_faults``, 2 to 4 only in
       ``test_ext_soft_competitor_counts``
   * - ``top.ext.tie``
     - true, false
     - true in ``test_ext_soft_ties_and_far_competitors``, which checks that
       a released word has a tie (three words in the ``top_ext`` run)
   * - ``top.ext.meet``
     - ``data_behind_ext``
     - 62 hits in ``top_ext`` (4 of them in
       ``test_ext_soft_competitor_counts``) and 38 in ``top_ext_faults``

Four competitors need rule B to release the winner of an earlier pass beside
a last pass that kept four other words. No word of the other ``top_ext``
and ``top_ext_faults`` tests had more than one competitor, so
``test_ext_soft_competitor_counts`` uses RS(16,2) words whose hard
decisions come position by position from five random codewords at LLR
magnitudes 1 to 3 (``mixed`` in ``ext_stimulus.py``). From seed 11 the first
78 such words give two words of each count from 0 to 3 and one of 4, and the
test checks that the block released all five counts with every slot equal to
the model.

The hits above are from ``top_ext`` and ``top_ext_faults`` under Verilator
with coverage at seed 1, as ``make coverage`` runs them (9 and 13 tests
passed). Both suites also passed on the simulator. A whole ``make
coverage`` with the new points, which must hit 105 bins, has not been run
yet.

The erasure flags add five cover points, sampled at every checked record
like the word points. They take f, the limit and the errors from the model's
word entry and from the stimulus, never from the record that the block
wrote. f is the number of positions that the model marks as erased, and a
word is ``over`` when its profile has ERASE_EN and f > ERASE_MAX. The
erasure tests tell the bench which codewords they sent under each tag
(``FramePlan.send`` calls ``note_sent`` in ``tb.py``), and e is the number of
positions that are not erased whose hard decision in the model differs from
the codeword sent. A tag sent again with other codewords leaves the errata
point. The copy point reads, for each symbol of a combined word, how many of
its copies carried ERASE, which the model's combining store counts beside
the sums.

.. list-table::
   :header-rows: 1

   * - cover point
     - words sampled
     - bins
   * - ``top.word.erased``
     - every word
     - ``none`` (f = 0), ``one``, ``some``, ``at_max`` (f = ERASE_MAX),
       ``over`` (f > ERASE_MAX)
   * - ``top.erase.errata``
     - ERASE_EN, 1 <= f <= ERASE_MAX, complete and not poisoned, sent
       codeword known
     - ``below`` (2e + f < n - k), ``at_limit`` (2e + f = n - k),
       ``one_past`` (n - k + 1). Two or more past is sampled but not a bin.
   * - ``top.erase.screen``
     - 1 <= f <= ERASE_MAX, decoded by the hard path
     - ``fired``, ``quiet``
   * - ``top.erase.soft_rule``
     - f >= 1, run by an engine in the model (not bypassed or timed out)
     - ``A``, ``B`` (the profile's stopping rule)
   * - ``top.erase.copy_flags``
     - combined words of an ERASE_EN profile
     - ``some_copies`` (a symbol flagged in some copies but not all),
       ``every_copy`` (a symbol flagged in every copy)

Every bin is hit in ``top_erase`` alone. The hits below come from ``make
test SIM=verilator COVERAGE=1`` of the three erasure suites at seed 1, each
run whole. In ``top_erase`` 18 tests passed, in ``top_erase_random`` 3, and
in ``top_soft_wrong_word`` 2 passed and ``test_erase_wrong_word_two_unflagged``
failed as its known issue. The last column comes from four tests of
``top_erase`` run alone, to show which test reaches each bin.

.. list-table::
   :header-rows: 1

   * - bin
     - ``top_erase``
     - ``top_erase_random``
     - ``top_soft_wrong_word``
     - test of ``top_erase`` that hits it alone
   * - ``top.word.erased`` ``none``, ``one``, ``some``, ``at_max``, ``over``
     - 100, 42, 163, 131, 91
     - 285, 10, 45, 8, 89
     - 24, 0, 0, 80, 48
     - ``test_erase_bursts_depth8`` (8, 8, 0, 15, 9), ``some`` in
       ``test_erase_screen`` (6)
   * - ``top.erase.errata`` ``below``, ``at_limit``, ``one_past``
     - 193, 82, 17
     - 31, 5, 10
     - 16, 16, 0
     - ``test_erase_bursts_depth8`` (4, 11, 4)
   * - ``top.erase.screen`` ``fired``, ``quiet``
     - 10, 326
     - 4, 59
     - 0, 80
     - ``test_erase_screen`` (7, 7)
   * - ``top.erase.soft_rule`` ``A``, ``B``
     - 29, 12
     - 23, 5
     - 23, 24
     - ``test_erase_soft_rules`` (12, 12)
   * - ``top.erase.copy_flags`` ``some_copies``, ``every_copy``
     - 8, 8
     - 54, 0
     - 0, 0
     - ``test_erase_combined_copies`` (8, 8)

``test_erase_bursts_depth8`` also checks that the errata point's 2e + f
equals the planned count for every word with 1 <= f <= ERASE_MAX, so the
point follows the stimulus. With these points the top-level suites name 120
bins. A whole ``make coverage`` with them has not been run.

Time in CI
~~~~~~~~~~

CI aims at half an hour on 8 cores for lint, test, elab, coverage, formal
and mutants, and at 9,000 CPU-seconds in all, so that it also fits a
two-core machine inside CI's two hours. It runs every suite at its CI size,
and ``make regress`` runs the same suites at their full size as the release
run (see Test sizes below). The coverage run takes under Verilator only the
suites and tests that the coverage report needs (see Coverage). ``.ci/run``
starts ``make coverage`` in the background as soon as the Python
environment is in place, with three eighths of the cores (``JOBS`` of 3 on 8
cores, 1 on 2), and ``make test`` beside it with the rest. ``make mutants``
follows ``make test`` with the same job count, or with every core when
coverage has already ended. Both runners read their job count from a file
in ``build/ci`` (``coverage.jobs`` and ``test.jobs``), and whichever side
ends first writes the core count into the other's file, so the remaining
side takes the freed cores as its suites end. Lint, elab and formal need no
Python environment and together keep one core busy for about a quarter of
an hour, so they run one after another from the start of the run.

Release 1.3.1 passed ``.ci/run`` on 8 idle cores in 2,969 s and 17,203 CPU
seconds, over both aims. Its ``make test`` suites added up to 9,277 s and
its coverage suites to 7,015 s, and three things made them long:

* Simulations on the current machine take longer than the times that
  ``dv/suite_times.txt`` held from a ``make test`` run on 6 slots when the
  fallback was added. ``top_tp``, whose tests have not changed since, took
  162 s then and 585 s in this run. The RTL is not the cause: release 1.3's
  RTL and the current one ran ``top::test_line_rate_255_223_depth8``,
  ``test_hard_profile_shapes`` and ``test_long_bus_stalls`` in 58.9 s and
  58.4 s side by side, and two tests of ``top_tp`` in about the same time.
* ``top_line_rate`` had no row in ``dv/suite_times.txt``, so it started
  last in both runners, and the coverage run ended with it alone for 838 s.
* The new line-rate suite (604 s on the simulator and 838 s under
  Verilator), the read-out tests of ``combine`` (482 s) and the larger stall
  and slow-consumer runs.

The CI sizes of the read-out tests of ``combine``, of the stall phase of
``top_soft_faults`` and of the overload tests of ``top_tp`` were then cut
(see Test sizes), the coverage run left out ``top_line_rate`` and the
longest tests of ``top_erase`` and ``top_ext`` (see Coverage), and every
suite got a row in ``dv/suite_times.txt``. The table below gives the three
suites with ``make test SUITE=x JOBS=1`` at seed 1, side by side on a
machine with a load average of 9 to 14 from other work.

.. list-table::
   :header-rows: 1

   * - suite
     - CI size before
     - CI size after
     - full size (``SIZE=full``), after
   * - ``combine``
     - 547 s, 23 passed
     - 343 s, 23 passed
     - 591 s, 23 passed
   * - ``top_soft_faults``
     - 565 s, 1 passed
     - 491 s, 1 passed
     - 756 s, 1 passed
   * - ``top_tp``
     - 657 s, 8 passed
     - 591 s, 8 passed
     - 1,326 s, 8 passed

With these changes ``.ci/run`` in a fresh clone with an empty HOME passed
every target on 8 cores in 2,371 s (39.5 minutes) and 16,246 CPU seconds
(user and system): lint 240 s, elab 7 s, formal 831 s, test 1,978 s,
mutants 351 s and coverage 2,290 s. The load average rose from 3.1 at the
start to between 9 and 16, and one to three processes of other work were
busy in 24 of 35 samples taken a minute apart. The suites of ``make test`` added up to 9,871 s
and those of the coverage run to 5,966 s. The suites that were not changed
ran up to a third longer than in the release 1.3.1 run, and
``top_line_rate``, which now starts first, took 1,196 s beside the
coverage run's ``cbt_top`` build instead of 604 s at the end.

CI was then still over both aims. Release 1.3.2's run (table below) kept within both.
The two sides end close together, ``make test`` with ``make mutants`` after
2,329 s and the coverage run after 2,290 s. On the coverage side the
``cbt_top`` build under Verilator took 16 minutes beside the other work,
``top_soft_faults`` 13 minutes after it, and the second pass 7.5 minutes.
The CI sizes of the long tests cannot go much lower without losing what
they measure. The line-rate tests run only a few tags or frames past the
points named in the table below, the stall and slow-consumer tests need
their words to back the input up, the rescue tests need the first two hard
failures (words 128 and 160), and the directed lists run whole.

Most of a top-level test's CPU time is spent in the simulator, not in the
testbench. A throwaway test let ``cbt_top`` run 10,000 clock cycles under a
single ``Timer`` with no Python task awake, and then awaited every edge,
with and without reading five valids a cycle. All three cost about the
same, within the spread between runs:

.. list-table::
   :header-rows: 1

   * - simulator, one thread
     - CPU seconds for 10,000 idle cycles
     - load average
   * - the simulator of ``make test``
     - 6.0 to 7.5
     - about 2
   * - the simulator of ``make test``
     - 16 to 20
     - 13
   * - Verilator, as built for ``SIM=verilator``
     - 17.7 to 19.3
     - 6 to 10
   * - Verilator without ``--public-flat-rw`` (``--public-depth 1``)
     - 4.3 to 5.0
     - 7 to 10

The top-level tests run at 1.3 to 2.7 ms a cycle on the simulator of
``make test``, so the simulator takes half or more of their time there, and
only fewer cycles shorten that part. Under Verilator the Python profiler
counted 6.0 s of Python in ``top_random_timeout``, which takes 29 CPU
seconds without the profiler. The last row shows
where the coverage run's time goes, since ``--public-flat-rw`` makes every
signal of the model visible and writable. About twenty test files reach
into the block by path (memories that take injected faults, and a few
states and handshakes), so a Verilator configuration file that marks only
those signals could make the coverage suites several times faster. That is
a change to the runner, and it has not been made or tried on a test.

Halving the beats of the random top-level tests saves little, because
bring-up, recommits, input toggling and the drain at the end of each phase
do not shrink with the stimulus. We tried two and kept neither:

.. list-table::
   :header-rows: 1

   * - test
     - CI size
     - words
     - cycles at seed 1
   * - ``test_random_mixed_profiles``
     - 6 phases of 400 beats
     - 69
     - 63,422
   * - ``test_random_mixed_profiles``
     - 6 phases of 200 beats
     - 26
     - 54,572
   * - ``test_random_frame_errors``
     - 5 phases of 1,000 beats
     - 158
     - 106,048
   * - ``test_random_frame_errors``
     - 5 phases of 500 beats
     - 108
     - 85,568

The second frame-errors run also met only 11 of the 13 fault kinds.
Seed 11 of ``top_ext_random`` is the exception, because its words are long
and the run is mostly its traffic. At 6 frames instead of 10 it ends at
112,315 ns of simulated time instead of 177,840 ns (104 s instead of 135 s
at a load of 7 to 13) and still releases 27 OK words with the extrinsic
output, against the 20 it needs.

With these changes ``make test JOBS=6`` took 2,696 s and 10,190 CPU seconds
(user and system) on 8 cores beside other work, at a load average of 7 to
24 and mostly 13 to 18. It passed 955 tests with one skipped, and the five
known issues failed as expected. Its suites added up to 15,485 s, longer
than their CPU time because of the load. ``.ci/run`` has not been run
since.

Test sizes
^^^^^^^^^^

``dv/sizes.py`` gives every test two sizes. ``make test`` runs the CI size
(``SIZE=ci``, the default) and ``make regress`` the full size (``make test
SIZE=full``), which is every count the tests had before the split. The
runner passes the size to each suite as ``CBT_TEST_SIZE``, and a test picks
its counts with ``scaled(full, ci)``. Every test runs at both sizes, and no
check, assertion, cover point or watchdog depends on the size. A random test
at the CI size sends a prefix of its full stimulus (the same random stream,
fewer items), with the two exceptions named in the table. A threshold that
counts stimulus (for example "at least 10 OK words with erasures") scales
with the stimulus, and the table says where. Mutants run their catching
tests at the CI size, and each catching test was checked to kill its rows
there. ``make gls`` and ``make rescue-block`` run at the full size.

.. list-table:: Tests whose CI size is smaller
   :header-rows: 1

   * - suite
     - test
     - full size (``make regress``)
     - CI size (``make test``)
   * - ``top_random``
     - ``test_random_mixed_profiles``
     - 6 phases of 3,300 beats
     - 6 phases of 400 beats
   * - ``top_random_frames``
     - ``test_random_frame_errors``
     - 5 phases of 4,000 beats
     - 5 phases of 1,000 beats, 12 of the 13 fault kinds
   * - ``top_random_bus``
     - ``test_random_bus_errors``
     - 10,000 beats, drain after 4,000
     - 1,250 beats, drain after 500 (38 words, 3 data errors and the record
       error at seed 1)
   * - ``top_random_timeout``
     - ``test_random_timeout_between_copies``
     - 8 rounds from seed 20261
     - 3 rounds from seed 11, because seed 20261 takes its only short gap
       in round 7
   * - ``top_ext_random``
     - the three seeds
     - 40 frames each
     - 6 frames for seed 11, whose words are the longest, and 10 each for
       seeds 23 and 37. At least 20 OK words with the extrinsic output at
       either size (27, 23 and 31 at seed 1)
   * - ``top_erase_random``
     - the three seeds
     - 60 frames each, at least 10 OK words with erasures (seed 29 gives
       12; with the erasure guard 40 frames gave it 8)
     - 16 frames each, at least 4
   * - ``top_soft``
     - ``test_rescue_rs40_32``, ``test_rescue_rs40_32_list_size_1``,
       ``test_rescue_rs40_32_lock_loss``
     - 480 words (``CBT_RESCUE_WORDS`` overrides both sizes)
     - the first 168 of the same words, two hard failures among them
   * - ``top_soft``
     - ``test_line_rate_with_escalations``
     - 8 frames evenly spaced (asserted) and 8 randomly placed (logged)
     - the same 8 evenly spaced frames and 2 randomly placed
   * - ``top_soft``
     - ``test_slow_consumer_screened_escalations``
     - 224 words, 56 of them screened
     - 160 words, 40 screened, which still back the input up past the
       window, the frame buffer's small frames and the eight hard slots
   * - ``top_soft_faults``
     - ``test_soft_engine_faults``
     - 32 escalations in the bypass phase, 48 words in the stall phase
     - the first 16 of the same 32 (6 bypassed at seed 1), and the first 40
       of the same 48, five frames. The queue, both engines, the
       correction stream, the eight hard slots and two frames of the frame
       buffer hold about 35 words, so 40 still hold the input back (20,887
       cycles at seed 1, 54,520 with 48). Both phases draw their words in
       full, so the later phases get the same words
   * - ``top_tp_faults``
     - ``test_bypass_route``
     - 32 words
     - the first 16 (six take route 1 at seed 1)
   * - ``top_tp_faults``
     - ``test_queue_full_stall``, ``test_queue_full_bypass``
     - 32 short words behind the queue burst
     - the first 16
   * - ``top_tp``
     - ``test_list_zero_line_rate``, ``test_list_zero_random_placement``,
       ``test_soft_line_rate_with_fallback``
     - 48, 16 and 32 frames
     - 12, 4 and 8 frames. The line-rate tests measure from the first frame
       on, and both frame banks are in use from the second
   * - ``top_tp``
     - ``test_queue_full_stall``, ``test_queue_full_bypass``,
       ``test_bypass_route``
     - 6, 6 and 8 frames, every word escalating
     - 2 frames each. Their 16 words fill the fallback queue of four
       (1,640 and 3,480 cycles full at seed 1, three words turned away on
       the bypass profile) and the engines with their queue of eight (six
       words to the fallback on route 1). On the stall profile the wait
       shows in the hard writes, up to 570 cycles apart, as the test
       checks. Only the full size backs it up to the input (1,568 cycles
       without a beat)
   * - ``top_tp_targets``
     - the line-rate tests with TP_ETA 4, ``test_soft_pass_cycles_rs255``,
       ``test_soft_pass_cycles_rs255_erasures``
     - 16 plain frames, copies 2, 3, 4, 2, 3 and 4, 32 soft frames, 3
       erasure rounds, 2 failing, 4 rescued and 3 faded words, four erasure
       counts
     - 4, copies 2 and 3, 8, 1, then 1, 2 and 1 words and the first two
       erasure counts
   * - ``top_soft_corners``
     - ``test_k1_hard_and_soft``
     - 16 words per profile
     - 8, 12 and 8
   * - ``top_soft_wrong_word``
     - ``test_erase_wrong_word_two_unflagged``
     - 12 repeats
     - repeats 0 and 7, which held both words that the block released wrong
       before the erasure guard
   * - ``top_erase``
     - ``test_erase_soft_rules``, ``test_erase_extrinsic``
     - 3 words per profile, 8 frames
     - 2 words per profile, 4 frames
   * - ``top_ext``
     - ``test_ext_soft_list_sizes_and_rules``,
       ``test_ext_soft_ties_and_far_competitors``,
       ``test_ext_soft_competitor_counts``,
       ``test_ext_speculative_slot_rewritten``
     - 2 words a case, 4 far and 4 extreme competitors, 2 words a count, 4
       screened and 6 failing words a shape
     - 1 word a case, 2 and 2, 1 word a count, 2 and 3
   * - ``top_ext_faults``
     - ``test_ext_wready_backpressure``, ``test_ext_long_write_response``
     - 10 frames
     - the first 5, one per profile
   * - ``top``
     - ``test_soft_ready_ignores_idle_inputs``
     - 32 frames held 9,000 cycles
     - 12 frames held 3,000 cycles
   * - ``top_combine``
     - ``test_recommit_random_copies``
     - 90 frames
     - 40 frames
   * - ``top_line_rate``
     - ``test_copies_two_per_tag``, ``three`` and ``four``, and the three
       variants with two copies
     - 48, 32 and 24 tags, and 24 tags each
     - 10, 6 and 4 tags, and 8 tags each. Every copy is a 2,040-beat frame
       that takes a whole frame buffer bank, so both banks are in use from
       the second copy on. A tag holds one combining slot at a time and the
       hard path takes a word every n cycles, so the four slots and the
       eight hard slots do not fill at either size. Every tag's latency is
       569 cycles at seed 1, and each test runs past the tag at which the
       latency first went over 600 cycles before the combining store kept
       one symbol per cycle across copies
   * - ``top_line_rate``
     - the short-code tests
     - two frames and then at least 48 frames and 8,000 input cycles
     - two frames and then at least 24 frames and 2,000 input cycles
   * - ``top_line_rate``
     - the response-delay tests
     - 1,000 frames a run
     - 300 frames at depth 1, 150 at depth 2 and 100 at depth 8. The whole
       file took 136 s and 147 s of simulation on one core in two runs at
       seed 1 (1,183 s at the full size)
   * - ``top_short_mixed``
     - ``test_mixed_backpressure``, ``test_mixed_always_ready``,
       ``test_mixed_erasures``, ``test_mixed_flush``
     - 16 runs of six short frames with 15 long frames between them, and
       three flushes in ``test_mixed_flush``
     - 4 runs with 3 long frames, and one flush
   * - ``top_short_mixed``
     - ``test_mixed_reset_short_traffic``
     - 20 short frames before the reset, then 12 runs with 11 long frames
     - 20 short frames, then 3 runs with 2 long frames
   * - ``gf``
     - ``test_mul_exhaustive``, ``test_mul_random``
     - every product, 4,096 random products a polynomial
     - every 17th product (every a and b still taken), 1,024
   * - ``kes``
     - ``test_correctable``, ``test_beyond_t``,
       ``test_erasures_small_odd_n``, ``test_erasures_backpressure``,
       ``test_erasures_every_pair``
     - 1,500, 600, 400 and 300 words, 322 pairs
     - 500, 200, 150 and 100 words, every third pair
   * - ``syndrome``
     - ``test_erasure_points``, ``test_input_gaps``,
       ``test_erasures_back_to_back``
     - 48 polynomial and length pairs, 60 and 2 x 150 words
     - 16 pairs (every polynomial), 30 and 2 x 50
   * - ``interp``
     - ``test_random_short``
     - 40 passes
     - 15
   * - ``rob``
     - ``test_random_out_of_order``, ``test_ring_sizes_wrap``,
       ``test_erasure_fields``, ``test_slow_consumer``, ``test_data_slverr``,
       ``test_address_carry``, ``test_record_slverr_restart``,
       ``test_reset_mid_traffic``
     - 400, 300 + 700, 600, 500, 300, 200, 200 and 150 words
     - 200, 150 + 530 (both rings still wrap), 300, 250, 150, 100, 100 and
       60, with the stimulus thresholds halved
   * - ``rob``
     - ``test_issue_rate_short_words``, ``test_issue_catch_up``,
       ``test_response_delay_sweep``, ``test_data_behind_record_run``,
       ``test_record_first_after_rewind``
     - 1,000 words a run, 1,000, 500 words a delay, 5 record runs and 4
       response delays
     - 300, 300, 200, 3 and 2
   * - ``rob_ext``
     - ``test_ext_random``, ``test_ext_address_carry``, ``test_ext_slverr``,
       ``test_ext_record_slverr_restart``, ``test_ext_backpressure``
     - 300, 150, 300, 150 and 200 words
     - 120, 90, 150, 70 and 100
   * - ``rob_flush``
     - ``test_flush_under_traffic``, ``test_flush_halted_output``
     - 600 and 300 words
     - 300 and 150
   * - ``engine``
     - ``test_rs40_hard_failures``, ``test_rs40_rescued``,
       ``test_random_short``, ``test_ext_mixed``, ``test_ask_refused``,
       ``test_ask_taken``
     - 8, 4, 12, 10, 4 and 4 words
     - 4, 2, 5, 4, 2 and 2
   * - ``combine``
     - ``test_random_copies``, ``test_random_copies_with_timeouts``
     - 200 frames
     - 100 frames, every event kind still seen
   * - ``combine``
     - ``test_read_out_two_copies``, ``three``, ``four``,
       ``test_read_out_with_evictions`` and ``_with_timeouts``
     - 24 tags, with at least 24 evictions and 20 timeouts
     - the first 12 tags, with at least 12 evictions and 8 timeouts. Every
       frame fills a frame buffer bank, and the eviction test opens all four
       slots before its first tag, so the buffers are full from the second
       frame on. A take lag that grew by a cycle a frame would pass
       ``LAG_SPREAD`` (4 cycles) within the six tags of a half
   * - ``ingest``
     - ``test_flush_closes_frames``, ``test_short_code_rate``,
       ``test_small_frames_beside_truncated_frames``
     - 30 frames, at least 40 frames and 4,000 beats a code, 12 rounds
     - 12, at least 24 frames and 720 beats, 6
   * - ``encoder``
     - ``test_codewords_all_profiles``
     - 16 + 40 messages
     - 16 + 16 (one a profile kept)
   * - ``softfe``, ``factor``
     - ``test_random_short_words``, ``test_model_short_words``
     - 24 words
     - 10
   * - ``tp``, ``tp_core``, ``tp_front``, ``tp_release``
     - the code, cycle, back-to-back, erasure, parity and random-stream tests
     - the word counts given as the first argument of ``scaled()`` in each
       file
     - the second argument, for most loops a quarter to a half of the full
       count
   * - ``model``
     - the test-pattern decoder's tests against the reference decoders
     - 400 and 20 draws, and the counts of the parametrized cases
     - 100 and 5 draws, and the CI counts of the cases

Every other test runs its full size in CI. That includes every test that
measures a stated target: line rate and frame latency at RS(255,223) depth 8
with one word in 16 escalating (``top::test_line_rate_255_223_depth8``,
``top_soft::test_line_rate_with_escalations`` whose asserted part is
unchanged, ``top_ext_faults::test_ext_line_rate_255_223_depth8`` and the two
``top_erase`` line-rate tests with lock-loss bursts), the soft-pass cycle
limits (``engine::test_rs255_cycles``, ``test_rs255_list1_occupancy``,
``test_erasures_rs255_cycles`` and ``top_soft::test_faded_word_pass_time``),
and every other test whose figure a document quotes. It also includes the
watchdog and reset phases of ``top_soft_faults::test_soft_engine_faults``,
the directed lists of ``test_never_pass_wrong_word`` and ``test_equal_reliabilities``, and
``syndrome::test_mixed_profiles``, whose 90 words are kept because mutant m17
is caught only by an assertion in the tail after its last word. The
correction suite's reference decoder now runs galois in pure Python at both
sizes, which gives the same words and saves about 90 s of field compiles.

Runs at the CI size
^^^^^^^^^^^^^^^^^^^

Each run below is ``.ci/run`` in a fresh clone with an empty HOME, and each
passed every target. The first four, before the test-pattern fallback was
in the block, had 99.7% of lines (5,190 of 5,206), 99.5% of branches (2,583
of 2,596) and 120 of 120 cover point bins, nine formal tasks, and 54 mutant
rows (51 killed, m14 proved, m12 and m25 waived). The last, with the
fallback, had 99.7% of lines (6,337 of 6,359), 99.4% of branches (3,121 of
3,139), 125 of 125 bins, nine formal tasks and 60 mutant rows (57 killed,
m14 proved, m12 and m25 waived). CPU time is user
plus system of the whole run from ``/usr/bin/time``. It grows with the
machine's load, because two simulations that share a core both run slower
and both count their time, so the same targets gave 6,800 s in one run and
9,475 s in another.

.. list-table::
   :header-rows: 1

   * - run
     - cores
     - wall time
     - CPU time
     - make test
     - other work on the machine
   * - the CI size and the coverage selection
     - 8
     - 1,410 s (23.5 minutes): test 801 s, coverage 1,381 s, mutants
       304 s, formal 427 s
     - 6,800 s
     - 683 passed, one known issue
     - other simulations and builds, load 16 to 21
   * - with the slow-consumer test and the model of the test-pattern
       decoder
     - 2 (``taskset -c 0,1``)
     - 3,505 s (58.4 minutes): test 3,059 s, coverage 2,878 s, mutants
       350 s, formal 871 s
     - 6,648 s
     - 746 passed, one known issue
     - ``make regress`` on the other six cores and up to four other
       simulations
   * - with the test-pattern decoding core and its two unit suites
     - 8
     - 1,414 s (23.6 minutes): test 1,030 s, coverage 1,365 s, mutants
       193 s, formal 471 s
     - 9,475 s
     - 771 passed, one known issue
     - none
   * - the same with the core suite left out of the coverage run
     - 8
     - 1,310 s (21.8 minutes): test 918 s, coverage 1273 s,
       mutants 213 s, formal 422 s
     - 8,512 s
     - 771 passed, one known issue
     - none
   * - with the test-pattern fallback in the block
     - 8
     - 726 s (12.1 minutes): test 408 s, coverage 709 s, mutants 104 s,
       formal 173 s, lint 96 s
     - 4,480 s
     - 869 passed, one known issue
     - none
   * - release 1.3, with the fallback's cover-point tests, the earlier
       targets with TP_ETA and the scheduler proof over the fallback's routes
     - 8
     - 998 s (16.6 minutes): test 523 s, coverage 979 s, mutants 214 s,
       formal 313 s, lint 123 s
     - 5,284 s
     - 888 passed, 1 skipped at the CI size, one known issue
     - one formal run of the fallback's bound and a few simulations
   * - release 1.3.1, with ``top_line_rate`` and the erasure guard
     - 8
     - 2,969 s (49.5 minutes): test 2,322 s, coverage 2,937 s, mutants
       284 s, formal 717 s, lint 206 s
     - 17,203 s
     - 950 passed, 1 skipped, five known issues
     - none
   * - the same with the cut CI sizes, the coverage selection and a time
       for every suite
     - 8
     - 2,371 s (39.5 minutes): test 1,978 s, coverage 2,290 s, mutants
       351 s, formal 831 s, lint 240 s
     - 16,246 s
     - 950 passed, 1 skipped, five known issues
     - one to three processes, load average 9 to 16
   * - release 1.3.1 with the short-code hard path, ``top_short_mixed``
       and the parity tests of the ring and the header store
     - 8
     - 3,886 s (64.8 minutes): test 3,111 s, coverage 3,835 s, mutants
       685 s, formal 1,534 s, lint 342 s
     - 19,600 s
     - 997 passed, 1 skipped, one known issue
     - ``make regress`` on three slots and the rescue runs, load average
       9 to 20
   * - release 1.3.2, with the output DMA's rate, order and response-delay
       tests
     - 8
     - 1,148 s (19.1 minutes): test 789 s, coverage 1,125 s, mutants
       239 s, formal 503 s, lint 145 s
     - 7,225 s
     - 1,059 passed, 1 skipped, one known issue
     - the gate-level run (two threads) and one layout

``make regress`` on the second run's commit took 20.6 minutes on six cores
beside the two-core run (5,499 s of CPU time): 746 passed, 0 failed, and the
one listed known issue failed as expected. On the final tree ``make regress
SUITE=tp_front,tp_core,model`` passed 353 tests and failed none.

The runner (``dv/run.py``) starts the suites of one simulator as follows:

* The longest suites start first. The times come from the last run in
  ``build/SIM/durations.json``. A fresh clone has none, so it takes them
  from ``dv/suite_times.txt``, which holds the times of one CI run for each
  simulator. A suite found in neither keeps its folder order after the
  others. The table only sets the order, so a stale one costs time but
  never a test. It is refreshed by hand from the ``durations.json`` files
  of a CI run when suites are added or split.
* Verilator suites with the same sources, options and parameters share one
  build in ``build/verilator/shared``, so the top-level suites on
  ``cbt_top`` build it once, as do the three suites of ``tb_rob`` and the two of
  ``tb_engine``. The build takes the threads of the suites waiting on
  it. A suite whose shared build is being made in another slot does not
  hold a slot while it waits, so the unit suites run during the ``cbt_top``
  build.
* ``JOBS_FILE`` (``--jobs-file``) names a file whose number, once written,
  replaces ``JOBS``. The runner reads it whenever a suite ends and every 5 s.

The longest tests run in suites of their own, so that they run in
parallel. ``dv/split_suites.py`` names the tests that leave their module's
suite. It stops every suite of a module whose table names a test that the
module does not have or a suite without a ``suite.py``, because that test
would otherwise run nowhere. Whole modules of ``dv/top`` move by a suite
whose test module imports them, as in ``top_combine``, ``top_parity`` and
``top_flush``, and the corner cases of the soft path are a module of their
own in ``dv/top_soft_corners``:

.. list-table::
   :header-rows: 1

   * - suite
     - tests
   * - ``top``
     - the modules ``test_top_regs``, ``test_top_encoder``,
       ``test_top_hard``, ``test_top_line_rate``, ``test_top_stalls``,
       ``test_top_bus_errors``, ``test_top_frames``, ``test_top_reset``,
       ``test_top_flush_smoke``, ``test_top_irq``, ``test_top_cover`` and
       ``test_top_soft_ready``
   * - ``top_parity``
     - the modules ``test_top_parity`` and ``test_top_parity_rows``
   * - ``top_flush``
     - the module ``test_top_flush``
   * - ``top_random``
     - ``test_random_mixed_profiles``, ``test_random_reset_storm``,
       ``test_words_entered_output_halted``
   * - ``top_random_timeout``
     - ``test_random_timeout_between_copies``
   * - ``top_random_bus``
     - ``test_random_bus_errors``
   * - ``top_random_frames``
     - ``test_random_frame_errors``
   * - ``top_soft``
     - ``test_rescue_rs40_32``, ``test_rescue_rs40_32_list_size_1``,
       ``test_rescue_rs40_32_lock_loss``,
       ``test_line_rate_with_escalations``, ``test_faded_word_pass_time``,
       ``test_slow_consumer_screened_escalations``
   * - ``top_soft_wrong_word``
     - ``test_never_pass_wrong_word``
   * - ``top_soft_corners``
     - ``test_k1_hard_and_soft``, ``test_codeword_with_weak_positions``,
       ``test_equal_reliabilities``, ``test_interpolation_without_roots``,
       ``test_interpolation_repeated_root``
   * - ``top_soft_faults``
     - ``test_soft_engine_faults``
   * - ``rob``
     - every test of ``dv/unit/rob/test_rob.py`` except those of
       ``rob_ext`` and ``rob_flush``, so ``test_ext_class_order`` stays here
       with its mutant rows, and the issue rate tests of
       ``dv/unit/rob/test_rob_rate.py``. Among them ``test_pack_zeroed_lanes`` sends a
       12-byte word after a 32-byte word from one source and reads the
       packer's queue RAM by hierarchy to check that lanes 12 to 15 of the
       stored last beat are zero and that the packer's parity error stays low.
       The suite also runs every test of ``dv/unit/rob/test_rob_issue.py``,
       which checks the order of records and data bursts on AW and the
       addresses they go to
   * - ``rob_ext``
     - ``test_ext_random``, ``test_ext_address_carry``, ``test_ext_slverr``,
       ``test_ext_record_slverr_restart``, ``test_ext_window``,
       ``test_ext_backpressure``, ``test_ext_parity_error``,
       ``test_ext_line_rate``, ``test_ext_passes_held_data``
   * - ``rob_flush``
     - ``test_flush_under_traffic``, ``test_flush_halted_output``
   * - ``engine``
     - every test of ``dv/unit/engine/test_engine.py`` except those of
       ``engine_faults``
   * - ``engine_faults``
     - ``test_abort``, ``test_abort_in_solver``, ``test_abort_in_rows``,
       ``test_parity_retention``, ``test_parity_engine_ram``,
       ``test_parity_word_ram``, ``test_ext_parity``, ``test_ext_abort``

No test was dropped or shortened. Every test builds its bench from the suite
seed, so its stimulus does not depend on the tests that ran before it in the
same simulation. What a split does change is the memory contents a test
starts from, because reset clears no RAM. A test that now opens its suite
finds the random start values where it used to find the previous test's
data.

To check that the split leaves coverage as it was, we ran the three suites
that replace ``top_soft`` under Verilator with coverage and compared their
summed points with the ``top_soft`` files of the last CI run, on the same
RTL. All 3,804 line and
branch points of the old suite are there, the same 3,360 of them are hit,
and every one of the 85 cover point bins has the same hit count. Hit counts
differ on 1,372 points, which we did not examine further.

Parallel builds
^^^^^^^^^^^^^^^

The runner hands a Verilator build the threads of the suites that wait on it,
8 for ``cbt_top`` in the coverage run and 2 for a unit suite. It passes them
as ``--build-jobs``, because Verilator otherwise calls make with ``-j 1``,
which overrides ``MAKEFLAGS``, and every build so far ran on one core. It also
passes ``--output-groups 0``. With a job count Verilator would otherwise merge
the C++ files into one per job, and those few large files built more slowly
here than the files one by one. The job count is not part of the build's
stamp, so a build made with another count is reused.

.. list-table:: The ``cbt_top`` build with coverage, Verilator's walltime
   :header-rows: 1

   * - build
     - walltime
     - compile part
     - load average
   * - one job (before)
     - 381 s
     - 357 s
     - 1 to 7
   * - 8 jobs, files merged into 8
     - 479 s
     - 451 s
     - 16 to 20
   * - 8 jobs, one file per job
     - 156 s
     - 132 s
     - 9 to 12

These builds were made with
``make test SIM=verilator COVERAGE=1 SUITE=top_soft_corners JOBS=1``
on the shared machine, whose load differed between them.

Shortened tests
^^^^^^^^^^^^^^^

Before the CI size existed, we shortened three top-level tests and kept
every check they make. Each was
run on both simulators before and after the change.

.. list-table::
   :header-rows: 1

   * - test
     - before
     - after
     - time
   * - ``top_soft_wrong_word::test_never_pass_wrong_word``
     - 48 words, 16 of each kind, with random error counts
     - 24 words, 8 of each kind. The reliable words take every split of
       t + 1 to 2t errors with one or two on reliable positions, and the
       weak words take each count twice. The same checks, profile and pacing
       apply, and 24 words escalate where 16 are required
     - 660 µs to 332 µs simulated. 178 s to 104 s on the simulator, 207 s to
       82 s under Verilator with coverage
   * - ``top::test_parity_node_rows_same_cycle``
     - the flipper read every word of the chosen node RAM rows each cycle
     - one full read at the start, then only the word written at the last
       rising edge, from the RAM's write port. The flips, interrupt cycles
       and counts are unchanged
     - 48 s to 11 s on the simulator, 46 s to 18 s under Verilator with
       coverage
   * - ``top::test_parity_engine0_node_ram_once``
     - the flipper read all five node RAM rows each cycle until a write
     - the same flipper, fed the written words by the write ports. Its flips
       fall at the same cycles and addresses
     - 26 s to 7 s on the simulator, 32 s to 11 s under Verilator with
       coverage

After the change the whole ``top`` suite simulates as before. On the
simulator every test has the same simulated time and the bench logs the same
lines, and under Verilator the suite hits the same 3,682 points and 82 cover
bins. With 24 words the wrong-word suite no longer wraps the pointers of the
combining order FIFO (``cbt_fifo`` lines 57 and 60 in
``u_combine.u_order_fifo``). ``top_soft::test_line_rate_with_escalations``
still hits both arms.

Two more cuts did not hold. With 16 words instead of 32, the stall phase of
``test_soft_engine_faults`` never backed up the input, so it keeps 32. Its
bypass phase takes as long as the ten words that the engines run, whatever
the word count. ``OPT_FAST=-O2`` gave no faster Verilator runs.

Estimate
^^^^^^^^

Before the CI size existed, we list-scheduled the suite times of ``dv/suite_times.txt`` as ``.ci/run``
runs them: ``make test`` on four slots and then ``make mutants``, and coverage
beside them on four slots and then on eight, with the first top-level suite
holding its slot for the ``cbt_top`` build. The old table with a 547 s build
gives 25.5 minutes (the measured run took 26.0). With the measured savings
and a build of 156 s to 350 s the model gives 23.0 to 23.4 minutes. The
longest chain, the build followed by ``test_random_bus_errors``, is now 1,000
to 1,150 s, so the run is bound by the total Verilator suite time on four slots.

Second pass
^^^^^^^^^^^

We shortened two more tests without changing what they assert.

.. list-table::
   :header-rows: 1

   * - test
     - before
     - after
     - time
   * - ``top_random_bus::test_random_bus_errors``
     - 20,000 beats of random frames with data errors, drained and settled
       after 8,000, then one record error near the end (632 words, 52 data
       errors with seed 1)
     - 10,000 beats, settled after 4,000, with the same profiles, fault rate,
       bus and consumer settings and checks (350 words, 26 data errors)
     - 486,480 to 214,793 cycles on both simulators. 426 s to 210 s under
       Verilator with coverage, 316 s to 144 s on the simulator
   * - ``model`` (``test_model_codec.py``)
     - the galois references ran in galois's JIT mode, which compiles every
       field's arithmetic first, about ten seconds for each field the file uses
     - the same references in galois's Python mode. A module fixture puts
       each field back into its previous mode afterwards, because galois
       keeps one class per field and the later test files would otherwise
       inherit the slow arithmetic
     - 195 s to 42 s for the file, 260 s to 126 s for the suite

The bus suite alone no longer reaches two branch arms (``cbt_chien`` line
203 and ``cbt_factor_roots`` line 163). The first is still hit by
``top_random`` and ``top_random_frames``, and the second by the ``factor``
unit suite, so the merged report keeps both.

Halving the traffic of ``test_random_mixed_profiles`` and
``test_random_frame_errors`` was tried and reverted. The first lost the ROB
full cover and saved little, because the trickle consumer sets its pace. The
second lost the broken-profile recommit and eleven points in all.

With the schedule model of the first pass this saves 1.5 to 2.0 minutes,
and the coverage run remains the longest part of CI.

Where the time went
^^^^^^^^^^^^^^^^^^^

The last ``.ci/run`` before this schedule (a fresh clone with an empty HOME)
took 35.5 minutes. The times below are from its logs and file times, with
``make venv`` taking the first 35 s or so:

.. list-table::
   :header-rows: 1

   * - target
     - wall time
     - longest parts
   * - ``make lint``
     - 44 s
     -
   * - ``make test`` (``JOBS`` 4)
     - 1,168 s
     - ``top_soft`` 667 s (11 tests, ``test_never_pass_wrong_word`` 225 s),
       ``top_random_bus`` 524 s
   * - ``make elab``
     - 2 s
     -
   * - ``make mutants`` (``JOBS`` 4)
     - 277 s
     -
   * - ``make formal``
     - 84 s
     -
   * - ``make coverage`` (``JOBS`` 4, beside the others)
     - 2,095 s
     - the ``cbt_top`` build 547 s, then ``test_random_bus_errors`` 775 s

The other targets ran one after another and ended 26.8 minutes into the
run. Coverage was the longest path. Three of its four slots sat
waiting on the ``cbt_top`` build for its first 9 minutes, and it used at
most half of the cores for the last 8.7 minutes, after the others had
ended. A fresh clone has no ``durations.json``, so both runs went in folder
order, and ``top_soft``, the longest suite of ``make test``, started only
303 s into it.

The longest single tests of that run were these, in seconds:

.. list-table::
   :header-rows: 1

   * - test
     - simulator
     - Verilator with coverage
   * - ``top_random_bus::test_random_bus_errors``
     - 521
     - 775
   * - ``top_random_frames::test_random_frame_errors``
     - 295
     - 448
   * - ``test_never_pass_wrong_word`` (then in ``top_soft``)
     - 225
     - 294
   * - ``top_random::test_random_mixed_profiles``
     - 174
     - 277
   * - ``top_soft_faults::test_soft_engine_faults``
     - 244
     - 270

The longest chain of any schedule is the ``cbt_top`` build followed by
``test_random_bus_errors`` under Verilator, 22 minutes on that run. A single
test cannot be split without changing its stimulus, so that chain bounds the
CI time whatever the job count.

Measured on this branch
^^^^^^^^^^^^^^^^^^^^^^^

These were run on the shared 8 cores while other work loaded them (a load
average of 8 to 14), at most two suites at once:

.. list-table::
   :header-rows: 1

   * - run
     - wall time
   * - ``make test SUITE=top_soft,top_soft_corners,top_soft_wrong_word
       JOBS=2``
     - 345 s for the three (186 s, 159 s and 207 s), all 11 tests passed.
       With two threads per suite as in CI (``dv/run.py --jobs 2
       --threads 2``) the three took 289 s. The same tests took 667 s as one
       suite in CI
   * - ``make test SIM=verilator COVERAGE=1
       SUITE=top_soft,top_soft_corners,top_soft_wrong_word JOBS=2``, with the
       ``cbt_top`` build up to date
     - 451 s for the three (239 s, 211 s and 237 s), all 11 tests passed.
       The coverage comparison above is from this run and the one below,
       which gave the same points
   * - the same three suites under Verilator with coverage, with ``sched``,
       ``fifo``, ``ram`` and ``entry`` beside them and the ``cbt_top`` build
       from scratch (``dv/run.py --sim verilator --coverage --jobs 2
       --threads 1``, so that the build has two compile jobs)
     - 967 s in all. The build took about 7.9 minutes, and the four unit
       suites ran in the other slot while it was being made. All 36 tests
       passed
   * - ``make lint``, ``make elab`` and ``make formal`` one after another,
       as ``.ci/run`` now runs them
     - 127 s (46 s, 2 s and 79 s) with 124 s of processor time, so about
       one core, and every target passed
   * - ``make test SUITE=fifo,ram JOBS=1 JOBS_FILE=...`` with the file
       holding 2
     - both suites ran at once

``.ci/run`` itself was not run on that branch, so the figures under
Estimate were worked out before the measured run below.

Estimate
^^^^^^^^

We estimated the new schedule by list scheduling the suite times of the
last CI run (``dv/suite_times.txt``), longest first, with four slots on
each side and eight for coverage once test, mutants, lint, elab and formal
have ended. The model gives these ends, counted from the start of
coverage, which comes about 35 s into the run:

.. list-table::
   :header-rows: 1

   * - part
     - end
   * - ``make test``
     - 1,044 s
   * - ``make mutants``, the last of the other targets
     - 1,321 s
   * - ``make coverage``, with the ``cbt_top`` build at 547 s as in that
       run
     - 1,498 s
   * - ``make coverage``, with the build slowed to 700 s by the unit
       suites that now run beside it
     - 1,589 s

That puts the whole run at 25.6 to 27.1 minutes, under the half hour by
about 3 minutes at worst. The model takes every suite at its time in that
run, whatever runs beside it. Lint, elab and formal now add about one
core's load beside ``make test``, which the model leaves out, and the 700 s
build is a guess, not a measurement.

Measured run
^^^^^^^^^^^^

``.ci/run`` on the release, in a fresh clone with an empty HOME on 8
cores, took 1,558 s (26.0 minutes) and every target passed. A gate-level
run with two threads shared the machine for its first 15 minutes. From the
log file times, counted from the start: lint and elab ended within the
first minute, ``make test`` (485 tests passed, 0 failed) at about 20
minutes after 1,186 s of its own, formal at 6.4 minutes after 328 s,
``make mutants`` at about 24 minutes after 225 s, and ``make coverage``
(317 tests passed, 0 failed) at about 26 minutes, which ends the run.

With the extrinsic output, and the changes above, ``.ci/run`` in a fresh
clone with an empty HOME on 8 cores took 1,283 s (21.4 minutes) and every
target passed. A layout run on 3 cores shared the machine for its first
minutes. ``make test`` passed 592 tests in 882 s of its own, ``make
mutants`` ran 46 rows in 174 s (43 killed, three resolved as before), the
seven formal tasks took 206 s of task time, and ``make coverage`` passed
368 tests under Verilator with 99.7% of lines, 99.5% of branches and all 97
cover point bins. ``dv/suite_times.txt`` now holds the times of that run.

Splits for the slower machine
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

On a slower machine with 8 cores ``.ci/run`` took 35.7 minutes, over the
half hour. Its ``make test`` took 1,385 s with four suites at once, and the
longest suites were ``top`` (594 s), ``rob`` (525 s), ``top_random``
(434 s) and ``engine`` (432 s). Erasure decoding will bring suites of its
own, so we split these four into ten first (table above). The new suites
are ``top_parity``, ``top_flush``, ``rob_ext``, ``rob_flush``,
``engine_faults`` and ``top_random_timeout``.

Every test keeps its module and its name. cocotb seeds each test from the
suite seed and the test's full name, so a test draws the same stimulus in
its new suite, and no test, assertion or check was changed. The suites of
``tb_rob`` and ``tb_engine`` take their sources from the old suite's
``suite.py``, so under Verilator each group shares one build. The simulator
compiles inside its run, about 4 s for ``cbt_top`` here, so an extra suite
costs little there.

We checked in three ways that the same tests run:

* Importing the test modules of every suite, as cocotb does, gives the same
  371 tests before and after, each in exactly one suite.
* The 124 tests of the changed suites passed on the simulator before and
  after the split, each with the same simulated time as before.
* The nine suites before ``rob_flush`` passed all 124 tests under
  Verilator with coverage (``dv/run.py --sim verilator --coverage --jobs 2
  --threads 1``, 1,908 s with the builds). ``rob_flush`` has not run under
  Verilator as a suite of its own, and the coverage of the new suites was
  not compared with that of the old ones.

The times below were measured on the shared 8 cores while other work
loaded them, so they compare only roughly. The one-minute load average was
mostly 8 to 21 during the first run, 5 to 25 during the second and 5 to 12
during the third. The first two runs are ``dv/run.py --jobs 2
--threads 1`` on the four old and the nine new suites. The third is
``dv/run.py --jobs 4`` on the nine, as ``make test JOBS=4``
runs it, which gives each suite two threads as in CI. ``rob_flush`` was
split off after these three runs, so ``rob`` still held its two tests
there:

.. list-table:: Suite times on the simulator, in seconds
   :header-rows: 1

   * - suite
     - before, 2 at once
     - after, 2 at once
     - after, 4 at once
   * - ``top``
     - 568.8
     - 424.8
     - 276.2
   * - ``top_parity``
     -
     - 193.6
     - 177.4
   * - ``top_flush``
     -
     - 119.0
     - 144.8
   * - ``rob`` (with ``rob_flush``)
     - 569.3
     - 521.0
     - 392.6
   * - ``rob_ext``
     -
     - 209.8
     - 195.0
   * - ``engine``
     - 557.1
     - 371.6
     - 301.1
   * - ``engine_faults``
     -
     - 155.0
     - 172.1
   * - ``top_random``
     - 618.7
     - 419.1
     - 323.6
   * - ``top_random_timeout``
     -
     - 124.7
     - 156.1
   * - all, wall time
     - 1,188
     - 1,286
     - 616

After the split of ``rob_flush``, ``dv/run.py --jobs 1`` ran
``rob_flush`` with one thread in 85.4 s and ``rob`` with two threads in
320.9 s (load average about 10). All 16 tests passed with the same
simulated times as before.

The split does not make ``make test`` shorter by itself, because on four
slots it is bound by the sum of the suite times rather than by its longest
suite. Before the split the simulator column of ``dv/suite_times.txt``
summed to 3,516 s, a quarter of which is 879 s, and ``make test`` took
882 s in the 21.4-minute run. The split leaves that sum as it was, plus
about 4 s of compile and the cocotb start for each new suite. What it
changes is the longest suite, which sets how unevenly the four slots can
end. The longest are now ``top_random`` and ``rob``, at about 320 s each
with two threads in these runs. Most of ``top_random`` is the single test
``test_random_mixed_profiles`` (270 s of its 324 s in the run with four at
once), so a further split gains little there. Once the erasure suites raise
the sum, the scheduler can still end the slots close together. ``.ci/run``
was not run after the split, so no CI time after it is given, and how much
of the 35.7 minutes it saves on the slower machine is not known.

Until the run with the erasure flags, ``dv/suite_times.txt`` gave the new
suites a share of the CI time of the suite they came from, in proportion to
their times in the run with four at once and in the Verilator run (without
the build times). It now holds the times of that run (below).

With the erasure flags
^^^^^^^^^^^^^^^^^^^^^^

``.ci/run`` with the erasure flags took 2,975 s (49.6 minutes) in a fresh
clone with an empty HOME. ``make test`` took 1,976 s on four slots, with
7,876 s of suite time, and ``make mutants`` took 577 s after it. The
coverage run on the other four slots summed 11,267 s of suite time and
ended about 350 s after ``make mutants``. Its ``cbt_top`` build took 933 s,
867 s of it in the C++ compile with eight jobs on the loaded machine, inside
the 1,310 s of ``top_random_bus``, whose test ran for 373 s. Each suite
keeps about one core busy, so the run was bound by the sum of the suite
times on 8 cores, about 21,500 s with mutants and formal, and no single
chain came close to the run time.

We made four changes.

* The coverage run leaves out eight top-level suites (see Coverage). We
  picked them from the per-suite ``coverage.dat`` and ``coverage_top.yml``
  files of that run, as the long suites whose points and bins the other
  suites all reach. Under Verilator they took 4,527 s of the 11,267 s,
  933 s of which was the ``cbt_top`` build, which another top-level suite
  now makes.
* ``make test`` no longer waits for half of the cores. The coverage run
  starts on 3 of 8 and ``make test`` on 5, ``make mutants`` follows on the
  same 5, and the side that ends first hands its cores to the other through
  the jobs files.
* ``dv/suite_times.txt`` holds the ``durations.json`` times of that run for
  both simulators. The ``cbt_top`` build (933 s of Verilator's walltime) is
  moved from ``top_random_bus``, which made it there, to ``top_ext``, the
  longest top-level suite that the coverage run keeps, so that in a fresh
  clone the coverage run starts that build first.
* The runner builds every Verilator model with ``OPT_FAST=-O1`` instead of
  Verilator's ``-Os``, which cut the compile time by a quarter to a third
  (table below).

The coverage figures of the reduced set were worked out with
``dv/rtl_coverage/report.py`` on the per-suite files of that run, with
their source paths moved to this tree (the RTL has not changed since).
The 31 suites that the coverage run keeps give 99.7% of lines (5,182 of
5,198), 99.5% of branches (2,578 of 2,591) and 120 of 120 cover bins,
exactly the figures of all 39, and ``report.py --all`` on the same files
finds no point and no bin that only the eight left-out suites reach. We did
not run the reduced coverage run itself, so its figures from a live run are
still to come from the next ``.ci/run``. The one suite that we did run again
under Verilator with coverage here, ``top_flush``, reached the same 3,028 of
3,290 points and the same cover bin counts as in that run. To check that
``--all`` can fail, we added ``top_flush`` and ``combine`` to the list for
one run on the same files, and it failed on the six points that only those
two reach and on one cover bin (``top.word.n_x_status`` ``('full', 2)``).

We measured these on the shared machine, with other work keeping the load
average at 3 to 21, so the times compare only roughly:

.. list-table::
   :header-rows: 1

   * - run
     - result
   * - ``top_flush`` on the simulator with one thread and with two
       (``dv/run.py --jobs 1 --threads 1`` and ``--threads 2``)
     - 290 s and 314 s wall, 212 s and 219 s of processor time, so the
       simulator keeps one core busy either way. The runner's thread count
       (cores over jobs, so one with five jobs) was left as it is
   * - compile time on the simulator, from the CI logs: each suite's time
       less the run time that cocotb reports
     - 171 s over the 40 suites, at most 11 s for one, so a compiled design
       shared between the suites of one top could save no more than that,
       and we did not pursue it
   * - the ``cbt_top`` build with coverage and ``top_flush`` on it under
       Verilator, with Verilator's default optimization (``OPT_FAST=-Os``).
       A small driver called the runner's ``run_suite`` for the one suite
       with two compile jobs and added ``-MAKEFLAGS`` to the build command
     - build 1,391 s wall and 999 s of processor time. The suite ran in
       420 s
   * - the same with ``OPT_FAST=-O0`` and ``OPT_GLOBAL=-O1``
     - build 478 s wall and 370 s of processor time, but the model ran
       several times slower. After 12.6 minutes of processor time it had run
       the first four tests and part of the fifth, which the default build
       ran in 152 s, so we stopped it
   * - the same with ``OPT_FAST=-O1``, which the runner now passes
     - build 870 s wall and 651 s of processor time, 35% less than with
       ``-Os``. The suite ran in 331 s and reached the same points and
       cover bins as on the ``-Os`` build
   * - the ``engine`` suite the same way, ``-Os`` and ``-O1`` at once
     - build 261 s and 211 s wall, 289 s and 212 s of processor time. The
       tests ran in 385 s and 402 s, and the suite took 650 s and 618 s in
       all. Both reached the same 1,755 points as in the CI run

We list-scheduled the suite times of that run, one core per suite, as
``.ci/run`` now runs them, with the coverage run on the kept suites and each
shared build ahead of the first suite of its group. The same model of the
old schedule gives 2,651 s against the 2,975 s measured, so we scale its
results by that ratio. For the new schedule it gives 2,198 s with the old
build times and 2,080 s with the builds a third shorter, or about 2,330 s
(39 minutes) when scaled. The split of the cores hardly matters in the model
(2,075 s to 2,092 s for 2 to 5 coverage slots), because every slot stays
busy. The half hour needs the sum of the suite times on both simulators cut
by about another 4,000 s, which only shorter tests can give, since ``make
test`` alone is 7,876 s of it. The measured runs follow below.

The slowest unit benches were then made cheaper, with every test, check and
simulated time unchanged (the bench log lines of engine, engine_faults, rob,
rob_ext, rob_flush, combine, ingest, syndrome, regs, interp and encoder
matched line for line before and after). The clock toggles in the
simulator instead of a Python task, rob and ingest read their per-cycle
outputs as one packed testbench signal, syndrome and regs compute their
expected values once per word or profile, and combine shares ingest's
Verilator build. The engine and interp benches sleep through cycles in which
the unit shows no output event and keeps its state, and draw the random
ready values of those cycles so that later backpressure is the same. Note
that the ready inputs then hold their value through the quiet cycles
instead of toggling, so a fault that reacted to ready while its valid is low
would no longer be stimulated there. On the loaded machine engine went
from 392 s to 146 to 193 s, rob from 410 s to 242 s, combine from 334 s to
178 s, syndrome from 240 s to 101 s and regs from 161 s to 42 s, and under
Verilator with coverage engine from 865 s to 486 s.

The top-level benches got the same treatment, again with every test's
words, cycles and simulated time unchanged. The model builds its field
tables by shift and reduce instead of through galois, whose kernel
compiling cost about 7 s per process and 2 s per field, remembers the soft
pass's result of each word for the rest of the process, and the reference
codecs of the soft suites are built once per code in galois's pure-Python
mode. The top bench's clock toggles in the simulator, its monitor writes an
AXI output only when the value changes, and the consumer looks up its
CONS_IDX history by bisection. On the loaded machine top_ext went from
790 s to 372 s, top_soft from 816 s to 418 s, top_random_bus from 658 s to
303 s, top_random from 653 s to 292 s and top_soft_corners from 434 s to
196 s. What remains is mostly the simulator's own time.

``.ci/run`` then ran twice in a fresh clone with an empty HOME on the 8
cores, and passed both times:

.. list-table::
   :header-rows: 1

   * - run
     - wall time
     - make test
     - make mutants
     - make coverage
     - shared with
   * - with the bench changes, before the packer fix
     - 2,294 s (38.2 minutes)
     - 1,660 s, 682 passed, one known issue, 7,796 s of suite time
     - 464 s
     - ended 174 s after mutants, 7,305 s of suite time, 99.7% and 99.5%,
       120 of 120 bins
     - a synthesis of the block, the layout of one unit and two other
       suite runs
   * - the release, with the packer fix and its rob test
     - 2,384 s (39.7 minutes)
     - about 1,605 s, 683 passed, one known issue, 7,949 s of suite time
     - 495 s
     - ended 243 s after mutants, 7,962 s of suite time, 99.7% (5,190 of
       5,206) and 99.5% (2,583 of 2,596), 120 of 120 bins
     - a gate-level run on two threads

Formal took 536 s and 494 s beside them. So the run went from 49.6 to
about 39 minutes and is still over the half hour. The machine stays
saturated throughout, with five simulator suites, three Verilator suites,
formal and the Verilator compiles at once, so each suite's wall time grows
with the load, and the sums of the suite times hardly moved although the
suites take far less processor time alone. The longest chain is now the
coverage run's ``cbt_top`` build and its top-level suites (``top_ext`` took
1,487 s under Verilator, the build included). The remaining half hour's
worth of work has to come from shorter top-level simulations, most of whose
time is the simulator's own.

Random top-level tests
----------------------

``dv/top/test_top_random.py`` runs long random traffic against the model:
``test_random_mixed_profiles`` (nine random profiles, six phases with new
ring sizes, bases across a 4 GiB line, screen thresholds, consumer and bus
pacing, STAT_CLEAR and IRQ clears; every record and data slot, the encoder
codewords, the counters and IRQ_STATUS, and before each base change that
WORDS_ENTERED equals the model once the input is off, STATUS.INPUT_IDLE is set
and PROD_IDX has equalled WORDS_ENTERED for 32 cycles),
``test_random_frame_errors`` (short, long, stray, invalid and multi-copy
frames, IN_EN toggled at random and profiles recommitted under traffic;
records, PSTATE and counters), ``test_random_reset_storm`` (four to six
resets at random points; records and encoder codewords after the last reset),
``test_random_bus_errors`` (data write errors at random and one record error
near the end; the exact WORDS_ENTERED check once drained before the error,
then under the halt PROD_IDX, DMA_ERR_SEQ, DMA_HALTED, no burst issued after
the error response, every record before PROD_IDX and its ring entry equal to
the model, WORDS_OK, WORDS_FAILED and WORDS_ABORTED over those records only,
WORDS_ENTERED from PROD_IDX + 1 to the codewords accepted and WORDS_SCREENED
between the words with issued records and the words entered) and
``test_words_entered_output_halted`` (the same halt checks with record 0
failing while 15 frames are queued) and ``test_random_timeout_between_copies``
(below). Every check also lives in the bench's per-burst checks of record
content, slot content, attributes and the CONS_IDX window.

``test_random_timeout_between_copies`` runs with ``COMB_TIMEOUT`` at 3,000
cycles and the model on the bench's clock (``CombineClock``, margin 800). Its
seed is fixed in the test (20261), and its four random profiles are cut to
depth 3, list size 2 and budget 400 so that one copy sequence stays well
inside the limit. Each of eight rounds sends single frames and copy
sequences, then the first copies of one to five tags, then a single frame,
and waits for the output to drain. The input then stays idle for a short
while, and the next round sends the remaining copies first, which complete
the slots, or for the limit and the margin, and the slots time out and their
remaining copies are late. A short gap is taken only when every remaining
copy can be judged more than the margin before its slot's limit. With five
tags an eviction can come first. The test requires no ambiguous timeout, at
least two timeouts, both kinds of gap, the remaining copies of the slots
still open added after a short gap and late after a long one, and every
record, slot and counter equal to the model.

These tests run in four suites so that the longest ones run in parallel:
``top_random_bus`` runs ``test_random_bus_errors``, ``top_random_frames``
runs ``test_random_frame_errors``, ``top_random_timeout`` runs
``test_random_timeout_between_copies`` and ``top_random`` runs the rest. The
table in ``dv/split_suites.py`` names the tests that leave their
module's suite, and every other test stays in it, so a new test is never
left out.

Review cases on the soft path
-----------------------------

These cases come from the design review. The soft-path ones run in
``dv/top_soft`` (``make test SUITE=top_soft``), and the combining and flush
ones wait for those parts, whose rules are already in the specification.

.. list-table::
   :header-rows: 1

   * - case
     - test
   * - DR-1 escalation half: screened words under a closed ring window, the
       soft write must land after the hard write
     - ``top_soft::test_slow_consumer_screened_escalations``
   * - DR-3, use case 1: RS(40,32), fixed-seed BPSK words, every word, status
       and list size equal to the model, rescue fraction reported (480 words
       in ``make regress``, the first 168 in ``make test``, 4,000 with
       ``make rescue-block``)
     - ``top_soft::test_rescue_rs40_32`` (maximum list size 4, one third
       asserted) and ``top_soft::test_rescue_rs40_32_list_size_1`` (figure
       only)
   * - Use case 1 with lock-loss bursts on an ERASE_EN profile, every
       record and slot equal to the model, the words that the flags save
       on the hard path reported (see Erasure flags)
     - ``top_soft::test_rescue_rs40_32_lock_loss`` (480 words in ``make
       regress``, 168 in ``make test``, 4,000 with ``make rescue-block
       RESCUE_LOCK_LOSS=1``)
   * - DR-11 and DR-12: one word in 16 escalating at list size 1 and cost
       256 with ``tready`` never dropping, and a random-placement figure
     - ``top_soft::test_line_rate_with_escalations``, and ``make placement``
       for 1,000 computed runs on the engine times of
       ``engine::test_rs255_list1_occupancy``
   * - R-2: a faded RS(255,223) word at L = 1, cost 256
     - ``top_soft::test_faded_word_pass_time``, with the pass cycles from
       ``engine::test_rs255_cycles``
   * - Use case 2 on the soft path: t + 1 to 2t errors including reliable
       positions, every OK word has zero syndromes and is the model's
       maximum-reliability candidate
     - ``top_soft_wrong_word::test_never_pass_wrong_word``
   * - Watchdog expiry, overload stall and bypass with a full queue, reset
       while both engines are busy
     - ``top_soft_faults::test_soft_engine_faults``
   * - DR-6 and R-4: copies out of order, a copy after release however late,
       duplicates, profile mismatch, eviction and the residency timeout
     - ``top_combine::test_late_duplicate_mismatch``,
       ``top_combine::test_reset_with_slots_resident`` and the eviction and
       timeout tests of ``top_combine``, and the unit suite ``combine``
       against its own reference
   * - R-3 and DR-5 flush half: a flush in mid-frame with a halted output,
       every accepted codeword completes, ABORTED where not final
     - ``top_flush::test_flush_under_traffic``,
       ``top_flush::test_flush_halted_output`` and the smoke tests of the
       same names in ``top``


Soft path of the model and the ``dv/top_soft`` suite
----------------------------------------------------

``TopModel(soft_engines=True)`` models a block whose soft engines are wired
in; the default, off, is the current build and keeps every existing
expectation. With the switch on, a complete, unpoisoned word that is not
final OK on the hard path and whose profile has MAX_LIST of 1 or more
escalates: its record comes from ``soft_pass.soft_decode`` on the word's
8-bit LLR sums and hard syndromes (OK or FAILED, path soft, list size,
passes, corrections, the screened flag kept when the screen fired), and the
model lists both data writes, the hard path's output and then the released
candidate's message or, on FAILED, the hard decisions. WORDS_ESCALATED and
WORDS_SCREENED are counted. Bypass and watchdog expiry depend on timing, so
the model never predicts them: a test injects them through the
``on_escalate`` hook, or declares a bypass admissible for a word and applies
``mark_bypassed`` when the record shows it. The slot then keeps the hard
write.
``dv/model/tests/test_model_soft_path.py`` checks the switch against galois
and reedsolo. ``dv/top_soft`` holds the planned soft-path cases
(``test_rescue_rs40_32``, ``test_never_pass_wrong_word``,
``test_line_rate_with_escalations``, ``test_faded_word_pass_time``,
``test_slow_consumer_screened_escalations``, ``test_soft_engine_faults``) on
the ``dv/top`` bench, extended in ``soft_bench.py`` for two writes per
escalated word. ``test_soft_engine_faults`` and
``test_never_pass_wrong_word`` run in suites of their own,
``dv/top_soft_faults`` and ``dv/top_soft_wrong_word``, so that they run
beside the others (the split is listed in ``dv/split_suites.py``). The
corner cases of the decode paths are in ``dv/top_soft_corners``.
``CBT_RESCUE_WORDS`` sets the word count of the rescue runs (480 at the full
size and the first 168 of those 480 at the CI size when it is unset, 4,000
for the full run, which ``make rescue-block`` sets through
``RESCUE_WORDS``).

Two more rescue tests send the same words with TP_ETA 4.
``test_rescue_rs40_32_fallback_only`` sets the maximum list size to 0, so
each hard failure goes to the fallback on the list-size-0 route.
``test_rescue_rs40_32_engines_then_fallback`` keeps list size 4, and a word
that the engines end without a candidate goes to the fallback on the
engine-failure route. The bench compares each record and slot with the
model as before. The tests count rescued and wrong words from the bus
alone, as records with STATUS OK whose last data write is or is not the
message sent, and fail on any wrong word. The one-third target is asserted
only where the engines run. On the 4,000 words the fallback alone rescued
83 of the 87 hard failures (95.4%), and the engines then the fallback
rescued 83 as well, 59 by the engines and 24 of their 28 failures by the
fallback. No word was released wrong. The 4 words left FAILED are the same
in both runs, with no pattern decoded, and every other fallback word found
exactly one codeword. On the release 1.3 RTL the runs took 277 s and 584 s
of simulation on a shared machine, with the same figures (``make rescue-block
RESCUE_TESTS=test_rescue_rs40_32_fallback_only`` and
``RESCUE_TESTS=test_rescue_rs40_32_engines_then_fallback``).

``dv/top_soft/test_corner_cases.py`` holds the decode corners. At k = 1 tau
is 1, so rule A stops when the pass winner differs from the hard decisions
in n - 1 places and raises L when it differs in all n.
``test_k1_rule_a_threshold`` reaches both at RS(7,1), budget 20 and list
size 4. Every word is a codeword with position 0 at full reliability and
every other position wrong by one bit with an LLR magnitude of 1. When the hard decision of
position 0 is right, the pass at L = 2 finds the codeword sent, 6 places
from the hard decisions, and the word stops at list size 2. When it is
wrong, the same pass finds the codeword sent 7 places away, and the word
runs to list size 4. The model's pass trace is checked for both, and the
block's records show them. A model with the threshold moved by one place
either way fails the test on the block's records.


Combining in the model and the ``dv/top_combine`` suite
-------------------------------------------------------

``dv/model/combining.py`` judges every closed frame of a valid profile by the
five combining rules in order. Rule 1 compares every field of the frame's
snapshot with copy 0's, so a recommit with equal values still adds. It keeps up to four slots in the order they
were opened, each with the 8-bit saturating sums of every codeword, the copy
numbers added, and whether a codeword is complete in any copy, beside the
tags of the last 16 slot releases. A released slot enters decoding codeword by codeword through the
same path as a single copy, and its records carry COPIES and, from two
copies on, the combined-copies flag. A test marks a slot's codeword as
poisoned with ``combining.poison(tag, cw)``, and ``release_all`` releases
every resident slot without counting it, as the flush does.

The residency timeout needs time, which the model takes from the bench:
``CombineClock`` in ``dv/top/combine_bench.py`` gives the model every cycle
and stamps every accepted beat. The model opens a slot when copy 0 closes,
while the block opens it when copy 0 is read out of the frame buffer, so the
two deadlines differ by the read-out delay. The model lists every timeout
that falls within a margin of a judged frame as ambiguous, and the tests
that use the timeout require that list to be empty. The random runs write
``COMB_TIMEOUT`` = 0 and keep no time, except
``test_random_timeout_between_copies`` (see Random top-level tests).

``dv/model/tests/test_model_combining.py`` works each rule on small frames
of RS(24,16) at depth 3, with the sums checked against the copies' LLRs and
the rescued words against reedsolo's codewords.

The top-level tests live in ``dv/top/test_top_combine.py`` and run as the
suite ``dv/top_combine`` (``make test SUITE=top_combine``). Every record,
data slot and counter is compared with the model.

.. list-table::
   :header-rows: 1

   * - test
     - stimulus
   * - ``test_combine_two_copies``, ``three``, ``four``
     - six tags of RS(64,48) at depth 4 over AWGN at sigma 0.55, 0.65 and
       0.75, and the fraction of words that fail alone in some copy but are
       OK combined, logged as ``COMBINE_RESCUE``
   * - ``test_late_duplicate_mismatch``
     - a copy after the release, a copy 0 in the table and after 16 further
       releases, copy 1 before copy 0, duplicates, a profile mismatch, the
       duplicate judged before the profile, copy 3 without LAST_COPY
   * - ``test_eviction_five_tags``
     - five tags interleaved, two evictions, a late copy of an evicted tag
   * - ``test_residency_timeout``
     - ``COMB_TIMEOUT`` 3,000: one copy and two copies timed out, a slot
       completed in time, then the timeout off for three times the limit
   * - ``test_sum_range``
     - four copies of +31 and -32, corrections at reliabilities 124 and
       128 against ``SCREEN_THR`` 124, 125, 128 and 129
   * - ``test_parity_slot``, ``test_parity_slot_incomplete``
     - a flipped parity bit in a slot word before copy 1 is added, for a
       complete and an incomplete codeword, and ``PARITY_ERRORS`` = 2
   * - ``test_reset_with_slots_resident``
     - reset while copies of resident tags arrive, then a copy of a
       resident tag (late) and a copy 0 of a released tag (opens) offered
       with an APB access and an encoder message from the first cycle
   * - ``test_copies_line_rate``
     - RS(255,223) at depth 8 back to back: two, three and four copies with
       single copies between them, a timeout and an eviction, and the input
       accept fraction logged as ``COMBINE_LINE_RATE`` (at least 98%)
   * - ``test_recommit_between_copies``
     - recommits between copies with another n and depth, field polynomial,
       FCR, k or depth alone, each dropping the later copy as a mismatch
       (also with LAST_COPY and as copy 3), a recommit with equal values that
       adds, a return to copy 0's values that adds again, a duplicate number
       judged before the snapshot, a recommit while copy 0 streams in and
       one that holds the SOF of copy 1
   * - ``test_recommit_soft_fields_between_copies``
     - recommits that change only BUDGET, MAX_LIST, STOP_RULE or OVERLOAD
   * - ``test_recommit_random_copies``
     - 90 frames of up to six open tags on two profile indices, with
       duplicates, evictions, copies on the other index and recommits of
       either index with equal or other values between them
   * - ``test_parity_frame_buffer_and_slot_same_cycle``
     - every pair word of a slot and every beat of the copy added to it
       flipped, so the frame buffer and the slot reader fail in the same
       cycles, and PARITY_ERRORS counts two for each of the 256 beats and
       128 pair words
   * - ``test_parity_two_slot_readers_same_cycle``
     - half the pair words of two slots flipped, one replayed by its timeout
       while copy 1 of the other is added, with at least 64 cycles in which
       both readers run, taken from the retention store writes of the
       replayed words and the slot write-backs of the add, in three runs a
       cycle apart

The parity tests take the slot RAM paths and layout from the combining
store's section of ``design.rst``, wait until one of the four slots holds the
planted sums of copy 0 at the symbol's pair word and half, and flip the
word's parity bit (bit 130).

The random runs of ``dv/top_random`` send 20% of their tags in the mixed
test, and some of the fault items, as two to four copies with duplicates,
early, short and late copies. They may recommit a profile that copies use, but the
copies of a tag are queued together and a recommit waits for a short input
queue, so it seldom falls between two copies (no copy was dropped as a
mismatch with seed 3, two with seed 1). The recommit tests above cover that
case.

``make test SUITE=top_combine`` prints these figures on the simulator with
seed 1:

.. list-table::
   :header-rows: 1

   * - figure
     - target
     - measured
   * - input cycles that accept a beat, ``COMBINE_LINE_RATE``
     - at least 98%
     - 100% (51,000 beats in 51,000 cycles)
   * - words failing alone in some copy that are OK combined,
       ``COMBINE_RESCUE``
     - none set
     - 24 of 24 at two, three and four copies
   * - first data write of a timed-out slot after copy 0 closed, at
       ``COMB_TIMEOUT`` 3,000
     - over 3,000 and at most 3,696
     - 3,113 and 3,098 cycles

The model's own deadline is not compared with the block's, since the tests
keep every timeout far from other events. A model deadline moved by 400
cycles still passes ``test_residency_timeout``, and only the two bounds
above check the block's release time.

Extrinsic output
----------------

The extrinsic output is checked at three levels. The datapath has a unit
suite of its own, ``ext``, which compares every output byte with the
model's reference (see ``design.rst``, Extrinsic datapath). The unit suites
of the units that place it were extended: ``correct`` (``test_ext_values``,
``test_ext_backpressure``, ``test_ext_parity``, ``test_ext_throughput``),
``engine`` (``test_ext_cases``, ``test_ext_mixed``, and ``test_ext_parity``
in ``engine_faults``, with ``test_rs255_cycles`` run with the extrinsic
output on), ``factor`` (``test_select_ext``), ``rob`` and ``rob_ext`` (ten
``test_ext_*`` tests of the queues, the issue order, the window, bus errors,
parity and a line-rate mix, all but ``test_ext_class_order`` in ``rob_ext``) and
``regs`` (``test_extrinsic_registers``, ``test_pext_commit``,
``test_pext_staging_during_compile``). Each of them takes its expected
values from ``dv/model/extrinsic.py``. The top level has the functional
suites ``top_ext`` and ``top_ext_random`` and the fault suite
``top_ext_faults``.

Model and bench
~~~~~~~~~~~~~~~

The model computes every extrinsic value from the specification alone, in
``dv/model/extrinsic.py``. ``extrinsic_symbol`` takes one position as the
datapath sees it (the eight LLR sums, the candidates' symbols, valid bits
and metrics, the index of d and BETA), and ``extrinsic_word`` takes a whole
word, the released word d and the other words of C, and works out M itself.
The two are written independently (a loop per bit and an array form), and
the model's tests check that they agree on random words. ``competition``
counts, over the candidate set of ``extrinsic_word``, the words other than
d and the bits whose value came from D = 0, for the cover points. The same
file gives the slot layout (``slot_bytes``, ``slot_values``) and the bursts
a word must write (``bursts``: address, ``awlen`` and the strobes of every
chunk).

``TopModel`` takes EXT_EN and BETA from PEXT with the other profile fields,
so a frame snapshots them at SOF and a change of either alone is another
snapshot for combining. EXT_VALID (record bit 71) follows STATUS through
every outcome the model knows. ``TopModel.extrinsic(word, record)`` gives the
expected slot of a word with EXT_VALID 1. On the hard path C is {d} with d
the corrected word. On the soft path d is ``SoftResult.word`` and the other
members of C are the kept candidates of the last pass
(``SoftResult.trace[-1].candidates``), whether that pass was computed or
reused. ``TopModel.hard_extrinsic(word)`` gives the hard path's speculative
write of any word, from the word the correction stream sends.

The bench programs PEXT only when a profile's value differs from what it
last wrote, and writes ``EXT_BASE`` when a profile has EXT_EN, so the
release 1.0 tests run unchanged with EXT_EN 0. The memory model keeps the
extrinsic region by slot index, filled with 0x80 at the start, because the
block never writes -128 and a byte left at 0x80 was therefore missed. Each
burst in the region is matched to the oldest word without a record whose
slot it addresses, and we check:

* the word's profile has EXT_EN, and the burst lies in the CONS_IDX window,
* the address is chunk c of the slot with c below ceil(ceil(n/2)/8), the
  beat count is that chunk's (8 at most), and every ``wstrb`` is 16'hFFFF
  except 16'h00FF on the last beat of an odd n,
* at the record, every extrinsic write of the word was answered before the
  record was issued,
* a word that is not ABORTED, poisoned or failed by a bus error has exactly
  one whole write from the hard path, equal to the model's hard values, and
  an OK soft word has a second whole write from the engine whose chunks are
  all issued after the hard path's,
* for EXT_VALID 1, the last write and the slot as software reads it equal
  the model, byte for byte.

``finish`` fails when fewer slots were checked than records arrived with
EXT_VALID set, so a path that skips the comparison cannot pass.

The suites ``top_ext`` and ``top_ext_random`` (``make test SUITE=top_ext``)
drive the extrinsic cases, the three random tests in the second. Its soft-path words are chosen before the run by the models alone:
``dv/top_ext/ext_stimulus.py`` draws words between two codewords at
distance n - k + 1 and faded words from fixed seeds, runs the hard decoder
and the soft pass on them, and keeps those that reach each list size under
each stopping rule, a reused pass, a rule-B word released from an earlier
pass, a competitor more than 127 above d, sums of -128 and +124 on
competing bits (four copies), and a tie, which it makes by moving LLR
magnitudes until the nearest competitor's metric equals d's. Each test then
checks that its stimulus really reached those cases.

.. list-table::
   :header-rows: 1

   * - test
     - cases
   * - ``test_ext_hard_beta_and_shapes``
     - hard-final words at BETA 0, 1, 37, 64 and 127, n = 7, 24, 33, 41, 64
       and 255, words past t (FAILED), two profiles without EXT_EN in the
       stream
   * - ``test_ext_hard_copies_extreme_lambda``
     - two and four copies, sums of -128 and +124 on hard-final words,
       screened words that fail with max list 0
   * - ``test_ext_soft_list_sizes_and_rules``
     - list sizes 1 to 4 under rule A and rule B, reused passes, rule-B
       words released from an earlier pass, C of one and two words, soft
       failures, a soft profile without EXT_EN
   * - ``test_ext_soft_ties_and_far_competitors``
     - D = 0, D above 127, four-copy words with extreme sums on competing
       bits
   * - ``test_ext_soft_competitor_counts``
     - soft words with zero to four competitors in C, RS(16,2) under rule B
   * - ``test_ext_speculative_slot_rewritten``
     - screened escalations and hard failures rescued by an engine (two
       writes, the first checked against the hard values), soft failures
       (one write), n = 41
   * - ``test_ext_ring_wrap_lagging_consumer``
     - N = 64, more than two wraps, a consumer 40 records behind, an
       extrinsic write in the last 8 places of the window
   * - ``test_ext_flush_aborted``
     - a flush inside a frame with hard and soft extrinsic words in flight
   * - ``test_ext_iteration_resent``
     - a combined frame iterated with its own extrinsic: late as copies
       under the old tag, decoded under a new tag and as a single copy, and
       a single-copy frame iterated as copies under its tag
   * - ``test_ext_random_seed_11``, ``_23``, ``_37``
     - random profiles (n mostly 24 to 64, one full length), EXT_EN on about
       two in three, random BETA, single frames and copy sequences

Faults and stress
~~~~~~~~~~~~~~~~~

``dv/top_ext_faults`` runs the extrinsic output through memory faults, bus
errors, a flush, a reset and full-rate input on the ``dv/top`` bench. Every
test ends with the bench's record check, so every record, and every
extrinsic byte of every record with EXT_VALID set, is compared with the
model, and the statistics and ``IRQ_STATUS`` with the model's. The suite's
helper ``ext_faults_bench.py`` keeps its own list of extrinsic bursts by
word. With it a test can answer SLVERR to one chunk of the hard path's
write or of the engine's write, and can count how often each data and
extrinsic byte of a word was written.

The parity tests flip the parity bit of a memory word that only an
extrinsic-enabled word reads, or reads again for its extrinsic:

.. list-table::
   :header-rows: 1

   * - test
     - flip
     - expected
   * - ``test_ext_parity_hard_retention_once``
     - retention store, last symbol of a hard-final word, put back once the
       parity interrupt rises
     - OK, retried, PARITY_ERRORS 1, no data or extrinsic byte written twice
   * - ``test_ext_parity_hard_retention_twice``
     - the same word, left flipped
     - FAILED, path hard, poisoned and retried, PARITY_ERRORS 2 or 3
   * - ``test_ext_parity_hard_buffer_mid_word``
     - hard word buffer, symbol k/2, left flipped
     - OK, retried, PARITY_ERRORS 1, no byte written twice
   * - ``test_ext_parity_soft_retention_in_check``
     - retention store, last symbol, flipped once the word RAM holds the
       released word
     - OK on the soft path, retried, PARITY_ERRORS 1
   * - ``test_ext_parity_soft_competitor_in_check``
     - word RAM, last symbol of every slot that holds a competitor of the
       released word
     - OK on the soft path, retried, PARITY_ERRORS 1
   * - ``test_ext_parity_soft_released_parity_positions``
     - word RAM, symbols k to n - 1 of the released word
     - OK on the soft path, retried, PARITY_ERRORS 1

The soft tests wait until the word RAMs of both engines hold every word of
the model's candidate set at once, which is after the last rebuild and
before the check, and then flip. The flip is put back when the parity
interrupt rises, a few cycles after the read that met it, so that the
restarted word reads clean memory. A word with a competitor comes from a
search of faded RS(24,12) words at list size 2 under rule B, about one in
sixteen of which keeps a second candidate in its last pass. The second
hard test accepts two or three errors because the specification leaves
open whether the second run reads the last symbol once or twice.

The other tests are:

* ``test_ext_flush_under_traffic`` and ``test_ext_reset_under_traffic``:
  a flush in the middle of a frame and a reset mid-cycle, both with hard,
  escalating, odd-n and extrinsic-off profiles in flight. After the reset an
  APB read is set up in the first cycle, EXT_BASE and every PEXT read 0,
  and clean traffic follows both.
* ``test_ext_wready_backpressure`` (wready low at random, 40%, and in eight
  holds of 300 cycles) and ``test_ext_long_write_response`` (every response
  400 cycles late).
* ``test_ext_slverr_ext_burst``: SLVERR on the first and the last chunk of
  hard words, on the engine's second chunk of a rescued word, and on the
  hard path's first chunk of a word that escalates. Each word completes
  FAILED with the bus-error flag and EXT_VALID 0.
* ``test_ext_slverr_then_record_slverr``: SLVERR on an extrinsic chunk of
  word 2 and then on record 5, which halts the output until a flush restarts
  it with record 5.
* ``test_ext_line_rate_255_223_depth8``: eight frames of RS(255,223) at
  depth 8 with EXT_EN set, one word in 16 escalating at list size 1 and
  budget 256. The test asserts an accept fraction of at least 0.98, no cycle
  without a beat after the first frame, and a frame latency (last beat
  accepted to the first W beat of codeword 0) of at most 600 cycles, and
  logs all three on lines that start with ``LINE_RATE_EXT``. It measured an
  accept fraction of 1.0, no cycle without a beat after the first frame and a
  worst frame latency of 589 cycles
  (``make test SUITE=top_ext_faults TESTS=test_ext_line_rate``).

The suite takes about 75 s on one core with the simulator.

The lagging consumer
~~~~~~~~~~~~~~~~~~~~

``top_ext::test_ext_ring_wrap_lagging_consumer`` found a hang when it first
ran. With the consumer 40 records behind on a ring of 64, words past the
consumer window took sequence numbers, their hard-path writes waited on the
window at the head of the DMA's queues, an escalated word's engine writes
waited behind them, and that word's record held ``CONS_IDX`` back. Release
1.0 had the same hang for data alone. Word entry now gives a sequence number
only inside the window (``interface.rst``, Flow control), and the test
passes.

Erasure flags
-------------

The erasure flags are checked against the model at every level that they
touch. The model (``dv/model/hard.py``) decodes errors and erasures exactly
as ``interface.rst`` gives the algorithm, and ``test_model_erasures.py`` in
the ``model`` suite checks it against reedsolo's erasure decoding over random
(e, f) with 2e + f up to n - k on ten shapes, against galois's Lambda times
Gamma, and on the specification's examples, the erasure limit, the screen
and rule A.

The erasure guard (``interface.rst``, Erasure guard) has tests of its own in
``test_model_erasure_guard.py``. Each decoder's result is compared with
reedsolo's errors-and-erasures decoding and with a count of the informative
positions in which the codeword differs from the hard decisions, which must
stay within g = n - k - 2 - f:

.. list-table::
   :header-rows: 1

   * - decoder
     - cases
   * - hard path
     - every f from 1 to n - k - 2 with every e that 2e + f <= n - k allows,
       on RS(40,32), RS(24,12) and RS(60,44): OK exactly when e <= g, else
       FAILED with the hard decisions in the slot. The reported word (f = 6
       on RS(40,32), one weak symbol from c2 = c1 + x) at six seeds: L = 7,
       FAILED, where the decoder without the guard returns c2
   * - soft engine
     - the sent codeword g and g + 1 symbols from the hard decisions at
       f = 1 and 3, and g + 1 at f = 5, on words that the engine without the
       guard releases correctly: released at g, dropped at g + 1, every
       candidate of every pass a codeword within g. At f = 6 (g = 0) the
       reported word leaves no candidate
   * - test-pattern decoder
     - at f = 1 and 3, the pattern that flips the weak bits reaches the sent
       codeword g and g + 1 symbols from h: every pattern is decoded exactly
       when reedsolo decodes it within reach and within g, TP_FOUND counts
       only those, and the record of the list-size-0 route agrees
   * - top model
     - a word at f = n - k - 2 that is not final OK completes FAILED with
       path hard and no ERASE_LIMIT, and is neither escalated nor taken by
       the fallback, on a profile with engines, on one with MAX_LIST 0 and
       TP_ETA 2, and on a bypass profile with TP_ETA 4. A word at f = 5 that
       fails still escalates

The other model tests that decode at f >= 1 follow the guard. Only the
comparison with reedsolo in ``test_model_erasures.py`` turns it off
(``erasure_guard=False``), because it checks the algorithm alone up to f =
n - k. The fallback's pattern decoder calls the hard decoder without the L
bound and applies the distance rule of Decoding of a pattern itself. Rule
A's test runs at f = 3, where the guard leaves room for its two errors.

The unit suites were extended where the RTL changed:

.. list-table::
   :header-rows: 1

   * - suite
     - erasure tests
   * - ``ingest``
     - ``test_erase_flag``, ``test_erase_snapshot_and_copies`` and flags in
       ``test_random_mix`` (zeroing only on ERASE_EN, SOF and ``tlast``
       beats)
   * - ``entry``
     - ``test_erasure_marks``, ``test_erasures_back_to_back`` (mark, f and
       the three counter pulses, cycle by cycle)
   * - ``syndrome``
     - ``test_erasure_points`` and the points checked against galois in
       every test
   * - ``kes``
     - ``test_erasures_every_pair`` (every (e, f) with 2e + f <= 32 at
       n - k = 32 and the pairs at 33 and 34), ``test_erasures_small_odd_n``,
       ``test_erasures_fields``, ``test_erasures_over_nk``,
       ``test_erasures_backpressure``, ``test_erasures_cycles``, against a
       reference written from the specification and reedsolo
   * - ``correct``
     - ``test_erasure_reach``, ``test_erasure_positions``,
       ``test_erasure_screen``, ``test_erasure_parity_retry``,
       ``test_erasure_throughput``, ``test_erasure_latency``
   * - ``factor``, ``engine``
     - ``test_stop_rule_a_erasures``, ``test_erasures_rule_a``,
       ``test_erasures_rs255_cycles``
   * - ``regs``, ``rob``
     - ``test_reject_erase_max``, ``test_erase_registers``,
       ``test_alpha_top``, ``test_erasure_fields``

At the top level the suite ``top_erase`` runs the directed cases and
``top_erase_random`` three seeds of random traffic on seven profiles, about
three in four of them with ERASE_EN, with random lock-loss bursts, flagged
copies and errors up to two past the reach. Every test compares each
record, data slot, extrinsic slot and counter with the model.

* ``test_erase_bursts_depth8``: depth-8 frames with f = 0, 1, ERASE_MAX and
  ERASE_MAX + 1 per word, with 2e + f at n - k and one past it, and one lock
  loss of 8 ERASE_MAX + 1 beats.
* ``test_erase_first_and_last_positions``: the flag on the SOF and ``tlast``
  beats, erasures at stream indices 0 and n - 1, at depths 1 and 8.
* ``test_erase_shapes_and_fcr``: every field and fcr the profiles use, with
  shortened, odd, small and full-length codes.
* ``test_erase_en_off_and_mixed``: profiles with and without ERASE_EN in one
  stream, flagged beats decoded as received without it.
* ``test_erase_combined_copies``: a beat flagged in one copy only (not
  erased) and in every copy (erased), an eviction and timeouts of flagged
  copies.
* ``test_erase_in_lock_zero_llrs``: symbols received in lock with eight zero
  LLRs are erased, with one zero LLR they are not.
* ``test_erase_screen``: planted miscorrections with erasures at f = 0 to 5
  fire the screen, their reliability-0 variants do not, and corrections at
  erased positions alone never fire it at ``SCREEN_THR`` 0. At f = 6 the
  erasure guard refuses the one correction outside the erasures, so both
  variants complete FAILED on the hard path without the screen.
* ``test_erase_soft_rules``: words past the hard decoder's reach with f from
  1 to n - k - 3 under rules A and B at list sizes 1 to 4. At f = 4 and 5 the
  sent codeword lies beyond the engine's erasure guard.
* ``test_erase_extrinsic``: EXT_EN with ERASE_EN on hard and soft words.
* ``test_erase_parity_*``: flips in the hard word buffer of a word with
  erasures (the retry rebuilds the marks), in both memories, and in the
  retention slot of a hard extrinsic word (never read) and of a soft word.
* ``test_erase_flush_mid_burst``, ``test_erase_reset_mid_burst`` (with an
  access in the first cycle after reset) and
  ``test_erase_max_recommit_under_traffic``.
* ``test_erase_line_rate_255_223_depth8`` and its ``_extrinsic`` twin:
  RS(255,223) at depth 8 with ERASE_MAX 30, lock-loss bursts giving 18 words
  30 erasures and 12 words more than 30, one word in 16 escalating at list
  size 1 and cost 256. A word at n - k - 2 never escalates, so a planned
  escalation in a burst of 30 loses the flag on one of its beats and
  escalates at f = 29. Each asserts an accept fraction
  of at least 0.98, no cycle without a beat after the first frame and a
  frame latency of at most 600 cycles, and logs them on lines that start
  with ``LINE_RATE_ERASE``. At seed 1 they measured 1.0, no such cycle, and
  577 and 574 cycles.

The wrong-word suite ``top_soft_wrong_word`` has the X-1 cases and the
erasure guard's in ``test_erase_wrong_word.py``. Besides the bench's
comparison of every record and slot with the model, each test reads the
records and data slots from the bus and fails on a word released OK with
anything but the codeword sent.

.. list-table::
   :header-rows: 1

   * - test
     - words
   * - ``test_erase_wrong_word_within_limit``
     - RS(40,32) at depth 4, rules A and B, f = ERASE_MAX = 6 with zero and
       one unflagged wrong symbol, and f = 7 with zero to two. A word at f =
       6 with one wrong symbol is beyond the guard and completes FAILED on
       the hard path
   * - ``test_erase_wrong_word_two_unflagged``
     - the same profiles, f = 6 with two unflagged wrong symbols, where the
       informative positions keep a distance of 3
   * - ``test_erase_guard_reported_word``
     - the reported input: profile 0 RS(40,32) with poly 0x1D, FCR 1, depth
       1, MAX_LIST 0, TP_ETA 0, ERASE_EN and ERASE_MAX 6, ``SCREEN_THR`` at
       its reset value. Six words, each a frame of 40 beats queued back to
       back, with ERASE on the six beats of E. Each word carries c2 = c1 + x
       at p0 and p1 and c1 elsewhere, all LLR magnitudes 20 to 31 except p2
       (1 to 3), x being the weight-9 codeword found by reedsolo from the
       word that is 0 but at p0, with E, p1 and p2 erased. Every word must
       complete FAILED, path hard, ERASED 6 and no ERASE_LIMIT, unescalated
   * - ``test_erase_guard_engine_beyond_g``
     - four words at f = 1 and 3 on RS(40,32) with MAX_LIST 4 whose sent
       codeword lies g + 1 informative symbols from the hard decisions (as
       single-bit errors of magnitude 1), drawn until the model's engine
       without the guard releases a codeword beyond g. The engine must drop
       it
   * - ``test_erase_guard_fallback_beyond_g``
     - four words at f = 1 and 3 on the list-size-0 route with TP_ETA 4,
       where the pattern that flips the weak bits decodes to the sent
       codeword g + 1 symbols from h. The fallback must drop it and leave it
       out of TP_FOUND

All five pass. Before the block followed the guard they failed: at f = 6 it
corrected one symbol outside the erasures (the reported words completed OK
with 7 corrections and c2's message in the data slot, as reported), and its
engines and fallback released the codewords beyond g. The reported words are
now taken on 240 consecutive cycles and complete FAILED, path hard, ERASED 6,
with the hard decisions in the data slot.

Lock-loss rescue run
~~~~~~~~~~~~~~~~~~~~

``top_soft::test_rescue_rs40_32_lock_loss`` sends the words of use case 1,
with the same seed and noise, on the RS(40,32) profile with ERASE_EN set
and ERASE_MAX 6, and adds lock losses drawn from a seed of their own
(2025), so the AWGN part of every word is that of the plain run. The
bursts come from ``lock_loss`` in ``dv/model/rescue_run.py``:

* Each depth-8 frame (320 beats) loses lock with probability 1/4.
* A lock loss starts at a beat drawn uniformly over the frame and lasts 1
  to 64 beats, uniformly, clipped at the end of the frame.
* Every flagged beat carries random LLRs from -32 to 31, which the block
  replaces by 0.

Over the interleave a burst of B beats gives each word of its frame B div 8
or B div 8 + 1 erasures, so f runs from 1 to 8, and bursts of more than 48
beats put words over ERASE_MAX. Over 4,000 words, 105 of the 500 frames
lose lock, 617 words have f from 1 to 6 and 131 have f of 7 or 8.

The figure is the number of words that the hard path decodes to the
codeword sent with the flags, and that the model's hard decoder fails on
(FAILED, or OK with another word) when the same LLRs are decoded as
received on the profile without ERASE_EN. The test counts the first part
from the block's records (STATUS OK, path hard) and the second from the
model. As in the plain run, the bench compares every record and data slot
with the model, and the test also checks ERASED against the flagged beats
of each word and that the bursts put some words within the limit and some
over it. No target is asserted on the figure, on the rescue of the
escalated words or on wrong words, because the requirements give none for
lock loss and the one-third target belongs to the plain use case.
``make rescue RESCUE_LOCK_LOSS=1`` gives the same figure from the model
alone, together with the hard path's wrong words with and without the
flags and the soft pass's result on the escalated words at list size 4.

.. list-table::
   :header-rows: 1

   * - figure, 4,000 words at 6.2 dB, ERASE_MAX 6
     - model with the erasure guard (``make rescue RESCUE_LOCK_LOSS=1``)
     - model and block before the guard (``make rescue-block
       RESCUE_LOCK_LOSS=1``, 1,495 s)
   * - decoded by the hard path with the flags and not without them
     - 173 (16, 28, 46, 64 and 19 words at f = 2 to 6), none the other way
     - 206 (16, 28, 46, 64 and 52 words at f = 2 to 6)
   * - hard path correct with the flags, without them
     - 3,632 and 3,459
     - 3,665 and 3,459
   * - hard path OK with a wrong word, with the flags and without
     - 0 and 0
     - 6 (all at f = 6) and 0, in the model
   * - escalated with the flags, and not decoded over ERASE_MAX
     - 171 and 131
     - 198 and 131
   * - completed FAILED at f = 6 without escalating
     - 66
     - none
   * - escalated words rescued, and released wrong, at list size 4
     - 64 and 0
     - 103 and 5

With the guard the stream gives no wrong word on either path. It costs 72
correct words (3,696 against 3,768 before): at f = 6 the hard path now
decodes only the words whose informative symbols are all right (19 instead
of 52), 66 words there complete FAILED instead of escalating, and at f = 4
and 5 the engines drop candidates more than 2 and 1 informative symbols
from the hard decisions. Before the guard the six wrong words of the hard
path were all at f = 6, five with two unflagged wrong symbols and one with
three, and the soft pass returned another codeword for five escalated words
at f = 4 (4 and 6 unflagged wrong symbols), 5 (2) and 6 (2 each). Without
the flags the stream gives no wrong word. With ERASE_MAX 4
(``dv/model/rescue_run.py --lock-loss --erase-max 4``, model only) it gives
90 words saved by the flags, 64 of 128 escalated words rescued and no wrong
word, with 323 words over the limit instead of 131.

The block column was measured on the RTL before the guard. ``make
rescue-block RESCUE_LOCK_LOSS=1`` has not been run on the RTL with the
guard. Its first 168 words (``make test SUITE=top_soft``,
``test_rescue_rs40_32_lock_loss``) passed against the model with the guard
on the RTL before it and on the RTL with it, so none of them meets the guard.

Release rules near the erasure limit
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The specification releases a word with f >= 1 only as a codeword that
differs from the hard decisions in at most g = n - k - 2 - f informative
positions, in every decoder (``interface.rst``, Erasure guard). Any other
codeword differs from the one sent in at least n - k + 1 - f informative
positions, so a wrong release needs three unflagged wrong symbols. At f = n -
k - 2 no correction outside the erasures is left, and the word completes
FAILED on the hard path without escalating.

``make erasure-study`` (``dv/model/erasure_release_study.py``, 5.5 minutes on
two processes, outside CI) measures this rule in the model against the rule
of release 1.3, which had no guard, and against variants of that rule that
were not taken. Rule ``base`` decodes with the model as it is. The others run
the model's decoders with ``erasure_guard=False`` and add their own
conditions inside the script. The stimulus sets are:

* S1, the words of ``test_erase_wrong_word_two_unflagged``: RS(40,32),
  ERASE_MAX 6, f = 6 and two more symbols with random LLRs from -32 to 31 and
  no flag, clean LLR magnitude 20 or 31, rules A and B, 2,000 words.
* S2, f = 4 to 6 with zero to two unflagged wrong symbols, 1,000 words a set.
* S3, the 4,000 words of the lock-loss rescue stream (Lock-loss rescue run,
  above).
* S4, 3,200 words of the line-rate frames of ``top_erase`` at RS(255,223),
  ERASE_MAX 30, hard path only, built as ``line_rate_frames`` builds them.

The variants of the release 1.3 rule are:

* A, ``SCREEN_THR`` 8 or 16 instead of its reset value 0x18. At f >= n - k -
  3 the hard path corrects at most one symbol outside the erasures, so a
  screen that fires on any reliable correction there gives the same rows.
* C, a reliability gate at the limit. At f >= n - k - 3 the hard correction
  and every informative position where an engine's winner differs from the
  hard decisions must have a reliability below 16, and ``SCREEN_THR``
  applies as before to every other word.

.. list-table::
   :header-rows: 1

   * - rule
     - S1 wrong OK (hard, soft) of 2,000
     - S2 correct of 1,000, f = 6 with one unflagged, f = 5 with two
     - S3 wrong OK (hard, soft), gained with the flags, correct
     - S4 escalating
   * - specification, erasure guard
     - 0, 0
     - 2, 13
     - 0, 0, 173, 3,696
     - 1 in 16
   * - release 1.3
     - 124, 129
     - 1,000, 673
     - 6, 5, 206, 3,768
     - 1 in 16
   * - A, 16
     - 0, 228
     - 1,000, 673
     - 5, 6, 206, 3,768
     - 1 in 16
   * - A, 8
     - 0, 228
     - 1,000, 673
     - 0, 10, 199, 3,769
     - 1 in 16
   * - C
     - 0, 0
     - 995, 671
     - 5, 5, 206, 3,768
     - 1 in 16

The guard releases no wrong word in any set, and it is the only rule that
does so without a threshold on the LLRs. Its cost is the words that carry
one or two unflagged wrong symbols beside many erasures. At f = 6 a single
one is no longer corrected (2 of 1,000 are right because the random symbol
happened to be), at f = 5 two of them are beyond both the hard path and the
engines, and on the lock-loss stream 72 fewer words are decoded correctly.
S1's release 1.3 wrong words all move one clean symbol, as the distance of 3
forces, and 112 of the 124 on the hard path are more likely than the word
sent, as are 79 of the 129 from the engines. A decoder that weighs the
evidence therefore picks most of them, and only refusing to release helps.
A moves them from the hard path to the engines, which release them anyway.
C clears S1 only because the test's clean symbols sit at 20 or 31, and on
the lock-loss stream, whose wrong words move noise symbols of low
reliability, it keeps 10 of the 11. S4 escalates one word in 16 under every
rule, because the line-rate test places its planned escalations one erasure
under n - k - 2.

Test-pattern fallback
---------------------

The test-pattern fallback (``doc/interface.rst``, Test-pattern fallback) is
checked at three levels. A model written from the specification is checked
against reedsolo. Unit benches drive each stage of ``cbt_tp`` and the whole
decoder, and the units that the fallback changed (scheduler, engine,
registers, correction stream and reorder buffer) gained cases of their own.
Two top-level suites on ``cbt_top`` then run the fallback inside the block.
Every unit suite runs on the simulator and under Verilator. The bound
checkers ``cbt_tp_load_sva``, ``cbt_tp_delta_sva``, ``cbt_tp_patterns_sva``,
``cbt_tp_collect_sva``, ``cbt_tp_release_sva`` and ``cbt_tp_sva`` are
compiled into every bench that holds their module, the top-level suites
included.

Model
~~~~~

``dv/model/test_pattern.py`` decodes one word as the specification says.
``tp_decode`` rebuilds the hard decisions, reliabilities and erasure marks
from the LLR sums, picks the test positions, decodes every pattern with the
model's own errors-and-erasures decoder and returns a ``TpResult`` (TP_FOUND,
the winner, C, the screen's verdict, the slot content and the extrinsic
values). ``tp_record`` turns that into the record of a given route.

Its tests (``dv/model/tests/test_test_pattern.py``) take reedsolo as the
independent reference. They compare every pattern of every word with
reedsolo's errors-and-erasures decoding over nine code shapes with and
without erasures, and the two agree wherever both are defined (1,358
codewords and 5,087 failures at the CI size). Where only reedsolo decodes,
3 times, the word is out of reach by 2e + f <= n - k, because reedsolo
bounds its locator by 2e - f. A further 72 patterns of words with erasures
decode within reach to a codeword more than n - k - 2 - f informative
symbols from h, which the erasure guard drops, and the test checks each of
them against reedsolo's codeword and a distance count. These counts come
from the model suite at the CI size with the erasure guard. The random
words of RS(12,8) with erasures were replaced by words near the decoding
radius, because at n - k = 4 the guard leaves random words almost nothing
to decode. Further cases check the rule that two decoded patterns of a word are equal
exactly when their symbols at the test positions agree (2,054 pairs at the
CI size, the RS(40,36) words with erasures now near the radius, where the
guard leaves them one codeword at most), the test positions against a sorted
reference, the deltas against reedsolo's syndromes, RS(3,1) with eta 3
against a search over all 256 codewords, and the directed cases of the
specification, its 17-error example among them.

The top model places the fallback in the block through five calls in
``top_model.py``:

.. list-table::
   :header-rows: 1

   * - call
     - effect on the model
   * - ``tp_result(word)``
     - the word's ``TpResult``, from its LLR sums, its snapshot's TP_ETA and
       the SCREEN_THR in force when it entered decoding
   * - ``tp_routes(word)``
     - the routes by which the word can reach the fallback under some load,
       empty for TP_ETA 0 and for a word that never escalates
   * - ``mark_test_pattern(word, route)``
     - the fallback produced the result: PATH soft with TP_ROUTE and
       TP_FOUND, the second data write, TP_TAKEN and one outcome counter
   * - ``mark_turned_away(word, bypass)``
     - the fallback queue was full: FAILED with path bypass, or the engine's
       own completion on route 3, and TP_TURNED_AWAY
   * - ``tp_parity_error(word, stage)``
     - a parity error in the load, the collector, the release check or the
       stream, which restarts or poisons the word by the one-retry rule

The model itself sends every escalation of a list-size-0 profile to route 2,
and every engine failure or watchdog abort on a profile with TP_ETA set to
route 3. Route 1 and a full fallback queue depend on load, so the bench
applies them from the record (Top level, below). ``dv/model/tests/test_model_fallback.py`` checks
these calls on words decoded by reedsolo: PTP and rule 9, the record fields,
each route with TP_ETA set and clear, words that never escalate, the screen,
the watchdog hand-over, the extrinsic values of a fallback word, a parity
error in each stage and on a word retried before, a flush, and the counter
addresses.

Unit benches
~~~~~~~~~~~~

The fallback's five benches compare every output of their stages with the
model, and each has cases with back-pressure on its outputs.
The other five suites gained the cases named in the table.

.. list-table::
   :header-rows: 1

   * - suite
     - design
     - what it checks
   * - ``tp_front``
     - ``cbt_tp_load`` and ``cbt_tp_delta``
     - the copy, the test positions (ties, reliability 128, several
       insertion orders), erasure points, deltas in every primitive field
       and several FCRs, RS(3,1), the parity flag and clear in every stage
   * - ``tp_core``
     - the four stages of the decoding core
     - every pattern's roots, TP_FOUND and C with metrics, lowest patterns and
       difference lists, several and no codewords, the 17-error example,
       parity flags, clear, and the cycles on ordinary words and on the
       harshest stimulus (``test_cycles_late_roots``)
   * - ``tp_release``
     - ``cbt_tp_release``
     - release OK with and without extrinsic output, the screen and no
       decoded pattern, erasures, the syndrome re-check against two faults
       that parity cannot see, restart, poison, flush, back-pressure, and the
       take-to-result time
   * - ``tp_smoke``
     - ``cbt_tp``
     - two words through the whole decoder with their copy banks, flushes
       with words in every stage, a waiting restart and a one-cycle flush,
       and the cycles over five codes
   * - ``tp``
     - ``cbt_tp``, written from the specification
     - five codes with eta 1 to 4, erasures, equal reliabilities, repeated
       and missing codewords, the screen, RS(3,1), parity once and twice in
       the load, the copy, the release check and the stream, a request
       already retried, flush at every stage, with a request waiting
       through the flush or withdrawn in its first cycle as the scheduler
       does, and the take and selection times
   * - ``sched``
     - ``cbt_esc_sched``
     - the three routes beside ordinary words, a full fallback queue on
       stall and bypass, TP_ETA 0, the retried flag through a hand-over by
       ask and by watchdog, and a flush with words in both queues
   * - ``engine``
     - a soft engine
     - an ask taken and refused, the retried flag in the ask, no ask from a
       poisoned word, and an abort while the ask waits
   * - ``regs``
     - ``cbt_regs``
     - PTP bit by bit, rule 9 at its bound and one past it, its place last
       in the rule order, TP_ETA through a commit, and the five counters
   * - ``correct``
     - the correction stream
     - ``test_list0_fallback``: on MAX_LIST 0 a hard failure escalates only
       when TP_ETA is set, and poisoned, incomplete and over-ERASE_MAX words
       never do
   * - ``rob``
     - ``cbt_rob``
     - ``test_ext_three_soft_at_once``: both engines and the fallback
       (sources 1 to 3) release extrinsic data in the same cycle beside the
       correction stream at line rate

Top level
~~~~~~~~~

Which decoder ends a word of a profile with TP_ETA set depends on load, so
the bench reconciles the model with each record as it arrives
(``_reconcile_fallback`` in ``dv/top/tb.py``). A record with TP_ROUTE not 0
is taken as a fallback result when its route is one that ``tp_routes``
allows for the word, and route 1 only when the test has admitted a bypass
for that word. The model then applies ``mark_test_pattern`` for that route.
A record with TP_ROUTE 0 for a word that the model had sent to the fallback
means the fallback queue was full, provided the test admits that for the
word. With path bypass the model applies ``mark_turned_away`` as for a
correction-stream request, and with path soft on route 3 it applies the
engine's own completion. Any other record is left to the field-by-field
check, so a route the word cannot take, or a turned-away word on a test
that admits none, fails there. The data writes
are checked against the write sequences of every admitted outcome, and the
slot's last content must equal the model's at the record.

Two helpers in ``dv/top_tp/tp_bench.py`` add checks that do not rest on the
model's route. ``SlotCheck`` decodes every fallback word released OK on an
EXT_EN profile again with ``tp_decode``, from the word's LLR sums and its
profile alone, and compares the extrinsic slot byte for byte and TP_FOUND.
``QueueWatch`` follows the fallback queue's occupancy from the scheduler's
``tp_taken`` pulse and the fallback's start handshake, and fails a word
turned away while the queue held fewer than four words.

.. list-table:: ``make test SUITE=top_tp``
   :header-rows: 1

   * - test
     - what it checks
   * - ``test_list_zero_line_rate``
     - RS(255,223), depth 8, MAX_LIST 0, TP_ETA 4, extrinsic output on, one
       word in four escalating (words 3 and 7 of every frame). Every
       escalated record has TP_ROUTE 2 and path soft, every rescuable word
       completes OK, TP_OK matches, and acceptance, input stalls and frame
       latency meet the line-rate targets
   * - ``test_list_zero_random_placement``
     - the same profile with escalations placed at random, a quarter on
       average. Acceptance and latency are logged as figures
   * - ``test_soft_line_rate_with_fallback``
     - the one-in-16 target at list size 1 and cost 256 with TP_ETA 4
   * - ``test_burst_of_eight``
     - every word of a frame escalating, on a stall and a bypass profile.
       Each escalation goes to the fallback or is turned away (never on the
       stall profile), with TP_TAKEN and TP_TURNED_AWAY to match
   * - ``test_queue_full_bypass``, ``test_queue_full_stall``
     - every word escalating. The queue must fill, on bypass some words are
       turned away, and on stall none is and the hard writes show the
       correction stream waiting
   * - ``test_bypass_route``
     - MAX_LIST 1 with OVERLOAD bypass and the engine queue driven full.
       Fallback records carry route 1 with LIST and PASSES 0, engine records
       route 0, and WORDS_ESCALATED counts the engine records
   * - ``test_fallback_extrinsic``
     - RS(40,38) words chosen for 0 to 5 or more codewords found, one of them
       found by several patterns, each extrinsic slot against ``tp_decode``

``top_tp_faults`` holds the fault, flush and reset cases, each with every
record against the model:

.. list-table:: ``make test SUITE=top_tp_faults``
   :header-rows: 1

   * - test
     - what it checks
   * - ``test_handover_engine_failure``, ``test_handover_watchdog``
     - route 3 after an engine ends a word without a candidate, and after a
       watchdog of 8 cycles aborts every pass (LIST 0, no timeout flag)
   * - ``test_fallback_parity``
     - a copy parity error at the release check restarts a word once, and a
       second one poisons it
   * - ``test_engine_then_fallback_parity``,
       ``test_fallback_parity_engine_route``
     - review case TP-3: a word the engine already retried is poisoned by
       one flip in the fallback's copy, and one not yet retried restarts and
       completes OK with the retried flag
   * - ``test_copy_bank_rule``
     - flips in a bank other than the word's own are never read, before and
       after a restart and after a flush that starts the count at bank 0
   * - ``test_queue_full_stall``, ``test_queue_full_bypass``
     - the queue fills to four words. On stall the correction stream waits
       and nothing is turned away, on bypass only a word that meets four
       words is turned away
   * - ``test_flush_fallback_busy``, ``test_reset_fallback_busy``
     - CTRL.FLUSH and ``rst_n`` while the fallback decodes with words queued.
       Every word completes once and in order, an APB read in the first cycle
       afterwards answers, and later words go through the fallback
   * - ``test_commit_tp_eta``
     - rule 9 at commit for RS(3,1) and RS(33,1) with ERASE_MAX 30, and an
       RS(3,1) word with eta 3 through the fallback
   * - ``test_bypass_route``
     - route 1 on an RS(40,32) profile whose engine queue fills

Parity errors are planted by inverting the parity bit of a copy bank entry
(``flip_tp_copy``), which leaves the data intact. ``test_top_regs`` reads
and writes PTP with the other profile registers and checks the five counters
against the model in ``test_fallback_counters_and_stat_clear``, which also
reads the copy banks back by hierarchy. The random profiles of
``dv/top/random_traffic.py`` get TP_ETA 1 to 4 on half of those with MAX_LIST
0 or the bypass policy and a quarter of the others, drawn from the profile
fields so that the stimulus of every seed stays as it was. Under a halted
output the random tests bound each fallback counter between the counts of
the words with a record and those of every word that could still reach the
fallback.

Timing bound
~~~~~~~~~~~~

The specification bounds the time from the take to the choice of winner by
B + w I, with B = 3n - 2k + ceil(n/8) + 75 + 2^eta T, I = max(2n + 40,
2^eta T) and T = max(n - k + 4, ceil(n/16) + 20), for a word with w words
ahead of it. At RS(255,223) with eta 4 that gives B = 1,002 and I = 576
against the 1,200 and 680 cycles required. This settles the question left
open while only the core existed, whether the bound runs from the take or
from the start of the word's patterns. It runs from the take and grows with
the words ahead.

``cbt_tp_sva`` asserts it (``a_selection_bound``). It starts a counter at
every take, a restart being a take of its own, and stops it at the
collector's offer. Cycles in which the output holds the release stream or a
result are not counted. Its limit is B + w I, where w counts the words that
hold a copy bank and have not left the release stage, and B and I are the
largest among the word and the words ahead. The bound is not checked from
the first cycle of a flush to its clear. The parts of B are held by the
stage checkers: the load and the deltas to exactly n + 5 and n - k + 10
cycles (``a_offer_delay``), and each Chien instance's Forney values to
their deadline (``a_value_time``). The tests assert the specification's
figures on the measured cycles (1,200 from an idle take, 2,400 with one
restart, 680 between takes from the third interval of a burst on).
``tp_smoke`` logs the other shapes, whose B only the checker asserts.

Cover points
~~~~~~~~~~~~

The fallback adds the point ``top.word.tp_route`` to ``dv/top/cover_points.py``,
sampled from every checked record with bins 0 to 3, and bin 9 (rule 9) to
``top.compile.reason``. Route 1 is reached by the two ``test_bypass_route``
tests and the two route 1 tests of ``top_tp_faults``, route 2 by most of
``top_tp`` and by ``test_top_regs``, route 3 by the hand-over, parity and
screen tests of ``top_tp_faults``, and reason 9 by
``test_profile_compile_reject_rules`` and ``test_commit_tp_eta``. The
points of the fallback's own words (route by outcome, eta, TP_FOUND, the
winning pattern and a full queue on each policy) and the tests that hit
them are in Cover points, Test-pattern fallback, near the top of this plan.

``make coverage JOBS=3`` at seed 1 and the CI size, with ``top_tp_faults``
cut to the twelve tests of ``FILTERED``, hit all 186 bins, the 61 bins of
the fallback's points among them. It gave 99.7% of lines (6,341 of 6,362)
and 99.5% of branches (3,122 of 3,139). Its two passes took 409 s and 176 s
of wall time beside other work, and ``top_tp_faults`` took 176 s of the
second, 77 s of it in ``test_bypass_route_outcomes``. With ``COV_ALL=1`` the
left-out suites (``top_tp_targets`` among them) and the other four tests of
``top_tp_faults`` reached no line, branch or bin that the run missed. The
rest filter also drops the three ``top_tp`` tests that share a name with a
test of ``FILTERED``, so ``top_tp`` was run again whole under coverage, and
it reached nothing more either.

Measured figures
~~~~~~~~~~~~~~~~

All at seed 1 and the CI size unless the row says otherwise. The line-rate
shape is RS(255,223), depth 8, with TP_ETA 4.

.. list-table::
   :header-rows: 1

   * - figure
     - required
     - measured
     - make target
   * - take to selection, RS(255,223), eta 4, decoder idle
     - at most 1,200 cycles (B = 1,002)
     - 892 to 927 cycles
     - ``make test SUITE=tp_smoke TESTS=test_cycles``
   * - the same for other shapes, decoder idle
     - at most B
     - RS(40,32) eta 2 138 (B 228), RS(40,32) eta 4 327 (B 504), RS(24,12)
       eta 4 348 (B 478), RS(40,8) eta 4 650 (B 760), RS(3,1) eta 3 126
       (B 251)
     - same
   * - take intervals, seven RS(255,223) words back to back
     - at most 680 cycles from the third interval
     - 261, 261, 295, 629, 521, 549
     - same
   * - take to selection, RS(255,223), eta 4, whole decoder
     - at most 1,200 cycles, 2,400 with one restart
     - 894 to 927, 2,046 to 2,088 with one restart
     - ``make test SUITE=tp TESTS=test_cycles``
   * - take interval, words back to back, whole decoder
     - at most 680 cycles from the third interval
     - 295 to 627
     - ``make test SUITE=tp TESTS=test_cycles_back_to_back``
   * - take interval on the harshest stimulus (16 or 28 roots in the last
       positions of every pattern), chain full
     - at most 680 cycles (I = 576)
     - 544, idle take to selection 938 and 949, ordinary words 295 to 544
     - ``make test SUITE=tp_core TESTS=test_cycles_late_roots``
   * - release stage, take to result, RS(255,223) with EXT_EN
     - below the take interval
     - 523 cycles (2n + 13 without back-pressure)
     - ``make test SUITE=tp_release TESTS=test_timing_rs255``
   * - list size 0, extrinsic output on, one word in four escalating
     - at least 98% acceptance, frame latency at most 600 cycles, every
       escalation through the fallback
     - 100%, 574 cycles, every record TP_ROUTE 2, TP_OK 18 of 24 (72 of 96
       at the full size)
     - ``make test SUITE=top_tp TESTS=test_list_zero_line_rate``
   * - the same with escalations placed at random
     - reported only
     - 4 escalations of 32 words, 100%, 570 cycles worst (30 of 128, 100%,
       579 cycles at the full size)
     - ``make test SUITE=top_tp TESTS=test_list_zero_random_placement``
   * - one word in 16 escalating at list size 1, cost 256
     - at least 98%, no stall, at most 600 cycles
     - 100%, no stall, 570 cycles at both sizes
     - ``make test SUITE=top_tp TESTS=test_soft_line_rate_with_fallback``
   * - bypass route, engine queue driven full (engine, fallback, turned away)
     - a pass for every word that meets the full queue while the fallback has
       room, each word once and in order
     - 13, 15, 4 with 87.5% handled (18, 30, 16 and 75.0% at the full size),
       acceptance 100%
     - ``make test SUITE=top_tp TESTS=test_bypass_route``
   * - fallback queue full on bypass (taken, turned away)
     - turned away only with four words queued
     - 17, 7 (28, 20 at the full size)
     - ``make test SUITE=top_tp TESTS=test_queue_full_bypass``
   * - fallback queue full on stall
     - none turned away
     - all taken, none turned away, acceptance 100% (76.6% at the full
       size, where acceptance is not required)
     - ``make test SUITE=top_tp TESTS=test_queue_full_stall``
   * - extrinsic slots of fallback words
     - every byte equal to ``tp_decode``
     - 17 words released OK and checked, 1 to 5 codewords found, one
       codeword found by 8 patterns
     - ``make test SUITE=top_tp TESTS=test_fallback_extrinsic``
   * - both engines and the fallback releasing extrinsic data at once
     - no source stalled
     - none stalled, at most 22 chunks queued for the correction stream,
       whose queue holds 32, and 10 for each soft source
     - ``make test SUITE=rob TESTS=test_ext_three_soft_at_once``

Full-size figures come from the same targets with ``SIZE=full``.

Weaknesses
~~~~~~~~~~

* One take interval at the start of a burst can exceed I. The decoder holds
  four words, so the fifth take waits for the first word to leave the
  release stage. It measured 629 cycles in ``tp_smoke``, but by the bound it
  could reach about 708 against the 680 required.
* T is derived from the stages' cycle counts and checked by assertions and
  measurements. The bound is not proved. ``doc/formal.rst`` gives its
  bounded check of one word at RS(3,1).
* ``top_tp::test_bypass_route`` does not check that the engine queue was
  full when a word took route 1, and neither do the ``top_tp_faults`` tests
  ``test_bypass_route``, ``test_bypass_route_outcomes`` and
  ``test_bypass_route_flush``. They rely on the bench admitting a bypass for
  every word of a bypass profile.
* Route 3 with a screened winner is reached only after a watchdog
  hand-over, not after an engine that ended without a candidate.
* ``make coverage COV_ALL=1`` filters the rest of the filtered suites by test
  name, so it also skips the three ``top_tp`` tests that share a name with
  tests of ``top_tp_faults`` in the selection (``test_bypass_route``,
  ``test_queue_full_stall`` and ``test_queue_full_bypass``). Those three
  were run alone under Verilator coverage and reached nothing more.
* The queue probes of ``top_tp`` and ``top_tp_faults`` read ports inside the
  block (``u_esc_sched`` and ``u_tp``), so they must follow any change to
  those units.
* The model has no case for a word whose recomputed syndromes fail at the
  top level. Only a fault after the release check can cause one, and only
  ``tp_release::test_recheck`` reaches it.
