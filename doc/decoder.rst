LDPC decoder
============

jh_ldpc is a layered offset min-sum decoder for the quasi-cyclic LDPC code of
the generated code package. One command runs one decoder pass, which is one
layered iteration over the MB block rows (layers) of the code for one sector.
The sector's soft values live in one of the two LLR contexts of the sector
buffer. The decoder keeps its own compressed check messages for each context,
so a sector resumes where its previous pass stopped while the other sector of
the active pair runs through the SISO.

A pass processes one circulant (Z = 256 rows of one layer) per clock in the
large build, so a pass reads 6 x 69 = 414 circulants. The small build reads
the buffer 128 rows at a time and takes two clocks per circulant. The results
of both builds are identical bit for bit.

Code and schedule
-----------------

The code tables come from the generated package (jh_code_main_pkg, or
jh_code_proof_pkg for the proof core). Layer l (0 to MB-1) consists of the
entries j = 0 to DC-1 of ``LAYER_COL[l]`` and ``LAYER_SHIFT[l]``, in that
order. Entries with ``LAYER_VALID = 0`` are skipped and take no time.

Check row r of layer l and entry j (column c, shift s) connect to bit
(r + s) mod Z of block column c. This is the circulant convention
(P^s x)[r] = x[(r + s) mod Z] of the code package. Bit z of block column c is
codeword bit Z*c + z.

A column is touched once in each of its layers (three in the product code). Its first touch in a
pass is the entry with ``LAYER_FIRST = 1`` and its last touch the entry with
``LAYER_LAST = 1``.

Number formats
--------------

Every value is a two's complement integer. A positive LLR means bit 0 and a
negative one means bit 1.

.. list-table::
   :header-rows: 1

   * - Value
     - Name
     - Bits
     - Range
   * - SISO extrinsic
     - L_s
     - 6 (LS_W)
     - -32 to +31
   * - Sum of a column's check messages
     - L_d
     - 8 (LD_W)
     - -128 to +127 on read, -127 to +127 on write
   * - Posterior
     - P
     - 9 (POST_W)
     - -255 to +255
   * - Variable-to-check value
     - Q
     - 9
     - -255 to +255
   * - Check message
     - R
     - 6 (MSG_W)
     - -31 to +31

Saturation is symmetric. sat9(x) clamps x to -255 to +255 and sat8(x) clamps
x to -127 to +127. Nothing is rounded, because every step is an addition, a
subtraction or a comparison.

In normal operation no saturation ever takes effect outside the known bits.
L_d of any other bit is always the exact sum of the column's three stored messages, so |P| <= 31 + 93 and |Q| <= 31 +
62 at every step. The clamps only bound values that a corrupted buffer word
could produce.

Pass arithmetic
---------------

The stored message of check row r, layer l and entry j is R(l, r, j). When the
command has ``first = 1`` every stored message of the context is taken as 0,
and so is the L_d that the buffer returns. (The buffer holds zeros before the
first pass. The decoder does not depend on that.)

For each layer l in order 0 to MB-1:

1. For every valid entry j (column c, shift s) and every row r, form the
   column value x = P(c, (r + s) mod Z). If this entry is the column's first
   touch, P(c, z) is first set to L_s(c, z) + L_d(c, z) for every z, with L_d
   read as 0 when ``first = 1``. A known bit is set instead to +255 when its
   known value is 0 and to -255 when it is 1, whatever L_s and L_d hold.
2. Q(r, j) = sat9(x - R(l, r, j)).
3. For every row r, over the valid entries of the layer:

   * m1 = the smallest |Q(r, j)|, and i = the smallest j at which it occurs;
   * m2 = the smallest |Q(r, k)| over the valid k other than i (so m2 = m1 on
     a tie);
   * S = the exclusive OR of the signs of Q(r, j), where a sign is 1 when
     Q < 0 and 0 when Q >= 0.

4. With the offset o = ``psets_i[cmd.pset].min_sum_offset`` (0 to 7),
   M1 = min(max(m1 - o, 0), 31) and M2 = min(max(m2 - o, 0), 31).
5. The new message of entry j is R'(l, r, j) = +M or -M, with M = M2 when
   j = i and M1 otherwise. It is negative when the sign of Q(r, j) differs
   from S. A zero magnitude gives 0 whatever the sign.
6. P(c, (r + s) mod Z) = sat9(Q(r, j) + R'(l, r, j)) for every valid entry,
   and R(l, r, j) = R'(l, r, j) is stored.
7. At a column's last touch, the buffer receives
   L_d(c, z) = sat8(P(c, z) - L_s(c, z)) for every z, with the same L_s as at
   the first touch.

All entries of a layer read P before any of them writes it, which is exact
because a layer touches a column at most once. The decoder stalls where the
hardware would otherwise read a posterior before the previous layer has
written it, so stalls change the pass length and never the values.

Codeword bit k = Z*c + z is a known bit when it is a pad bit of the info
field, that is k < 33,792 and k >= 12 (2,747 + p), with p the parity
count defined below for the erasure map. Its known value is k mod 2, as in
the SISO. The SISO writes L_s = 0 there, so the decoder is the one place that
gives pad bits their value. A known bit enters every layer with |Q| >= 224
and the right sign, so no pass can flip its decision, and its L_d is written
by step 7 like any other (it comes out as +127 or -127).

Note that a message sum past the SISO's range comes out right. A column with
three messages of +18 stores L_d = +54. With a new L_s = -20 its first touch
gives P = +34, and the layer that holds one of the +18 messages forms
Q = +16.

Hard decisions and convergence
------------------------------

After the pass, the hard decision of codeword bit Z*c + z is 1 when the final
P(c, z) < 0 and 0 otherwise. These decisions are exactly the ones written to
the decision entry.

The syndrome bit of row r in layer l is the exclusive OR, over the valid
entries j of the layer, of the hard decision of bit (r + s_j) mod Z of column
c_j. The pass result is reported as follows.

.. list-table::
   :header-rows: 1

   * - Field of ``result_o``
     - Value
   * - ``unsatisfied``
     - number of syndrome bits equal to 1, saturating at 2,047
   * - ``converged``
     - 1 exactly when every syndrome bit is 0
   * - ``stalled``
     - 1 when the sector has stalled, as defined below

Stall detection
---------------

The unsatisfied set of a pass is the set of check rows (l, r) whose syndrome
bit is 1 after the pass, which is the same syndrome that gives
``unsatisfied`` and ``converged``. For each LLR context the decoder keeps the
whole set of the previous pass, all MB x Z = 1,536 bits of it, and a count u
from 0 to 15. At the end of every pass on context x:

1. If the command has ``first = 1``, u is set to 0.
2. Otherwise, if the new set equals the stored set of x bit for bit, u is set
   to min(u + 1, 15), and if not, u is set to 0.
3. The new set replaces the stored set of x.
4. ``stalled`` is 1 when the pass did not converge, ``stall_iterations`` of
   ``psets_i[cmd.pset]`` is not 0, and u >= ``stall_iterations``. A value of
   0 turns stall detection off.

u therefore counts the consecutive passes, ending with this one, whose set
did not change. With the reset value of 3 and the sets A, B, B, B, B on
passes 1 to 5, u is 0, 0, 1, 2 and 3, so pass 5 reports ``stalled``. The two
contexts are counted separately, so passes of the other sector in between
change nothing.

Because the stored value is the set itself and not a count or a hash, two
different sets never compare equal, and two sets with the same number of
unsatisfied checks are told apart. A flush leaves both stored sets and counts
undefined, which the rule of ``first = 1`` after a flush already covers.

Erasure map
-----------

When a sector leaves the loop without converging, the RS decoder can treat
the least reliable symbols as erasures. The decoder builds that map after
every pass, because it cannot know which pass is the last, and writes it into
the decision entry with the info bits. The map is all zero after a pass that
converged, so a converged sector is decoded errors-only.

The map depends on these values of ``psets_i[cmd.pset]``:

* p = ``rs_parity``, the parity symbols 2t, even and at most 64 as committed, and
  n = 2,747 + p, the RS codeword length in symbols;
* the cap C = min(``erase_cap``, p - 2), or C = 0 when p = 0;
* ``erase_policy``, whose bit 0 enables the check class and bit 1 the
  asperity class.

Info bit k = 256c + z is bit z of block column c (c from 0 to 131). Its
unsatisfied count u(k), from 0 to 3, is the number of its checks whose
syndrome bit is 1 after the pass. Bit z of column c sits in row
r = (z - s) mod 256 of every layer l that has a valid entry j with column c
and shift s. The asperity flag a(k) is the ``asperity_i`` lane that the buffer
returned with bit k at the first touch of column c in this pass (lane k of a
column in the large build, lane k - 128h of half h in the small one).

RS symbol m (m from 0 to n - 1) holds the 12 info bits 12m to 12m + 11, so
the symbol of info bit k is floor(k / 12). Bits 12n and above are pad and
belong to no symbol. Each symbol gets a level:

.. list-table::
   :header-rows: 1

   * - Level
     - Condition, the first that holds
   * - 3
     - bit 0 of ``erase_policy`` is set and some bit k of the symbol has u(k) = 3
   * - 2
     - bit 0 of ``erase_policy`` is set and some bit k of the symbol has u(k) = 2
   * - 1
     - bit 1 of ``erase_policy`` is set and some bit k of the symbol has a(k) = 1
   * - 0
     - otherwise, and for every symbol after a pass that converged

The candidates are the symbols of level 1 to 3, ranked first by level, the
highest first, and then by symbol index, the lowest first. The map flags the
first C candidates in that order. If there are at most C candidates, every
one is flagged. Otherwise exactly C are flagged: every candidate of the levels
above the one at which the cap falls, and the lowest-indexed candidates of
that level. The map never holds more than C flags, so the RS decoder, which
applies the same cap, always takes it for a sector that stalled or was
stopped.

For example, with p = 40, ``erase_cap`` = 38 and policy 3, C = 38. A pass
that leaves 30 symbols at level 3, 20 at level 2 and 5 at level 1 flags the
30 symbols of level 3 and the 8 lowest-indexed symbols of level 2.

The flag of symbol m is bit m mod 128 of RS word 264 + floor(m / 128) of the
entry, which is the layout the RS decoder reads. Flags of symbols m >= n are
0.

Decision entry write
--------------------

The decoder writes the sector's info bits and its erasure map into decision
entry ``cmd.entry`` in every pass, because any pass can turn out to be the
last one. The scheduler therefore needs no extra command for a sector that
leaves, and the entry is complete when ``done_o`` is asserted.

Each write carries one group of 256 bits, which fills RS words 2g and 2g + 1
of the entry for ``entry_index_o`` = g. Every group is written exactly once
per pass.

.. list-table::
   :header-rows: 1

   * - Group g
     - Contents of ``entry_word_o``
     - When
   * - 0 to 131
     - bit z is the hard decision of info bit 256g + z, which is bit z of
       block column g
     - at the last touch of column g, in schedule order
   * - 132 to 142
     - bit j is the erasure flag of RS symbol 256(g - 132) + j
     - after the pass, in increasing g

Parity bits are not written. The info groups reach the entry with the same
decisions that enter the syndrome, so a pass that converges leaves exactly the
codeword whose syndrome was counted.

Interface
---------

``cmd_ready_o`` is high only when the decoder is idle, so commands run one at
a time. The decoder ignores ``cmd.iteration`` and ``cmd.final_pass``.
``done_o`` is a one-clock pulse that ends every accepted command exactly once,
after the last L_d write and the last entry write. ``result_o`` is valid with
``done_o`` and holds until the next ``done_o``.

.. list-table::
   :header-rows: 1

   * - Port
     - Use
   * - ``read_o``, ``context_o``, ``read_column_o``
     - read L_s and L_d of context ``cmd.llr_context``
   * - ``read_valid_i``, ``extrinsic_i``, ``message_sum_i``, ``asperity_i``
     - the answer, exactly 2 clocks after ``read_o``, with one asperity flag
       per lane
   * - ``ls_read_o``
     - read L_s alone at ``read_column_o``, never in the same clock as
       ``read_o``. The answer is on ``extrinsic_i`` exactly 2 clocks later
   * - ``write_o``, ``write_column_o``, ``write_message_sum_o``
     - write the new L_d of the same context
   * - ``entry_write_o``, ``entry_o``, ``entry_index_o``, ``entry_word_o``
     - info bits and erasure map into the decision entry, one group a clock

In the large build every access carries R = 256 rows, and the column index is
the block column c (0 to 137). In the small build R = 128 and the index is
2c + h, where half h = 0 holds rows 0 to 127 of the block column and h = 1
rows 128 to 255. Lane k of ``extrinsic_i``, ``message_sum_i`` and
``write_message_sum_o`` is bit hR + k of the block column. The decoder reads
a column's L_s and L_d once per pass (at its first touch), reads its L_s
again with ``ls_read_o`` at its last touch, and writes its L_d once (at its
last touch). It may read one column and write another in the same clock.

Timing
------

A pass has a fixed length, because it depends only on the code tables and
never on the data. The result is known when the syndrome count ends, and the
map follows. ``done_o`` is asserted the following number of clocks after the
clock in which the command is accepted.

.. list-table::
   :header-rows: 1

   * - Build
     - Circulant reads
     - Result known
     - ``done_o``
     - ``DEC_CLOCKS`` of the specification
   * - Large
     - 414
     - 507
     - 599
     - 660
   * - Small
     - 828
     - 990
     - 1,082
     - 1,320

The info groups leave during the pass, so only the map adds to its length.
The map takes 92 clocks in both builds: 66 clocks to scan the info columns
two at a time, 22 to rank the symbol words and a few of pipeline.

A posterior is written back 79 clocks after it is read in the large build
(148 in the small one). A column whose next touch comes sooner waits for the
write, and the clocks it waits are counted as stalls. The generated schedule
keeps every column at least 93 circulants apart between its touches, so no
pass of either build stalls.

The L_s read of a last touch is issued 2 clocks before the column leaves the
update pipeline (the first half 3 clocks before in the small build), and it
takes the context's L_s port ahead of the first-touch reads. A first-touch
issue whose reads would fall in the same clock waits, and these clocks are
also counted as stalls. With the generated schedule the last touches of a
layer are replayed while the next layer issues, and no first touch meets them
in either build. ``test_ldpc.py`` checks that every pass it runs has no stall
clock, so no test reaches this wait.

Implementation
--------------

The decoder reads one circulant a clock, rotates it to check-row order, and
subtracts the stored messages. The check-node unit keeps both minima, the
index and the sign parity of every row while the layer streams through. Each
layer's values wait in a layer buffer until its check nodes finish. They are
then read back in the same order, the new messages are added, and the result
is rotated back to column order. The posterior goes to the posterior store,
or at the column's last touch L_d goes to the buffer and the hard decisions
go to the entry and the syndrome. L_s does not travel with the posterior. It
is read from the buffer again at the column's last touch, where L_d = P - L_s
is formed. No unit writes the context's L_s while the decoder owns it, so both
reads return the same value unless the word takes a memory error in between.
In the small build the first half is kept in a register of 128 x 6 bits until
the second arrives, and in the large build the buffer's answer goes straight
to the subtraction.

The known bits are replaced where the column is formed. When a pass is
loaded, its pad start 12 (2,747 + p) is split into a block column and a lane,
and the lanes from that lane upward are decoded once into a thermometer
register. A column's known mask is then registered one clock ahead of its
first touch from its index alone. Info columns above the pad column are known
in every lane, the pad column takes the thermometer, and every other column
has no known lane. The known value of a lane is the parity of its index,
because every block column starts on an even codeword bit.

.. list-table::
   :header-rows: 1

   * - Memory
     - Organization (large build)
     - Bits
   * - Posterior store
     - 138 words of 256 x 9 bits, one read and one write a clock
     - 318 k
   * - Layer buffer
     - 70 words of 256 x 9 bits, one read and one write a clock
     - 161 k
   * - Edge signs
     - 3 banks of 276 words of 256 bits
     - 212 k
   * - Layer records
     - 8 groups of 12 words of 32 x 17 bits
     - 52 k
   * - Symbol levels of the map
     - 22 words of 128 x 2 bits
     - 6 k
   * - Total in RAM
     -
     - 749 k

The unsatisfied sets (2 x 1,536 bits) and the asperity symbols (2,816 bits)
are flops. The posterior store and the layer buffer sit behind the one-read
one-write wrapper ``jh_ram_1r1w``, which maps them onto the ASAP7
register-file macros. A column's read and write never fall in the same
clock, because the scoreboard keeps the next touch of a column behind its
write-back.

The layer buffer is a ring of DC + 1 = 70 words addressed by the edge number
of the pass modulo 70. The replay of layer l reads entry j no later than the
clock in which layer l + 1 writes its entry j, so at most DC words wait at
any time, and a write never lands on a word that is still to be read. The
sign store uses three banks so that a layer's late writes never meet the
reads of the next two layers.

The layer records are split by rows into eight groups of 32, each behind its
own single-port wrapper, which maps a group onto three ``fakeram7_64x256``
macros (24 in all). The record access (enable, write, address and the choice
of held write data) is formed a clock ahead from the next clock's read and
write and registered once per group, so each of the eight address copies
drives the address pins of its own three macros. A single combinational
address would drive all 24 of them. The copies carry the ``keep`` attribute,
because synthesis otherwise merges registers that share their input. A record
still arrives the clock after its read, as with a combinational address.

The small build keeps the same datapath of 256 rows and takes two clocks per
circulant, gathering or splitting the halves at the buffer port.

The stall unit compares and replaces one layer of the stored set a clock
while the syndrome is counted. The map unit marks a symbol as an asperity
candidate as soon as the buffer answers a first-touch read with a flag in its
bits. Once the syndrome is final it scans the info columns two at a time,
rotating each column's three syndrome rows back to column order, and gathers
six columns (exactly 128 symbols) into one word of symbol levels. A second
scan reads the 22 words back, ranks the candidates at the level where the cap
falls by their position in the word, and writes two words a clock.

Flush
-----

``flush_i`` abandons the command in progress within one clock, with no
``done_o``, and returns the decoder to idle. The buffer drops the answers of
reads still in flight, and the decoder expects none of them. The stored check messages of
both contexts are undefined afterwards, so the next pass of every sector must
have ``first = 1``.

Proof
-----

The proof core is the same RTL built on the proof code (Z = 8, four block
columns, two layers). Its harness keeps its own copy of every decision the
core stores, recomputes the syndrome from the code table, and asserts at every
``done_o`` that ``converged`` is set only when that syndrome is zero. It also
asserts that every info group written to the entry equals the copied
decisions of its column.

Both properties are proved without a bound, by k-induction at depth 48. The
induction closes with three invariants of the core, which are proved with
them: the issue and replay edge pointers stay below the edge count, an idle
core holds nothing in flight (no busy column, no valid pipeline stage, no
replay, no pending syndrome fold, count or map, and a zero drain count), and
no first-touch issue waits for an L_s read. The proof code has its first
touches in layer 0, before any replay of the pass, so the last invariant holds.
Without it, a state outside any pass can keep the issue waiting, and the
induction fails at depth 48. In
the prove task the decision bits of the core are cut free, so they may take any
value in any clock. The cut only adds behaviour, so the proof holds for every
datapath value, and it drops the arithmetic from the model. The cover task
runs the uncut core and reaches ``done_o`` with ``converged`` at step 43.

The same properties and invariants run as concurrent assertions in Verilator
on 400 random passes.
