Chubut-RS interface specification
=================================

Chubut-RS takes soft symbols of interleaved Reed-Solomon frames on a 48-bit
stream, decodes every codeword, and writes the message bytes of each word into
a data slot in memory, followed by a 16-byte completion record in a ring. A
separate 8-bit stream encodes messages with the same code profiles. Software
sets up the profiles, the ring and the interrupt enables over APB. This
document is what the block promises at its ports, and it is complete enough to
write a testbench and a reference model from. The soft-decision pass itself is
specified in ``soft_pass.rst``.

All arithmetic is over GF(2^8) with a per-profile primitive field polynomial
p(x) = x^8 + POLY. The primitive element is alpha = x (value 2). A profile
defines an (n, k) code with generator
g(x) = (x - alpha^FCR)(x - alpha^(FCR+1)) ... (x - alpha^(FCR+n-k-1)), and t =
(n - k)/2. A codeword is sent highest-degree coefficient first, so the k
message symbols come first and the n - k parity symbols last, as the Python
packages galois and reedsolo produce them. A code with n < 255 is the
length-255 cyclic code shortened by 255 - n leading zeros, which are never
sent or stored.

Clock and reset
---------------

There is one clock, ``clk`` (320 MHz target), and one active-low asynchronous
reset, ``rst_n``. The reset is the reset of the whole clock domain, so the AXI
interconnect and the APB requester attached to the block must be reset with
it. Inside the block the release of ``rst_n`` is synchronized. The internal
reset ends on the second rising edge of ``clk`` after ``rst_n`` rises, and the
block's registers first change on the third.

While ``rst_n`` is low or the internal reset is active:

* ``s_axis_soft_tready``, ``s_axis_enc_tready``, ``m_axi_awvalid``,
  ``m_axi_wvalid``, ``m_axi_bready``, ``m_axis_enc_tvalid``, ``pready``,
  ``pslverr`` and ``irq`` are 0,
* no transfer is accepted on any port.

A reset clears every unit, the profile table, the ring pointers, the sequence
counter and all statistics. Words in flight produce no completion. An APB
access whose setup phase falls in the first two cycles after ``rst_n`` rises
is held with ``pready`` low and completes on the fourth rising edge, so
software needs no delay after reset. An access set up in the first cycle
therefore has two wait states and one set up in the second cycle has one.
Later accesses are served normally. The two stream inputs stay not-ready
until software sets ``CTRL.IN_EN`` or ``CTRL.ENC_EN``, both of which reset
to 0.

Ports
-----

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - width
     - description
   * - ``clk``
     - in
     - 1
     - clock
   * - ``rst_n``
     - in
     - 1
     - asynchronous reset, active low
   * - ``s_axis_soft_tvalid``, ``_tready``
     - in, out
     - 1
     - soft input handshake
   * - ``s_axis_soft_tdata``
     - in
     - 48
     - eight 6-bit two's complement bit LLRs, bit b of the symbol in
       tdata[6b+5:6b]
   * - ``s_axis_soft_tuser``
     - in
     - 25
     - frame fields and the erasure flag, see below
   * - ``s_axis_soft_tlast``
     - in
     - 1
     - last beat of a frame
   * - ``s_axis_enc_tvalid``, ``_tready``
     - in, out
     - 1
     - encoder input handshake
   * - ``s_axis_enc_tdata``
     - in
     - 8
     - message byte
   * - ``s_axis_enc_tuser``
     - in
     - 4
     - profile index, sampled on the first byte of a message
   * - ``s_axis_enc_tlast``
     - in
     - 1
     - last message byte
   * - ``m_axis_enc_tvalid``, ``_tready``
     - out, in
     - 1
     - encoder output handshake
   * - ``m_axis_enc_tdata``
     - out
     - 8
     - code byte
   * - ``m_axis_enc_tlast``
     - out
     - 1
     - last byte of a codeword
   * - ``m_axi_aw*``
     - out/in
     - see AXI
     - write address channel (``awid`` 4, ``awaddr`` 64, ``awlen`` 8,
       ``awsize`` 3, ``awburst`` 2, ``awlock`` 1, ``awcache`` 4, ``awprot``
       3, ``awqos`` 4, ``awvalid``, ``awready``)
   * - ``m_axi_w*``
     - out/in
     - 128
     - write data channel (``wdata`` 128, ``wstrb`` 16, ``wlast``,
       ``wvalid``, ``wready``)
   * - ``m_axi_b*``
     - in/out
     - 
     - write response channel (``bid`` 4, ``bresp`` 2, ``bvalid``,
       ``bready``)
   * - ``psel``, ``penable``, ``pwrite``
     - in
     - 1
     - APB4 control
   * - ``paddr``
     - in
     - 12
     - byte address, bits [1:0] ignored
   * - ``pwdata``, ``prdata``
     - in, out
     - 32
     - APB data
   * - ``pstrb``, ``pprot``
     - in
     - 4, 3
     - APB4 strobes and protection (``pprot`` is ignored)
   * - ``pready``, ``pslverr``
     - out
     - 1
     - APB4 response
   * - ``irq``
     - out
     - 1
     - level interrupt, OR of ``IRQ_STATUS & IRQ_ENABLE``

The block has no read channels on its AXI manager.

Soft input stream
-----------------

Each beat carries one symbol as eight bit LLRs. An LLR is
ln(P(bit = 0)/P(bit = 1)) in the units given in ``soft_pass.rst``, and the
hard decision of a bit is 1 when its LLR is negative and 0 otherwise. Bit b of
the symbol value is bit b of the hard symbol (bit 0 is the least significant).

The fields of ``s_axis_soft_tuser`` are sampled on the start-of-frame beat and
ignored on every other beat, except bits 23 and 24:

.. list-table::
   :header-rows: 1

   * - bits
     - field
     - meaning
   * - [15:0]
     - TAG
     - frame tag, echoed in every record of the frame
   * - [17:16]
     - COPY
     - copy number of this frame, 0 to 3
   * - [18]
     - LAST_COPY
     - this copy is the last one sent for the tag
   * - [22:19]
     - PROFILE
     - profile index
   * - [23]
     - SOF
     - start of frame
   * - [24]
     - ERASE
     - this symbol was sent out of lock, sampled on every beat (see Erasures)

A frame of a profile with depth D holds D codewords of n symbols, interleaved,
so beat i of the frame is symbol i div D of codeword i mod D, and the frame is
D x n beats long. Codeword c of the frame is called codeword index c in its
records. For example, at RS(255,223) and D = 8 the frame has 2,040 beats, and
beats 0 to 7 carry the first symbol of codewords 0 to 7.

Frame rules:

* A beat with SOF set opens a frame. A beat without SOF while no frame is
  open is dropped and counted in ``BEATS_DROPPED``.
* ``tlast`` on beat D x n closes the frame normally.
* ``tlast`` on an earlier beat closes the frame short. A beat with SOF while a
  frame is open closes the open frame short, and the SOF beat opens the next
  frame. A short frame is counted in ``FRAMES_SHORT``.
* A frame that reaches D x n beats without ``tlast`` is closed long there.
  Later beats are dropped and counted in ``BEATS_DROPPED`` up to and including
  the next ``tlast`` beat, and a SOF beat ends the dropping and opens a frame.
  A long frame is counted in ``FRAMES_LONG``.
* Every word of a short or long frame carries the length-error flag. Codeword
  c of a short frame with B beats is complete when B > D(n - 1) + c. A
  complete codeword is decoded normally. An incomplete codeword is never
  decoded: it completes FAILED with path none and the length-error flag, and
  its data slot holds the received hard decisions with zero symbols in the
  missing positions. A frame that ends before every position is received
  therefore never releases made-up data as OK.
* If the profile named at SOF is being compiled, the SOF beat is held
  (``tready`` low) until the compile ends, and the frame then follows the
  profile's new state.
* If the profile is not valid at SOF, the whole frame is dropped (up to its
  ``tlast`` or the next SOF), counted in ``FRAMES_INVALID``, and
  ``IRQ_STATUS.DROP`` is set. It produces no words.
* The frame snapshots its compiled profile at SOF. A later rewrite or
  recommit of that profile never changes a frame already accepted.
* ``s_axis_soft_tready`` is low while ``CTRL.IN_EN`` is 0, during a flush,
  and when the block is full. While ``s_axis_soft_tvalid`` is low it does
  not depend on ``tdata``, ``tuser`` or ``tlast``, so an idle source may
  leave them at any value. Clearing ``IN_EN`` inside a frame pauses the
  frame, which continues when ``IN_EN`` is set again.

Copies and combining
--------------------

A frame sent once is sent as COPY 0 with LAST_COPY set and is decoded as it
is. A frame sent several times is sent as copies 0, 1, ... with LAST_COPY set
on the last one, copy 0 first. The LLRs of the copies are added symbol by
symbol and bit by bit in saturating 8-bit two's complement (range -128 to
127), and the sum is decoded once. Every word of a combined frame carries the
combined-copies flag.

The block has four combining slots. Each holds one tag's sums for a whole
frame, its profile, the copy numbers added so far and the count of copies.
A frame is judged when it is read out of the frame buffer, in arrival order,
by these rules taken in order:

1. The tag has a resident slot. A copy whose number was already added is
   dropped and counted in ``COPIES_DUPLICATE``. Otherwise a copy whose
   profile index differs from the slot's, or whose profile snapshot differs
   from the one copy 0 took (the profile was recommitted with other values
   between the two SOF beats), is dropped and counted in
   ``COPIES_MISMATCH``. Otherwise the copy is added, and when it has
   LAST_COPY set or is copy 3 the slot is released.
2. The tag has no resident slot and the copy is not copy 0. The copy is late:
   it is dropped and counted in ``COPIES_LATE``, however long ago its frame
   was released.
3. Copy 0 with LAST_COPY set is a single copy. It is released at once and
   never touches a slot or the table of released tags.
4. Copy 0 without LAST_COPY whose tag is among the last 16 tags released from
   slots is late (``COPIES_LATE``).
5. Otherwise copy 0 opens a slot. When all four slots are resident, the slot
   opened first is released as it stands (``SLOTS_EVICTED``) ahead of the new
   one.

A resident slot is also released as it stands once ``COMB_TIMEOUT`` cycles
have passed since it was opened, counted from the cycle in which its copy 0
was judged at the head of the frame buffer's read-out (``SLOTS_TIMEOUT``). ``COMB_TIMEOUT`` = 0
turns the timeout off. Each slot release by any cause puts its tag into the
table of the last 16 released tags, which a reset empties.

A dropped copy sets ``IRQ_STATUS.DROP``. The profile used for every word of
a slot is the snapshot that copy 0 took at its SOF beat. The order in which
frames are released is the input order for everything downstream: a single
copy is released when it is read out, a slot when its last copy is read out,
and an evicted or timed-out slot when the slot release is decided. Where a
timed-out slot and a frame in read-out are both ready, the release that is
decided first goes first, so the order of a timeout against neighbouring
frames depends on timing (to the cycle), and nothing else does.

Every word released from a slot carries in its record COPIES, the number of
copies added (1 to 4), and the combined-copies flag when COPIES is 2 or more.
A single copy has COPIES = 1. Flags and states of the copies combine as
follows:

* A codeword is incomplete (see the frame rules) only when it is incomplete
  in every copy added. Positions that a short copy did not supply add zero.
* The word carries the length-error flag when any copy added had one.
* A word is poisoned when any copy's read of it from the frame buffer or from
  the slot ended poisoned.

Each sum is saturating 8-bit two's complement, and the input LLRs are 6-bit,
so four copies stay within -128 to +124 and the saturation never acts on a
sum that the port can produce. A sum of four copies of -32 is exactly -128.

Decoding and outcome of a word
------------------------------

The codewords of released frames enter decoding one after another as the
decoder takes them, the frames in release order and the codewords of a
frame in codeword index order. Each codeword gets the next 32-bit
sequence number when it enters decoding, starting at 0 after reset, and
produces exactly one completion record, in sequence order. While the output
is stalled or halted, a released frame can wait in the frame buffer, and its
codewords have no sequence numbers yet. The hard decoder computes the syndromes of the hard decisions, the
error locator and evaluator, the error positions and values, applies them,
and recomputes the syndromes of the corrected word. On a profile with
``PERASE.ERASE_EN`` set it also corrects erased symbols, and the conditions
below take the general form given under Erasures. Without erasures a hard
result is final as OK when all of the following hold:

* the linear complexity L of the syndrome sequence (the length that
  Berlekamp-Massey finds) is at most t, and the locator has degree L,
* the number of distinct roots found at positions below n equals L,
* the recomputed syndromes are all zero,
* the miscorrection screen does not fire.

The screen fires when a word has at least one correction and every corrected
position has a reliability at or above ``SCREEN_THR``. The reliability of a
position is the smallest magnitude of its eight LLRs (0 to 128). A word whose
syndromes are zero has no corrections and is never screened.

A word that is not final as OK escalates to a soft-decision engine when its
profile's maximum list size is at least 1. A word whose profile has maximum
list size 0 completes FAILED with path hard, unless the profile turns on the
test-pattern fallback (see Test-pattern fallback). A word with more erased
positions than its profile's ERASE_MAX never escalates, and neither does a
word at f = n - k - 2 (see Erasures).

A word that was poisoned by a memory parity error, or is incomplete, completes
FAILED and is not escalated.

Erasures
--------

The demodulator knows when it has lost lock, and the symbols it sends then
carry no information. It marks each such beat with ``s_axis_soft_tuser[24]``
(ERASE). On a profile with ``PERASE.ERASE_EN`` set, the block decodes those
symbols as erasures, which cost half the redundancy of an unknown error, so a
word hit by a short lock loss still decodes on the hard path.

Marking
~~~~~~~

ERASE is sampled on every beat of a frame, the SOF beat and the ``tlast``
beat included. On a profile whose snapshot has ERASE_EN set, ingest stores a
flagged beat with all eight LLRs replaced by 0. On any other profile ERASE is
ignored and the beat is decoded as received. ERASE on a beat that is dropped
has no effect.

At word entry, a symbol of a word whose profile snapshot has ERASE_EN set is
erased when all eight of its LLR sums are 0. The word's erasure count f is
the number of its erased positions (0 to n). The frame buffer, the combining
slots and the retention store carry no flag, so the mark follows from the
sums:

* With copies, a symbol is erased only when every copy added was flagged
  there, because a copy received in lock adds its own LLRs. A beat flagged
  in one copy only adds zeros and is not an erasure.
* A symbol received in lock with eight zero LLRs carries no information
  either and is erased the same way. So is a position that a short frame
  did not supply.
* On a profile without ERASE_EN nothing is erased and f is 0.

An erased symbol has the hard decision 0 (a zero LLR decides 0) and
reliability 0.

Errors-and-erasures decoding
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Let E be the stream indices of the erased symbols, X_s = alpha^(n-1-s) the
point of stream index s, and Gamma(x) = prod over s in E of (1 - X_s x) the
erasure locator. The syndromes are those of the hard decisions, S_i =
r(alpha^(FCR+i)) for i < n - k, as before. The decoder runs
Berlekamp-Massey with Gamma as its initial state:

.. code-block:: text

   Psi = Gamma, B = Gamma, L = f
   for r = f + 1 to n - k:
       Delta = sum over j = 0..L of Psi_j S_(r-1-j)      (S_i = 0 for i < 0)
       if Delta = 0:
           B = x B
       else if 2 L <= r - 1 + f:
           Psi, B, L = Psi - Delta x B,  Psi / Delta,  r - L + f
       else:
           Psi, B = Psi - Delta x B,  x B

Psi(x) is the errata locator (Lambda(x) Gamma(x) when the word is within
reach) and L its length. The errata evaluator is Omega(x) = S(x) Psi(x) mod
x^(n-k), with S(x) = sum of S_i x^i. Every algebraically equal way of
computing them, such as an inversionless solver whose Psi and Omega carry the
same nonzero factor, gives the same roots, values and decisions. With f = 0
this is the errors-only decoder of the previous section, and L is the linear
complexity.

The locator is accepted when all of the following hold:

* f <= ERASE_MAX (always true without ERASE_EN),
* deg Psi = L,
* 2 L - f <= n - k, that is 2e + f <= n - k for e = L - f errors,
* on a word with f >= 1, L <= n - k - 2, which is the erasure guard below.

The roots are the stream indices s < n with Psi(X_s^-1) = 0, and the value
at a root is

.. code-block:: text

   Y_s = X_s^(1-FCR) Omega(X_s^-1) / Psi'(X_s^-1)

which is added to the hard decision. A correction is a root whose value is
not 0. Every erased position is a root of an accepted locator, and an erased
position whose transmitted symbol was 0 needs no correction. A hard result is
final as OK when the locator is accepted, the number of distinct roots below
n equals L, the recomputed syndromes of the corrected word are all zero, and
the screen does not fire. Up to 32 roots and their values can occur per
word.

The screen looks only at corrections outside erased positions. It fires when
at least one such correction exists and every one of them has a reliability
at or above ``SCREEN_THR``. Corrections at erased positions are expected and
never count toward it.

For example, an RS(255,223) word with ERASE_MAX 30, 20 erasures and 6 errors
(2 x 6 + 20 = 32) is corrected on the hard path with L = 26, while 20
erasures and 7 errors (34) are out of reach of the hard decoder.

Erasure limit
~~~~~~~~~~~~~

A word with f > ERASE_MAX is not decoded. Its locator is rejected, so its
data slot holds the hard decisions (0 at erased positions) and no symbol is
corrected, and it completes FAILED with path hard and the ERASE_LIMIT flag.
It never escalates, whatever the profile's MAX_LIST and OVERLOAD. A word with
f <= ERASE_MAX that is not final as OK escalates like any other word,
unless f = n - k - 2 (see Erasure guard).

ERASE_MAX is at most n - k - 2 (checked at commit). At f = n - k the
erasures alone use up every redundant symbol, erasure decoding always returns
a codeword, and a wrong symbol that was not flagged (a lock detector one beat
late) can no longer be seen, by the hard decoder or by an engine, whose
re-encoded word then agrees with every informative hard decision. Keeping f
two below n - k leaves a distance of at least 3 over the informative
positions, which the erasure guard uses. A lock loss also hits all D words
of a frame at once, so escalating words over the limit would flood the
engines.

Erasure guard
~~~~~~~~~~~~~

A lock detector that flags its beats late leaves wrong symbols among the
informative ones. Near the limit two of them are enough to bring the word
within decoding reach of another codeword: at f = n - k - 2 the informative
positions have a distance of 3, so the received word can lie one symbol from
a codeword that was not sent, and the screen passes the correction when that
symbol is weak.

Every decoder of the block therefore takes a codeword c as the result of a
word with f >= 1 only when c differs from the hard decisions in at most
g = n - k - 2 - f positions that are not erased. Any other codeword differs
from the one sent in at least n - k + 1 - f of those positions, so a wrong
release needs at least three wrong symbols that were not flagged. The guard
does not apply to a word with f = 0.

.. list-table::
   :header-rows: 1

   * - decoder
     - guard
   * - hard path
     - the locator is accepted only when L <= n - k - 2, that is at most g
       errors outside the erasures. Below f = n - k - 2 the rule
       2L - f <= n - k already keeps L there, so the guard changes the hard
       path only at f = n - k - 2, where it allows no correction outside the
       erasures.
   * - soft engine
     - a candidate that differs from the hard decisions in more than g
       positions that are not erased is dropped, as one with a nonzero
       syndrome is (``soft_pass.rst``, Candidate rebuild)
   * - test-pattern decoder
     - a codeword that differs from h in more than g positions that are not
       erased is dropped, as if its pattern had not decoded (see Decoding of
       a pattern)

A word with f = n - k - 2 that is not final as OK on the hard path completes
FAILED with path hard and never escalates, as a word over the limit does
but without the ERASE_LIMIT flag. With g = 0 only a codeword that agrees
with every informative hard decision could be released, and the hard path
has already looked for that one. ERASE_MAX is at most n - k - 2, so f = n -
k - 2 is the only erasure count with f >= n - k - 2 that is decoded.

For example, take RS(40,32) with ERASE_MAX 6 and a word with f = 6 whose
informative symbols lie one symbol from a codeword. The locator has L = 7,
over n - k - 2 = 6, so it is rejected and the word completes FAILED with the
hard decisions in its data slot. At f = 5 the guard is g = 1, and a single
unflagged wrong symbol is still corrected with L = 6.

Soft path
~~~~~~~~~

The escalation request carries f, and the engine decodes from the LLR sums
as before. An erased position has all-zero sums, so by the rules of
``soft_pass.rst`` its four candidates are the symbols 0 to 3, its normalizer
is 8 x 22 = 176, and the sort places it behind every position that carries
information (any nonzero sum gives a smaller normalizer). Because f <=
ERASE_MAX <= n - k - 2, the re-encoding set never holds an erased position.

Stopping rule A changes on a profile with ERASE_EN set. It counts the
winner's disagreements with the hard decisions over the positions that are
not erased, and compares the count with n' - tau', where n' = n - f and tau'
is the smallest integer with tau'^2 > (k - 1) n' (tau' = 1 when k = 1).
Counting the erased positions, whose hard decision means nothing, would
raise L on nearly every word with more than n - tau erasures. With f = 0 the
rule is the one of ``soft_pass.rst``. For example, at RS(40,32) with f = 5,
n' = 35 and tau' = 33 (33^2 = 1,089 > 31 x 35 = 1,085 >= 32^2), so a winner
that differs from the hard decisions in at most two positions that are not
erased stops the passes. Rule B is unchanged.

The extrinsic values follow their rules unchanged, with lambda = 0 at an
erased position.

Record and statistics
~~~~~~~~~~~~~~~~~~~~~

Every record with STATUS OK or FAILED carries ERASED = f (0 without
ERASE_EN) and the ERASE_LIMIT flag, which is 1 exactly when the profile
snapshot has ERASE_EN and f > ERASE_MAX. An incomplete codeword carries
them as well (its missing positions count as erased) and keeps its outcome
for the length error. An ABORTED record, and a record that a bus error made
FAILED after a flush had aborted its word, carry ERASED 0 and ERASE_LIMIT 0.

Every word that gets a sequence number passes word entry, and its erased
symbols are counted there: ``ERASED_SYMBOLS`` counts each of them,
``WORDS_ERASED`` counts words with f >= 1, and ``WORDS_ERASE_LIMIT`` counts
words with ERASE_EN and f > ERASE_MAX.

Test-pattern fallback
---------------------

The two soft engines decode well but slowly. The test-pattern decoder gives
three kinds of words a cheap second chance: words that a bypass profile would
complete FAILED because the engine queue is full, the escalations of a
profile with MAX_LIST 0, and words that an engine ends without a candidate.
It is a Chase decoder. It builds 2^eta variants of the hard word, each with a
different choice at the eta least reliable positions, decodes every variant
with the hard decoder's errors-and-erasures algorithm and keeps the most
reliable codeword found. A per-profile field, ``PTP.TP_ETA``, turns it on (0
off, 1 to 4 test positions).

Routes
~~~~~~

A word reaches the fallback by one of three routes, and only when the
fallback queue (four words) has room. The route is written in the record.

.. list-table::
   :header-rows: 1

   * - route
     - TP_ROUTE
     - when
     - if the fallback queue is full
   * - bypass
     - 1
     - an escalation of a profile with MAX_LIST >= 1, OVERLOAD bypass and
       TP_ETA >= 1 meets a full engine queue
     - FAILED with path bypass, as without the fallback
   * - list size 0
     - 2
     - every escalation of a profile with MAX_LIST 0 and TP_ETA >= 1
     - OVERLOAD stall: the correction stream waits until the queue has
       room. OVERLOAD bypass: FAILED with path bypass
   * - engine failure
     - 3
     - an engine ends a word of a profile with TP_ETA >= 1 without a
       candidate at the profile's MAX_LIST, or the watchdog aborts it
     - FAILED with path soft (and the timeout flag after a watchdog abort),
       as without the fallback

An escalation is a word that is not final as OK on the hard path, with the
exceptions of Decoding and outcome of a word: poisoned words, incomplete
words, words over ERASE_MAX and words at f = n - k - 2 never escalate, so
they never reach the fallback. Neither does a word that a flush aborts. On a profile with
MAX_LIST 0 and TP_ETA 0 a hard failure completes FAILED with path hard, as
before.

On the engine-failure route the engine asks the scheduler before it sends its
failure data. When the fallback queue takes the word, the engine sends
nothing and completes nothing, and the word moves to the fallback with its
retention slot and its retried flag. Otherwise the engine sends the hard
decisions and the word completes as before. After a watchdog abort the
engine sends nothing. The scheduler makes the same request on the engine's
behalf, and when the queue is full the word completes FAILED with the
timeout flag and its data slot keeps what the hard path wrote.

The fallback takes words from its queue in the order they entered it and
completes each word once, in sequence order through the reorder buffer like
every other word. Which decoder a word reaches depends on load, so the
record's route and path tell which result the word carries.

Test positions and patterns
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The fallback works from the word's retention slot, the LLR sums lambda(j, b)
that decoding used. For every stream index j < n it rebuilds the hard
decision h(j) (bit b is 1 when lambda(j, b) < 0), the reliability r(j), the
smallest ``|lambda(j, b)|`` over the eight bits (0 to 128), and the erasure
mark, exactly as word entry does. Without ERASE_EN no position is erased, so
a position whose sums are all 0 has r(j) = 0 and can be a test position. The second choice of position j is h(j)
with its least reliable bit inverted: the bit b with the smallest
``|lambda(j, b)|``, the lowest b on a tie.

The test positions are the eta positions that are not erased and have the
smallest r(j), the lower stream index on a tie, numbered 0 to eta - 1 in
that order (test position 0 is the least reliable). TP_ETA <= n - ERASE_MAX
is checked at commit, so every word that reaches the fallback has at least
eta positions that are not erased. Erased positions stay erasures in every
pattern.

Pattern p, for p = 0 to 2^eta - 1, is the word that takes the second choice
at test position i when bit i of p is 1 and the hard decision everywhere
else. Pattern 0 is the hard word. For example, with eta 2, test positions 17
and 4, and second choices differing from h in bits 5 and 0, pattern 3 is h
with bit 5 of symbol 17 and bit 0 of symbol 4 inverted.

Decoding of a pattern
~~~~~~~~~~~~~~~~~~~~~

Each pattern is decoded by the errors-and-erasures algorithm of Erasures,
with the word's erased positions and the syndromes of the pattern. The
locator is accepted under the same rules (deg Psi = L and 2L - f <= n - k;
f <= ERASE_MAX holds for every word here), and the pattern is decoded when
the number of distinct roots below n equals L. Its codeword c is the pattern
with the value Y_s added at every root s. A pattern whose locator is
rejected or whose root count differs from L gives no codeword. On a word
with f >= 1 neither does a pattern whose codeword differs from h in more than
n - k - 2 - f positions that are not erased (see Erasure guard).

The metric of a codeword is M(c) of Extrinsic output, the sum of
``|lambda(j, b)|`` over every j < n and bit b in which c(j) differs from
h(j). Erased positions add nothing, since their sums are 0.

The codewords found are distinct when they differ as words. A codeword that
several patterns give counts once and takes the lowest of their pattern
numbers. TP_FOUND, the number of distinct codewords found, is 0 to 2^eta.
The winner is the codeword with the smallest M, the lower pattern number on
a tie. Candidate set C is the winner with the four best other distinct
codewords, ordered by M and then by pattern number (fewer when fewer were
found).

For example, an RS(255,223) word with 17 symbol errors, one of them at the
least reliable position, fails on the hard path. Pattern 1 inverts one bit
of that position's symbol. When that bit was the one in error, pattern 1
carries 16 errors and decodes to the sent codeword.

Screen, release and outcome
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The winner meets the miscorrection screen of the hard path: when it differs
from h at one or more positions that are not erased, and every one of them
has r(j) >= ``SCREEN_THR``, the word completes FAILED with the screened flag.
Without this, pattern 0 would release the very correction that the screen
escalated.

Otherwise the winner d is released. The fallback sends its k message bytes to
the data slot, recomputes the n - k syndromes of d as it streams all n
symbols, and on a profile with EXT_EN writes the extrinsic slot with the
values of Extrinsic output for d and C. A word whose recomputed syndromes
are not all zero completes FAILED (the data slot then holds the bytes sent).
An accepted decode is always a codeword, so only a fault after the release
check can lead there.
A word with no decoded pattern, or one that the screen refuses, sends its
hard decisions to the data slot, as an engine failure does, and writes no
extrinsic.

.. list-table:: Record of a word completed by the fallback
   :header-rows: 1

   * - case
     - STATUS
     - PATH
     - flags and fields
   * - winner released
     - OK
     - test-pattern
     - CORRECTED: symbols in which d differs from h, erased positions
       included, as on the hard path. EXT_VALID as for any OK word
   * - no pattern decoded
     - FAILED
     - test-pattern
     - TP_FOUND 0
   * - winner refused by the screen
     - FAILED
     - test-pattern
     - screened
   * - recomputed syndromes not zero
     - FAILED
     - test-pattern
     -
   * - second parity error
     - FAILED
     - test-pattern
     - poisoned and retried
   * - aborted by a flush
     - ABORTED
     - none
     - as for every ABORTED record

Path test-pattern is written as PATH 1 (soft) with TP_ROUTE not 0 (record
bits [106:105]). TP_FOUND is in bits [111:107]. It is 0 on a word
poisoned before its selection (a parity error in the load or in the
collector's reads), and a word poisoned in its release check or its release
stream keeps it, because the release check comes after the selection. The screened flag is set on every fallback
record whose word the hard path's screen escalated, as well as on a word
whose winner the fallback's screen refused. LIST and PASSES hold the
engine's list size reached and passes run on the engine-failure route (after
a watchdog abort, LIST 0 and PASSES the passes started, as in the timeout
record) and 0 on the other two. The timeout flag of a watchdog abort is not carried into
the fallback's record, so a fallback record has no timeout flag. ERASED and
ERASE_LIMIT are as for every OK or FAILED record. A word that the fallback
did not take has TP_ROUTE 0 and TP_FOUND 0, and so has every ABORTED record,
including one of a word that the fallback held when the flush came.

Parity, flush and timing
~~~~~~~~~~~~~~~~~~~~~~~~

A word has one retry in its whole life. The fallback keeps its own
parity-protected copy of the word. A parity error in that copy or in its
reads of the retention slot restarts the word from the retention slot,
unless the word was already retried (by the correction stream or an engine,
which the word's retried flag tells), and then it completes FAILED with
path test-pattern and the poisoned and retried flags. Before the release
stream starts, a release check reads everything the stream will read. An
error there restarts or poisons the word by the same rule. An error in the
release stream itself poisons the word (FAILED, poisoned, not retried), and
the stream still sends every byte and extrinsic symbol, computed from the
data as read. The stream of a word that sends its hard decisions reads the
copy at the k message positions only, and every read that returns a parity
error counts in ``PARITY_ERRORS``, so a flipped position counts once for
every read of it by the collector (one per decoded pattern that differs
from h there), the release check and the stream.

A flush aborts the fallback's words as it aborts the engines', and each
completes ABORTED in sequence order.

The time from the fallback taking a word to its choice of winner depends
only on n, k and eta, so the fallback has no watchdog. For a word that finds
the fallback idle it is at most B = 3n - 2k + ceil(n/8) + 75 + 2^eta T
cycles, where T = max(n - k + 4, ceil(n/16) + 20) is the time of one
pattern. Each word ahead adds at most I = max(2n + 40, 2^eta T) cycles,
because the fallback loads the next word and streams out the last one while
it decodes the patterns of the current one. A word taken with w words ahead
of it in the fallback therefore reaches its choice within B + w I cycles.
B and I run from the take to the choice of winner, neither of which is
visible at a port. For example, RS(40,32) with eta 2 gives T = 23 and B =
228. At RS(255,223) with eta 4 it is at most 1,200 cycles, and the fallback
takes a new word at least every 680 cycles. The formulas give B = 1,002 and
I = 576 there. A restart after a parity error at most doubles the time to
selection. The release stream can wait on the output and is outside that
bound.

Statistics count the words that enter the fallback queue (``TP_TAKEN``), the
fallback's results released OK (``TP_OK``), refused by the screen
(``TP_SCREENED``) and FAILED for any other reason (``TP_FAILED``), and the
words of a profile with TP_ETA >= 1 that complete without the fallback
because its queue was full (``TP_TURNED_AWAY``). A word that waits for room
on a stall profile is not turned away. TP_OK, TP_SCREENED and TP_FAILED count
the fallback's result before the output, so a later bus error does not move
a word between them, and an aborted word counts in none. A word that the screen refused and that
a parity error then poisons in its stream counts in TP_FAILED. A restart
counts nothing again. ``WORDS_ESCALATED`` still counts the words handed to an engine,
so a word of the list-size-0 route does not count there, and
``WORDS_SCREENED`` counts the hard path's screen only.

Record fields
-------------

.. list-table::
   :header-rows: 1

   * - bits
     - field
     - meaning
   * - [31:0]
     - SEQ
     - sequence number
   * - [47:32]
     - TAG
     - frame tag
   * - [50:48]
     - CW
     - codeword index in the frame
   * - [55:52]
     - PROFILE
     - profile index
   * - [57:56]
     - STATUS
     - 0 OK, 1 FAILED, 2 ABORTED
   * - [59:58]
     - PATH
     - 0 hard, 1 soft, 2 bypass, 3 none
   * - [62:60]
     - COPIES
     - copies summed into the word, 1 to 4
   * - [71:64]
     - FLAGS
     - bit 64 screened, 65 retried, 66 poisoned, 67 timeout, 68 length
       error, 69 bus error, 70 combined copies, 71 extrinsic valid
   * - [79:72]
     - CORRECTED
     - symbols in which the released word differs from the hard decisions,
       0 unless STATUS is OK
   * - [82:80]
     - LIST
     - list size reached, 0 on the hard path
   * - [87:84]
     - PASSES
     - soft passes computed, 0 on the hard path
   * - [95:88]
     - K
     - message bytes in the data slot (the profile's k)
   * - [103:96]
     - ERASED
     - erased positions f of the word (see Erasures)
   * - [104]
     - ERASE_LIMIT
     - f was over the profile's ERASE_MAX, so the word was not decoded
   * - [106:105]
     - TP_ROUTE
     - 0 the test-pattern decoder did not produce the result, else the route
       that brought the word there: 1 bypass, 2 list size 0, 3 engine
       failure (see Test-pattern fallback)
   * - [111:107]
     - TP_FOUND
     - distinct codewords that the test-pattern decoder found, 0 to 16

Every other bit is 0. The record is written as one 16-byte beat, with byte 0
of the record (SEQ[7:0]) on ``wdata[7:0]``. The screened flag is set on
every OK or FAILED record of a word on which the hard path's screen fired,
whatever its route, and on a fallback record whose winner the fallback's
screen refused.

.. list-table:: Outcomes
   :header-rows: 1

   * - case
     - STATUS
     - PATH
     - flags
   * - hard decoding final
     - OK
     - hard
     -
   * - hard failure, maximum list size 0 or no engine
     - FAILED
     - hard
     -
   * - soft result released
     - OK
     - soft
     -
   * - soft passes found no candidate
     - FAILED
     - soft
     -
   * - escalation queue full, overload policy bypass
     - FAILED
     - bypass
     -
   * - pass longer than ``WATCHDOG``
     - FAILED
     - soft
     - timeout
   * - incomplete codeword of a short frame
     - FAILED
     - none
     - length error
   * - more erased positions than ERASE_MAX
     - FAILED
     - hard
     - ERASE_LIMIT (record bit 104)
   * - f = n - k - 2 and not final as OK on the hard path (erasure guard)
     - FAILED
     - hard
     -
   * - memory word poisoned (see memory parity errors)
     - FAILED
     - hard (none if incomplete), or soft when poisoned in a soft pass
     - poisoned, and retried if the word was read again from the retention
       store
   * - a data write of the word answered other than OKAY
     - FAILED
     - as reached
     - bus error
   * - released during a flush, or not yet final when a flush starts
     - ABORTED
     - none
     -

Data slots and the completion ring
----------------------------------

The ring has N = 2^``RING_LOG2`` entries (64 to 65,536). The word with
sequence number s owns data slot s mod N at ``SLOT_BASE + 256 (s mod N)`` and
completion entry s mod N at ``RING_BASE + 16 (s mod N)``.

The data slot holds the k message symbols of the released word, byte 0 being
the first message symbol sent. It is written as one INCR burst of ceil(k/16)
16-byte beats (``awsize`` 4, ``awlen`` ceil(k/16) - 1), byte i of the slot on
``wdata[8(i mod 16)+7:8(i mod 16)]`` of beat i div 16, with ``wstrb`` off past
byte k - 1. A word that escalates is written twice, first with the hard
decoder's output and then with the soft engine's result, and the second write
is always issued after the first. The slot's final content is:

* OK on the hard path: the corrected message,
* OK on the soft path: the released candidate's message,
* FAILED on the hard path: the hard decisions if the locator was rejected
  (f over ERASE_MAX, 2L - f over n - k, L over n - k - 2 with f >= 1, or a
  degree that differs from L) or
  its root count differs from L, else the corrected message,
* FAILED on the soft path after the passes: the hard decisions, which the
  engine writes,
* FAILED with path bypass or the timeout flag: what the hard path wrote,
  as for FAILED on the hard path,
* FAILED because incomplete: the hard decisions, zeros where missing,
* FAILED with the poisoned flag: as for FAILED on the path it reached, from
  the data as read (see memory parity errors),
* FAILED with the bus-error flag: not defined,
* ABORTED: not defined (any of the above or the slot's old content).

Every burst uses ``awid`` 0, ``awburst`` INCR, ``awlock`` 0, ``awcache``
4'b0011, ``awprot`` 0 and ``awqos`` 0. W beats may be sent before, with or
after their AW handshake, and the block accepts ``bresp`` in any order of
cycles since it uses one ID. The record of a word is issued only after every
data and extrinsic write of that word has been answered, and records are
issued strictly in sequence order.

Flow control. Software owns the consumer index ``CONS_IDX``, a free-running
32-bit count of the records it has read. The block never issues a data,
extrinsic or record write for sequence number s unless s - ``CONS_IDX`` < N in
32-bit unsigned arithmetic, so it never overwrites a slot or record that
software has not consumed. A codeword also gets its sequence number s, and
enters decoding, only when s - ``CONS_IDX`` < N, so every write the block
queues is inside the window. A write outside it would hold up the later
writes of its class, an escalated word's second write among them, while that
word's record held ``CONS_IDX`` back. While ``CONS_IDX`` is held, words keep
entering up to s = ``CONS_IDX`` + N - 1, so software that waits for records
gets N of them. A slow consumer backs up the block, which then stops the
input, and nothing is dropped. ``PROD_IDX`` is the free-running count of
records answered OKAY. It advances on the edge of each record's response, so
a read whose access phase ends on the next edge counts it, ahead of the
RECORD interrupt.

Bus errors. A data or extrinsic write answered with any response other than
OKAY makes its word FAILED with the bus-error flag, even if it was about to
complete ABORTED.
A record write answered other than OKAY halts the output:
``PROD_IDX`` stays at that record, ``STATUS.DMA_HALTED`` is set, the record's
sequence number is kept in ``DMA_ERR_SEQ`` and ``IRQ_STATUS.DMA_ERROR`` is
set. Only a flush restarts a halted output, and the flush issues that record
again first. Records that were already issued when the error response
arrived may still be written to memory, but they do not advance
``PROD_IDX``, are not counted and raise no interrupt, and the restart issues
them again. A record answered other than OKAY while the output is halted
changes nothing. ``DMA_ERR_SEQ`` keeps the sequence number of the record
that halted the output, and no interrupt is raised.

Extrinsic output
----------------

A profile with ``PEXT.EXT_EN`` set gives the inner soft-output decoder
extrinsic information for iterative decoding, in the max-log form of the list
decoder's extrinsic that the thesis "Adaptive and iterative list decoding of
Reed-Solomon codes" proposes (chapter V, Extrinsic Information from the KV
List Decoder). For every word of such a profile the block writes an
extrinsic slot next to the word's data slot, with one signed byte per bit of
every symbol. Slots are indexed by sequence number like data slots, so the
record and the consumer index tell software which slots are valid, and no
new ordering rule is needed in software.

Values
~~~~~~

For the word at hand, lambda(j, b) is the 8-bit LLR sum of bit b at stream
index j that decoding used (the sum of the copies, -128 to 127), h(j) the
hard decision, and d the word the block released (the corrected word on the
hard path, the released candidate on the soft path). The metric M(c) of a
word c is the sum of ``|lambda(j, b)|`` (0 to 128) over every j < n and bit b
where bit b of c(j) differs from bit b of h(j). It is the product reliability
M of ``soft_pass.rst`` and fits in 18 bits.

The candidate set C is {d} on the hard path. On the soft path it is d
together with every kept candidate (a codeword that passed the syndrome
check) of the last pass, whether that pass was computed or reused. A word
that is in C twice counts once. d is the running best over the passes, so
M(d) <= M(c) for every c in C, and d need not come from the last pass (rule
B can release the winner of an earlier pass).

For every j < n and b = 0 to 7, with v the value of bit b of d(j) and s = +1
when v = 0 and -1 when v = 1:

* If some c in C differs from d in bit b of position j, let D be the smallest
  M(c) over those c, minus M(d). D is a nonnegative integer of up to 18 bits.
  The value is e(j, b) = s D - lambda(j, b), computed exactly (at least 20
  bits, signed) and only then saturated to -127..127.
* Otherwise e(j, b) = s BETA, with BETA the profile's 7-bit value (0 to 127).
  Here lambda is not subtracted.

The output byte is e(j, b) as 8-bit two's complement, never -128. A tie (D =
0) gives -lambda, saturated, so lambda = -128 gives +127 and lambda = 127
gives -127. BETA = 0 gives 0 for every bit without a competitor. For
example, with BETA 16 a hard-final word with lambda(j, 3) = +31 and bit 3 of
d(j) equal to 0 gives +16. A competitor 300 above M(d) that differs in a bit
with v = 0 and lambda = +100 gives 300 - 100 = 200, saturated to +127.

Layout
~~~~~~

The extrinsic region starts at ``EXT_BASE`` (4 KB aligned). The word with
sequence number s owns extrinsic slot s mod N at ``EXT_BASE + 2048 (s mod
N)``, with N the ring size. Byte 8j + b of the slot is e(j, b), so symbol j
takes bytes 8j to 8j + 7 in the bit order of the input beat (byte b for bit b
where the input has tdata[6b+5:6b]). A word writes ceil(n/2) beats of 16
bytes: beat i holds symbol 2i on ``wdata[63:0]`` and symbol 2i + 1 on
``wdata[127:64]``. When n is odd the last beat has ``wstrb`` 16'h00FF. No
other byte of the slot is written.

The beats are written in chunks of at most 8 beats (16 symbols). Chunk c of
a word is one INCR burst at ``EXT_BASE + 2048 (s mod N) + 128 c`` with
``awlen`` equal to its beat count minus 1, ``awsize`` 4 and the same
``awid``, ``awcache`` and other fields as a data burst. At RS(255,223) a word
writes 128 beats in 16 bursts of 8.

Writers and validity
~~~~~~~~~~~~~~~~~~~~

Every word of an extrinsic-enabled profile passes the correction stream and
gets its slot written there by the hard path, n symbols computed with C =
{d}, where d is the word the correction stream sends: the corrected word
when the locator was accepted and its root count equals L, otherwise the
hard decisions (zero symbols where an incomplete codeword has no data), as
for the data slot. The hard path thus writes the extrinsic of exactly the
words whose data it writes. Like the data, this write is speculative. A
word that a soft engine releases OK gets its slot written again by the
engine, with the soft path's candidate set, and the engine's write is always
issued after every chunk of the hard path's write for that slot. An engine
starts an extrinsic write only for a word that it releases OK. A parity
error in that release still completes the word FAILED after the whole write
(see Memory parity errors).

On the hard path C holds d alone, so every value is s BETA and depends on
the corrected symbol only. The correction stream reads no LLR sums for it,
so a parity error in the retention store cannot fail a hard word that would
otherwise complete OK.

Record bit 71, EXT_VALID, is 1 exactly when STATUS is OK and the word's
profile snapshot has EXT_EN set. The slot then holds the values above for
the released word. When EXT_VALID is 0 the slot's content is undefined. A
profile without EXT_EN never writes its extrinsic slots.

Write order
~~~~~~~~~~~

The block issues three classes of bursts on its one write ID: records, data
and extrinsic chunks. Each class is issued in its production order (records
in sequence order, data words in the order their last byte was produced,
extrinsic chunks in the order their last symbol was produced). At every
burst issue a record goes first, then data, then extrinsic, except when
the last burst issued was a record, when a data burst that is ready goes
before the next record. An extrinsic
chunk is issued only once all its symbols are held inside the block, so a
burst never waits on the W channel for a source.

An extrinsic burst is issued only when no other extrinsic burst has beats
that are not yet in the block's 4-beat W buffer. A data burst that is ready
to issue therefore goes out behind at most one record and the earlier data
bursts that are ready with it, and its W beats follow theirs, the rest of
one extrinsic burst and the W buffer.

Every slot's writes land in order. The hard path's data and extrinsic for a
word are produced while the word passes the correction stream, before the
word can reach an engine, so within each class they are issued ahead of the
engine's. Writes on one ID to one address complete in issue order, and a
slot index is used again only after software has consumed the record of its
previous word.

Errors, flush and reset
~~~~~~~~~~~~~~~~~~~~~~~

An extrinsic write answered other than OKAY makes its word FAILED with the
bus-error flag, exactly as a data write does, and EXT_VALID is then 0.
Extrinsic reads follow the word's parity rules (see Memory parity errors). A
flush or reset treats extrinsic writes as it treats data writes: a word
completed ABORTED has EXT_VALID 0, and words in flight at a reset produce no
completion.

Iteration
~~~~~~~~~

An iteration of the inner decoder sends the frame again with the extrinsic
applied, as a new frame, and it must carry a new frame tag. When the
previous iteration was sent as copies, its tag is among the last 16 tags
released from combining slots, so a copy 0 without LAST_COPY under that tag
is dropped as late and counted in ``COPIES_LATE``, with no completion. A
single copy never enters that table, so copies that reuse its tag are
combined and decoded, and a single copy that reuses a tag is decoded like
any other frame. In both cases software cannot tell the records of the two
iterations apart by the tag.

Flush
-----

Writing 1 to ``CTRL.FLUSH`` starts a flush, and ``CTRL.FLUSH`` and
``STATUS.FLUSH_ACTIVE`` read 1 from the next cycle until it ends. The soft
input takes no beat from the cycle after the write until the flush ends. A
partly received frame is closed there as if its last beat had carried
``tlast`` (it is not counted in ``FRAMES_SHORT``). Then, in the usual order:

1. Every frame in the frame buffer is read out and judged by the combining
   rules as usual (late, duplicate and mismatched copies are dropped and
   counted), and every frame or slot that those rules release is released.
2. Every slot still resident is released as it stands, in the order the
   slots were opened, and counted in neither ``SLOTS_EVICTED`` nor
   ``SLOTS_TIMEOUT``.

Until step 2 starts, a slot can still be evicted or time out as usual and is
then counted as usual. Every codeword released during the flush, and every
codeword that gets its sequence number during the flush, completes ABORTED.
The escalation queue, both soft engines and the test-pattern fallback abort.
Every word that had a sequence number when the flush started and is not yet
final completes ABORTED, and a word that is final keeps its outcome. A word
is final when the correction stream has decided it (OK, FAILED, or FAILED
with path bypass), or an engine or the test-pattern decoder has reported it.
Whether a word in decoding at the flush is final at that cycle depends on
timing, so such a word completes either with its normal outcome or ABORTED,
and both are correct. A word that would escalate is never final before its
engine or the test-pattern decoder reports.

An ABORTED record has PATH none, FLAGS 0, CORRECTED 0, LIST 0 and PASSES 0,
with its own SEQ, TAG, CW, PROFILE, COPIES and K. Its data slot may or may not
have been written, and its content is undefined. A data write of the word
answered other than OKAY still makes it FAILED with the bus-error flag and
its path as reached. Each ABORTED record answered OKAY counts in
``WORDS_ABORTED`` and ``FLUSH_WORDS``.

A halted output restarts at the start of a flush and issues the record that
failed again first, then the records after it, which it issues again if they
had been issued before the halt. When the frame buffer and every slot are
empty, no frame is open, and ``PROD_IDX`` has reached the next sequence
number, the flush ends: ``IRQ_STATUS.FLUSH_DONE`` is set, and from the next
cycle ``CTRL.FLUSH`` and ``STATUS.FLUSH_ACTIVE`` read 0 and the soft input
takes beats again (if ``CTRL.IN_EN`` is set). A flush with nothing in flight ends within 64
cycles. Writing 1 to ``CTRL.FLUSH`` during a flush has no effect, except
when a record write has failed again during the flush: the output has then
halted again, and the flush waits until a write of 1 to ``CTRL.FLUSH``
restarts the output, which issues that record again first. The flush does
not end until every record is answered OKAY. The flush completes its words
through the ring, so software keeps consuming records until it ends.

A word that is ABORTED by the flush and also poisoned in the output data
queue completes ABORTED. An ABORTED word whose data write fails completes
FAILED with the bus-error flag and the flags it had gathered, with path hard
if it had not reached an engine and soft if it had. Beats that arrive after
the flush has closed their frame are beats outside a frame, dropped and
counted in ``BEATS_DROPPED`` until the next SOF beat.

Encoder
-------

The encoder takes k message bytes on ``s_axis_enc`` and sends the n-byte
systematic codeword (the k message bytes, then the n - k parity bytes, the
remainders of m(x) x^(n-k) mod g(x), highest degree first) on ``m_axis_enc``
with ``tlast`` on byte n. It runs at one output byte per cycle with no gap
between codewords when both sides allow, and honours backpressure on both
sides. After the last byte of a message the input takes no byte for n - k
cycles while the parity is produced, so a codeword costs n cycles of the
input as well.

* The profile in ``s_axis_enc_tuser`` is sampled on the first byte of a
  message, and the encoder takes a snapshot of the compiled profile then. A
  rewrite or recommit never changes a codeword already started.
* If that profile is being compiled, the first byte is held (``tready`` low)
  until the compile ends.
* If the profile is not valid, the message is dropped up to and including its
  ``tlast`` byte, ``ENC_INVALID`` counts it and ``IRQ_STATUS.DROP`` is set.
* ``tlast`` before byte k ends the message early. The missing message bytes
  are sent as zeros and the codeword is completed, so every output is a
  codeword. ``ENC_LENGTH_ERRORS`` counts it.
* A message without ``tlast`` on byte k is closed there. The codeword is
  completed, and the following bytes up to and including the next ``tlast``
  are dropped. ``ENC_LENGTH_ERRORS`` counts it.
* ``s_axis_enc_tready`` is low while ``CTRL.ENC_EN`` is 0.

Profiles
--------

The block holds 16 profiles. Software writes a profile's fields and then
commits it by writing its index to ``PROFILE_COMMIT``. The profile compiler
checks the fields, in the order of the table below, and either derives the
profile's constants (field reduction constants, alpha^FCR, the roots
alpha^(FCR+i) and the generator polynomial) or rejects it. While it works the
profile is compiling, and then it is valid or invalid. A rejected profile is
invalid until a later commit succeeds. A compile takes at most 300 cycles.

.. list-table:: Compile rules, checked in this order
   :header-rows: 1

   * - reason code
     - rule
   * - 1
     - 2 <= N (a code needs at least one parity pair)
   * - 2
     - N - K is even
   * - 3
     - 2 <= N - K <= 32 and K < N
   * - 4
     - K >= 1
   * - 5
     - 1 <= DEPTH <= 8
   * - 6
     - x^8 + POLY is primitive (POLY bit 0 set, and x has order 255)
   * - 7
     - MAX_LIST <= 4
   * - 8
     - ERASE_MAX <= N - K - 2
   * - 9
     - TP_ETA <= 4, and TP_ETA <= N - ERASE_MAX when ERASE_EN is set,
       TP_ETA <= N otherwise

Reason 0 means the last commit succeeded. N is an 8-bit field, so N <= 255
always holds. ``PEXT`` adds no rule: every value of EXT_EN and BETA is legal,
and a commit copies them into the compiled profile with the other fields, so
a frame snapshots them at SOF like the code parameters. ``PERASE`` adds rule
8, which is checked whatever ERASE_EN is, and a commit copies ERASE_EN and
ERASE_MAX in the same way. A frame of a profile recommitted with another
ERASE_MAX keeps the limit of its own snapshot.
``PTP`` adds rule 9, and a commit copies TP_ETA into the compiled profile
in the same way. For example, RS(3,1) takes TP_ETA 3 but not 4, and RS(33,1)
with ERASE_EN and ERASE_MAX 30 takes TP_ETA 3 at most.

Register map
------------

Every register is 32 bits. Reserved bits read 0 and ignore writes. An access
to an address that is not in the map, a write with ``pstrb`` other than
4'b1111, and the specific cases named below answer with ``pslverr`` and change
nothing. Writes to read-only registers are ignored without an error. Every
access set up from the third cycle after ``rst_n`` rises completes in two
cycles (no wait states), and a read returns the register's value in the
cycle of its access phase.

.. list-table::
   :header-rows: 1

   * - address
     - name
     - access
     - reset
     - fields
   * - 0x000
     - ID
     - RO
     - 0x43520100
     - block identifier and version
   * - 0x004
     - CTRL
     - RW
     - 0
     - [0] IN_EN, [1] ENC_EN, [4] FLUSH (write 1 starts, reads 1 while
       flushing)
   * - 0x008
     - STATUS
     - RO
     - 0x8
     - [0] FLUSH_ACTIVE, [1] DMA_HALTED, [2] COMPILE_BUSY, [3] INPUT_IDLE (no
       frame open at the soft input)
   * - 0x00C
     - SCREEN_THR
     - RW
     - 0x18
     - [7:0] screen reliability threshold
   * - 0x010
     - WATCHDOG
     - RW
     - 0x4000
     - [23:0] cycles allowed per soft pass (0 aborts every pass)
   * - 0x014
     - COMB_TIMEOUT
     - RW
     - 0x10000
     - [23:0] combining residency limit in cycles, 0 for none
   * - 0x018
     - PROFILE_COMMIT
     - RW
     - 0
     - write: [3:0] profile to compile, ``pslverr`` while a compile is
       running. read: [3:0] last index committed, [8] BUSY
   * - 0x020
     - IRQ_STATUS
     - W1C
     - 0
     - [0] RECORD, [1] FAILED, [2] DROP, [3] PARITY, [4] DMA_ERROR, [5]
       COMPILE_DONE, [6] FLUSH_DONE
   * - 0x024
     - IRQ_ENABLE
     - RW
     - 0
     - same bits as IRQ_STATUS
   * - 0x028
     - IRQ_COAL_COUNT
     - RW
     - 1
     - [15:0] records per RECORD interrupt, 0 acts as 1
   * - 0x02C
     - IRQ_COAL_TIME
     - RW
     - 0
     - [23:0] cycles from the oldest unsignalled record to the RECORD
       interrupt, 0 for none
   * - 0x030
     - SLOT_BASE_LO
     - RW
     - 0
     - [31:8] data slot base address bits [31:8], [7:0] read 0
   * - 0x034
     - SLOT_BASE_HI
     - RW
     - 0
     - data slot base address bits [63:32]
   * - 0x038
     - RING_BASE_LO
     - RW
     - 0
     - [31:4] completion ring base address bits [31:4], [3:0] read 0
   * - 0x03C
     - RING_BASE_HI
     - RW
     - 0
     - completion ring base address bits [63:32]
   * - 0x040
     - RING_LOG2
     - RW
     - 6
     - [4:0] log2 of the ring size, 6 to 16, ``pslverr`` for other values
   * - 0x044
     - PROD_IDX
     - RO
     - 0
     - records answered OKAY
   * - 0x048
     - CONS_IDX
     - RW
     - 0
     - records consumed by software
   * - 0x04C
     - DMA_ERR_SEQ
     - RO
     - 0
     - sequence number of the record whose write failed
   * - 0x050
     - EXT_BASE_LO
     - RW
     - 0
     - [31:12] extrinsic region base address bits [31:12], [11:0] read 0 and
       ignore writes
   * - 0x054
     - EXT_BASE_HI
     - RW
     - 0
     - extrinsic region base address bits [63:32]
   * - 0x07C
     - STAT_CLEAR
     - WO
     - 
     - write 1 to bit 0 clears every statistics counter, reads 0
   * - 0x080 to 0x0F0
     - statistics
     - RO
     - 0
     - see below
   * - 0x400 + 0x20 p
     - PCODE p
     - RW
     - 0
     - [7:0] POLY, [15:8] FCR, [23:16] N, [31:24] K
   * - 0x404 + 0x20 p
     - PSOFT p
     - RW
     - 0
     - [3:0] DEPTH, [18:8] BUDGET, [22:20] MAX_LIST, [24] STOP_RULE (0 rule A,
       1 rule B), [25] OVERLOAD (0 stall, 1 bypass)
   * - 0x408 + 0x20 p
     - PSTATE p
     - RO
     - 0
     - [1:0] STATE (0 invalid, 1 valid, 2 compiling), [7:4] REJECT reason of
       the last commit
   * - 0x40C + 0x20 p
     - PEXT p
     - RW
     - 0
     - [0] EXT_EN (extrinsic output), [14:8] BETA
   * - 0x410 + 0x20 p
     - PERASE p
     - RW
     - 0
     - [0] ERASE_EN (erasure flags), [13:8] ERASE_MAX (0 to N - K - 2)
   * - 0x414 + 0x20 p
     - PTP p
     - RW
     - 0
     - [2:0] TP_ETA (test positions of the test-pattern fallback, 0 off)

Statistics counters are 32 bits and wrap. Each counts one event per cycle at
most.

.. list-table::
   :header-rows: 1

   * - address
     - name
     - counts
   * - 0x080
     - FRAMES_ACCEPTED
     - frames opened with a valid profile
   * - 0x084
     - FRAMES_INVALID
     - frames dropped for an invalid profile
   * - 0x088
     - FRAMES_SHORT
     - frames closed short
   * - 0x08C
     - FRAMES_LONG
     - frames closed long
   * - 0x090
     - BEATS_DROPPED
     - beats dropped outside a frame or after a long close
   * - 0x094
     - COPIES_LATE
     - late copies dropped
   * - 0x098
     - COPIES_DUPLICATE
     - duplicate copies dropped
   * - 0x09C
     - COPIES_MISMATCH
     - copies dropped for a profile mismatch
   * - 0x0A0
     - SLOTS_EVICTED
     - combining slots evicted
   * - 0x0A4
     - SLOTS_TIMEOUT
     - combining slots released by the timeout
   * - 0x0A8
     - WORDS_ENTERED
     - sequence numbers given
   * - 0x0AC
     - WORDS_OK
     - records written with STATUS OK
   * - 0x0B0
     - WORDS_FAILED
     - records written with STATUS FAILED
   * - 0x0B4
     - WORDS_ABORTED
     - records written with STATUS ABORTED
   * - 0x0B8
     - WORDS_ESCALATED
     - words handed to a soft engine
   * - 0x0BC
     - WORDS_SCREENED
     - words on which the screen fired
   * - 0x0C0
     - PARITY_ERRORS
     - memory reads that returned a parity error
   * - 0x0C4
     - WORDS_POISONED
     - words completed with the poisoned flag
   * - 0x0C8
     - FLUSH_WORDS
     - words completed ABORTED by a flush
   * - 0x0CC
     - ENC_LENGTH_ERRORS
     - encoder messages with a wrong length
   * - 0x0D0
     - ENC_INVALID
     - encoder messages dropped for an invalid profile
   * - 0x0D4
     - ERASED_SYMBOLS
     - erased symbols at word entry
   * - 0x0D8
     - WORDS_ERASED
     - words entered with at least one erased symbol
   * - 0x0DC
     - WORDS_ERASE_LIMIT
     - words entered with more erased symbols than ERASE_MAX
   * - 0x0E0
     - TP_TAKEN
     - words the test-pattern decoder took
   * - 0x0E4
     - TP_OK
     - words the test-pattern decoder released OK
   * - 0x0E8
     - TP_SCREENED
     - words whose test-pattern winner the screen refused
   * - 0x0EC
     - TP_FAILED
     - words the test-pattern decoder completed FAILED for another reason
   * - 0x0F0
     - TP_TURNED_AWAY
     - words that found the test-pattern queue full

Interrupts
----------

``IRQ_STATUS`` bits are set by their events and cleared by writing 1. A bit
that is set by an event in the same cycle as software clears it stays set.
``irq`` is high while any bit of ``IRQ_STATUS & IRQ_ENABLE`` is set.

RECORD is coalesced so that software is not interrupted once per word. The
block counts records whose write response is taken OKAY since the last
RECORD event. A RECORD event happens when that count reaches
``IRQ_COAL_COUNT`` (0 acts as 1), or when ``IRQ_COAL_TIME`` is not 0 and
``IRQ_COAL_TIME`` cycles have passed since the response of the oldest record
in the count, whichever comes first. Both in the same cycle make one event.
The event sets ``IRQ_STATUS.RECORD`` and empties the count. Timing is counted
from the rising edge at which ``bvalid`` and ``bready`` are both high for a
record's response: a record that completes the count makes ``IRQ_STATUS.RECORD``
read 1 and ``irq`` rise (when enabled) 4 cycles after that edge, and the time
rule does so ``IRQ_COAL_TIME`` + 4 cycles after the edge of the oldest
record counted. A write to either register is used from the cycle after its
APB access edge, except that a record answered on that edge or the edge
after it may be judged against either value (see Requests that meet). The
rules are checked every cycle, so a lowered value
that the pending count or age already meets sets ``IRQ_STATUS.RECORD`` and
raises ``irq`` 2 cycles after that edge. A record answered ``IRQ_COAL_TIME``
cycles after the oldest is counted in that event, and one answered a cycle
later opens the next count. A reset empties the count. With the
reset values (count 1, time 0) every record raises RECORD, as without
coalescing. FAILED and the other bits are not coalesced.

.. list-table::
   :header-rows: 1

   * - bit
     - name
     - set when
   * - 0
     - RECORD
     - records answered OKAY reach the coalescing count or time (below)
   * - 1
     - FAILED
     - a record with STATUS FAILED is answered OKAY
   * - 2
     - DROP
     - a frame, copy or encoder message is dropped
   * - 3
     - PARITY
     - a memory parity error is seen
   * - 4
     - DMA_ERROR
     - a record write fails and the output halts
   * - 5
     - COMPILE_DONE
     - a compile ends, valid or rejected
   * - 6
     - FLUSH_DONE
     - a flush ends

Memory parity errors
--------------------

Every memory word carries parity, and every read that returns a parity error
counts in ``PARITY_ERRORS`` and sets ``IRQ_STATUS.PARITY``. Reads of
different memories that return errors in the same cycle count one each. A
soft engine's units run for one more cycle after the read that restarts,
poisons or aborts a word, and their reads in that cycle are discarded and
not counted. What happens next
depends on the memory.

.. list-table::
   :header-rows: 1

   * - memory
     - first error on a word
     - second error on the same word
   * - frame buffer, combining slot
     - the address is read again once
     - the word is poisoned: FAILED, path hard (none if incomplete), flag
       poisoned, never escalated
   * - hard word buffer, or the retention store in the correction
       stream's second run of a word
     - the correction stream runs the word again from the retention store,
       rebuilding each symbol's hard decision, reliability and erasure mark
       from its LLR sums, and the word carries the retried flag and is
       decoded as usual
     - an error in that second run poisons the word: FAILED, path hard,
       flags poisoned and retried
   * - retention store or engine memory during a soft pass, or in the
       engine's parity check of its result before it sends it
     - the engine restarts the word once from the retention store, and the
       word carries the retried flag
     - FAILED, path soft, flags poisoned and retried
   * - Chien header store, read before the correction stream takes the
       word
     - the entry is read again once
     - the word is poisoned: FAILED, path hard, flag poisoned, never
       escalated
   * - output data queue or output extrinsic queue
     - the word is poisoned: FAILED, flag poisoned, path as reached
     -

A read that is retried and then succeeds leaves no flag except where the
table names retried. A word poisoned in the output data queue keeps in its
data slot the bytes its last write sent, and its LIST and PASSES are as
reached. A word poisoned before it would escalate is not
escalated, so its path is hard. The data slot of a poisoned word holds what
the path it reached writes for a FAILED word of that path (see the slot
contents above), computed from the data as read. A flipped parity bit alone
leaves the data intact.

A parity error while an engine sends a soft result to the output, which can
only come from a flip after the engine's check of those bytes, completes the
word FAILED with path soft and flag poisoned but not retried, with LIST,
PASSES and CORRECTED 0 and the k bytes that the engine sent, as read, in the
data slot.

For an extrinsic-enabled word every read that its extrinsic needs is under
these rules. In the correction stream the extrinsic needs no read beyond the
hard word buffer. The first parity error there runs the word again from the
retention store, and the second run sends only the data bytes and extrinsic
symbols that the first run had not sent, so no byte is written twice. On
the soft path the engine's check of a word it will release OK reads, for
every j < n, the symbol of every word in C and the LLR sums, which are
exactly the reads of its release stream. An error in the check restarts the
word or, on a retried word, poisons it, as in a pass. An error in the
release stream itself poisons the word as for its data (FAILED, path soft,
poisoned, not retried), and the stream still sends all k data bytes and n
extrinsic symbols as computed from the data as read.

Requests that meet
------------------

.. list-table::
   :header-rows: 1

   * - requests
     - outcome
   * - profile rewrite while frames of that profile are in flight
     - the fields change only the staging registers, frames in flight keep
       their snapshot
   * - recommit while frames or an encoder message use the profile
     - frames and messages already started keep their snapshot. New frames
       and messages wait at their first beat until the compile ends
   * - recommit with other values between two copies of one tag
     - the later copy has another snapshot and is dropped as a mismatch,
       and the slot goes on with copy 0's snapshot. A change of EXT_EN,
       BETA, ERASE_EN, ERASE_MAX or TP_ETA alone counts as another snapshot
       too
   * - commit while a compile runs
     - ``pslverr``, nothing changes
   * - APB access during a compile
     - served normally. Writes to the compiling profile's registers change
       only the staging values, which the next commit uses
   * - ``CONS_IDX`` written while the block writes
     - the block uses the new value for bursts issued from the fourth cycle
       after the APB write on. A burst already issued stays issued, so
       ``CONS_IDX`` must never move backwards
   * - ``SLOT_BASE``, ``RING_BASE`` or ``RING_LOG2`` written with words in
       flight
     - the new value applies to every burst issued from the fourth cycle
       after the APB write on. Software should change them only while the input is disabled,
       ``STATUS.INPUT_IDLE`` is set and ``PROD_IDX`` has equalled the words
       entered since reset for at least 32 cycles, so that no released frame
       is still waiting to enter decoding. That count is ``WORDS_ENTERED``
       plus the values it held at each ``STAT_CLEAR``
   * - flush during traffic
     - as described under Flush
   * - ``IRQ_STATUS`` clear in the same cycle as a new event of that bit
     - the bit stays set
   * - ``STAT_CLEAR`` in the same cycle as an event
     - the counter reads 0 afterwards. An event from a transfer at the
       ports is counted on the edge after that transfer (the second edge
       after a record's response, and the edge after the close of a frame
       whose close waits), and a clear whose access phase ends on that edge
       clears it
   * - two data writes for one slot
     - the later write is always the later burst on the bus, so memory holds
       the later data once both are answered
   * - two extrinsic writes for one slot (hard path, then a soft engine)
     - as for data: every chunk of the later write is a later burst than
       every chunk of the earlier one
   * - ``EXT_BASE`` written with words in flight
     - as for ``SLOT_BASE``
   * - a data burst and an extrinsic burst both ready to issue
     - the data burst is issued first (see Extrinsic output)
   * - ``SCREEN_THR`` or ``WATCHDOG`` written while words are in decoding
     - any of those words may see the new value, and every word that
       enters decoding after the write sees it
   * - ``IRQ_COAL_COUNT`` or ``IRQ_COAL_TIME`` written on the edge of a
       record's response or the edge after it
     - that record may be judged against the old or the new value, and
       both are correct
