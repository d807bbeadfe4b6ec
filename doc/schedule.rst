=========================================
Euphonia-OTN Schedule Engine Algorithm
=========================================

1 Design
========

The schedule engine turns the real demand R into the rows of the shadow
calendar. R[i][j] is the number of data slots per frame that input i reserves
toward output j. The engine runs four steps in a fixed order: it checks the
demand, stuffs it to exact line sums, decomposes the stuffed matrix into
weighted permutations, and the slot spreader writes every permutation into
calendar rows. Every permutation weight is a power of two and the weights
fall along the stream, so each permutation of weight 2^b starts at a multiple
of 2^b in the spread index and lands on slots spaced exactly 1,024 / 2^b
apart. Every choice inside these steps is fixed below, so the RTL and the
reference model produce the same permutation stream and the same calendar bit
for bit.

Rows of a matrix are inputs and columns are outputs throughout. C denotes the
number of data slots per frame, F the number of slots per frame and N the
number of ports. The sizes are given in the following table.

=============================== ============ ==========
Quantity                        Production   Proof
=============================== ============ ==========
Ports N                         32           4
Slots per frame F               1,024        16
Control slot period             64           8
Data slots per frame C          1,008        14
Demand entry width              10 bits      10 bits
Top level T (2^T at most C)     9            3
Permutation bound (section 4.6) 592          10
=============================== ============ ==========

The engine keeps four matrices. R is the demand as written by software, D is
the stuffed matrix, D' is the part of D not yet given to a permutation, and R'
is the part of R not yet reserved in a calendar row.

2 Demand Check
==============

The engine forms the sum of every row and every column of R. It examines the
row sums first, from row 0 to row N - 1, and then the column sums, from column
0 to column N - 1. The first sum above C stops the engine with a demand error,
and no later step runs, so both calendar banks keep their contents. A demand
that has an offending row and an offending column reports the row.

The offending line is reported as a 6-bit error index, encoded as in the
following table.

=================== ============= ===============
Offending line      Index bit 5   Index bits 4:0
=================== ============= ===============
Row i               0             i
Column j            1             j
=================== ============= ===============

Row 17 is therefore reported as 17 and column 22 as 54. An entry above 1,008
always makes its row sum too large, so no separate entry check exists.

3 Stuffing
==========

The row deficit of row i is C minus the sum of row i of R, and the column
deficit of column j is C minus the sum of column j. Both are at least zero
after the check, and the row deficits and the column deficits have the same
total.

The engine visits the pairs in row-major order, row 0 first and column 0 first
within a row. At pair (i, j) it computes f = min(row deficit i, column deficit
j), sets D[i][j] = R[i][j] + f, and subtracts f from both deficits. This is the
north-west corner rule. Every deficit is zero after the last pair, so every
row and every column of D sums to exactly C. At most 2N - 1 pairs receive a
non-zero f. Visiting the pairs column by column gives the same D.

The following 3 x 3 example with C = 10 shows the order. R has R[0][0] = 4 and
R[1][2] = 5 and is zero elsewhere, which gives row deficits 6, 5, 10 and
column deficits 6, 10, 5.

======= ======= ======= =======
D       Col 0   Col 1   Col 2
======= ======= ======= =======
Row 0   10      0       0
Row 1   0       5       5
Row 2   0       5       5
======= ======= ======= =======

The decomposition starts with D' = D and R' = R.

4 Decomposition
===============

4.1 State
---------

Every pair (i, j) with R[i][j] above zero has a block level t[i][j], the
largest t with 2^t at most R[i][j]. A pair with R[i][j] = 0 has no block
level. The pair is settled once it has been placed in a permutation of level
t[i][j] or higher.

The decomposition runs through the levels b = T, T - 1, down to 0, and every
permutation formed at level b has weight 2^b. The engine holds the following
N x N bitsets and registers.

================ ============================================================
State            Content
================ ============================================================
Support S        Bit (i, j) set while D'[i][j] is at least 2^b
Wanted W         Bit (i, j) set while t[i][j] is at least b and the pair is
                 not settled
Settled          Bit (i, j) set once the pair is settled
Matching         Matched column m(i) of every matched row, matched row of
                 every matched column, and the set of free columns
================ ============================================================

Every matched pair is in S. For every matched row the engine also holds
D', R' and t of its matched pair.

4.2 Order of Work
-----------------

The decomposition starts at level T with an empty matching, and S and W are
formed for that level. It produces permutations until the weights given out
add up to C. For each permutation the engine searches from every free row,
from row 0 to row N - 1, as in section 4.3, and every search sees the
matching left by the one before it.

A search that finds no free column ends the level. The level drops by one, S
and W are formed again for the new level, and the search from the same row is
repeated. The matching is kept across the level change, since a pair with D'
of at least 2^(b+1) stays in S at level b. A search that fails at level 0
stops the engine with an internal error and reports the row as the error
index.

Once every row is matched the matching is a permutation P, where P[j] is the
input matched to output j, and it is emitted with weight w = 2^b (section
4.5).

4.3 Augmenting Path Search
--------------------------

The search from free row u is a breadth-first search in layers over S that
also carries a cost for every column it reaches. The cost of a path is the
number of wanted pairs it takes out of the matching minus the number of
wanted pairs it puts in.

Layer 0 holds the frontier F0 = {u}, and the set V of visited columns starts
empty. Layer k (from 1 on) is formed as follows.

1. The reached columns are the OR of the S rows of every row in F(k-1). The
   new columns N(k) are the reached columns that are not in V. If N(k) is
   empty, the search fails.
2. N(k) is added to V.
3. Every row r of F(k-1) has a base cost. The base of u is 0. The base of a
   matched row r is cost(m(r)) + W[r][m(r)], because moving r off its column
   takes that pair out of the matching.
4. Row r offers column c the key base(r) - W[r][c] when S[r][c] is set.
   Every column c of N(k) takes the smallest key offered to it as cost(c),
   and the row that offered it as its parent p(c). Equal keys go to the lower
   row.
5. If N(k) holds a free column, the free column of N(k) with the smallest
   cost is the end column e, equal costs going to the lower column, and the
   search ends at layer k.
6. Otherwise every column of N(k) is matched, and the rows matched to them
   form frontier F(k).

Only u belongs to F0, and every later frontier holds matched rows only, so
each row appears in at most one frontier. Each layer adds at least one column
to V, so a search ends within N layers. A search fails only when S has no
perfect matching, because the difference between the matching and a perfect
matching of S would contain an augmenting path from u.

4.4 Walk-back
-------------

The path is walked back from e using the matching as it stood when the
search ended. The parent p = p(c) of the current column c is matched to c.
If p is u the walk ends, and otherwise the old column m(p) of p becomes the
current column. The end column leaves the set of free columns, and every
other column on the path changes rows.

4.5 Weight, Reserved Counts and Update
--------------------------------------

The weight of permutation P is w = 2^b, and every pair (P[j], j) has D' of
at least w because it is in S. The reserved count of output j is r[j] =
min(w, R'[P[j]][j]).

For every output j, with i = P[j], the engine subtracts w from D'[i][j] and
r[j] from R'[i][j]. If t[i][j] is at most b, the pair becomes settled and its
W bit is cleared. If D'[i][j] is now below w, the pair leaves S and the
matching, so its row and its column become free. The next permutation starts
from the matching that remains, so a pair that stays matched takes
consecutive blocks of 2^b spread indices.

R' never exceeds D' for any pair, so R' of a pair reaches zero no later than
its D'.

4.6 Termination and Bounds
--------------------------

Every row and every column of D' sums to the same remaining total L. At level
0, S holds every pair with D' above zero and has a perfect matching, so the
internal error cannot occur after a correct stuffing. The decomposition ends
when the weights add up to C, and D' and R' are then all zero.

A level b of at least 1 ends only when S has no perfect matching, so by
Hall's condition some k rows have all their S bits in k - 1 columns (fewer
columns only tighten the bound). Each of these rows holds less than 2^b in
each of its other N + 1 - k entries, so the k rows place at least
k (L - (N + 1 - k)(2^b - 1)) into columns that hold (k - 1) L in all. L is
therefore at most L(b) = min(C, H (2^b - 1)) when level b ends, where H is
the largest k (N + 1 - k), 272 at production size and 6 at proof size. With
x(b) the total left when level b ends, x(b) is at most L(b), x(0) = 0 and
x(T + 1) = C. Level b produces (x(b + 1) - x(b)) / 2^b permutations, so the
stream holds C / 2^T plus the sum of x(b) / 2^b over b from 1 to T. Taking
every x(b) at L(b) bounds the stream at 592 permutations at production size
(10 at proof size). Note that a single level can produce more than
(L(b + 1) - L(b)) / 2^b permutations, and only the sum is bounded.

The following properties hold for every permutation stream and are checked by
the reference model and the formal proofs.

* Every P is a permutation, and every pair (P[j], j) has D' of at least w
  when the permutation is formed.
* Every weight is a power of two, no weight exceeds the one before it, and
  the weights add up to C.
* The sum over permutations of w times P equals D.
* Every r[j] lies between 0 and w, and the sum of the reserved counts of every
  pair equals R.
* The number of permutations is at most the bound above.

4.7 Hardware Cost
-----------------

Every step above is a bounded operation on bitsets and registers, and no step
searches a RAM. The pairs are held in N column RAM banks of N entries, each
entry holding R, D' and R' of one pair, so a level start reads a whole row in
one cycle. The pair of every column is copied into a column register when the
walk-back gives the column a row, and all permutation arithmetic works on
these registers. A register is written back to its bank only when its column
takes another row, and a level start takes D' from the register in place of
the stale RAM entry. A column that takes back the row its register already
holds keeps the register and neither reads nor writes its bank, because the
bank entry is stale. START clears every register, so a run never uses a pair
left by the run before it.

The cycle cost of every step in the RTL is given in the following table, where
L is the latency of an N-input compare tree (ceil(log2(N) / 2), so 3 at
production size and 1 at proof size).

============== ================================================== ============
Step           Operation                                          Cycles
============== ================================================== ============
Level start    S and W formed one row a cycle from D', R and       N + 1
               Settled (a compare of every entry of the row
               against 2^b)
Search start   Lowest free row u picked, frontier set to u, V     1
               cleared, base(u) = 0
Search layer   Reached columns, N(k) and the tree leaves, then    L + 1
               the N column trees, then cost, parent, F(k) and
               the bases of F(k)
Failed layer   Reached columns with N(k) empty                    1
Search end     End-column tree over the free columns of N(k)      L
Walk step      Read p(c) and m(p), update two matching entries,   1
               write back and read one column bank
Permutation    Check that every row is matched, N reserved        3
               counts, then N subtractions, S, W, Settled and
               matching updates of the N pairs
Spread row     One shadow row write                               1
============== ================================================== ============

The smallest-key choice of section 4.3 is made by one compare tree per
column. Each row r holds its base as a biased value base(r) + N, which lies
between 0 and 2N and fits in 7 bits at production size, together with the
same value less one. Leaf r of the tree of column c is valid when r is in
F(k-1) and S[r][c] is set, and it carries the key base(r) + N - W[r][c],
taken from one of the two values by W[r][c]. A valid leaf compares below
every invalid one, the smaller key wins, and the lower row wins a tie. The
tree has log2(N) levels and a register after every second level and after
the last. The leaves are formed in the cycle that forms the reached columns,
ahead of the first two levels, which gives the L + 1 cycles of a layer. Its
output is written as p(c) for every column of N(k), and the cost is used
directly from the tree output. The end-column tree has the same form over
the columns, with leaf c valid when c is in N(k) and free and carrying
cost(c) + N, so the smaller cost and then the lower column win. It takes its
leaves from the column tree outputs in the layer that ends the search,
because the next frontier depends only on whether N(k) holds a free column.
The new bases are base(r) = cost(m(r)) + W[r][m(r)], an N-to-1 select of the
column tree outputs by m(r) for every row of F(k).

Within a level only the N matched pairs change D', R', S and W, so those bits
are updated in the permutation step and the full N x N form is needed only at
a level start. The cost, base and key values lie between -N and N.

The engine starts in the cycle of the START pulse, and the steps follow one
another without idle cycles. The first shadow row of a permutation is
presented in the cycle after its permutation step ends, which is the spread
row cost of the table, and waits only for its bank. Later rows of the stream
follow one per cycle when the permutation FIFO and the bank let them.

A pair leaves the matching at most once per level, because it cannot rejoin S
at that level once D' is below 2^b. A run therefore makes at most
N + N^2 (T + 1) searches that succeed and T that fail. A search costs at most
1 + N (L + 1) + L + N cycles, 164 at production size and 14 at proof size,
and a failed search costs less. The decomposition therefore takes at most
10,281 x 164 cycles plus 592 permutations, 10 level starts, the check and
stuffing passes (2 N^2 + 8) and the C shadow rows, which is 1,691,254 cycles
at production size and 1,098 at proof size when every shadow row is written
in one cycle. A shadow row write can also wait for its bank while the
crossbar, the credit scheduler or a register access holds it, at most seven
cycles, so the bound with every wait taken is 1,698,310 cycles at production
size and 1,196 at proof size. The spreader drains the
permutation FIFO while the engine searches, and the engine waits on the FIFO
only while the spreader writes rows, so the shadow rows add at most C to the
bound. The reference model counts the steps of every run and reports an
estimate (section 8.3) with the earlier costs of L + 2 cycles a layer, L + 2
a search start and end together, and L + 7 a permutation, which is never
below the cycles the RTL spends in these steps.

5 Spread Table
==============

The data slots are the slots s with s mod 64 not equal to 0. For n from 0 to
C - 1, SPREAD[n] = F - 1 - rev(n), where rev reverses the 10 index bits (4 at
proof size). A slot F - 1 - rev(n) is a control slot exactly when the top 6
bits of n are all ones, which is the case for n from C on, so the table maps
0 to C - 1 onto the data slots one to one.

An aligned block of 2^b spread indices (a start that is a multiple of 2^b)
lands on 2^b slots spaced exactly F / 2^b apart, and the largest aligned
blocks are the slots with the lowest bits set to 1. The first entries at
production size are given in the following table.

====== ====== ====== ====== ====== ====== ====== ====== ======
n      0      1      2      3      4      5      6      7
====== ====== ====== ====== ====== ====== ====== ====== ======
SPREAD 1023   511    767    255    895    383    639    127
====== ====== ====== ====== ====== ====== ====== ====== ======

At the proof size the same rule over the 14 data slots of a 16-slot frame with
a control slot every 8 gives the following table.

====== === === === === === === === === === === === === === ===
n      0   1   2   3   4   5   6   7   8   9   10  11  12  13
====== === === === === === === === === === === === === === ===
SPREAD 15  7   11  3   13  5   9   1   14  6   10  2   12  4
====== === === === === === === === === === === === === === ===

Both tables are held as constants in the package ``eo_spread_pkg``, which is
generated by ``dv/model/eo_gen_spread.py``.

6 Slot Spreader
===============

The spreader keeps the cumulative index n, which is zero at the start of a run
and is the sum of the weights of the permutations already spread. Permutation
P with weight w and reserved counts r is written to the shadow rows
SPREAD[n + t] for t from 0 to w - 1, and n then grows by w. The weights fall
and are powers of two, so n is a multiple of w whenever a permutation starts.

In row SPREAD[n + t] the entry of output j holds the input select P[j], and
its reserved bit is set when t is below r[j]. Output j is therefore reserved
in the first r[j] rows of the permutation, and an output that is not reserved
still carries the select of the permutation with the reserved bit clear.

The weights add up to C, so every data row is written exactly once per run.
Control rows (slot mod 64 equal to 0) are never written by the spreader, and
the calendar store masks them to unreserved when it reads them.

A START or an abort flushes the spreader, which clears n and takes no further
permutation. A row already presented to the calendar store when the flush
comes is still written, because a write must not be withdrawn while it waits
for its bank, but that row never counts as the end of the run.

7 Reference Vectors
===================

The reference model ``dv/model/eo_schedule_model.py`` computes the stuffed
matrix, the permutation stream and the calendar, and writes the files that the
engine testbench reads. It takes the demand from a seed (the random full
demand of section 8.1), from a demand file, or from a named directed case, and
writes the files named by an output prefix. Its self-test checks the
invariants of section 4.6 and the spacing of settled pairs (section 8.2) on
hand-made cases.

.. code-block:: text

   python3 dv/model/eo_schedule_model.py --seed 7 --out build/engine/seed7
   python3 dv/model/eo_schedule_model.py --demand case.demand.hex --out build/engine/case
   python3 dv/model/eo_schedule_model.py --case full_port --out build/engine/full_port
   python3 dv/model/eo_schedule_model.py --seed 7 --out build/engine/seed7 --trace
   python3 dv/model/eo_schedule_model.py --selftest

With ``--trace`` the model also writes ``.trace.txt``, one line per search
(level, free row, end column, path cost and the pairs matched along the path,
or the failure that drops the level) and one line per permutation, to help
locate the first search in which the RTL departs from the model.

The directed cases are listed in the following table.

============== ==============================================================
Case           Demand
============== ==============================================================
zero           All zero, stuffed to 1,008 times the identity
single_perm    1,008 times one permutation, given out as that permutation
               six times with weights 512, 256, 128, 64, 32 and 16
full_port      Input 5 reserved to output 9 in all 1,008 slots beside sparse
               demand
row_over       Row 17 sums to 1,009 (error index 17)
column_over    Column 22 sums to 1,009 (error index 54)
============== ==============================================================

The files use upper-case hexadecimal and one line per record, as given in the
following table.

================ ===========================================================
File             Content
================ ===========================================================
``.demand.hex``  1,024 lines. Line 32 i + j holds R[i][j] as 3 digits. A
                 reader rejects values above 3FF.
``.cal.hex``     1,024 lines. Line s is row s as 64 digits, one byte per
                 output with output 31 leftmost. Each byte holds the reserved
                 bit in bit 7, zero in bits 6:5 and the input select in bits
                 4:0. Control rows are all zero.
``.perm.hex``    One line per permutation in stream order, 65 fields
                 separated by single spaces. The weight (3 digits), then the
                 32 selects P[j] (2 digits each, output 31 first), then the 32
                 reserved counts r[j] (3 digits each, output 31 first).
``.sum.txt``     Three lines, ``perm_count N``, ``status S`` and
                 ``error_index K`` in decimal. S is ``ok``,
                 ``demand_error`` or ``internal_error``.
``.steps.txt``   The exact step cycles of the run by the table of section
                 4.7 and the cycle in which each permutation step ends,
                 counted from the START pulse.
================ ===========================================================

K is the index of section 2 after a demand error, the free row of the failed
search after an internal error, and 0 after a run that completed. After a
demand error the permutation file is empty and no calendar file is written,
because the shadow keeps its contents.

``dv/model/eo_check_weights.py`` checks a vector set without the model's
code. It recomputes the stuffed matrix on its own and checks that the weights
are falling powers of two, that the weights times the permutations sum back
to it, that the reserved counts sum back to R, that the stream holds at most
592 permutations, and that the calendar reserves exactly R in data rows that
are all permutations.

8 Slot Spacing
==============

8.1 Random Full Demand
----------------------

A random full demand has every one of the 1,024 pairs above zero and every row
and column sum at most 1,008. The matrix for a seed is drawn in integer
arithmetic as follows, with floor division written //.

1. ``rng = numpy.random.default_rng(seed)``.
2. ``X = rng.integers(1, 1024, size=(32, 32), dtype=numpy.int64)``, which draws
   every weight from 1 to 1,023.
3. Each row is scaled to a share of 976 = 1,008 - 32. Y[i][j] = X[i][j] x 976
   // (sum of row i of X).
4. Each column whose sum exceeds 976 is scaled down. With c[j] = max(sum of
   column j of Y, 976), R[i][j] = 1 + Y[i][j] x 976 // c[j].

Every row and column of R then sums to at most 32 + 976 = 1,008. Over seeds 1
to 200 the matrices load the element to between 93 % and 96 % (94 % on
average), with entries from 1 to 91.

8.2 Gap Measure
---------------

A connection is a pair with R[i][j] = k above zero. Its slots are the k rows
of the calendar in which output j is reserved with select i. The gaps are the
differences between consecutive slots, in frame slots, with the gap from the
last slot to the first slot of the next frame included (1,024 minus the last
plus the first). A connection misses when its largest gap is above 2 x 1,008 /
k. A connection with k = 1 has one gap of 1,024 and never misses.

A settled pair with k up to 126 never misses. Its first permutation in the
stream has a level of at least t, so its first min(2^level, k) reserved rows
begin with an aligned block of 2^t spread indices, whose slots are 1,024 / 2^t
apart, and 1,024 / 2^t is at most 2 x 1,008 / k for k up to 126. Every miss
therefore comes from a pair that was never settled.

8.3 Measured Results
--------------------

``dv/model/eo_spacing_run.py`` (``make spacing``) draws seeds 1 to 200, runs
the model, and prints every miss (seed, input, output, k, largest gap,
limit), the misses per input, the permutation count and cycle estimate of
every matrix, and the share of connections without a miss. It exits with a
failure below 95 % or above 994 permutations. ``make model-test`` runs the
same check and prints only the summary.

The specified algorithm gives the results in the following table, from
``make spacing`` over seeds 1 to 200.

================================================ ==========================
Figure                                           Result
================================================ ==========================
Connections without a miss                       202,121 of 204,800
                                                 (98.692 %)
Permutations per matrix                          109 to 118
Decomposition cycle estimate (section 4.7 costs) 33,665 to 35,861
================================================ ==========================

The 2,679 misses fall on connections of 4 to 91 slots, 1,834 of them between
34 and 47 slots, which ask for a block of 32 that their row or column could
not give at level 5.

Two earlier designs kept the golden-ratio spread table (rank of n x
2,654,435,769 mod 2^32) and a decomposition whose weight was the least D' of
the matching. Their results over seeds 1 to 200 are given in the following
table, beside the specified design. The second row was measured with a
modified copy of the model that is not kept in the tree.

=========================================================== ============ =============
Design                                                      Without miss Permutations
=========================================================== ============ =============
Least-D' weights, first free column, walk-back by shorter   92.348 %     584 to 636
piece of the moved pair
Least-D' weights, cheapest path over all layers with the    93.185 %     599 to 648
shorter piece as a share of k as the cost of a move
Power-of-two levels, cheapest path in wanted pairs (this    98.692 %     109 to 118
specification)
=========================================================== ============ =============

With the golden-ratio table a connection that occupies one run of spread
indices never misses, but every pair that leaves the matching forces at
least one matched pair off its column. A connection split into two runs
missed in 9 % of cases, three runs in 38 %. Power-of-two levels with aligned
blocks remove the dependence on runs.

Variants of the specified algorithm, each differing from it in one rule, were
measured with modified copies of the model and are given in the following
table.

=================================================================== ========== ============
Variant                                                             Seeds      Without miss
=================================================================== ========== ============
Specified                                                           1 to 200   98.692 %
Search continued past the first free layer, longer path taken       1 to 200   98.706 %
only when cheaper
Specified                                                           1 to 20    98.721 %
Matching emptied at every level change                              1 to 20    98.286 %
Matching emptied at every permutation                               1 to 20    96.821 %
=================================================================== ========== ============

The longer search gains 0.014 points for more search layers and logic, so it
is not used.
