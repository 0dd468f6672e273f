Implementation
==============

Chubut-RS is synthesized for the ASAP7 PDK at 320 MHz (3.125 ns), timed with
the RVT standard cells at the slow corner (SS). Every RAM wrapper that holds
more than 4,096 bits, parity included, is built from the PDK's SRAM macros,
and smaller arrays stay flops. ``make synth`` runs the whole step and writes
its netlist and reports to ``build/synth/cbt_top``. ``tools/README.rst``
describes the command line and each report file.

The netlist keeps every module of 2,000 gates or more as its own module, so
that cells, area and flops can be counted per instance. Logic is still
optimised across the module borders, so the result is close to a flat run.
On the same RTL a flat run gave 0.1% more area and a worst slack 34 ps
better, which is within what small RTL changes move it by.

We aim at a setup slack of 10% of the period (312 ps, ``SYNTH_MARGIN_PS`` in
the ``Makefile``) after synthesis, so that layout starts with room for real
wires and the clock tree. ``make synth`` lists every endpoint below that
margin in ``margin_ends.txt`` and groups them by register in ``margin.txt``.

Constraints
-----------

The constraints are in ``syn/cbt_top.sdc``, with times in ps and loads in fF
as in the ASAP7 libraries.

==================  ==========  ==========  =========================
Item                Maximum     Minimum     Applies to
==================  ==========  ==========  =========================
Clock period        3125 ps                 ``clk``
Clock uncertainty   50 ps       20 ps       setup and hold
Input delay         940 ps      40 ps       every input but ``clk``
Output delay        940 ps      20 ps       every output
Output load         4 fF                    every output
==================  ==========  ==========  =========================

Every input but ``clk`` is driven by a ``BUFx2_ASAP7_75t_R``.

The interfaces (soft input stream, encoder streams, AXI4 manager, APB4) are
assumed to connect to partners that launch and capture at a flop near their
own boundary. We give each side 30% of the period for its clock to output,
its logic and the wire between us, which leaves 70% to our own input and
output logic. The minimum input delay is the clock to output of an ASAP7 flop
at the fast corner (about 35 ps for ``DFFHQNx1``) with nothing behind it, and
the minimum output delay stands for the partner's hold time. Both minimum
values and the hold uncertainty matter only to layout, because synthesis
does not time hold.

Before placement the reset nets are unbuffered, so the constraints time data
pins only. The ``rst_n`` port is cut, and so is every asynchronous set and
reset pin of the registers, while the data pins that the synchronized reset
reaches stay timed. Once the reset tree is built in layout, the cut on the
asynchronous pins must be removed so that recovery and removal are checked.

Memories
--------

The wrappers ``cbt_ram_sp`` and ``cbt_ram_1r1w`` choose between the
behavioural array ``mem`` and the macros at elaboration. The macros are used
only when ``CBT_SRAM_MACROS`` is defined and the wrapper holds more than
4,096 bits, so simulation and lint keep ``mem`` at its usual hierarchical
path. The parity bit is stored in the macro word. Each wrapper is split by
width into slices on the same address and enables. A 1R1W wrapper deeper
than 128 words is also split by depth into banks of 128 words, and the read
bank is registered for the output multiplexer.

=========================================  =========  ============  ==========================  ======
Instances                                  Wrapper    Words x bits  Macros per instance         Macros
=========================================  =========  ============  ==========================  ======
``u_deinterleave`` banks (8)               single     512 x 49      7 ``fakeram_512x8``         56
``u_combine`` slot quarters (16)           single     256 x 131     4 ``fakeram7_256x34``       64
``u_retention`` slots (22)                 single     256 x 65      2 ``fakeram7_256x34``       44
``u_tp`` copy banks (4)                    single     256 x 65      2 ``fakeram7_256x34``       8
``u_correct.u_hard_buf`` slots (8)         single     256 x 18      1 ``fakeram7_256x34``       8
``u_chien`` header RAM                     1R1W       16 x 629      10 ``fakeregfile_64x64``    10
``u_out_dma`` queue RAMs (4)               1R1W       64 x 129      3 ``fakeregfile_64x64``     12
``u_ext_queue`` of the correction stream   1R1W       256 x 129     6 ``fakeregfile_128x64``    6
``u_ext_queue`` of the soft sources (3)    1R1W       128 x 129     3 ``fakeregfile_128x64``    9
``u_frontend.u_position_ram`` (2)          single     256 x 101     3 ``fakeram7_256x34``       6
``u_reencode.u_rank_ram`` (2)              single     256 x 65      2 ``fakeram7_256x34``       4
``u_table_ram`` of each engine (2)         single     256 x 18      1 ``fakeram7_256x34``       2
``u_row_ram`` of each engine (2)           1R1W       256 x 33      2 ``fakeregfile_128x64``    4
``u_sort.u_list_ram`` (2)                  1R1W       256 x 17      2 ``fakeregfile_128x64``    4
Total                                                                                           237
=========================================  =========  ============  ==========================  ======

The table follows the current RTL, whose hard word buffer has eight slots
and whose Chien stage keeps part of its 16 headers in a RAM, and the
synthesis of release 1.3.1 holds the same 237 macros (see Release 1.3.1).
Release 1.3 had four hard word buffer slots and 223
macros (see Test-pattern fallback). Release 1.0 had 16 retention slots,
three output sources and no extrinsic queue or test-pattern decoder, 185
macros in all.

The Chien header RAM holds the syndromes and the profile fields that only
shape the decode (``doc/design.rst``, Chien search), 628 bits and the
parity bit, so it takes ten 64-bit slices of one ``fakeregfile_64x64``
each, with 16 of their 64 words used. The fields that steer a word or go
into its record stay in flops, 132 bits for each of the 16 headers (2,112
in all). The test-pattern decoder's three Chien searches keep their single
header in flops and hold no macro.

The combining store holds each of its four slots as four wrappers of 256
pair words, one per quarter of the slot's address range, so a slot takes
1,024 pairs of symbols. The last five rows are in the two soft engines, one
instance in each. The register files are used two per wrapper as banks of
128 words, each with one 64-bit slice.

For the single-port macros ``ce_in`` is the OR of the read and write enables
and ``we_in`` is the write enable. The macro's output register takes the
place of ``read_word_q``, so it must hold its value while ``ce_in`` is low,
as the flop version does. For the register files both clocks are ``clk`` and
every ``wmask_in`` bit is set, and a read of the address that is being
written must return the old word, as the wrapper promises. The PDK gives no
simulation model of the macros, so these are requirements on the models that
the testbench brings. A single-port wrapper over 512 words stops elaboration
with ``$error``.

Flop arrays
~~~~~~~~~~~

Of the 190,430 flops, 133,499 are in 46 arrays of 1,024 bits or more
(``flops.txt``). Three arrays hold more than 4,096 bits, the same three as
before the combining store, whose largest flop arrays are its two slot
header arrays of 1,732 bits (``meta_q`` and ``drain_meta_q``). Two of them need
flops for the way they are accessed and the third is specified as flops, so
none went behind a wrapper.

=======================================  ==========  ============  ===========================================
Array                                    Bits        Words x bits  Access
=======================================  ==========  ============  ===========================================
``u_interp.memory_q`` (one per engine)   10,240      8 x 1,280     one chunk of all five elements read per
                                                                   cycle, one chunk per element written, and
                                                                   all 40 chunks written together at the
                                                                   start of a pass
``u_regs.prof_table_q``                  6,240       16 x 390      any profile read in the same cycle by the
                                                                   encoder and by ingest, each at an index
                                                                   from its input stream
``u_esc_sched.queue_q``                  5,344       8 x 668       one request written, the head read
                                                                   combinationally
=======================================  ==========  ============  ===========================================

The interpolation memory is eight words deep, while the smallest macro has
64 words, and its initialization writes every word at once. The profile
table has two independent reads inside the cycle of the stream beat that
names the profile, and 16 words. The escalation queue could be a 1R1W RAM if
the scheduler took its head a cycle earlier, but 8 words of 669 bits would
fill eleven ``fakeregfile_64x64`` (45,056 bits of macro), and the queue is
specified as flops, so all three stay flop arrays. ``u_regs.prof_gen_q`` holds
exactly 4,096 bits and the assigner's sorted queue 4,031, both below the
limit, and the queue needs every slot at once for its compares.

The hard word buffer's ring for words of n <= 8 is a ``cbt_ram_1r1w`` of
128 words of 17 bits and the parity bit (``u_correct.u_hard_buf.u_ring``,
2,304 bits), below the limit, so it is a flop array. No synthesis of the
block has included it yet. The root banks of ``cbt_correct`` are flop
arrays as well. The eight full banks hold 32 stream indices and 32 values
each (``root_index_q`` and ``root_value_q``, 2,048 bits apiece), and the 16
short banks eight of each (``short_index_q`` and ``short_value_q``, 1,024
bits apiece), all below the limit. Bank numbers take 5 bits
(``ROOT_BANK_W``) on the ports between ``cbt_chien`` and ``cbt_correct``.

Most of the remaining flops are wrapper RAMs below the 4,096-bit limit in
the soft engines. These are flop arrays by the rule above:

==========================================  ============  =====  ======
Array                                       Words x bits  Count  Flops
==========================================  ============  =====  ======
``u_factor.g_row[*].u_node_ram`` (1R1W)     387 x 9       10     34,830
``u_select.g_slot[*].u_word_ram`` (1R1W)    256 x 9       10     23,040
``u_sort.u_hist_ram`` (1R1W)                256 x 9       2      4,608
==========================================  ============  =====  ======

Together they hold 62,478 flops, a third of the design. Each would take two
or four 128-word register files if the limit were lowered, at 7 to 9 times
its size in macro bits, so that is a trade of macro count and placement
against flop area that has not been decided.

Results
-------

The figures below are those of release 1.0, measured by ``make synth`` on its
release RTL, with ``SYNTH_THREADS=4`` on a machine shared with layout runs, in
about 8 minutes. Releases 1.1 and 1.2 are under Erasure flags and release 1.3
under Test-pattern fallback. The run before the last three RTL changes (the
per-memory parity counts of the soft engines, defined reads past the end of
arrays, and the soft input's ready taken off the idle beat with the combining
store's snapshot compare) gave +303.2 ps and two endpoints below 312 ps, both
from ``s_axis_soft_tuser[21]`` to ``u_ingest/row_q``, and the run between gave
+338.7 ps. That shows again how far the paths near the aim move between runs.
Two runs of one RTL gave the same netlist and the same reports, so the spread
comes from changes of the RTL, not from the tool.

=================================  =================================
Figure                             Value
=================================  =================================
Cells                              1,038,260
Area                               201,618 um\ :sup:`2`
Flops                              190,430
Macros                             185
Worst slack (setup, SS)            +327.0 ps
Total negative slack               0 ps
Endpoints below 312 ps             0
Unconstrained endpoints            0
Timing met                         yes
=================================  =================================

The slacks come from the timing report of the netlist with ideal clocks and
wires estimated by fan-out, after the synthesis tool has built buffer trees
on nets to eight or more data pins. The tool's own estimate of the layout,
which adds the remaining buffers and a clock tree, calls the clock met with
115 ps to spare. The macro timing comes from the single characterization that
the PDK gives for the macros (0.7 V, 25 C), not from a slow corner.

Per unit
~~~~~~~~

Each line counts the instance with everything below it, from ``units.txt``
of the release 1.0 run. The two soft engines are the same, so only engine 0
is broken down.

=============================================  =========  ===================  ========  ======
Instance                                       Cells      Area (um\ :sup:`2`)  Flops     Macros
=============================================  =========  ===================  ========  ======
``g_engine[0].u_engine``                       384,206    57,187.6             69,950    10
``g_engine[1].u_engine``                       384,206    57,187.6             69,950    10
``u_regs``                                     46,442     7,050.6              12,958    0
``u_chien``                                    44,745     5,928.0              3,856     0
``u_combine``                                  36,836     28,999.4             7,749     64
``u_kes``                                      26,785     3,437.4              1,766     0
``u_rob``                                      17,664     2,619.4              4,489     0
``u_esc_sched``                                16,779     2,591.8              5,581     0
``u_correct``                                  16,521     3,960.9              3,244     4
``u_syndrome``                                 11,915     1,662.6              1,439     0
``u_word_entry``                               12,023     1,912.2              3,980     0
``u_encoder``                                  11,564     1,531.8              682       0
``u_out_dma``                                  10,266     3,690.0              2,860     9
``u_ingest``                                   4,295      666.7                529       0
``u_deinterleave``                             4,273      10,374.1             1,345     56
``u_retention``                                693        11,778.7             47        32
top level and smaller units                    9,047      1,039.2              5         0
Total                                          1,038,260  201,618.0            190,430   185
=============================================  =========  ===================  ========  ======

=============================================  =========  ===================  ========  ======
Instance in ``g_engine[0].u_engine``           Cells      Area (um\ :sup:`2`)  Flops     Macros
=============================================  =========  ===================  ========  ======
``u_select``                                   105,174    14,274.9             16,886    0
``u_interp``                                   104,998    15,212.5             16,353    0
``u_factor``                                   87,220     12,129.9             19,362    0
``u_assign``                                   30,257     4,272.2              6,183     0
``u_reencode``                                 25,134     4,252.9              3,986     2
``u_sort``                                     10,562     2,084.4              2,674     2
``u_chunks``                                   10,366     1,520.9              2,393     0
``u_frontend``                                 3,857      1,684.7              1,061     3
``u_rows``                                     1,767      778.5                162       2
``u_table.u_table_ram``                        15         367.6                1         1
controller and smaller units                   4,856      609.1                889       0
=============================================  =========  ===================  ========  ======

Within the assigner the sorted queue (``u_queue``) takes 22,335 cells,
3,149.6 um\ :sup:`2` and 4,309 flops, and the limit unit (``u_limit``) 719
cells and 149 flops. The flush sequencer (``cbt_flush``) is smaller than
2,000 gates and is counted with the top level. Its state register has 3
flops.

Slack margin
~~~~~~~~~~~~

No endpoint is below 312 ps in the release 1.0 run. The first run with the
combining store and the flush, before the fixes under Timing fixes, had
five, all at the soft input. A second run with only the APB fix still had two. Every
endpoint below the margin in those runs of ``make synth`` is listed here:

=========  ================================  ==============================  ===============
Slack      Start                             End                             RTL
=========  ================================  ==============================  ===============
142.0 ps   ``s_axis_soft_tuser[19]``         ``u_ingest/row_q[7]``           as merged
212.6 ps   ``s_axis_soft_tuser[19]``         ``u_ingest/row_q[6]``           as merged
247.6 ps   ``s_axis_soft_tuser[19]``         ``u_ingest/row_q[5]``           as merged
282.5 ps   ``s_axis_soft_tuser[19]``         ``u_ingest/row_q[4]``           as merged
310.2 ps   ``s_axis_soft_tuser[19]``         ``s_axis_soft_tready``          as merged
190.8 ps   ``s_axis_soft_tuser[20]``         ``u_ingest/row_q[7]``           APB fix only
240.9 ps   ``s_axis_soft_tuser[20]``         ``u_ingest/row_q[6]``           APB fix only
=========  ================================  ==============================  ===============

These are the closest groups of the release 1.0 run, from ``timing_ends.txt``,
with the endpoints of each group:

=========  =========  ====================================  ==========================================
Slack      Endpoints  Start                                 End
=========  =========  ====================================  ==========================================
327.0 ps   4          ``u_word_entry/write_llr_q``          ``u_correct/u_hard_buf`` macro data, one
                                                            per bank
379.7 ps   1          ``s_axis_soft_tuser[21]``             ``s_axis_soft_tready``
394.4 ps   many       ``u_retention/reader_slot_q``         ``u_correct/u_item_fifo.entry_q``
=========  =========  ====================================  ==========================================

In the first run with the combining store and the flush, both were well
clear of the margin. The worst register of the combining store, whose judge decides each
frame's mode from the slot lookup, is ``released_tag_q`` at 922.4 ps, and
the flush sequencer's state, which its 32-bit compare of the DMA's produced
index with the reorder buffer's next sequence number feeds, has 2,432.4 ps
(``flops.txt``).

The judge now also compares the frame's whole profile snapshot with every
slot's. We ran ``make pnr-synth UNIT=cbt_combine`` before and after that
change. In both runs the 1,000 worst endpoints start at the ``comb_timeout``
port, whose delay the unit constraints count from the ideal clock, so no
judge path is among them, and the unit grew from 35,289 to 35,632 cells.

The APB paths were measured at their ports (``ports.txt``) and registers
(``flops.txt``):

==========================================  ==============  =============
Path                                        Before the fix  This run
==========================================  ==============  =============
``paddr`` to ``pslverr``                    335.7 ps        1,080.2 ps
                                                            (from
                                                            ``penable``)
``paddr`` to the read data                  368.1 ps        1,808.3 ps
                                                            (to the
                                                            decode)
``paddr`` to the statistics counters        215.8 ps        1,291.9 ps
                                                            (worst
                                                            counter)
registered decode to ``prdata``                             1,075.6 ps
==========================================  ==============  =============

The "before" column gives the lowest figure recorded for each path in the
last two runs before the combining store. In the first run of the merged RTL, before
the fix, none of them was among the 1,000 worst endpoints, so all were above
585 ps, which shows how far these paths moved between runs. The worst path
left in the APB block runs from ``psel`` and ``penable`` through a commit
write into the profile compiler (708.2 ps).

Timing fixes
~~~~~~~~~~~~

The APB address drove about 400 loads in the register block, with 940 ps of
input delay already spent, and its paths to ``pslverr``, the read data
register and the counter clear had fallen to 216 ps in one run. The setup
phase now registers the word address, the write flag, the error decode
(unmapped address, strobes, ``RING_LOG2`` range), a commit flag and the
statistics clear, which needs ``pwdata`` bit 0 and is valid in the setup
phase by APB rules. The access phase multiplexes the read data from those
flops straight to ``prdata``, and the counter read multiplexer in
``cbt_stats`` takes the registered index. Every access still takes two
cycles with no wait state, and an access whose setup phase meets the
internal reset keeps sampling its address until ``pready`` rises, as
before. A read now returns the register's value in the access cycle, one
cycle later than before. ``interface.rst`` does not say in which of the two
cycles a read samples its register. The bound check ``a_decode_matches_access`` ties the decoded address to
``paddr`` in every access phase.

In ingest the path from ``s_axis_soft_tuser`` to ``row_q`` was the worst of
the design at 142 ps. The profile index selects the profile's state, which
decides whether the beat is taken and whether it opens a frame, and the row
and column counters then counted on from a position chosen by ``do_open``,
so the row compare sat behind the lookup. The counters now work out the
next position of an opening beat and of a continuing beat in parallel, and
``do_open`` picks one of them. The logic is the same beat for beat, the
ingest suite and its mutants (m10 to m12) give the same results, and the
frame latency of ``make test SUITE=top`` (``test_line_rate_255_223_depth8``)
is 589 cycles (target 600). That figure is read from the test's log,
because the test itself fails on the model's counter read at 0x0D4 (see the
known issues in ``README.rst``). The path from ``s_axis_soft_tuser`` to
``s_axis_soft_tready``, which is combinational by design because the input
looks at the beat on offer, moved from 310.2 ps to 535.7 ps with it. Ingest
has since put a select on ``tvalid`` at the end of that path. The unit
synthesis of ``make pnr-synth UNIT=cbt_ingest``, with the unit constraints
of the layout, gives that path 585.7 ps before the select and 629.9 ps
after it. ``make synth`` of the whole block has not been run since.

The assigner's sorted queue had no margin at all (0.2 ps). The take stage
decided the accept from the capacity limit and then muxed the entry that
went back into the queue, whose compare ran through all 139 slot
comparators to the slot multiplexers, 44 cells deep. The entry now comes
from one register, it is compared with every slot in the prepare stage, and
the compares are registered inside the queue. The take stage inserts with
these compares, and its capacity tests are registered too, so the accept
only steers the slot multiplexers. Loaded entries and the R successor are
still compared in their own cycle, but from a register. No greedy step takes
a cycle more, and the pass times of ``make test SUITE=engine``
(``test_rs255_cycles``) did not change: at most 3,402 cycles at list size 1
and cost 256 (limit 4,000) and at most 8,045 cycles at list size 4 and cost
640 (limit 12,000).

The output DMA adds a slot or record base to the ring index over the 16
index bits above the offset only, because a full 64-bit sum left 55 ps of
slack. The carry out of those bits selects between the base's upper bits and
a register that holds them plus one, so the sum takes one stage. A data word
gets its sum in the test stage in front of the head, and the record sums are
registered for the DMA's record count and the number after it, so no burst
waits for its address. The frame latency of ``make test SUITE=top``
(``test_line_rate_255_223_depth8``) is 570 cycles (target 600). The rob test
``test_address_carry`` puts both bases just under a 4 GiB line so that the
carry is taken.

The run with both soft engines in the top level first missed the clock by
324 ps in the interpolation engine, where the smallest weighted degree was
found by a chain of compares through the running choice. The choice is now
made by comparing every pair at once.

The first run of the flow failed by 658 ps on the reliability of word entry,
a chain of eight compares that fed the parity bit of the hard word buffer
macros. Word entry now registers the bit magnitudes and takes their minimum
in a tree of three compare levels one stage later.

With the extrinsic output the block grew by about 29,000 cells and the
profile snapshot by 8 bits, and the first ``make synth`` met the clock with
+132.6 ps but left 104 endpoints in 10 groups below the 312 ps aim. The
worst were ingest's paths from ``s_axis_soft_tuser`` (132.6 ps to
``column_q``, 290.9 ps to ``s_axis_soft_tready``) and the factorizer's read
of its node RAMs from ``level_q`` (223.5 ps), units the change did not
touch. Ingest now decodes every profile's opening-beat decisions before the
lookup (valid, may open now, one-column rows), so tuser selects single bits
on its way to ``s_axis_soft_tready`` and the beat counters, and the wide
snapshot goes only into the frame descriptor. Each node RAM row of the
factorizer has its own read address register, loaded at the start of a
shift with the parent bank's base plus the strip minus the row and counted
up with the column, and the checker ``a_read_address`` compares every
enabled read with the old formula. The next run (``make synth
SYNTH_THREADS=3``) gave +332.4 ps with no endpoint below the aim: 398.9 ps
from tuser to ``s_axis_soft_tready``, 576.2 ps to ``column_q``, and no node
RAM read among the 1,000 worst endpoints. The worst path is now word entry's
LLR register into the hard word buffer macro's write data, 20 ps above the
aim, and it was 272.3 ps in another run on nearly the same RTL.

Erasure flags
~~~~~~~~~~~~~

On the RTL with the erasure flags, one run of ``make synth SYNTH_THREADS=3``
missed the clock by 73.4 ps and left 25 endpoints in two groups below the
312 ps aim. The block grew by 67,893 cells, mostly in the Chien search and
the solver, whose locator and evaluator now hold 33 and 32 terms. The table
sets it beside the run of release 1.1 with the extrinsic output.

=================================  ======================  ========================
Figure                             Extrinsic output        Erasure flags
=================================  ======================  ========================
Cells                              1,069,032               1,136,925
Area                               208,643 um\ :sup:`2`    217,152.5 um\ :sup:`2`
Flops                              196,734                 202,453
Worst slack (setup, SS)            +332.4 ps               -73.4 ps
Total negative slack               0 ps                    -224.9 ps
Endpoints below 312 ps             0                       25
Timing met                         yes                     no
=================================  ======================  ========================

The run reports 194 macros. These are the 185 of release 1.0 (see Memories)
and the nine register files of the output DMA's extrinsic queue
(``u_out_dma/u_ext_queue``). The tool's own estimate of the layout calls the
clock met with 5 ps to spare.

These are the units that the erasure flags changed, from ``units.txt``. The
release 1.0 figures are under Per unit.

=============================================  =========  ===================  ========  ======
Instance                                       Cells      Area (um\ :sup:`2`)  Flops     Macros
=============================================  =========  ===================  ========  ======
``g_engine[0].u_engine``                       392,284    57,935.0             70,870    10
``u_chien``                                    84,147     10,915.7             5,925     0
``u_regs``                                     49,554     7,479.2              13,757    0
``u_kes``                                      45,764     5,752.1              2,570     0
``u_rob``                                      22,281     3,312.1              5,395     0
``u_correct``                                  19,847     4,452.4              4,263     4
``u_esc_sched``                                15,533     2,655.9              5,765     0
``u_syndrome``                                 13,717     1,927.6              2,021     0
``u_word_entry``                               9,460      1,957.4              4,181     0
``u_ingest``                                   4,596      711.0                552       0
=============================================  =========  ===================  ========  ======

Every endpoint below the aim is in one of these groups:

=========  =========  ==========================  ======================================
Slack      Endpoints  Start                       End
=========  =========  ==========================  ======================================
-73.4 ps   24         ``u_chien/power_q[16]``     ``u_chien/power_q``, terms 29 to 32
274.3 ps   1          ``s_axis_soft_tuser[19]``   ``s_axis_soft_tready``
=========  =========  ==========================  ======================================

The Chien search builds its scan factors alpha^(-8u) during set-up. In the
second set-up step a chain of multiplies by alpha^-1 in ``cbt_chien`` runs
from ``power_q[16]`` to ``power_q[32]``. Each multiply folds in the field
polynomial when bit 0 falls out, so every link waits for the one before.
With 33 locator terms each half of the chain is 16 links long, twice the 8
of the errors-only search, and the worst path runs through 34 cells. The
squarings take steps 2 to 4, so the sixth set-up step is free for the
powers. We can split the chain in three (terms 1 to 11, 12 to 22 and 23 to
32 in steps 0 to 2) and square in steps 3 to 5, which shortens the longest
chain to 11 links and keeps the set-up at six cycles. The RTL now does
this.

The path from ``s_axis_soft_tuser`` to ``s_axis_soft_tready`` fell from
398.9 ps to 274.3 ps, and the one to ``column_q`` from 576.2 ps to
327.2 ps. The erasure flags add one more per-profile bit (``table_erase_en``)
behind the profile bits of tuser, and the ERASE select in front of the
frame buffer's write data register, which has 430.1 ps. The logic between
tuser and tready did not change. Earlier runs of ``make synth`` gave this
path between 290.9 ps and 535.7 ps, so one run cannot tell whether the
change or the spread between runs moved it.

No other unit that the change touched comes near the aim. The solver's
worst register has 1,243.2 ps, the correction stream's 891.5 ps and the
soft engine's ``u_select/root_q``, behind the n - f select, 591.0 ps
(``flops.txt``). Word entry's LLR register into the hard word buffer's
macro, the worst path of the previous run, is no longer among the 1,000
worst endpoints, which end at 703.3 ps.

Both paths were then fixed in the RTL. The Chien search runs its chain in
thirds as above, and ingest folds the rest of the opening beat's acceptance
into a per-profile vector ahead of the tuser lookup, so tuser picks one
final bit for tready (``table_sof_take``), as it already did for the other
opening-beat decisions. One run of ``make synth SYNTH_THREADS=3`` on the
RTL with both fixes met the clock with no endpoint below the aim.

=================================  ========================
Figure                             Erasure flags, fixed
=================================  ========================
Cells                              1,136,495
Area                               216,960.8 um\ :sup:`2`
Flops                              202,453
Worst slack (setup, SS)            +480.0 ps
Total negative slack               0 ps
Endpoints below 312 ps             0
Timing met                         yes
=================================  ========================

The tool's estimate of the layout then calls the clock met with 140 ps to
spare. In a trial synthesis of the same two changes on a copy, the Chien
search's powers had 538.4 ps, the tuser path to tready 503.3 ps and ingest's
``column_q`` 773.3 ps. The worst path of this run is in the multiplicity
assigner's queue, at +480.0 ps, which is one run, and earlier runs spread by
about 100 ps.

Two changes followed on the way to the release. The correction stream's
decision stage moved into ``cbt_correct_decide``, and the output DMA's byte
packer now writes zeros to its queue in the lanes past a word's last byte (see
Gate-level simulation). ``make synth SYNTH_THREADS=4`` on that final RTL,
which is release 1.2, took 993 s of wall time. The layout of ``cbt_out_dma``
ran beside it for the first 13 minutes, and other work shared the machine, at
a load average between 1.6 and 16.8 (one-minute figure, sampled every 30 s).
The run met the clock with no endpoint below the aim.

=================================  ========================
Figure                             Final RTL
=================================  ========================
Cells                              1,135,714
Area                               216,925.6 um\ :sup:`2`
Flops                              202,453
Macros                             194
Worst slack (setup, SS)            +477.1 ps
Total negative slack               0 ps
Endpoints below 312 ps             0
Unconstrained endpoints            0
Timing met                         yes
=================================  ========================

These are the two units that the changes touched, from ``units.txt``:

=============================================  =========  ===================  ========  ======
Instance                                       Cells      Area (um\ :sup:`2`)  Flops     Macros
=============================================  =========  ===================  ========  ======
``u_correct``                                  19,816     4,450.8              4,263     4
``u_correct/u_decide``                         2,187      385.9                815       0
``u_out_dma``                                  22,496     8,064.5              6,111     18
=============================================  =========  ===================  ========  ======

The worst path runs from ``s_axis_soft_tuser[20]`` to ingest's
``column_q[1]`` through 20 cells, with +477.1 ps after the 940 ps input
budget. The worst register-to-register paths are the soft sorter's
histogram writes (``u_sort/u_hist_ram/mem`` from ``bin_b_q``, +526.9 ps in
each engine). The tuser path to ``s_axis_soft_tready`` has 542.0 ps, the
Chien search's powers 665.2 ps and the multiplicity assigner's queue, the
worst of the previous run at +480.0 ps, 705.8 ps. Neither change touches
ingest, the sorter or the assigner, so these moves are the spread between
runs that small RTL changes cause. The correction stream's worst register
has 749.1 ps and the output DMA's 806.1 ps (``flops.txt``). The tool's
estimate of the layout calls the clock met with 42 ps to spare, against
140 ps in the previous run, with its latest path in the interpolation
engine, from ``u_weight`` into ``memory_q``.

Test-pattern fallback
~~~~~~~~~~~~~~~~~~~~~

Release 1.3 adds the test-pattern fallback (``u_tp``) and changes the
scheduler, the output DMA, the reorder buffer, the registers, retention, the
correction stream and the soft engines. Every run here was ``make synth
SYNTH_THREADS=3``, the one of the RTL as merged on a copy named by
``SYNTH_FILELIST``. That run met the clock with +213.9 ps but left 16
endpoints in one group below the 312 ps aim, all from the release stage's
``list_cand_q`` to the collector's ``read_data_q`` through 30 to 33 cells. A
second run with that path fixed left 48 endpoints in ingest. The release RTL
has both fixes, which are described after the tables.

=================================  ======================  ======================  ======================
Figure                             As merged               List read fixed         Release 1.3
=================================  ======================  ======================  ======================
Cells                              1,563,218               1,562,460               1,563,891
Area                               283,353.7 um\ :sup:`2`  283,401.6 um\ :sup:`2`  283,495.4 um\ :sup:`2`
Flops                              255,095                 255,095                 255,095
Macros                             223                     223                     223
Worst slack (setup, SS)            +213.9 ps               +243.5 ps               +382.2 ps
Total negative slack               0 ps                    0 ps                    0 ps
Endpoints below 312 ps             16                      48                      0
Unconstrained endpoints            0                       0                       0
Timing met                         yes                     yes                     yes
=================================  ======================  ======================  ======================

Against the final RTL of release 1.2 the block grew by 428,177 cells and
52,642 flops, and the fallback takes 395,433 of those cells. The 223 macros
are the 194 of release 1.2, the fallback's four copy banks (8), six more
retention slots (44 macros against 32) and, in the output DMA, a fourth source
and a deeper extrinsic queue for the correction stream (27 against 18). The
run of the release RTL took 615 s of wall time, and the machine's load average
was 24.7 when it started (one-minute figure). We ran the same RTL once more,
differing only in comments and white space, and both runs gave the same
reports. The tool's estimate of the layout calls the clock met with 113 ps to
spare (20 ps on the RTL as merged), with its latest path in the interpolation
engine, from ``u_weight`` into ``memory_q``.

These are the fallback and the units it changed, from ``units.txt`` of the
release run. The three Chien search instances of ``u_patterns`` are the
same, so only the first is listed.

=============================================  =========  ===================  ========  ======
Instance                                       Cells      Area (um\ :sup:`2`)  Flops     Macros
=============================================  =========  ===================  ========  ======
``u_tp``                                       395,433    55,426.8             45,396    8
``u_tp/u_patterns``                            316,166    41,161.5             26,858    0
``u_tp/u_patterns/g_chien[0].u_chien``         82,225     10,647.0             5,928     0
``u_tp/u_patterns/u_kes``                      45,667     5,711.1              2,574     0
``u_tp/u_collect``                             36,930     5,382.2              9,792     0
``u_tp/u_release``                             25,293     3,574.7              4,979     0
``u_tp/u_load``                                6,566      1,026.4              1,396     0
``u_tp/u_delta``                               6,312      1,086.4              2,201     0
``u_tp/g_copy[*].u_ram`` (4)                   74         2,933.1              4         8
``u_tp`` controller and smaller units          4,092      262.5                166       0
``g_engine[0].u_engine``                       392,336    58,020.6             70,946    10
``u_regs``                                     50,930     7,681.9              14,029    0
``u_out_dma``                                  32,896     11,829.4             8,534     27
``u_esc_sched``                                29,632     4,535.3              9,515     0
``u_rob``                                      25,620     3,731.3              5,914     0
``u_correct``                                  21,062     4,492.8              4,277     4
``u_retention``                                1,166      16,220.3             68        44
=============================================  =========  ===================  ========  ======

The collector's list read chose the candidate's buffer with ``list_cand_q``
first and then looked up the entry by address in that buffer, so the
candidate led a chain through the buffer compare and the whole list
multiplexer. The collector now looks up every rank's entry from the address
in parallel, and the candidate picks one of them at the end. Every read
returns the same value in the same cycle. We checked that with the
equivalence checker, which proved the netlist of ``make pnr-synth
UNIT=cbt_tp_collect`` on the changed RTL equal to the collector as merged
(a job like that of ``make equivalence``, run by hand). The suites
``tp_core``, ``tp`` and ``tp_smoke`` pass on both simulators.

The run with only the list read fixed put every bit of ingest's
``ingest_buffer_write_data`` at 243.5 ps from ``s_axis_soft_tuser[20]``. The
same register had 554.5 ps in the run before, and ingest has not changed
since release 1.2, so the spread between runs moved it. Its enable was the
write decision, which waits on the profile lookup of tuser and then drove
nets of 31, 85 and 48 loads. Ingest now loads the frame buffer's bank,
address and data registers on every offered beat, taken or not, so the
lookup no longer reaches their enable. Between writes these registers can
hold a beat that was never taken. The frame buffer does not see it, because
it uses them only with ``ingest_buffer_write_valid``, which is unchanged.
The new check ``a_write_place`` ties bank and address to the written beat's
place, as ``a_write_data`` does for the data.

==========================================================  ==========  ==========
Worst slack of the register (``flops.txt``)                 Before      After
==========================================================  ==========  ==========
``u_tp/u_collect/read_data_q``                               213.9 ps    1,171.8 ps
``u_ingest/ingest_buffer_write_data``                       243.5 ps    1,181.3 ps
==========================================================  ==========  ==========

The "before" figures are from the run as merged and from the run with the
list read fixed. In the release run the closest groups are the soft
engines' factorizer (``gamma_cube_q`` from ``u_roots/want_two_q``, +382.2 ps
in each engine), the encoder's ``snap_gtop_q`` from ``s_axis_enc_tuser``
(394.8 ps) and the assigner's queue (403.5 ps). The RTL of these three has
not changed since release 1.2. The fallback's worst registers are the
set-up powers of its Chien instances (``power_q``, 433.1 ps), which are
425.5 ps in the block's own Chien search. The collector's worst register
has 692.2 ps, and the load, delta and release stages have more than
1,100 ps. Of the other changed units the output DMA's worst register has
700.2 ps, the correction stream's 768.4 ps, the reorder buffer's 800.9 ps,
the registers' 844.5 ps, retention's 924.4 ps and the scheduler's
1,367.2 ps. The tuser path to ``s_axis_soft_tready`` has 476.6 ps.

Release 1.3.1
~~~~~~~~~~~~~

Release 1.3.1 changes the Chien stage (a word every n cycles, eight root
banks and 16 short ones, 16 headers with the syndromes and the profile
fields that shape the decode in a RAM, a set-up that follows n - k for
words of n <= 8), the correction stream and its hard word buffer (eight
slots and a ring of 128 entries for short words), word entry (the ring's
credit), the solver's hand-over, ingest and the deinterleaver (small
frames), the combining store (a write queue in ``cbt_combine_write``) and
the erasure guard in the decision stage, the engines' selector and the
fallback's collector. One run of ``make synth SYNTH_THREADS=3`` on commit
``ae23fac`` took 14 minutes 1 second of wall time and 2.3 GB, with two
layout runs and simulations beside it.

=================================  ======================
Figure                             Release 1.3.1
=================================  ======================
Cells                              1,651,404
Area                               299,518.8 um\ :sup:`2`
Flops                              267,401
Macros                             237
Worst slack (setup, SS)            +426.3 ps
Total negative slack               0 ps
Endpoints below 312 ps             0
Unconstrained endpoints            0
Timing met                         yes
=================================  ======================

Four of the 14 macros more than in release 1.3 are the hard word buffer's
four more slots, and ten hold the Chien header RAM. The Chien stage grew
from 44,546 to 127,435 cells (12,365 flops), most of it the header store,
the short root banks and the per-bank evaluator and field constants of its
Forney pipeline. The worst path runs from ``s_axis_soft_tuser[20]`` to
``s_axis_soft_tready`` (+426.3 ps), and the worst register-to-register path
from the correction stream's item FIFO to its corrected-symbol register
(+501.8 ps). The output DMA's extrinsic packer (``read_ptr_q`` to
``entry_q`` of the fourth source's meta FIFO) fell below the aim in an
earlier run on unchanged RTL of its own, so the margin there rests on this
one run, as for paths near the aim in general.

Release 1.3.2 changed only the output DMA (32 outstanding bursts, the
window test ahead of the issue, ``cbt_seq_window``). One run of ``make
synth SYNTH_THREADS=4`` on commit ``5da4ba8`` took 280 s of wall time and
met the clock with +400.3 ps and no endpoint below the aim, with 1,652,381
cells, 268,130 flops, 299,892.6 um\ :sup:`2` and 237 macros. The DMA grew
from 32,739 to 39,343 cells, most of it the burst and response FIFOs of 32.
Two earlier versions of the same change show how far paths in units that
did not change can move: with 16 outstanding bursts the run gave +129.3 ps
and 1,303 endpoints below the aim, from the combining store's descriptor
FIFO to its stream reader and from word entry into the hard word buffer's
ring, and with 32 and the one-cycle data priority +213.7 ps and six, from
``s_axis_soft_tuser`` to ``u_deinterleave/free_q``. The release 1.3.1 RTL,
synthesized again on the same machine, gave +426.3 ps and 1,651,404 cells
exactly as released, so the tool is repeatable and the movement comes from
the whole block's netlist.

Gate-level simulation
---------------------

``make gls`` runs the netlist of ``make synth`` in the simulator with the
ASAP7 cell models of OpenROAD-flow-scripts (the RVT files and ``empty.v`` of
``platforms/asap7/verilog/stdcell``) and with our own models of the four
SRAM macros the netlist uses (``dv/gls/sram_models.sv``). The target
synthesizes first when the netlist is missing or older than the RTL, the
constraints or the synthesis script. It runs outside CI, and ``make test``
leaves the ``gls`` suite out because the suite is marked to run only when
named.

The suite is marked as gate-level, so the runner starts every register and
macro word as X instead of drawing a random two-state value, and it drops the
cell models' specify blocks, because the netlist has no delays. The macro
models keep to the requirements given above. A single-port read is
registered and the output holds while ``ce_in`` is low and in a write cycle.
A register file writes under ``wmask_in`` and a read of the address being
written returns the old word.

Gate-level names differ from the RTL, so only tests that work at the ports
can run there. Tests that deposit parity flips into a memory cannot. The
suite holds six:

==================================  ==============================================
Test                                Checks
==================================  ==============================================
``test_reset_from_unknown_state``   ``rst_n`` low from time 0 for 8 cycles. Some
                                    data output bits must be X in reset, which
                                    shows that the run started from X. The nine
                                    control outputs named in ``interface.rst``
                                    must be 0 in reset and in the first cycle
                                    after ``rst_n`` rises, and 0 or 1 at every
                                    cycle from the third after the internal
                                    reset ends up to cycle 32. An APB read of
                                    ``ID`` set up in the cycle ``rst_n`` rises
                                    must return 0x4352_0100 without ``pslverr``.
``test_rs40_32_depth2_decoded``     one RS(40,32) frame of depth 2 (3 symbol
                                    errors in the first word, none in the
                                    second) through the top-level bench, with
                                    every record and slot write checked against
                                    the model, then ``PROD_IDX``, the counters
                                    and ``IRQ_STATUS`` read back
``test_rs40_32_depth2_extrinsic``   the same frame on a profile with ``EXT_EN``
                                    set and ``BETA`` 64, with both extrinsic
                                    slots (three bursts a word) compared with
                                    the model, failing unless exactly two
                                    records carry ``EXT_VALID`` and two slots
                                    were compared
``test_rs24_16_depth2_erasures``    one RS(24,16) frame of depth 2 on a profile
                                    with ``ERASE_EN`` set, ``ERASE_MAX`` 4 and
                                    ``MAX_LIST`` 1. One lock loss of 9 beats
                                    gives codeword 0 five erasures and one
                                    error (FAILED with ``ERASE_LIMIT``, not
                                    escalated) and codeword 1 four erasures and
                                    two errors (OK on the hard path). Every
                                    record and slot is checked against the
                                    model, then the counters, among them
                                    ``ERASED_SYMBOLS`` (9)
``test_rs24_12_soft_extrinsic``     one RS(24,12) word of depth 1 on a profile
                                    with ``EXT_EN``, ``BETA`` 20 and
                                    ``MAX_LIST`` 1, picked by the model from
                                    faded words as a hard failure that list
                                    size 1 releases OK. The record, both data
                                    writes and both extrinsic writes (hard path,
                                    then engine) are compared with the model,
                                    and the test fails unless exactly one
                                    record carries ``EXT_VALID``, one slot was
                                    compared and two whole extrinsic writes
                                    were seen
``test_rs40_32_depth2_fallback``    one RS(40,32) frame of depth 2 on a profile
                                    with ``MAX_LIST`` 0, ``TP_ETA`` 4, ``EXT_EN``
                                    and ``BETA`` 21, with ``SCREEN_THR`` at 16.
                                    Word 0 is five symbols from one codeword and
                                    six from another nine symbols away, so the
                                    hard path fails and two patterns decode, one
                                    to each. The fallback releases it OK with
                                    ``TP_FOUND`` 2, and its extrinsic carries
                                    the other codeword's metric. Word 1 has two
                                    strong symbol errors, whose correction both
                                    screens refuse (FAILED, screened). Both must
                                    come through ``TP_ROUTE`` 2 with path soft.
                                    Every record, data write and extrinsic write
                                    is compared with the model, and the
                                    released slot also with a fresh
                                    ``tp_decode``. The test fails unless exactly
                                    one record carries ``EXT_VALID`` and word 0
                                    got two whole extrinsic writes and word 1
                                    one
==================================  ==============================================

These are the results of ``make gls`` on the netlist of the release RTL
(1,038,260 cells, from the ``make synth`` run under Results), with
``GLS_THREADS=2`` on a machine shared with a CI run:

==================================  ======  ==================================================
Test                                Result  Notes
==================================  ======  ==================================================
``test_reset_from_unknown_state``   pass    control outputs 0 throughout reset and known from
                                            the first cycle after ``rst_n`` rises, ``ID`` read
                                            with two wait states. In reset 60 bits of
                                            ``m_axi_awaddr``, all of ``m_axi_wdata`` and all of
                                            ``m_axis_enc_tdata`` were X
``test_rs40_32_depth2_decoded``     pass    both words corrected, records, slots, ``PROD_IDX``,
                                            counters and ``IRQ_STATUS`` equal to the model,
                                            with the stream sources driving X on their idle
                                            data, user and last bits
==================================  ======  ==================================================

The target took 582 s of wall time, most of it in the decode test. The
netlist took about 8 minutes of ``make synth`` with ``SYNTH_THREADS=4``.

The netlist of the RTL with the extrinsic output (1,067,730 cells, from
``make synth`` with ``SYNTH_THREADS=3``) passed all three tests with
``GLS_THREADS=2`` in 1,138 s on a machine at a load of 19 to 26: 82 s for
the reset test, 564 s for the decode test and 419 s for the extrinsic test.
Both words of the extrinsic frame are corrected by the hard path, so the
engines' extrinsic release does not run on the netlist.

The netlist of the RTL with the erasure flags (1,136,495 cells, from
``make synth`` with ``SYNTH_THREADS=3``) ran the two newer tests with
``GLS_THREADS=2`` on a machine at a load of 13 to 16, through the command
below.

.. code-block:: text

   make gls TESTS='test_rs24_16_depth2_erasures|test_rs24_12_soft_extrinsic'

``test_rs24_16_depth2_erasures`` passed. Both records, both slots and the
counters were equal to the model, with 9 erased symbols, 2 words with
erasures and 1 word over ``ERASE_MAX``. It took 878 s of the 1,987 s
of wall time.

``test_rs24_12_soft_extrinsic`` failed on that netlist. The hard path's
data and extrinsic writes went through, and then the bench stopped at
4,833 ns into the test, because ``m_axi_wdata`` held X in a beat that was
accepted. A second run of the test alone with one thread stopped the same
way at 4,918 ns. On the RTL the engine's data write of this word is issued
at about 4,850 ns, its two extrinsic bursts follow up to about 4,910 ns and
the record at 4,940 ns, so the X fell in the engine's release.

The three older tests were not run again on this netlist. The reset test
passed in a run that was stopped during the decode test to free its core.

The X came from the output DMA's byte packer (``cbt_dma_pack``). When k is
not a multiple of 16, the packer filled the lanes past a word's last byte
from its lane register, and no word had written those lanes since reset.
They are never strobed, but the queue RAM's parity covers them, so the
parity check of the last beat turned them into an unknown poisoned flag of
the record, which the netlist then passed into ``STATUS``, ``EXT_VALID``
and ``CORRECTED``. The RTL runs start every register from a random
two-state value, so they could not show it. In silicon the parity agrees
with whatever the lanes hold, so no wrong record reached the ports. The
packer now writes zeros in those lanes, and the ports are unchanged,
because the lanes already left as zeros with their strobes off.

On the netlist of the final RTL (1,135,714 cells, from the ``make synth``
run under Erasure flags) ``make gls GLS_THREADS=2`` passed all five tests in
3,392 s of wall time. A CI run and other work shared the machine, at a load
average between 1.2 and 20.6 over the run.

==================================  ======  ========  ============  ==================================
Test                                Result  Wall      Load average  Notes
==================================  ======  ========  ============  ==================================
``test_reset_from_unknown_state``   pass    46 s      1.7           ``ID`` read with two wait states,
                                                                    control outputs known from the
                                                                    first cycle after ``rst_n``
                                                                    rises, 60 bits of
                                                                    ``m_axi_awaddr``, all 128 of
                                                                    ``m_axi_wdata`` and all 8 of
                                                                    ``m_axis_enc_tdata`` X in reset
``test_rs40_32_depth2_decoded``     pass    1,000 s   2.1 to 20.6
``test_rs40_32_depth2_extrinsic``   pass    587 s     9.0 to 10.0   2 records with ``EXT_VALID``,
                                                                    2 slots compared, 6 extrinsic
                                                                    bursts
``test_rs24_16_depth2_erasures``    pass    485 s     7.6 to 9.9
``test_rs24_12_soft_extrinsic``     pass    1,245 s   1.2 to 14.3   1 record with ``EXT_VALID``,
                                                                    1 slot compared, 2 whole
                                                                    extrinsic writes, no X in any
                                                                    lane of the 27 accepted W beats
==================================  ======  ========  ============  ==================================

The wall times are those that cocotb reports for each test, and the load
is the one-minute figure sampled every 30 s while each test ran. The
engine's release of ``test_rs24_12_soft_extrinsic`` now runs on the
netlist. Its data write ends in a beat whose strobes leave lanes 12 to 15
off, as the hard path's does, and the test logs every accepted beat with
the lanes that hold X, of which there were none.

Before the netlist runs, both new tests passed on the RTL (seeds 1, 2 and
3). Each also failed on the RTL with a planted bug in a copy of the tree,
with the checkers left out as on the netlist. These are deliberate test
bugs, never part of the product:

=============================================  ===============================
Planted bug (mutant table row)                 Result
=============================================  ===============================
ingest stores 0 for unflagged beats and the    both tests fail, the data
LLRs of flagged ones (m57)                     writes differ from the model
the engine's release ends its extrinsic        ``test_rs24_12_soft_extrinsic``
stream for every extrinsic word (m51)          fails with one whole extrinsic
                                               write instead of two, and
                                               ``test_rs24_16_depth2_erasures``
                                               passes
word entry's erased-symbol event comes out of  ``test_rs24_16_depth2_erasures``
reset set (m58), applied together with the     fails with ``ERASED_SYMBOLS``
extrinsic unit's best symbol starting at all   10 instead of 9, and
ones (m48)                                     ``test_rs24_12_soft_extrinsic``
                                               fails on the hard-path
                                               extrinsic write
=============================================  ===============================

An earlier netlist stopped the decode test right after the ``CTRL`` write
that sets ``IN_EN``, because ``s_axis_soft_tready`` was X. The stream
source of the bench drives X on its idle data, user and last bits, and the
soft input's ready then looked at the profile and start-of-frame bits of the
beat on offer even while ``tvalid`` was low. In the RTL the if statements of
ingest took the else branch on X and hid this, while the netlist passed the
X to the port. Ingest now uses ``tvalid`` to choose between the beat's
acceptance and one worked out from the frame state alone, and the run above
is the first with the idle X left on the bench's inputs.

Release with the test-pattern fallback
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

We ran the netlist of release 1.3 from Test-pattern fallback under Results
(1,563,891 cells). ``make gls`` passed all six tests on it with seed 1 in
1,771 s of wall time, at a load average between 4.3 and 16.2. The simulator
held up to 11.6 GiB.

==================================  ======  ========  ============  ==================================
Test                                Result  Wall      Load average  Notes
==================================  ======  ========  ============  ==================================
``test_reset_from_unknown_state``   pass    25 s      12.4          ``ID`` read with two wait states,
                                                                    control outputs known from the
                                                                    first cycle after ``rst_n``
                                                                    rises, 60 bits of
                                                                    ``m_axi_awaddr``, all 128 of
                                                                    ``m_axi_wdata`` and all 8 of
                                                                    ``m_axis_enc_tdata`` X in reset
``test_rs40_32_depth2_decoded``     pass    295 s     8.4 to 16.2
``test_rs40_32_depth2_extrinsic``   pass    239 s     9.3 to 10.2   2 records with ``EXT_VALID``,
                                                                    2 slots compared, 6 extrinsic
                                                                    bursts
``test_rs24_16_depth2_erasures``    pass    207 s     8.4 to 9.3    9 erased symbols, 2 words
                                                                    erased, 1 over ``ERASE_MAX``
``test_rs24_12_soft_extrinsic``     pass    563 s     7.8 to 13.7   1 record with ``EXT_VALID``,
                                                                    1 slot compared, 2 whole
                                                                    extrinsic writes
``test_rs40_32_depth2_fallback``    pass    412 s     4.3 to 8.1    1 record with ``EXT_VALID``,
                                                                    1 slot compared with the model
                                                                    and with ``tp_decode``,
                                                                    ``TP_FOUND`` 2 and 1, extrinsic
                                                                    writes 2 and 1, data writes 2
                                                                    and 2
==================================  ======  ========  ============  ==================================

Wall times and load are taken as for the previous table. Reset from X
leaves every control output known here too. All nine are 0 in reset and
known from the first cycle after ``rst_n`` rises. The two tests that log
the accepted W beats saw 97 of them, and no lane of any held X.

A first ``make gls`` on this netlist was stopped by the kernel for lack of
memory during the decode test, after the reset test had passed, while other
jobs held the rest of the machine's 23 GiB. Before the run above, each test
was also run alone with ``make gls GLS_THREADS=1 TESTS=name``, and all six
passed. Those runs took 37 s (reset), 323 s (decode), 256 s (extrinsic),
292 s (erasures), 611 s (soft extrinsic) and 655 s (fallback) at a load of
5 to 48, with up to 12.3 GiB for the simulator. Three of them had been
stopped for lack of memory and were started again. The netlist needs about
12 GiB free, so a machine shared with other large jobs can stop the run.

Before the netlist runs, the five tests after the reset test passed on the
RTL with the checkers and a random two-state start (seeds 1, 2 and 3), and
all six passed on the RTL from X without the checkers, as on the netlist
(seeds 1 and 2). The reset test cannot pass from a two-state start, because
it checks that the run began from X. The fallback test also failed on the
RTL against two wrong expectations and one planted bug, each in a copy of
the tree, from X and with the checkers left out. These are deliberate test
bugs, never part of the product:

=============================================  ===============================
Wrong expectation or planted bug               Result
=============================================  ===============================
the model's fallback extrinsic uses BETA - 1   fails, 288 values of word 0's
                                               last extrinsic write and slot
                                               differ, and so does the
                                               ``tp_decode`` check
the model's fallback extrinsic leaves the      fails, 32 values of word 0
other codewords out of C                       differ (those with a
                                               competitor)
the pattern stage's release condition is       fails, no record after 36,385
negated (m70)                                  cycles without progress
the collector's merge entry takes OR for AND   passes
(m68)
=============================================  ===============================

The test does not catch m68, which the mutant table lists as killed by
``tp_core::test_codes``. Only one seed ran on the netlist, and every
netlist run was without delays. At gate level the fallback runs on route 2
only, with two outcomes (OK and screened) and up to two codewords found.
Routes 1 and 3, the poisoned, aborted and no-pattern outcomes and a full
fallback queue have no gate-level test and run on the RTL alone. Parity
flips in the fallback's copy cannot run on the netlist, because they are
deposits into a memory whose name the netlist does not keep.

Netlist of release 1.3.1
~~~~~~~~~~~~~~~~~~~~~~~~

We ran the netlist of release 1.3.1 from Results (1,651,404 cells, commit
``ae23fac``) with ``make gls GLS_THREADS=2``. All six tests passed with
seed 1 in 5,040 s of wall time, with layout runs and simulations beside
them, and the simulator held up to 15.1 GB. Reset from X left every
control output known from the first cycle after ``rst_n`` rises. The
fallback's test released the word that two patterns decode (TP_FOUND 2)
with its extrinsic output, each value against the model, and its screen
refused the other. The six tests are those of the release 1.3 table, with
the same checks, so the new hard-path and combining logic runs there at
RS(40,32) and RS(24,16) only, and no short code, ring word or copy stream
runs on the netlist.

Netlist of release 1.3.2
~~~~~~~~~~~~~~~~~~~~~~~~

We ran the netlist of release 1.3.2 (1,652,381 cells, commit ``5da4ba8``)
with ``make gls GLS_THREADS=2``. All six tests passed with seed 1 in 2,178 s
of wall time, beside ``.ci/run``, and the simulator held up to 14.8 GiB.
Reset from X left every control output known from the first cycle after
``rst_n`` rises. The netlist of the version before the last priority mend
(commit ``511bb4f``) passed the same six tests in 2,110 s. The tests run
RS(40,32) and RS(24,16), so the DMA's back-to-back issue of short codes
does not run on the netlist.

Layout
------

The block holds about a million cells, far more than one run of the layout
flow should take, so we lay it out one unit at a time. ``make pnr UNIT=name``
synthesizes the unit with the same script as ``make synth``, hands the
netlist to the OpenROAD flow for ASAP7 and runs it through the flow's last
stage, which fills the rows, writes the final reports and merges the GDS
with KLayout. It then checks the reports and proves the final netlist equal
to the unit's RTL. Every unit uses the same flow settings
(``syn/pnr/config.mk``) and the same constraints (``syn/pnr/cbt_unit.sdc``).
A unit differs only in its top name, in the macros that it holds and the
macros whose pin edge it closes to the router (``syn/pnr/macros.mk``) and,
where the top overrides a unit's defaults, in its parameters
(``syn/pnr/parameters.mk``). All units are read from
``rtl/cbt_top.f``. The results go to ``build/pnr/UNIT``, and
``pnr_summary.txt`` there holds the figures below. ``tools/README.rst`` says
which tool runs each step.

==========================  ==========================================
Setting                     Value
==========================  ==========================================
Clock                       320 MHz (3,125 ps) on ``clk``
Corners                     slow (``WC``) and fast (``BC``), RVT cells
                            and macros, setup and hold at both
Floorplan                   ``CORE_UTILIZATION`` 45%, aspect ratio 1
Pins                        M4 and M5, two tracks apart, die enlarged
                            where the ports need it (see below)
Macro halo                  2 um on each side (``MACRO_PLACE_HALO``)
Macro pins                  pin column halfway between the tracks of
                            the layer above (``POST_MACRO_PLACE_TCL``)
Tracks behind macro pins    closed before the detailed route in the
                            units that list the macro in
                            ``UNIT_PIN_KEEPOUT`` (``PRE_DETAIL_ROUTE_TCL``)
Hold repair margin          20 ps at both corners (``HOLD_SLACK_MARGIN``)
Last stage                  ``finish`` (fill, final report, GDS merge)
Threads                     ``PNR_CORES``, 4 unless given
==========================  ==========================================

The macro Liberty and LEF files of the unit are added to both corners
(``ADDITIONAL_LIBS``, ``ADDITIONAL_LEFS``). They are the PDK's single
characterization, so a macro has the same timing at both corners while the
clock tree is about twice as slow at ``WC``. The skew between a macro and
the registers it feeds therefore grows at the slow corner, and hold there is
judged as well as at the fast one. The macros have no GDS, which
``GDS_ALLOW_EMPTY = fake.*`` allows, so their cells stay empty in the merged
GDS. The report check makes sure that no other cell is left empty.

Unit constraints
~~~~~~~~~~~~~~~~

The unit constraints give every port the same budget as the block's:
940 ps maximum and 40 ps minimum input delay, 940 ps maximum and 20 ps
minimum output delay, 4 fF load and a ``BUFx2_ASAP7_75t_R`` driver, with the
same clock uncertainty. Inside the block ``rst_n`` of a unit comes from the
reset synchronizer, so it is timed like any other input.

In the block, the register at the other end of a unit's port belongs to a
neighbouring unit that hangs on the same clock tree, so its clock arrives
late by the tree's latency, as ours does. The port delays therefore count
from the clock at one of the unit's own flops (``-reference_pin``), not from
the ideal edge at the ``clk`` port. The constraints take the first flop by
instance name (a flop, never a macro), so one file serves every unit
without a list of names.
Before the clock tree is built that pin sees the ideal edge. Afterwards it
sees the propagated latency of each corner, so setup and hold at each corner
count the latency of that corner. In ``cbt_correct``, for example, the
reference flop (``all_high_q``) sees the clock at 183.1 ps at the fast
corner, so an input arrives no earlier than 223.1 ps, while the hard word
buffer macros that it writes see the clock at 88.0 ps.

======================  ========================  ========================
Port model              Inputs                    Outputs
======================  ========================  ========================
ideal edge (before)     hold pessimistic and      hold optimistic and
                        setup optimistic by the   setup pessimistic by the
                        latency of the capturing  latency of the launching
                        register                  register
reference flop (now)    off by the skew between   the same
                        the reference flop and
                        the partner register
======================  ========================  ========================

The model holds only as far as the reference flop stands for the real
partner, whose latency the block's tree will set. Inside one unit the
latency of the register clock pins spreads by 10 to 16 ps at the fast corner
in the units without macros, and by 87 to 149 ps in those with macros,
whose clock pins have the earliest arrivals (table under Results). The
20 ps hold uncertainty is the only allowance for that skew, so the port
paths must be timed again in a layout of the block, where the real
partners exist.

Synthesis reads ``syn/pnr/synth_ideal_clock.sdc`` ahead of the unit
constraints, and ``syn/pnr/synth_reset_cut.sdc`` after them. The first sets
the reference to an empty list, because synthesis reads the constraints
before its registers have cells and times an ideal clock in any case, so
the ports are timed from the clock edge there.

Two other routes were looked at. A virtual clock whose latency followed the
tree, set with the router's own alignment command, gave one latency for both
corners, 202 ps in ``cbt_syndrome``, close to the slow corner, while the
registers saw the clock at about 57 ps at the fast corner. The outputs then
failed hold at the fast corner (722 endpoints, worst -50.3 ps, in a run
without the extracted wires, see Results). A virtual clock with a source
latency for each of ``-min`` and ``-max`` would need numbers of each unit's
tree in the one file. Raising the hold repair's limit on inserted buffers
(``-max_buffer_percent`` of ``repair_timing``) has no variable in the flow
and would need a hook of our own. With the reference flop the repair
inserts far fewer buffers (at most 901, in ``cbt_combine``, for 50,614
cells), so the limit stays at its default.

Reset timing
~~~~~~~~~~~~

Synthesis of a unit reads ``syn/pnr/synth_reset_cut.sdc`` after the unit
constraints, which cuts every asynchronous reset pin. Before placement the
reset net has no buffer tree, so a recovery check on it would charge several
nanoseconds to one net and push synthesis to relax the whole clock. Layout
reads the unit constraints alone, so recovery and removal are timed at every
stage once the flow has buffered the reset net. The report check fails a
unit whose reports hold no path in the ``asynchronous`` group, so the cut
cannot return to layout unnoticed. The unit constraints have no exception.

Pass criteria
~~~~~~~~~~~~~

After the detailed route a hook (``syn/pnr/route_report.tcl``) extracts the
wires with the platform's RC rules and, at each corner of ``CORNERS``,
reports the worst setup path and the worst hold path of each group (``clk``,
and ``asynchronous`` for recovery and removal), lists every endpoint with
negative setup slack and every one with negative hold slack, and reports the
clock latency over the register clock pins. It also counts the routed and
open nets. The flow then checks antennas, fills the rows, writes the final
netlist and merges the GDS. ``syn/pnr/check_reports.py`` reads these
reports and logs and fails the unit on any of these:

* a signal net with two or more pins and no wire,
* a violation in the router's final DRC report, or a count that differs
  from the router's last iteration,
* a negative setup, recovery, hold or removal slack at either corner, or a
  worst path and a list of endpoints that disagree about it,
* a line in the antenna report (``drt_antennas.log``), which lists only
  violations, or a net or pin violation counted in the router's log,
* a GDS merge that left a cell other than an SRAM macro empty, found an
  orphan cell or wrote no GDS,
* a missing report (setup or hold at ``WC`` or ``BC``), a missing path
  group (``clk`` or ``asynchronous``), a path that names no corner or
  another one, a missing count, or a line that it cannot parse.

For each of the four reports ``pnr_summary.txt`` gives the worst slack, the
TNS, the number of failing endpoints and the worst recovery or removal
slack (``setup_wns_wc_ps``, ``hold_wns_wc_ps``, ``setup_wns_bc_ps``,
``hold_wns_bc_ps`` and so on).

The flow repairs timing in three places: setup alone after the floorplan,
then setup and hold after the clock tree and again after the global route,
each time with ``repair_timing`` and a hold margin of 20 ps. The repair
works on the worst slack over both corners. We checked this on the global
route of ``cbt_correct`` with a hold margin of 60 ps and a setup margin of
800 ps, once with the libraries as configured and once with the slow and
fast libraries swapped between ``WC`` and ``BC``. Both runs found the same
4,363 hold and 38 setup endpoints below the margins and left none at either
corner. No repair runs after the detailed route.

``make equivalence UNIT=name`` then proves ``6_final.v``, the netlist that the
final stage writes beside the GDS, equal to the RTL with the macros compared
at their pins, and only a proof passes. ``make pnr`` runs the check after
the proof and fails when either fails.

Antennas, DRC and LVS
~~~~~~~~~~~~~~~~~~~~~

The ASAP7 technology and cell LEF files in the flow carry no antenna rule
(the word does not occur in them), so the flow's antenna check has nothing
to measure and reports 0 violations in every unit. The report check still
reads its report and counts, so that a platform with rules would be judged,
and it writes ``antenna_rules none`` into ``pnr_summary.txt`` so that the
zero is not read as a clean antenna check.

The flow's platform has one KLayout DRC deck (``drc/asap7.lydrc``, written
from the ASAP7 design rule manual by the flow's community) and no LVS deck,
and the PDK's own ``klayout`` folder holds only the technology and layer
files. There is no DRC or LVS sign-off deck for ASAP7 beyond the flow's.

Die size for the ports
~~~~~~~~~~~~~~~~~~~~~~

The pin placer puts the ports on M4 along the left and right edges of the
die and on M5 along the top and bottom, two tracks (96 nm) apart. Most units
have a few hundred to two thousand ports, and their 45% die has room to
spare. Three units carry the profile table through as plain wires and have
little logic behind it, so the same rule leaves them far too little edge.
``cbt_ingest`` takes the table as 6,240 of its 6,952 input and output bits,
for 660 um\ :sup:`2` of cells, and the die that 45% gives it holds about
1,700 pins.

The hook ``syn/pnr/pin_die.tcl`` runs before the floorplan
(``PRE_FLOORPLAN_TCL``). It counts the unit's ports and the area of its cells
and macros. Where the ports would take more than 80% of the pin places on
the edge of the 45% die, it lowers ``CORE_UTILIZATION`` until they take 80%,
and the die grows to fit. The free fifth lets the placer still put each pin
near the logic it drives. Every unit goes through the same rule, and a unit
whose 45% die holds its pins keeps that die. The hook writes one line that
starts with ``pin_die:`` to the floorplan log, with the port count, the cell
area and the core width it chose. The spacing (``PIN_MIN_TRACKS``), the share
(``PIN_SLOT_FILL``) and the layers are set once in ``syn/pnr/config.mk``.
The hook reads the layers under names of its own, because the flow clears
``IO_PLACER_H`` and ``IO_PLACER_V`` before the floorplan.

We kept the platform's pin layers and spacing instead of placing pins on
every track or on M6 and M7 as well. Pins on every track would put
line ends on neighbouring tracks at the die edge, and M6 carries the power
grid, so either would move the problem to the router and to the block's own
layout.

===============  ======  ========================  ===========  ===========  ===========  ==========
Unit             Ports   Cell area (um\ :sup:`2`)  Core at 45%  Core chosen  Utilization  Pin places
===============  ======  ========================  ===========  ===========  ===========  ==========
``cbt_ingest``   6,952   660.2                     38.3 um      204.6 um     1.58%        8,632
``cbt_encoder``  10,479  1,472.2                   57.2 um      310.4 um     1.53%        13,040
``cbt_regs``     10,858  7,167.1                   126.2 um     321.7 um     6.92%        13,512
===============  ======  ========================  ===========  ===========  ===========  ==========

The pin places are those that the pin placer counted on the chosen die.
Every other unit keeps its 45% die. Of the units laid out before the hook,
``cbt_esc_sched`` comes closest, with 2,372 ports in about 3,300 places
(71%), so the earlier results stand and those units were not run again.

Such a die is nearly empty. Its pins sit 100 um and more from the logic, where
in the block the table will come from the register block over whatever
distance the block's floorplan gives, so the port paths of these three units
say little about the block. Their routed cell counts include the tap cells
and port buffers of the large die.

Results
~~~~~~~

These figures were measured by ``make pnr UNIT=name SYNTH_THREADS=3
PNR_CORES=3`` on the release RTL, one unit per run and up to three runs at
once, on a machine shared with other work. The units without macros other
than ``cbt_esc_sched``, ``cbt_factor`` and ``cbt_select`` ran before the
macro pin hook (see Register-file pins in ``cbt_rel_sort``) joined the
configuration, and the hook acts on macros only, so it leaves them as they
were. ``cbt_esc_sched``, ``cbt_factor``, ``cbt_select``, ``cbt_rel_sort``,
``cbt_out_dma``, the four small engine units and ``cbt_flush`` ran last,
after the reads past the end of arrays were given defined values, and the
other units hold none of the changed lines. ``cbt_soft_table`` ran after
the die rule began to count the largest macro (see Die size for the ports),
which changes no other unit. Cells count every instance of the
routed design, tap cells, buffers and macros included, but not the fill
cells that the last stage adds, and the area includes the macros. Nets
counts the signal nets with two or more pins. The time is the wall time of
the flow from floorplan to the GDS merge, and the long times of
``cbt_esc_sched``, ``cbt_factor`` and ``cbt_select`` come from runs beside a
whole ``.ci/run``.

====================  ======  ===============  ==============  ===================  ===========  =========  ======
Unit                  Macros  Cells (netlist)  Cells (routed)  Area (um\ :sup:`2`)  Nets routed  Nets open  Time
====================  ======  ===============  ==============  ===================  ===========  =========  ======
``cbt_ingest``        0       4,579            16,738          1,359.1              18,629       0          105 s
``cbt_deinterleave``  56      5,491            12,439          11,012.0             8,927        0          84 s
``cbt_combine``       64      36,093           49,507          30,163.1             44,195       0          168 s
``cbt_word_entry``    0       13,793           16,387          2,251.5              16,173       0          75 s
``cbt_retention``     32      3,003            7,428           12,629.3             5,292        0          72 s
``cbt_syndrome``      0       11,139           13,481          1,613.7              13,327       0          77 s
``cbt_kes``           0       26,108           30,497          3,556.4              30,122       0          131 s
``cbt_chien``         0       44,546           51,612          6,281.4              50,925       0          109 s
``cbt_correct``       4       17,568           21,372          4,186.4              21,478       0          82 s
``cbt_esc_sched``     0       22,464           26,376          3,577.6              26,093       0          362 s
``cbt_rel_frontend``  3       4,173            5,293           1,776.8              4,679        0          58 s
``cbt_rel_sort``      2       10,454           12,161          2,180.2              11,273       0          124 s
``cbt_mult_assign``   0       30,398           33,940          4,641.8              32,874       0          100 s
``cbt_reencode``      2       25,165           29,099          4,515.9              28,364       0          98 s
``cbt_interp``        0       107,595          127,796         16,593.5             124,206      0          266 s
``cbt_factor``        0       86,418           93,051          12,587.9             90,384       0          1069 s
``cbt_select``        0       105,788          116,466         14,982.4             113,662      0          1298 s
``cbt_soft_rows``     2       1,428            2,440           786.2                2,155        0          74 s
``cbt_soft_table``    1       113              657             411.7                306          0          52 s
``cbt_soft_feed``     0       569              829             89.6                 856          0          59 s
``cbt_soft_chunks``   0       10,627           12,517          1,649.2              12,241       0          93 s
``cbt_rob``           0       19,172           21,617          3,047.4              20,855       0          110 s
``cbt_out_dma``       9       11,482           16,460          4,104.3              14,990       0          90 s
``cbt_flush``         0       66               171             15.3                 212          0          54 s
``cbt_encoder``       0       10,827           27,481          2,290.0              23,543       0          117 s
``cbt_regs``          0       48,597           73,843          8,659.4              64,465       0          161 s
====================  ======  ===============  ==============  ===================  ===========  =========  ======

====================  =============  =============  ============  ============  ===========  ===  =======  ===========  =======
Unit                  Setup WNS, WC  Setup TNS, WC  Hold WNS, BC  Hold TNS, BC  Removal, BC  DRC  Antenna  Equivalence  Verdict
====================  =============  =============  ============  ============  ===========  ===  =======  ===========  =======
``cbt_ingest``        +473.7 ps      0.0 ps         +20.0 ps      0.0 ps        +20.0 ps     0    0        proven       pass
``cbt_deinterleave``  +1,216.3 ps    0.0 ps         +20.0 ps      0.0 ps        +20.6 ps     0    0        proven       pass
``cbt_combine``       +781.6 ps      0.0 ps         +18.0 ps      0.0 ps        +41.3 ps     0    0        proven       pass
``cbt_word_entry``    +945.8 ps      0.0 ps         +19.0 ps      0.0 ps        +21.6 ps     0    0        proven       pass
``cbt_retention``     +885.0 ps      0.0 ps         +22.6 ps      0.0 ps        +27.6 ps     0    0        proven       pass
``cbt_syndrome``      +1,083.5 ps    0.0 ps         +21.4 ps      0.0 ps        +24.8 ps     0    0        proven       pass
``cbt_kes``           +1,528.6 ps    0.0 ps         +21.1 ps      0.0 ps        +27.8 ps     0    0        proven       pass
``cbt_chien``         +1,724.0 ps    0.0 ps         +18.1 ps      0.0 ps        +20.7 ps     0    0        proven       pass
``cbt_correct``       +215.5 ps      0.0 ps         +18.9 ps      0.0 ps        +47.2 ps     0    0        proven       pass
``cbt_esc_sched``     +689.4 ps      0.0 ps         +20.7 ps      0.0 ps        +28.5 ps     0    0        proven       pass
``cbt_rel_frontend``  +1,530.7 ps    0.0 ps         +18.6 ps      0.0 ps        +23.7 ps     0    0        proven       pass
``cbt_rel_sort``      +1,349.9 ps    0.0 ps         +19.9 ps      0.0 ps        +44.5 ps     0    0        proven       pass
``cbt_mult_assign``   +1,164.9 ps    0.0 ps         +19.1 ps      0.0 ps        +32.8 ps     0    0        proven       pass
``cbt_reencode``      +1,202.8 ps    0.0 ps         +18.0 ps      0.0 ps        +27.7 ps     0    0        proven       pass
``cbt_interp``        +669.8 ps      0.0 ps         +18.4 ps      0.0 ps        +26.6 ps     0    0        proven       pass
``cbt_factor``        +1,208.2 ps    0.0 ps         +19.6 ps      0.0 ps        +27.5 ps     0    0        proven       pass
``cbt_select``        +1,078.0 ps    0.0 ps         +18.6 ps      0.0 ps        +20.8 ps     0    0        proven       pass
``cbt_soft_rows``     +714.9 ps      0.0 ps         +20.1 ps      0.0 ps        +21.3 ps     0    0        proven       pass
``cbt_soft_table``    +1,533.4 ps    0.0 ps         +18.8 ps      0.0 ps        +22.5 ps     0    0        proven       pass
``cbt_soft_feed``     +167.8 ps      0.0 ps         +20.6 ps      0.0 ps        +21.0 ps     0    0        proven       pass
``cbt_soft_chunks``   +984.8 ps      0.0 ps         +21.3 ps      0.0 ps        +24.5 ps     0    0        proven       pass
``cbt_rob``           +1,077.9 ps    0.0 ps         +20.0 ps      0.0 ps        +43.0 ps     0    0        proven       pass
``cbt_out_dma``       +414.1 ps      0.0 ps         +19.6 ps      0.0 ps        +26.1 ps     0    0        proven       pass
``cbt_flush``         +913.4 ps      0.0 ps         +25.4 ps      0.0 ps        +25.4 ps     0    0        proven       pass
``cbt_encoder``       +618.7 ps      0.0 ps         +20.3 ps      0.0 ps        +111.7 ps    0    0        proven       pass
``cbt_regs``          +932.3 ps      0.0 ps         +21.3 ps      0.0 ps        +46.5 ps     0    0        proven       pass
====================  =============  =============  ============  ============  ===========  ===  =======  ===========  =======

====================  =================  =================  =================  =================
Unit                  Clock latency, BC  Clock latency, WC  Hold buffers, CTS  Hold buffers, GRT
====================  =================  =================  =================  =================
``cbt_ingest``        141.0 to 153.4 ps  264.2 to 288.4 ps  0                  0
``cbt_deinterleave``  114.6 to 276.4 ps  201.0 to 530.4 ps  244                438
``cbt_combine``       162.2 to 219.5 ps  303.9 to 401.0 ps  593                139
``cbt_word_entry``    88.7 to 105.3 ps   171.0 to 194.1 ps  20                 20
``cbt_retention``     113.1 to 236.2 ps  198.8 to 433.6 ps  2                  0
``cbt_syndrome``      75.5 to 88.1 ps    146.1 to 165.4 ps  1                  0
``cbt_kes``           103.5 to 115.6 ps  185.8 to 203.0 ps  1                  0
``cbt_chien``         121.8 to 139.5 ps  221.8 to 245.3 ps  413                50
``cbt_correct``       81.1 to 179.9 ps   145.8 to 330.4 ps  79                 7
``cbt_esc_sched``     118.4 to 132.8 ps  209.9 to 232.9 ps  22                 1
``cbt_rel_frontend``  47.9 to 114.8 ps   90.9 to 228.6 ps   23                 6
``cbt_rel_sort``      66.9 to 154.4 ps   119.8 to 284.5 ps  141                1
``cbt_mult_assign``   114.7 to 129.2 ps  212.2 to 234.2 ps  809                5
``cbt_reencode``      65.9 to 132.1 ps   119.8 to 241.0 ps  972                66
``cbt_interp``        165.7 to 189.1 ps  300.6 to 327.7 ps  5444               32
``cbt_factor``        147.3 to 167.9 ps  273.3 to 300.9 ps  266                3
``cbt_select``        147.0 to 172.1 ps  270.8 to 301.8 ps  1327               76
``cbt_soft_rows``     50.7 to 103.5 ps   100.5 to 204.5 ps  4                  0
``cbt_soft_table``    27.7 to 42.3 ps    53.9 to 84.9 ps    18                 1
``cbt_soft_feed``     32.3 to 38.3 ps    64.8 to 75.5 ps    1                  0
``cbt_soft_chunks``   81.8 to 92.9 ps    158.3 to 178.3 ps  1                  0
``cbt_rob``           98.4 to 111.8 ps   184.8 to 205.0 ps  3                  0
``cbt_out_dma``       87.7 to 188.2 ps   159.2 to 352.1 ps  536                5
``cbt_flush``         2.4 to 3.0 ps      4.5 to 6.0 ps      1                  0
``cbt_encoder``       139.4 to 152.8 ps  249.1 to 275.5 ps  3                  0
``cbt_regs``          212.0 to 253.0 ps  368.9 to 424.5 ps  7                  74
====================  =================  =================  =================  =================

The setup column is the worst of the data and recovery checks, and the hold
column the worst of the data and removal checks. Every final netlist was
proven equal to its RTL (exit 0 of the checker, with the macros compared at
their pins and the reference's x kept strict), and every merged GDS left
only the unit's SRAM macros empty. Every unit passes. The worst setup slack
is +167.8 ps in ``cbt_soft_feed``, and +215.5 ps in ``cbt_correct``, on the
hard word buffer's macros. The worst hold slack is +18.0 ps. The antenna column is 0 because ASAP7 has no
antenna rules (see Antennas, DRC and LVS).

The clock latency is the earliest and the latest arrival at a register or
macro clock pin on the extracted wires. The hold buffers are those that the
repair inserted after the clock tree and after the global route. The routed
wires took at most a few picoseconds off the 20 ps margin that the repair
aims at.

Before the release the route hook extracted the wires but never read them
back, and the router gives the timer the extracted wires only through SPEF.
The timing reports of those runs, the hold failures below among them, were
therefore taken without wire delays, and their clock latencies were about
two thirds of the figures above. The hook now writes and reads
``5_route.spef``, and the report check fails a unit without it.

Units of the soft engine, the register block, ingest and the encoder
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The seven units of the soft engine that hold most of its logic are laid
out alone, and engine 0 and engine 1 are the same RTL. ``cbt_regs``,
``cbt_ingest`` and ``cbt_encoder`` get the larger die of the rule under Die
size for the ports, so their port paths run 100 um and more from the pins
to the logic and say little about the block. The largest run,
``cbt_interp``, took at most 2.9 GB of memory with the equivalence check.

``cbt_factor`` and ``cbt_select`` used to read past the end of arrays whose
depth is not a power of two (the 387-word node RAM, ``chosen_q``,
``capture_q``, ``root_low_q`` and ``ram_write_data`` in the factorizer,
``start_q`` and ``step_q`` of the rebuild and ``slot_read_data`` in the
selector). Their reference then held an x at each such read, and the check,
which demands that the netlist agree with every value an x can take, gave
no answer in 1,800 s, also with ``rst_n`` named as the reset and on the
synthesis netlist instead of the routed one. With the x taken as don't-care
both were proven in about a minute, which showed that these reads were what
blocked the proof. Every such read in the RTL now returns a defined value
(0 or an empty register), the elaboration check reports none, and both
units are proven with the x kept strict like every other unit.

Register-file pins in ``cbt_rel_sort``
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``cbt_rel_sort`` holds its list memory in two ``fakeregfile_128x64`` banks
of 8.4 by 33.6 um. Each has about 200 M4 pins in one column on one edge,
three tracks apart, and M4 supply straps every 0.384 um that begin one
track (48 nm) behind the pin edge. In ``fakeregfile_64x64`` the straps are
half as dense and begin two tracks in.

The unit used to end the detailed route with 356 violations, all on M4 and
M5 at the pin edge of one bank, between the wires to its pins and its own
straps (metal, end-of-line and corner spacing). The macro placer
turns both banks so that their pins face right, and the failing bank was
the one whose pins faced the other bank across a 2.3 um channel, so we took
the channel for the cause. It was not. With ``MACRO_PLACE_HALO`` at 10 um
on the command line the channel was 10 um wide and held cells, and the same
bank still failed (323 violations). That trial ran in its own ``PNR_DIR``
and is not part of the tables.

What sets the failing bank apart is where its pin column lies on the M5
tracks (48 nm pitch). The router enters a pin that lies on an M5 track with
a via in the pin. The via's M4 landing is 46 nm wide, wider than the 24 nm
pin, and reaches within 13 nm of the strap beside the pin. In the failing
bank the pin centres were 1 nm from an M5 track, in both the 2 um and the
10 um runs. In the other bank they were 14 and 15 nm off, and the router
took each wire out sideways on M4 and put the via outside the macro. Two
detailed routes run by hand without timing from the global route of the
2 um run, telling the router which layers may keep vias inside pins
(``-via_in_pin_bottom_layer`` and ``-via_in_pin_top_layer``, on M1 to M3
and on M4 to M5), left the count at 356, as did the same route without
these options.

The hook ``syn/pnr/macro_pin_tracks.tcl`` runs after the macro placer
(``POST_MACRO_PLACE_TCL``). It moves each macro, by less than half a track
pitch, so that the centre of its pin column sits halfway between two
tracks of the layer above the pin layer, and writes a line starting with
``macro_pin_tracks:`` to the macro placement log for each macro. In
``cbt_rel_sort`` the banks moved by 23 and 9 nm, the placer's arrangement
stayed as it was, and the route closed with no violation. The halo stays
at 2 um.

The hook acts on every macro, so it can change the layout of every unit
with macros. Every unit with macros in the tables above ran with it.

Neither bank's write mask is used (``wmask_in`` is tied high), and each
bank stores 17 of its 64 bits, so 111 of the pins on each edge are tie-offs
that still need wires.

Tracks behind the pin edge in ``cbt_out_dma``
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

With its pin column halfway between two M5 tracks, a ``fakeregfile_128x64``
still has one M5 track over the macro 12 nm behind the inner edge of its
pins. A via on that track lays its 46 nm M4 landing across the inner edge,
and wherever the pin lies in line with a supply strap, as two pins in every
eight do, the landing runs onto the strap that begins 24 nm behind the
pins. No position of the macro avoids this, because with a pitch of 48 nm
there is always a track less than one pitch behind the pins. The router
normally takes every pin outwards, on the tracks 12, 60 and 108 nm beyond
the outer pin edge, and leaves that track alone.

The output DMA with its burst and response FIFOs of 16 (38,042 cells and 27
macros in synthesis) ended its detailed route with six violations at two
such pins, ``rdata_out[32]`` of
``u_ext_queue/g_src[3].u_pack.u_queue_ram/g_sram.g_slice[1]`` (net
``_05270_``) and ``rdata_out[8]`` of ``g_src[2]`` ``g_slice[0]`` in the same
queue (net ``_04926_``). Both nets run from the pin along the macro and
past its end, to cells about 49 um and 5 um north of the pin. The tracks
outside the pins were taken there by the wires of neighbouring pins, so the
router put the via on the track behind the pin and ran M5 over the macro.
Each landing, with a patch of M4 beside it, shorted the strap (``VSS`` and
``VDD``) and came within 16 nm of the macro's M4 obstruction, which the
router reports as a metal and an end-of-line spacing fault, and the
extraction after the route stopped at the shorts (RCX-0577).

``syn/pnr/macro_pin_keepout.tcl`` runs before the detailed route
(``PRE_DETAIL_ROUTE_TCL``) in every unit that names macros in
``UNIT_PIN_KEEPOUT`` of ``syn/pnr/macros.mk``. At each such macro it covers
every track of the layer above between the pin column and the macro's own
obstruction on the pin layer with an obstruction one wire (24 nm) wide over
the height of the macro, so the router must take the pins outwards. The
obstruction keeps the wire spacing of 24 nm to the first track outside,
which stays open. It is left out where a supply stripe already lies on the
track, and the hook writes a line starting with ``macro_pin_keepout:`` for
each macro to the route log. Only ``cbt_out_dma`` lists a macro
(``fakeregfile_128x64``), and the hook closes two tracks at each of its 15
such macros, three of which have a stripe on both. In every other unit
``PRE_DETAIL_ROUTE_TCL`` is empty, so their layouts stay as they were.

We laid out both units with ``make pnr UNIT=name SYNTH_THREADS=3
PNR_CORES=3`` on commit ``6229799``, one after the other, with other work
on the machine. In ``cbt_out_dma`` every stage up to the global route wrote
the same database as the failing run (the flow's checksums of the ``.odb``
files match), so the obstructions are the only change, and both nets now
leave their pins on the first track outside. ``cbt_rel_sort`` holds two
``fakeregfile_128x64`` banks, lists neither and runs without the hook. Its
figures equal its row under Layout after the extrinsic output in every
column but the time. Both units pass every check of ``make pnr``.

=================================  =========================  =========================
Figure                             ``cbt_out_dma``            ``cbt_rel_sort``
=================================  =========================  =========================
Cells (netlist)                    38,042                     10,454
Cells (routed)                     49,070                     12,161
Flops (netlist)                    9,398                      2,675
Macros                             27                         2
Area                               13,238.5 um\ :sup:`2`      2,180.2 um\ :sup:`2`
Nets routed and open               46,685 and 0               11,273 and 0
Setup, WC                          +311.9 ps                  +1,349.9 ps
Hold, WC                           +21.1 ps                   +35.0 ps
Setup, BC                          +968.6 ps                  +1,750.4 ps
Hold, BC                           +17.9 ps                   +19.9 ps
Clock latency, BC                  105.0 to 240.4 ps          66.9 to 154.4 ps
Clock latency, WC                  188.5 to 436.2 ps          119.8 to 284.5 ps
Hold buffers, CTS and GRT          338 and 104                141 and 1
DRC violations                     0                          0
Antenna violations                 0 (no rules in the PDK)    0 (no rules in the PDK)
Equivalence                        proven (exit 0)            proven (exit 0)
Flow time                          121 s                      51 s
Wall time of ``make pnr``          149 s                      56 s
Memory                             1,116 MiB                  429 MiB
=================================  =========================  =========================

Each slack is the worst of its check over the ``clk`` and ``asynchronous``
groups, and the memory is the largest resident size of any process of the
whole ``make pnr``, as under Layout at both corners. In ``cbt_out_dma`` the
worst setup path at ``WC`` runs from ``cons_idx[0]`` to
``data_head_distance_q[31]``, and the worst hold path at ``BC`` from
``u_aw_slice.skid_data_q[63]`` to ``u_aw_slice.main_data_q[63]``. The unit's
own synthesis gave +76.7 ps and left 27 endpoints in seven groups below the
312 ps aim, all from ``cons_idx`` to the distance registers, timed from the
ideal clock with the whole 940 ps input budget.

The DMA of release 1.3.2 holds 32 outstanding bursts and keeps data first
after a record until the next burst issues. We laid it out again on that
RTL (commit ``5da4ba8``, with the hook above) with the same command, and it
passes every check of ``make pnr``: 41,784 cells and 10,414 flops in its
own synthesis (+78.1 ps, 26 endpoints below the aim, all from the input
ports), 54,526 cells and 13,872.2 um\ :sup:`2` routed, 27 macros, 51,246
nets routed and none open, setup +344.6 ps at ``WC`` and +955.3 ps at
``BC``, hold +24.6 ps at ``WC`` and +19.1 ps at ``BC``, removal +46.8 ps
and +33.9 ps, no DRC violation, and the final netlist proven equal to the
RTL (exit 0). The flow took 115 s and the whole ``make pnr`` 140 s, at
most 1,191 MiB, beside the gate-level run and ``.ci/run``. A run of the
version just before, with the priority given for one cycle only (commit
``39f02d1``), passed as well, with +340.2 ps and +18.7 ps as its worst
setup and hold.

The other units with ``fakeregfile_128x64`` (``cbt_rel_sort``,
``cbt_soft_rows`` and ``cbt_soft_engine``) do not list it. They passed in
their last runs, but a placement that crowds the outside tracks at a pin
edge can end their route in the same way, and listing the macro for them
would change their layouts.

Coverage of the block
~~~~~~~~~~~~~~~~~~~~~

The top level (``cbt_top``, 1,563,891 cells in the synthesis of release
1.3) is too large to lay out whole in this flow on the shared machine. The
largest runs so far, the whole soft engine (391,396 cells) and the whole
test-pattern decoder (386,201 cells), reached 7.7 GB and 7.4 GB, and at
that rate the top level would take about 30 GB, more than the machine's 24
GB. Every module of the block is laid out inside one of the units in the
first table below, except the two in the second. Until release 1.3 the
soft engine was laid out only unit by unit, with its controller not laid
out alone.

==========================  ==================================================
Unit laid out alone         Modules inside it
==========================  ==================================================
``cbt_regs``                ``cbt_profile_compile``, ``cbt_stats``, ``cbt_irq``
``cbt_encoder``             ``cbt_reg_slice``, ``cbt_gf_mul``
``cbt_ingest``
``cbt_deinterleave``        ``cbt_ram_sp``, ``cbt_fifo``
``cbt_combine``             ``cbt_combine_read``, ``cbt_ram_sp``, ``cbt_fifo``,
                            ``cbt_reg_slice``
``cbt_word_entry``          ``cbt_fifo``
``cbt_retention``           ``cbt_ram_sp``
``cbt_syndrome``            ``cbt_gf_mul``
``cbt_kes``                 ``cbt_kes_pe``
``cbt_chien``               ``cbt_gf_mul``, ``cbt_gf_inv``
``cbt_correct``             ``cbt_correct_decide``, ``cbt_hard_buf``, ``cbt_fifo``,
                            ``cbt_reg_slice``, ``cbt_gf_mul``
``cbt_esc_sched``
``cbt_rob``
``cbt_out_dma``             ``cbt_dma_pack``, ``cbt_ram_1r1w``, ``cbt_fifo``,
                            ``cbt_reg_slice``
``cbt_rel_frontend``        ``cbt_ram_sp``
``cbt_rel_sort``            ``cbt_ram_1r1w``
``cbt_mult_assign``         ``cbt_mult_queue``, ``cbt_mult_limit``
``cbt_reencode``            ``cbt_reencode_chain``, ``cbt_ram_sp``, ``cbt_gf_inv``
``cbt_interp``              ``cbt_interp_weight``, ``cbt_gf_mul``, ``cbt_gf_inv``
``cbt_factor``              ``cbt_factor_roots``, ``cbt_ram_1r1w``
``cbt_select``              ``cbt_rebuild`` (with a ``cbt_kes`` of its own),
                            ``cbt_ram_sp``, ``cbt_fifo``, ``cbt_gf_inv``
``cbt_soft_rows``           ``cbt_ram_1r1w``
``cbt_soft_table``          ``cbt_ram_sp``
``cbt_soft_feed``
``cbt_soft_chunks``
``cbt_flush``
``cbt_soft_engine``         every unit of the engine above from
                            ``cbt_rel_frontend`` to ``cbt_soft_chunks``, with
                            ``cbt_soft_release``, ``cbt_extrinsic`` and the
                            engine's controller
``cbt_tp``                  ``cbt_tp_load``, ``cbt_tp_delta``,
                            ``cbt_tp_patterns`` (with a ``cbt_kes``, three
                            ``cbt_chien`` and a ``cbt_fifo``),
                            ``cbt_tp_collect``, ``cbt_tp_release`` (with
                            ``cbt_extrinsic``, ``cbt_fifo`` and
                            ``cbt_gf_mul``) and ``cbt_ram_sp``, each module
                            also laid out alone
==========================  ==================================================

==============================  =============================================
Not laid out alone              Contents
==============================  =============================================
``cbt_top``                     the unit instances, the wiring between them
                                and its own glue logic
``cbt_reset_sync``              the reset synchronizer, two flops, whose core
                                is too small for the power grid (the flow
                                stops at PDN generation)
==============================  =============================================

In synthesis the engine's controller came to 4,856 cells with 889 flops in
engine 0 (with the small units that are not broken out in the table under
Per unit), and the top level's own logic with the flush sequencer and the
reset synchronizer to 9,047 cells. ``cbt_soft_rows`` holds the same register file as
``cbt_rel_sort`` and routes cleanly with the macro pin hook.

Hold at the input ports
~~~~~~~~~~~~~~~~~~~~~~~

With the port delays counted from the ideal edge, three units failed hold at
the fast corner on paths from input ports, and in all three the repair
stopped at the resizer's limit on inserted buffers. Those runs lacked the
wire delays (see above), but the cause does not depend on them: the input's
earliest arrival ignored the latency of the partner's clock, while the
capturing register saw the whole tree. With the reference flop all three
pass without a change of RTL or an exception.

====================  =========================================  ================  ============
Unit                  Worst path, port to register               Ideal edge        Reference
                                                                 (before)          flop (now)
====================  =========================================  ================  ============
``cbt_correct``       ``entry_hbuf_wr_data`` to ``wd_in`` of      -77.2 ps         +99.6 ps
                      the hard word buffer macros
``cbt_out_dma``       ``cons_idx`` to ``rec_distance_q``          -107.2 ps        +23.9 ps
``cbt_deinterleave``  ``ingest_buffer_close_desc`` to             -165.8 ps        +20.5 ps
                      ``u_close_fifo.entry_q``
====================  =========================================  ================  ============

In ``cbt_out_dma`` and ``cbt_deinterleave`` the reference flop and the
capturing register see the clock within 16 ps of each other, so these paths
hold as a register-to-register path of the block would. The write data of
the hard word buffer is different. It runs from the port to the macros
through one input buffer, and it holds by 99.6 ps only because the reference
flop sees the clock at 183.1 ps and the macros at 88.0 ps. If word entry's
write register sits as early in the block's tree as these macros do, the
slack is about 4.5 ps, and earlier still, it fails. This is the first path
to time again in a layout of the block. A flop in front of the macro would
fix it in the RTL at the cost of a cycle of the hard buffer write, and we
have not made that change.

Layout after the extrinsic output
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The extrinsic output changed five units and added two, so we laid these out
again on the integrated RTL (before the ingest and factorizer timing fixes) with ``make pnr UNIT=name SYNTH_THREADS=3
PNR_CORES=3``, one run at a time:
``cbt_correct``, ``cbt_out_dma``, ``cbt_rob``, ``cbt_regs``, ``cbt_select``
and the new ``cbt_soft_release`` and ``cbt_extrinsic``. No setting or
constraint changed apart from the macro list of ``cbt_out_dma``. Its
extrinsic chunk stores are ``fakeregfile_128x64`` register files, three
width slices for each of the three sources, so ``syn/pnr/macros.mk`` now
names both register files for that unit. ``cbt_soft_release`` is laid out
as a unit of its own, with ``cbt_extrinsic`` inside it. It holds no macro,
because the word and LLR memories it reads stay in ``cbt_select`` and the
engine.

====================  ======  ===============  ==============  ===================  ===========  =========  ======
Unit                  Macros  Cells (netlist)  Cells (routed)  Area (um\ :sup:`2`)  Nets routed  Nets open  Time
====================  ======  ===============  ==============  ===================  ===========  =========  ======
``cbt_correct``       4       18,848           23,467          4,407.0              22,897       0          100 s
``cbt_select``        0       105,358          115,835         14,933.9             113,047      0          597 s
``cbt_soft_release``  0       3,949            4,751           605.9                4,819        0          99 s
``cbt_extrinsic``     0       2,119            2,617           304.5                2,809        0          38 s
``cbt_rob``           0       21,598           24,313          3,395.8              23,897       0          198 s
``cbt_out_dma``       18      24,531           33,197          8,774.5              30,992       0          377 s
``cbt_regs``          0       49,809           77,119          8,936.1              66,966       0          453 s
====================  ======  ===============  ==============  ===================  ===========  =========  ======

====================  =============  =============  ============  ============  ===========  ===  =======  ===========  =======
Unit                  Setup WNS, WC  Setup TNS, WC  Hold WNS, BC  Hold TNS, BC  Removal, BC  DRC  Antenna  Equivalence  Verdict
====================  =============  =============  ============  ============  ===========  ===  =======  ===========  =======
``cbt_correct``       +676.8 ps      0.0 ps         +18.8 ps      0.0 ps        +21.0 ps     0    0        proven       pass
``cbt_select``        +1,078.6 ps    0.0 ps         +18.0 ps      0.0 ps        +25.7 ps     0    0        proven       pass
``cbt_soft_release``  +858.2 ps      0.0 ps         +20.9 ps      0.0 ps        +23.7 ps     0    0        proven       pass
``cbt_extrinsic``     +820.8 ps      0.0 ps         +20.7 ps      0.0 ps        +24.4 ps     0    0        proven       pass
``cbt_rob``           +800.3 ps      0.0 ps         +20.6 ps      0.0 ps        +44.4 ps     0    0        proven       pass
``cbt_out_dma``       +401.4 ps      0.0 ps         +16.0 ps      0.0 ps        +16.0 ps     0    0        proven       pass
``cbt_regs``          +902.8 ps      0.0 ps         +19.4 ps      0.0 ps        +119.6 ps    0    0        proven       pass
====================  =============  =============  ============  ============  ===========  ===  =======  ===========  =======

====================  =================  =================  =================  =================
Unit                  Clock latency, BC  Clock latency, WC  Hold buffers, CTS  Hold buffers, GRT
====================  =================  =================  =================  =================
``cbt_correct``       57.0 to 173.4 ps   109.4 to 327.0 ps  52                 29
``cbt_select``        147.7 to 166.7 ps  269.1 to 293.9 ps  1205               157
``cbt_soft_release``  61.3 to 70.5 ps    118.1 to 133.5 ps  58                 0
``cbt_extrinsic``     45.9 to 52.8 ps    88.8 to 100.0 ps   1                  0
``cbt_rob``           95.9 to 110.8 ps   183.1 to 207.0 ps  4                  0
``cbt_out_dma``       94.3 to 226.7 ps   172.4 to 420.5 ps  648                117
``cbt_regs``          209.5 to 250.0 ps  375.2 to 424.2 ps  4                  17
====================  =================  =================  =================  =================

The die rule still gives ``cbt_regs`` a larger die. It now has 11,055 ports
and 7,352.0 um\ :sup:`2` of cells, and the hook chose a 327.6 um core
(6.85%), where the pin placer counted 13,760 places.

The worst setup slack of these units is +401.4 ps in ``cbt_out_dma``, and
``cbt_correct`` went from +215.5 ps to +676.8 ps. In ``cbt_out_dma`` the hold slack
is +16.0 ps, at both a data and a removal check. It is positive, but the
routed wires took 4 ps off the 20 ps that the repair aims at. Note that ``cbt_out_dma`` more than
doubled in area (4,104.3 to 8,774.5 um\ :sup:`2`) with its nine new register
files, and its flow time went from 90 s to 377 s.

The extrinsic enable and beta widen ``prof_user_t`` by 8 bits, and with it
``prof_snap_t``, ``frame_desc_t``, ``word_hdr_t``, ``word_ctx_t`` and
``esc_req_t``. Every unit that carries a profile snapshot or a word context
on its ports therefore changed as well, even where its own file did not.
We laid out nine units of that kind again with the same command, and all
of them pass. The soft engine's smaller units, ``cbt_retention`` and
``cbt_flush`` were laid out again later, on the final RTL, and are given at
the end of this section.

====================  ======  ===============  ==============  ===================  ===========  =========  ======
Unit                  Macros  Cells (netlist)  Cells (routed)  Area (um\ :sup:`2`)  Nets routed  Nets open  Time
====================  ======  ===============  ==============  ===================  ===========  =========  ======
``cbt_ingest``        0       4,676            17,154          1,394.3              19,089       0          66 s
``cbt_deinterleave``  56      5,505            11,928          10,983.0             8,602        0          46 s
``cbt_combine``       64      36,458           50,249          30,256.6             45,334       0          150 s
``cbt_word_entry``    0       14,047           16,721          2,289.1              16,509       0          50 s
``cbt_syndrome``      0       11,243           13,563          1,626.2              13,414       0          42 s
``cbt_kes``           0       25,800           30,047          3,501.4              29,687       0          80 s
``cbt_chien``         0       44,503           51,850          6,290.9              51,171       0          90 s
``cbt_encoder``       0       11,485           27,982          2,322.4              23,932       0          95 s
``cbt_esc_sched``     0       22,670           26,486          3,604.7              26,204       0          150 s
====================  ======  ===============  ==============  ===================  ===========  =========  ======

====================  =============  =============  ============  ============  ===========  ===  =======  ===========  =======
Unit                  Setup WNS, WC  Setup TNS, WC  Hold WNS, BC  Hold TNS, BC  Removal, BC  DRC  Antenna  Equivalence  Verdict
====================  =============  =============  ============  ============  ===========  ===  =======  ===========  =======
``cbt_ingest``        +418.1 ps      0.0 ps         +22.0 ps      0.0 ps        +42.4 ps     0    0        proven       pass
``cbt_deinterleave``  +1,348.0 ps    0.0 ps         +19.1 ps      0.0 ps        +24.9 ps     0    0        proven       pass
``cbt_combine``       +812.5 ps      0.0 ps         +13.1 ps      0.0 ps        +41.7 ps     0    0        proven       pass
``cbt_word_entry``    +885.4 ps      0.0 ps         +20.5 ps      0.0 ps        +36.6 ps     0    0        proven       pass
``cbt_syndrome``      +1,084.8 ps    0.0 ps         +21.0 ps      0.0 ps        +23.1 ps     0    0        proven       pass
``cbt_kes``           +1,634.9 ps    0.0 ps         +21.1 ps      0.0 ps        +26.9 ps     0    0        proven       pass
``cbt_chien``         +1,749.7 ps    0.0 ps         +18.2 ps      0.0 ps        +30.1 ps     0    0        proven       pass
``cbt_encoder``       +655.7 ps      0.0 ps         +19.7 ps      0.0 ps        +89.8 ps     0    0        proven       pass
``cbt_esc_sched``     +640.6 ps      0.0 ps         +19.4 ps      0.0 ps        +27.7 ps     0    0        proven       pass
====================  =============  =============  ============  ============  ===========  ===  =======  ===========  =======

====================  =================  =================  =================  =================
Unit                  Clock latency, BC  Clock latency, WC  Hold buffers, CTS  Hold buffers, GRT
====================  =================  =================  =================  =================
``cbt_ingest``        137.3 to 154.4 ps  249.8 to 275.8 ps  7                  45
``cbt_deinterleave``  107.6 to 271.9 ps  190.6 to 514.8 ps  251                55
``cbt_combine``       150.3 to 188.2 ps  259.3 to 316.4 ps  681                264
``cbt_word_entry``    84.5 to 97.4 ps    164.1 to 185.0 ps  16                 2
``cbt_syndrome``      74.1 to 85.6 ps    142.0 to 160.5 ps  1                  0
``cbt_kes``           98.6 to 110.4 ps   178.8 to 198.0 ps  1                  4
``cbt_chien``         115.7 to 129.3 ps  210.3 to 235.6 ps  430                37
``cbt_encoder``       97.5 to 111.7 ps   177.4 to 196.1 ps  5                  0
``cbt_esc_sched``     116.0 to 133.8 ps  211.6 to 233.9 ps  17                 0
====================  =================  =================  =================  =================

``cbt_ingest`` and ``cbt_encoder`` carry 8 more bits per profile and now
have 7,087 and 10,607 ports. The die rule gave them 208.6 um and 314.2 um
cores (1.55% and 1.53%).

The worst hold slack of all the units laid out again is +13.1 ps in
``cbt_combine``, which is 7 ps under the 20 ps that the repair aims at.

The timing fixes of ``cbt_ingest`` and ``cbt_factor`` came after these
runs, so both were laid out again on the final RTL with ``make pnr
UNIT=name SYNTH_THREADS=4 PNR_CORES=4``, two runs side by side. Both pass
with every net routed, no router DRC violation and the final netlist
proven equal to the RTL: ``cbt_ingest`` 17,042 cells, 1,386.1
um\ :sup:`2`, setup +554.8 ps at the slow corner and hold +21.4 ps at the
fast corner, 67 s of flow; ``cbt_factor`` 92,801 cells, 12,581.2
um\ :sup:`2`, setup +1,263.7 ps and hold +19.3 ps, 112 s of flow. Each extrinsic chunk
store of 128 data bits and a parity bit takes three 64-bit register files,
the third for the parity bit alone, which is much of the output DMA's growth
in area.

The soft engine's smaller units, ``cbt_retention`` and ``cbt_flush`` name
none of the wider types. Their own files and submodules are as in release 1.0,
and only the shared package changed. We laid them out again on the final
RTL all the same, with ``make pnr UNIT=name SYNTH_THREADS=3 PNR_CORES=3``,
one run at a time, and all eleven pass. Every figure except the flow time
equals that of the release 1.0 run in the tables under Results. The times
are longer because other work shared the machine's 8 cores during these
runs, at a load average of up to 24.

====================  ======  ===============  ==============  ===================  ===========  =========  ======
Unit                  Macros  Cells (netlist)  Cells (routed)  Area (um\ :sup:`2`)  Nets routed  Nets open  Time
====================  ======  ===============  ==============  ===================  ===========  =========  ======
``cbt_retention``     32      3,003            7,428           12,629.3             5,292        0          242 s
``cbt_rel_frontend``  3       4,173            5,293           1,776.8              4,679        0          150 s
``cbt_rel_sort``      2       10,454           12,161          2,180.2              11,273       0          176 s
``cbt_mult_assign``   0       30,398           33,940          4,641.8              32,874       0          300 s
``cbt_reencode``      2       25,165           29,099          4,515.9              28,364       0          303 s
``cbt_interp``        0       107,595          127,796         16,593.5             124,206      0          345 s
``cbt_soft_rows``     2       1,428            2,440           786.2                2,155        0          102 s
``cbt_soft_table``    1       113              657             411.7                306          0          67 s
``cbt_soft_feed``     0       569              829             89.6                 856          0          67 s
``cbt_soft_chunks``   0       10,627           12,517          1,649.2              12,241       0          220 s
``cbt_flush``         0       66               171             15.3                 212          0          54 s
====================  ======  ===============  ==============  ===================  ===========  =========  ======

====================  =============  =============  ============  ============  ===========  ===  =======  ===========  =======
Unit                  Setup WNS, WC  Setup TNS, WC  Hold WNS, BC  Hold TNS, BC  Removal, BC  DRC  Antenna  Equivalence  Verdict
====================  =============  =============  ============  ============  ===========  ===  =======  ===========  =======
``cbt_retention``     +885.0 ps      0.0 ps         +22.6 ps      0.0 ps        +27.6 ps     0    0        proven       pass
``cbt_rel_frontend``  +1,530.7 ps    0.0 ps         +18.6 ps      0.0 ps        +23.7 ps     0    0        proven       pass
``cbt_rel_sort``      +1,349.9 ps    0.0 ps         +19.9 ps      0.0 ps        +44.5 ps     0    0        proven       pass
``cbt_mult_assign``   +1,164.9 ps    0.0 ps         +19.1 ps      0.0 ps        +32.8 ps     0    0        proven       pass
``cbt_reencode``      +1,202.8 ps    0.0 ps         +18.0 ps      0.0 ps        +27.7 ps     0    0        proven       pass
``cbt_interp``        +669.8 ps      0.0 ps         +18.4 ps      0.0 ps        +26.6 ps     0    0        proven       pass
``cbt_soft_rows``     +714.9 ps      0.0 ps         +20.1 ps      0.0 ps        +21.3 ps     0    0        proven       pass
``cbt_soft_table``    +1,533.4 ps    0.0 ps         +18.8 ps      0.0 ps        +22.5 ps     0    0        proven       pass
``cbt_soft_feed``     +167.8 ps      0.0 ps         +20.6 ps      0.0 ps        +21.0 ps     0    0        proven       pass
``cbt_soft_chunks``   +984.8 ps      0.0 ps         +21.3 ps      0.0 ps        +24.5 ps     0    0        proven       pass
``cbt_flush``         +913.4 ps      0.0 ps         +25.4 ps      0.0 ps        +25.4 ps     0    0        proven       pass
====================  =============  =============  ============  ============  ===========  ===  =======  ===========  =======

====================  =================  =================  =================  =================
Unit                  Clock latency, BC  Clock latency, WC  Hold buffers, CTS  Hold buffers, GRT
====================  =================  =================  =================  =================
``cbt_retention``     113.1 to 236.2 ps  198.8 to 433.6 ps  2                  0
``cbt_rel_frontend``  47.9 to 114.8 ps   90.9 to 228.6 ps   23                 6
``cbt_rel_sort``      66.9 to 154.4 ps   119.8 to 284.5 ps  141                1
``cbt_mult_assign``   114.7 to 129.2 ps  212.2 to 234.2 ps  809                5
``cbt_reencode``      65.9 to 132.1 ps   119.8 to 241.0 ps  972                66
``cbt_interp``        165.7 to 189.1 ps  300.6 to 327.7 ps  5444               32
``cbt_soft_rows``     50.7 to 103.5 ps   100.5 to 204.5 ps  4                  0
``cbt_soft_table``    27.7 to 42.3 ps    53.9 to 84.9 ps    18                 1
``cbt_soft_feed``     32.3 to 38.3 ps    64.8 to 75.5 ps    1                  0
``cbt_soft_chunks``   81.8 to 92.9 ps    158.3 to 178.3 ps  1                  0
``cbt_flush``         2.4 to 3.0 ps      4.5 to 6.0 ps      1                  0
====================  =================  =================  =================  =================

With these eleven units every unit that is laid out alone has been laid out
on the RTL with the extrinsic output. The worst setup slack of all of them is
+167.8 ps in ``cbt_soft_feed``, as in release 1.0, and the worst hold
slack is still +13.1 ps in ``cbt_combine``.

Layout after the erasure flags
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The erasure flags changed the files of ten units that are laid out alone.
They also widen the profile. ``prof_user_t`` gains ``erase_en`` and
``erase_max`` and the compiled profile gains ``alpha_top``, so
``prof_snap_t`` grows by 15 bits and ``frame_desc_t`` and ``word_hdr_t``
with it. ``cbt_deinterleave``, ``cbt_combine`` and ``cbt_encoder`` carry
these types on their ports, so they changed as well although their own
files did not. We laid out all thirteen again on the RTL with the erasure
flags, with ``make pnr UNIT=name SYNTH_THREADS=2 PNR_CORES=2``, two runs
side by side. No setting, constraint or macro list changed. Other work
shared the machine's 8 cores during these runs, and the load average stood
between 4.2 and 20.8 (one-minute figure, sampled every 30 s), so the flow
times are not comparable with those above.

====================  ======  ===============  ==============  ===================  ===========  =========  ======
Unit                  Macros  Cells (netlist)  Cells (routed)  Area (um\ :sup:`2`)  Nets routed  Nets open  Time
====================  ======  ===============  ==============  ===================  ===========  =========  ======
``cbt_chien``         0       82,252           93,137          11,329.6             91,580       0          435 s
``cbt_correct``       4       21,384           26,106          4,772.4              25,263       0          169 s
``cbt_kes``           0       45,574           53,184          6,207.3              52,531       0          388 s
``cbt_syndrome``      0       13,492           16,297          1,967.6              16,101       0          146 s
``cbt_word_entry``    0       14,540           17,284          2,370.7              17,074       0          180 s
``cbt_ingest``        0       4,923            17,703          1,432.5              19,705       0          256 s
``cbt_select``        0       107,081          117,768         15,144.9             114,973      0          730 s
``cbt_regs``          0       51,618           77,877          9,177.6              67,498       0          513 s
``cbt_rob``           0       23,218           26,211          3,722.0              25,764       0          152 s
``cbt_esc_sched``     0       23,485           27,642          3,752.2              27,378       0          146 s
``cbt_deinterleave``  56      5,740            10,918          10,950.9             8,549        0          86 s
``cbt_combine``       64      38,260           53,612          30,418.5             47,120       0          239 s
``cbt_encoder``       0       11,487           28,243          2,329.1              23,985       0          168 s
====================  ======  ===============  ==============  ===================  ===========  =========  ======

====================  =============  =============  ============  ============  ===========  ===  =======  ===========  =======
Unit                  Setup WNS, WC  Setup TNS, WC  Hold WNS, BC  Hold TNS, BC  Removal, BC  DRC  Antenna  Equivalence  Verdict
====================  =============  =============  ============  ============  ===========  ===  =======  ===========  =======
``cbt_chien``         +1,263.2 ps    0.0 ps         +19.0 ps      0.0 ps        +26.6 ps     0    0        proven       pass
``cbt_correct``       +727.7 ps      0.0 ps         +19.3 ps      0.0 ps        +33.9 ps     0    0        proven       pass
``cbt_kes``           +1,477.5 ps    0.0 ps         +18.3 ps      0.0 ps        +31.7 ps     0    0        proven       pass
``cbt_syndrome``      +1,061.8 ps    0.0 ps         +21.6 ps      0.0 ps        +25.9 ps     0    0        proven       pass
``cbt_word_entry``    +916.8 ps      0.0 ps         +19.1 ps      0.0 ps        +23.1 ps     0    0        proven       pass
``cbt_ingest``        +603.9 ps      0.0 ps         +21.8 ps      0.0 ps        +22.3 ps     0    0        proven       pass
``cbt_select``        +1,079.8 ps    0.0 ps         +17.4 ps      0.0 ps        +35.0 ps     0    0        proven       pass
``cbt_regs``          +989.2 ps      0.0 ps         +21.3 ps      0.0 ps        +41.1 ps     0    0        proven       pass
``cbt_rob``           +908.4 ps      0.0 ps         +18.8 ps      0.0 ps        +48.9 ps     0    0        proven       pass
``cbt_esc_sched``     +645.7 ps      0.0 ps         +20.3 ps      0.0 ps        +45.1 ps     0    0        proven       pass
``cbt_deinterleave``  +1,412.5 ps    0.0 ps         +19.6 ps      0.0 ps        +28.9 ps     0    0        proven       pass
``cbt_combine``       +772.1 ps      0.0 ps         +16.6 ps      0.0 ps        +47.0 ps     0    0        proven       pass
``cbt_encoder``       +731.1 ps      0.0 ps         +22.3 ps      0.0 ps        +87.2 ps     0    0        proven       pass
====================  =============  =============  ============  ============  ===========  ===  =======  ===========  =======

====================  =================  =================  =================  =================
Unit                  Clock latency, BC  Clock latency, WC  Hold buffers, CTS  Hold buffers, GRT
====================  =================  =================  =================  =================
``cbt_chien``         132.6 to 153.7 ps  237.3 to 263.4 ps  767                40
``cbt_correct``       49.4 to 158.6 ps   96.0 to 301.9 ps   54                 6
``cbt_kes``           125.8 to 140.1 ps  228.1 to 248.1 ps  23                 5
``cbt_syndrome``      87.9 to 98.7 ps    169.1 to 184.9 ps  6                  0
``cbt_word_entry``    93.1 to 107.9 ps   179.7 to 200.0 ps  14                 12
``cbt_ingest``        151.2 to 173.4 ps  271.9 to 304.3 ps  2                  0
``cbt_select``        149.0 to 169.7 ps  269.9 to 298.8 ps  1134               103
``cbt_regs``          199.3 to 228.3 ps  347.6 to 391.0 ps  0                  29
``cbt_rob``           110.2 to 125.4 ps  198.9 to 223.3 ps  2                  0
``cbt_esc_sched``     112.4 to 126.2 ps  205.5 to 228.3 ps  18                 1
``cbt_deinterleave``  128.1 to 269.2 ps  210.8 to 489.2 ps  84                 6
``cbt_combine``       155.9 to 190.4 ps  281.4 to 323.7 ps  662                172
``cbt_encoder``       111.3 to 126.9 ps  197.4 to 216.5 ps  5                  0
====================  =================  =================  =================  =================

Every unit passes. Every net is routed, the router's final DRC report is
empty, no endpoint has negative setup or recovery slack at the slow corner
or negative hold or removal slack at the fast corner, and every final
netlist was proven equal to its RTL (exit 0 of the checker). Every merged
GDS left only the units' SRAM macros empty. Of these thirteen, the worst
setup slack is +603.9 ps in ``cbt_ingest`` and the worst hold slack is
+16.6 ps in
``cbt_combine``, from the input ``buffer_combine_desc[398]`` to
``u_desc_fifo/entry_q[1][398]``, which is 3.4 ps under the 20 ps that the
repair aims at. The next is +17.4 ps in ``cbt_select``, from
``u_rebuild/u_inv/red_q[8]`` to ``red_q[9]``.

The Chien search and the solver grew most. ``cbt_chien`` went from 44,503
to 82,252 cells in synthesis and from 6,290.9 to 11,329.6 um\ :sup:`2`
after layout, and ``cbt_kes`` from 25,800 to 45,574 cells and from 3,501.4
to 6,207.3 um\ :sup:`2`. The hold repair in ``cbt_chien`` inserted 767
buffers after the clock tree, where the run on the extrinsic output needed
430.

The first block synthesis under Erasure flags missed the clock by 73.4 ps
on the chain of scan factors in ``cbt_chien`` (``power_q[16]`` to
``power_q[32]``). These layout runs are on the RTL after the fix, whose
chain runs in thirds, and the unit's own synthesis in ``make pnr`` gives its
worst path, from ``ctx_q[479]`` to ``power_q[22]`` through 29 cells, +643.4
ps. After layout every path of the ``clk`` group has at least +1,263.2 ps at
the slow corner.

In ``cbt_ingest`` the unit's synthesis left 25 endpoints in four groups
below the 312 ps aim, all of them paths through the unit from
``s_axis_soft_tuser`` to the ``ingest_buffer_close_*`` outputs, the worst
with +67.5 ps (``ingest_buffer_close_desc[12]``). After layout the worst
path of the unit is still from ``s_axis_soft_tuser[20]`` to
``ingest_buffer_close_desc[7]``, with +603.9 ps. A path through the unit
from port to port is charged both port budgets, and in the block synthesis
under Erasure flags no path into deinterleave's close FIFO was below the
aim.

The die rule gives ``cbt_ingest`` 7,343 ports and 701.1 um\ :sup:`2` of
cells, for a 216.3 um core (1.50%) with 9,120 pin places,
``cbt_encoder`` 10,847 ports and 1,515.7 um\ :sup:`2`, for a 321.4 um
core (1.47%) with 13,500 pin places, and ``cbt_regs`` 11,298 ports and
7,640.9 um\ :sup:`2`, for a 334.9 um core (6.81%) with 14,064 pin places.

No other unit that is laid out alone names a type that the erasure flags
changed, except ``cbt_out_dma``, which passes the completion record
(``record_t``) through its queue. The record keeps its width, because its
new fields take bits that were reserved. We laid it out again with ``make
pnr UNIT=cbt_out_dma SYNTH_THREADS=4 PNR_CORES=4``, alone, at a load
average of up to 21.4, and it passes with 183 s of flow. Its cells, area,
setup slack, clock latency and hold buffers equal those of the run on the
extrinsic output. The worst hold slack is again +16.0 ps, now at a removal
check alone, and the data paths have +19.3 ps. The remaining units were
not laid out again.

The correction stream's decision stage later moved into a module of its
own, ``cbt_correct_decide``, which ``cbt_correct`` holds, with no change at
``cbt_correct``'s ports. ``make pnr UNIT=cbt_correct SYNTH_THREADS=2
PNR_CORES=2`` on the split RTL gives 21,384 cells in synthesis, as before,
+722.4 ps of setup slack at the slow corner, +19.2 ps of hold and +34.6 ps
of removal slack at the fast corner, no DRC violation and no open net, and
its final netlist was proven equal to the new RTL. The same netlist was
also proven equal to the RTL before the split by hand, and a planted
change in a copy of the old RTL made that check fail.

The output DMA changed once more when its byte packer began to write zeros
in the lanes past a word's last byte, with no change at its ports. We laid
``cbt_out_dma`` out again on the final RTL with ``make pnr UNIT=cbt_out_dma
SYNTH_THREADS=4 PNR_CORES=4``, beside the block synthesis with 4 threads
and other work, at a load average between 8.4 and 16.8. It passes. The
target took 767 s of wall time, 679 s of it in the flow.

=================================  ==========================================
Figure                             Final RTL
=================================  ==========================================
Cells (netlist)                    24,522
Cells (routed)                     33,776
Area                               8,800.7 um\ :sup:`2`
Setup WNS, WC                      +422.0 ps (``cons_idx[0]`` to
                                   ``data_distance_q[31]``)
Setup TNS, WC                      0.0 ps
Recovery, WC                       +1,711.6 ps
Hold WNS, BC                       +19.0 ps (``data_head_rob_idx_q[5]`` to
                                   itself)
Hold TNS, BC                       0.0 ps
Removal, BC                        +42.4 ps (``rst_n`` to
                                   ``g_src[2].u_pack.queued_q[2]``)
Clock latency, BC                  92.8 to 216.5 ps
Clock latency, WC                  168.7 to 399.3 ps
Hold buffers, CTS and GRT          669 and 20
Nets routed and open               31,131 and 0
DRC violations                     0
Antenna violations                 0 (no rules in the PDK)
Equivalence                        proven (exit 0)
=================================  ==========================================

The unit's own synthesis gave +213.9 ps and left 11 endpoints in four
groups below the 312 ps aim, all from the ``cons_idx`` input to the
distance registers (``rec_distance_q``, ``entry_distance_q``,
``data_distance_q`` and ``u_ext_queue/distance_q``), which are timed there
from the ideal clock with the full 940 ps input budget. After layout the
same input leads the setup report with +422.0 ps. The worst hold slack is
now on a data path, and removal has moved from +16.0 ps to +42.4 ps. The
routed design grew from 33,197 to 33,776 cells. The hold repair inserted
669 buffers after the clock tree and 20 after the global route, where the
previous run inserted 648 and 117.

Layout after the test-pattern fallback
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The fallback adds the test-pattern decoder (``cbt_tp``) and changed the
files of six units that are laid out alone: ``cbt_esc_sched``, ``cbt_rob``,
``cbt_retention``, ``cbt_out_dma`` (also through ``cbt_ext_queue``),
``cbt_regs`` (also through ``cbt_profile_compile`` and ``cbt_stats``) and
``cbt_correct`` (through ``cbt_correct_decide``). It also changed the
engine's controller in ``cbt_soft_engine`` and the shared package.
``prof_user_t`` gains ``tp_eta``, so ``prof_snap_t``, ``frame_desc_t``,
``word_hdr_t``, ``word_ctx_t`` and ``esc_req_t`` grow by 3 bits. The
retention store grows from 16 to 22 slots, so a slot number takes 5 bits
instead of 4. ``word_result_t`` gains the route and the count of distinct
codewords, and ``stat_events_t`` gains five events.

To find every unit that these types reach, we elaborated each unit that is
laid out alone with slang, on the RTL before the fallback and on the RTL
with it, and compared the two designs with every type written out in full.
Nine more units have wider ports: ``cbt_ingest``, ``cbt_deinterleave``,
``cbt_combine``, ``cbt_word_entry``, ``cbt_syndrome``, ``cbt_kes``,
``cbt_chien``, ``cbt_encoder`` and ``cbt_rel_frontend``. ``cbt_select``
keeps its ports, but the solver of its rebuild stage holds a ``word_ctx_t``
that is zero apart from three fields of the code, so we laid it out again
as well. Its figures equal those of its run under Layout after the erasure
flags in every column but the time, because synthesis removes the constant
bits. The other nine units of the soft engine, ``cbt_flush``,
``cbt_soft_release`` and ``cbt_extrinsic`` elaborate exactly as before.
The whole engine below holds all of them but ``cbt_flush``, which we laid
out alone again. Its figures equal those of its run under Layout after the
extrinsic output in every column but the time (51 s), so it is not in the
tables.

The decoder comes to 386,201 cells in synthesis, and 310,154 of them are in
its pattern stage, which has a solver and three Chien stages of its own. We
laid out its five modules one at a time and then the whole decoder, which
is the only run that holds the decoder's own logic: the copy banks on eight
``fakeram7_256x34`` macros, the clear, the abort path and the result
multiplexer. ``cbt_extrinsic`` is laid out inside ``cbt_tp_release`` here,
as it is inside ``cbt_soft_release``. The decoder's run reached 7.4 GB
(largest process), far less than the rate of ``cbt_interp`` predicts (see
Coverage of the block), so we also laid out the soft engine whole, with its
controller, for the first time. Its run reached 7.7 GB. ``syn/pnr/macros.mk``
now names the macros of ``cbt_tp`` and ``cbt_soft_engine``, and no other
setting or constraint changed.

Every run used ``make pnr UNIT=name SYNTH_THREADS=2 PNR_CORES=2``, with at
most two runs side by side, except the soft engine, which ran alone. Other
work shared the machine's 8 cores during these runs, and the load average
stood between 5.5 and 53.1 (one-minute figure, sampled every 30 s), so the
flow times are not comparable with those above. ``cbt_ingest`` changed
while these runs went on, and its run in the tables is on the RTL whose
write registers load on every offered beat. Every other unit was checked
after the last run, and none of its RTL files had changed since its own run
began.

====================  ======  ===============  ==============  ===================  ===========  =========  ======
Unit                  Macros  Cells (netlist)  Cells (routed)  Area (um\ :sup:`2`)  Nets routed  Nets open  Time
====================  ======  ===============  ==============  ===================  ===========  =========  ======
``cbt_tp_load``       0       5,242            8,157           947.6                8,349        0          68 s
``cbt_tp_delta``      0       8,132            13,087          1,485.1              13,005       0          201 s
``cbt_tp_patterns``   0       312,523          347,999         42,676.9             341,940      0          756 s
``cbt_tp_collect``    0       41,158           47,014          6,332.1              46,666       0          135 s
``cbt_tp_release``    0       24,834           29,251          3,799.8              29,261       0          154 s
``cbt_tp``            8       386,201          424,615         56,644.2             414,994      0          861 s
``cbt_esc_sched``     0       35,834           44,747          5,885.1              44,803       0          188 s
``cbt_rob``           0       24,921           28,301          4,010.1              27,826       0          101 s
``cbt_retention``     44      4,214            10,091          17,391.3             7,676        0          110 s
``cbt_out_dma``       27      34,598           45,525          12,725.7             42,893       0          184 s
``cbt_regs``          0       52,295           79,285          9,398.7              68,866       0          161 s
``cbt_correct``       4       21,458           25,933          4,781.3              25,349       0          71 s
``cbt_ingest``        0       4,979            17,934          1,457.2              19,948       0          103 s
``cbt_deinterleave``  56      5,620            11,489          11,026.7             9,358        0          106 s
``cbt_combine``       64      37,606           53,808          30,448.8             46,304       0          290 s
``cbt_word_entry``    0       14,313           17,117          2,374.4              16,912       0          94 s
``cbt_syndrome``      0       13,863           16,619          1,992.1              16,421       0          95 s
``cbt_kes``           0       45,673           53,129          6,202.6              52,480       0          277 s
``cbt_chien``         0       82,343           93,461          11,346.0             91,908       0          293 s
``cbt_encoder``       0       11,473           28,511          2,347.0              24,205       0          184 s
``cbt_rel_frontend``  3       4,213            5,410           1,781.7              4,716        0          89 s
``cbt_select``        0       107,081          117,768         15,144.9             114,973      0          386 s
``cbt_soft_engine``   10      391,396          446,576         61,625.1             436,910      0          574 s
====================  ======  ===============  ==============  ===================  ===========  =========  ======

====================  =============  =============  ============  ============  ===========  ===  =======  ===========  =======
Unit                  Setup WNS, WC  Setup TNS, WC  Hold WNS, BC  Hold TNS, BC  Removal, BC  DRC  Antenna  Equivalence  Verdict
====================  =============  =============  ============  ============  ===========  ===  =======  ===========  =======
``cbt_tp_load``       +1,067.9 ps    0.0 ps         +20.5 ps      0.0 ps        +26.1 ps     0    0        proven       pass
``cbt_tp_delta``      +1,072.1 ps    0.0 ps         +20.2 ps      0.0 ps        +20.2 ps     0    0        proven       pass
``cbt_tp_patterns``   +1,013.4 ps    0.0 ps         +18.2 ps      0.0 ps        +73.8 ps     0    0        proven       pass
``cbt_tp_collect``    +208.2 ps      0.0 ps         +18.6 ps      0.0 ps        +25.2 ps     0    0        proven       pass
``cbt_tp_release``    +1,001.3 ps    0.0 ps         +18.3 ps      0.0 ps        +27.7 ps     0    0        proven       pass
``cbt_tp``            +730.7 ps      0.0 ps         +17.4 ps      0.0 ps        +99.1 ps     0    0        proven       pass
``cbt_esc_sched``     +639.5 ps      0.0 ps         +20.7 ps      0.0 ps        +42.5 ps     0    0        proven       pass
``cbt_rob``           +926.6 ps      0.0 ps         +19.9 ps      0.0 ps        +42.4 ps     0    0        proven       pass
``cbt_retention``     +995.0 ps      0.0 ps         +18.4 ps      0.0 ps        +18.4 ps     0    0        proven       pass
``cbt_out_dma``       +355.6 ps      0.0 ps         +18.4 ps      0.0 ps        +40.6 ps     0    0        proven       pass
``cbt_regs``          +785.6 ps      0.0 ps         +20.8 ps      0.0 ps        +23.1 ps     0    0        proven       pass
``cbt_correct``       +698.7 ps      0.0 ps         +19.4 ps      0.0 ps        +27.1 ps     0    0        proven       pass
``cbt_ingest``        +631.9 ps      0.0 ps         +20.5 ps      0.0 ps        +23.0 ps     0    0        proven       pass
``cbt_deinterleave``  +1,338.1 ps    0.0 ps         +18.9 ps      0.0 ps        +25.9 ps     0    0        proven       pass
``cbt_combine``       +816.4 ps      0.0 ps         +17.7 ps      0.0 ps        +34.4 ps     0    0        proven       pass
``cbt_word_entry``    +905.2 ps      0.0 ps         +18.4 ps      0.0 ps        +27.6 ps     0    0        proven       pass
``cbt_syndrome``      +1,086.4 ps    0.0 ps         +21.3 ps      0.0 ps        +21.3 ps     0    0        proven       pass
``cbt_kes``           +1,639.7 ps    0.0 ps         +17.8 ps      0.0 ps        +17.8 ps     0    0        proven       pass
``cbt_chien``         +1,274.8 ps    0.0 ps         +17.4 ps      0.0 ps        +26.0 ps     0    0        proven       pass
``cbt_encoder``       +668.5 ps      0.0 ps         +21.6 ps      0.0 ps        +77.4 ps     0    0        proven       pass
``cbt_rel_frontend``  +1,463.0 ps    0.0 ps         +18.9 ps      0.0 ps        +21.0 ps     0    0        proven       pass
``cbt_select``        +1,079.8 ps    0.0 ps         +17.4 ps      0.0 ps        +35.0 ps     0    0        proven       pass
``cbt_soft_engine``   +952.1 ps      0.0 ps         +12.9 ps      0.0 ps        +76.9 ps     0    0        proven       pass
====================  =============  =============  ============  ============  ===========  ===  =======  ===========  =======

====================  =================  =================  =================  =================
Unit                  Clock latency, BC  Clock latency, WC  Hold buffers, CTS  Hold buffers, GRT
====================  =================  =================  =================  =================
``cbt_tp_load``       91.0 to 100.9 ps   169.6 to 187.9 ps  8                  1
``cbt_tp_delta``      102.7 to 115.5 ps  193.8 to 215.4 ps  1                  0
``cbt_tp_patterns``   210.8 to 251.1 ps  386.6 to 425.3 ps  2804               580
``cbt_tp_collect``    124.4 to 144.3 ps  222.7 to 249.9 ps  138                27
``cbt_tp_release``    102.3 to 117.0 ps  190.7 to 210.7 ps  441                2
``cbt_tp``            216.4 to 251.9 ps  380.0 to 425.3 ps  4861               785
``cbt_esc_sched``     154.1 to 171.1 ps  271.9 to 300.0 ps  14                 1
``cbt_rob``           109.6 to 125.8 ps  201.8 to 223.3 ps  3                  1
``cbt_retention``     149.3 to 310.3 ps  256.3 to 591.2 ps  1                  515
``cbt_out_dma``       118.4 to 259.4 ps  212.0 to 478.9 ps  251                129
``cbt_regs``          194.5 to 237.2 ps  337.8 to 397.0 ps  8                  39
``cbt_correct``       59.2 to 185.8 ps   117.0 to 351.3 ps  80                 101
``cbt_ingest``        143.7 to 165.5 ps  258.3 to 286.4 ps  18                 5
``cbt_deinterleave``  121.2 to 299.3 ps  201.5 to 547.0 ps  252                842
``cbt_combine``       160.6 to 197.5 ps  288.0 to 331.3 ps  643                214
``cbt_word_entry``    87.9 to 103.1 ps   171.6 to 194.6 ps  94                 14
``cbt_syndrome``      80.3 to 91.4 ps    153.6 to 171.9 ps  4                  0
``cbt_kes``           125.9 to 143.0 ps  229.0 to 249.9 ps  38                 8
``cbt_chien``         130.8 to 146.6 ps  237.8 to 263.6 ps  752                57
``cbt_encoder``       110.7 to 128.6 ps  204.6 to 226.7 ps  4                  0
``cbt_rel_frontend``  51.2 to 127.3 ps   96.4 to 242.7 ps   14                 2
``cbt_select``        149.0 to 169.7 ps  269.9 to 298.8 ps  1134               103
``cbt_soft_engine``   249.6 to 294.6 ps  443.6 to 502.4 ps  9700               418
====================  =================  =================  =================  =================

Every unit passes. Every net is routed, the router's final DRC report is
empty, no endpoint has negative setup or recovery slack at the slow corner
or negative hold or removal slack at the fast corner, and every final
netlist was proven equal to its RTL (exit 0 of the checker). Every merged
GDS left only the units' SRAM macros empty. The worst setup slack is
+208.2 ps in ``cbt_tp_collect``, on the path through the unit from
``patterns_collect_beat[21]`` to ``patterns_collect_ready``, which is
charged both port budgets. In the whole decoder that path runs from the
pattern stage's output register through the collector and back into the
pattern stage, and every path of the decoder's ``clk`` group has at least
+730.7 ps. The next is +355.6 ps in ``cbt_out_dma``, from
``rob_dma_rec[0]`` to ``rec_distance_q[31]``.

The worst hold slack is +12.9 ps in ``cbt_soft_engine``, from
``u_rows/row_b_q[18]`` through one buffer and one inverter to the write
data of a register file of the row store. The register file's write clock
arrives 23.5 ps after the launching flop's, and it asks for 50 ps of hold
time, so the path is 7.1 ps under the 20 ps that the repair aims at.
``cbt_soft_rows`` alone has +20.1 ps. Apart from the engine the worst is
+17.4 ps, between two stages of a field inverter (``u_gf_inv/red_q`` in
``cbt_chien``, ``u_rebuild/u_inv/red_q`` in ``cbt_select``) and in
``cbt_tp`` from ``u_patterns/collect_req_q[290]`` to
``u_collect/req_q[0][290]``.

The units' own syntheses left endpoints below the 312 ps aim in five of
these runs. Synthesis times the ports from the ideal clock with the whole
940 ps budget, and four of the five are on paths from an input port. The
decoder's is inside it, from the pattern stage's output register through
the collector's ready logic to the pattern stage's live FIFO, 36 cells
deep. The pattern stage's and the collector's own syntheses cut that path
at their ports. After layout every path of these units has a positive
setup slack.

==================  ===========  ===========  =========================  ===================================================  ============
Unit                Endpoints    Worst slack  Start                      End                                                  After layout
==================  ===========  ===========  =========================  ===================================================  ============
``cbt_out_dma``     2,131 in 11  +119.2 ps    ``rob_dma_rec_valid``      ``u_ext_queue/g_src[2].u_pack.u_meta_fifo/entry_q``  +355.6 ps
``cbt_tp_collect``  10 in 2      +68.8 ps     ``patterns_collect_beat``  ``patterns_collect_ready``                           +208.2 ps
``cbt_combine``     499 in 4     +234.5 ps    ``comb_timeout``           ``released_tag_q``                                   +816.4 ps
``cbt_tp``          18 in 2      +244.1 ps    ``u_patterns/out_beat_q``  ``u_patterns/u_live_fifo.entry_q``                   +730.7 ps
``cbt_ingest``      23 in 3      +286.6 ps    ``s_axis_soft_tuser``      ``ingest_buffer_close_desc``                         +631.9 ps
==================  ===========  ===========  =========================  ===================================================  ============

The endpoints are counted in register groups as in ``margin.txt``, and the
last column is the unit's worst setup slack after layout, on whatever path.

The die rule now gives a larger die to six units. ``cbt_esc_sched`` has
5,022 ports with the fallback's queue and hand-over, against 2,372 before,
and the decoder's load and delta stages carry the escalation request with
its syndromes and the word's erasure points on their ports.

===================  ======  ========================  ===========  ===========  ===========  ==========
Unit                 Ports   Cell area (um\ :sup:`2`)  Core at 45%  Core chosen  Utilization  Pin places
===================  ======  ========================  ===========  ===========  ===========  ==========
``cbt_tp_load``      2,122   754.7                     41.0 um      59.7 um      21.20%       2,592
``cbt_tp_delta``     3,389   1,164.4                   50.9 um      97.7 um      12.21%       4,176
``cbt_esc_sched``    5,022   5,287.6                   108.4 um     146.7 um     24.58%       6,220
``cbt_ingest``       7,394   707.1                     39.6 um      217.8 um     1.49%        9,184
``cbt_encoder``      10,895  1,516.0                   58.0 um      322.8 um     1.45%        13,560
``cbt_regs``         11,351  7,808.1                   131.7 um     336.5 um     6.89%        14,132
===================  ======  ========================  ===========  ===========  ===========  ==========

The output DMA grew from 18 to 27 register files. Each of the four byte
packers holds three ``fakeregfile_64x64``, and the extrinsic queue holds
three ``fakeregfile_128x64`` for each source and six for the correction
stream's deeper queue. The retention store holds 44 macros for its 22
slots, against 32 before.

On every run the timer warns that the fast corner's XOR2 and XNOR2 cells
have an arc group that the slow corner's cells lack, and it passes that
group by. The fast-corner library gives these cells an unconditional arc
from each input beside the conditional arcs that both libraries have, so
every path through them is still timed at both corners.

Layout at both corners
~~~~~~~~~~~~~~~~~~~~~~

The tables in the sections above come from runs whose check read setup at
the slow corner and hold at the fast corner only, as their column heads
say. The table here holds the units whose RTL changed after release 1.3,
laid out on the current RTL and judged at both corners as described under
Pass criteria.

In this RTL the erasure guard acts in the Chien stage's acceptance, the
correction stream's decision stage, the engine selector and the fallback's
collector. The solver can take the next word in the cycle in which the Chien
search takes its result, and the frame buffer keeps each small frame in one
sub-bank. The Chien stage and the correction stream take a word every n
cycles, with eight root banks and 16 short root banks, 16 headers that wait
for the correction stream (their steering and record fields in flops, the
syndromes and the profile fields that shape the decode in a RAM), eight hard
word buffer slots and a ring of 128 entries for the words of n <= 8. A hard
slot number takes 3 bits, so ``word_ctx_t`` is wider in every unit that
carries it. The combining store reads out one symbol per cycle across
copies, behind a write queue (``cbt_combine_write``).

``cbt_chien`` and ``cbt_kes`` are laid out as the hard path's instances:
``BANKS`` 8, ``HEADERS`` 16 and ``GUARD`` on, and ``TAKE_AT_HANDOVER`` on.
The run of ``cbt_kes`` took the values from ``syn/pnr/parameters.mk``, in
both the unit's synthesis and its equivalence reference. The RTL now gives
both units the hard path's values as their defaults, and the test-pattern decoder's solver
and its three Chien searches, laid out inside ``cbt_tp_patterns`` and
``cbt_tp``, and the candidate rebuild's solver set their own, so the list
is empty and the elaborated units are the same.

The hard word buffer holds one ``fakeram7_256x34`` per slot, eight in all,
and its ring is a flop array. ``syn/pnr/macros.mk`` names the kind of macro
of each unit, not the number, so its line for ``cbt_correct`` stays as it
was, and the unit's synthesis and its final netlist both hold eight macros.
The line for ``cbt_chien`` names ``fakeregfile_64x64``, of which the header
RAM takes ten.

Every run was

.. code-block:: text

   make pnr UNIT=name SYNTH_THREADS=2 PNR_CORES=2

on commit ``a2464a9``, with at most two of these runs at once and never
``cbt_soft_engine`` beside ``cbt_tp``. Two runs started on earlier commits,
``cbt_correct`` on ``895f92d`` and ``cbt_soft_engine`` on ``0d7ea83``.
These differ from ``a2464a9`` in ``cbt_chien.sv`` and in the parameter
list, neither of which reaches these two units. ``cbt_esc_sched`` ran on
``5709f89``, which adds only documentation to ``a2464a9``. The five units
that the short-code hard path changed, ``cbt_chien``, ``cbt_correct``,
``cbt_word_entry``, ``cbt_tp_patterns`` and ``cbt_tp``, ran last, on
``ae23fac``, which differs from ``a2464a9`` in those units, ``cbt_top`` and
the hard path's constants of ``cbt_pkg`` (see below). Other work shared the
machine's 8 cores, and the load average stood between 1.0 and 24.8
(one-minute figure, sampled every 30 s), so the times are longer than on an
idle machine.

Each slack is the worst of its check over the ``clk`` and ``asynchronous``
path groups, so a hold figure can be a removal check. The time is that of
the flow from floorplan to the GDS merge, and the memory is the largest
resident size of any process of the whole ``make pnr``, as
``/usr/bin/time -v`` reports it.

====================  ===============  ==============  ===================  ===========  =========  ===========  ========  ===========  ========  ===  ===========  ======  =========
Unit                  Cells (netlist)  Cells (routed)  Area (um\ :sup:`2`)  Nets routed  Nets open  Setup, WC    Hold, WC  Setup, BC    Hold, BC  DRC  Equivalence  Time    Memory
====================  ===============  ==============  ===================  ===========  =========  ===========  ========  ===========  ========  ===  ===========  ======  =========
``cbt_ingest``        6,129            19,327          1,618.2              21,562       0          +273.7 ps    +29.2 ps  +741.9 ps    +21.0 ps  0    proven       112 s   752 MiB
``cbt_deinterleave``  5,809            11,799          11,006.8             8,837        0          +1,279.4 ps  +20.1 ps  +1,702.8 ps  +18.9 ps  0    proven       80 s    477 MiB
``cbt_combine``       40,613           57,328          30,886.8             49,824       0          +746.0 ps    +35.5 ps  +1,441.7 ps  +13.2 ps  0    proven       876 s   1,857 MiB
``cbt_word_entry``    14,891           17,776          2,419.8              17,594       0          +788.5 ps    +30.4 ps  +1,001.0 ps  +19.0 ps  0    proven       102 s   451 MiB
``cbt_syndrome``      13,430           16,282          1,969.7              16,091       0          +1,080.6 ps  +23.7 ps  +1,138.5 ps  +20.6 ps  0    proven       125 s   443 MiB
``cbt_kes``           45,363           52,727          6,159.9              52,083       0          +1,056.8 ps  +31.1 ps  +1,129.1 ps  +19.1 ps  0    proven       298 s   860 MiB
``cbt_chien``         128,368          151,767         21,352.3             149,086      0          +814.0 ps    +41.1 ps  +1,011.3 ps  +15.9 ps  0    proven       739 s   3,297 MiB
``cbt_correct``       51,634           59,682          10,884.4             57,238       0          +632.1 ps    +30.3 ps  +921.3 ps    +19.7 ps  0    proven       266 s   1,184 MiB
``cbt_esc_sched``     35,884           44,882          5,893.3              44,938       0          +671.6 ps    +29.9 ps  +968.8 ps    +19.0 ps  0    proven       165 s   1,059 MiB
``cbt_select``        107,349          118,198         15,184.9             115,404      0          +1,080.6 ps  +29.5 ps  +1,140.9 ps  +17.6 ps  0    proven       248 s   2,019 MiB
``cbt_soft_engine``   395,599          438,779         61,049.6             427,617      0          +935.9 ps    +31.9 ps  +1,063.6 ps  +16.1 ps  0    proven       2579 s  7,440 MiB
``cbt_tp_load``       5,250            8,164           948.9                8,357        0          +1,073.8 ps  +31.9 ps  +1,136.2 ps  +19.5 ps  0    proven       65 s    414 MiB
``cbt_tp_delta``      8,154            13,481          1,519.0              13,400       0          +1,075.4 ps  +31.3 ps  +1,135.7 ps  +21.3 ps  0    proven       88 s    446 MiB
``cbt_tp_patterns``   325,862          363,020         44,792.5             356,273      0          +1,044.9 ps  +30.4 ps  +1,113.3 ps  +18.4 ps  0    proven       1241 s  6,079 MiB
``cbt_tp_collect``    41,327           47,326          6,355.6              46,981       0          +206.9 ps    +34.3 ps  +718.8 ps    +18.9 ps  0    proven       159 s   1,091 MiB
``cbt_tp_release``    24,845           29,391          3,806.7              29,402       0          +994.4 ps    +26.4 ps  +1,097.1 ps  +19.0 ps  0    proven       130 s   746 MiB
``cbt_tp``            398,832          440,478         58,636.8             430,489      0          +863.0 ps    +24.9 ps  +1,030.9 ps  +17.3 ps  0    proven       1503 s  7,385 MiB
====================  ===============  ==============  ===================  ===========  =========  ===========  ========  ===========  ========  ===  ===========  ======  =========

Every unit passes. In each, every net is routed,
the router's final DRC report is empty, no endpoint has negative setup,
recovery, hold or removal slack at either corner, and the TNS is 0.0 ps in
all four checks. Every merged GDS left only the unit's SRAM macros empty,
and every final netlist was proven equal to its RTL (exit 0 of the
checker).

The worst setup slack is +206.9 ps at ``WC`` in ``cbt_tp_collect``, on a
path through the unit from ``patterns_collect_beat[19]`` to the output
``patterns_collect_ready``, and the next is +273.7 ps in ``cbt_ingest``,
from the profile table input (``prof_table[3753]``) to the output
``ingest_buffer_close_desc[0]``. Each runs from an input port to an output
port, so it is charged both port budgets. Their syntheses left them at +86.4
ps and +81.1 ps, below the 312 ps aim, because synthesis times the ports
from the ideal clock. In every other unit setup has at least +671.6 ps at
``WC``, the least being in ``cbt_esc_sched``, from the ``watchdog`` input to
the watchdog counter (``wdog_count_q``).

The worst hold slack is +13.2 ps at ``BC`` in ``cbt_combine``, from the new
write queue's ``u_write/item_q[37]`` through a hold buffer and an inverter
to the write data of a combining-store macro. The macro asks for 50 ps of
hold time and its clock arrives 13.9 ps after the launching flop's, so the
path is 6.8 ps under the 20 ps that the repair aims at. The next is +15.9 ps
at ``BC`` in ``cbt_chien``, from the input ``kes_chien_syndromes[244]`` to
the write data of a header RAM macro, timed against the unit's reference
flop (see Unit constraints), and then +16.1 ps at ``BC`` in
``cbt_soft_engine``, between two stages of the selector's field inverter
(``u_select/u_rebuild/u_inv``). At ``WC`` no hold slack is below
+20.1 ps, which is a removal check from ``rst_n`` in ``cbt_deinterleave``,
and hold is worse at ``BC`` than at ``WC`` in every unit.

``cbt_select`` ran on commit ``663b545`` (documentation only on top of
``a2464a9``), beside the two runs below.

The final netlist of ``cbt_chien`` was proven equal to its RTL in 91 s,
with the same job as every other unit. On the release 1.3.1 RTL the proof
gave no answer within 23.7 minutes, because the reads of the header arrays
at a pointer that could pass their end, as far as the reference knew, gave
x there. The current RTL has 16 headers, which a 4-bit pointer fills, and
reads the header and bank arrays through views padded to every value of
their index, so no read of the reference gives x.

The five runs on ``ae23fac`` went at most two at a time, and ``cbt_tp``
alone beside the gate-level run. The equivalence proof took 923 s for
``cbt_tp_patterns`` and 244 s for ``cbt_tp``. In ``cbt_tp`` the worst setup
path at ``WC`` runs from the input ``flush_abort`` to the output
``tp_sched_done_result[39]`` (+863.0 ps), so it is charged both port
budgets, and the worst hold path is at ``BC`` between two registers of the
decoder's solver (``u_patterns/u_kes``, +17.3 ps). In ``cbt_tp_patterns``
the worst setup path runs from ``clear`` to ``delta_patterns_ready``
(+1,044.9 ps), and the worst hold path is between two stages of the second
Chien search's field inverter (+18.4 ps at ``BC``). In ``cbt_correct`` and
``cbt_word_entry`` the worst setup paths run from an input port to an
output port (``ret_correct_rd_parity_error`` to ``correct_ret_rd_en``,
+632.1 ps, and ``comb_entry_hdr[421]`` to ``entry_rob_alloc_valid``, +788.5
ps), and the worst hold paths are between two registers at ``BC`` (+19.7 ps
and +19.0 ps). In ``cbt_chien`` the worst setup path runs from
``kes_chien_ctx[467]`` to ``kes_chien_ready`` (+814.0 ps).

Not run
-------

* Layout of the whole block, about 1.5 million cells with the fallback,
  which at the rate of the decoder's and the engine's runs would take about
  30 GB, more than the machine's 24 GB. The top level's own logic and the
  reset synchronizer are therefore not laid out (see Coverage of the
  block). The soft engine and the decoder were laid out whole under Layout
  after the test-pattern fallback. The figures under Results, before
  Layout, are from synthesis alone.
* Hold and the fast corner outside the layout tables. Synthesis times
  setup at the slow corner only.
* Equivalence of the whole block's synthesis netlist. Only the final
  netlists of the units in the layout tables were proven.
* KLayout DRC with the flow's deck and LVS, for which ASAP7 has no deck,
  so the layout's DRC figure is the router's own. The flow's ``drc``
  target was started by hand on the GDS of ``cbt_deinterleave`` with the
  settings of ``make pnr`` and stopped after 11 minutes, with 43 of the
  deck's 271 rules done and still in the rules of the cells' transistor
  layers, so it gave no result. Simulation of the routed netlists.
* An antenna check in substance. The report check reads the flow's antenna
  report, but ASAP7's LEF files carry no antenna rule, so no violation can
  be found.
* Hold at the unit ports against the real partners. The reference flop of
  each unit stands in for them (see Unit constraints), and the hard word
  buffer's write data in ``cbt_correct`` depends on it most.
* Hold repair after the detailed route. The flow repairs hold on the global
  route's estimates only, so the routed slack is what is left of the 20 ps
  margin.
* The closed tracks behind the pin edge in ``cbt_rel_sort``,
  ``cbt_soft_rows`` and ``cbt_soft_engine``, whose ``fakeregfile_128x64``
  pins can meet the same fault as ``cbt_out_dma`` (see Tracks behind the
  pin edge in ``cbt_out_dma``). Their layouts were not run with it.
* Hold at the slow corner and setup at the fast corner in the units that
  are not in the table under Layout at both corners. Their tables above
  judge setup at ``WC`` and hold at ``BC`` only, on the RTL of their own
  runs. The soft engine's units that are laid out alone are inside
  ``cbt_soft_engine``'s run.
* Gate-level runs beyond the six tests under Gate-level simulation, of
  the layout's netlists or with delays. The SRAM macro models are ours and
  have not been compared with any model from the macros' source, because
  the PDK gives none.
