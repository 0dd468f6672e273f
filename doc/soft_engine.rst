Soft engine
===========

The soft engine (``cbt_soft_engine``) decodes one escalated word at a time,
and the block holds two of them behind the escalation scheduler. This page
describes its microarchitecture: the reliability front end
(``cbt_rel_frontend``), the counting sort (``cbt_rel_sort``), the
multiplicity assigner (``cbt_mult_assign``), the re-encoder
(``cbt_reencode``), the interpolation engine (``cbt_interp``), the factorizer,
rebuild and selector (``cbt_factor``, ``cbt_rebuild``, ``cbt_select``) and the
engine controller. Every number, order and tie these units produce is fixed by
``soft_pass.rst``, and the units are checked against the step functions of
the model in ``dv/model/soft_pass.py``.

The pass limits are required: one pass at RS(255,223) takes at most 4,000
cycles at list size 1 and cost 256, and at most 12,000 cycles at list size 4
and cost 640, from dispatch to the selection result. The stage budget below
splits them and is a plan, not a requirement.

.. list-table:: Stage budget per pass at RS(255,223)
   :header-rows: 1

   * - stage
     - L = 1, cost 256
     - L = 4, cost 640
   * - front end and sort (first pass only)
     - 700
     - 700
   * - assignment
     - 400
     - 1,500
   * - re-encoding
     - 600
     - 600
   * - interpolation
     - 800
     - 5,500
   * - factorization and selection
     - 1,200
     - 3,000
   * - total (limit)
     - 3,700 (4,000)
     - 11,300 (12,000)

The controller runs the units in this order for a word: the front end reads
the word from the retention store, the sort orders the positions, and the
assigner then runs once per pass with the list size and budget of that pass.
Each unit takes a command and answers with a done or result beat, both
valid/ready with packed structs from ``cbt_soft_pkg``. The results stay in
three engine RAMs, which the later units read by address.

.. list-table:: Engine RAMs
   :header-rows: 1

   * - RAM
     - owner
     - wrapper
     - size
     - address
     - content
   * - position RAM
     - front end
     - ``cbt_ram_sp``
     - 256 x 100 bits
     - stream index s
     - ``rel_entry_t``: four candidates (rank 0 is the hard decision), their
       four 15-bit penalties and the 8-bit normalizer
   * - histogram
     - sort
     - ``cbt_ram_1r1w``
     - 256 x 8 bits
     - normalizer
     - count of the bin, then its next free place in the list
   * - sorted list
     - sort
     - ``cbt_ram_1r1w``
     - 256 x 16 bits
     - sort rank
     - ``list_entry_t``: stream index and normalizer

R is the first k entries of the sorted list, so it needs no storage of its
own. Every RAM keeps the wrappers' parity, and each unit reports a parity
error on any read it asked for (see Parity).


Front end
---------

The front end issues one retention read per cycle for s = 0 to n - 1, and
every symbol then goes through a pipeline of eleven stages with no stall, so
a word of n symbols takes n + 13 cycles from the command to the done beat.
Each stage holds about one 8- to 16-bit add or compare.

.. list-table:: Front end pipeline
   :header-rows: 1

   * - stage
     - work
   * - read
     - retention read of s, data one cycle later
   * - s1
     - LLR sums captured
   * - s2
     - hard decision (sign bits) and the eight magnitudes a_b
   * - s3 to s8
     - six layers of an 8-lane odd-even merge network on the single-bit
       flips, one layer per stage. Beside the first four layers, T(a_b) is
       looked up and summed in a three-level adder tree, and the normalizer
       goes to the sort at s6
   * - s9
     - the two smallest flips are taken, and their magnitudes are added for
       the pair flip
   * - s10
     - rank 3 is chosen between the third single flip and the pair
   * - s11
     - penalties 16 metric + N, then the write into the position RAM

The candidates come from the bits, not from the 256 symbol values. A lane of
the network holds one single-bit flip as the pair (a_b, h XOR 2^b), and lanes
compare as 16-bit numbers, which is exactly the spec's order of metric, then
value. Let b0, b1 and b2 be the three smallest lanes. The ranks are then

* rank 1: the flip of b0,
* rank 2: the flip of b1,
* rank 3: the smaller of the flip of b2 and the flip of both b0 and b1.

Any other flip set is beaten by at least three of these. A set with a bit
outside b0 to b2 is beaten by all three single flips, because adding a bit
never lowers the metric, and adding a bit of magnitude zero (which always
decides 0) only raises the value. Within b0 to b2, the pairs with b2 and the
triple are beaten by the single flips in the same way. A one-off script
compared the rule with the model's search over 20,000 random, narrow and tied
LLR octets and found no difference. That script is not in the repository, and
the testbench compares every candidate of every word it runs.

For the example of the spec (20, -3, 1, -7, 31, 0, -12, 5) the three smallest
lanes are bit 5 (0, 0x6A), bit 2 (1, 0x4E) and bit 1 (3, 0x48). The pair of
bits 5 and 2 is (1, 0x6E), which beats bit 1, so the candidates are 0x4A,
0x6A, 0x4E and 0x6E.


Sort
----

The sort counts the histogram while the front end runs. Every key from the
front end does a read-modify-write of its bin at one key per cycle. The RAM
returns the old word when a bin is read in the cycle it is written, so the
write of the previous cycle is forwarded. A flop per bin marks the bins
written in this word. The first key of a word clears all 256 flags, and an
unmarked bin reads as zero, so the histogram is never cleared in a pass of
its own and the RAM's unwritten contents (and their parity) are never used.
The smallest and largest key of the word are kept as well.

On its command the sort walks only the bins from the smallest to the largest
key and turns each count into the start offset of its bin (an exclusive
prefix sum). The scatter then reads each position's normalizer back from the
position RAM in stream order, reads and increments its bin's offset with the
same forwarding, and writes the position at that offset of the sorted list.
Positions of one key therefore land in stream order, which is the spec's
stable order. The sort takes a few cycles more than the walked bins and n
together.


Multiplicity assignment
-----------------------

The greedy keeps every entry it may take in a sorted queue
(``cbt_mult_queue``) of 139 slots: the four candidates of each of up to 32
open positions and at most 11 R frontier entries. Levels m_R + 1 to m_R + p
cost at least p(p + 1)(p + 2)/6 constraints and K never passes 255, so no
more than 11 levels are present on R at once. Each entry holds its key,
whether it is open, an index and its multiplicity. The index is the level for
an R entry and 4 (rank - k) + candidate rank for an open entry, so the field
{key, open, index} orders the entries exactly by the spec's tie rules. Every
slot compares its entry with the entry offered for insertion, so a pop, an
insert or both take one cycle and the head is always the entry to take next.
The offered entry always comes from one register. The compares are also
registered inside the queue, and the take stage inserts with the compares
of the cycle before, so the late accept decision only steers the slot
multiplexers (see the step below).

R is held as a staircase. For each level h from 1 to 64 a counter holds the
number of R positions at or above h. Because the multiplicities never rise
along the sort order, the R positions at level h are the ranks from c(h + 1)
to c(h) - 1, and the frontier entry of level h is rank c(h + 1). Taking it
increments c(h + 1). The level h + 1 gains a frontier entry when it was empty
before, and level h gets the next rank as its new frontier unless it has just
emptied. m_R rises when the last position at level m_R is taken, that is when
h = m_R and c(h + 1) = k - 1. The open multiplicities are 128 six-bit flops.

A pass runs through these phases:

1. The pass budget C_L is computed with shifts and adds from k, L and B, and
   the R pre-assignment is decided (all of R at multiplicity 1 when
   C_L >= k).
2. The queue is loaded with the R frontier at rank 0 and, for each open rank,
   the four penalties from the position RAM, at four cycles per open
   position.
3. Each greedy step takes three cycles, or four when an R entry leaves a
   successor behind: the head stage reads the head and forms the new cost
   and the entry that goes back with its next key, the prepare stage forms
   the budget test and compares that entry with every slot, and the take
   stage updates the queue and the matrix. The capacity test of both the
   unchanged and the raised m_R is registered in every cycle from the
   prepare stage on, so a limit that arrives while the take stage waits is
   seen one cycle later. The first refusal ends the pass. Loaded entries and
   the R successor are compared in the cycle of their insert.
4. The result beat carries C_L, the cost, m_R, K, the stop cause and the step
   count, and the matrix follows as one row per sort rank.

The capacity test is applied as K <= limit(m_R), which is exact because the
need of the basis plan grows with K when k, L and m_R are fixed. The limit
depends on m_R only through f = min(m_R, L). Elements 0 to f join at K = 0 to
f and take K + 1 coefficients each, and element f + i joins at K = (k - 1) i
and takes k i + K + 1. ``cbt_mult_limit`` finds the largest K with a need of
at most 256 by a binary search over the eight bits of K, in 26 cycles and
without a divider. The assigner runs it for f from the starting m_R up to L
while the queue loads, and a step that needs a limit not yet computed waits
for it. In a one-off script (not in the repository) the closed form matched
the model's ``capacity_limit`` for every k from 1 to 253, every L and every
m_R from 0 to 63, and the model's ``capacity_ok`` agreed with K <= limit for
every K up to 299. The capacity proof of ``doc/formal.rst`` shows that every
limit the search gives fits the memory and that no step of the assigner
passes it, but not that the limit is the largest K that fits.


Interfaces
----------

All three units use ``clk`` and the active-low asynchronous ``rst_n``, which
comes from the reset synchronizer and nothing else. Like every soft unit, they
also take ``clear``, an active-high synchronous input. A cycle with ``clear``
high drops the unit's word, and in the next cycle the unit shows its reset
state and can take a command. A command is taken only while the unit is idle,
and the order of the units is the controller's job. The key stream from the
front end to the sort has no ready, because the histogram takes one key per
cycle.

.. list-table:: ``cbt_rel_frontend``
   :header-rows: 1

   * - port
     - direction
     - meaning
   * - ``ctrl_fe_valid``, ``ctrl_fe_ready``, ``ctrl_fe_cmd``
     - in
     - ``fe_cmd_t``: retention slot and n
   * - ``fe_ret_rd_en``, ``fe_ret_rd_slot``, ``fe_ret_rd_addr``
     - out
     - retention read, one symbol per cycle
   * - ``ret_fe_rd_valid``, ``ret_fe_rd_data``, ``ret_fe_rd_parity_error``
     - in
     - read data one cycle after the read
   * - ``fe_sort_key_valid``, ``fe_sort_key``
     - out
     - ``sort_key_t``: normalizer and a first-of-word flag, in stream order
   * - ``fe_ctrl_valid``, ``fe_ctrl_ready``, ``fe_ctrl_done``
     - out
     - ``fe_done_t``: parity error seen in this word
   * - ``reader_rel_rd_en``, ``reader_rel_rd_addr``
     - in
     - position RAM read by the later units, never while a word is written
   * - ``rel_reader_rd_data``, ``rel_reader_rd_parity_error``
     - out
     - ``rel_entry_t`` one cycle after the read
   * - ``parity_error``
     - out
     - one-cycle pulse per bad retention word
   * - ``clear``
     - in
     - synchronous clear, active high

.. list-table:: ``cbt_rel_sort``
   :header-rows: 1

   * - port
     - direction
     - meaning
   * - ``fe_sort_key_valid``, ``fe_sort_key``
     - in
     - keys from the front end
   * - ``ctrl_sort_valid``, ``ctrl_sort_ready``, ``ctrl_sort_cmd``
     - in
     - ``sort_cmd_t``: n, given after the front end is done
   * - ``sort_rel_rd_en``, ``sort_rel_rd_addr``
     - out
     - position RAM read of the scatter
   * - ``rel_sort_rd_normalizer``, ``rel_sort_rd_parity_error``
     - in
     - normalizer field of the read data
   * - ``sort_ctrl_valid``, ``sort_ctrl_ready``, ``sort_ctrl_done``
     - out
     - ``sort_done_t``: parity error seen in this word
   * - ``reader_list_rd_en``, ``reader_list_rd_addr``
     - in
     - sorted list read by rank
   * - ``list_reader_rd_data``, ``list_reader_rd_parity_error``
     - out
     - ``list_entry_t`` one cycle after the read
   * - ``parity_errors``
     - out
     - 2 bits, the number of bad histogram and position reads of the cycle
   * - ``clear``
     - in
     - synchronous clear, active high

.. list-table:: ``cbt_mult_assign``
   :header-rows: 1

   * - port
     - direction
     - meaning
   * - ``ctrl_assign_valid``, ``ctrl_assign_ready``, ``ctrl_assign_cmd``
     - in
     - ``assign_cmd_t``: n, k, budget B and list size L
   * - ``assign_list_rd_en``, ``assign_list_rd_addr``, ``list_assign_rd_data``,
       ``list_assign_rd_parity_error``
     - out, in
     - sorted list reads
   * - ``assign_rel_rd_en``, ``assign_rel_rd_addr``, ``rel_assign_rd_penalty``,
       ``rel_assign_rd_parity_error``
     - out, in
     - position RAM reads of the open penalties
   * - ``assign_ctrl_valid``, ``assign_ctrl_ready``, ``assign_ctrl_result``
     - out
     - ``assign_result_t``, see below
   * - ``assign_mult_valid``, ``assign_mult_ready``, ``assign_mult_row``
     - out
     - ``mult_row_t``: rank, four multiplicities, last, after the result
   * - ``parity_errors``
     - out
     - 2 bits, the number of bad list and position reads of the cycle
   * - ``clear``
     - in
     - synchronous clear, active high, the last port

.. list-table:: ``assign_result_t``
   :header-rows: 1

   * - field
     - width
     - meaning
   * - ``pass_budget``
     - 11
     - C_L
   * - ``cost``
     - 11
     - cost of the final matrix
   * - ``m_r``
     - 6
     - smallest multiplicity on R
   * - ``constraints``
     - 8
     - K = cost - k m_R (m_R + 1)/2
   * - ``stop_capacity``
     - 1
     - the last refusal was the capacity test (0 for the budget)
   * - ``steps``
     - 11
     - greedy steps taken after the pre-assignment
   * - ``parity_error``
     - 1
     - parity error seen in this pass

A row gives the multiplicities of one sort rank by candidate rank. For an R
rank only the hard decision can be nonzero. The assigner accepts its next
command once the last row has been taken and the limit unit is idle. The
controller pairs a rank with its stream index through the sorted list, and
it can tell a reused pass by comparing the rows of two passes.


Parity
------

Each done or result beat carries a sticky flag of the parity errors seen
since the unit's command (for the sort, since the first key of the word). In
the cycle after a bad read the sort and the assigner give the number of their
memories that returned it on ``parity_errors``, so a bad list read and a bad
position read in the same cycle give 2. The front end reads one memory and
keeps its 1-bit ``parity_error``. The sort ignores parity on bins it has not
written in this word, because it never uses their contents. The engine
restarts on any nonzero count and adds the counts for ``PARITY_ERRORS``.


Cycles
------

The figures are from ``make test SUITE=softfe`` (tests ``test_rs255_223``,
``test_cycle_plan_rs255`` and ``test_n40_cycles``), over the runs at seeds 1
and 2 on Verilator and seeds 1 and 3 on the simulator, with the result ready
held high. A count runs from the cycle a command is taken to
the cycle its done or result beat is valid. The stage budget for
RS(255,223) is 700 cycles for the front end and the sort together, and 400
and 1,500 cycles for the assignment at L = 1 (cost 256) and L = 4 (cost 640).

.. list-table:: Measured cycles per pass step
   :header-rows: 1

   * - code
     - front end
     - sort
     - assignment, L = 1
     - assignment, L = 4
   * - RS(255,223), B = 256 at L = 1 and 640 at L = 4
     - 268
     - 285 to 372
     - 207 to 236
     - 383 to 424
   * - RS(40,32), B = 640
     - 53
     - 71 to 117
     - 147 to 181
     - 147 to 181

The front end and sort together took at most 624 cycles at RS(255,223). The
assignment there spends about 140 cycles on its setup and on loading the 128
open entries, then about three cycles per step. The passes at L = 2 to 4 end
at the same capacity limit (K = 127, cost 350), so their cycles match. The row readout (n cycles plus
the level walk) is not in these counts.


Verification
------------

The suite ``dv/unit/softfe`` runs the three units in one testbench
(``tb_softfe``) with a single-port RAM standing in for the retention slot. For
each word the test compares the position RAM, the sorted list and, for every
pass, the result beat and every row with ``reliabilities``,
``sort_positions``, ``pass_budget`` and ``assign`` of the model, under random
backpressure on every done, result and row beat. The words are random at n =
24 to 64 in four LLR styles, RS(255,223) and RS(40,32) words, words of equal
reliabilities, codewords with a few weak positions, k = 1 with n = 2t + 1,
and budgets of 0, below, at and above k and 2,047 at every list size. A
further test flips a parity bit in the retention stand-in and in the position
RAM. ``test_clear`` pulses the assigner's ``clear`` during the load, early and
late greedy steps, a waiting result and the rows of an RS(255,223) word, and
checks that the assigner is idle one cycle later, offers nothing and reads no
RAM for 40 cycles, and that the next two passes match the model.
``test_clear_waiting_offer`` does the same on RS(40,32) with the clear timed
as the engine's flop drives it, from one rising edge to the next, while the
result or a row waits untaken. That clear withdraws the offer.

The bound checkers hold the handshake rules and, for the assigner, that the
cost never exceeds C_L and that the need of the spec's basis plan for the
current m_R and K never exceeds 256, computed from the basis table itself
rather than from the limit unit. They also check the staircase, m_R, the
queue room and the key count per word, and that an insert on the queue's
registered compares finds the queue and the offered entry as they were one
cycle before.


Not built
---------

* The double buffering that would let the front end of one word run under
  the passes of another.
* An inverse map from stream index to sort rank, which the later units may
  want for R membership by position.


Re-encoder
----------

The re-encoder (``cbt_reencode``) runs once per word after the sort. It turns
the hard syndromes and the sorted list into the values that every pass of the
word shares: psi, the column factors F_l and F_e, the transformed points
y'_{e,c} of the open candidates. The results stay in a RAM of its own, read
by sort rank.

We never form Gamma'. With F_e from the spec, Gamma'(x_e^-1) equals
x_e^(2 - (n - k) - fcr) F_e, so the spec's Forney value becomes

.. code-block:: text

   psi_e = h_e + Omega_rev(x_e) / F_e,   Omega_rev(x) = x^(n-k-1) Omega(1/x)

and a single inverse of F_e per open position is all the division the unit
needs.

The unit works in three walks over the sorted list:

1. Open walk. Ranks k to n - 1 are read from the sorted list. Each position s
   goes through a 12-stage pipeline that forms d = n - 1 - s and d fcr (an
   8 x 8 integer product folded mod 255), then x = alpha^d and x^fcr by square
   and multiply, one exponent bit per stage. The constants alpha^(2^b) are
   squared up in the nine setup cycles after the command. Every x_e is stored
   by open index (rank - k) and folded into Omega, which starts as S(x) and is
   multiplied by (1 + x_e x) mod x^(n-k) in one cycle.
2. Factor walk. Every rank from 0 to n - 1 goes through the same pipeline and
   then through the chain (``cbt_reencode_chain``) of 32 stages. Stage j
   multiplies by (x + x_j) for open index j, or by 1 when x_j is the
   position's own x or j >= n - k. The product starts at x^fcr, so each rank
   leaves the chain with F_l or F_e. An R rank reads its hard decision from the
   position RAM and is written to the result RAM, and an open F_e goes into the
   pipelined inverter.
3. Horner walk. After the factor walk has drained, the open positions go down
   the chain once more, and stage j now adds Omega coefficient j. Omega is kept
   right-aligned (S_i starts at stage 32 - (n - k) + i), so the same 32 stages
   evaluate Omega_rev for every n - k. Behind the tail the unit reads the
   candidates, multiplies by the inverse of F_e for psi_e and then forms the
   four points (cand_c + psi_e) F_e.

The Omega step borrows the chain's multipliers. This is safe because the open
walk leaves the chain empty, and the first entry of the factor walk reaches
stage 0 one cycle after the last Omega step.

.. list-table:: ``cbt_reencode``
   :header-rows: 1

   * - port
     - direction
     - meaning
   * - ``ctrl_reenc_valid``, ``ctrl_reenc_ready``, ``ctrl_reenc_cmd``
     - in
     - ``reenc_cmd_t``, taken while the unit is idle
   * - ``reenc_list_rd_en``, ``reenc_list_rd_addr``, ``list_reenc_rd_position``,
       ``list_reenc_rd_parity_error``
     - out, in
     - sorted list reads by rank, position field of the data
   * - ``reenc_rel_rd_en``, ``reenc_rel_rd_addr``, ``rel_reenc_rd_cand``,
       ``rel_reenc_rd_parity_error``
     - out, in
     - position RAM reads by stream index, candidate field of the data
   * - ``reenc_ctrl_valid``, ``reenc_ctrl_ready``, ``reenc_ctrl_done``
     - out
     - ``reenc_done_t``
   * - ``reader_reenc_rd_en``, ``reader_reenc_rd_addr``
     - in
     - result RAM read by sort rank, only between words
   * - ``reenc_reader_rd_data``, ``reenc_reader_rd_parity_error``
     - out
     - ``reenc_entry_t`` one cycle after the read
   * - ``parity_errors``
     - out
     - 2 bits, the number of bad list and position reads of the cycle
   * - ``clear``
     - in
     - synchronous clear, active high

.. list-table:: ``reenc_cmd_t`` and ``reenc_done_t``
   :header-rows: 1

   * - field
     - width
     - meaning
   * - ``red``
     - 7 x 8
     - reduction constants of the field, as in the profile snapshot
   * - ``fcr``
     - 8
     - first consecutive root (255 acts as 0)
   * - ``n``, ``k``
     - 8 each
     - code
   * - ``syndromes``
     - 32 x 8
     - hard syndromes, element i is S_i, elements from n - k on are ignored
   * - ``parity_error``
     - 1
     - done beat: parity error on a list or position read of this word

.. list-table:: Re-encoder RAM
   :header-rows: 1

   * - RAM
     - wrapper
     - size
     - address
     - content
   * - result RAM
     - ``cbt_ram_sp``
     - 256 x 64 bits
     - sort rank
     - ``reenc_entry_t``: stream index, x = alpha^d, factor (F_l for R ranks,
       F_e for open ranks), psi, and the four points by candidate rank (zero
       for R ranks)

The result RAM has a single port so that its 256 words map to an SRAM macro.
A write wins over a read in the same cycle, so the interpolation engine and
the rebuild read it only after the done beat. The checker holds the reader to
that. The interpolation engine builds the elements above m_R from the k roots
x_l that it reads here, so the unit does not form v(x).

For example, at RS(40,32) with rank 35 holding stream index 12, the entry at
address 35 carries position 12, x = alpha^27, F_e, psi_12 and the four points
of position 12, and the R entries at addresses 0 to 31 carry F_l and the hard
decision as psi.

Re-encoder cycles
~~~~~~~~~~~~~~~~~

The figures come from ``make test SUITE=reenc`` (tests ``test_rs255_223`` and
``test_n40_cycles``) at seeds 1 and 3 on the simulator and seeds 1 and 2 on
Verilator, counted from the cycle the command is taken to the first cycle of
the done beat. The plan for RS(255,223) is 600 cycles.

.. list-table:: Measured re-encoding cycles
   :header-rows: 1

   * - code
     - cycles
   * - RS(255,223)
     - 410
   * - RS(40,32)
     - 147

Both are n + 2(n - k) + 91: nine setup cycles, the two list walks, the
pipeline and chain drain and the Horner walk with its tail.

A trial synthesis of the unit alone with the block's constraints
(``make synth SYNTH_TOP=cbt_reencode SYNTH_FILELIST=rtl/cbt_soft_units.f
SYNTH_SDC=syn/cbt_top.sdc``) met the 3,125 ps clock with 623 ps of slack and
about 150 ps by the layout estimate, in 52,560 cells with 6,997 flops. The
worst path runs from k through the open index and the F_e select into the
point multiply and the result RAM's write data. That run still had the v(x)
datapath (86 multipliers and a 256 x 8 RAM), which has since been removed, and
it has not been repeated.

Re-encoder verification
~~~~~~~~~~~~~~~~~~~~~~~

The suite ``dv/unit/reenc`` writes the position RAM and the sorted list of its
testbench (``tb_reenc``) from the model's ``reliabilities`` and
``sort_positions``, runs the unit and compares every entry of the result RAM
with ``reencode`` (psi, both factors, R and open positions and the points).
The words are random at n = 24 to 64 over 16 field polynomials and fcr 0, 1,
120 and random, RS(255,223), RS(40,32), k = 1 with n = 2t + 1, codewords,
and small k with passes that end at m_R of 0 to 3, under random backpressure
on the done beat. A further test flips a bit in the ``mem`` array of the
result RAM, the sorted list and the position RAM. ``test_parity_count_per_read``
logs the reads of a clean word, flips one list word and one position word
that the word reads, and expects in every cycle a count equal to the number of
flipped words read two cycles before. The unit reads the two memories in
different cycles, so its count never passes 1 in that test.

The checker (``cbt_reencode_sva``) holds the handshakes, the quiet reset, that
the Omega step finds the chain empty, that every factor entry sees all open
x_e, that psi never waits for a missing inverse, the write range and count and
the parity count of every cycle.


Interpolation engine
--------------------

The interpolation engine (``cbt_interp``, with ``cbt_interp_weight`` and the
package ``cbt_interp_pkg``) runs Koetter's update of the spec over the
constraints of one pass and leaves the basis in five flop memories of 256
coefficients, one per element g_0 to g_4. Each memory is read and written 32
coefficients (a chunk) at a time, and each element has its own 32 GF
multipliers, which serve both the discrepancy sweep and the update sweep.
The elements that the plan does not instantiate take no part in any sweep,
in the pivot choice or in the final choice.

Every element uses the spec's layout. Component j takes b_j + K + 1
coefficients if element j is instantiated and none otherwise, and the
components follow each other in j order from coefficient 0, so the x^i
coefficient of component j is at place offset_j + i. For RS(255,223) at
L = 1 with m_R = 1 and K = 32, components 0 and 1 take 33 places each and
component 1 starts at place 33. Places above the last component stay zero,
and both sweeps stop at the last chunk that the layout uses (chunk 2 in the
example).

A pass goes as follows:

1. The command gives the field, k, m_R, L, K, the instantiated elements and
   the item counts. The engine forms b_j, the initial weighted degrees and
   the layout in two cycles and then writes every memory in one cycle, with
   a 1 at place offset_j of element j.
2. When an element above m_R is instantiated, the k roots of v (the x_l of
   the R positions, in any order) come first. Each root multiplies element j
   by (x + x_l) in j - m_R sweeps, so element j ends as v^(j - m_R) z^j.
   Otherwise no roots are sent.
3. Each constraint then takes a discrepancy sweep, the pivot choice, the
   inverse of the pivot's discrepancy from ``cbt_gf_inv``, the factors
   Delta_j / Delta_p and an update sweep. The update writes
   g_j + (Delta_j / Delta_p) g_p into the live elements and (x + x_a) g_p into
   the pivot, and the pivot's weighted degree rises by one. A constraint
   whose discrepancies are all zero ends after its discrepancy sweep.
4. The engine reports the element of smallest weighted degree (lower index
   on ties) with the layout, and the memories stay readable until the next
   command.

The weight unit holds the next item and prepares its powers while the
engine still works on the previous one, so the setup is hidden behind the
inverter. The weight of place p in component j is C(i, r) C(j, s) x^i y^(j-s)
with i = p - offset_j. We leave out the factor x^-r of the Hasse derivative,
because it is common to all elements of one constraint and cancels in every
ratio Delta_j / Delta_p, so the polynomials are exactly the spec's. For a
component constraint the y part is 1 on component s and 0 elsewhere. The unit
builds x^0 to x^31 and (x^32)^a for a = 0 to 7 by doubling, in eight cycles
for each new x, and starts component j at x^-offset_j, which is
(x^32)^a x^b with 32a + b = 255 - offset_j because x^255 = 1. Each chunk
then multiplies the per-component start by x^32. An item at the same x as
the previous one (the usual case within a position) reuses the powers and
needs three cycles of setup.

We check the spec's capacity on the fly. Before the pivot shift, the top
place of every component must be zero, and the bound checker asserts this
on every shift, for roots as well as constraints.

.. list-table:: ``cbt_interp`` ports
   :header-rows: 1

   * - port
     - direction
     - meaning
   * - ``ctrl_interp_valid``, ``ctrl_interp_ready``, ``ctrl_interp_cmd``
     - in
     - ``interp_cmd_t``, taken only while the engine is idle
   * - ``ctrl_interp_item_valid``, ``ctrl_interp_item_ready``,
       ``ctrl_interp_item``
     - in
     - ``interp_item_t``: the roots, then the constraints in the spec's issue
       order
   * - ``interp_ctrl_valid``, ``interp_ctrl_ready``, ``interp_ctrl_result``
     - out
     - ``interp_result_t`` after the last item
   * - ``fact_interp_rd_en``, ``fact_interp_rd_element``,
       ``fact_interp_rd_chunk``
     - in
     - read of one chunk of one element, while idle or while the result
       waits
   * - ``interp_fact_rd_data``
     - out
     - ``chunk_t``, 32 coefficients one cycle after the read, place
       32 chunk + lane in lane
   * - ``clear``
     - in
     - synchronous clear, active high

.. list-table:: ``interp_cmd_t``
   :header-rows: 1

   * - field
     - width
     - meaning
   * - ``poly``
     - 8
     - field polynomial without its x^8 term
   * - ``k``
     - 8
     - size of R
   * - ``m_r``
     - 6
     - smallest multiplicity on R
   * - ``list_size``
     - 3
     - L, the highest z power
   * - ``constraints``
     - 8
     - K of the assignment, which sets the layout
   * - ``instantiated``
     - 5
     - the elements of the spec's basis plan, bit j for g_j
   * - ``roots``
     - 8
     - k when an element above m_R is instantiated, else 0
   * - ``issued``
     - 8
     - number of constraint items, at most K

.. list-table:: ``interp_item_t``
   :header-rows: 1

   * - field
     - width
     - meaning
   * - ``kind``
     - 2
     - root, point or component
   * - ``x``
     - 8
     - x_l of a root, or the x of the position
   * - ``y``
     - 8
     - transformed y' of a point (unused otherwise)
   * - ``r``
     - 6
     - x order of the Hasse derivative or of the component condition
   * - ``s``
     - 3
     - z order of a point, or the component index j

.. list-table:: ``interp_result_t``
   :header-rows: 1

   * - field
     - width
     - meaning
   * - ``chosen``
     - 3
     - index of the element the factorizer takes
   * - ``weighted_degree``
     - 5 x 11
     - final (1, -1) weighted degree of each element, signed
   * - ``offset``, ``length``
     - 5 x 9 each
     - layout of component j
   * - ``pivots``
     - 8
     - constraints that had a nonzero discrepancy

The figures below are from ``make test SUITE=interp`` and ``make test
SUITE=interp SIM=verilator`` at seeds 1 and 2 (tests ``test_rs255_223`` and
``test_n40_cycles``), where both simulators gave the same counts. A count
runs from the cycle the command is taken to the cycle the result is valid,
with the items always offered. A constraint with a pivot takes about
17 + 2c cycles for a layout of c chunks, and one without a pivot about
4 + c. The spread at RS(40,32) and L = 1 comes from the number of
constraints issued. The stage budget is 800 cycles at L = 1 (cost 256) and 5,500
cycles at L = 4 (cost 640) for RS(255,223).

.. list-table:: Measured interpolation cycles
   :header-rows: 1

   * - code and pass
     - K, constraints issued
     - elements
     - cycles
     - cycles per constraint
   * - RS(255,223), L = 1, B = 256
     - 32, 32
     - g_0, g_1
     - 753
     - 23.5
   * - RS(255,223), L = 4, B = 640
     - 126, 126
     - g_0, g_1
     - 4,175
     - 33.1
   * - RS(40,32), L = 1, B = 640
     - 59 to 60, 50 to 60
     - g_0, g_1
     - 1,267 to 1,517
     - 25.3
   * - RS(40,32), L = 2, B = 640
     - 71 to 73, 69 to 71
     - g_0 to g_2
     - 2,646 to 2,712
     - 38.2 to 38.3
   * - RS(40,32), L = 3 and 4, B = 640
     - 59 to 60, 58 to 60
     - g_0 to g_2
     - 2,135 to 2,197
     - 36.6 to 36.8

At RS(40,32) and L = 2 the element g_2 = v z^2 needs the 32 roots of v
first. A root takes one sweep of the eight chunks plus the fetch, about 12
cycles, so the roots account for roughly 380 of the cycles. Passes outside the plan can take
longer. At RS(255,223) with a budget of 222 and no R pre-assignment, g_0 alone
took 188 constraints in 5,845 cycles (``test_rs255_budgets``). The RS(255,223) words in the test
stopped at K = 126 (cost 349) at L = 4, one step below the capacity limit of
127, because the refused step would have raised an R position by two.

The suite ``dv/unit/interp`` (testbench ``tb_interp``) builds each pass with
the model's ``reliabilities``, ``sort_positions``, ``reencode``, ``assign``,
``basis_plan`` and ``constraint_list``, runs it through the engine and
compares the chosen element, the pivot count, the weighted degree and layout
of every instantiated element and all 256 places of every instantiated
memory with ``interpolate``. The item stream and the result see random
backpressure. ``test_random_short`` draws 40 passes at n = 24 to 64 with
every list size, random budgets, the 16 primitive field polynomials and fcr
0 to 3. ``test_plan_corners`` draws passes until it has met m_R = 0, 1 and
2, both constraint kinds, roots of v (also at m_R = 1), elements g_3 and
g_4, a pass without constraints and k = 1, and fails if one never came.
``test_rs255_223`` runs two RS(255,223) words at the two planned points and
fails above the plan, and ``test_n40_cycles`` runs two RS(40,32) words at
every list size. ``test_rs255_budgets`` covers RS(255,223) with g_0 alone (m_R = 0) and
budgets at k and at 2,047. As a check of the checks, a planted fault in the
pivot tie-break (lower index losing ties) made ``test_random_short`` fail. At
seed 2 ``test_plan_corners`` found a hazard in the first version, where a
layout of one chunk read that chunk in the cycle the previous root sweep wrote
it. The engine now waits a cycle there, and the test always draws that case.

The bound checker (``rtl/sva/cbt_interp_sva.sv``) holds the result
handshake, the idle state after reset, reads only while idle or done, the
command's plan and capacity against the spec's basis table, the item order
(roots first), a live pivot and no overflow of any component.

A trial synthesis of the engine alone at the slow corner met the 3,125 ps
clock with 63 ps of slack before layout, at 16,399 flops and 15,318 um^2.
It was run as ``make synth SYNTH_TOP=cbt_interp SYNTH_SDC=syn/cbt_top.sdc
SYNTH_DEFINES=`` with a file list of the suite's RTL sources. The worst path
runs from the weighted degrees through the pivot choice to the register that
feeds the inverter.

Not built yet:

* An overlap of the update sweep with the next discrepancy sweep, which
  would bring a constraint with a pivot close to 14 + c cycles but needs a
  second multiplier array per element.


Factorizer and selector
-----------------------

The factorizer (``cbt_factor``) takes the chosen interpolation element and
returns the Roth-Ruckenstein series of the pass in lexicographic order. The
selector (``cbt_select``) rebuilds every series into a candidate word with
``cbt_rebuild``, picks the winner of the pass, keeps the running best over the
passes and applies the stopping rule. When the word is released it streams
the best word, or the hard decisions, to the output DMA. Both units use the
structs of ``cbt_factor_pkg`` and are not wired into ``cbt_top`` yet.

Factorizer walk
~~~~~~~~~~~~~~~

The interpolation engine is read through a port that returns one component
and one block of 32 coefficients a cycle after the request. The factorizer
first scans from the top block down to find the x-degree D, then loads the
top columns of Q_rev into the root bank of its node memory. Column c of
Q_rev is coefficient D - c. A root of multiplicity r strips at most r powers
of u, and r never exceeds the z-degree, so a node at depth l needs only
1 + z (n - k - l) columns, where z is the highest instantiated element given
in the command. At RS(255,223) that is 33 columns at the root, and never more
than 129.

The node memory is one ``cbt_ram_1r1w`` per z power, each with three banks of
129 columns: the root bank and a ping-pong pair for the walk. A shift by gamma
reads one column of every row per cycle and writes T_s = sum over j of
C(j, s) gamma^(j-s) p_j into the child bank. Only six of the binomials for
z-degree four are odd, so a column needs six multipliers, and the pipeline is
read, multiply and sum. The u^s factor and the strip are not applied to the
data. Instead, row s of the child is read at column c + m - s, and a place
below zero reads as zero. The strip m and the child's P(0, z) only depend on
the first z + 1 columns, so the child's root search starts while the rest of
the shift is still running. The root follows only gamma = 0, whose shift just
offsets the rows, so depth one reads the root bank directly with the strip
seen during the load.

The root search evaluates P(0, z) at 16 consecutive values per cycle, with a
four-stage Horner pipeline of one multiply-add per stage, from the block of
the lower bound upwards. It stops once it holds the smallest root at or
above the bound and knows whether a second root exists. A polynomial of
degree one enters the first stage as c1 z + c0, so its result comes three
cycles earlier, which matters at RS(255,223) where every node has degree one.

The walk keeps the chosen root of every depth and a flag for a further root.
At a leaf every root gives a series. A backtrack goes to the deepest depth
with the flag set, replays the shifts from depth one with the stored roots,
and searches again above the root taken last time. Because the roots are
tried in ascending order, the series leave in the order of ``soft_pass.rst``,
numbered from zero and followed by an end beat with the count.

Candidate rebuild
~~~~~~~~~~~~~~~~~

``cbt_rebuild`` hands the series to an instance of ``cbt_kes`` as syndromes
with first root zero and then sweeps the stream once. In Chien fashion it
evaluates Lambda, its odd part and Omega at x_s^-1 for every position. With
z(x) = sum over E of a_l/(x - x_l) = x^-1 Omega(1/x)/Lambda(1/x), which holds
once the locator degree equals its length, the word is

.. list-table::
   :header-rows: 1

   * - position
     - symbol
   * - R position where Lambda(x_s^-1) = 0
     - psi_s + Omega/(Lambda_odd F_s)
   * - other R position
     - psi_s
   * - open position
     - psi_s + x_s^-1 Omega/(Lambda F_s)

so every position needs one inverse, which the pipelined ``cbt_gf_inv`` gives
at one per cycle. The same sweep writes the word into its slot, accumulates
its n - k syndromes by Horner's rule, counts the R roots and adds up M and the
distance from the hard decisions from the LLR sums. On a profile with
``ERASE_EN`` it also counts the differences at positions whose eight LLR sums
are not all zero, which is the distance that rule A reads. The mark comes from
the sums already in the word stage, so this costs a comparator and a counter
and no cycle. A candidate is kept when
the length is at most t, the locator degree equals the length, the R roots
number the degree and every syndrome is zero, which is the model's test.

On a word with erasures the selector then applies the erasure guard of
``interface.rst``. A candidate that the rebuild kept is dropped when its
distance over the positions that are not erased exceeds g = n - k - 2 - f,
as if a syndrome had been nonzero. The count is the one rule A reads, so the
guard needs only a limit register, which the selector loads in its settle
cycle with g (all ones without ``ERASE_EN`` or without erasures), and a
comparator in front of the candidate register. It adds no cycle. For
example, an RS(40,32) word with f = 4 keeps a candidate that differs from
the hard decisions in two informative positions and drops one that differs
in three.

Selection and release
~~~~~~~~~~~~~~~~~~~~~

The word RAM has five slots of 256 symbols (``cbt_ram_sp``). The running best
holds one, and the kept candidates of a pass take the other four in turn. The
winner of a pass replaces the running best only when its M is strictly
smaller, so ties keep the earlier pass, and within a pass a candidate wins only
with a strictly smaller M, so ties keep the one found first.

Rule A compares the winner's distance with n - tau. We find tau as the integer
square root of (k - 1) n plus one, bit by bit in eight cycles at the word
command. On a profile with ``ERASE_EN`` the word command also carries the
word's erasure count f from the escalation request. The square root then runs
on (k - 1) n' with n' = n - f, the threshold becomes n' - tau', and the rule
reads the distance over the positions that are not erased. For example, an
RS(40,32) word with f = 5 has n' = 35 and tau' = 33, so a winner stops the
passes when it differs from the hard decisions in at most two positions that
were not erased. Counted over all n positions, such a word would also differ
in nearly all five erased positions and run to the maximum list size. The pass
result reports the distance that the rule read, while the candidate beats and
the running best keep the full distance, which is the CORRECTED count of the
record. Rule B compares the winners of this pass and the last one by their
series. Two kept candidates are the same word exactly when their series are
equal, because the series are the syndromes of the pattern on R. A reused pass
keeps the previous winner, so under rule B it stops whenever that winner
exists. The word is released when the rule stops or the pass ran at the
profile's maximum list size.

The released word is read twice, by the release unit (``cbt_soft_release``).
The selector keeps what the release needs: for each word RAM slot a flag that
a kept candidate of the last computed pass is there, and that candidate's M.
A reused pass keeps both, as it keeps the winner. The candidate set C of the
extrinsic output is then the flagged slots together with the running best's
slot. A candidate that equals d sits in a slot of its own but never differs
from d, so it can never be a competitor and counts once, as the
specification asks.

The first read is a check. With the pass result that releases the word, the
release unit reads one position per cycle and drops the data, so only the
parity flags matter. What it reads depends on the word.

.. list-table:: Reads of the check and of the release, per position
   :header-rows: 1

   * - word
     - positions
     - word RAM
     - retention store
   * - OK, profile with ``EXT_EN``
     - 0 to n - 1
     - every slot of C, in parallel
     - LLR sums
   * - OK, profile without ``EXT_EN``
     - 0 to k - 1
     - best slot
     - none
   * - FAILED
     - 0 to k - 1
     - none
     - LLR sums (their signs are the hard decisions)

The word RAM reports on the selector's ``parity_errors`` and the retention
store flags the release's read while the engine still waits for the word
result, so the engine can restart the word. The check is done one cycle after
the parity of its last read shows, so the engine always sees an error before
it takes the word result. The word result is valid k + 2 cycles after the
pass result's handshake, or n + 2 for a word with extrinsic output. That is
34 cycles at RS(40,32) without extrinsic, 225 at RS(255,223) without and 257
with it (``make test SUITE=factor`` checks it on every word).

The release then issues the same reads again, one position per cycle. The
message byte of positions j < k (the best slot's symbol, or the hard
decision of a FAILED word) goes into a four-entry byte FIFO and leaves as
``engine_dma_byte`` with ``last`` on k - 1. For a word with extrinsic output
every position also goes into a four-entry position FIFO with its LLR sums
and the symbols of all five slots. The FIFO feeds one ``cbt_extrinsic``,
which gets the membership of C as its valid mask, the slot metrics, the best
slot and the profile's BETA, all held by the selector for the whole release.
Its output is ``engine_ext_data`` with ``last`` on n - 1. A read is issued
only while both FIFOs have room, so the two streams share one read sequence.
The release is done, and ``engine_sched_release_last`` pulses, in the cycle
that the last remaining byte or extrinsic symbol is taken. The done beat
follows in the next cycle.

Note that the byte and the extrinsic streams are coupled through the shared
reads. A consumer that stops taking one stream stops the other within a few
positions, so the output DMA must take each stream without waiting for the
end of the other.

We read the word twice instead of copying it into a buffer, because a buffer
would be one more RAM with parity, which could flip between the copy and the
release in the same way. Note that the check only catches what is already
flipped when it reads. A flip between the check and the release is met by
the release itself (see Parity, restart and abort).

.. list-table:: ``cbt_soft_release``
   :header-rows: 1

   * - port
     - direction
     - meaning
   * - ``ctrl_release_check``, ``ctrl_release_stream``
     - in
     - one-cycle commands, the check with the releasing pass result and the
       stream with the word result's handshake
   * - ``ctrl_release_ext_en``, ``ctrl_release_beta``, ``n``, ``k``
     - in
     - profile fields of the word
   * - ``select_release_best_valid``, ``select_release_best_slot``
     - in
     - the running best exists (status OK), and its slot
   * - ``select_release_member``, ``select_release_metric``
     - in
     - slots of C, and M of each slot (18 bits)
   * - ``release_ctrl_check_done``, ``release_ctrl_stream_done``
     - out
     - check done (held), stream done (in the cycle of the last item)
   * - ``release_word_rd_en``, ``release_word_rd_addr``, ``word_release_rd_data``
     - out, in
     - word RAM reads, one enable per slot, data one cycle later
   * - ``release_llr_rd_en``, ``release_llr_rd_addr``, ``llr_release_rd_data``
     - out, in
     - retention reads, data one cycle later
   * - ``release_dma_valid``, ``release_dma_ready``, ``release_dma_byte``,
       ``release_dma_last``
     - out
     - message bytes
   * - ``release_ext_valid``, ``release_ext_ready``, ``release_ext_data``,
       ``release_ext_last``
     - out
     - ``ext_sym_t`` extrinsic symbols
   * - ``release_sched_fire``, ``release_sched_last``
     - out
     - a byte or symbol was taken, and it was the last of the release
   * - ``clear``
     - in
     - synchronous clear, active high

Factorizer and selector interfaces
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table:: ``cbt_factor``
   :header-rows: 1

   * - port
     - direction
     - meaning
   * - ``ctrl_factor_valid``, ``ctrl_factor_ready``, ``ctrl_factor_cmd``
     - in
     - ``factor_cmd_t``: reduction constants, n - k and the highest
       instantiated element
   * - ``factor_poly_rd_en``, ``factor_poly_rd_addr``
     - out
     - ``poly_addr_t``: component and block of the element
   * - ``poly_factor_rd_data``
     - in
     - 32 coefficients, lowest degree in element 0, one cycle after the read
   * - ``factor_select_valid``, ``factor_select_ready``, ``factor_select_series``
     - out
     - ``factor_series_t``: n - k terms and the series number, or the end
       beat with the count and a sticky parity flag
   * - ``parity_errors``
     - out
     - 3 bits, the number of node RAMs with a bad read in the cycle
   * - ``clear``
     - in
     - synchronous clear, active high

.. list-table:: ``cbt_select``
   :header-rows: 1

   * - port
     - direction
     - meaning
   * - ``ctrl_select_word_valid``, ``ctrl_select_word_ready``, ``ctrl_select_word``
     - in
     - ``select_word_t``: field, n, n - k, alpha^(fcr + i), k, maximum list
       size, stopping rule, ``ERASE_EN`` and the erasure count f
   * - ``ctrl_select_pass_valid``, ``ctrl_select_pass_ready``, ``ctrl_select_pass``
     - in
     - ``select_pass_t``: list size and whether the pass is reused
   * - ``factor_select_*``
     - in
     - series from the factorizer, not used for a reused pass
   * - ``select_reenc_rd_en``, ``select_reenc_rd_addr``, ``reenc_select_rd_data``
     - out, in
     - ``reenc_entry_t`` by stream index one cycle after the read: R
       membership, psi and F_s (the open or the R factor)
   * - ``select_llr_rd_en``, ``select_llr_rd_addr``, ``llr_select_rd_data``
     - out, in
     - LLR sums by stream index one cycle after the read
   * - ``select_ctrl_cand_valid``, ``select_ctrl_cand_ready``, ``select_ctrl_cand``
     - out
     - ``select_cand_t`` per series: number, kept, M and distance
   * - ``select_ctrl_pass_valid``, ``select_ctrl_pass_ready``,
       ``select_ctrl_pass_result``
     - out
     - ``select_pass_result_t``: series and kept counts, winner, its M and
       distance, stop and release
   * - ``select_ctrl_word_valid``, ``select_ctrl_word_ready``,
       ``select_ctrl_word_result``
     - out
     - ``select_word_result_t``: status, list size, passes and corrected
       count, after the check and before the released word
   * - ``select_release_*``, ``release_word_rd_*``, ``word_release_rd_data``
     - out, in
     - what the release unit needs: whether a running best exists and its
       slot, the slots of C with their M, and a read port of the five word
       RAM slots
   * - ``parity_errors``
     - out
     - 3 bits, the number of word RAM slots with a bad read in the cycle, in
       a rebuild, the check or the release
   * - ``clear``
     - in
     - synchronous clear, active high

The winner is given by its series number. M and the distance of a candidate
that is not kept carry no meaning.

Factorizer and selector cycles
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The figures come from ``make test SUITE=factor`` (tests ``test_rs255_223``,
``test_rs40_32`` and ``test_chain_cycles``), over the runs at seeds 1 and 2 on
Verilator and seeds 1 and 3 on the simulator. At seed 1 both simulators gave
the same count for every pass. A factorizer count runs from its command to
its end beat, and a chain count from the factorizer command to the pass
result, with the selector's beats taken at once, so it covers factorization,
every rebuild and the selection. At RS(255,223) the passes at L = 2 to 4
reuse the one at L = 1, so the computed pass at cost 640 stands for L = 4.
The plan for RS(255,223) is 1,200 cycles at L = 1 and 3,000 at L = 4, and
``test_chain_cycles`` fails when a pass exceeds it.

.. list-table:: Measured cycles per computed pass
   :header-rows: 1

   * - code
     - factorizer alone
     - factorizer, rebuild and selection
   * - RS(255,223), cost 256, one series
     - 804 to 842
     - 1,134 to 1,164
   * - RS(255,223), cost 640, one series
     - 804 to 842
     - 1,120 to 1,149
   * - RS(255,223), no series
     - 104
     - 107
   * - RS(40,32), B = 640, L = 1 to 4
     - 56 to 408
     - 59 to 478

At RS(255,223) a level of the walk costs the larger of its shift (32 columns
at depth one down to 2) and its root search (up to 16 blocks). A rebuild takes
n - k + 1 cycles in the solver, n in the sweep and about 18 to drain, so
about 310 cycles there. A pass without series costs about 105 cycles, mostly
the load.

Factorizer and selector verification
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The suite ``dv/unit/factor`` runs both units in one testbench (``tb_factor``)
with stand-ins for the interpolation register file, the re-encoder and the
LLR store. ``tb_route`` sends the series to the test, from the test to the
selector, or from the factorizer to the selector. Every expected value comes
from ``factor``, ``rebuild``, ``reliability_metric``, ``select`` and
``soft_decode`` of the model. The factorizer tests run pass polynomials of the
model's earlier steps on noisy words at n = 24 to 64 and every list size,
RS(255,223) and RS(40,32) words, k = 1 with n = 2t + 1, random polynomials
whose tree dies at the root or further down, products with a repeated root
((v z + f)^2 (v z + g) and (v z + f)^3), and up to four rational roots whose
series share a long prefix, so the walk backtracks deep. The selector tests
follow the model's trace of whole words under both rules, with words found by
searching the model for an early stop under rule A, a run to the maximum list
size, two equal winners under rule B and a failure, RS(255,223) words with
reused passes, and hard-decoder failures at RS(40,32) and 6.2 dB that the
model rescues. A directed test feeds its own series, with equal LLR
magnitudes, a repeated series for an exact tie in M, a random series that must
be dropped and the all-zero series, whose word is psi.
``test_erasure_guard_select`` puts the sent codeword of RS(40,32) words with
f = 2, 4 and 5 at g and at g + 1 informative differences from the hard
decisions, with every difference on an open position, so the all-zero series
rebuilds it. It must be kept at g and dropped at g + 1. The erasure guard of
the expected values is applied by the bench's own helper (``rule_a``), which
drops a rebuilt word beyond g before the model's syndrome test. Every output beat runs
under random backpressure and is checked to hold while it waits. Every word
also checks that its word result is valid exactly k + 2 cycles after the
releasing pass result. ``test_check_parity`` flips the parity bit of message
symbol 0, 17, 31 or 9 of the best slot after the last pass of an RS(40,32)
word and expects a nonzero ``parity_errors`` in one cycle of the check, the
cycle that reads that symbol, before the word result. With the bit put back
before the release no second report may come, and left in place it must give
a second one in the release.

The bound checkers hold the handshakes, the strip bound that the column
window rests on, the series count against the z-degree, that the node RAM
reads never meet the writes of the same cycle, that a pass never writes the
running best's slot, that the running best only improves within a word and
that a stop always releases, and that a kept candidate of a word with erasures
lies within the erasure guard. For the check they hold that it sends nothing,
reads exactly k symbols, ends within k + 1 cycles, and that the release sends
only stream indices 0 to k - 1.

Factorizer and selector, limits
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

* Overlap between passes or words. The rebuild takes the series one at a
  time after the factorizer has found them.
* Synthesis and timing. The stages follow the one-multiply-add rule, apart
  from the sum of eight flipped magnitudes in the rebuild's word stage and the
  square and multiply that form the powers of gamma, but no netlist exists
  yet.


Engine controller
-----------------

The engine controller (``cbt_soft_engine``, with the package
``cbt_soft_engine_pkg``) is the top of the soft engine. It takes one
escalated word at a time from the escalation scheduler, runs it through the
units in the order of the spec and hands back the message bytes and the word
result. The units keep every number of the spec, so the controller only
orders them, moves data between their RAMs and counts. Four helper modules
hold the engine's own datapath (see Engine structure below).

A word goes through these steps:

1. Front end and sort (``cbt_rel_frontend``, ``cbt_rel_sort``), then the
   re-encoder (``cbt_reencode``), each on a command and a done beat.
2. A by-stream copy of the re-encoder's result RAM (``cbt_soft_table``): one
   walk over the sort ranks writes ``{in R, psi, F}`` of every position into
   a 256 x 17 RAM (``cbt_ram_sp``) addressed by stream index, which is what
   the rebuild reads. The walk runs beside the first assignment and takes
   n + 2 cycles.
3. For L = 1, 2, ... the assigner (``cbt_mult_assign``) with C_L from B, k and
   L. From the result beat (m_R, K), ``cbt_soft_rows`` forms the spec's basis
   plan in one cycle: element j <= m_R is instantiated when
   j + K >= min(L, m_R), element j > m_R when (k - 1)(j - m_R) <= K, where the
   products by 1 to 4 are shifts and adds. It notes the highest element (the z-degree of the
   point conditions) and whether the roots of v are needed.
4. The rows of the matrix come out one per rank. A three-stage pipeline counts
   the items of each row (the point conditions sum max(0, m - s) over
   s <= top for each candidate, the component conditions
   m_l - m_R - max(0, j - m_R) over instantiated j < m_l) and writes only the
   rows with items, with their rank, into a 256 x 32 row RAM
   (``cbt_ram_1r1w``). The sum is the command's ``issued`` count.
5. Unless the pass is reused, the interpolation command and the item stream
   from the feeder (``cbt_soft_feed``):
   the k roots x_l from result RAM ranks 0 to k - 1 when an element above m_R
   is instantiated, then for each kept row the spec's issue order (candidates
   by rank, s upward, r upward for a point; j upward, r from max(0, j - m_R) for
   an R position). The feeder reads the row, then the result RAM at its rank
   for x and the four points, and then sends one item per cycle that the
   engine takes. Empty ranks cost nothing, and a kept row costs three cycles
   of reads and one cycle per candidate or component without items.
6. The chosen element is copied chunk by chunk (8 reads) into a buffer of
   2,048 flops (``cbt_soft_chunks``), and the factorizer (``cbt_factor``)
   reads it through an adapter: block b of component j is places offset_j + 32
   b to + 31 of the layout, taken from two buffered chunks by a byte rotation
   and cut to zero at the component's length, one cycle after the read as the
   factorizer expects. The series go straight to the selector
   (``cbt_select``), which receives the word command once per word and one
   pass command per pass. Its candidate beats are taken and not used.
7. The selector's pass result says whether to release. If not, L rises and
   step 3 repeats. On release the release unit first checks the parity of
   every read that the release will make (see Selection and release), and
   the engine waits for the word result meanwhile. The word result is kept,
   and the release unit then sends the k message bytes as ``engine_dma_byte``
   and, for a profile with ``EXT_EN``, the n extrinsic symbols as
   ``engine_ext_data``. The done beat follows the last byte and the last
   symbol. Its result carries the request's erasure count f in every case,
   poisoned words included, and never the erasure limit, because a word over
   its limit is never escalated.

A word that ends without a candidate (word result FAILED) is offered to the
test-pattern fallback before anything leaves the engine. The controller
waits in ``ENG_ASK`` with ``engine_sched_ask_valid`` high and
``engine_sched_ask_result`` showing the FAILED result it would complete with,
until the scheduler pulses ``sched_engine_ask_done``. When
``sched_engine_ask_taken`` comes with it, the engine clears its units for a
cycle and is idle again, with no byte, extrinsic symbol or done beat for the
word. Otherwise the release streams the hard decisions and the done beat
follows as before. A poisoned word streams from ``ENG_HARD`` and never asks.
``engine_sched_word_req`` shows the request of the word from the start
handshake until the next one, with ``retried`` set once the word was
restarted, so the scheduler can build the fallback's request from it.
``test_ask_taken``, ``test_ask_refused``, ``test_ask_retried`` and
``test_no_ask_poisoned`` of ``dv/unit/engine`` cover the ask, and every test
that compares a word checks that exactly the FAILED, non-poisoned words asked.

A pass is reused when the assigner took as many greedy steps, at the same
cost, as in the previous pass and the instantiated set is the same. The
greedy takes one fixed sequence of entries whatever L is, and L only decides
where it is cut (C_L and the capacity test), with the same R pre-assignment
for every L of a word (for k >= 2, C_1 >= k exactly when B >= k). So equal
step counts give equal matrices, and unequal counts give unequal costs. The
controller therefore never stores or compares the rows of two passes. A
reused pass still drains its rows and sends the selector a pass command with
``reused`` set.

Engine structure
~~~~~~~~~~~~~~~~

The controller keeps the word state machine, the commands to the units, the
arbitration of the shared read ports, the parity and restart rules and the
poisoned release. The datapath that sits between the units is split into
four modules, one per file, each with its own bound checker in ``rtl/sva/``.
They see the controller's state only as a few strobes named ``ctrl_*``, and
they take the controller's ``clear`` like the units do.

.. list-table:: Soft engine modules
   :header-rows: 1

   * - module
     - holds
     - checker
   * - ``cbt_soft_engine``
     - state machine, unit commands, read port owners, parity, restart and
       abort, poisoned release, byte stream and result
     - ``cbt_soft_engine_sva``: reset state, byte and done handshakes, one
       done per start, path SOFT, abort bound
   * - ``cbt_soft_table``
     - by-stream copy and its RAM (step 2)
     - the walk covers ranks 0 to n - 1 with n writes, and the selector
       reads only after it
   * - ``cbt_soft_rows``
     - basis plan, reuse test, row item counts and the row RAM (steps 3
       and 4)
     - plan inside L with ``top`` its highest element, kept rows in rank
       order with at least one item each, feeder reads inside the kept rows
   * - ``cbt_soft_feed``
     - item feeder (step 5)
     - item handshake, k roots before the rows, items inside the plan
   * - ``cbt_soft_chunks``
     - chunk buffer and the factorizer's read adapter (step 6)
     - chunks 0 to 7 in order before the result is taken, no factorizer
       read during the copy, zero outside the basis
   * - ``cbt_soft_release``
     - release check and release stream, byte and position FIFOs, the
       extrinsic datapath
     - ``cbt_soft_release_sva``: byte and symbol handshakes, the check and
       the stream read exactly the slots and positions of the table in
       Selection and release, in order, no extrinsic symbol for a FAILED
       word or a profile without ``EXT_EN``, stream done only after k bytes
       and n symbols

The split left the logic as it was, so every count below holds for the new
structure cycle for cycle (see Cycles).

Shared read ports
~~~~~~~~~~~~~~~~~

The units never read the same RAM in the same phase, so the arbitration is a
fixed priority mux per port, and a flop remembers whose read it was so that a
parity flag goes only to that reader.

.. list-table::
   :header-rows: 1

   * - RAM or port
     - readers, in priority order
   * - position RAM (front end)
     - sort, assigner, re-encoder
   * - sorted list (sort)
     - assigner, re-encoder
   * - result RAM (re-encoder)
     - by-stream copy, feeder
   * - retention store
     - front end, selector (rebuild LLRs) and release unit (LLR sums of a
       word with extrinsic output, or a FAILED word's hard decisions) on one
       owner, then the poisoned release

Parity, restart and abort
~~~~~~~~~~~~~~~~~~~~~~~~~

A nonzero parity count from any unit (front end, sort, assigner,
re-encoder, factorizer, selector), a bad read of the result RAM, the
by-stream RAM or the row RAM, or a retention read of the selector with its
parity flag set, is a parity event. During the passes of a
word the first event restarts the word: the units are cleared and the word
starts again at the front end, with the flag ``retried``. The second event
ends the word FAILED with ``poisoned`` (path SOFT): the controller then reads
the k message symbols from the retention store itself and sends their hard
decisions. An abort (``sched_engine_abort``) clears the units in the same
way and drops the word and its byte stream without a handshake.

The clear is a flop of the controller, ``units_clear_q``, set in the cycle
after the abort, restart or poison, and it drives the ``clear`` input of
every unit and helper module. Every asynchronous reset pin in the engine is
on ``rst_n`` alone. Because the clear acts at the end of its cycle, the
units still run for that one cycle. We therefore mask the parity event and
the retention reads of the front end and the selector while
``units_clear_q`` is high, which gives exactly the behaviour of the earlier
design that held the units in reset for that cycle.
``sched_engine_start_ready`` is low while the clear is pending, so it is
high again ``ENGINE_ABORT_CYCLES`` = 2 cycles after the abort cycle, well
inside the scheduler's bound of 16.

Every unit reports the number of its memories that returned a parity error
on a read it asked for in that cycle, not one flag, so ``PARITY_ERRORS``
counts each memory. The table gives the largest count of each source, which
adds up to 21 and sets the 5-bit width of the engine's ``parity_errors``.

.. list-table:: Parity counts of one cycle
   :header-rows: 1

   * - source
     - memories
     - largest count
   * - front end
     - retention store
     - 1
   * - sort
     - histogram RAM, position RAM
     - 2
   * - assigner
     - sorted list, position RAM
     - 2
   * - re-encoder
     - sorted list, position RAM
     - 2
   * - re-encoder result RAM, read by the feeder or the rebuild
     - result RAM
     - 1
   * - factorizer
     - five node RAMs (``g_row[*].u_node_ram``)
     - 5
   * - selector
     - five word RAM slots
     - 5
   * - selector's retention reads
     - retention store
     - 1
   * - by-stream table and row RAM
     - one each
     - 2

The sort, assigner and re-encoder share the position RAM and the sorted list
through owner flags, so only one of them counts a given read. The release of a word with extrinsic output reads every slot of C at once,
so the selector's count can reach 5 in practice. The restart and
poison rule still acts on any nonzero count. The engine registers the masked
per-source counts, adds them in the next cycle and registers the sum, so an
error reaches ``PARITY_ERRORS`` and ``IRQ_STATUS.PARITY`` two cycles after
the unit reports it. We added the first register to keep the adder off the
paths from the RAM outputs. Counts of the cycle in which ``units_clear_q`` is
high are dropped, like the parity event.

The selector's key-equation solver (``cbt_kes``) is shared with the hard path
and has no clear. When a clear finds it busy, the rebuild lets it finish the
dropped series and discards the result, which takes at most nk + 1 cycles.
The rebuild does not take a new series until then, and a restarted word
reaches the rebuild hundreds of cycles later, so no pass waits for it.

The release unit's check runs while the controller waits in its word result
state, which still counts as a busy word. A parity error in the check (any
slot of C, or the retention store for a FAILED word or a word with extrinsic
output) therefore restarts the word or, on a retried word, poisons it,
exactly as in a pass, and no byte or symbol has gone out yet. Once the
release goes out the word can no longer be restarted. A parity event in the
release can only come from a flip after the check, and it marks the result
FAILED and ``poisoned`` (not retried). The release still sends all k bytes
and, for a word with extrinsic output, all n symbols as read. An engine
never sends extrinsic symbols for a word that the selector completes
FAILED, nor for a word poisoned before its release.

``engine_sched_pass_start`` pulses once when the word starts (or restarts),
which is the start of the pass at L = 1 with the front end, sort and
re-encoding, and once at the interpolation command of every later computed
pass. Reused passes give no pulse, so a word without a restart gives as many
pulses as its ``passes``. The assignment of a later pass counts towards the
pass before it.

The result carries status, path SOFT, the request's flags with ``retried``
and ``poisoned`` added, and from the selector the corrected count, the list
size and the passes. A poisoned word reports 0 for all three.

Cycles
~~~~~~

The figures come from ``make test SUITE=engine`` (test ``test_rs255_cycles``)
at seeds 1 and 2 on the simulator and seeds 1 and 3 on Verilator, where seed
1 gave the same counts on both, with the byte and done beats always taken. A
count runs from the cycle the start is taken to the cycle the selector's
pass result is taken, split by the controller's state. Each seed runs three
RS(255,223) words at 5.5 dB with 17 or 18 symbol errors, one that no pass
rescues and two that the first pass rescues, once at max list 1 and B = 256
and once at max list 4 and B = 640, under rule A.

The counts were measured again at the same four seeds after the units moved
to a synchronous clear and the controller was split into its five modules,
and every count came out the same. These words have k = 223, so the removal
of the re-encoder's v(x), which could lengthen the re-encoding only for
k <= 85, does not show here.

The check of the released word comes after the last selection result, so it
does not enter these counts. With it, seeds 1 and 2 on the simulator gave
2,355 to 3,402 cycles at max L 1 and 6,970 to 9,025 at max L 4, inside the
ranges below. The check adds k + 2 cycles to every word, and the release no
longer spends n - k cycles on the parity symbols, so the engine's time per
word at RS(255,223), L = 1 and B = 256 rose by 192 cycles to 2,806 to 3,837
at seed 1 (test ``test_rs255_list1_occupancy``).

With the extrinsic output on, the check and the release read n positions
instead of k, and the last symbol leaves the two-stage extrinsic datapath two
cycles after its read, so a word released OK at RS(255,223) takes 2 (n - k) +
2 = 66 cycles more. At seed 1 on both simulators, L = 1 and B = 256, the
engine's time per word was 2,806 to 3,837 cycles without and 2,806 to 3,903
with the extrinsic output (test ``test_rs255_list1_occupancy``, which runs
every word both ways; FAILED words send no extrinsic and keep their time).
The release comes after the last selection result, so the pass figures
above do not change: with the extrinsic output on, ``test_rs255_cycles``
gave 2,355 to 3,402 cycles at max L 1 and 6,970 to 8,045 at max L 4 at seed
1 on both simulators (limits 4,000 and 12,000).

The erasure count adds no cycle to a pass. The threshold comes from the same
eight-cycle square root, and the second distance is counted beside the first
in the rebuild's tally stage. With the erasure change in place,
``test_rs255_cycles`` gave the same 2,355 to 3,402 and 6,970 to 8,045 cycles
at seed 1 on both simulators (``make test SUITE=engine``).
``test_erasures_rs255_cycles``, whose words carry 20 or 28 erased positions,
gave 3,453 to 3,492 cycles at max L 1 and 9,083 to 9,091 at max L 4. Those
words differ from the ones above, so the figures are not a comparison of the
hardware.

.. list-table:: Cycles per stage at RS(255,223)
   :header-rows: 1

   * - stage
     - max L 1, B = 256
     - max L 4, B = 640
   * - front end
     - 269
     - 269
   * - sort
     - 282 to 302
     - 282 to 302
   * - re-encoding
     - 411
     - 411
   * - assignment, per pass
     - 234 to 240
     - 422 to 428
   * - rows, per pass
     - 259
     - 259
   * - interpolation with the feeder
     - 754 to 777
     - 4,176 to 4,209
   * - chunk copy
     - 10
     - 10
   * - factorization and selection
     - 107 (no series) to 1,147
     - 107 to 1,147
   * - reused pass (after its assignment and rows)
     - none
     - 9
   * - start to the last selection result
     - 2,355 to 3,402 (limit 4,000)
     - 6,965 to 9,054 (limit 12,000)

At B = 640 the pass at L = 1 ends at the capacity limit, and the passes at
L = 2 to 4 reuse it at about 690 cycles each for their assignment and rows.
The rescued words stop after L = 1 under rule A, and the words that fail run
all four list sizes, which gives the largest figure. The largest L = 1
figure leaves 598 cycles of the limit, and a third of its 3,402 cycles is
the factorization and selection of one series. The front end, sort and
re-encoding run once per word, about 975 cycles.

Verification
~~~~~~~~~~~~

The suite ``dv/unit/engine`` (testbench ``tb_engine``) holds the engine, all
unit checkers, the checkers of the four helper modules and a retention
stand-in with one-cycle reads and a planted parity fault on the next reads of
one address. Every word is compared with ``soft_decode``: status, the k
message bytes (the released word's, or the hard decisions' when FAILED), list
size, passes, corrected, the flags and the count of pass start pulses, under
random backpressure on the bytes and the done beat. The tests cover RS(40,32)
hard-decoder failures (t + 1 to t + 3 errors at 6.2 dB) at max list 1 and 4
under both rules, rescued words, random codes at n = 24 to 64 with random
fields, fcr, budgets and list sizes, a codeword with weak positions and a
screened word with t - 1 weak errors, equal reliabilities, k = 1 with n =
2t + 1, budgets of 0, below and at k (m_R = 0 with the roots of v),
RS(255,223) cycles, aborts in every stage including the factorizer and the
release, aborts while the rebuild's solver holds a series (the drained result
must not reach the next word), a single and a persistent retention fault, and
flipped bits in the position RAM, the row RAM and the by-stream RAM.
``test_parity_word_ram`` flips the parity bit of message symbol 0 or 31 of
the best slot as the check starts (restart, retried), of symbol 20 in the
check of both tries (poisoned and retried, hard decisions sent), plants a
retention fault on symbol k - 1 in the check of a FAILED word (restart) and
flips symbol k - 1 after the check, once the release has begun (FAILED,
poisoned, not retried, the released word's bytes sent). The bound
checker ``cbt_soft_engine_sva`` holds the reset state, the byte and done
handshakes, one done per start, path SOFT, zero corrections on FAILED and the
abort bound. Each unit and helper checker stands down for any property that
samples a clear cycle and checks that its module is idle in the cycle after
the clear.

Not built:

* Overlap of two words (the front end of the next word under the passes of
  this one) and of a pass's rows with the previous pass's factorization.
* Synthesis of the controller. The factorizer's read adapter (a chunk select
  and a 32-lane byte rotation in one cycle) is the path to watch.

Every word of the engine suite also collects the extrinsic stream under
random backpressure and compares every symbol of an OK word of an extrinsic
profile with ``soft_extrinsic`` of ``dv/model/extrinsic.py`` (d and the
last pass's kept candidates of ``soft_decode``). It also checks that no
symbol comes for any other word and that ``engine_sched_release_last`` comes
once, on the last byte or symbol. ``test_ext_cases`` searches the model for
words that show list sizes 1 to 4 under both rules, a reused last pass, a
rule-B word released from an earlier pass than the last, and last passes
with one and two competitors. The words are LLRs placed between two or
three codewords at the minimum distance, at beta 0, 1, 64 and 127.
``test_ext_mixed`` alternates profiles with and without the extrinsic
output, including FAILED words, with the extrinsic stream mostly stalled.
``test_ext_parity`` flips the parity bit of symbol n - 1 of a competitor's
slot, which a word without extrinsic output never reads, once as the check
starts (restart, retried, values as the model) and once after the release
began (FAILED, poisoned, not retried, k bytes and n symbols as read). The
factor suite's ``test_select_ext`` does the same value check for the
selector and release unit alone, with a FAILED word and a reused last pass.

Erasures are checked in both suites against the model's passes with the
stopping rule of a profile with ``ERASE_EN`` applied by the bench
(``dv/unit/factor/rule_a.py``). The words are codewords with strong LLRs,
a few weak symbol errors and f positions whose sums are all zero.
``test_stop_rule_a_erasures`` (factor) and ``test_erasures_rule_a`` (engine)
run RS(40,32) words with f = 1 to 6 at maximum list sizes 1 to 4, and require
that the erasure rule stops on a different pass from the plain rule A in at
least four (factor) or three (engine) of them. They also run a word with zero
rows on a profile without ``ERASE_EN``, which must follow the plain rule, and
a rule B word with erasures. The factor test adds an RS(120,90) word with
f = 24. The engine test also checks that the result carries f and no erasure
limit. ``test_erasures_rs255_cycles`` runs RS(255,223) words with f = 20 and
28 against the limits of 4,000 and 12,000 cycles to the selection result. The
rebuild checker holds that the distance over the positions that are not
erased never exceeds the full distance, and equals it without ``ERASE_EN``.
