Verification
============

Expected values come from one C transaction-level model (dv/model), written
from the chapters Alignment algorithm and Interface without reference to the
RTL. The model computes each job on absolute scores with the band applied
cell by cell, and it checks itself against an unbanded full dynamic program.
The testbenches call it over DPI-C. Where the model and the RTL disagree, the
specification decides which one is fixed.

You run every check from the repository root. ``make test`` runs the tests
of ``dv/tests/tests.list``, ``make formal`` the proofs and ``make mutants``
the mutants of the enabled units. A test in ``dv/tests/known_issues.list``
still runs and is reported, but its failure does not fail the suite.

Levels
------

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Level
     - What it checks
   * - Model self-test
     - ``model_selftest``: about 3,600 random small jobs and 120 longer ones
       on named seeds against the full DP (every result field, every score
       and direction byte where the band covers the matrix, the banded
       score never above the full DP elsewhere), the difference-form cell
       function against the absolute scores of every cell, every lane in
       range, traceback records rescored to the result, the directed cases
       in ``dv/tests/cases/model_*.txt``, and the record layer for every
       trap cause.
   * - PE
     - ``pe_random``: the PE against the model's cell function, with random
       and exhaustive small lanes over every mode, cell kind and mask
       combination, in the simulator and in Verilator.
   * - Read DMA
     - ``rdma_quiet_harbour``, ``rdma_slow_tide``, ``rdma_full_sail``: nine
       requesters against an AXI slave with random latency, out-of-order
       returns, 80% ready and injected errors; order per requester, data,
       error marks and bandwidth at 200-cycle latency.
   * - Alignment core
     - ``core_random_64``, ``core_random_128``, ``core_random_256``,
       ``core_directed``, ``core_reset_mid``: jobs through ``rds_core`` in
       every partition, with random holds. Every result field and every
       direction byte of every in-band cell up to termination are compared
       with the model.
   * - Core traps
     - ``core_trap_random``, ``core_trap_directed``: bad residues at random
       rows and columns in every mode and width, a trap on anti-diagonal 0
       and on the last one, a bad residue left unused by an earlier Z-drop,
       and aborts at random and at set times, against the model's trap
       anti-diagonal and result fields.
   * - Top level
     - ``top_*``: the block through its ports, with an AXI memory model at
       200 cycles of latency and 80% ready on every channel, out-of-order
       read returns and error hooks. Completion records are compared with
       the model field by field. The trap tests (``top_trap_desc``,
       ``top_trap_window``, ``top_read_error``, ``top_cpl_write_error``,
       ``top_squash_older_job``) also check the queue state, trap registers,
       FETCH, CPL_PROD, the interrupt and the statistics.
   * - Traceback units
     - ``tbstore_windows``, ``tbstore_meet``, ``tbstore_interlock`` and
       their reduced-depth forms: the store and allocation unit, every read
       window at every width and position, a write and a read meeting on one
       macro, and the interlock under a mock sequencer and engine.
       ``tbeng_*``: the engine against the model's walk, with the store and
       the result writer emulated, in every mode, both gap pieces, ties,
       leading gaps, local starts in the middle, widths 64 to 256, the empty
       alignment, result overflow, write errors, squashes and walk speed.
   * - Traceback, top level
     - ``top_tb_*`` and ``top_random_16q_tb``: operation records in memory,
       OP_COUNT, FIRST and the start cell against the model, in every
       partition, both fill directions with the store interlock, the depth
       limit at 8,191 and 8,192, result overflow by one record and a write
       error on a record burst. ``core_tb_depth`` checks the depth trap and
       the store writes at the core.
   * - Traps at the top level
     - ``top_trap_isolation`` (a trap on one queue while 15 others run,
       recovered by resume, skip and reset), ``top_trap_chained`` (every cause
       in 2x128 and 1x256), ``top_trap_latency`` (cycles from each cause's
       fault point to the trap record's last beat) and ``top_flush`` (start
       of the next job after an early termination).

Directed cases
--------------

The corner cases of the requirements run in these tests.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Case
     - Test
   * - band clipped at a matrix corner
     - core_directed (model_corner_square, model_corner_tall,
       core_corner_wide_128)
   * - a sequence shorter than the band
     - core_directed (model_short_query_wide_band, core_short_query_128)
   * - Z-drop on the first anti-diagonal
     - core_directed (model_zdrop_first_diagonal)
   * - ties for the maximum
     - core_directed (model_tie_same_diagonal, model_tie_later_diagonal,
       model_tie_end_bonus)
   * - runs of forced right and forced down moves
     - core_directed (model_target_longer, model_query_longer)
   * - leading gaps, global and local
     - core_directed (model_global_ca_vs_a, model_local_a_vs_a)
   * - best cell and band edges on an array seam, local mode
     - core_directed (core_seam_local_*)
   * - a publish in the cycle a job using the set dispatches
     - top_publish
   * - a full completion ring on one queue
     - top_full_ring
   * - a doorbell racing the descriptor fetch
     - top_doorbell_race
   * - reset in mid-traffic, then an access in the first cycle after it
     - core_reset_mid, top_reset_mid
   * - a parameter set published while a job using it dispatches, memory at
       about 10 cycles
     - top_publish_busy
   * - a partition change while jobs wait, with width parking
     - top_width_park
   * - a squash of a younger job while the older job streams
     - top_squash_older_job

Cover points
------------

The core testbench counts each of these and ``core_directed`` fails when one
of the last four is missed: each mode, each band width, Z-drop fired, a run
of forced right moves, a run of forced down moves, a tie on the maximum. The
PE testbench counts every origin code, every extend bit and the wins of each
local zero candidate.

Proofs
------

.. list-table::
   :header-rows: 1
   :widths: 22 48 30

   * - Proof
     - Property
     - Method and depth
   * - ``pe_lanes_proof``
     - every stored lane of one PE stays in range, for every mode, cell kind
       and mask combination, given neighbour lanes that obey the chapter's
       lane-width argument
     - induction at depth 1 after a base case from reset (unbounded)
   * - ``pe_cell_proof``
     - the PE's lanes and direction byte equal the chapter's formulas for
       every input within the same contract
     - induction at depth 1 (unbounded)
   * - ``param_set_proof``, ``param_set_bmc``
     - no row of a parameter set is written while its count is nonzero
     - PDR (unbounded), and BMC to depth 48
   * - ``completion_order``
     - completions of each queue become visible in sequence order
     - k-induction at depth 4 (unbounded)

The lane proof takes the neighbour lanes as inputs, so it needs the two
cross-lane conditions of the chapter's argument as assumptions. With fully
independent inputs in range the property is false (for example an up lane
``v = -126`` against a left lane ``u = 189`` gives ``u = 315``), because the
lanes of neighbouring cells are correlated. The conditions are stated in
``formal/pe_lanes/pe_lanes.sby``.

Each proved property is also a concurrent assertion in the bound checker of
its unit, where the simulator and Verilator run it.

Mutants
-------

``dv/mutants/mutants.tsv`` holds 30 deliberate test bugs: one-line faults
drawn once with ``shuf`` across the RTL files, half in control logic, each
with the test that must catch it. ``dv/mutants/run.sh`` applies each to a copy
of the tree and runs its test. A build error or a wall-clock time-out is not a
kill; the testbench's cycle watchdog is. The mutants of a unit run in
``make mutants`` once the unit's own tests pass (``dv/mutants/enabled.list``).
