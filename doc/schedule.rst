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
calendar rows. Every choice inside these steps is fixed below, so the RTL and
the reference model produce the same permutation stream and the same calendar
bit for bit.

Rows of a matrix are inputs and columns are outputs throughout. C denotes the
number of data slots per frame and N the number of ports. The sizes are given
in the following table.

=============================== ============ ==========
Quantity                        Production   Proof
=============================== ============ ==========
Ports N                         32           4
Slots per frame                 1,024        16
Control slot period             64           8
Data slots per frame C          1,008        14
Demand entry width              10 bits      10 bits
Permutation bound N^2 - N + 1   993          13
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

The support is an N x N bitset in which bit (i, j) is set while D'[i][j] is
above zero. The matching pairs some rows with some columns, one to one, and
every matched pair is in the support. A row or column outside the matching is
free. For every matched row the engine holds three values of its matched pair
(i, j): D'[i][j], R'[i][j] and R[i][j].

The matching is empty when the decomposition starts. The engine then produces
permutations until the weights given out add up to C. For each permutation it
augments every free row, from row 0 to row N - 1, forms the weight and the
reserved counts, emits the permutation, and updates D', R', the support and the
matching. Every augmentation sees the matching left by the one before it.

4.2 Augmenting path search
--------------------------

The search from free row u is a breadth-first search in levels over the
support. Level 0 holds the frontier F0 = {u}, and the set V of visited columns
starts empty. Level k (from 1 on) is formed as follows.

1. The reached columns are the OR of the support rows of every row in
   frontier F(k-1).
2. The new columns N(k) are the reached columns that are not in V. If N(k) is
   empty the engine stops with an internal error and reports u as the error
   index.
3. N(k) is added to V.
4. If N(k) holds a free column, the lowest-index free column of N(k) is the
   end column e and the search ends at level k.
5. Otherwise every column of N(k) is matched, and the rows matched to them
   form frontier F(k).

Only the free row u belongs to F0, and every later frontier holds matched rows
only, so each matched row appears in at most one frontier. The search ends
within N levels.

4.3 Walk-back
-------------

The path is walked back from the end column e, found at level k, using the
matching as it stood when the search ended. The parent of a column c found at
level m is chosen among the rows of F(m-1) whose support bit for c is set.
For m = 1 the only candidate is u. For m above 1 every candidate r is matched
to a column m(r), and the parent is the candidate with the smallest key
below, compared field by field.

1. The shorter piece, min(R[r][m(r)] - R'[r][m(r)], R'[r][m(r)]), which is the
   number of slots of that connection already placed or still to place,
   whichever is fewer.
2. D'[r][m(r)].
3. The row index r.

The parent p of column c is matched to c, and its old column m(p) is the next
column to walk back, at level m - 1. The walk ends when u is matched to a
column of N(1). The end column leaves the set of free columns, and every other
column on the path changes rows.

The key was first the least D' with ties to the lower row, and it was changed
to the shorter piece because that raised the connections without a miss in
the spacing run of section 8 from 89.991 % to 92.348 %, since moving the
candidate with the smallest share splits the fewest reserved slots away from
the main run of a connection. A pair whose real demand is used up (R' = 0) has
the smallest possible key of zero, so its move costs no spacing.

4.4 Weight and reserved counts
------------------------------

Once every row is matched the matching is a permutation P, where P[j] is the
input matched to output j. Its weight is w = min over j of D'[P[j]][j]. The
reserved count of output j is r[j] = min(w, R'[P[j]][j]).

4.5 Update
----------

For every output j the engine subtracts w from D'[P[j]][j] and r[j] from
R'[P[j]][j]. A pair whose D' reaches zero leaves the support and the matching,
so its row and its column become free. The next permutation starts from the
matching that remains.

R' never exceeds D' for any pair, so R' of a pair reaches zero no later than
its D'.

4.6 Termination and bound
-------------------------

Every row and every column of D' sums to the same remaining total, so a
perfect matching exists in the support and the search of section 4.2 always
finds a free column. The internal error therefore cannot occur after a
correct stuffing. The decomposition ends when the weights add up to C, and D'
and R' are then all zero.

Each permutation clears at least one support bit, and the last one clears N
bits at once, so at most N^2 - N + 1 permutations are produced (993 at
production size).

The following properties hold for every permutation stream and are checked by
the reference model and the formal proofs.

* Every P is a permutation, and every pair (P[j], j) is in the support when the
  permutation is formed.
* The weights add up to C, and the sum over permutations of w times P equals D.
* Every r[j] lies between 0 and w, and the sum of the reserved counts of every
  pair equals R.
* The number of permutations is at most N^2 - N + 1.

5 Spread Table
==============

The data slots are the slots s with s mod 64 not equal to 0, in ascending
order, so data slot index 0 is slot 1 and index 1,007 is slot 1,023. For n
from 0 to C - 1 the hash is h(n) = (n x 2,654,435,769) mod 2^32. The
multiplier is odd, so the C hashes are distinct, and rank(n) is the number of
hashes smaller than h(n).

SPREAD[n] is the data slot whose index is rank(n). This direction is used
because consecutive n then take consecutive points of the golden-ratio
sequence, so any run of k consecutive n lands on slots whose gaps take at most
three sizes close to C/k.

The first entries at production size are given in the following table.

====== ====== ====== ====== ====== ====== ====== ====== ======
n      0      1      2      3      4      5      6      7
====== ====== ====== ====== ====== ====== ====== ====== ======
SPREAD 1      633    242    875    484    93     726    335
====== ====== ====== ====== ====== ====== ====== ====== ======

At the proof size the same rule over the 14 data slots of a 16-slot frame with
a control slot every 8 gives the following table.

====== === === === === === === === === === === === === === ===
n      0   1   2   3   4   5   6   7   8   9   10  11  12  13
====== === === === === === === === === === === === === === ===
SPREAD 1   11  5   14  9   3   12  6   15  10  4   13  7   2
====== === === === === === === === === === === === === === ===

Both tables are held as constants in the package ``eo_spread_pkg``, which is
generated by ``dv/model/eo_gen_spread.py``.

6 Slot Spreader
===============

The spreader keeps the cumulative index n, which is zero at the start of a run
and is the sum of the weights of the permutations already spread. Permutation
P with weight w and reserved counts r is written to the shadow rows
SPREAD[n + t] for t from 0 to w - 1, and n then grows by w.

In row SPREAD[n + t] the entry of output j holds the input select P[j], and
its reserved bit is set when t is below r[j]. Output j is therefore reserved
in the first r[j] rows of the permutation, and an output that is not reserved
still carries the select of the permutation with the reserved bit clear.

The weights add up to C, so every data row is written exactly once per run.
Control rows (slot mod 64 equal to 0) are never written by the spreader, and
the calendar store masks them to unreserved when it reads them.

7 Reference Vectors
===================

The reference model ``dv/model/eo_schedule_model.py`` computes the stuffed
matrix, the permutation stream and the calendar, and writes the files that the
engine testbench reads. It takes the demand from a seed (the random full
demand of section 8.1), from a demand file, or from a named directed case, and
writes the files named by an output prefix. Its self-test checks the
invariants of section 4.6 on hand-made cases.

.. code-block:: text

   python3 dv/model/eo_schedule_model.py --seed 7 --out build/engine/seed7
   python3 dv/model/eo_schedule_model.py --demand case.demand.hex --out build/engine/case
   python3 dv/model/eo_schedule_model.py --case full_port --out build/engine/full_port
   python3 dv/model/eo_schedule_model.py --selftest

The directed cases are listed in the following table.

============== ==============================================================
Case           Demand
============== ==============================================================
zero           All zero, stuffed to 1,008 times the identity
single_perm    1,008 times one permutation, one permutation of weight 1,008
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
================ ===========================================================

K is the index of section 2 after a demand error, the free row of the failed
search after an internal error, and 0 after a run that completed. After a
demand error the permutation file is empty and no calendar file is written,
because the shadow keeps its contents.

``dv/model/eo_check_weights.py`` checks a vector set without the model's
code. It recomputes the stuffed matrix on its own and checks that the weights
times the permutations sum back to it, that the reserved counts sum back to
R, and that the calendar reserves exactly R in data rows that are all
permutations.

8 Slot Spacing
==============

8.1 Random full demand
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

8.2 Gap measure
---------------

A connection is a pair with R[i][j] = k above zero. Its slots are the k rows
of the calendar in which output j is reserved with select i. The gaps are the
differences between consecutive slots, in frame slots, with the gap from the
last slot to the first slot of the next frame included (1,024 minus the last
plus the first). A connection misses when its largest gap is above 2 x 1,008 /
k. A connection with k = 1 has one gap of 1,024 and never misses.

8.3 Measured results
--------------------

``dv/model/eo_spacing_run.py`` draws seeds 1 to 200, runs the model, and prints
every miss (seed, input, output, k, largest gap, limit), the misses per input,
the permutation count of every matrix, and the share of connections without a
miss. It exits with a failure below 95 % or above 994 permutations. The run
takes about 12 seconds.

The results of ``python3 dv/model/eo_spacing_run.py`` for the walk-back keys
that were measured are given in the following table. The specified key is the
shorter piece.

==================== =========== =========== ============ ============ ==========
Walk-back key        Without     Misses      Misses on    Fewest       Largest
                     miss        in all      input 0      misses on    permutation
                                                          one input    count
==================== =========== =========== ============ ============ ==========
Lowest row           85.639 %    29,411      5,348        262          649
Least D'             89.991 %    20,499      740          530          610
Shorter piece        92.348 %    15,672      523          437          636
==================== =========== =========== ============ ============ ==========

A lowest-row walk-back concentrates the misses on the low inputs (5,348 on
input 0 against 262 on input 31). Both other keys spread the misses evenly
over the inputs.

Target 3 (at least 95 % of connections without a miss) is not met by this
algorithm. Two in five of the walk-back moves that split a connection by a
tenth of its slots or more have a single candidate, so no choice of key can
avoid them.
Target 2 is met, with 584 to 636 permutations per matrix against the limit of
994.
