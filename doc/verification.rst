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
       ``core_directed``, ``core_reset_mid``, ``core_random_init``: jobs
       through ``rds_core`` in every partition, with random holds. Every
       result field and every direction byte of every in-band cell up to
       termination are compared with the model.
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
   * - reset in mid-traffic, then a job offer (core) or a doorbell and a
       register read (top level) in the first cycle after it
     - core_reset_mid, top_reset_mid
   * - a parameter set published while a job using it dispatches, memory at
       about 10 cycles
     - top_publish_busy
   * - a partition change while jobs wait, with width parking
     - top_width_park
   * - a squash of a younger job while the older job streams
     - top_squash_older_job

Simulators
----------

Every ``sim`` test runs in the simulator. A line of the test list with
``engines=simulator,verilator`` also runs the test in Verilator once the
simulator has passed it, and ``make coverage`` runs every ``sim`` test in
Verilator alone. ``make mutants`` runs its tests in the simulator alone,
because a kill needs only one engine.

The runner builds one Verilator model for each testbench, that is for each
file list, top and set of C sources. It starts these builds at the beginning
of the run, beside the simulator tests, and every test of the testbench then
runs the same binary with its own plusargs in its own folder. Options that
only the Verilator build takes go in ``LIST_verilator.f`` beside the
testbench's file list. The core and top-level testbenches give
``--output-groups 0`` there, so that each C++ file compiles by itself, and
``--output-split-cfuncs 2000``, so that no C++ function grows past 2,000
statements.

These tests run in both engines:

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Testbench
     - Tests
   * - PE
     - ``pe_random``
   * - Read DMA
     - ``rdma_quiet_harbour``, ``rdma_slow_tide``, ``rdma_full_sail``
   * - Alignment core
     - ``core_random_64``, ``core_directed``, ``core_random_init``
   * - Top level
     - ``top_one_queue``, ``top_random_16q``, ``top_random_init``
   * - Traceback units
     - ``tbstore_*``, ``tbeng_*``

Build and run times
~~~~~~~~~~~~~~~~~~~

The figures below were measured on the 8-core machine with both builds
running at once while other jobs kept its load average between 10 and 25. The
CPU time of a build adds up every process of it. Each run time is the
wall-clock time of one test.

.. list-table::
   :header-rows: 1
   :widths: 16 30 20 17 17

   * - Testbench
     - Verilator build
     - Test
     - Simulator run
     - Verilator run
   * - Alignment core
     - 574 s, of which 70 s in Verilator itself, 1,076 s of CPU, 71 MB of
       C++
     - ``core_random_64``
     - 15.5 s
     - 3.9 s
   * -
     -
     - ``core_directed``
     - 14.9 s
     - 2.7 s
   * -
     -
     - ``core_random_init``
     - 12.4 s
     - 1.5 s
   * - Top level
     - 1,073 s, of which 343 s in Verilator itself, 2,401 s of CPU, 113 MB
       of C++
     - ``top_one_queue``
     - 40.2 s
     - 7.2 s
   * -
     -
     - ``top_random_16q``
     - 64.1 s
     - 10.6 s
   * -
     -
     - ``top_random_init``
     - 45.1 s
     - 7.0 s

The top-level build alone takes longer than the ten minutes that continuous
integration aims at. Its Verilator step (343 s) runs mostly on one thread, and
the whole build needs 2,401 s of CPU.

The model is flat. Before the changes described next, the core build had not
finished after 600 s at a load average near 130.

The testbench code used to dominate its compile. Every test task of a
testbench was inlined into one coroutine, and that one C++ file of the core
testbench took 341 s of CPU at ``-O1``. Both testbenches therefore
start each test in a fork of its own, which Verilator builds as a coroutine of
its own, and the largest test file of the core testbench now takes about 80 s
at ``-O2``. In the top level the register updates of the traceback store's
macro models formed one function of 30,000 lines, whose file alone had taken
46 minutes of CPU when its build was stopped. ``--output-split-cfuncs 2000``
splits such functions. Hierarchical verilation was tried and is not used:

- With ``rds_pe`` as a hierarchical block the core testbench built, but the
  PE checker's ``direction_only_for_normal`` failed at ``g_pe[1]`` of an
  array after 145 cycles of ``core_random_64``, which the simulator and the
  flat model pass.
- With ``rds_array`` as the block, the parallel build ran the block's
  Verilator step twice at once, and a compile of the block then stopped on
  an invalid precompiled header.
- The top-level testbench cannot have hierarchical blocks at all, because
  its package holds timed tasks (Verilator stops with ``Unsupported:
  --lib-create with --timing and delays``).

Random initial state
~~~~~~~~~~~~~~~~~~~~

``core_random_init`` and ``top_random_init`` start from random register
values (``random_init=rds_core`` and ``random_init=rds_top``) and then run
random jobs against the model as ``core_random_64`` and ``top_random_16q``
do. The reset must then bring every control register to its reset value,
and no RAM word may be read before it is written. In the simulator
only the named module and everything below it start from random two-state
values. In Verilator every four-state variable of the model starts random
(``+verilator+rand+reset+2``), the testbench's included, while ``int`` and
``bit`` variables start at 0. The runner takes a seed name such as
``seed=seed_core_random_init`` and hashes it (FNV-1a) to the number that the
tools take, and the testbench draws its jobs from the same name
(``+seed=seed_core_random_init``).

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
   * - ``trap_point_proof``, ``trap_point_cover``
     - the result writer takes no record header or completion record of a
       job once it has seen the job's squash, and no header of a job after
       an error response to one of its writes
     - k-induction at depth 1 (unbounded), and covers of every guarded case

The lane proof takes the neighbour lanes as inputs, so it needs the two
cross-lane conditions of the chapter's argument as assumptions. With fully
independent inputs in range the property is false (for example an up lane
``v = -126`` against a left lane ``u = 189`` gives ``u = 315``), because the
lanes of neighbouring cells are correlated. The conditions are stated in
``formal/pe_lanes/pe_lanes.sby``.

The trap point proof runs on ``rds_wrback`` at full size with every input
free, except for three handshake rules. A completion keeps its queue and
sequence number until it is taken, a B response answers a write whose
address was taken, and an engine offers no header of a job from the second
cycle after an error response to one of that job's writes until the job's
completion has left it. The writer judges each header and completion one
cycle ahead, so the proof counts a squash from the cycle after it shows. A
failed completion record squashes the later jobs of its queue in the writer
itself for that cycle, before the queue manager's squash arrives.

The proof does not cover a completion record that was taken before its
squash showed. Such a record is still written, because the record path does
not test the squash again before it loads the address. This can happen to
the trap record of a younger job that is taken shortly before the completion
record of an older job of the same queue fails. The record lands in the
younger job's own slot, past CPL_PROD, and the queue manager does not make it
visible.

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
