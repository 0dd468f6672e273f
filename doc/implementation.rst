Implementation
==============

Chubut-RS is synthesized as one flat netlist for the ASAP7 PDK at 320 MHz
(3.125 ns), timed with the RVT standard cells at the slow corner (SS). Every
RAM wrapper that holds more than 4,096 bits, parity included, is built from
the PDK's SRAM macros, and smaller arrays stay flops. ``make synth`` runs the
whole step and writes its netlist and reports to ``build/synth/cbt_top``.
``tools/README.rst`` describes the command line and each report file.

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
width only, with every slice on the same address and enables, so no bank
multiplexer is added after the macros.

=====================================  =========  ============  ========================  ======
Instances                              Wrapper    Words x bits  Macro per instance        Macros
=====================================  =========  ============  ========================  ======
``u_deinterleave`` banks (8)           single     512 x 49      7 ``fakeram_512x8``       56
``u_retention`` slots (16)             single     256 x 65      2 ``fakeram7_256x34``     32
``u_correct.u_hard_buf`` slots (4)     single     256 x 17      1 ``fakeram7_256x34``     4
``u_out_dma`` queue RAMs (3)           1R1W       64 x 129      3 ``fakeregfile_64x64``   9
=====================================  =========  ============  ========================  ======

For the single-port macros ``ce_in`` is the OR of the read and write enables
and ``we_in`` is the write enable. The macro's output register takes the
place of ``read_word_q``, so it must hold its value while ``ce_in`` is low,
as the flop version does. For the register files both clocks are ``clk`` and
every ``wmask_in`` bit is set, and a read of the address that is being
written must return the old word, as the wrapper promises. The PDK gives no
simulation model of the macros, so these are requirements on the models that
the testbench brings. A wrapper whose depth has no macro shape (over 512
words single-port, over 128 words 1R1W) stops elaboration with ``$error``.

The largest arrays that stay flops are FIFOs of 1,962 bits and less.

Results
-------

The figures below were measured by ``make synth``. It runs in about 50 s on
eight threads.

=================================  =================================
Figure                             Value
=================================  =================================
Cells                              996,012
Area                               172,347 um\ :sup:`2`
Flops                              182,633
Macros                             121
Worst slack (setup, SS)            +0.2 ps
Total negative slack               0 ps
Unconstrained endpoints            0
Timing met                         yes
=================================  =================================

The slacks come from the timing report of the netlist with ideal clocks and
wires estimated by fan-out, after the synthesis tool has built buffer trees
on nets to eight or more data pins. The tool's own estimate of the layout,
which adds the remaining buffers and a clock tree, calls the clock met with
16 ps to spare. The macro timing comes from the single characterization that
the PDK gives for the macros (0.7 V, 25 C), not from a slow corner.

These are the worst endpoints. Depth counts the cells after the launching
flop or port.

=========  ====================================================  ===========================================  =====
Slack      Start                                                 End                                          Depth
=========  ====================================================  ===========================================  =====
0.2 ps     ``g_engine[1].u_engine.u_assign.raise_q``             ``u_assign.u_queue.slot_q`` (many bits)      44
=========  ====================================================  ===========================================  =====

The run with both soft engines in the top level first missed the clock by
324 ps in the interpolation engine, where the smallest weighted degree was
found by a chain of compares through the running choice. The choice is now
made by comparing every pair at once. The remaining worst path is the
assigner's sorted queue, where one inserted entry fans out to every slot
comparator, and it has no margin left, so it must be pipelined before
layout.

The first run of the flow failed by 658 ps on the reliability of word entry,
a chain of eight compares that fed the parity bit of the hard word buffer
macros. Word entry now registers the bit magnitudes and takes their minimum
in a tree of three compare levels one stage later.

The ``rec_addr_q`` and ``data_addr_q`` paths in ``rtl/cbt_out_dma.sv`` are
64-bit sums of a base register and the masked, shifted index. They meet
timing with 97 ps to spare, and the margin moved by over 100 ps between two
runs with small unrelated RTL changes, so they are the first paths to fix
before layout. The index only reaches bit 23, so the sum can be split into a
24-bit add and a registered increment of the upper bits.

Not run
-------

* Layout. No figure here includes placement, real wires, a clock tree or
  repair, and the macros have not been placed.
* Hold. Synthesis does not time hold, so the minimum delays and the hold
  uncertainty are unchecked until layout.
* Equivalence of the netlist against the RTL. The run keeps register
  polarity so that the check can pair registers, but it has not been run.
* Gate-level simulation, and any simulation with the macros, whose models
  the testbench does not have yet.
* The fast corner. Only the slow corner was timed.

