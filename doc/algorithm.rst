Alignment algorithm
===================

Roadstead-SWA scores one query against one target per job with banded
dynamic programming and two-piece affine gaps. This chapter defines the
result of a job exactly, cell by cell, so that the reference model and the
RTL can be compared bit for bit. It also gives the difference form that the
processing elements (PEs) compute and the argument for the lane width.

Notation
--------

The query has ``M`` residues ``q[1..M]`` and the target ``N`` residues
``t[1..N]``. Cell ``(i, j)`` aligns query row ``i`` with target column
``j``. Row 0 and column 0 are the boundary. The anti-diagonal index of a
cell is ``d = i + j - 2``, so the first computed cell ``(1, 1)`` lies on
anti-diagonal 0 and the last cell ``(M, N)`` on ``M + N - 2``.

``S(i, j)`` is the substitution score of ``q[i]`` against ``t[j]``, read from
the job's parameter set. Entries run from -64 to 63. Each of the two gap
pieces ``k`` has an open cost ``q_k`` and an extend cost ``e_k``, both from 0
to 63. A gap of length ``l`` costs

.. code-block:: text

   g(l) = min(q1 + l*e1, q2 + l*e2)      for l >= 1,   g(0) = 0

Scores are signed 32-bit integers. No job can reach a score that overflows
them (32,768 * 63 is far below 2^31).

The recurrence
--------------

The job result is defined on absolute scores. ``E1, E2`` are vertical gap
states (a gap in the target, consuming query rows), ``F1, F2`` horizontal
ones (consuming target columns):

.. code-block:: text

   E_k(i, j) = max(H(i-1, j) - q_k - e_k,  E_k(i-1, j) - e_k)
   F_k(i, j) = max(H(i, j-1) - q_k - e_k,  F_k(i, j-1) - e_k)
   H(i, j)   = max(H(i-1, j-1) + S(i, j), E1, F1, E2, F2 [, 0 in local mode])

A term whose operand lies outside the band is minus infinity and drops out.

Boundary
~~~~~~~~

Row 0 and column 0 hold fixed values that depend on the mode.

.. list-table::
   :header-rows: 1

   * - Cell
     - Global and extension
     - Local
   * - ``H(0, 0)``
     - 0
     - 0
   * - ``H(0, j)``, ``j >= 1``
     - ``-g(j)``
     - 0
   * - ``H(i, 0)``, ``i >= 1``
     - ``-g(i)``
     - 0
   * - ``E_k(0, j)``, ``F_k(i, 0)``
     - minus infinity
     - minus infinity
   * - ``F_k(0, j)``, ``E_k(i, 0)``
     - ``-(q_k + j*e_k)``, ``-(q_k + i*e_k)``
     - minus infinity

A boundary cell takes part only while it lies inside the band, like any other
cell. Outside the band it is minus infinity. The boundary cells on
anti-diagonals -1 and -2, ``(0, 1)``, ``(1, 0)`` and ``(0, 0)``, use the band of
anti-diagonal 0, which holds rows 0 and 1 for every width.

The band
--------

On anti-diagonal ``d`` the band holds the ``W`` cells of rows ``lo(d)`` to
``lo(d) + W - 1``, where ``W`` is the descriptor's band width (64, 128 or
256). The cell of row ``i`` on anti-diagonal ``d`` is ``(i, d + 2 - i)``.
Rows and columns of the band may lie outside the matrix. Only cells with
``1 <= i <= M`` and ``1 <= j <= N`` are computed, and only they count for
maxima, Z-drop and utilization.

The *row offset* of a cell is ``i - lo(d)``, from 0 (the top cell, smallest
row, largest column) to ``W - 1`` (the bottom cell).

Start and moves
~~~~~~~~~~~~~~~

The band starts with ``lo(0) = 2 - W/2``, which places cell ``(1, 1)`` at row
offset ``W/2 - 1``. For every ``d >= 1`` the band makes one move:

* DOWN: ``lo(d) = lo(d-1) + 1``. The top row leaves, a new bottom row enters.
* RIGHT: ``lo(d) = lo(d-1)``. Every row advances one column.

The move into anti-diagonal ``d`` is chosen by the first rule that applies:

1. RIGHT if the bottom row of anti-diagonal ``d - 1`` is at or past the last
   query row, ``lo(d-1) + W - 1 >= M``.
2. DOWN if the top cell of anti-diagonal ``d - 1`` is at or past the last
   target column, ``d + 1 - lo(d-1) >= N``.
3. Steering, when ``d >= K`` and both the top cell and the bottom cell of
   anti-diagonal ``s = d - K`` lie inside the matrix. RIGHT if
   ``H(top of s) > H(bottom of s)``, DOWN if ``H(bottom of s) > H(top of s)``.
   A tie falls through to rule 4.
4. Default: DOWN if ``d`` is odd, RIGHT if ``d`` is even.

``K``, the steering lag, is 12 for every band width. The band path therefore
depends only on the job and its width, never on the partition, the array or
pipeline timing. Rules 1 and 2 keep ``(M, N)`` inside the band on the last
anti-diagonal, so every job reaches its global end cell.

Rows map to PEs circularly: in a group of width ``W``, row ``i`` lives in PE
``i mod W`` (taken as a non-negative residue) for as long as it stays in the
band. A DOWN move turns the old top PE into the new bottom PE.

Neighbours and masks
~~~~~~~~~~~~~~~~~~~~

Cell ``(i, j)`` on anti-diagonal ``d`` reads three neighbours. Each is *in
band* when its row is inside the band on its own anti-diagonal.

.. list-table::
   :header-rows: 1

   * - Neighbour
     - Cell
     - Anti-diagonal
     - Masked exactly when
   * - up
     - ``(i-1, j)``
     - ``d - 1``
     - the cell is the top cell and the move into ``d`` was RIGHT
   * - left
     - ``(i, j-1)``
     - ``d - 1``
     - the cell is the bottom cell and the move into ``d`` was DOWN
   * - diagonal
     - ``(i-1, j-1)``
     - ``d - 2``
     - top cell after two RIGHT moves, or bottom cell after two DOWN moves

A masked neighbour is minus infinity. Because a cell with a masked diagonal
has at most one neighbour in band, four cases arise: all three in band, up
masked, left masked, and one of the two diagonal-masked edge cases (only up,
or only left, in band). Every in-matrix cell of the band has at least one
in-band neighbour or lies on the boundary.

Difference form
---------------

The PEs hold score differences, after Suzuki and Kasahara. For an in-band
cell:

.. code-block:: text

   u(i,j)   = H(i,j) - H(i-1,j)          vertical difference
   v(i,j)   = H(i,j) - H(i,j-1)          horizontal difference
   xk(i,j)  = E_k(i+1,j) - H(i,j)        vertical gap state, k = 1, 2
   yk(i,j)  = F_k(i,j+1) - H(i,j)        horizontal gap state, k = 1, 2

All three neighbours in band
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The cell reads ``v, x1, x2`` of its up neighbour and ``u, y1, y2`` of its left
neighbour and computes ``z(i,j) = H(i,j) - H(i-1,j-1)``:

.. code-block:: text

   a_k = xk(i-1,j) + v(i-1,j)            E_k(i,j) - H(i-1,j-1)
   b_k = yk(i,j-1) + u(i,j-1)            F_k(i,j) - H(i-1,j-1)
   z   = max(S(i,j), a1, b1, a2, b2 [, -H(i-1,j-1) in local mode])
   u   = z - v(i-1,j)
   v   = z - u(i,j-1)
   xk  = max(-q_k, a_k - z) - e_k        same as max(-q_k, xk(i-1,j) - u) - e_k
   yk  = max(-q_k, b_k - z) - e_k        same as max(-q_k, yk(i,j-1) - v) - e_k

Up masked (top cell after a RIGHT move, diagonal in band)
  The ``a_k`` terms drop out of ``z``. ``u`` would point at the masked
  neighbour and is stored as 0. ``xk = -q_k - e_k``.

Left masked (bottom cell after a DOWN move, diagonal in band)
  The ``b_k`` terms drop out of ``z``. ``v`` is stored as 0.
  ``yk = -q_k - e_k``.

Diagonal masked, only up in band (bottom cell after two DOWN moves)
  ``H(i-1,j-1)`` is minus infinity, so the cell is written relative to its
  up neighbour:

  .. code-block:: text

     u  = max(x1(i-1,j), x2(i-1,j) [, -H(i-1,j) in local mode])
     xk = max(-q_k, xk(i-1,j) - u) - e_k
     yk = -q_k - e_k
     v  = 0 (never read)

Diagonal masked, only left in band (top cell after two RIGHT moves)
  .. code-block:: text

     v  = max(y1(i,j-1), y2(i,j-1) [, -H(i,j-1) in local mode])
     yk = max(-q_k, yk(i,j-1) - v) - e_k
     xk = -q_k - e_k
     u  = 0 (never read)

A lane that points at a masked neighbour is stored as 0 and never read, so no
lane needs an out-of-range constant.

Boundary lanes
~~~~~~~~~~~~~~

A boundary cell in band supplies lanes to its in-matrix neighbours:

.. code-block:: text

   row 0:     v(0,j)  = H(0,j) - H(0,j-1),  xk(0,j) = -q_k - e_k
   column 0:  u(i,0)  = H(i,0) - H(i-1,0),  yk(i,0) = -q_k - e_k

In global and extension modes ``v(0,j)`` and ``u(i,0)`` are ``g(l-1) - g(l)``
for ``l = j`` or ``i``, between -126 and 0. In local mode they are 0.

Lane width
~~~~~~~~~~

Let ``Smax = 63`` and ``G = max(q_k + e_k) = 126``. For every in-band cell
whose neighbour in that direction is in band:

* ``-G <= u, v``, because ``H(i,j) >= E_k(i,j) >= H(i-1,j) - q_k - e_k``.
* ``u, v <= Smax + G``. Take the last step of the best path into ``(i,j)``.
  A diagonal step gives ``H(i,j) = H(i-1,j-1) + S`` and
  ``H(i-1,j) >= H(i-1,j-1) - g(1)``. A vertical gap ends below ``H(i-1,j)``.
  A horizontal gap from ``(i,j-l)`` gives ``H(i,j) = H(i,j-l) - g(l)`` while
  ``H(i-1,j) >= H(i-1,j-l) - g(l)``, and ``H(i,j-l) - H(i-1,j-l)`` obeys the
  bound by induction on ``j``. The cells ``(i-1, j-l..j)`` are all in band
  because a row enters the band before the row below it and leaves it
  earlier. The boundary obeys the same bound because ``g`` is subadditive.
  In local mode a zero ``H`` is never above its neighbour.
* ``-G <= xk, yk <= -e_k <= 0``, because ``E_k(i+1,j) <= H(i,j) - e_k``.

So ``u`` and ``v`` lie in [-126, 189] and the gap states in [-126, 0]. Every
stored lane is a 9-bit signed value. The candidate sums ``a_k`` and ``b_k``
lie in [-252, 189] and ``z`` in [-64, 189], so the PE computes them in 10-bit
signed arithmetic. A lane stored as 0 for a masked neighbour is in range.

Absolute score and the local zero candidate
-------------------------------------------

Each PE also carries the absolute score of its cell, one anti-diagonal
behind the lanes. For a cell whose left neighbour is in band,
``H(i,j) = H(i,j-1) + v(i,j)``. For a cell whose left is masked,
``H(i,j) = H(i-1,j) + u(i,j)``, taken from the predecessor PE. Boundary
cells take their value from the table above.

In local mode ``H >= 0``, and the zero candidate can win only against a
neighbour score below 127, because every other candidate is at least -126.
The PE therefore works with ``sat(H) = min(H, 1023)``, a 10-bit unsigned
value, which gives exactly the same result. The three zero candidates are:

.. list-table::
   :header-rows: 1

   * - Case
     - Candidate
     - Formed from registered values
   * - diagonal in band
     - ``-H(i-1,j-1)`` in ``z``
     - the predecessor's saturated score of anti-diagonal ``d-2``
   * - only up in band
     - ``-H(i-1,j)`` in ``u``
     - ``-(sat(H(i-2,j)) + u(i-1,j))``: the predecessor captures its own
       predecessor's saturated score when it takes a new row
   * - only left in band
     - ``-H(i,j-1)`` in ``v``
     - ``-(sat(H(i,j-2)) + v(i,j-1))`` from the PE's own registers

Each candidate is a sum of at most two registered values, so no 32-bit add
sits in the one-cycle loop. A saturated base of 1023 gives a candidate of at
most -897, which never wins, exactly as the true score would not.

Direction byte
--------------

Every in-matrix cell writes one byte for traceback:

.. list-table::
   :header-rows: 1

   * - Bits
     - Meaning
   * - 2:0
     - origin of ``H(i,j)``: 0 diagonal, 1 ``E1``, 2 ``F1``, 3 ``E2``,
       4 ``F2``, 5 zero (local mode)
   * - 3
     - ``E1(i+1,j)`` extends ``E1(i,j)``
   * - 4
     - ``F1(i,j+1)`` extends ``F1(i,j)``
   * - 5
     - ``E2(i+1,j)`` extends ``E2(i,j)``
   * - 6
     - ``F2(i,j+1)`` extends ``F2(i,j)``
   * - 7
     - 0

The origin is the first candidate that reaches the maximum in the order
zero, diagonal, ``E1``, ``F1``, ``E2``, ``F2``. An extend bit is set only when
extending is strictly better than opening, ``xk(i-1,j) - u > -q_k`` for
bit 3 or 5 and ``yk(i,j-1) - v > -q_k`` for bit 4 or 6. Where the gap state
was forced to ``-q_k - e_k`` by a mask, its extend bit is 0.

Job start
---------

Until the band lies wholly inside the matrix, a job is in its fill phase.
On each anti-diagonal ``d`` of the fill, target column ``d + 2`` enters at
row 0 (or at row 1 once row 0 has left the band) and query row ``d + 2``
enters at column 0, so two residues and one profile row enter per cycle.
After the fill, exactly one residue enters per anti-diagonal: the next target
column at the top cell on a RIGHT move, or the next query row at the bottom
cell on a DOWN move. A PE whose row or column has not yet entered the matrix
for the current job is outside the matrix or on the boundary, so no cell
reads state left by an earlier job.

Maximum and termination
-----------------------

After each anti-diagonal ``d`` the job's state is updated in this order.

1. The anti-diagonal maximum ``A(d)`` is the largest ``H`` over the in-matrix
   cells of ``d``. A tie goes to the smallest row offset, which is the
   smallest row.
2. End maxima. If ``d`` holds cell ``(M, j)`` and ``H(M, j)`` is greater than
   the end-of-query maximum, that becomes ``(H, j)``. If it holds ``(i, N)``
   and ``H(i, N)`` is greater than the end-of-target maximum, that becomes
   ``(H, i)``. Both start at minus infinity (no value).
3. Global maximum and Z-drop. The global maximum starts at 0 in cell
   ``(0, 0)``. If ``A(d)`` is greater, it becomes the global maximum at that
   cell. Otherwise, if Z-drop is enabled and the cell of ``A(d)`` has
   ``i >= i_max`` and ``j >= j_max``, let
   ``l = |(i - i_max) - (j - j_max)|``. The job terminates on Z-drop at ``d``
   when ``Gmax - A(d) > zdrop + l * e2``.
4. The job terminates normally at ``d = M + N - 2``.

A job that terminates at ``d`` is defined by anti-diagonals 0 to ``d``.
Nothing of a later anti-diagonal takes part: no maximum update, no trap and no
traceback byte. Z-drop can therefore fire on anti-diagonal 0, for example
with a mismatch ``S(1,1) = -4`` and ``zdrop`` below 4.

Z-drop is honoured in extension and local modes. A global-mode descriptor
with Z-drop enabled is out of range.

Results by mode
---------------

.. list-table::
   :header-rows: 1

   * - Mode
     - Result score
     - End cell
   * - global
     - ``H(M, N)``
     - ``(M, N)``
   * - extension
     - ``mqe + end_bonus`` if the end-of-query maximum ``mqe`` exists and
       ``mqe + end_bonus > Gmax``, otherwise ``Gmax``
     - ``(M, j_mqe)`` or the global maximum cell
   * - local
     - ``Gmax``
     - the global maximum cell

An extension or local job whose global maximum is still the origin has an
empty alignment.

Traceback
---------

The walk starts at the end cell in state ``H`` and reads the direction byte
of each cell it visits. In state ``H`` it takes the byte's origin as its new
state. In a diagonal step it emits one ``M`` and moves to ``(i-1, j-1)``. In
state ``E_k`` it emits ``I`` and moves to ``(i-1, j)``, and stays in ``E_k``
only if the byte of ``(i-1, j)`` has the matching extend bit. In state
``F_k`` it emits ``D``, moves to ``(i, j-1)`` and stays in ``F_k`` only if the
byte of ``(i, j-1)`` has the extend bit. The walk stops on the origin zero
(local mode) or when ``i`` or ``j`` reaches 0. In global and extension modes
it then emits the leading gap that the boundary implies: ``I`` repeated ``i``
times at column 0, or ``D`` repeated ``j`` times at row 0. Runs of one
operation merge into one record.

A traceback job needs the bytes of anti-diagonals 0 to its terminating
anti-diagonal. The store holds 8,192 anti-diagonals, so a job whose
terminating anti-diagonal would be above 8,191 traps with cause traceback
depth at anti-diagonal 8,192.

Prefilter bound
---------------

A global score-only job can ask to be screened before it takes an array
(Interface guide, Screening). The prefilter computes a lower bound ``B`` on
the unit-cost edit count (a mismatch or a gap position costs one) of every
global alignment of the two sequences that stays inside a band of ``W``
diagonals, where ``W`` is the job's band width. The band is sheared along the
line from the start corner to the end corner, not steered like the band of
the arrays. The job is filtered when ``B`` is above the descriptor's limit
``E``.

Axes and band
~~~~~~~~~~~~~

The longer sequence gives the columns and the other the rows. On a tie the
target gives the columns, so the query gives the columns only when
``M > N``. ``Ls`` is the number of columns, ``Lo`` the number of rows,
``a(j)`` the residue of column ``j`` and ``b(i)`` that of row ``i``.
Residues are compared at the width of the job's alphabet. With
``D = Ls - Lo`` and ``h = W/2``, diagonal ``k = j - i`` is in the band at
column ``j`` when

.. code-block:: text

   c(j) - h <= k <= c(j) + h - 1,      c(j) = floor(j * D / Ls)

``c(j)`` grows by 0 or 1 from one column to the next and is accumulated,
never divided: an accumulator gains ``D`` per column, and whenever it reaches
``Ls`` it loses ``Ls`` and ``c`` grows by one. ``c(0) = 0`` and
``c(Ls) = D``, so both corners lie on the band's centre line. The highest
row in the band at column ``j`` is ``top(j) = j - c(j) + h``.

Runs
~~~~

Cell ``(j, k)`` is open when its row ``i = j - k`` lies in 1 to ``Lo``, ``k``
is in the band at column ``j``, and ``a(j) = b(i)``. ``run(j, k)`` is the
number of consecutive columns ``j, j+1, ...``, none beyond ``Ls``, whose cell
on diagonal ``k`` is open, capped at 16. ``R(j)`` is the largest
``run(j, k)`` over all ``k``, and 0 when no cell of column ``j`` is open. A
run also ends where the band's lower edge rises past its diagonal.

The walk
~~~~~~~~

A job with ``D > E`` is filtered at once with ``B = D``, and its sequences
are not read. Otherwise the walk starts at stop ``p = 1`` with a count of 0
and repeats the following steps, in this order:

1. If ``p > Ls``, the walk ends.
2. If a residue that stop ``p`` needs is bad, the walk ends and is
   incomplete.
3. If ``p + R(p) > Ls``, the walk ends.
4. If ``R(p) = 16``, the walk moves to ``p + 16`` at no cost. Otherwise it
   moves to ``p + R(p) + 1`` and the count grows by one. If the count is now
   above ``E``, the walk stops early.

Stop ``p`` needs the residues of columns 1 to ``min(p + 15, Ls)`` and of rows
1 to ``min(Lo, top(min(p + 15, Ls)))``, which are all the residues that
``R(p)`` and the stops before it can read. A residue is bad when its read
returned an error or its index is outside its declared window, the
conditions under which the run of the job traps (Traps).

A walk that stops early filters the job with ``B = E + 1``. Any other walk
passes the job with ``B = max(count, D)``, which is at most ``E``. A walk
that ended in step 2 marks the pass as incomplete.

Why B is a lower bound
~~~~~~~~~~~~~~~~~~~~~~

Take any global alignment whose cells ``(i, j)`` with ``j >= 1`` all lie in
the band, and let ``e`` be its edit count. Every global alignment has at least
``D`` gap positions, so ``D <= e``. Assign each move of the alignment to a
column: a move that consumes a column belongs to that column, and a move that
consumes only a row belongs to the next column consumed. Consider a stop
``p`` that costs one, with ``p + R(p) <= Ls`` and ``R(p) < 16``. If the moves
assigned to columns ``p`` to ``p + R(p)`` held no edit, they would all be
matched diagonal moves on one diagonal, so that diagonal would have
``R(p) + 1`` open cells from column ``p`` onwards, which contradicts the
maximum ``R(p)``. Each stop that costs one therefore holds an edit of the
alignment in its own columns, and the column ranges of the stops do not
overlap, so the count never exceeds ``e``. The walk stops early only when
the count reaches ``E + 1``, so ``B = E + 1`` does not exceed ``e`` either.
The reference model checks ``B`` against a unit-cost dynamic program
confined to the band on every job it screens.

The bound holds only for alignments inside the sheared band. An alignment
that strays more than ``h`` diagonals from the corner line, such as one with
a long insertion or deletion near one end, can cost fewer edits than ``B``.
For example, with ``W = 64``, a target of 2,000 bases and a query made of the
target without its first 40 bases followed by 40 other bases, the cheap
alignment runs on diagonal 40 for most of its length, outside the band
(diagonals -32 to 31). The walk then meets only chance matches, and without
a limit it counts 510 stops, far more than the 80 edits of the alignment that
the adaptive band of the arrays finds for the same job. With ``E = 333`` the
job is filtered with ``B = 334``. Screening is
therefore meant for pairs that are expected to align near the corner line.

PE utilization
--------------

A PE-cycle is useful when it computes an in-band, in-matrix cell of an
anti-diagonal at or before its job's terminating anti-diagonal. Utilization
is useful PE-cycles over all PE-cycles of a measurement window. The main
figure uses the window in which every array has a job waiting or running, so
that the imbalance of a load at its start and end does not count against the
arrays. The whole-run figure, from the first doorbell to the last completion,
is reported beside it.
