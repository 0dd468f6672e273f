Chubut-RS design
================

Chubut-RS decodes Reed-Solomon words over GF(2^8) at one symbol per cycle. It
tries hard-decision decoding first and hands the words that the hard decoder
cannot correct, or whose correction looks suspicious, to an algebraic
soft-decision list decoder. Every word that enters decoding leaves as exactly
one completion record, in entry order. A programmable encoder sits beside the
decoder and shares only the register block with it. This page is the tour of
the hardware for a new colleague. What is seen at the ports is specified in
``interface.rst`` and the soft pass in ``soft_pass.rst``.

The block runs on one clock, ``clk``, aimed at 320 MHz in ASAP7, with one
asynchronous active-low reset. The reset is released through
``cbt_reset_sync``, and every unit below sees only the synchronized reset.

Units
-----

.. list-table::
   :header-rows: 1

   * - unit
     - modules
     - job
   * - 1 ingest and deinterleaver
     - ``cbt_ingest``, ``cbt_deinterleave``
     - stream slave, frame checks, profile snapshot, double-buffered frame
       SRAM written in arrival order and read out codeword by codeword
   * - 2 combining
     - ``cbt_combine``, ``cbt_combine_read``, ``cbt_combine_write``
     - the combining rules, four slots of LLR sums in SRAM, replay of evicted,
       timed-out and flushed slots, word headers, the single stream into word
       entry
   * - word entry
     - ``cbt_word_entry``
     - sequence number, reorder buffer entry, retention slot and hard-path
       credit (a hard slot or ring entries), fan-out of every symbol
   * - 3 syndromes and key equation
     - ``cbt_syndrome``, ``cbt_kes``, ``cbt_kes_pe``
     - 32 syndromes and the erasure points at one symbol per cycle,
       inversionless errors-and-erasures Berlekamp-Massey
   * - 4 root search and correction
     - ``cbt_chien``, ``cbt_correct``, ``cbt_correct_decide``,
       ``cbt_hard_buf``
     - 8-way Chien search, Forney values, hard word buffer, correction stream,
       output re-check, miscorrection screen, final-or-escalate decision
   * - 10 retention store
     - ``cbt_retention``
     - every word's LLR sums until the word is final
   * - 11 reorder buffer and output DMA
     - ``cbt_rob``, ``cbt_out_dma``, ``cbt_dma_pack``, ``cbt_ext_queue``,
       ``cbt_ext_pack``
     - 64 words in flight, data slot and extrinsic chunk writes in production
       order, completion records in sequence order, ring flow control
   * - flush
     - ``cbt_flush``
     - flush sequencer: input hold, frame close, drain, abort and output
       restart, end condition
   * - 12 encoder and registers
     - ``cbt_encoder``, ``cbt_regs``, ``cbt_profile_compile``, ``cbt_stats``,
       ``cbt_irq``
     - systematic LFSR encoder, APB block with the profile table, counters and
       interrupts
   * - 13 test-pattern decoder
     - ``cbt_tp``, ``cbt_tp_load``, ``cbt_tp_delta``, ``cbt_tp_patterns``,
       ``cbt_tp_collect``, ``cbt_tp_release``
     - Chase fallback for words that the engines cannot take or give up on,
       with its own copy of the word, solver and Chien search

Units 5 to 9 form ``cbt_soft_engine``, which ``cbt_top`` instantiates twice
behind the escalation scheduler ``cbt_esc_sched`` (unit 10), with the
test-pattern decoder beside them. The retention store has four readers (the
correction retry, the two engines and the fallback), and the output DMA has
four sources in the same order. The engine is
described in ``soft_engine.rst``. The shared pieces are ``cbt_pkg`` (widths, structs, enums),
``cbt_extrinsic`` (the extrinsic datapath, placed in the correction stream,
in each engine and in the test-pattern decoder), ``cbt_gf_pkg`` and ``cbt_gf_mul`` (a multiplier that takes the field's
reduction constants as an input, because the field polynomial is chosen per
profile), ``cbt_gf_inv`` (an 11-stage pipelined inverter), the RAM wrappers
``cbt_ram_sp`` and ``cbt_ram_1r1w``, ``cbt_fifo``, ``cbt_reg_slice`` and
``cbt_reset_sync``.

Field arithmetic
----------------

A profile names its field by the low byte of p(x) = x^8 + POLY. The profile
compiler derives the seven reduction constants x^8 ... x^14 mod p(x), and a
multiply is a carry-less 8 x 8 product whose bits 8 to 14 select those
constants. The constants travel with every word in its profile snapshot, so
two words of different fields can sit in neighbouring pipeline stages. The
compiler also derives alpha^FCR, alpha^(1-FCR), alpha^(N-1) (the point of
the first symbol of a word, where the erasure points start), the roots
alpha^(FCR+i) for the syndromes and the generator polynomial for the encoder,
which takes at
most 300 cycles and is the reason a compiling profile holds its frames back.

Life of a word
--------------

1. Ingest checks the frame, snapshots the compiled profile into a frame
   descriptor at the start-of-frame beat, and writes the beats in arrival
   order into the free bank of the frame buffer. Each bank holds 2,048 raw
   48-bit beats and is split into four sub-banks of 512 by the top address
   bits. Banks are used in turn. A frame of at most 512 beats (n x depth) is
   a small frame and takes only the next sub-bank of its bank, the four
   sub-banks of a bank in turn, so it waits for one sub-bank to be read
   rather than the whole bank. A frame being read, one waiting to be read,
   two in the deinterleaver's queue and the one being written can then all
   be small frames.
2. When a frame closes, the deinterleaver reads its bank codeword by codeword
   (beat i D + c for symbol i of codeword c), one symbol per cycle and with
   no gap between codewords or frames. Positions that a short frame never
   received read as zero LLRs. A frame that is not a small frame hands each
   sub-bank back once its last codeword has passed it, and a small frame hands
   its sub-bank back with its last symbol. Small frames hide the turnaround
   from a frame's last beat to the end of its read-out, which would otherwise
   cost two cycles per frame with two banks, so frames of 3 to 512 beats
   stream at one beat per cycle as longer ones do (``make test SUITE=ingest
   TESTS=test_short_code_rate``). The combining store judges the frame by its
   tag and copy number. A single copy goes on with its LLRs sign-extended to
   8-bit sums, while the copies of a multi-copy frame are summed in a slot
   and released as one frame (see the combining store below).
3. Word entry takes the next reorder buffer entry (which carries the 32-bit
   sequence number), a retention slot and a hard-path credit, which is a
   hard slot or, for a word of n <= 8, n entries of the hard word buffer's
   ring. All three are kept as ready-to-take state, so the first symbol of
   a word follows the last symbol of the previous one without a bubble.
   Each symbol goes to the retention store (64 bits of LLR sums), the hard
   word buffer (hard symbol, reliability, the smallest magnitude of its
   eight LLRs, and the erased mark) and the syndrome unit.
4. The syndrome unit runs Horner's rule on the hard symbols, highest position
   first, so the virtual zeros of a shortened code cost nothing. The
   key-equation solver works on one word's syndromes while the next word
   streams in. The Chien search then tests eight stream indices per cycle
   below n in stream order, and the Forney values go through the one
   pipelined inverter (see Root search and correction below).
5. The correction stream reads the hard word buffer at one symbol per cycle
   as soon as the root count is known, applies each Forney value as it
   reaches that symbol, recomputes the syndromes of every output symbol,
   and sends the k message bytes to the output DMA before the word is known
   to be final, with the word's n extrinsic symbols beside them when its
   profile has the extrinsic output on. Only the completion record releases
   a word.
6. At the end of the stream the word is final as OK, or it escalates, or it
   completes FAILED. An escalating word goes into the scheduler's queue of
   eight and to the first free engine, which reads the word's LLR sums from
   the retention store, runs passes at list sizes 1, 2, ... up to the
   profile's maximum, writes the released word through its own DMA source
   and reports its result to the reorder buffer. The retention slot is freed
   when the word is final.
7. The reorder buffer issues records strictly in sequence order, each after
   every write response of its word's data and extrinsic chunks has come
   back.

Key-equation solver
-------------------

The solver runs Berlekamp-Massey without inversions, started from the erasure
locator Gamma(x) as ``interface.rst`` describes under Erasures. Every word
takes n - k steps of one cycle whatever its erasure count f, and the result
is valid n - k + 1 cycles after the syndromes are taken. On the hard path
the next word's syndromes are taken in the same cycle as the Chien search
takes the result, so back-to-back words are n - k + 1 cycles apart. That is
at most n cycles for every code, and exactly n for k = 1 (both measured by
``make test SUITE=kes TESTS='cycles|period'``, for f = 0, 0 < f <= n - k and
f > n - k). The state arrays are loaded at that edge while the Chien search
samples their old contents, so the result needs no register of its own.

The test-pattern decoder and the candidate rebuild instantiate the solver
with ``TAKE_AT_HANDOVER`` = 0, which takes the next syndromes only in the
cycle after the hand-over, n - k + 2 cycles per word. The fallback's pattern
timing (Test-pattern decoder, Timing) is built on that pace.

The first min(f, n - k) steps are erasure steps, and each multiplies the
state by (1 - X x) for the next erasure point X. The syndrome unit hands over
the points of the first 32 erased symbols with the syndromes, and the solver
shifts them through a register so that the current point is always in the
first entry. The remaining steps are Berlekamp-Massey steps. Because
ERASE_MAX is at most n - k - 2, a word that can be decoded always has steps
left for its errors. A word with f > n - k folds in only its first n - k
points and reports L = n - k. It is over ERASE_MAX and is rejected anyway.

Three arrays of the same processing element (``cbt_kes_pe``) carry the
state. Each cell has a delta and a theta register and two multipliers.

.. list-table::
   :header-rows: 1

   * - array
     - cells
     - delta after step r
     - theta after step r
   * - discrepancy
     - 32
     - coefficients r and up of S(x)Psi(x), one cell lower per step, the
       discrepancy in cell 0
     - coefficients r and up of S(x)B(x)
   * - locator
     - 33
     - Psi(x) in place
     - B(x) in place
   * - evaluator
     - 32
     - S(x)Psi(x) mod x^32 in place
     - S(x)B(x) mod x^32 in place

In a Berlekamp-Massey step every cell computes delta <- gamma a + Delta b,
where Delta is the discrepancy from cell 0 and gamma the last discrepancy
that caused a swap (1 at the start). In the discrepancy array a is the delta
of the cell above and b the cell's own theta. In the two in-place arrays a
is the cell's own delta and b the theta of the cell below, which is the
multiply by x. A step swaps when Delta is not 0 and 2L <= r + f. Then L
becomes r + 1 + f - L, gamma takes Delta and theta takes a. Otherwise theta
takes b, so B(x) moves up by one.

An erasure step reuses the datapath with the point X in place of Delta and
loads theta with the new delta as well. Theta therefore equals delta during
these steps, so b is the old delta of the cell below (in place) or of the
cell itself (discrepancy array), and delta <- a + X b is exactly the product
with (1 - X x) in all three arrays. Gamma needs no override, because no swap
can happen before the first Berlekamp-Massey step and it is still 1. L counts
up by one per erasure step. After f erasure steps we have Psi = B = Gamma and
L = f at step f, which is where the algorithm in ``interface.rst`` starts.

For example, with n - k = 32, 20 erasures and 6 errors, steps 0 to 19 build
Gamma(x) of degree 20, and the 12 Berlekamp-Massey steps that follow find the
6 error positions, ending with L = 26.

Psi and Omega = S(x)Psi(x) mod x^(n-k) come out multiplied by one common
factor, the product of the gamma of every Berlekamp-Massey step. It is never
0, it is Psi_0, and the roots and Forney values do not depend on it. Evaluator coefficients at or
above n - k are forced to 0 at the output.

The errors-only solver of release 1.0 was a single RiBM array of 49 cells
with the locator landing in cells 16 to 32, plus 16 evaluator cells. A
locator of degree 32 would need 65 cells in that form, so we keep the
locator in an array of its own for the same cost, and it stays in a fixed
place. The candidate rebuild of each soft engine instantiates the solver
with ``ERASURES`` = 0, which leaves out the points and keeps 17 locator and
16 evaluator cells, the size of the release 1.0 solver.

Memories
--------

Every RAM sits behind a wrapper that keeps an even parity bit with each word
and reports a parity error with the read data. Arrays over 4,096 bits are
meant to map to the PDK's SRAM macros at layout, which are single-port or
small 1R1W register files, so the units bank their memories instead of asking
for dual ports.

.. list-table::
   :header-rows: 1

   * - memory
     - owner
     - size
     - access
   * - frame buffer
     - ``cbt_deinterleave``
     - 2 banks x 4 sub-banks x 512 x 48 bits
     - one bank written in arrival order while the other is read in codeword
       order, or for small frames one sub-bank written while others are read
   * - retention store
     - ``cbt_retention``
     - 22 slots x 256 x 64 bits, one single-port RAM per slot
       (``u_retention.g_bank[s].u_ram.mem`` under ``cbt_top``, parity in
       bit 64)
     - written at entry, read by the correction retry and later the engines
       and the fallback
   * - combining slots
     - ``cbt_combine``
     - 4 slots x 4 sub-banks x 256 x 130 bits (two symbols per word)
     - one read or write per slot per cycle, shared by the frame being added
       and the replay
   * - hard word buffer
     - ``cbt_hard_buf``
     - 8 slots x 256 x 17 bits, one single-port RAM per slot, and a ring of
       128 x 17 bits in a 1R1W RAM (flops) for words of n <= 8
     - written at entry, read by the correction stream
   * - Chien headers
     - ``cbt_chien``
     - 16 x 628 bits, 1R1W (10 ``fakeregfile_64x64`` under
       ``CBT_SRAM_MACROS``), holding the syndromes and the profile fields
       that only shape the decode (roots, field constants, POLY, FCR, BETA,
       BUDGET, STOP_RULE, OVERLOAD)
     - written at the Chien load, read ahead of the correction stream's take
   * - output data queue
     - ``cbt_dma_pack``
     - 1R1W
     - whole words of message bytes in production order
   * - test-pattern copy
     - ``cbt_tp``
     - 4 banks x 256 x 64 bits, one single-port RAM per bank
       (``u_tp.g_copy[b].u_ram.mem`` under ``cbt_top``, parity in bit 64)
     - bank t mod 4 written by the load for the t-th take since reset or
       the last flush, then read by the collector and the release stage of
       that word

The profile table, the reorder buffer entries and the small queues are flops.

Combining store
---------------

``cbt_combine`` sees every frame in the order the frame buffer reads it out.
The frame descriptor arrives ahead of the symbols, and the frame is judged
when it reaches the head of a two-entry queue and the previous frame is
leaving: its tag is looked up in the four slots and in the table of the last
16 released tags, and the rules of ``interface.rst`` give one of seven modes.

.. list-table::
   :header-rows: 1

   * - mode
     - when
     - what the symbols do
   * - pass
     - copy 0 with LAST_COPY
     - sign-extended and sent to word entry, as before the store existed
   * - open
     - copy 0 without LAST_COPY, tag not resident and not recently released
     - written into a free slot, or into the oldest slot after evicting it
   * - add
     - a new copy of a resident tag whose profile snapshot equals the slot's
     - added to the slot's sums and written back
   * - add and release
     - as add, with LAST_COPY set or copy 3
     - added to the slot's sums and sent to word entry, with no write-back
   * - drop
     - late, duplicate or mismatched copy
     - consumed at one per cycle and counted
   * - deferred add
     - add and release, while a replay waits ahead of it
     - added to the slot's sums, written back and replayed later
   * - deferred pass
     - pass, while a replay waits ahead of it and a slot is free
     - written into the free slot and replayed later

A slot keeps its tag, the profile snapshot of copy 0, the copy numbers seen,
the copy count, the length-error flag and one incomplete bit per codeword
(ANDed over the copies) in flops. The sums live in the slot's RAM in
codeword read-out order, so symbol i of codeword c is sum number c n + i.
Each RAM word holds two sums (65 bits each, the eight 8-bit LLR sums and a
poison bit), which lets an add run at one symbol per cycle on a single-port
RAM: a pair costs one read and one write. The frame buffer poison and a
second slot parity error are kept in the poison bit, so a word entry symbol
is poisoned when any copy's read of it was.

The judge compares the frame's whole snapshot with every slot's in the same
cycle as the tag lookup and picks the result of the hit slot. A copy under
the same profile index is therefore a mismatch when the profile was
recommitted with other values after copy 0 arrived, and a recommit with
equal values changes nothing.

Reads go through ``cbt_combine_read``, which reads the pair words of one
slot in order with one read in flight, checks parity in the cycle after the
RAM returns the word and reads a failed word once more before it passes it
on poisoned. A read-out can start as soon as the previous one has issued its
last address. Every read carries its slot, address and frame down the
reader's stages, so a retry of the previous read-out's last word still goes
to the right slot. One instance reads for the adds and a second one serves
replays. The slot port gives the replay first choice, then the add's read,
then the write. Because a reader issues at most every other cycle, the write
gets the cycles in between.

Writes go through ``cbt_combine_write``, which pairs the symbols and queues
up to six pair words. Each queued word keeps its slot, its frame (a 2-bit
count of judgments) and a behind bit. The behind bit is set when the word is
new content for a slot whose previous content still waits to be replayed,
and only such a word has to stay below the replay's read count. The queue
tells the store, per slot, which words are pending, which of them are
content that a replay must read first and which are behind a replay.

Release order
~~~~~~~~~~~~~

A release is queued in an eight-entry order queue when it is decided: a pass
or an add-and-release frame at its judgment, an evicted slot at the judgment
of the copy 0 that evicts it, a timed-out slot when its timeout fires, and a
flushed slot when the flush releases it. Word entry takes symbols only from
the head entry, and frames that only write (open, add and drop) keep
streaming during a replay. A timeout is never decided in the same cycle as a
judgment, and it waits while the frame in read-out writes its slot, while a
word for the slot is queued, and while the slot is read ahead, so a slot is
always released with all of its copies' writes done. A replay starts only
when no word of the slot's released content is queued.

A replay holds word entry for a whole frame time. If a pass or an
add-and-release frame judged behind it waited at the head of the frame
buffer, ingest would fill the other bank and then stall for most of that
time. Such a frame is therefore deferred: it is written into a slot (its own
slot for an add, a free slot for a pass) and its release is queued as a
replay of that slot, decided at its judgment like any other release. The
replay waits until those writes are done. A pass with no free slot, or an
add whose slot still has an older replay pending, waits instead.

The replayed slot's state is copied aside when it is released, and a copy 0
can take the slot at once. Its writes stay behind the replay: a write into a
slot with a replay pending is allowed only below the number of words that
the replay has read and checked, and that number is 0 until the replay
reaches the head of the queue. When word entry holds the replay back, the
new copy stalls behind it and the frame buffer stalls behind that. We allow
only one pending replay per slot, so an eviction, timeout or flush release
of a slot whose previous content is still being replayed waits.

For example, with tags 1 to 4 resident in slots 0 to 3 in that order, a copy
0 of tag 5 evicts tag 1 from slot 0. Tag 1's words go to word entry from
slot 0 while tag 5's copy 0 is written into slot 0 a few words behind. If
the last copy of tag 2 follows while tag 1's replay is still running, it is
added into slot 1 and slot 1 is queued for replay behind slot 0. A single
copy after it finds no free slot and waits at the head of the frame buffer
until both replays have sent their last symbols.

Flush side
~~~~~~~~~~

While ``flush_drain`` is high, no new descriptor arrives. Once the frame in
read-out and its writes are done, the store releases the resident slots one
per cycle, oldest first, into the order queue, without counting them and
without timeouts. ``combine_idle`` is high when no slot is resident, no
replay is pending or running, no frame is queued or streaming, no write is
waiting and the output register is empty. The flush sequencer raises
``flush_drain`` once ingest has closed its frame and the frame buffer is
empty, so a slot can still time out as usual before that.

Slot RAMs
~~~~~~~~~

A slot is 1,024 pair words in four sub-banks of 256, each a ``cbt_ram_sp``
of 130 bits, which maps to four 256 x 34 macros under ``CBT_SRAM_MACROS``
(16 macros per slot). Sum number j of a frame is in pair word j div 2,
sub-bank (j div 2) div 256, row (j div 2) mod 256. An even j takes bits
[64:0] and an odd j bits [129:65], each as the poison bit above the eight
LLR sums (bit b's sum in bits [8b+7:8b]), and bit 130 is the parity bit.
The storage arrays are:

.. list-table::
   :header-rows: 1

   * - slot
     - storage arrays
   * - s (0 to 3)
     - ``u_combine.g_slot[s].g_sub[b].u_ram.mem[row]`` under ``cbt_top``, b
       from 0 to 3

Throughput
~~~~~~~~~~

The store keeps the frame buffer's read-out at one symbol per cycle across
frames, so that it does not fall behind an input that delivers a beat every
cycle. Three things make that work.

First, the next frame is judged in the cycle the previous frame takes its
last symbol, even when that frame's last pair words are still queued for
writing. A stream read waits while a word of an earlier frame is queued for
the same slot at or below the read's address, or while the frame in read-out
still has to write that address. A release of a slot by eviction or by a
deferred mode waits for words held behind an earlier replay of the slot. A
frame also waits while words of a frame older than the leaving one are
queued, which happens only after a very short frame or while those words
wait behind a replay.

Second, the reader for the adds reads ahead. Once it has issued the last
address of the frame in read-out, it starts on the frame at the head of the
frame queue if that frame would be an add of any kind. The judgment can
still pick add, add and release or deferred add, but all three read the same
slot, because the tag lookup changes only by a judgment or a release, and
the slot cannot time out while it is read ahead. The first words of the next
copy are therefore in the reader's queue when its first symbol arrives. The
reads ahead take port cycles that the writes would have had, so the write
queue holds six words rather than two.

Third, when timeouts are off (``COMB_TIMEOUT`` 0) and no replay is queued or
running, the replay reader reads ahead the slot that the copy 0 at the head
of the frame queue will evict. Timeouts are held while it does. The replay
then sends its first symbol in the cycle its entry reaches the head of the
order queue, instead of after the reader's first reads, so a release of the
evicting tag that follows does not wait for it.

For example, with tags of three copies back to back, copy 1 of a tag is
judged in the cycle copy 0 takes its last symbol. Copy 1's reads of words 0
to 2 were issued while copy 0 was still streaming, because copy 0 had
written them some 2,000 cycles before, and copy 1's first symbol is taken
the next cycle. Copy 0's last pair words are written in the cycles after
that, on the port cycles that copy 1's reader leaves free.

The unit suite sends copies of RS(255,223) at depth 8 back to back with word
entry always ready. It checks that no input cycle stalls after the first
frame and that the cycles from a frame's last beat to the store's take of
its last symbol stay within 4 of each other from the second frame on
(``make test SUITE=combine TESTS=read_out``):

.. list-table::
   :header-rows: 1

   * - stream of 24 tags
     - input stalls
     - take lag
   * - two copies per tag
     - none
     - 2,045 cycles for every frame
   * - three copies per tag
     - none
     - 2,045 cycles for every frame
   * - four copies per tag
     - none
     - 2,045 cycles for every frame
   * - two to four copies, a stale copy 0 ahead of each tag and a single
       copy after it, timeouts off, so that every tag's copy 0 evicts
     - none
     - 2,049 cycles from the sixth frame on (2,045 before the first two
       evictions in a row)
   * - two or three copies, a stale copy 0 ahead of each tag that times out
       (``COMB_TIMEOUT`` 4,500), with deferred adds and passes
     - none
     - 2,045 cycles for every frame

Timeout and flush replays are not read ahead, and neither is an eviction
while timeouts are on, so a release that waits behind such a replay waits
for the replay reader's first reads as well. The four shorter runs of
``make test SUITE=combine TESTS=rate`` (two to four copies per tag and a
single copy after each, with no replays, an eviction for every tag, one
timeout replay and four timeouts in a row) keep the soft input at a beat in
every cycle (100%, target 98%). Downstream of word entry the combined
frames need less than the input rate, and the single copies need what
``test_line_rate_255_223_depth8`` measures.

Erasures
--------

A symbol that the demodulator flags with ERASE reaches decoding as a symbol
whose eight LLR sums are all zero, and nothing else in the front end carries
a flag. Ingest zeroes the beat before the frame buffer when the frame's
snapshot has ERASE_EN. The SOF beat takes ERASE_EN from the profile it
names, as a bit picked per profile like ingest's other opening-beat
decisions, and every later beat from the open frame's descriptor. The zero
goes in front of the data register, so the frame buffer's write data still
comes straight from a flop. Copies then add up as usual, and a position is
zero after combining only when every copy added was flagged there (or
carried zero LLRs of its own).

Word entry marks a symbol erased when its word's profile has ERASE_EN and
all eight sums are zero. The test is made in the symbol stage and
registered, so the hard word buffer's write data gets the mark from a flop
beside the hard decision and the reliability, and the path from the LLR
register into the buffer's macro is no longer than before. The mark goes to
the hard word buffer (``hard_sym_t.erased``, one more bit per word, which
still fits one ``fakeram7_256x34`` per slot with its parity bit) and with
the symbol to the syndrome unit (``entry_syn_erased``). Word entry keeps its
own count f of the word's erased symbols for the statistics and raises three
one-cycle events a cycle after the write stage:

.. list-table::
   :header-rows: 1

   * - event
     - pulse
   * - ``erased_symbol``
     - for every erased symbol written
   * - ``word_erased``
     - with the last symbol of a word with f >= 1
   * - ``word_erase_limit``
     - with the last symbol of a word with ERASE_EN and f > ERASE_MAX

The syndrome unit gathers the erasures beside its Horner lanes, one symbol
per cycle with no stall of its own. A point register starts at the
snapshot's ``alpha_top`` (alpha^(n-1)) on the first symbol and is multiplied
by alpha^-1 after every symbol, a right shift that folds in the field
polynomial when bit 0 falls out, as the Chien search does it. So the
register holds X = alpha^(n-1-s) while symbol s is taken. Every erased
symbol adds one to the count, and the first 32 write their point into the
slot the count names. The count and points go into the output register with
the syndromes and reach the solver as ``syn_kes_erasures`` (``erasures_t``).
Slots past min(f, 32) are 0. For example, an RS(255,223) word erased at
stream indices 0 and 254 hands over f = 2 with points alpha^254 and 1.
Thirty-two points are enough, because ERASE_MAX is at most n - k - 2 and
a word with more erasures is rejected whatever its locator says.

Flow control
------------

Backpressure travels from the AXI write channels to the input and never drops
a word. The output DMA stalls its sources only when its data queue is full,
the correction stream then stalls, its credits run out, word entry stops
taking symbols, the deinterleaver stops, and ingest finally drops
``s_axis_soft_tready`` when the bank or sub-bank that the next frame needs
is still in use, or when the deinterleaver's queue of two closed frames is
full. The ring window is a second brake: the DMA never writes a slot or
record more than N sequence numbers ahead of the consumer index that
software writes.

Root search and correction
--------------------------

The solver hands over the errata locator Psi (up to degree 32), the
evaluator Omega (up to degree 31), the length L and the erasure count f.
Both polynomials carry one unknown nonzero factor, which cancels in the
roots and in Forney's quotient. The frame latency leaves no room for the
old order of a full scan, then every Forney value, then the stream, because
32 roots would take the Forney pipeline alone past the budget. So
``cbt_chien`` scans in stream order, offers the word to ``cbt_correct`` as
soon as the scan has counted its roots, and keeps writing Forney values
while the word streams. The lanes take the next word in the last cycle of
a scan, so up to eight words can be between the solver and the end of the
correction stream, each in its own root bank.

Chien search
~~~~~~~~~~~~

Stream index s has the point X = alpha^(n-1-s). Lane m of the eight lanes
holds, in column u = 0..32, the term Psi_(n-k-u) X^u for its current point,
so the columns sum to X^(n-k) Psi(X^-1), which is zero exactly at a root.
Columns past n - k hold 0. One more column holds X itself for the Forney
stage. At the start every lane loads the locator shifted to that alignment,
and lane m loads its point alpha_top alpha^-m, where alpha_top =
alpha^(n-1) comes with the profile snapshot. The set-up steps then raise the
points to the power of every column: step b squares each lane's point and
multiplies the columns whose u has bit b set, so after clog2(n - k + 1)
steps column u holds Psi_(n-k-u) X^u. We chose this over a table of powers
of alpha_top because it uses the lanes' own multipliers and needs no
inverse.

A word of n <= 8 is covered by one scan cycle and stops after those
clog2(n - k + 1) steps, two or three. A longer word takes six steps,
because the scan factors alpha^(-8u) are built in the same cycles from
a chain of alpha^-1 steps, run in thirds of at most 11 links over the first
three cycles, and three squarings. A chain of 16 links in one cycle missed
the clock in synthesis. Each scan cycle then multiplies column u
by alpha^(-8u), which moves every lane eight stream indices on. Lanes at or
past index n never hit. The load notes whether the locator has a term past
n - k, which the alignment would drop, and such a locator is rejected.

The locator is accepted in the first set-up step when f is within
``ERASE_MAX`` (on a profile with ERASE_EN), 2L - f is at most n - k, L is
at most n - k - 2 on a word with f >= 1 (the erasure guard), and the
degree of Psi is exactly L. A rejected locator finds no roots at all, and an
accepted one finds at most L. A block with roots goes into a queue of four
blocks, and a serializer takes its roots out one per cycle, lowest lane
first, so roots leave in stream order. The scan holds only when the queue is
full and the current block has roots, which takes five blocks with roots
waiting at once.

The header of a word is the word's bank, the root count, ``accepted``
(locator accepted and root count equal to L), f, the syndromes and the
context. There are ``CHIEN_HEADERS`` (16) entries, written at the load, and
each is split in two. Every field that steers the word, goes into its
record or moves a pointer or a credit stays in flops (132 bits an entry,
2,112 in all): the bank, f, the sequence number, the reorder-buffer index,
the retention and hard slots, the tag, the codeword index, the copies, the
incomplete, length-error and poisoned flags, and the profile's index, n, k,
n - k, t, DEPTH, TP_ETA, MAX_LIST, EXT_EN, ERASE_EN and ERASE_MAX. The rest
(628 bits) goes into a 1R1W RAM. A poisoned word is never decoded or
escalated, so a parity error there can only cost the word itself. The count
and ``accepted`` go into flops at the last block. Headers are offered to
``cbt_correct`` in load order once scanned.

The RAM's read register holds the oldest header. It is read in the cycle
after that header's load, or in the cycle the header before it is taken,
and the header is offered from the cycle after the read lands, once its
parity has been seen. We pay that cycle because the parity tree of 629
bits would otherwise sit in front of the correction stream's read address.
Takes are at least n cycles apart, so the header is always ready in time.
A parity error reads the entry again. If the second read errs too, the
word is offered poisoned and completes FAILED on the hard path. Every
erroneous read pulses the unit's ``parity_error`` port, which the top sums
into ``PARITY_ERRORS`` beside the correction stream's own port, so a header
error and a hard word buffer error in one cycle count two. The
test-pattern decoder's searches keep one header each, in flops.
The store lets the lanes run ahead of the correction stream by the Forney
latency, which short words need (see Word rate below).

Forney values
~~~~~~~~~~~~~

For a root with point X, let R(X) = X^31 Omega(X^-1) and P(X) the sum of the
lane's odd columns, which is X^(n-k-1) Psi'(X^-1) because n - k is even.
With e = FCR - 1 + 32 - (n - k) mod 255 the value is then

.. code-block:: text

   Y = X^(1-FCR) Omega(X^-1) / Psi'(X^-1) = R(X) / (X^e P(X))

The serializer sends X and P(X) of one root per cycle into a Horner chain of
31 stages for R(X). Beside it, eight stages raise X to the power e
(one exponent bit per stage), one stage multiplies by P(X), and the
product enters the 11-stage inverter at the stage that makes its inverse
come out beside the last Horner stage. A value is ready 34 cycles after its
root leaves the serializer.

Every root carries its bank through the pipeline, and the unit keeps
Omega, the reduction constants and the exponent e per bank, written at the
load. A short bank keeps only Omega_0 to Omega_7, because the evaluator of
a word of n <= 8 has degree below n - k. Each stage takes its Omega
coefficient and its field from the bank of the root it holds, so roots of
several words, even of different profiles, follow one another without a
gap. The short banks are taken in
turn by words of n <= 8 and the full banks in turn by the others. A bank
is taken again when the correction stream has released it and a count of
its roots still without a value is zero. The second condition matters for
a word whose locator is not accepted, because the stream releases such a
word without waiting for its values.

Interface to the correction stream
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``cbt_correct`` holds ``ROOT_BANKS`` (8) full root banks of 32 entries
(stream index and value), numbered 0 to 7, and ``ROOT_SHORT_BANKS`` (16)
short banks of 8 entries for words of n <= 8, numbered 8 to 23, with a
count of known indices and known values per bank. A word of n <= 8 has at
most n roots, so eight entries are enough. The Chien stage
writes indices as roots leave the serializer and values as they leave the
Forney pipeline, both in stream order.

.. list-table::
   :header-rows: 1

   * - port
     - direction (Chien)
     - meaning
   * - ``chien_correct_valid``, ``chien_correct_ready``
     - out, in
     - header handshake, once per word after the scan
   * - ``chien_correct_bank``, ``chien_correct_count``
     - out
     - the word's root bank and its number of roots (0 to 32)
   * - ``chien_correct_accepted``
     - out
     - locator accepted and root count equal to L
   * - ``chien_correct_erasures``, ``chien_correct_syndromes``, ``chien_correct_ctx``
     - out
     - f, the syndromes and the word context
   * - ``chien_correct_clear``
     - out
     - the bank of ``chien_correct_root_bank`` starts a new word (one cycle
       after the load, with no root in that cycle)
   * - ``chien_correct_root_valid``, ``_bank``, ``_slot``, ``_index``
     - out
     - stream index of root number ``slot``
   * - ``chien_correct_value_valid``, ``_bank``, ``_slot``, ``chien_correct_value``
     - out
     - Forney value of root number ``slot``
   * - ``correct_chien_release_valid``, ``correct_chien_release_bank``
     - in
     - the word's last symbol has passed the correction stage, its bank is
       free

Correction stream
~~~~~~~~~~~~~~~~~

The correction stream takes the header when its read stage is free, so the
first read follows the scan's end. At the correction stage, the next unused
root of the word is compared with the symbol's index. The symbol waits while
that root's index is not known yet, or while the root is at this symbol and
its value is not known yet. The stream therefore never passes the Forney
frontier, and it stalls only when roots crowd the start of a word. A word
whose ``accepted`` is 0, or an incomplete word, takes no correction and
never waits.

.. list-table:: Unloaded latency at RS(255,223), solver result taken to first output byte
   :header-rows: 1

   * - roots
     - first byte
     - last symbol through the correction stage
   * - 0
     - 42 cycles
     - 296 cycles
   * - 30, at stream indices 0 to 29
     - 43 cycles
     - 297 cycles
   * - 30, spread or at the last 30 indices
     - 42 cycles
     - 296 cycles
   * - 16, in the first two blocks
     - 43 cycles
     -

Thirty roots are the most an accepted locator has under the erasure guard.
The figures come from ``make test SUITE=correct`` (``test_erasure_latency``
and ``test_latency``).

The decision follows ``interface.rst`` (Errors-and-erasures decoding). The
screen looks only at corrections whose hard word buffer entry is not marked
erased. ``CORRECTED`` counts every correction, erased positions included. A
word with ERASE_EN and f over ``ERASE_MAX`` completes FAILED with path hard
and ``erase_limit`` set, with its hard decisions in the data slot, and never
escalates. The result and the escalation request carry f.

A word with ERASE_EN and f = n - k - 2 (f >= 1) that is not final as OK
also completes FAILED with path hard, but without ``erase_limit``, and never
escalates, which is the erasure guard of ``interface.rst``. The hard path's
part of that guard is the Chien search's acceptance of L <= n - k - 2, so the
decision stage only has to keep such a word away from the escalation
request. It compares the registered f with n - k - 2 from the snapshot
(``fin_erase_guard``), an 8-bit comparator beside the ERASE_MAX one, and
adds no cycle. For example, an RS(40,32) word with ERASE_MAX 6, six erasures
and a rejected locator completes FAILED with path hard and ERASED 6, while
the same failure with five erasures escalates as before.

The decision stage is a module of its own, ``cbt_correct_decide``, inside
``cbt_correct``. It takes the word's record with the last symbol and reads
the final re-check, correction count, screen and poison state of the
correction stage one cycle later. Its registers alone say whether the next
word's last symbol may pass.

The first run of a word reads the hard word buffer alone. A parity error
there restarts the word from the retention store, and the second run
rebuilds each symbol's hard decision, reliability and erasure mark (ERASE_EN
and all eight sums 0) from the LLR sums. The root bank is kept until the
word's last symbol has passed, so the second run finds every root again.

Word rate
~~~~~~~~~

A word of n symbols enters every n cycles, and every stage from the
solver to the end of the correction stream must keep that pace. The lanes
spend one cycle per block of eight indices and six set-up steps per word,
or clog2(n - k + 1) for n <= 8, and the set-up of the next word starts in
the last scan cycle. The Chien stage therefore needs 6 + ceil(n / 8)
cycles per word above n = 8 and clog2(n - k + 1) + 1 up to it, which is 3
at RS(3,1) and RS(4,2) and 4 at RS(6,2), RS(7,3) and RS(8,4) (``make test
SUITE=correct TESTS=test_chien_period_short``). The Forney pipeline takes
one root per cycle, and a word has fewer roots than symbols. The
correction stream reads one symbol per cycle.

What limits short words is the number of words in flight. A word's value
at stream index 0 is ready about 42 cycles after the Chien load, and the
stream waits for it, so the stream runs that far behind the lanes. A word
then holds its root bank from the load to its last symbol (about 42 + n
cycles), its header from the load until the stream takes it (about 42
cycles), and its hard-path credit from its first symbol at entry to its
last symbol through correction. The unit testbench measured the longest
credit hold per code:

.. list-table:: Word rate from entry to the end of the correction stream
   :header-rows: 1

   * - code
     - cycles per word at entry
     - longest credit hold (cycles)
     - credits in use (hold / n)
   * - RS(16,8)
     - 16.00
     - 86
     - 5.4
   * - RS(16,14)
     - 16.00
     - 80
     - 5.0
   * - RS(32,16)
     - 32.00
     - 126
     - 3.9
   * - RS(33,1)
     - 33.00
     - 144
     - 4.4
   * - RS(40,8)
     - 40.00
     - 158
     - 4.0
   * - RS(64,32)
     - 64.00
     - 206
     - 3.2
   * - RS(255,223)
     - 255.00
     - 587
     - 2.3

Hence eight hard slots (``HARD_SLOTS``) and eight full root banks
(``ROOT_BANKS``) for words of n > 8. The figures come from ``make
test SUITE=correct TESTS=test_word_rate`` with 48 words of up to t errors
per code, which also checks every word against the testbench's reference.
The unit testbench's solver model takes a word in every cycle. At the top
level, single copies back to back on the hard path take a soft input beat
in every cycle (accept fraction 1.0000, target 0.98) at RS(16,8) depth 1
and 8, RS(16,14), RS(32,16), RS(32,30), RS(33,1) depth 4, RS(40,8),
RS(48,16), RS(64,32), RS(128,96) and RS(255,223), and so do the short
codes below (``make test SUITE=top_line_rate TESTS=test_short``).

Short codes
~~~~~~~~~~~

At n <= 8 a word is in flight for many times its own n cycles, so the
per-word state of the hard path is sized against these hold times rather
than for longer codes. At RS(3,1) a word holds its entries in the hard word
buffer from its first symbol at entry to its last symbol through correction,
about 50 cycles or 17 words at three cycles a word, and its root bank and
its header for most of that time. Three things cover that:

.. list-table:: Per-word state for words of n <= 8
   :header-rows: 1

   * - state
     - words of n <= 8
     - words of n > 8
   * - hard word buffer
     - n entries of a ring of 128 (``HARD_RING``)
     - one of eight hard slots of 256 entries
   * - root bank
     - one of 16 short banks of 8 entries (``ROOT_SHORT_BANKS``)
     - one of eight full banks of 32 entries
   * - Chien header
     - one of 16 (``CHIEN_HEADERS``)
     - one of 16

Word entry takes n ring entries with the first symbol of a word of n <= 8
(``HARD_RING_N``), from a count of free entries, and writes the word from
the ring pointer on. It waits until at least eight entries are free,
whatever the word's n, so that its ready does not wait for a compare with
the header. The correction stream reads the words in the same
order from a pointer of its own and gives n entries back with the word's
last symbol on a credit port of its own (``correct_entry_ring_valid`` and
``_count``), so the word context carries no ring address and its hard slot
is 0. The ring is a 1R1W RAM, so the write and the read never compete for a
port, and the count keeps the writer off every entry of a word that is not
through. The checker of ``cbt_correct`` follows each ring entry from its
write to its word's credit and asserts that a write finds the entry free, a
read finds it written, and both step through the ring in order. A parity
error in the ring restarts the word from the retention store as in a slot.
The item that meets the error is dropped before the correction stage, so
the credit goes out once, with the last symbol of the second run, even
when the error is on the word's last symbol. The stream's ring pointer
moves by n when its read stage takes the header, so the next word starts
on its own entries whether or not the word before it runs again. The
checker counts ring words between the take and the credit and asserts that
no credit comes without one, and word entry's checker bounds the free count
by 128.

The unit testbench measured (``make test SUITE=correct
TESTS=test_word_rate_short``):

.. list-table:: Word rate of short codes
   :header-rows: 1

   * - code
     - cycles per word at entry
     - cycles per word through correction, second half
     - longest credit hold (cycles)
   * - RS(3,1)
     - 3.00
     - 3.00
     - 50
   * - RS(4,2)
     - 4.00
     - 4.00
     - 53
   * - RS(6,2)
     - 6.00
     - 6.00
     - 60
   * - RS(7,3)
     - 7.00
     - 7.00
     - 61
   * - RS(8,4)
     - 8.00
     - 8.00
     - 63

At the top level single copies back to back take a soft input beat in
every cycle (accept fraction 1.0000 over all frames and in the last
quarter, target 0.98) at RS(3,1) depth 1 and 8, RS(4,2) depth 1 and RS(8,4)
depth 2 (``make test SUITE=top_line_rate TESTS=test_short``).

Codes of n = 9 to 16 take hard slots, and the slots are what bounds them.
The unit testbench measured (``make test SUITE=correct
TESTS=test_word_rate_mid``):

.. list-table:: Word rate of codes of n = 9 to 16
   :header-rows: 1

   * - code
     - cycles per word at entry
     - longest credit hold (cycles)
     - credits in use (hold / n)
   * - RS(9,1)
     - 9.04
     - 73
     - 8.1
   * - RS(9,3)
     - 9.00
     - 70
     - 7.8
   * - RS(10,2)
     - 10.00
     - 74
     - 7.4
   * - RS(11,1)
     - 11.00
     - 79
     - 7.2
   * - RS(12,4)
     - 12.00
     - 78
     - 6.5
   * - RS(13,1)
     - 13.00
     - 84
     - 6.5
   * - RS(15,1)
     - 15.00
     - 90
     - 6.0
   * - RS(16,2)
     - 16.00
     - 92
     - 5.8

RS(9,1) needs slightly more than the eight slots, so entry waits now and
then and the unit test of n cycles a word fails there. It is listed as a
known issue. At the top level, where the input has more buffering in
front of entry, every one of these codes takes a beat in at least 98% of
input cycles at depth 1 and 8 (``make test SUITE=top_line_rate
TESTS=test_short``). RS(9,1) at depth 1 is the closest, at 0.9980 after
the first two frames and 0.9921 in the last quarter.

``cbt_chien`` takes the number of full and short banks and headers and the
erasure guard as parameters. The test-pattern decoder's three Chien
searches name two banks and one header, which lets a search take its next
word once the last header is taken, and they get no short banks.

Extrinsic output
----------------

A profile with EXT_EN set gets, for every word, an extrinsic slot of eight
signed bytes per symbol next to its data slot (``interface.rst``, Extrinsic
output). Four sources produce it: the correction stream for every word of
such a profile, and each engine and the test-pattern decoder for a word it
releases OK. Each source holds
one ``cbt_extrinsic`` datapath, because the correction stream needs one
every cycle at line rate and an engine release would otherwise stall it. The
output DMA queues the symbols in chunks of 16 and writes each chunk as one
burst of at most 8 beats, after records and data. The register block adds
the region's base and the per-profile fields.

Extrinsic datapath
~~~~~~~~~~~~~~~~~~

``cbt_extrinsic`` turns one symbol position of a word into its eight
extrinsic bytes per cycle. It is placed four times: behind the correction
stream, where the candidate set is the word the stream sends, in each soft
engine, with the released word and up to four kept candidates, and in the
test-pattern decoder's release stage, with the winner and up to four other
codewords. For
position j it takes the eight LLR sums, symbol j of each of five candidate
slots with a valid bit and the slot's metric M, the index of the released
word d and the profile's BETA. A tag of ``TAG_BITS`` bits travels with the
symbol and comes back beside its bytes, so the placing unit can carry the
last flag, the sequence number and the reorder index along.

The pipeline has two stages and a latency of two cycles (``LATENCY``). The
first stage selects d's symbol and metric, subtracts M(d) from every slot's
metric with a sign bit, and compares every pair of metrics once. For every
bit it then marks the cheapest valid slot whose bit differs from d's bit.
Equal metrics go to the lower slot index, so the mark is one-hot or empty,
and the slot that holds d never differs from itself, so it needs no special
case. The second stage takes the marked slot's D, forms s D - lambda and
saturates it to -127..127, or gives s BETA when no slot is marked.

Only nine bits of each difference and a flag for a value outside -256..255
go from the first stage to the second, where such a value is clamped to
that range. Because ``|lambda|`` is at most 128, a larger D saturates the byte
exactly as the clamped one does, so the output equals the full-width formula
for every input, even a negative D from a candidate that breaks the metric
order. Against a first version that kept the full 19-bit D of every bit, this
saves 70 flops and 23% of the area per instance.

Each stage advances when the next one is free, so bubbles close up and the
input is ready whenever the output is free. ``in_ready`` depends on
``out_ready`` through two gates. A ``clear`` empties both stages in one cycle
and drops an input offered in the same cycle. Only the two valid flops are
reset.

.. list-table:: Ports of ``cbt_extrinsic``
   :header-rows: 1

   * - port
     - direction
     - meaning
   * - ``in_valid``, ``in_ready``
     - in, out
     - handshake of one symbol position
   * - ``in_llr``
     - in
     - LLR sums lambda(j, b), ``sym_llr_t``
   * - ``in_cand_sym``, ``in_cand_valid``, ``in_cand_metric``
     - in
     - symbol j, membership in C and M of each of the 5 slots
   * - ``in_best``
     - in
     - slot of d, always a valid slot
   * - ``in_beta``
     - in
     - BETA of the word's profile
   * - ``in_tag``, ``out_tag``
     - in, out
     - side data, ``TAG_BITS`` wide
   * - ``out_valid``, ``out_ready``, ``out_ext``
     - out, in, out
     - the eight bytes e(j, b), ``ext_sym_t``
   * - ``clear``
     - in
     - synchronous clear of both stages

The bound checker ``cbt_extrinsic_sva`` asserts that every valid slot's
metric is at least M(d), that ``in_best`` names a valid slot, that at most
one slot wins each bit, that no output byte is -128, that a stalled output
holds, that no more than ``LATENCY`` items are in flight and that an
accepted symbol reaches the output after exactly ``LATENCY`` cycles when
the output is free.

Correction stream
~~~~~~~~~~~~~~~~~

When the corrected symbol d(j) of a word whose profile snapshot has EXT_EN
set leaves the correction stage, it goes to the data output (for j < k) and,
in the same cycle, into one ``cbt_extrinsic`` with C = {d}: candidate 0 is
d(j), the only valid one, with metric 0, best 0 and the profile's BETA. No
word of C competes on the hard path, so every byte comes out as s BETA, and
the LLR input is tied to zero. The correction stream reads no LLR sums for
the extrinsic, so a parity error in the retention store cannot fail a hard
word that would otherwise complete OK.

A symbol leaves the item queue only when every output that takes it has room,
and each push is qualified by the other output's ready. The data bytes
therefore never wait for the two cycles of the extrinsic pipeline. A register
slice after the pipeline keeps the DMA's ready out of the correction stage.
At RS(255,223) both outputs run at one symbol per cycle with no gap between
words (``test_ext_throughput`` of the ``correct`` suite).

.. list-table::
   :header-rows: 1

   * - port
     - direction
     - meaning
   * - ``correct_ext_valid``, ``correct_ext_ready``
     - out, in
     - handshake of one extrinsic symbol
   * - ``correct_ext_data``
     - out
     - ``ext_sym_t``, byte b is e(j, b)
   * - ``correct_ext_last``
     - out
     - symbol n-1 of the word
   * - ``correct_ext_seq``, ``correct_ext_rob_idx``
     - out
     - the word's sequence number and reorder index

The first parity error of a word in the hard word buffer sends the read
stage back to symbol 0, and the second run reads the retention store alone.
Two counters, data bytes sent and extrinsic symbols sent, survive the
restart, so the second run pushes only what the first run had not sent. An
error in the second run poisons the word, which streams on.

The reorder buffer counts a word's writes from the DMA's take, so a record
must never overtake them. The decision stage computes the outcome as before,
but it raises ``correct_rob_valid`` or ``correct_esc_valid`` only in the cycle
after the word's last data byte and, for an EXT_EN word, its last extrinsic
symbol have been taken. While it holds, the next word's last symbol waits.
Only the deciding word can have a last still in flight when its last symbol
passes, so one flag per output is enough. A word whose lasts are already taken
sees no delay. At full load the hold ends a few cycles after the last symbol.

The ``esc_enable`` input is gone. A word that is not final escalates when its
profile's MAX_LIST or TP_ETA is not 0.

Output queues and issue order
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every output source has an extrinsic queue beside its data queue
(``cbt_ext_pack``). It pairs the source's symbols into 16-byte beats, symbol
2i in the low half, and writes them into chunk slots of 8 beats each, 16 for
an engine or the fallback and 32 for the correction stream. A
chunk ends after its sixteenth symbol or at the word's last symbol, and then
takes a ticket. Tickets are handed out across the four sources in the order
the chunks finish, the same way data words get theirs, and ``cbt_ext_queue``
holds the chunk with the next ticket as the extrinsic head. Each chunk goes
out as one INCR burst at ``EXT_BASE + 2048 (s mod N) + 128 c``. The
extrinsic head has its own two-stage window test and address adder, and a
new chunk at the head waits two cycles for them, so chunks go out at most
every third cycle. That wait matters only for chunks of one or two beats (a
word's last chunk when n mod 16 is 1 to 4, and every chunk of RS(3,1) and
RS(4,2)), and on the codes made of such chunks the W channel is the tighter
limit.

The DMA issues at most one burst per cycle, from any class. A record wins
over data, which wins over extrinsic, except when the last burst issued was a
record, when a data burst that is ready goes before the next record.
A run of records that an escalated word held back therefore delays a ready
data burst by at most one record, and the frame latency does not grow with
the run. Extrinsic also waits while a data word is on its way to the data
head (its ticket is up, or it is in one of the two stages in front of the
head), so a data word that is about to be ready is never passed. A data
head that the consumer window holds does not block extrinsic, and neither
do the words queued behind it, which cannot pass it. An extrinsic burst is issued only once the previous one has
had its last beat read into the 4-beat W buffer (the stage register counts
as part of that buffer). A data burst that is ready therefore waits only
for the records and earlier data bursts that are ready with it, the rest of
one extrinsic burst and the W buffer, and back-to-back chunks still leave
without a gap. Extrinsic bursts use at most 30 of the 32 outstanding
bursts, so two outstanding bursts are always left for data and records
(shared between them).

Issue rate. Neither records nor data need a gap between two bursts of their
class, so at RS(3,1), where a word brings one data burst and one record
every three cycles, the DMA has room to catch up after a cycle lost on the
bus. The
window test takes two register stages (the distance to ``CONS_IDX``, then its
bits from ``RING_LOG2`` up), and for records and data it runs ahead of the
issue:

* A data word passes through two stages in front of the data head. The
  first holds the word as its ticket comes up, the second its distance to
  ``CONS_IDX``, so the word reaches the head with its window test and slot
  address done and can be issued in its first cycle there. A word that stays
  in a stage (the head is held by the window or a record takes the cycle)
  repeats the test on its own sequence number every cycle, and a word that
  moves into the next stage has its distance computed again from its own
  sequence number there, not carried along.
* Records leave in sequence order and word entry hands out consecutive
  sequence numbers, so for each of these the DMA tests the three sequence
  numbers from its counter's value two cycles earlier and picks the result
  by how many records were issued, or words entered, since. After a reset,
  and after the rewind that restarts a halted output, the record counter
  takes ``PROD_IDX``, and its test is trusted from the third cycle on (a
  record can be issued no earlier than two cycles after the reset or rewind
  cycle). The reorder buffer offers the next record in the cycle after the
  DMA takes one, when that record is ready, and a bound checker asserts
  that an offered record's sequence number equals the DMA's counter.

The slot and record addresses are the base plus the ring index over the 16
index bits above the slot or record offset. The carry into the upper bits
selects between the base's upper bits and a register holding them plus one,
so the address takes a single register stage. Every stage forms its address
again in every cycle from the current bases, like the window test. The
record address follows its counter the same way as the window test, formed
for the counter and the counter plus one and picked by whether a record was
issued in the previous cycle, so back-to-back records get consecutive
entries.

Up to 32 bursts can be outstanding. A one-beat burst counts from its issue
to its response, four cycles plus the response's delay after the cycle
that follows its W beat when the W buffer is empty. At RS(3,1), with two
one-beat bursts every three cycles, 32 bursts keep the pace with a
response up to about 44 cycles later than that. Sixteen would cover 20
cycles with nothing to spare, and a run at that delay fell behind in its
last quarter. The figure is for RS(3,1). Longer bursts take their beats
and the W buffer's time on top, but come less often.

Sizing. At RS(255,223) with extrinsic on every word, the correction stream
produces 128 extrinsic beats, 14 data beats and a record every 255 cycles.
The case we size for is both engines and the fallback releasing a word in
the same cycle, which adds 3 x 142 beats over those 255 cycles, more than
twice what the W channel carries. A chunk is issued only once it is complete
in its queue, so the W channel never waits for a source, and the backlog has
to sit in the queues. A soft source holds its whole word in its 16 slots.
The correction stream's chunks take their tickets among the soft chunks and
leave in that order, so its queue keeps filling until the soft chunks are
gone. That is why it has 32 slots. In ``make test SUITE=rob
TESTS=test_ext_three_soft_at_once`` (three such releases in 96 words,
responses 20 cycles late) no source stalled, the correction stream's queue
held at most 22 chunks and each soft queue at most 10, and at most 7 bursts
were outstanding. With one engine releasing beside the line-rate stream,
``make test SUITE=rob_ext TESTS=test_ext_line_rate`` measured no stall of
source 0 in 40,799 cycles, with at most 6 bursts outstanding.

Tickets are compared for equality only, so a ticket counter needs one bit
more than the slots it can have waiting: 8 bits for the 80 chunk slots and 5
bits for the 16 data words (4 per source).

A soft source's queue is 128 x 129 bits with parity, which maps to three
128 x 64 register files under ``CBT_SRAM_MACROS``, and the correction
stream's queue of 256 x 129 bits maps to six, 15 in all. A parity error in
a queue poisons the burst, and the word completes FAILED with the poisoned
flag. A non-OKAY
response to an extrinsic burst sets the bus error, as for data.

The reorder buffer counts a word's outstanding writes in one 6-bit counter
per entry. The counter covers both data words and extrinsic chunks, at most
2 + 2 x 16 = 34. ``dma_rob_ext_enq_valid`` pulses in the cycle a chunk's last
symbol is taken, so a result that arrives in that cycle still waits for the
chunk. The entry keeps the profile's ``ext_en`` from allocation, and the
record's EXT_VALID is set when the record status is OK and ``ext_en`` is set.

Registers
~~~~~~~~~

The register block holds two registers and one field per profile for the
extrinsic output. ``EXT_BASE_LO`` and ``EXT_BASE_HI`` form the 4 KB aligned
base of the extrinsic region. We keep only bits [63:12], so the low twelve
bits of ``ext_base`` are tied to 0 and a write to them is dropped without an
error. ``PEXT`` p is a third staging word beside ``PCODE`` and ``PSOFT``. Its
EXT_EN and BETA land in the profile's staging fields, and a commit copies them
into the compiled entry with the rest of the fields, so a frame snapshots them
at SOF like the code parameters. The compiler adds no rule for them, and its
cycle count is unchanged (258 + (n - k)).

The decode stays in the setup phase. The profile window now also hits on
word 3 of each 32-byte profile block, and the read multiplexer takes PEXT
from staging like PSOFT. The unit grows by 316 flops: 128 in staging, 128 in
the compiled table, 8 in the compiler's snapshot and 52 for the base
(``make pnr-synth UNIT=cbt_regs``, 12,958 to 13,274 flops, no endpoint below
the 312 ps margin).

``PTP`` p, word 5 of the block at 0x414 + 0x20 p, holds TP_ETA in bits
[2:0] and reaches staging and the compiled entry the same way. The compiler
registers N - ERASE_MAX (or N without ERASE_EN) in its check cycle and tests
rule 9 after rule 8 in the walk's last cycle, so the compile keeps its
258 + (n - k) cycles (``make test SUITE=regs``, ``test_ptp_commit``).

The soft engine's release of the extrinsic output is described in
``soft_engine.rst`` (Selection and release).

Erasure registers and counters
------------------------------

``PERASE`` p is the fifth staging word of each 32-byte profile block, at
0x410 + 0x20 p. Its ERASE_EN (bit 0) and ERASE_MAX (bits 13:8) land in the
profile's staging fields like ``PEXT``, and a commit copies them into the
compiled entry, so a frame keeps the limit of its own snapshot. The setup
phase decode hits on word 4 of the block as well, and every other word of the
block above it still answers with ``pslverr``.

The compiler checks rule 8 (ERASE_MAX <= N - K - 2) at the end of its walk,
after rule 7, whatever ERASE_EN is. N - K is known from the first check
cycle, so the rule adds a comparator and no cycle. The walk also picks up
alpha^(N-1) for the syndrome unit as it passes step N - 1, the same way it
takes alpha^FCR. The compile still takes 258 + (n - k) cycles, 290 at
RS(255,223) against the limit of 300 (``make test SUITE=regs``,
``test_compile_accept`` and ``test_alpha_top``).

.. list-table:: Compile results
   :header-rows: 1

   * - PERASE written
     - N - K
     - result
   * - ERASE_EN 1, ERASE_MAX 30
     - 32
     - valid
   * - ERASE_EN 0 or 1, ERASE_MAX 31
     - 32
     - invalid, reason 8
   * - ERASE_MAX 63, MAX_LIST 5
     - 8
     - invalid, reason 7, which is checked first

The three counters ``ERASED_SYMBOLS`` (0x0D4), ``WORDS_ERASED`` (0x0D8) and
``WORDS_ERASE_LIMIT`` (0x0DC) follow ``ENC_INVALID`` in ``cbt_stats``. They
count the ``erased_symbol``, ``word_erased`` and ``word_erase_limit`` pulses
of the statistics events, which word entry raises, and are split into 16-bit
halves like the others. The five counters of the test-pattern fallback
follow at 0x0E0 to 0x0F0, so the statistics window decodes 29 words and
0x0F4 to 0x0FC answer with ``pslverr``.

The reorder buffer takes the erasure count f and the ERASE_LIMIT flag from
the word's final result, 9 more bits per entry. The record shows both only
when the word was never aborted. An entry that a flush marked, or whose
result was ABORTED, writes 0 in both fields even when a bus error later makes
it FAILED, because the count of a word dropped by a flush is not known.

The escalation scheduler keeps f of each running word beside its ROB index,
so a watchdog timeout still completes FAILED with the word's f. A done
result takes f from the engine, and the bypass completion takes it from the
request. The queue and flush completions, which are ABORTED, carry 0. No
soft completion carries the erasure limit.

Error handling
--------------

A frame buffer parity error is read again once, and a second error poisons the
symbol and so the word. A combining slot word is handled the same way, except
that a second error poisons both symbols of the pair word, which belong to
two codewords when the pair straddles a codeword boundary. A hard word
buffer parity error, in a slot or in the ring, makes the correction stream
read the word again from the retention store, and the record carries the
retried flag. A Chien header parity error reads the entry again once, and a
second error poisons the word, which completes FAILED on the hard path. A
data write answered with an error makes its word FAILED with the bus-error
flag, while a failed record write halts the DMA until a flush. The
outcomes are listed in ``interface.rst``.

Every unit reports how many of its memory reads returned a parity error in
the cycle: one at most for the frame buffer, the Chien stage, the
correction stage and the output DMA, two for the combining store (its
stream and replay readers), and up to 21 for each soft engine, where every
engine unit counts its own memories and the engine adds the counts behind
two registers (``doc/soft_engine.rst``). ``cbt_top`` adds them into the
``parity_errors`` field of the statistics events, so ``PARITY_ERRORS`` can step by more than
one in a cycle, and ``IRQ_STATUS.PARITY`` is set when the sum is not 0.

Interrupts
----------

``cbt_irq`` holds ``IRQ_STATUS`` and ``IRQ_ENABLE`` and drives ``irq`` from a
flop. Every source except RECORD sets its bit at the edge that samples its
event. RECORD is coalesced, because at RS(40,32) a record completes every 40
cycles, which would be eight million interrupts a second at 320 MHz. The
reorder buffer pulses once for each record answered OKAY, and ``cbt_irq``
counts the pulses and the age of the oldest one counted. In every cycle the
count is compared with ``IRQ_COAL_COUNT`` (0 read as 1) and, when
``IRQ_COAL_TIME`` is not 0, the age with ``IRQ_COAL_TIME``. A match empties
the count and sets a one-cycle event flop, which sets RECORD at the next edge.
A record pulsed in the cycle of the match opens the next count with age 0.

.. list-table:: RECORD timing from a record's B handshake at edge b
   :header-rows: 1

   * - edge
     - flop that changes
   * - b
     - the output DMA registers the OKAY record response
   * - b + 1
     - the reorder buffer's record pulse
   * - b + 2
     - the count, and the age set to 0 when the record is the oldest
   * - b + 3
     - the event flop, when the count rule matches
   * - b + 4
     - ``IRQ_STATUS.RECORD`` and ``irq``

The age of the oldest record reaches ``IRQ_COAL_TIME`` = T in the cycle after
edge b + 2 + T, so the time rule sets RECORD at edge b + T + 4. A write to
either register takes effect at its APB access edge, and a lowered value that
the pending count or age already meets sets RECORD two edges after that edge.
The count never passes 65,535, because a count that reaches the threshold is
emptied in the next cycle, and the age stops at 2^24 - 1, which is the largest
``IRQ_COAL_TIME``. For example, at RS(40,32) a count of 64 gives 125,000
interrupts a second, and a time of 2,000 cycles bounds the wait for the last
records of a burst at 6.25 us.

Flush
-----

``cbt_flush`` runs a flush from the register block's start pulse. It counts
as active from that pulse, so the soft input drops ``tready`` in the cycle
after the CTRL write. The sequencer then steps through four states:

.. list-table::
   :header-rows: 1

   * - state
     - leaves when
     - what happens
   * - close
     - ``input_idle``
     - ingest closes an open frame at the beats it has, with the
       length-error flag and no ``FRAMES_SHORT`` count, and ends the
       dropping of an invalid frame
   * - buffer
     - ``buffer_idle``
     - the frame buffer reads its frames out as usual
   * - combine
     - ``combine_idle``
     - ``flush_drain`` is high, and the combining unit releases what it
       holds (the single-copy unit holds nothing)
   * - output
     - the end condition
     - every word given a sequence number is answered
       (``PROD_IDX`` equals the reorder buffer's next sequence number) and
       the output is not halted

In the cycle the end condition holds, ``flush_done`` raises
``IRQ_STATUS.FLUSH_DONE``, and the input takes beats again from the next
cycle. The specification allows 64 cycles for a flush with nothing in
flight, which ``test_top_flush_smoke`` checks.

The reorder buffer gets a one-cycle mark at the start and the flush level
throughout. The mark flags every entry that has no final result yet, and the
level flags every entry allocated during the flush. A flagged entry still
waits for its result, because only the result tells us that no more data
writes of the word will come, and its record is then ABORTED with path none
and zero flags, unless a data write of it failed on the bus. The escalation
scheduler ends its words as described in its own section below, so every
word it holds does produce a result. The start also pulses ``flush_restart`` to the DMA, which
rewinds a halted output to the failed record. A CTRL write during a flush is
passed on by the register block only while the output is halted, and it
restarts the output again.

Test-pattern decoder
--------------------

The test-pattern decoder (``cbt_tp``) is one instance beside the two soft
engines. It takes words from a queue of four in the escalation scheduler,
decodes up to 16 patterns of each and releases the winner to the output DMA
and the reorder buffer as an engine does. Its interface follows the engine's
start, release and done handshakes, so the scheduler, the output DMA and the
reorder buffer see a third soft source. It is built from five modules, each
with a bound checker, and reuses the hard path's solver and Chien search as
instances of its own.

.. list-table::
   :header-rows: 1

   * - module
     - job
   * - ``cbt_tp_load``
     - reads the word's retention slot once, n cycles, and writes the
       fallback's own parity-protected copy of the LLR sums. On the way it
       rebuilds h, r, the erasure mark and the second-choice bit of every
       position, counts f, gathers the points of the first 32 erased
       positions, and keeps the eta least reliable positions that are not
       erased in a sorted register of four entries
   * - ``cbt_tp_delta``
     - for each test position t with point X_t and flipped bit value
       delta_t, the syndrome change D_t,i = delta_t X_t^(FCR+i) for i < n -
       k. X_t^FCR comes from square-and-multiply over the eight bits of FCR,
       and the terms by stepping with X_t, one multiplier per test position
       and the four positions in parallel
   * - ``cbt_tp_patterns``
     - the pattern counter, the syndromes S + the sum of D_t over the set
       bits of p, and the hand-off to its own ``cbt_kes`` instance and three
       ``cbt_chien`` instances that take the patterns round robin
   * - ``cbt_tp_collect``
     - takes each pattern's roots and values in stream order, merges in
       the flips at the test positions, and writes the pattern's
       difference list (stream index and c(j) XOR h(j), in stream order).
       It reads the copy at each listed position for the metric, compares
       the codeword's symbols at the test positions with those of the
       codewords found before, and keeps the best five distinct codewords
       in five list buffers
   * - ``cbt_tp_release``
     - copies the lists of C into its own buffers during the release check,
       runs the screen on the winner and the restart rule, then the release
       stream: for each j < n it merges the lists into the symbols of the
       five candidates, sends the k message bytes, recomputes the n - k
       syndromes of d by Horner's rule, and feeds its own
       ``cbt_extrinsic`` instance on an extrinsic profile

Distinct codewords
~~~~~~~~~~~~~~~~~~

Two accepted decodes of patterns of the same word are equal exactly when
their symbols at the eta test positions are equal, so the collector keeps a
32-bit signature per codeword found instead of the words. The argument is
the code's distance. Let c_p and c_q be accepted decodes, E the erased
positions (f of them) and T the test positions. c_p differs from h only at
E, at its e_p error positions and at T, and 2e_p + f <= n - k, likewise for
c_q. So c_p - c_q, a codeword, is 0 outside a set of at most f + e_p + e_q +
eta <= n - k + eta positions, that is at k - eta positions or more. When
c_p and c_q also agree at the eta test positions, c_p - c_q is 0 at k
positions or more, and a codeword of an MDS code that vanishes at k
positions is 0. The model checks the signature rule against full word
comparison.

Load and deltas
~~~~~~~~~~~~~~~

Both modules take a synchronous ``clear`` from the flush, which drops the
word in hand, and use ``cbt_tp_pkg``'s structs. A word moves on by
valid-and-ready handshakes, and the request travels with it.

``cbt_tp_load`` starts a word on ``sched_load_valid`` and
``sched_load_ready`` with ``sched_load_req`` (``tp_req_t``). It reads
stream indices 0 to n - 1 of retention slot ``esc.ctx.ret_slot`` in order,
one address per cycle on ``load_ret_rd_en``, ``load_ret_rd_slot`` and
``load_ret_rd_addr``, and takes the data one cycle later on
``ret_load_rd_valid``, ``ret_load_rd_data`` (``sym_llr_t``) and
``ret_load_rd_parity_error``. Every symbol it receives is written on
``load_copy_wr_en``, ``load_copy_wr_addr`` (the stream index) and
``load_copy_wr_data`` in the cycle after it arrives. When the last symbol is
in, it offers ``load_patterns_valid`` with ``load_patterns_req``,
``load_patterns_word`` (``tp_word_t``) and ``load_patterns_parity_error``,
which is set when any read of the word returned a parity error, and holds
them until ``load_patterns_ready``. It takes the next word only after that.

In ``tp_word_t``, ``eta`` is the request's ``eta`` (the profile's TP_ETA,
which the scheduler copies from the snapshot), ``test[i]`` is test
position i for i < eta and zero above, and ``erasures`` counts f over the n
positions and holds the points of the first 32 erased positions in stream
order, zero past the last, as the syndrome unit gives them to the solver. A
position is erased only on an ERASE_EN profile, when its eight sums are 0.

``cbt_tp_delta`` takes ``load_delta_valid``, ``load_delta_ready``,
``load_delta_req`` and ``load_delta_word``, and offers
``delta_patterns_valid`` with the same request and word,
``delta_patterns_deltas`` (``tp_deltas_t``) and ``delta_patterns_parity_error``
(the load's flag, which it takes on ``load_delta_parity_error``), held until
``delta_patterns_ready``. Entry i of ``delta_patterns_deltas[t]`` is
flip_t X_t^(FCR+i) in the profile's field for t < eta and i < n - k, and 0
elsewhere. The syndromes of pattern p are then the hard syndromes plus the
sum of ``delta_patterns_deltas[t]`` over the set bits t of p.

Patterns and collection
~~~~~~~~~~~~~~~~~~~~~~~

``cbt_tp_patterns`` takes a word from ``cbt_tp_delta`` (``delta_patterns_valid``,
``delta_patterns_ready``, ``delta_patterns_req``, ``delta_patterns_word``,
``delta_patterns_deltas`` and ``delta_patterns_parity_error``, the load's
flag passed on) and runs patterns 0 to 2^eta - 1 in order through its own
``cbt_kes`` (with erasures) and three ``cbt_chien`` instances that take the
patterns round robin. The solver of pattern p + 1 runs while the Chien search and
the root stream of pattern p go on. Each Chien instance has two root banks of
32 entries (stream index and Forney value) like the correction stream, the
module writes each root's index and value as the Chien stage gives them, and
it releases a bank once its roots have left.

Toward the collector it offers one word at a time: ``patterns_collect_req``,
``patterns_collect_word`` and ``patterns_collect_parity_error`` are stable from
the first beat of pattern 0 until the beat with ``word_last`` is taken. The
beats (``tp_root_beat_t``) leave on ``patterns_collect_valid`` and
``patterns_collect_ready``, pattern after pattern in order, each pattern's
roots in ascending stream index, every beat of a pattern carrying its
``decoded`` flag (the Chien stage's accepted flag: locator accepted and
distinct roots below n equal to L). A pattern without roots gives one beat
with ``root_valid`` low. A root beat waits until the root's value is known.

``cbt_tp_collect`` takes those beats and the word, and reads the fallback's
copy of the word on ``collect_copy_rd_en`` and ``collect_copy_rd_addr``,
with ``copy_collect_rd_data`` and ``copy_collect_rd_parity_error`` one cycle
later. For each pattern it merges the flipped test positions of p (sorted by
stream index once per word) into the root beats and forms the differences
c(j) XOR h(j): the value at a root, the flip at a flipped test position, both
XORed where they meet, and an entry only where the difference is not 0. It
reads the copy at each entry's position and adds the ``|lambda(j, b)|`` of
the bits that differ, so M(c) is known at the pattern's last beat. The
codeword's symbols at the test positions form its signature. A decoded
pattern whose signature equals that of a codeword found before counts once
(its lowest pattern is already kept), and a new one raises TP_FOUND and
enters the sorted list of the best five by (M, pattern) if it ranks there.

On a word with erasures the collector also applies the erasure guard of
``interface.rst``. The copy read of each entry already returns the
position's sums, so an entry whose sums are not all zero counts as an
informative difference, and the count runs beside the metric in stage 3. At
the pattern's end a codeword whose count exceeds g = n - k - 2 - f leaves
stage 3 as not decoded. It then raises no TP_FOUND, leaves no signature and
never enters the list, as a pattern whose locator was rejected does. The
bank holds g from the word's take, or all ones without ERASE_EN or without
erasures, where no count reaches it, so the count itself need not know
ERASE_EN. The guard costs an 8-bit limit register per bank, a 6-bit counter
and a comparator, and no cycle. For example, an RS(40,32) word with f = 4
has g = 2. A pattern that repairs one of three wrong symbols by its flip
decodes to the sent codeword with two errors, but that codeword differs from
h in three positions that are not erased, so it is dropped.

The difference entries of a pattern go into a scratch list buffer as they
are formed, and a codeword that enters the best five takes the scratch buffer
while the one it pushes out becomes the next scratch. Six list buffers of 36
entries per bank therefore hold the five kept codewords and the scratch, and
no entry is ever copied. The collector has two banks, so the release stage
reads one word's lists while the next word is collected.

When the word's last beat is in, the collector offers ``collect_release_valid``
with ``collect_release_req``, ``collect_release_word`` and
``collect_release_select`` (``tp_select_t``: TP_FOUND, the number kept and,
for C in order with the winner first, each codeword's metric, lowest pattern
and number of entries, and the parity flag of the load, the deltas and its own
copy reads), held until ``collect_release_ready``. The release stage reads
the lists of that bank with ``release_collect_rd_en``,
``release_collect_rd_cand`` (0 to 4, in C's order) and
``release_collect_rd_addr`` (entry 0 to 35), and gets ``collect_release_rd_data``
(``tp_diff_t``) one cycle later. It frees the bank with
``release_collect_done``. The collector takes a new word only while it has a
free bank.

Release
~~~~~~~

``cbt_tp_release`` holds one word at a time. It takes the collector's offer
when it is idle, and from then on it works in three steps: the release
check, the decision and the release stream. The result then waits in an
output register for ``release_done_ready``, so the stage can take the next
selection while the scheduler has not yet taken the last result.

The release check copies the difference lists of C into five list buffers
of 36 entries of its own, one entry per cycle on ``release_collect_rd_*``,
the winner's list first. Without EXT_EN only the winner's list is copied,
because the stream needs no other. Beside the list reads, and two cycles
behind them, the check reads the word's copy at stream indices 0 to n - 1 on
``release_copy_rd_*``. The winner's entry i names a stream index of i or
more, so its entry for position j is always in the buffer when the check
reads position j. The check merges the winner's list into those reads and
runs the screen from the sums as read: a position counts when d differs
there and it is not erased (ERASE_EN and all eight sums 0), and the word is
refused when at least one position counts and every one of them has all
eight ``|lambda(j, b)|`` at or above ``screen_thr``, which is the same as
r(j) >= ``screen_thr``. The check keeps the parity flags of its copy reads
and uses none of their data for the stream.

``release_collect_done`` pulses in the cycle after the last list entry has
arrived, or when the word leaves the check early for a flush, so the
collector gets its bank back about as many cycles after the take as there
are entries to copy, plus two. For the RS(255,223) words of the unit bench
with 17 entries that is 19 cycles.

The decision takes one cycle and goes in this order:

.. list-table::
   :header-rows: 1

   * - condition
     - action
   * - ``select.parity_error`` or a parity error in the check, request
       without retried
     - restart on ``release_restart_*`` with the retried flag set, no result
   * - the same, request with retried
     - stream the k hard decisions, FAILED, poisoned and retried, TP_FOUND 0
   * - TP_FOUND 0
     - stream the k hard decisions, FAILED
   * - the screen refuses the winner
     - stream the k hard decisions, FAILED, screened
   * - otherwise
     - release d: n positions, k bytes, the recheck and, with EXT_EN, n
       extrinsic symbols

The release stream reads the copy once more, one position per cycle. For a
release it keeps one pointer per candidate into its list buffers, and a
candidate's difference at position j is the entry under its pointer when
that entry names j, in which case the pointer moves on. No buffer is ever
searched. In the cycle the copy answers, h(j) comes from the sign bits, the
symbols of C are h(j) XOR their differences, d(j) goes into a four-entry
byte FIFO for ``release_dma_*`` when j < k, and on an extrinsic word the
sums and the five symbols go into a four-entry FIFO in front of the
``cbt_extrinsic`` instance (best index 0, the metrics of the selection,
BETA of the snapshot). The same cycle folds d(j) into the syndrome lanes,
S_i <- S_i alpha^(FCR+i) + d(j), one multiplier per lane as in the
correction stream. A position is read only when both FIFOs have room for
it and the read in flight, so either output can stall at any time without
losing or repeating a symbol. The word ends when the last position has
been fetched and both streams have sent their last beat.

A released word completes OK when every recomputed syndrome is 0, with
CORRECTED equal to the winner's list length, which is the number of
positions where d differs from h. A nonzero syndrome makes it FAILED
without the screened flag. A parity error on a stream read makes the word
FAILED and poisoned, not retried, with TP_FOUND 0, and the stream still
runs to its end on the data as read. Every result carries the request's
flags except timeout, with the stage's screened, retried and poisoned
added.

While ``flush_abort`` is high a word in the check, the decision or waiting
on its restart completes ABORTED at once, and the restart is withdrawn. A
word that has started its stream finishes it and then completes ABORTED.
An aborted result has TP_FOUND 0, CORRECTED 0 and only the request's flags,
and it pulses none of ``word_ok``, ``word_screened`` and ``word_failed``.
``parity_errors`` counts the copy reads of both the check and the stream
that answer with a parity error, at most one per cycle.

Without back-pressure the stage holds a word for 2n + 10 cycles from the
take to its result without the extrinsic output and 2n + 13 with it, as
long as the lists hold fewer entries than n. Otherwise the list copy sets
the length of the check, at most 5 x 36 = 180 entries and a few cycles more,
a case that the bench does not time.
The unit bench (``make test SUITE=tp_release``, test ``test_timing_rs255``)
measures 523 cycles at RS(255,223) with EXT_EN, below the 680 cycles
between takes that the fallback must keep.

Timing
~~~~~~

The selection bound counts from the take (the ``sched_tp_start`` handshake)
to the collector's offer of the same word (``collect_release_valid`` rising).
For a word that finds the decoder idle the stages add up as in the table,
where T is the time of one pattern.

.. list-table::
   :header-rows: 1

   * - part
     - cycles
   * - load
     - n + 5, held exactly by the load's checker
   * - deltas
     - n - k + 10, held exactly by the deltas' checker
   * - first pattern's solve, scan and Forney values
     - n - k + ceil(n/8) + 50 at most
   * - each of the 2^eta patterns
     - T = max(n - k + 4, ceil(n/16) + 20)
   * - collector pipeline and offer
     - 10 at most

That gives B(n, k, eta) = 3n - 2k + ceil(n/8) + 75 + 2^eta T. The pattern
stage holds a word for its 2^eta patterns and the release stage holds one
for its check and its stream (2n plus about 20 cycles), so each word ahead
adds at most I(n, k, eta) = max(2n + 40, 2^eta T) cycles. A word taken with
w words ahead of it inside the decoder (taken earlier and not yet out of the
release stage) reaches its offer within B + w I cycles, and a restart at
most doubles that. Cycles in which the output holds the release stream or a
result are not counted, because the release stream can wait on the output.
``cbt_tp_sva`` checks B + w I from every take, a restart being a take of its
own. The restarted word leaves the release stage in the cycle of that take,
so it is not among its own words ahead. When the words in flight have
different profiles, B and I are the largest of the word's own and those of
the words ahead, because a short word taken behind an RS(255,223) word waits
for that word's patterns and release. The bound is not checked from the
first cycle of a flush to its clear.

At RS(255,223) with eta 4, T = 36, B = 1,002 and I = 576, inside the 1,200
and 680 cycles required.

T comes from the cycle counts of the pattern stage. The solver takes n - k
+ 2 cycles per pattern (the take, n - k steps and the hand-over to a Chien
stage), 34 at RS(255,223). A ``cbt_chien`` writes the Forney value of its
root s at most ceil(n/8) + s + 40 cycles after its load: six set-up steps,
ceil(n/8) scan steps, at most s + 1 cycles of roots waiting in the
serializer and 33 cycles of Forney pipeline. It takes its next word two
cycles after the last value, so with R roots (R <= n - k) a Chien stage is
busy for X = ceil(n/8) + R + 41 cycles at most. ``cbt_tp_patterns_sva``
asserts the value time on every root.

The three Chien stages take the patterns round robin, each with its own two
root banks, and the beats still leave in pattern order. A stage therefore
has three solves before its next pattern. When X fits in three solves, a
pattern leaves every n - k + 2 cycles. When it does not, the Chien stages
set the pace, and the loads of m patterns in a row span at most
(m/2)(X - (n - k + 2)) cycles for m = 2, 4, 8 or 16, the worst case being two
patterns. With R <= n - k both cases are inside T, which keeps two cycles of
margin on the solver. This holds as long as the collector takes the beats
as they come, because a bank goes back to its Chien stage only after its
beats have left. Two stages are not enough at RS(255,223), because a
stage whose pattern has 16 roots at the end of the scan is busy for about
87 cycles, more than two solves. The third one costs about 11,100 um^2
(below).

.. list-table:: Measured cycles against the bound
   :header-rows: 1

   * - case
     - measured
     - bound
     - measured by
   * - RS(255,223) eta 4, decoder idle, take to offer (17 and 20
       errors, 28 and 30 erasures)
     - 892 to 927
     - B = 1,002
     - ``make test SUITE=tp_smoke TESTS=test_cycles``
   * - the same, other words
     - 892 to 924
     - B = 1,002
     - ``make test SUITE=tp_core TESTS=test_cycles``
   * - the same, every pattern with 16 roots in the last 16 positions, or
       with 28 roots (24 erasures, 4 errors) in the last 28
     - 938 and 949
     - B = 1,002
     - ``make test SUITE=tp_core TESTS=test_cycles_late_roots``
   * - RS(40,32) eta 2 with 3 erasures, idle
     - 138
     - B = 228
     - ``make test SUITE=tp_smoke TESTS=test_cycles``
   * - RS(40,32) eta 4, idle
     - 327
     - B = 504
     - ``make test SUITE=tp_smoke TESTS=test_cycles``
   * - RS(24,12) eta 4, idle
     - 348
     - B = 478
     - ``make test SUITE=tp_smoke TESTS=test_cycles``
   * - RS(40,8) eta 4, idle
     - 650
     - B = 760
     - ``make test SUITE=tp_smoke TESTS=test_cycles``
   * - RS(3,1) eta 3, idle
     - 126
     - B = 251
     - ``make test SUITE=tp_smoke TESTS=test_cycles``
   * - RS(255,223) eta 4, seven words back to back, take interval
     - 261 to 629, and 521 to 549 from the fifth take on
     - B + w I with I = 576
     - ``make test SUITE=tp_smoke TESTS=test_cycles``
   * - the same, six words, load to collector only
     - 295 to 544 from the third take on
     - I = 576
     - ``make test SUITE=tp_core TESTS=test_cycles_back_to_back``
   * - load to collector, every pattern with 16 or with 28 roots at the
       end of the scan, take interval
     - 544 once the chain is full
     - 2^eta T = 576
     - ``make test SUITE=tp_core TESTS=test_cycles_late_roots``

The 629 cycles are a single interval longer than I at the start of a burst,
and B + w I still holds there. The first four words are taken at the load's
pace while the decoder is empty, and the fifth waits for a copy bank, which
the first word frees when it leaves the release stage. That interval is the
first word's take to offer plus its release stream less the three intervals
before it, so it grows with the first word's time to selection, and a word
near B would make it longer than 680 cycles. The longest time to selection
measured at RS(255,223), 949 cycles, gives about 655.

The area comes from ``make pnr-synth UNIT=cbt_tp_patterns
PNR_FILELIST=rtl/cbt_tp_patterns.f``. With three Chien stages the pattern
stage has 24,643 flops and 40,421.7 um^2, against 18,296 flops and
29,284.1 um^2 with two, so the third stage with its banks adds 6,347 flops
and 11,137.6 um^2.

With three copy banks the fourth word of a burst waited for the first to
leave the release stage and was taken 910 cycles after the third (the same
``test_cycles`` run with ``COPY_BANKS`` 3). With four banks the load can
take a word while the three before it are in the deltas, the patterns and
the release stage, so ``cbt_tp`` has four.


Connection to the block
~~~~~~~~~~~~~~~~~~~~~~~

``cbt_tp`` holds the five stages, the fallback's copy of the words in
flight, and the restart path. It sits on retention reader 3 and output
source 3 (after the correction stream and the two engines), and it talks to
the scheduler through a start and a done handshake like an engine. Its
ports are:

.. list-table::
   :header-rows: 1

   * - port
     - meaning
   * - ``sched_tp_start_valid``, ``tp_sched_start_ready``,
       ``sched_tp_start_req`` (``tp_req_t``)
     - the next word of the fallback queue. The fallback takes a word when
       its load stage is free, no restart waits and the next copy bank is
       free, and this handshake is the take from which the selection bound
       counts
   * - ``tp_ret_rd_en``, ``tp_ret_rd_slot``, ``tp_ret_rd_addr``,
       ``ret_tp_rd_valid``, ``ret_tp_rd_data``, ``ret_tp_rd_parity_error``
     - reads of the word's retention slot, by the load and by a restart
   * - ``tp_dma_*`` and ``tp_ext_*``
     - the release stream, with the engine's byte and extrinsic signals
       (``valid``, ``ready``, ``byte`` or ``data``, ``last``, ``seq``,
       ``rob_idx``)
   * - ``tp_sched_done_valid``, ``tp_sched_done_ready``,
       ``tp_sched_done_result`` (``word_result_t``)
     - one result per word taken, in any order. ``rob_idx``, ``ret_slot``
       and ``erasures`` come from the request, ``path`` is soft,
       ``tp_route`` is the request's route, ``list_size`` and ``passes`` are
       the request's, and ``flags`` are the request's flags with the
       fallback's screened, retried and poisoned added
   * - ``screen_thr``
     - the screen threshold register
   * - ``flush_abort``
     - the flush's abort phase, a level
   * - ``word_ok``, ``word_screened``, ``word_failed``
     - one-cycle pulses with the done handshake of a word released OK,
       refused by the screen, or FAILED for another reason. An aborted word
       pulses none
   * - ``parity_errors``
     - parity errors of the cycle's reads, for ``PARITY_ERRORS``: the
       retention read, the collector's copy read and the release stage's
       copy read, 0 to 3

A parity error anywhere before the release stream (the load's retention
reads, the copy reads of the collector and of the release check) reaches the
release stage with the word. There the word is restarted once: it goes back
to the load stage ahead of the queue with the retried flag set, and reloads
its copy from the retention slot. A word whose request already carries the
retried flag completes FAILED with poisoned and retried instead, and streams
its hard decisions as read. A restarted word keeps its place in no order,
since the reorder buffer orders every result. The restart goes to the load
ahead of the scheduler, whose ``tp_sched_start_ready`` stays low while a
restart waits, and it takes a new copy bank like any other take.

``cbt_tp`` shows the load stage a request, from the scheduler or a restart,
only in a cycle in which the load can take it. The scheduler may withdraw a
waiting request during ``flush_abort``, and a restart goes ahead of a
waiting request, so an offer held at the load could otherwise change before
its take.

The collector hands a word to the release stage only once the word before
it has left that stage with its result or its restart. The release stage
has one copy read port, and this way all its reads belong to one word.

During ``flush_abort`` the fallback takes no word, and the collector hands
none to the release stage. ``cbt_tp`` keeps the ABORTED result of every word
it has taken and not yet handed on (path soft, its route, flags, list size,
passes, erasures, rob index and slot from the request, TP_FOUND 0), and
sends these results oldest first while the release stage finishes its own
word as its port list says. The release stage's result goes first when both
arrive in the same cycle, and a result on the done port stays there until it
is taken. Once no word is held and the release stage is empty, every stage
gets a one-cycle synchronous ``clear``, and the copy banks start again at
bank 0. The flush is remembered from its first cycle to that clear, so a
short abort phase still completes every word, and no word is taken before
the clear even when ``flush_abort`` has already fallen. A restart that
waits at the load when ``flush_abort`` rises is withdrawn, and its word
completes ABORTED in the release stage. No restart is offered after that
until the clear, because no word enters the release stage.

Its memories are ``COPY_BANKS`` = 4 copy banks of one word's LLR sums each
(256 x 64 bits with parity, written by the load and read by the collector
and the release stage) and the collector's two banks of list buffers. The
load writes the t-th word it takes into bank t mod 4, counting from 0 after
reset and after each flush, and a restart counts as a take. A word holds its
bank from its take until it leaves the release stage, and the load takes no
word while the next bank is held, so the fallback holds at most four words.
Tests that deposit a parity flip into a word's copy use this rule to find
its bank. The storage arrays are named in the table of Memories.


Escalation scheduler
--------------------

``cbt_esc_sched`` sits between the correction stream and the two soft
engines. An escalating word enters an 8-entry flop queue and leaves it
strictly in order, to the lowest-indexed engine that is idle in the
scheduler's view and shows ``start_ready``. One word is dispatched per cycle,
at the earliest in the cycle after it was accepted, and ``word_escalated``
pulses one cycle after each dispatch (bypassed words are not counted).

The queue is full when it holds 8 words; words running in the engines are not
in it. A request that meets a full queue is held with ``correct_esc_ready``
low when its profile's OVERLOAD bit is 0. When the bit is 1 it is taken at
once into the bypass register and completes FAILED with path bypass and the
request's flags. The choice depends only on the queue's own occupancy and
the request, never on a dispatch in the same cycle.

Each engine has a watchdog that starts at a ``pass_start`` pulse and restarts
at the next one. It is not armed between dispatch and the first pass, it
holds while a done beat waits, and the first byte of the engine's released
word disarms it. A slow consumer can hold that word in the output DMA for
longer than any pass, and an abort there would leave part of a word in the
packer. With a pass start in cycle c and neither a pass start, a data byte nor
a done beat in cycles c + 1 to c + WATCHDOG, the pass is known
to be longer than WATCHDOG in cycle c + WATCHDOG, and the one-cycle abort
pulse comes in cycle c + WATCHDOG + 1. From then on the engine's done beat is
never taken. The word completes when the engine shows ``start_ready`` again
after the pulse: FAILED, path soft, the request's flags plus timeout,
corrected 0, list size 0 (no port reports the list size reached) and passes
equal to the pass starts seen before the pulse. The retention slot is
therefore freed only once the engine no longer reads it. The checker holds the
engine to idle within ``ENGINE_ABORT_CYCLES`` = 16 cycles of the pulse.

Done, timeout, fallback and bypass completions wait in one register per
source (one per engine, one for the fallback and the bypass register) and go
to the reorder buffer one per cycle in round-robin order, from a register. A done result takes the rob
index, retention slot and request flags from the scheduler's copy of the
word, ORed with the engine's flags, and the rest from the engine. A register
that is full and not granted holds its engine's next done beat (done ready
low). The retention slot is released in the same cycle as the result, with
``word_timeout`` beside it for a timed-out word.

.. list-table:: Scheduler latencies
   :header-rows: 1

   * - from
     - to
     - cycles
   * - request accepted
     - start handshake, engine free
     - 1
   * - done handshake (engine or fallback)
     - ``soft_rob_valid`` and slot release
     - 2, at most 5 when all four sources compete
   * - bypass accept
     - ``soft_rob_valid`` and slot release
     - 2, at most 5
   * - last pass start
     - abort pulse
     - WATCHDOG + 1
   * - first ``start_ready`` after the abort pulse
     - timeout ``soft_rob_valid`` and slot release
     - 2, more while the engine's register or the port is busy

During a flush (``flush_abort`` high) nothing is dispatched. The queue head
leaves through the bypass register, one word per grant, as ABORTED with path
hard, and a request that meets a full queue waits instead of bypassing. A
running engine gets the abort pulse once it is between words of its data
output, which the scheduler follows on the engine's byte handshakes, and the
word completes ABORTED with path soft when the engine shows ``start_ready``.
The top level masks an engine's byte stream in its abort cycle, so no partial
word is left in the DMA packer. The path of an aborted word matters only if a
data write of it fails, because the record then shows FAILED with the path
reached. The retention store has one release port, which the hard path uses
today, so the top level has to merge the two release streams, since both
can release in the same cycle.

Fallback queue and hand-over
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The scheduler also holds the fallback queue, four ``tp_req_t`` in flops,
which it hands to ``cbt_tp`` strictly in order, one per start handshake.
``eta`` is the snapshot's TP_ETA. A word enters the fallback queue by one of
three routes, at most one word per cycle. When two meet in one cycle a
watchdog hand-over goes first, then an engine's request (lower engine
first), then the correction stream, and the others wait a cycle. A
correction-stream request that waits this way is not bypassed.

.. list-table::
   :header-rows: 1

   * - route
     - request
     - fallback queue has room
     - fallback queue full
   * - bypass (1)
     - correction stream, MAX_LIST >= 1, OVERLOAD 1, TP_ETA >= 1, engine
       queue full
     - enters with list size and passes 0
     - FAILED with path bypass, ``tp_turned_away``
   * - list size 0 (2)
     - correction stream, MAX_LIST 0 (the correction stream escalates such a
       word only when TP_ETA >= 1)
     - enters with list size and passes 0
     - OVERLOAD 0: ``correct_esc_ready`` low. OVERLOAD 1: FAILED with path
       bypass, ``tp_turned_away``
   * - engine failure (3)
     - an engine's ask (no candidate at MAX_LIST, not poisoned), or the
       first ``start_ready`` of an engine after its abort pulse, when the
       word's TP_ETA >= 1
     - enters with the engine's list size and passes (after an abort, list
       size 0 and the pass starts seen) and its flags without timeout
     - the engine streams its hard decisions and completes as before, or
       the timeout completion as before, ``tp_turned_away``

Only the word that wins the cycle's entry is checked against the queue's
occupancy. When the queue is full, that word is turned away (its row's last
column) and the others still wait, so at most one word enters or is turned
away per cycle. For example, when both engines ask in the same cycle with
one place left, engine 0's word enters, and in the next cycle engine 1's ask
meets a full queue and is refused.

``tp_taken`` pulses one cycle after a word enters the fallback queue, and
``tp_turned_away`` one cycle after a word is turned away, like
``word_escalated``. A list-size-0 word that stalls on a full queue is not
turned away. ``word_escalated`` still counts only dispatches to an engine, so
a word of the list-size-0 route is not counted there.

An engine that ends a word without a candidate and without a poison asks
before it sends anything. It raises ``engine_sched_ask_valid`` and holds it
with ``engine_sched_ask_result`` (``word_result_t``, the FAILED result it
would complete with: flags, list size and passes) until the scheduler
answers with a one-cycle ``sched_engine_ask_done``, with
``sched_engine_ask_taken`` beside it. Taken means the word moved to the
fallback queue: the engine sends no byte and no done beat and shows
``start_ready`` again. Not taken means the engine streams its hard decisions
and completes as before. The scheduler answers not taken at once when the
word's TP_ETA is 0 or during ``flush_abort``, and answers within a cycle of
the request otherwise, unless a hand-over of higher priority fills the last
place of the queue. The engine shows the request of its word on
``engine_sched_word_req`` (``esc_req_t``) from its start handshake until its
next one, with the retried flag set once the engine has restarted the word,
and the scheduler builds the ``tp_req_t`` of both hand-overs from it. The
watchdog holds while an ask waits, like a waiting done beat, and the answer
disarms it, because the pass is over. A word taken by an ask or a watchdog
hand-over keeps its retention slot, which is released with the fallback's
result.

The fallback's done results go to the reorder buffer as a fourth source of
the round-robin, after the engines and before the bypass register, each
with the release of the word's retention slot. The fallback's result is
passed on as it comes. On a flush the fallback queue empties through the
bypass register after the engine queue, as ABORTED with path hard, its route
kept and list size and passes 0, and ``cbt_tp`` completes its own words
ABORTED. A list-size-0 request that arrives during the flush enters the
engine queue and drains with it, since nothing enters the fallback queue then.

The bound checker ``cbt_esc_sched_sva`` keeps its own order model of both
queues and checks that every word sits in exactly one place (a queue, an
engine, the fallback, a completion register or the output), that a result
carries a route exactly when its word entered the fallback queue, and that it
carries its own retention slot. The proof harness leaves the engines' asks
and watchdog hand-overs free, so ``cbt_esc_sched:prove`` of ``make formal``
proves the fallback queue's order, the no-loss property and the slot owners
over all three routes (``doc/formal.rst``). The ``sched`` unit tests (``make
test SUITE=sched``) check the same routes against their reference model.
