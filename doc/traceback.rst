Traceback
=========

Every cell of a traceback job leaves one direction byte (see Alignment
algorithm, Direction byte). The block keeps these bytes in one traceback store
per array while the forward pass runs. Once the pass has ended, the engine of
the group leader walks them from the end cell back to the start cell and
writes the operation records. A group can write the rows of its next job while
the engine still walks the previous one, because the two jobs fill the store
from opposite ends and an interlock holds the writer back from rows that are
still to be read.

Store layout
------------

A store holds ``2^TB_DEPTH_LOG2`` rows (8,192) of 64 bytes, and a row holds
one anti-diagonal. In a group of band width ``W``, the byte of query row ``i``
on anti-diagonal ``d`` is byte ``i mod 64`` of the row of ``d`` in the store
of member ``(i mod W) / 64``, where members are counted from the group
leader. That byte is written by PE ``i mod 64`` of that member, so every
member writes its own 64 PE bytes into the same row address in the same cycle.
Bytes of cells outside the matrix or the band are written as 0 and are never
read.

The row of anti-diagonal ``d`` is ``d`` for a job that fills upward and
``DEPTH - 1 - d`` for a job that fills downward, where ``DEPTH`` is the number
of rows. Anti-diagonals from ``DEPTH`` on are not written. A job that reaches
anti-diagonal ``DEPTH`` traps with cause TB_DEPTH (see Interface, Traps).
Score-only jobs never use the store.

Banks and macros
----------------

Each store is built from ``fakeram7_256x256`` macros behind the single-port
RAM wrapper, with two macros side by side for a 512-bit row. The rows are
split into two banks by address parity and each bank into groups of 256 rows,
one macro pair each. The full store therefore has 32 macro pairs.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Row address bits
     - Use
   * - 0
     - bank
   * - 8:1
     - word within the macro pair
   * - 12:9
     - macro pair within the bank

A store takes one row write and one read pair in every cycle. The write is
registered at the store input and reaches its macro pair in the next cycle.

Read pair and window
--------------------

A read asks for the rows of anti-diagonals ``d`` and ``d - 1`` at once, with a
window base ``b``. The second row is left out for ``d = 0``. The two rows are
neighbours, so they lie in different banks and are read in the same cycle.
The return holds, for ``k`` from 0 to 31, the direction byte of query row
``b + k`` on each of the two anti-diagonals, byte ``k`` in bits ``8k+7:8k``.
Each member store fills the bytes of the query rows that live in it and
returns 0 for the others, and the wrapper ORs the returns of the members of
the group. The window wraps around the 64 bytes of a row, so any base works
at every width and position. Only bits 7:0 of the base matter.

A request that meets no write returns two cycles after it reaches the store.
The wrapper adds a register on the way in and one on the way back, so the
engine sees its return four cycles after it drives the request. Returns come
back in request order. The store has no ready signal. The engine keeps at most
8 requests (``RDS_TB_RD_CREDITS``) without a return, and the queue of each
store has room for exactly that many.

When a write and a read meet
----------------------------

A write and a read pair meet when the write lands on a macro pair that the
read needs in the same cycle. The write goes first, and the whole pair waits a
cycle in the store's queue, with the requests behind it in order. A read
therefore waits only while writes keep landing on its macro pairs. Every
member of a group sees the same writes and the same requests, so the members
make the same choice in every cycle and their returns arrive together.

Writes move one row per cycle and alternate between the banks, so a writer
that runs through the macro pair of a read holds it for as long as it stays
there. The interlock keeps the writer away from every row the walk may still
read, so in the full build this happens only when the writer has caught up
with the walk, and it ends when the writer is held.

Allocation
----------

Each group leader has one allocation unit. The first traceback job after reset
fills upward, the next one downward, and the direction alternates with every
traceback job the sequencer accepts. The store holds the rows of at most two
traceback jobs. While it does, the unit blocks the sequencer from accepting
another traceback job, and score-only jobs go on. The rows of a job are
released once the engine has retired it and every read that the engine issued
before the retire has returned. Jobs are released in the order they started.

The engine retires every traceback job that ran on the core, in the order the
sequencer accepted them: at the end of its walk, or, when it has no walk, as
soon as every older traceback job has retired. A job has no walk when it
trapped in the forward pass, was squashed or aborted, or has an empty
alignment.

A partition change waits for the last walk on the arrays it affects, so the
allocation unit of such an array holds no rows when the groups change and
keeps nothing across the change.

Interlock
---------

While two jobs hold rows, the newer one may write only rows that the older
one will not read again. The older job's unread extent ``U`` is the highest of
its anti-diagonals that may still be read:

* before its walk starts, the highest anti-diagonal it asked to write,
* once the walk runs, the lower of that and ``F + 16``, where ``F`` is the
  lowest walk front the engine has shown.

The walk front is the next anti-diagonal the walk will ask for. Every request
lies at most two anti-diagonals below the previous one and at most 8 are out
at a time, so reads in flight reach at most 16 anti-diagonals above the
front.

Because the two jobs fill from opposite ends, the writer's anti-diagonal ``d``
lands on the row of the older job's anti-diagonal ``DEPTH - 1 - d``. The
writer is held while

``d + 1 + U >= DEPTH - 1``

The extra 1 is the margin for the register. The hold is computed a cycle ahead
from the current request, and the next request is at most one anti-diagonal
further. A job that has been accepted but has not yet asked for a row counts
as asking for anti-diagonal 0. The writer therefore stops up to 17
anti-diagonals short of the last row the walk still needs.

The walk front is taken only while it belongs to the oldest job that holds
rows, and it is ignored in the cycle after a retire. An engine that still
shows the retired job's front for that one cycle does no harm.

The allocation unit relies on these properties of its neighbours:

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Signal
     - Property
   * - ``tbw_req``, ``tbw_d``
     - ``tbw_d`` is below ``DEPTH`` and grows by at most one per cycle while
       ``tbw_req`` stays high. The first command of a job accepted in cycle
       ``t`` issues in cycle ``t + 1`` at the earliest.
   * - ``walk_front``, ``walk_active``
     - they describe the oldest job that the engine has not retired. The
       front never rises during a walk, and no read of the walk reaches more
       than 16 anti-diagonals above it.
   * - ``retire``
     - one pulse for every traceback job the sequencer accepted, in the same
       order.

Job order
---------

The engine of a group leader takes the completions of the feeder into a
table of eight jobs, so the feeder is not held while a walk runs. A job walks
when its context has RAN and TB_EN set, its result did not trap, it is not
squashed and its end cell is not ``(0, 0)``. Every other job needs no walk.
A job stays in the table until its completion leaves, and the table accepts
a new job whenever an entry is free.

Completions leave the engine by these rules:

* Jobs of one queue leave in the order they came. The result writer issues
  the completion records of a queue in that order, and a job of the queue
  that waits for a walk waits for the walked job's completion.
* A trap record, whose result trapped at dispatch or in the forward pass,
  does not wait for the older jobs of its queue. It may be written beyond
  CPL_PROD as soon as its trap commits (see Interface, Ordering rules), and
  the queue manager makes it visible in turn.
* Jobs of different queues do not wait for each other. Of the jobs that may
  leave, the oldest goes first.

A score-only job, a job with an empty alignment and a trap record therefore
leave within a few cycles while an older job of another queue walks. Each
entry keeps one bit for every older job and one for every older job of its
queue, set when the job arrives and cleared as those jobs leave, so the
choice needs no search.

At most four entries hold jobs with a walk: two in the walk slots, and at
most two more that wait for a walk, because the store holds the rows of at
most two jobs. Jobs of a walking job's own queue wait in the table, so many
of them behind one long walk can still fill it and hold the feeder.

The traceback jobs that have not retired are kept in a list of four in the
order they came. Walks start in that order, one at a time, and a walk starts
no earlier than the cycle after the last retire. A traceback job without a
walk retires once it is first in the list, so it can leave the table before
it retires.

Walk
----

The walk follows Alignment algorithm, Traceback. It starts at the end cell in
state H and reads the rows of anti-diagonals ``d`` and ``d - 1`` as one pair,
from the end cell's anti-diagonal downward, one pair per cycle. On a pair it
takes up to two steps: a diagonal step leaves the pair, and a gap step from
the upper row stays on it for one more step. Every pair therefore moves the
walk down two anti-diagonals, and the walk keeps pace with the store whenever
the pairs come back in time. In global and extension modes a walk that
reaches row 0 or column 0 ends with the leading gap of the boundary. In local
mode it stops on origin zero, or at the boundary without a gap.

Requests run ahead of the walk. A request takes the walk's current row ``i``
and asks for the window that starts at ``max(i - 31, 0)``. The walk's row
never rises and drops by at most one per anti-diagonal, and a request is
never more than 15 pairs ahead of the pair the walk is on, so every row the
walk visits on a pair lies in its window. The returns wait in a buffer of 16
pairs. At most ``RDS_TB_RD_CREDITS`` (8) requests are out without a return,
and a return frees its credit in the cycle it arrives. The walk therefore
takes a pair in every cycle while the store returns each pair within 7 cycles
of its request, which the four cycles of the wrapper meet.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Signal
     - Behaviour
   * - ``walk_active``
     - high from the walk's first request until the walk ends
   * - ``walk_front``
     - the anti-diagonal of the next pair to be asked for. It starts at the
       end cell's anti-diagonal, falls by two with every request and shows 0
       once the pair of anti-diagonal 1 or 0 has been asked for
   * - ``retire``
     - one pulse at the end of each walk, and one for each traceback job
       without a walk once every older traceback job has retired
   * - ``walk_dir``
     - sampled when a walk starts, at least two cycles after the retire of
       the traceback job before it

A walk also ends early on RESULT_OVF, on an error response to one of its
bursts and when its job is squashed. Returns of pairs it no longer needs are
dropped, and the next walk may start before they have come back.

Operation record writes
-----------------------

Steps of one operation merge into a run, and each run becomes one 32-bit
record. Records are made end first, and record ``r`` is placed at
``RESULT_BASE + RESULT_SIZE - 4(r + 1)``. Four records fill a 16-byte beat,
and only the bytes of records are strobed. The beats of one 256-byte block
form one burst, so a burst never crosses 4 KiB, and the first and last
bursts of a job are shorter when the records start or end inside a block.
The address of the top record is formed before the walk starts, with the
64-bit add split over two cycles.

The engine has two burst buffers of 16 beats. One fills while the other
waits for the writer or sends its beats, and the walk stalls only while both
are full. A header is offered once all beats of its burst are in the buffer,
and the beats follow in address order. The header of a job is taken back
without a handshake in the cycle after an error response of that job, or
after its squash is seen, which are the only cases in which ``rb_valid``
falls before ``rb_ready``. At most 8 bursts wait for their responses.

The completion of a walked job is offered once every burst of the job has
returned OKAY. The walk of the next job can run meanwhile, so the records of
two jobs may be in flight at once. The completion fields are:

.. list-table::
   :header-rows: 1
   :widths: 22 18 14 20 26

   * - Outcome
     - OP_COUNT
     - FIRST
     - START_I, START_J
     - Cause and ``cpl_tb_trap``
   * - walk completed
     - records written
     - ``RESULT_SIZE - 4*OP_COUNT``
     - the start cell
     - none
   * - RESULT_OVF
     - ``RESULT_SIZE/4``
     - 0
     - 0
     - RESULT_OVF, set
   * - AXI_WRITE
     - 0
     - 0
     - 0
     - AXI_WRITE, set
   * - no walk, or squashed
     - 0
     - 0
     - 0
     - as it came, clear

The start cell is ``(0, 0)`` in global and extension modes and the cell on
which the walk stopped in local mode. The result fields and the context stay
those of the job, except that an engine trap writes its cause into the
context.

A walk overflows when it would start run ``RESULT_SIZE/4`` (counted from 0).
The walk stops there, and the runs before it are all written. The trap
commits once those records have returned OKAY, so that an error response to
any of them can still turn the trap into AXI_WRITE. On an error response the
engine issues no further header of the job, stops its walk and commits
AXI_WRITE at once. Its completion follows without waiting for the responses
of bursts issued before the error. A squashed job writes no record after the
squash is seen and leaves the engine as it came, for the writer to drop. The
engine remembers a squash for every job it holds, so a squash that shows for
a single cycle is enough. A job commits at most one trap, and its commit is
sent before its completion.

Tile
----

Each array is hardened together with its own store as one tile
(``rds_tile``), which holds the ``rds_array``, its ``rds_tbstore`` and the
store's read window and return register. The 512-bit row write and the two
rows of a read stay inside the tile. ``rds_core`` places the four tiles around
the chain switch, and the block reaches each store only through its read
requests and its registered window.

Every port of the tile is registered at the tile edge, inside the tile or
by a register of its own at the block level, except the ring links. The ring
link is a wire from the last PE of one array to the first PE of the next,
which the chain switch closes.

====================  =========  ===========================================  ====================
Group                 Direction  Signals                                      Register
====================  =========  ===========================================  ====================
Place in the group    in         ``band_i``, ``position_i``                   in the tile
Command broadcast     in         ``cmd_i``, hold (``RDS_CMD_VALID``) and       in the array
                                 write row (``RDS_CMD_TBA``) included
Ring links            in, out    ``ring_i``, ``ring_o``                       none
Edge scores           out        ``edge_o``                                   in the array
Partial summaries     out        ``part_o``                                   in the array
Anti-diagonals        out        ``dir_valid_o``, ``dir_d_o``                 in the array
Read requests         in         ``rd_valid_i``, ``rd_addr0_i``,              in the tile
                                 ``rd_addr1_i``, ``rd_two_i``, ``rd_base_i``
Read window           out        ``rt_valid_o``, ``rt_bytes0_o``,             in the store
                                 ``rt_bytes1_o``
Idle                  out        ``idle_o``                                   in the tile
====================  =========  ===========================================  ====================

``dir_valid_o`` is the AND of two registers of the array's sample stage.

``idle_o`` is high when the store has no read in flight and the tile's
request register is empty. The tile registers it from the store's idle of the
next cycle, so it reads exactly as the store and the request register do in
that cycle.

The place of the array in its group changes only while the group is idle, so
the tile's register on ``band_i`` and ``position_i`` costs no cycle of work.
A read pair reaches the store one cycle after the engine issues it, through
the tile's request register, and its window goes back through the store's
return register and the register of ``rds_tb`` that merges the group.

A signal that goes to several tiles leaves its source from one register for
each tile, so no net of the block drives two tiles. Each array takes its
command from its own copy of the leading sequencer's command register (four
copies in sequencer 0, two in sequencer 2), and its band width and position
from registers of its own in the chain switch, which follow the partition in
the same cycle as the switch does. Each tile's read request passes only the
leader select of ``rds_tb`` before the tile's request register.

Wrapper
-------

``rds_tb`` holds the four allocation units and engines. It registers the
partition in force and from it finds each array's group leader. Each tile
takes the read requests of its group leader's engine, and each leader's
engine gets the ORed windows of its members through a register.

Its port ``idle_o`` has one bit per array. The bit is high when the array's
tile reads idle, its allocation unit holds no rows, its engine holds no job
and no window is on its way to the engine. A partition change can wait for
these bits on the arrays it affects.

Reduced-depth build
-------------------

A build for layout can define a smaller ``RDS_TB_DEPTH_LOG2`` on the command
line (for example ``+define+RDS_TB_DEPTH_LOG2=9``). The store then has
``2^RDS_TB_DEPTH_LOG2`` rows, CONFIG.TB_DEPTH_LOG2 reads the smaller value
and a job traps with TB_DEPTH at anti-diagonal ``2^RDS_TB_DEPTH_LOG2``.
With 512 rows or fewer, each bank is a single macro pair, which is only
partly used below 512 rows. Every write then meets every read pair that needs
its bank, and reads go ahead only in cycles without a write.
