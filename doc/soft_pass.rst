Soft pass
=========

The soft engine (``cbt_soft_engine``) takes a word that the hard decoder
escalated and runs algebraic soft-decision list decoding on it in passes of
list size L = 1, 2, ... up to the profile maximum. Every pass assigns
multiplicities, interpolates over the re-encoded and transformed points,
factorizes the result, rebuilds the candidate codewords and picks the most
reliable one. The stopping rule then either releases that word or starts the
next pass. This page fixes every number, order, rounding and tie in that
chain, because the RTL must match the Python model (``dv/model/soft_pass.py``)
word for word. Where the page gives a rule, the model implements exactly that
rule.

The algorithms follow the thesis "Adaptive and iterative list decoding of
Reed-Solomon codes": the reliability matrix, greedy multiplicity assignment and
product reliability of section 2.5, the Groebner basis interpolation of section
2.6, the adaptive list decoder of section 3.2 and the modified one of section
3.3. The re-encoding, the coordinate transform, the capacity bound and all fixed
point choices are ours. Where this page departs from the thesis, this page
holds.

All field arithmetic is exact, so any algebraically equal way of computing a
field value gives the same bits. Only the integer fixed point, the orders and
the tie-breaks can make two implementations differ, and these are the rules
that need the closest reading.


Interface of a word
-------------------

The engine receives the following from the escalation request and the
retention store.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - input
     - content
   * - LLR sums
     - n x 8 signed 8-bit values (-128 to 127), the combined bit LLRs of every
       symbol in stream order
   * - profile
     - field polynomial, fcr, n, k, cost budget B (0 to 2,047), maximum list
       size (1 to 4), stopping rule A or B
   * - hard syndromes
     - S_i = r(alpha^(fcr+i)) for i < n - k, where r is the hard-decision word
   * - erasures
     - ERASE_EN of the profile and the word's erasure count f (0 to
       ERASE_MAX), see Erasures in ``interface.rst``

It returns the following per word.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - result
     - content
   * - status
     - OK or FAILED
   * - word
     - n symbols in stream order (the hard decisions when FAILED)
   * - list size
     - L of the last pass considered, reused passes included
   * - passes
     - passes actually computed (reused passes are not counted)
   * - corrected
     - number of symbols where the released word differs from the hard
       decisions (0 when FAILED)


Positions and the code
----------------------

Symbol s (s = 0 is streamed first) is the coefficient of x^d with
d = n - 1 - s. We call s the stream index and d the degree of the position.
The code is the length-255 cyclic code with generator
g(x) = prod_{i<n-k} (x - alpha^(fcr+i)), alpha = x in the field of the profile,
with the 255 - n highest coefficients held at zero. Position s has the
evaluation point x_s = alpha^d.

The same code is a generalized RS code. Every codeword is
c_s = w_s f(x_s) for a polynomial f of degree below k, with the column factor

.. code-block:: text

   w_s = 1 / ( alpha^(d fcr) * prod_{e != s, e < n} (x_s - x_e) )

For n = 255 this collapses to w_s = alpha^(d (1 - fcr)), and a shortened code
keeps the product over its own n points. The engine never computes w_s
directly, because after re-encoding only quotients of the column factors
appear, and those are short products over the n - k other positions (see
Re-encoding).


LLR scale
---------

One LSB of an input LLR is 0.5 nat, so LLR = ln(P(bit = 0)/P(bit = 1)) = 0.5 q
for the integer q on the port. A 6-bit input saturates at 15.5 nat, and four
combined copies fit in the 8-bit sum. A test generator for BPSK over AWGN
(bit 0 sent as +1, noise variance sigma^2) uses

.. code-block:: text

   q = clip( sign(u) * floor(|u| + 1/2), -32, 31 ),   u = (2 y / sigma^2) / 0.5

where y is the received sample. The hard decision of a bit is 1 when its LLR
sum is negative and 0 otherwise, so a zero LLR decides 0. Bit b of a symbol
value is bit b of the LLR octet (LSB is bit 0).


Reliabilities and candidates
----------------------------

All reliabilities are kept as penalties, which are minus the log reliability in
units of 1/32 nat (1/16 LSB), so a smaller penalty is more reliable. For
position s with LLR sums q_b, the magnitude is a_b = ``|q_b|`` (0 to 128) and the
hard decision h_s is the sign pattern.

The metric of a symbol value v is the sum of a_b over the bits where v differs
from h_s. The four candidates of a position are the hard decision (rank 0) and
the three other values with the smallest metric (ranks 1 to 3), ordered by
metric and then by symbol value, lower first. The hard decision is rank 0 even
when another value also has metric 0 (a zero LLR). The runners-up always lie
among the values that flip only bits whose magnitude is at most the third
smallest magnitude of the position, which keeps the search small.

The normalizer of the position is

.. code-block:: text

   N_s = sum_b T(a_b),   T(a) = floor( 32 ln(1 + e^(-a/2)) + 1/2 )

T is 0 for a >= 9. Its nonzero entries are:

.. list-table::
   :header-rows: 1

   * - a
     - 0
     - 1
     - 2
     - 3
     - 4
     - 5
     - 6
     - 7
     - 8
   * - T(a)
     - 22
     - 15
     - 10
     - 6
     - 4
     - 3
     - 2
     - 1
     - 1

The penalty of candidate c is P_{s,c} = 16 metric_c + N_s, so the log
reliability ln pi_{s,c} of the thesis is -P_{s,c}/32 nat. The normalizer is the
exact log of the bit probabilities of the hard decision, and the metric adds
the exact log ratio of every flipped bit.

Example. A position with LLR sums (bit 0 first) 20, -3, 1, -7, 31, 0, -12, 5
has the hard decision 0x4A (bits 1, 3 and 6). Flipping bit 5 costs 0, flipping
bit 2 costs 1, and flipping both also costs 1. The candidates are 0x4A, 0x6A,
0x4E and 0x6E, with metrics 0, 0, 1 and 1. The two values of metric 1 are
ordered by value. The normalizer is T(3) + T(1) + T(7) + T(0) + T(5) =
6 + 15 + 1 + 22 + 3 = 47, and the penalties are 47, 47, 63 and 63.


Sort and the re-encoding set
----------------------------

Positions are sorted by N_s, which is the penalty of their hard decision,
ascending, and ties keep stream order. N_s is at most 8 x 22 = 176, so the
counting sort uses an 8-bit key and 256 bins. The sort rank of a position is
its place in this order. R, the re-encoding set, is the first k positions of
the order, and the other n - k positions are called the open positions. The
open set is the erasure set of the re-encoding.


Multiplicity assignment
-----------------------

The pass budget is

.. code-block:: text

   C_L = min(B, (k - 1)(L + 1)(L + 2)/2 - 1)      (C_L = B when k = 1)

The cost of a multiplicity matrix is the sum of m(m + 1)/2 over its entries.
Only the hard decision of an R position can have a multiplicity, while all four
candidates of an open position can.

When C_L >= k, every R position first gets multiplicity 1 on its hard decision
and the cost starts at k. Without this step a faded word leaves m_R = 0, and a
list-size-1 pass at RS(255,223) and cost 256 would need 256 constraints
instead of about 33. When C_L < k the assignment starts from zero.

The greedy then repeats one step. Every entry has the key

.. code-block:: text

   key = P_{s,c} + G(m),   G(m) = floor( 32 ln(m + 1) + 1/2 ),   m = 0 to 63

where m is the current multiplicity of the entry. This is the pi/(m + 1) rule
of the thesis (section 2.5) in the log domain, and the smallest key is the
largest pi/(m + 1). The G table is:

.. code-block:: text

   m    0   1   2   3   4   5   6   7   8   9  10  11  12  13  14  15
   G    0  22  35  44  52  57  62  67  70  74  77  80  82  84  87  89
   m   16  17  18  19  20  21  22  23  24  25  26  27  28  29  30  31
   G   91  92  94  96  97  99 100 102 103 104 105 107 108 109 110 111
   m   32  33  34  35  36  37  38  39  40  41  42  43  44  45  46  47
   G  112 113 114 115 116 116 117 118 119 120 120 121 122 123 123 124
   m   48  49  50  51  52  53  54  55  56  57  58  59  60  61  62  63
   G  125 125 126 126 127 128 128 129 129 130 130 131 132 132 133 133

The entries compared in a step are:

* one R frontier entry per multiplicity level h present on R, namely the
  R position of lowest sort rank among those whose multiplicity is h, with key
  N_s + G(h);
* the four candidates of every open position, with key P_{s,c} + G(m_{s,c}).

Because R is sorted by N_s, the multiplicities on R never increase along the
sort order, so the frontier entry of a level is always the best R entry of that
level. The smallest key wins. On equal keys an R frontier entry wins over an
open entry, a lower level wins among frontier entries, and among open entries
the lower sort rank wins, then the lower candidate rank.

Taking an entry of multiplicity m raises it to m + 1 and adds m + 1 to the
cost. Before it is taken, the step computes the new cost, the new m_R (the
smallest multiplicity on R, which is that of the last R position in sort
order) and the new constraint count K (next section). The assignment ends
without taking the entry if the new cost exceeds C_L or if the new K fails the
capacity test. The first refusal ends the loop, so no smaller entry is tried
after it. The greedy does not depend on L except through C_L and the capacity
test. All keys fit in 15 bits (at most 16 x 1,024 + 176 + 133 = 16,693), and a
multiplicity never exceeds 63 because 64 x 65/2 > 2,047.


Constraint count and capacity
-----------------------------

With m_R the smallest multiplicity on R, interpolation runs with

.. code-block:: text

   K = cost - k m_R (m_R + 1)/2

constraints. The uniform part m_R of R drops out through the transform, and
every other unit of cost is one linear constraint.

The basis has one element g_j per z power j = 0 to L (see Interpolation). Its
initial (1, -1) weighted degree and the x-degree of its single initial
component are

.. list-table::
   :header-rows: 1

   * - element
     - initial element
     - weighted degree w_j
     - component degree b_j
   * - j <= m_R
     - z^j
     - -j
     - 0
   * - j > m_R
     - v(x)^(j - m_R) z^j
     - k (j - m_R) - j
     - k (j - m_R)

With w_min the smallest w_j, element j is instantiated when
w_j <= w_min + K. Each constraint raises the weighted degree of at most one
element by one, so an element above that limit could never end as the minimal
one.

Every element stores all its z components in one polynomial memory of 256
coefficients. Component j of any element is a polynomial multiple of the
initial component of element j, because every update is a linear combination
with polynomial factors and the initial basis is diagonal. So component j is
zero in every element when element j is not instantiated, and otherwise its
x-degree never exceeds b_j + K, because each of the at most K pivot steps
raises a degree by at most one. The memories use one layout for all elements,
with component j taking b_j + K + 1 coefficients. The capacity test is

.. code-block:: text

   sum over instantiated j of (b_j + K + 1) <= 256

The bound is reached in the worst case, where one element takes every pivot,
so it cannot be relaxed without a larger memory. For a fixed m_R the need
grows with K, since every term grows and new elements join as K reaches
their weighted degrees. A step of the greedy can raise m_R and so change the
b_j, which is why the assigner applies the test at every step.

.. list-table:: Resulting limits (largest K that passes, reached without a refusal)
   :header-rows: 1

   * - code
     - L
     - m_R
     - instantiated
     - K limit
     - cost at the limit
   * - RS(255,223)
     - 1 to 4
     - 1
     - g_0, g_1
     - 127
     - 350
   * - RS(255,223)
     - 2 to 4
     - 2
     - g_0, g_1, g_2
     - 84
     - 753
   * - RS(40,32)
     - 1
     - 1
     - g_0, g_1
     - 127
     - 159
   * - RS(40,32)
     - 2
     - 1
     - g_0, g_1, g_2
     - 73
     - 105
   * - RS(40,32)
     - 2
     - 2
     - g_0, g_1, g_2
     - 84
     - 180
   * - RS(40,32)
     - 3, 4
     - 1
     - g_0, g_1, g_2
     - 61
     - 93

At RS(255,223) the list-size-1 pass at cost 256 has K = 256 - 223 = 33, far
below the limit of 127, so the budget ends it. At budget 640 and L = 4 the
capacity ends the assignment at K = 127 (cost 350), or at K = 126 (cost 349)
when the refused step would have added two constraints at once. The table
gives the limit, not the point where every word stops. Reaching m_R = 2 there would
need cost 669. Element g_2 (w = 221) needs K >= 222 to be instantiated, so at
k = 223 the z-degree of every pass is at most 1, the passes at L = 2 to 4 have
the same assignment and basis as the pass at L = 1, and they are reused.


Re-encoding
-----------

psi is the codeword that equals the hard decisions on R. It is found by erasure
decoding with the hard syndromes and the open positions as erasures, using the
erasure locator Gamma(x) = prod_open (1 - x_e x), Omega = S(x) Gamma(x) mod
x^(n-k) and the value

.. code-block:: text

   psi_e = h_e + x_e^(1 - fcr) Omega(x_e^-1) / Gamma'(x_e^-1)

at every open position e, while psi_s = h_s on R. With v(x) = prod_R (x - x_l),
every candidate point of an open position e is moved to

.. code-block:: text

   y'_{e,c} = (cand_{e,c} + psi_e) * F_e,   F_e = alpha^(d_e fcr) prod_{open e' != e} (x_e - x_e')

F_e equals 1/(w_e v(x_e)), so the transform is the usual (y - psi_e)/v(x_e) of
the evaluation form, written without a division. R positions need their own
factor only for the rebuild:

.. code-block:: text

   F_l = alpha^(d_l fcr) prod_{open e} (x_l - x_e),   l in R

which equals 1/(w_l v'(x_l)). Both products run over the n - k open positions
only, so shortening adds no cost.


Interpolation
-------------

Interpolation looks for Q'(x, z) = sum_j q_j(x) z^j with z-degree at most L and
minimal (1, -1) weighted degree (max over terms of deg_x - j) that meets every
constraint. The initial basis is the set of instantiated elements in the table
above. For j > m_R the element is v^(j - m_R) z^j, because the original
polynomial must be divisible by the right power of v to satisfy the m_R part of
R.

Two kinds of constraint share one datapath.

* Point constraints. An open candidate point (x_e, y'_{e,c}) with multiplicity
  m gives the Hasse derivative conditions D_{r,s} Q'(x_e, y') = 0 for
  r + s < m, where

  .. code-block:: text

     D_{r,s} Q'(a, b) = sum_{i,j} C(i,r) C(j,s) q_{i,j} a^(i-r) b^(j-s)

  with binomials taken mod 2.
* Component constraints. An R position l with multiplicity m_l > m_R needs
  every component q_j with j < m_l to vanish at x_l to order m_l - m_R, and the
  condition on component j of order r is sum_i C(i,r) q_{i,j} x_l^(i-r) = 0.
  For j > m_R the orders below j - m_R already hold through the factor
  v^(j - m_R).

The count of both kinds, including those listed as left out below, is exactly
K. The engine issues them in this order:

1. positions by sort rank, so R positions come first;
2. within an open position, candidates by rank;
3. within a point, s = 0 upward and, for each s, r = 0 to m - 1 - s;
4. within an R position, j = 0 upward and, for each j, r from max(0, j - m_R)
   to m_l - m_R - 1.

This order issues D_{r-1,s} before D_{r,s} and order r - 1 before order r of a
component, so every intermediate solution set is closed under multiplication
by x. The engine leaves out conditions that are zero for every element: point
conditions with s above the highest instantiated j, and component conditions
on a component that is not instantiated or with j >= m_l. An RTL that issues
them anyway gets the same polynomials.

For each constraint the update is as follows (Koetter's algorithm, section 2.6
of the thesis, in the normalized form).

1. Compute the discrepancy Delta_j of every instantiated element.
2. If all are zero, nothing changes.
3. Otherwise the pivot p is the element with the smallest weighted degree
   among those with a nonzero discrepancy, ties to the lower index.
4. Every other element becomes g_j + (Delta_j / Delta_p) g_p, using g_p before
   its own update. Elements with a zero discrepancy are therefore unchanged.
5. The pivot becomes (x + x_a) g_p, with x_a the point of the constraint, and
   its weighted degree rises by one.

Each element keeps its leading z power j through every update, so its weighted
degree is a counter. After the last constraint the output is the element of
smallest weighted degree, ties to the lower index.


Factorization
-------------

A candidate codeword c = psi + (w_s f~(x_s)) with deg f~ < k appears in the
transformed problem as the rational root z(x) = f~(x)/v(x), which has no
polynomial part. With u = 1/x it is the power series
z(u) = z_1 u + z_2 u^2 + ..., so the factorizer works on the reversed
polynomial

.. code-block:: text

   Q_rev(u, z) = u^D Q'(1/u, z),   D = largest x-degree over the components of Q'

and runs Roth-Ruckenstein to the terms z_1 to z_{n-k}. Each node first divides
its polynomial by the largest power of u that divides it, then takes the
distinct roots gamma of P(0, z) and passes P(u, u z + gamma) to its children.
The root node follows only gamma = 0, because the constant term of the series
must be zero. A node at depth n - k yields one series per root. The number of
series never exceeds the z-degree of Q', so at most L, and a polynomial whose
P(0, z) has no roots at some node yields nothing below it. A repeated root
gives a single child, whose polynomial carries the multiplicity on.

The series are numbered in lexicographic order of (z_1, ..., z_{n-k}) as
unsigned 8-bit values, which is the order of a depth-first search that tries
roots in ascending value. That number is the order in which candidates are
found.


Candidate rebuild
-----------------

The series terms are the syndromes of the candidate's disagreement with psi on
R. Writing E for the R positions where the candidate differs from psi,

.. code-block:: text

   z(x) = sum_{l in E} a_l / (x - x_l),   z_{i+1} = sum_{l in E} a_l x_l^i

The rebuild solves these 2t values as syndromes with first root 0 and locators
x_l, using the same key-equation solver design as the hard decoder. The series
is kept only when a pattern of at most t nonzero values on R positions has
exactly these syndromes. In terms of the solver this holds when the locator
length is at most t, the locator degree equals that length, and the locator has
as many distinct roots among {x_l^-1 : l in R} as its degree. The values follow
from Forney's formula, a_l = x_l Omega(x_l^-1)/Lambda'(x_l^-1). An all-zero
series gives E empty and the candidate psi.

The inverse transform then gives the word

.. code-block:: text

   c_l = psi_l + a_l / F_l                                   l in E
   c_l = psi_l                                               other R positions
   c_e = psi_e + ( sum_{l in E} a_l / (x_e - x_l) ) / F_e    open positions

The word is a codeword by construction. The engine still computes its n - k
syndromes and drops it when any is nonzero. On a profile with ERASE_EN and
a word with f >= 1 erasures it also drops a word that differs from the hard
decisions in more than n - k - 2 - f positions whose LLR sums are not all
zero (the erasure guard of ``interface.rst``). Two series never give the same
word, because two different patterns of weight t or less have different
syndromes.


Selection
---------

The product reliability of a codeword is computed exactly from the LLR sums,
not from the four candidates:

.. code-block:: text

   M(c) = sum_s sum_b a_{s,b} [bit b of c_s != bit b of h_s]

M fits in 18 bits (at most 255 x 8 x 128). M is the log product reliability
of section 2.5 of the thesis up to a sign, a scale and a constant that is the
same for every codeword. The candidate with the smallest M wins, and a tie goes
to the candidate found first.


Stopping and release
--------------------

After the pass at list size L the stopping rule decides only whether to run
the pass at L + 1. With tau the smallest integer with tau^2 > (k - 1) n
(tau = 1 when k = 1):

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - rule
     - decision after the pass at L
   * - A
     - Raise L when the list is empty or the winner differs from the hard
       decisions in more than n - tau positions. Stop otherwise. On a
       profile with ERASE_EN, only positions whose LLR sums are not all zero
       are counted, and the bound is n' - tau' for n' = n - f, with tau' the
       smallest integer with tau'^2 > (k - 1) n'.
   * - B
     - Stop when this pass and the previous pass both have a winner and the two
       winners are the same word. Raise L otherwise, so the pass at L = 1 never
       stops.

The stopping rules look at the winner of the pass just run. The released word
is the best winner over all passes of the word so far, that is the smallest M
among the pass winners, and a tie goes to the earlier pass. When the rule
stops, or after the pass at the profile's maximum list size, that word is
released with status OK. If no pass has found a candidate, the word completes
FAILED with the hard decisions. We release the running best rather than the
last pass's winner, because a higher list size
runs under a different capacity and can lose a candidate that a lower one
found. At RS(40,32) the pass at L = 2 typically reaches m_R = 2 near cost
180, while the passes at L = 3 and 4 stop near cost 93 with m_R = 1. At RS(40,32), n - tau = 40 - 36 = 4 = t, so rule A
never stops early on a hard-decoder failure and always runs to the maximum
list size.

A pass whose assignment (every multiplicity) and instantiated element set are
both equal to those of the previous pass has the same constraints, basis and
polynomial, so the engine reuses the previous list and winner instead of
computing them again. The stopping rule is applied to the reused pass as to any
other. The list size in the result counts the reused pass, and the pass count
does not. Under rule B a reused pass with a winner always stops the word,
because its winner equals the previous one.


Fixed-point summary
-------------------

.. list-table::
   :header-rows: 1

   * - quantity
     - range
     - width
   * - LLR sum q
     - -128 to 127
     - 8, signed
   * - magnitude a
     - 0 to 128
     - 8
   * - metric of one symbol
     - 0 to 1,024
     - 11
   * - normalizer N (also the sort key)
     - 0 to 176
     - 8
   * - penalty P = 16 metric + N
     - 0 to 16,560
     - 15
   * - greedy key P + G(m)
     - 0 to 16,693
     - 15
   * - multiplicity m
     - 0 to 63
     - 6
   * - cost and C_L
     - 0 to 2,047
     - 11
   * - constraint count K
     - 0 to 255 (at most 127 once the capacity test passes with two or more elements)
     - 8
   * - weighted degree
     - -4 to 1,021
     - 11, signed
   * - product reliability M
     - 0 to 261,120
     - 18

Both tables are defined by their formulas with round half up, and no entry lies
within 0.002 of a rounding boundary, so double precision reproduces them.


Measured rescue
---------------

The figures below come from ``make rescue``, which runs
``dv/model/rescue_run.py`` with its defaults: 4,000 words, seed 2024,
RS(40,32) with field polynomial 0x11D and fcr 1, budget 640, rule A, Eb/N0
6.2 dB (rate 0.8), where the galois hard decoder fails on 2.2% of the words.
They are the model's figures. The block's own rescue run is the
``test_rescue_rs40_32`` test of ``make regress SUITE=top_soft`` on 480 words
(``make test`` runs the first 168 of them), and ``make rescue-block`` runs it
on the same 4,000 words. There the block
rescued 59 of the 87 hard failures at maximum list size 4 and 11 at list
size 1, with every record and data slot equal to the model's. The
requirement's target is that at least a third of the hard failures are
rescued, and it applies to the RTL, which must reproduce the model's words.

.. list-table::
   :header-rows: 1

   * - maximum list size
     - hard failures
     - rescued
     - released wrong
     - FAILED
     - passes run
     - passes reused
   * - 1
     - 87
     - 11 (12.6%)
     - 0
     - 76
     - 87
     - 0
   * - 4
     - 87
     - 59 (67.8%)
     - 0
     - 28
     - 261
     - 87

At list size 4 every word runs to L = 4 (rule A, see above), and the pass at
L = 4 is always a reuse of the pass at L = 3, because both stop at the same
capacity limit.


Known limits
------------

* The rebuild finds a candidate only when it differs from psi on at most t
  positions of R, because the series is cut at 2t terms.
* At k = 223 the capacity keeps the z-degree at 1, so list sizes 2 to 4 reuse
  the list-size-1 pass and cannot add candidates.
* The list-size-1 pass rescues 12.6% of the hard failures at RS(40,32), well
  below the target, because C_1 = 92 leaves 60 constraints after the R
  pre-assignment and the greedy spends most of them on R. The target is met
  only with list sizes above 1.
