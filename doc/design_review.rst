Design review
=============

The findings below are faults of the architecture, each shown by a concrete
case, with its fix and the test that covers it. The architecture was fixed
for findings 1 to 15 before design work started, and for findings 16 to 19,
which concern the prefilter, before it was built. Cases A to E were found in
the fixed architecture and are now design rules of the Interface and
Alignment algorithm guides.

The last column names the test or run that covers each finding. A test that
is not yet in the suite is marked "not yet written" until it lands.

.. list-table::
   :header-rows: 1
   :widths: 4 34 9 31 22

   * - Item
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - 1
     - A target 10% longer than its query. Once the bottom of the band
       reaches the last query row the band steps right repeatedly, and from
       the second step the top cell has neither its up nor its diagonal
       neighbour in the band. No constant for the missing lanes keeps both
       the score and the lane range right (match 2, mismatch -4, q 4, e 2 is
       off by 10). Two down steps fail the same way at the bottom.
     - serious
     - Each PE gets mask flags for its up, left and diagonal neighbours, one
       cycle ahead. A cell whose diagonal is masked is computed relative to
       its one in-band neighbour, and a lane toward a masked neighbour is not
       read.
     - pe_lanes_proof and pe_cell_proof (every mask combination), pe_random,
       core_directed (model_target_longer and model_query_longer, with runs
       of forced right and down moves), and top_close_band_moves (top-level
       jobs with such runs in every mode on 4x64 and 2x128)
   * - 2
     - Global job, query CA against target A. If row 0 and column 0 are
       handled like masked cells the score is -10 instead of -4 for the
       leading insertion. Local mode must score A against A as 2.
     - serious
     - Row 0 and column 0 are boundary cells whose values depend on the mode,
       separate from the band masks. The walk emits the leading gaps they
       imply, and the model and its full DP use the same boundary.
     - model_selftest (model_global_ca_vs_a, model_local_a_vs_a and the
       full-DP check), core_directed (the same cases through the RTL)
   * - 3
     - Job B follows job A on one array. B's first anti-diagonals need target
       residues and query rows that a feed of one residue per cycle has not
       yet delivered, so B computes from A's leftovers, or from reset values
       after a reset.
     - serious
     - A fill phase brings one target column and one query row with its
       profile row per cycle, at the in-matrix edge rows, until the band lies
       inside the matrix. No cell reads state of an earlier job.
     - core_directed (back-to-back jobs with unrelated sequences),
       core_reset_mid (first job after reset), core_random_64, _128 and _256
       (fill at each width), core_random_init and top_random_init (random
       register values before the first reset)
   * - 4
     - Local mode on a 128-wide group. The diagonal zero candidate and the
       new-row score carry need the predecessor PE's value of the previous
       cycle. A register on the link between arrays delays it by one
       anti-diagonal, so every array seam gives wrong results.
     - moderate
     - Signals that move one PE per cycle around the ring (lanes, saturated
       and absolute scores, target residue) cross arrays on an unregistered
       link. Broadcasts and reductions are registered.
     - core_directed (core_seam_local_128_low, _high, _long and
       core_seam_local_256)
   * - 5
     - A traceback job filling the store downward Z-drops at anti-diagonal
       8,186. Run-ahead writes of anti-diagonals 8,192 onward wrap onto the
       job's own anti-diagonals 0 to 4, and the walk reads corrupted bytes.
     - serious
     - The store drops writes for anti-diagonals above 8,191 in both fill
       directions.
     - The store and allocation checkers (no write at or past the depth, no
       write on an unread row), core_tb_depth and top_tb_depth_edge (jobs in
       both directions that Z-drop at 8,186 to 8,191, a job whose last
       anti-diagonal is 8,191 and one that needs 8,192)
   * - 6
     - The next descriptor of a queue is being fetched when the queue's
       running job traps. Nothing cancels the fetch, so the job dispatches
       into a halted queue, writes past the trap point and runs again after
       resume. Queue reset, partition drain and steering changes have the
       same window.
     - serious
     - The pick owns the job, and a picked job counts as in flight in every
       stage. A squash removes it and its read returns are dropped (refined
       by case A).
     - top_squash_older_job, top_trap_desc and top_width_park, and the
       bounded dispatch proofs reconf_dispatch_bmc (depth 27) and
       reconf_dispatch_script (depth 32) on two queues, without traps
   * - 7
     - A write error on an operation record burst returns about 200 cycles
       after the job's successful completion record was issued and while the
       next job is already writing.
     - serious
     - The completion record is issued only after all record writes have
       returned OKAY, and the next job of the queue writes records only after
       that record has returned OKAY. A failed completion record goes to the
       queue's trap registers and raises the interrupt. The fault point of a
       write error is its response.
     - top_cpl_write_error (SLVERR on a completion record),
       top_tb_write_error and tbeng_write_error (SLVERR on a record burst),
       and the result writer's checker (no record header of a queue before
       its completion producer index reaches the job, none after the job's
       error response), and trap_point_proof and trap_point_cover (the result
       writer takes no header or completion record of a job after its squash
       or error response, unbounded)
   * - 8
     - Software resumes a queue whose trap record still waits behind an
       earlier job's walk. The re-run job shares the ring slot of the trapped
       one, so the ring gets two records, or a trap record after a success.
     - serious
     - A halting state, with resume, skip and reset accepted only in halted.
       Completion slots follow a per-queue sequence number, so a re-run takes
       a new slot. A queue reset squashes its jobs in flight first.
     - top_trap_desc (commands written in idle, running, halting and
       halted), completion_order, and top_close_halting_walk (a queue halting
       while the older job walks, for three causes)
   * - 9
     - Job k of a queue walks an 8,000 anti-diagonal traceback while job k+1
       traps at anti-diagonal 5. In ring order its record waits about 4,100
       cycles, against a budget of 300.
     - serious
     - A trap record is written into its reserved slot as soon as the trap
       commits. The producer index and the interrupt still advance in order.
     - top_trap_latency (DESC and WINDOW behind a walk) and
       top_close_latency_walk (every cause behind an older traceback job of
       the queue). The TB_DEPTH job follows an older traceback job whose walk
       has ended by the fault point, because the store lets the younger job
       reach anti-diagonal 8,192 only after the older walk has read its rows.
       For
       RESULT_OVF and AXI_WRITE the younger job's records wait for the older
       completion record, so their fault point comes after it
   * - 10
     - Software stops reading completions. Without a consumer index the ring
       wraps and completions are lost, and stalling the writer would block the
       group's walk.
     - moderate
     - A completion consumer index. A queue is picked only when it has a free
       completion slot, so a full ring stops only that queue.
     - top_full_ring
   * - 11
     - Arrays 0 and 1 join. The next-job slot is squashed and no job can be
       validated for the new group before the switch, so its first
       anti-diagonal comes about 415 cycles after the switch, against 64.
     - serious
     - During the drain each new leader picks, validates against the pending
       partition and prefetches. The switch happens when the last forward
       pass and walk read end, and the 64 cycles count from that end.
     - top_width_park covers the squash-back. top_reconf_return,
       top_reconf_every_change and top_reconf_unknown_fit measure the return
       to service, and top_reconf_zero_loss, top_reconf_every_change and
       top_steer_live count the idle cycles of unaffected arrays
   * - 12
     - 1x256 with traceback. Each walk step reads a remote store with about
       3 cycles of latency, so a walk of about 5,000 cycles trails a forward
       pass of 4,000 and utilization falls to 72 to 77%.
     - serious
     - Each array streams its own store rows in descending order, two per
       cycle from its parity banks, and forwards only the bytes near the
       walk's row. The step loop reads a local window.
     - top_util_1x256_tb in ``make util`` (94.1% on jobs of at least 4,000
       anti-diagonals) and tbeng_speed (two anti-diagonals a cycle)
   * - 13
     - The PE loop written as sums, then maximum, then differences, then gap
       updates takes about 3 to 5 ns at the slow corner, against 2.083 ns.
     - serious
     - Collapsed form. All candidates, comparisons and output lanes are
       parallel multi-operand sums of registered lanes with one-hot selects,
       about 1.6 ns.
     - ``make synth TOP=rds_pe`` and ``make synth TOP=rds_chain_array
       FILE_LIST=syn/rds_chain_array.f`` (one array with the chain switch)
   * - 14
     - Four leaders each read a 224-bit profile row per cycle during fill.
       With single-port storage a publish takes 32 port cycles from each
       leader and holds the arrays.
     - moderate
     - One-read-one-write storage per leader (or banks per set), so a publish
       never meets a row read.
     - top_close_publish_busy (publishes during a 4x64 run, with busy cycles
       of every array equal to those of the same run without them)
   * - 15
     - One queue per array with 30 jobs of 1,000 to 6,000 bases each. The
       arrays' total work differs by about 7.5%, so a whole-run utilization
       figure measures the imbalance of the load rather than the arrays.
     - moderate
     - Utilization is measured over the window in which every array has work
       waiting or running, and the whole-run figure is reported beside it.
     - top_util_4x64 (``make util``) and top_util_4x64_short
   * - 16
     - A partition change whose new group's first job is screened. Screening
       a 32,768-base job takes about 8,200 cycles, and a job that passed and
       then refetched its sequences from the start needed about 200 cycles
       more, so its first anti-diagonal came long after the 64 cycles.
       Counting from the verdict instead would narrow the requirement.
     - serious
     - The slot fetches the first bursts of both sequences while the job is
       screened, so a job that passes starts at once. The 64 cycles apply,
       as for every job, to a first job that is ready when the drain ends,
       and a screened job is ready once it has passed with its first
       residues in its slot.
     - top_screen_return (a first job that passes during the drain, and a
       first job that is filtered during the drain)
   * - 17
     - An extension job whose query is the first 1,000 bases of a 1,300-base
       target, with E = 200, is filtered at once with B = 300, although the
       array finds a perfect extension. Local mode fails the same way. A
       256-wide job with 50-base indels lay outside a 64-diagonal screening
       band and was filtered.
     - serious
     - Screening is allowed only for global score-only jobs, and is a
       descriptor error otherwise. The screening band has the job's own
       width. The Alignment algorithm guide states that B bounds only
       alignments inside the sheared band, with the case of a long indel
       near one end.
     - top_screen_desc (SCREEN in extension and local mode and with
       traceback), top_screen_mixed (screening at widths 64, 128 and 256),
       prefilter_random_w128 and prefilter_random_w256, the long-indel case
       of model_selftest, and the model's band-confined check on every
       screened job
   * - 18
     - Four prefilters screening protein at 4 columns per cycle ask for
       32 bytes per cycle against 12.8 at 80% ready. Screening bursts fill
       the read IDs and the read data channel, each read waits about 340
       cycles, and a running protein job's double buffer runs dry, so its
       array holds.
     - serious
     - The read DMA meters screening reads for all prefilters together: at
       most 6 bytes per cycle and 6 reads in flight.
     - top_screen_traffic, and the meter's assertions in the read DMA
       checker (rdma_screen_full, rdma_screen_mixed)
   * - 19
     - Screened 6,000-base jobs whose last target beat returns SLVERR. An
       unrelated pair could both trap and be filtered, a job filtered at
       once never read the bad beat, and a related pair trapped when
       screened but completed when not, so model and RTL could not both
       follow the plan.
     - moderate
     - Screening never traps. A bad or out-of-window residue that the walk
       needs ends the walk with a pass marked INCOMPLETE, and the run traps
       under the ordinary rule. A job filtered at once reads nothing.
     - top_screen_read_error and top_screen_trap_latency
   * - A
     - A partition change squashes a queue's next job, which has not
       started, while the queue's older job still streams its sequences. A
       squash that bumps one epoch for the whole queue also drops the older
       job's read returns, and that job stalls.
     - serious
     - A squash marks individual jobs by queue and completion sequence
       number. Only read returns of marked jobs are dropped, and the older
       job finishes normally.
     - top_squash_older_job
   * - B
     - A completion record write fails. The trap registers and interrupt
       were defined, but not the slot, the parameter set, the later jobs or
       the producer index, so later completions either wait forever behind
       the missing record or pass it and leave a hole.
     - serious
     - At the error response the set is released, the queue's completion
       sequence rolls back to the failed slot and its later jobs are
       squashed, the producer index stays before the slot and the queue
       halts once the squashes finish. Resume re-runs the job into the same
       slot, skip gives the slot to the next job, reset empties the queue.
     - top_cpl_write_error (resume and skip) and top_close_cpl_reset (reset
       after the failed record)
   * - C
     - A publish copies 32 rows over several cycles. A dispatch that names
       the set during the copy acquires a set that is half old and half new,
       and a second publish can overlap the first.
     - serious
     - A set is busy from the accepted publish until its last row is
       written. A dispatch naming a busy set waits and then acquires the new
       contents, and a publish during a copy is rejected and counted.
     - top_publish_busy (memory at about 10 cycles), param_set_proof and
       param_set_bmc
   * - D
     - A descriptor whose band width differs from its group's width traps.
       After a partition change, correct 128-wide jobs of a queue whose home
       group is now 64 wide would trap and halt the queue.
     - moderate
     - A legal width that differs from the group's is not a trap. The job
       returns to its queue unacquired, the queue is marked width-parked and
       is not picked until a partition or steering change gives its group
       that width. Only an illegal width code traps.
     - top_width_park
   * - E
     - Local mode, a cell with a masked diagonal. Its zero candidate was to
       come from the in-band neighbour's absolute score, which the PE carries
       one anti-diagonal behind the lanes, so it is not known in the cycle
       that needs it without a 32-bit add in the loop.
     - moderate
     - The candidate is formed from registered saturated scores and the
       neighbour's lane, as the chapter Alignment algorithm gives in its
       section on the local zero candidate.
     - pe_cell_proof and pe_random (every zero candidate), core_directed and
       core_random_64 (local-mode jobs with forced moves)
