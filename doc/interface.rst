Interface
=========

Roadstead-SWA has one register port, one memory port and one interrupt line.
You program it through 32-bit registers on an AXI4-Lite slave. Jobs live in
memory: you write 64-byte descriptors into one of 16 descriptor rings and ring
the queue's doorbell, and the block fetches each descriptor and its two
sequences over a 128-bit AXI4 master, aligns them, writes the operation
records of the alignment into your result buffer and ends each job with a
64-byte completion record in the queue's completion ring. The interrupt tells
you that completions are waiting or that a queue has stopped on a trap.

This chapter defines everything you can observe at the ports. The result of a
job (scores, cells, band path, direction bytes and the traceback walk) is
defined in the chapter Alignment algorithm, which this chapter does not
repeat.

Ports
-----

All ports belong to the one clock domain of ``clk``.

.. list-table::
   :header-rows: 1
   :widths: 24 8 10 58

   * - Port
     - Width
     - Direction
     - Description
   * - ``clk``
     - 1
     - in
     - core clock, 480 MHz
   * - ``rst_n``
     - 1
     - in
     - synchronous reset, active low
   * - ``s_axil_awaddr``
     - 16
     - in
     - register write byte address
   * - ``s_axil_awprot``
     - 3
     - in
     - ignored
   * - ``s_axil_awvalid``, ``s_axil_awready``
     - 1
     - in, out
     - write address handshake
   * - ``s_axil_wdata``
     - 32
     - in
     - write data
   * - ``s_axil_wstrb``
     - 4
     - in
     - ignored, a write always updates the whole word
   * - ``s_axil_wvalid``, ``s_axil_wready``
     - 1
     - in, out
     - write data handshake
   * - ``s_axil_bresp``
     - 2
     - out
     - always OKAY
   * - ``s_axil_bvalid``, ``s_axil_bready``
     - 1
     - out, in
     - write response handshake
   * - ``s_axil_araddr``
     - 16
     - in
     - register read byte address
   * - ``s_axil_arprot``
     - 3
     - in
     - ignored
   * - ``s_axil_arvalid``, ``s_axil_arready``
     - 1
     - in, out
     - read address handshake
   * - ``s_axil_rdata``
     - 32
     - out
     - read data
   * - ``s_axil_rresp``
     - 2
     - out
     - always OKAY
   * - ``s_axil_rvalid``, ``s_axil_rready``
     - 1
     - out, in
     - read data handshake
   * - ``m_axi_arid``
     - 4
     - out
     - read ID, different for each outstanding read
   * - ``m_axi_araddr``
     - 64
     - out
     - read byte address, a multiple of 16
   * - ``m_axi_arlen``
     - 8
     - out
     - beats minus one, 0 to 15
   * - ``m_axi_arsize``
     - 3
     - out
     - always 4 (16 bytes)
   * - ``m_axi_arburst``
     - 2
     - out
     - always INCR
   * - ``m_axi_arcache``
     - 4
     - out
     - always 4'b0011
   * - ``m_axi_arprot``
     - 3
     - out
     - always 3'b000
   * - ``m_axi_arvalid``, ``m_axi_arready``
     - 1
     - out, in
     - read address handshake
   * - ``m_axi_rid``
     - 4
     - in
     - read ID of the beat
   * - ``m_axi_rdata``
     - 128
     - in
     - read data
   * - ``m_axi_rresp``
     - 2
     - in
     - OKAY and EXOKAY are success, SLVERR and DECERR are errors
   * - ``m_axi_rlast``
     - 1
     - in
     - last beat of a burst
   * - ``m_axi_rvalid``, ``m_axi_rready``
     - 1
     - in, out
     - read data handshake
   * - ``m_axi_awid``
     - 4
     - out
     - always 0
   * - ``m_axi_awaddr``
     - 64
     - out
     - write byte address, a multiple of 16
   * - ``m_axi_awlen``
     - 8
     - out
     - beats minus one, 0 to 15
   * - ``m_axi_awsize``, ``m_axi_awburst``, ``m_axi_awcache``, ``m_axi_awprot``
     - 3, 2, 4, 3
     - out
     - same fixed values as on the read channel
   * - ``m_axi_awvalid``, ``m_axi_awready``
     - 1
     - out, in
     - write address handshake
   * - ``m_axi_wdata``
     - 128
     - out
     - write data
   * - ``m_axi_wstrb``
     - 16
     - out
     - byte enables, low only for bytes the block must not change
   * - ``m_axi_wlast``
     - 1
     - out
     - last beat of a burst
   * - ``m_axi_wvalid``, ``m_axi_wready``
     - 1
     - out, in
     - write data handshake
   * - ``m_axi_bid``
     - 4
     - in
     - write response ID
   * - ``m_axi_bresp``
     - 2
     - in
     - OKAY and EXOKAY are success, SLVERR and DECERR are errors
   * - ``m_axi_bvalid``, ``m_axi_bready``
     - 1
     - in, out
     - write response handshake
   * - ``irq``
     - 1
     - out
     - level interrupt, active high

Memory port
~~~~~~~~~~~

All bursts are INCR with 16-byte beats, 1 to 16 beats long, start on a
16-byte boundary and do not cross a 4 KiB boundary. At most 16 reads are
outstanding (address accepted, last beat not yet received), each on its own
ID, so returns for different IDs can come back in any order and the block
puts them back in order itself. At most 8 writes are outstanding (address
accepted, response not yet received). All writes use ID 0, so their responses
return in issue order. The W beats of a burst are driven only after its AW
handshake. ``m_axi_rready`` and ``m_axi_bready`` are high whenever ``rst_n``
is high, because each outstanding read has its buffer space reserved before
its address is issued.

Register port
~~~~~~~~~~~~~

The slave handles one read and one write at a time, and the two channels run
independently. A write is accepted with ``s_axil_awready`` and
``s_axil_wready`` high together, in a cycle in which ``s_axil_awvalid`` and
``s_axil_wvalid`` are both high and no write response is waiting. It takes
effect at the end of that cycle, and ``s_axil_bvalid`` rises in the next
cycle. A write to the profile staging area (``0x4000`` to ``0x4403``) is not
accepted while a publish copy runs (see Parameter sets). A read is accepted
with ``s_axil_arready`` high whenever no read response is waiting. It returns
the register contents of the cycle in which it was accepted, and
``s_axil_rvalid`` rises in the next cycle. Address bits 1:0 are ignored.
Unlisted addresses read as 0 and ignore writes, and so do the bits that a
register table does not list. Writes to read-only registers and fields are
ignored. None of these writes sets STATUS.IGNORED or counts in STAT_IGNORED.

Clock and reset
---------------

The block has one clock, ``clk``, and one reset, ``rst_n``, which is
synchronous and active low. A reset of one cycle is enough.

While ``rst_n`` is low no port accepts or starts a transfer:
``s_axil_awready``, ``s_axil_wready``, ``s_axil_arready``, ``s_axil_bvalid``
and ``s_axil_rvalid`` are low, ``m_axi_arvalid``, ``m_axi_awvalid``,
``m_axi_wvalid``, ``m_axi_rready`` and ``m_axi_bready`` are low, and ``irq``
is low. In the first cycle in which ``rst_n`` is high the slave accepts a
read, and a write whose address and data are both valid, just as in any
later cycle.

Reset returns all registers and fields to the reset values in the register
tables, all queues to idle with their indices at 0, all parameter sets to not
valid with a count of 0, the partition to 4x64 and the statistics counters to
0. It drops all jobs, including jobs being screened and filtered jobs whose
records wait, and all outstanding AXI transactions. The memory system
must therefore be reset together with the block, on the same ``rst_n``,
because a response to a transaction issued before the reset would be taken
for a new one. RAM contents (parameter set storage, sequence buffers,
the reorder buffer and the traceback store) are not cleared. The block reads
no RAM word that it has not written since reset.

A single queue can also be reset by a register command, which empties that
queue and leaves the rest of the block running (see Queue states and
commands).

Register map
------------

All registers are 32 bits wide. Access types:

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Access
     - Meaning
   * - RW
     - read and write
   * - RO
     - read only, writes are ignored
   * - W1C
     - read, set by the block and kept until you write 1 to it, writing 0
       leaves it
   * - CMD
     - write-only command bit, reads as 0

The address space is split into four areas.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Addresses
     - Area
   * - ``0x0000`` to ``0x00FF``
     - global registers and statistics
   * - ``0x1000 + 0x40*q``
     - registers of queue ``q``, 0 to 15
   * - ``0x4000`` to ``0x43FF``
     - substitution matrix staging
   * - ``0x4400`` to ``0x443F``
     - gap staging, publish and parameter set status

Global registers
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 9 7 20 7 10 47

   * - Offset
     - Bits
     - Name
     - Access
     - Reset
     - Description
   * - ``0x0000``
     - 31:0
     - ID
     - RO
     - ``0x52445357``
     - block identifier
   * - ``0x0004``
     - 31:0
     - VERSION
     - RO
     - ``0x00000100``
     - release 1.0: major version in bits 15:8, minor in bits 7:0
   * - ``0x0008``
     - 7:0
     - CONFIG.ARRAYS
     - RO
     - 4
     - number of arrays
   * -
     - 15:8
     - CONFIG.QUEUES
     - RO
     - 16
     - number of queues
   * -
     - 23:16
     - CONFIG.SETS
     - RO
     - 8
     - number of parameter sets
   * -
     - 31:24
     - CONFIG.TB_DEPTH_LOG2
     - RO
     - 13
     - log2 of the traceback depth in anti-diagonals (smaller in builds with
       reduced depth)
   * - ``0x0010``
     - 0
     - CTRL.ENABLE
     - RW
     - 0
     - groups pick new jobs only while set, and jobs already picked finish
   * - ``0x0014``
     - 0
     - STATUS.IDLE
     - RO
     - 1
     - no job is in flight on any queue and no partition change is pending
   * -
     - 7:4
     - STATUS.ACTIVE
     - RO
     - 0
     - bit ``a`` is set while the group of array ``a`` runs a forward pass
       or the traceback units of array ``a`` hold work. It can read clear for
       a cycle between two passes, and a follower's bit can read clear while
       its leader walks
   * - ``0x0020``
     - 2:0
     - PARTITION.CODE
     - RW
     - 0
     - requested partition, the last accepted write
   * - ``0x0024``
     - 2:0
     - PART_STATUS.CURRENT
     - RO
     - 0
     - partition in force
   * -
     - 8
     - PART_STATUS.PENDING
     - RO
     - 0
     - a partition change is draining
   * -
     - 9
     - PART_STATUS.REJECTED
     - W1C
     - 0
     - a PARTITION write was rejected
   * - ``0x0040``
     - 15:0
     - IRQ_STATUS.QUEUES
     - W1C
     - 0
     - pending interrupt of each queue
   * -
     - 16
     - IRQ_STATUS.RECONF
     - W1C
     - 0
     - a partition change has taken effect
   * - ``0x0044``
     - 16:0
     - IRQ_ENABLE
     - RW
     - 0
     - enable for each IRQ_STATUS bit
   * - ``0x0080 + 4*a``
     - 31:0
     - STAT_BUSY[a]
     - RO
     - 0
     - busy cycles of array ``a``
   * - ``0x0090 + 4*a``
     - 31:0
     - STAT_CELLS[a]
     - RO
     - 0
     - useful cells of the groups led by array ``a``
   * - ``0x00A0``
     - 31:0
     - STAT_JOBS
     - RO
     - 0
     - completion records made visible
   * - ``0x00A4``
     - 31:0
     - STAT_PUBLISH_REJECTS
     - RO
     - 0
     - rejected publish commands
   * - ``0x00A8``
     - 31:0
     - STAT_IGNORED
     - RO
     - 0
     - ignored queue commands and ring writes
   * - ``0x00AC``
     - 31:0
     - STAT_TRAPS
     - RO
     - 0
     - halts of all queues
   * - ``0x00B0``
     - 31:0
     - STAT_SCREENED
     - RO
     - 0
     - completion records of screened jobs made visible
   * - ``0x00B4``
     - 31:0
     - STAT_FILTERED
     - RO
     - 0
     - completion records of filtered jobs made visible

Queue registers
~~~~~~~~~~~~~~~

Queue ``q`` has the 16 registers below at ``0x1000 + 0x40*q`` plus the
offset. Ring indices and completion sequence numbers are 16-bit counters that
wrap. A ring of ``2^k`` entries holds index ``n`` in slot ``n mod 2^k``.

.. list-table::
   :header-rows: 1
   :widths: 9 7 20 7 10 47

   * - Offset
     - Bits
     - Name
     - Access
     - Reset
     - Description
   * - ``0x00``
     - 31:6
     - DESC_BASE_LO
     - RW
     - 0
     - descriptor ring address bits 31:6 (bits 5:0 read as 0)
   * - ``0x04``
     - 31:0
     - DESC_BASE_HI
     - RW
     - 0
     - descriptor ring address bits 63:32
   * - ``0x08``
     - 31:6
     - CPL_BASE_LO
     - RW
     - 0
     - completion ring address bits 31:6 (bits 5:0 read as 0)
   * - ``0x0C``
     - 31:0
     - CPL_BASE_HI
     - RW
     - 0
     - completion ring address bits 63:32
   * - ``0x10``
     - 3:0
     - RING_SIZE.DESC
     - RW
     - 0
     - log2 of the descriptor ring size in entries, 0 to 15
   * -
     - 11:8
     - RING_SIZE.CPL
     - RW
     - 0
     - log2 of the completion ring size in entries, 0 to 15
   * - ``0x14``
     - 15:0
     - DESC_PROD
     - RW
     - 0
     - producer index, the doorbell: one past the last descriptor you
       have written
   * - ``0x18``
     - 15:0
     - FETCH.INDEX
     - RO
     - 0
     - descriptor index of the next pick
   * -
     - 31:16
     - FETCH.SEQ
     - RO
     - 0
     - completion sequence number of the next pick
   * - ``0x1C``
     - 15:0
     - CPL_PROD
     - RO
     - 0
     - completion producer index, one past the last visible record
   * - ``0x20``
     - 15:0
     - CPL_CONS
     - RW
     - 0
     - completion consumer index, one past the last record you have read
   * - ``0x24``
     - 0
     - CTRL.ENABLE
     - RW
     - 0
     - queue enable
   * -
     - 1
     - CTRL.RESUME
     - CMD
     - 0
     - re-run the trapped job
   * -
     - 2
     - CTRL.SKIP
     - CMD
     - 0
     - move past the trapped job
   * -
     - 3
     - CTRL.RESET
     - CMD
     - 0
     - empty the queue
   * - ``0x28``
     - 2:0
     - STATUS.STATE
     - RO
     - 0
     - 0 idle, 1 running, 2 halting, 3 halted, 4 draining
   * -
     - 4
     - STATUS.PARKED
     - RO
     - 0
     - the queue waits for a group of width PARKED_BAND
   * -
     - 6:5
     - STATUS.PARKED_BAND
     - RO
     - 0
     - band width code of the parked descriptor
   * -
     - 7
     - STATUS.STEER_PENDING
     - RO
     - 0
     - a steering change waits for the queue's jobs in flight
   * -
     - 8
     - STATUS.IGNORED
     - W1C
     - 0
     - a command or ring write was ignored
   * - ``0x2C``
     - 1:0
     - STEER.HOME
     - RW
     - ``q mod 4``
     - home array, the last value written
   * - ``0x30``
     - 7:0
     - COALESCE.COUNT
     - RW
     - 1
     - completions per interrupt, 0 disables the count
   * -
     - 31:8
     - COALESCE.TIMER
     - RW
     - 0
     - cycles from the first unsignalled completion to the interrupt, 0
       disables the timer
   * - ``0x34``
     - 3:0
     - TRAP_INFO.CAUSE
     - RO
     - 0
     - cause of the job the queue halted on
   * -
     - 4
     - TRAP_INFO.LAST_OK
     - RO
     - 0
     - TRAP_POS.LAST_D is valid
   * -
     - 5
     - TRAP_INFO.RECORD_FAILED
     - RO
     - 0
     - the job's completion record could not be written
   * -
     - 31:16
     - TRAP_INFO.INDEX
     - RO
     - 0
     - descriptor index of that job
   * - ``0x38``
     - 15:0
     - TRAP_POS.LAST_D
     - RO
     - 0
     - last committed anti-diagonal of that job
   * -
     - 31:16
     - TRAP_POS.SEQ
     - RO
     - 0
     - completion sequence number of that job
   * - ``0x3C``
     - 31:0
     - TRAP_SCORE
     - RO
     - 0
     - result score of that job's completion record

Profile staging and parameter sets
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 9 7 20 7 10 47

   * - Offset
     - Bits
     - Name
     - Access
     - Reset
     - Description
   * - ``0x4000 + 32*a + 4*(b/4)``
     - 31:0
     - MATRIX
     - RW
     - none
     - entries ``(a, b)`` to ``(a, b+3)`` for ``b`` a multiple of 4, entry
       ``(a, b+k)`` in byte ``k``
   * - ``0x4400``
     - 5:0
     - GAPS.Q1
     - RW
     - 0
     - gap open, first piece
   * -
     - 13:8
     - GAPS.E1
     - RW
     - 0
     - gap extend, first piece
   * -
     - 21:16
     - GAPS.Q2
     - RW
     - 0
     - gap open, second piece
   * -
     - 29:24
     - GAPS.E2
     - RW
     - 0
     - gap extend, second piece
   * - ``0x4404``
     - 2:0
     - PUBLISH.SET
     - RW
     - 0
     - a write publishes the staging to this set, a read returns the set of
       the last write, accepted or rejected
   * -
     - 8
     - PUBLISH.REJECTED
     - RO
     - 0
     - the last publish was rejected
   * -
     - 9
     - PUBLISH.BUSY
     - RO
     - 0
     - a publish copy is running
   * - ``0x4420 + 4*s``
     - 7:0
     - SET_STATUS[s].COUNT
     - RO
     - 0
     - jobs holding set ``s``
   * -
     - 8
     - SET_STATUS[s].VALID
     - RO
     - 0
     - set ``s`` has been published
   * -
     - 9
     - SET_STATUS[s].BUSY
     - RO
     - 0
     - set ``s`` is being copied

Each matrix byte holds one signed 7-bit entry in bits 6:0. Bit 7 is ignored
on a write and reads back as a copy of bit 6, so you can read an entry as a
signed byte. Entry ``(a, b)`` is the score of query symbol ``a`` against
target symbol ``b``.

Jobs in memory
--------------

All structures in memory are little-endian.

Sequences
~~~~~~~~~

A sequence is a window of residues at a byte address. Residue ``k`` of a
window (``k`` from 0) is stored as follows.

.. list-table::
   :header-rows: 1
   :widths: 20 30 50

   * - Alphabet
     - Byte
     - Bits
   * - DNA (2-bit)
     - ``base + k/4``
     - ``2*(k mod 4) + 1 : 2*(k mod 4)``, so the first base is in the low
       bits
   * - protein (5-bit)
     - ``base + k``
     - 4:0, bits 7:5 are ignored

DNA symbols are 0 to 3 and use entries 0 to 3 of the matrix. Query row ``i``
of the alignment (``1 <= i <= M``) is residue ``QUERY_START + i - 1`` of the
query window, and target column ``j`` is residue ``TARGET_START + j - 1`` of
the target window, so the aligned residues are
``window[start .. start + len - 1]``. A residue is inside its window when its
index is below the declared window length. The block reads only the 16-byte
beats that hold aligned residues inside the window.

Descriptor
~~~~~~~~~~

Descriptor ``n`` of queue ``q`` is the 64 bytes at
``DESC_BASE + 64*(n mod 2^RING_SIZE.DESC)``. The block reads it with one
burst of four beats.

.. list-table::
   :header-rows: 1
   :widths: 9 9 20 62

   * - Byte
     - Bits
     - Field
     - Description
   * - 0
     - 1:0
     - MODE
     - 0 global, 1 extension, 2 local
   * -
     - 2
     - TB
     - 0 score only, 1 traceback
   * -
     - 3
     - ALPHA
     - 0 DNA (2-bit), 1 protein (5-bit)
   * -
     - 5:4
     - BAND
     - band width: 0 is 64, 1 is 128, 2 is 256
   * -
     - 6
     - ZDROP_EN
     - Z-drop enable
   * -
     - 7
     - SCREEN
     - screen the job before it runs (see Screening)
   * -
     - 10:8
     - SET
     - parameter set, 0 to 7
   * - 2
     - 15:0
     - TAG
     - job tag, copied into the completion record
   * - 4
     - 15:0
     - ZDROP
     - Z-drop threshold, unsigned
   * - 6
     - 15:0
     - BONUS
     - end bonus, unsigned, used in extension mode only
   * - 8
     - 63:0
     - QUERY_BASE
     - byte address of query residue 0
   * - 16
     - 63:0
     - TARGET_BASE
     - byte address of target residue 0
   * - 24
     - 31:0
     - QUERY_WINDOW
     - declared query window length in residues
   * - 28
     - 31:0
     - TARGET_WINDOW
     - declared target window length in residues
   * - 32
     - 31:0
     - QUERY_START
     - residue index of query row 1
   * - 36
     - 31:0
     - TARGET_START
     - residue index of target column 1
   * - 40
     - 15:0
     - QUERY_LEN
     - ``M``, the number of query rows
   * - 42
     - 15:0
     - TARGET_LEN
     - ``N``, the number of target columns
   * - 44
     - 15:0
     - LIMIT
     - ``E``, the largest edit bound with which a screened job passes,
       unsigned
   * - 48
     - 63:0
     - RESULT_BASE
     - byte address of the result buffer (traceback jobs)
   * - 56
     - 31:0
     - RESULT_SIZE
     - result buffer size in bytes (traceback jobs)

Bits 15:11 of the halfword at byte 0, and bytes 46, 47 and 60 to 63, are
reserved. A job with SCREEN clear ignores LIMIT.
The block ignores them, and you should write them as 0.

Validation
~~~~~~~~~~

At dispatch the descriptor is checked in the order below. The first rule that
fails decides the outcome.

.. list-table::
   :header-rows: 1
   :widths: 6 64 30

   * - Rule
     - Check
     - Outcome when it fails
   * - 1
     - MODE is 0, 1 or 2
     - trap, cause DESC
   * - 2
     - BAND is 0, 1 or 2
     - trap, cause DESC
   * - 3
     - ZDROP_EN is 0 in global mode
     - trap, cause DESC
   * - 4
     - QUERY_LEN and TARGET_LEN are each 1 to 32,768 for DNA, 1 to 8,192
       for protein
     - trap, cause DESC
   * - 5
     - for a traceback job, RESULT_SIZE is nonzero and a multiple of 4
     - trap, cause DESC
   * - 6
     - for a traceback job, RESULT_BASE is a multiple of 4
     - trap, cause DESC
   * - 7
     - for a job with SCREEN set, MODE is global and TB is 0
     - trap, cause DESC
   * - 8
     - the band width equals the width of the group that picked the job
     - the job is parked, not trapped (see Width parking)
   * - 9
     - parameter set SET is valid
     - trap, cause SET

Rule 7 exists because the bound of the prefilter holds only for alignments
that reach the end corner, which an extension or local alignment need not
do. Window lengths and start offsets are not checked at dispatch. A residue
outside its window traps only when the job needs it (see Traps). A score-only
job ignores RESULT_BASE and RESULT_SIZE.

Completion record
~~~~~~~~~~~~~~~~~

The completion record with sequence number ``s`` is written with one burst of
four beats to ``CPL_BASE + 64*(s mod 2^RING_SIZE.CPL)``.

.. list-table::
   :header-rows: 1
   :widths: 9 9 18 64

   * - Byte
     - Bits
     - Field
     - Description
   * - 0
     - 3:0
     - CAUSE
     - trap cause, 0 when the job did not trap
   * -
     - 4
     - TRAPPED
     - the job trapped
   * -
     - 5
     - ZDROP
     - the job terminated on Z-drop
   * -
     - 6
     - LAST_OK
     - LAST_D is valid
   * -
     - 7
     - MQE_OK
     - the end-of-query maximum exists
   * -
     - 8
     - MTE_OK
     - the end-of-target maximum exists
   * -
     - 9
     - BONUS
     - the extension result is the end-of-query maximum plus the end bonus
   * -
     - 10
     - TB
     - the descriptor's TB bit, in every record of the job, a trap record at
       dispatch included, and 0 when the descriptor could not be read
   * -
     - 11
     - FILTERED
     - the job was screened and filtered, and did not run
   * -
     - 12
     - SCREENED
     - the job was screened
   * -
     - 13
     - INCOMPLETE
     - the screening walk ended on a bad residue, and the job passed
   * - 2
     - 15:0
     - TAG
     - TAG of the descriptor, 0 when the descriptor could not be read
   * - 4
     - 15:0
     - LAST_D
     - last committed anti-diagonal
   * - 6
     - 15:0
     - INDEX
     - descriptor index of the job
   * - 8
     - 15:0
     - SEQ
     - completion sequence number of this record
   * - 10
     - 3:0
     - QUEUE
     - queue number
   * - 12
     - 31:0
     - SCORE
     - result score, signed
   * - 16
     - 15:0
     - END_I
     - end cell row
   * - 18
     - 15:0
     - END_J
     - end cell column
   * - 20
     - 31:0
     - GMAX
     - global maximum, signed
   * - 24
     - 15:0
     - GMAX_I
     - row of the global maximum
   * - 26
     - 15:0
     - GMAX_J
     - column of the global maximum
   * - 28
     - 31:0
     - MQE
     - end-of-query maximum, signed
   * - 32
     - 15:0
     - MQE_J
     - its column
   * - 34
     - 15:0
     - MTE_I
     - row of the end-of-target maximum
   * - 36
     - 31:0
     - MTE
     - end-of-target maximum, signed
   * - 40
     - 31:0
     - OP_COUNT
     - number of operation records in the result buffer
   * - 44
     - 31:0
     - FIRST
     - byte offset of the first record in the result buffer
   * - 48
     - 31:0
     - CELLS
     - useful cells of the job up to LAST_D
   * - 52
     - 15:0
     - START_I
     - start cell row of the alignment (traceback jobs)
   * - 54
     - 15:0
     - START_J
     - start cell column of the alignment (traceback jobs)
   * - 56
     - 31:0
     - BOUND
     - ``B``, the edit bound of a screened job
   * - 60
     - 
     - 
     - reserved, written as 0

A field that is not valid is written as 0. For a job that did not trap,
SCORE and the end cell follow the chapter Alignment algorithm, section
Results by mode, LAST_D is the terminating anti-diagonal, and GMAX starts at
0 in cell (0, 0). The fields of a trapped job are given under Traps. Bits
15:14 of the halfword at byte 0 and bits 15:4 of the halfword at byte 10 are
written as 0.

A job that was screened has SCREENED set and BOUND equal to ``B`` in every
record it gets, its trap record included. A job that was not screened, or
that trapped at dispatch, writes SCREENED, FILTERED, INCOMPLETE and BOUND as
0. The record of a filtered job has FILTERED and SCREENED set and BOUND,
TAG, INDEX, SEQ and QUEUE filled in, and every other field 0. The record of
a job that passed screening is the record it would get without screening,
with SCREENED, INCOMPLETE and BOUND added.

Operation records
~~~~~~~~~~~~~~~~~

A traceback job writes its alignment as 32-bit operation records.

.. list-table::
   :header-rows: 1
   :widths: 12 18 70

   * - Bits
     - Field
     - Description
   * - 3:0
     - OP
     - 0 M (query residue against target residue), 1 I (query residue
       against a gap), 2 D (target residue against a gap)
   * - 31:4
     - LEN
     - run length, 1 or more

The records occupy the top of the result buffer. The last record is at byte
offset ``RESULT_SIZE - 4`` and the first at
``FIRST = RESULT_SIZE - 4*OP_COUNT``, or 0 when OP_COUNT is 0, so reading
from FIRST upward gives the alignment in forward order, from its start cell
to its end cell. Two adjacent records never have the same OP. Leading gaps
that the matrix boundary implies are included. The start cell is the end cell
less the total length of the M and I records in rows and of the M and D
records in columns. The completion record gives it as START_I and START_J. A
trapped job and a score-only job write them as 0, and an empty alignment
starts at its end cell (0, 0). The block writes only the bytes of the records, so the
buffer below FIRST is left unchanged. An empty alignment has OP_COUNT 0.

Job flow
--------

Queues and rings
~~~~~~~~~~~~~~~~

To set up queue ``q``, you write its ring bases and sizes while the queue is
idle, choose its home array with STEER and set CTRL.ENABLE, which makes it
running. To submit jobs, you write descriptors into the slots from DESC_PROD
onward and then write DESC_PROD one past the last of them. A descriptor slot
must keep its contents until the job's completion record is visible and the
queue has moved past it, because a halted queue may fetch it again. DESC_PROD
must therefore not run more than ``2^RING_SIZE.DESC`` ahead of the oldest
descriptor still in use. The completion ring needs no such care, because a
job is picked only when it has a free completion slot.

A completion record is visible when CPL_PROD has passed its sequence number.
Slots at and beyond CPL_PROD have undefined contents. After reading records
you write CPL_CONS forward, to at most CPL_PROD, which frees their slots. The
block does not check DESC_PROD or CPL_CONS against these limits.

Picking and dispatch
~~~~~~~~~~~~~~~~~~~~

Each group has one next-job slot. Whenever that slot is free, the group picks
one queue round-robin by queue number, starting after the queue it picked
last, among the queues that are eligible. A queue is eligible when all of the
following hold:

- CTRL.ENABLE of the block is set.
- The queue is running, not parked and has no steering change pending.
- Its home array belongs to the group.
- DESC_PROD differs from FETCH.INDEX.
- ``FETCH.SEQ - CPL_CONS`` (mod 2^16) is below ``2^RING_SIZE.CPL``, so the
  job has a free completion slot.

A queue whose PARKED bit was cleared because its group now has the parked
width goes ahead of the others, round-robin among such queues, until it is
picked or the partition changes again. Its next job is known to fit, so after
a partition change the new group fetches that job first instead of parking
jobs of other widths.

The pick owns the job. It takes FETCH.INDEX and FETCH.SEQ for the job,
increments both, and starts the descriptor read. From the pick until its
completion record has returned OKAY, or until it is squashed or parked, the
job is in flight.

A squash that covers a picked job before its descriptor has been handed to
the group ends the pick at once. The group can pick again in the next cycle
and takes the squashed queue first, and the descriptor's read data are
discarded when they return. Up to eight descriptor reads of all groups can be
outstanding, counting those of squashed picks.

The dispatch is the one cycle in which the descriptor is validated and its
parameter set acquired. A job that passes validation holds that one set, and
runs on that one group, until it completes. The next job of a group starts
at the earliest in the cycle after the current job's forward pass ends.

A forward pass that ends before the job's last anti-diagonal, on Z-drop, a
trap or a squash, takes none of the job's remaining residues, which are
dropped. After a Z-drop or a trap, the group computes anti-diagonal 0 of its
next job at most 21 cycles after the anti-diagonal on which the job ended,
which is the terminating anti-diagonal for a Z-drop and the trap's
anti-diagonal ``r`` (one past LAST_D) for a trap.
The cycles are counted between the direction bytes of the two anti-diagonals
at the output of the alignment core, with the next job dispatched and its
first residues waiting, and with the ended job's result taken as soon as the
core presents it.

Completion
~~~~~~~~~~

After termination a traceback job walks back and its records are written.
The completion record is issued once all record writes of the job have
returned OKAY. CPL_PROD advances past it in the cycle after its write returns
OKAY, and its parameter set is released in that cycle.

Screening
~~~~~~~~~

A global score-only job with SCREEN set is screened before it takes an
array. The prefilter of its group's leader computes the edit bound ``B`` of
the job (Alignment algorithm guide, Prefilter bound) while the job waits in
the group's next-job slot and the current job runs. A job whose ``B`` is
above LIMIT is filtered: it completes with a record marked FILTERED and never
runs. A job that passes runs exactly as it would without screening, and its
record carries ``B``. A job whose length difference is above LIMIT is
filtered at once, without reading its sequences.

The prefilter covers 64 diagonals of 4 columns per cycle, so a band of 64
takes 4 columns per cycle, a band of 128 takes 2 and a band of 256 takes 1,
as long as the sequences arrive fast enough. It reads both sequences through
its own read requester from their first aligned residue. Its reads are
metered for all four groups together: on average at most 6 bytes per cycle
of bursts (one 256-byte burst per 43 cycles) and at most 6 of the 16 reads
in flight, so descriptors and the streams of running jobs keep the rest.
When all four prefilters screen at once, DNA is screened at about 3 columns
per cycle each and protein at about 0.75. The job's slot fetches the first
bursts of both sequences as it does for any job, so a job that passes can
start at once and fetches only the rest for its run. A job filtered at once
fetches nothing. A screened job is ready
to start once it has passed and its first residues are in its slot.

Screening never traps. A bad residue that the walk needs (a read error or a
residue outside its window) ends the walk, and the job passes with its record
marked INCOMPLETE and its bound taken from the count so far (Alignment
algorithm guide, Prefilter bound). Its run then traps at the first
anti-diagonal that needs the bad residue, as for any job, and because a
global job needs every residue it always does. The trap record carries
SCREENED, INCOMPLETE and BOUND. A job filtered at once reads nothing and
cannot trap on its sequences.

A filtered job completes through its group leader's completion path, behind
the completion of every job picked earlier on that group. Its completion
record waits for its queue's turn like any other (Ordering rules), also while
an older job of the queue still runs on another group during a partition
change. Up to 8 filtered jobs per group wait there
for their turn. With those 8 places full, a filtered job keeps its slot and
the group picks nothing new until a place frees. A screened job holds its
parameter set from dispatch, counts as in flight, and releases the set when
its record returns OKAY, like every job.

Ordering rules
~~~~~~~~~~~~~~

- Jobs of one queue are picked in ring order and run on the group of the
  queue's home array.
- Completion sequence numbers are assigned at the pick, in pick order. A job
  that runs again takes a new number, except after a failed completion
  record (see Traps).
- CPL_PROD advances one record at a time in sequence order, and only when
  the record's write has returned OKAY. A completion record other than a
  trap record is issued only once CPL_PROD has reached its sequence number,
  that is after every earlier record of its queue has returned OKAY,
  whichever group ran each job. While it waits it holds its leader's
  completion path, and the completions behind it there wait with it.
- A trap record does not wait for earlier records. It is written into the
  slot of its own sequence number, beyond CPL_PROD, as soon as its trap
  commits, and becomes visible in order.
- A job writes its operation records only after the completion record of
  the previous job of its queue has returned OKAY.
- A squash removes a job from flight with no effect on memory. It marks the
  jobs it removes by queue and completion sequence number, and only read
  returns of marked jobs are dropped, so an older job of the same queue that
  is still streaming its sequences finishes normally. A squash always removes
  the job and every younger job of its queue, and the queue's FETCH.INDEX and
  FETCH.SEQ roll back to the oldest job removed. A removed job that holds a
  parameter set releases it when it leaves.
- Queues do not wait for each other. Between queues the order of completions
  is free.

Interrupts
----------

``irq`` is high when any bit of ``IRQ_STATUS & IRQ_ENABLE`` is set. It is
driven from a register, one cycle after the bit. Each IRQ_STATUS bit stays
set until you write 1 to it.

The pending bit of queue ``q`` is set by any of these events:

- Completion coalescing fires.
- The queue enters halted.
- A completion record of the queue fails to write (at its error response).

For coalescing the queue counts completion records made visible since the
count was last cleared, the records of filtered jobs included. When the count reaches COALESCE.COUNT, the pending bit
is set and the count clears, in the cycle in which CPL_PROD shows the record.
When COALESCE.TIMER is nonzero a timer starts as the count leaves 0, and when
it has run TIMER cycles with the count still nonzero, the pending bit is set
and the count clears. A count of 0 disables the first trigger and a timer of
0 the second. Writing COALESCE restarts neither. The count is compared with
COALESCE.COUNT only as a record becomes visible, so a COUNT written at or
below the count already reached sets the pending bit with the next record.
The timer is compared in every cycle, so a TIMER written at or below the
cycles it has already run sets the pending bit in the cycle after the write.

IRQ_STATUS.RECONF is set in the cycle a partition change takes effect.

Parameter sets
--------------

The block holds eight parameter sets. Each contains a 32 by 32 substitution
matrix of entries from -64 to 63 and the four gap costs Q1, E1, Q2 and E2
from 0 to 63. You write a set in two steps: fill the staging area (MATRIX and
GAPS), then write the set number to PUBLISH.SET.

A publish is accepted when all of the following hold in that cycle, and is
otherwise rejected, which sets PUBLISH.REJECTED and increments
STAT_PUBLISH_REJECTS:

- No publish copy is running.
- The set's SET_STATUS.COUNT is 0.
- No dispatch acquires that set in the same cycle.

An accepted publish clears PUBLISH.REJECTED and sets the set's VALID and
BUSY. The staging is copied into the set one matrix row per cycle. BUSY
stays set until the last row is written, at most 40 cycles after the accepted
write. A dispatch that names a busy set waits until BUSY clears and then
acquires the new contents. The staging
area keeps its contents, so you can publish it to another set next.

The staging matrix is RAM, so a reset leaves its words as they were, and
after power-up they are undefined until you write them. A reset clears GAPS.
After a reset you must write every MATRIX word of a set before you publish
it.

A set's SET_STATUS.COUNT rises at each dispatch that acquires it and falls
when a job that holds it releases it. That happens at the OKAY or error
response of the job's completion record, or when the job is squashed. A job
that traps at dispatch does not acquire its set.

A publish never stops an array. Parameter sets are not cleared by a queue
reset, and a set stays valid until the block is reset.

Reconfiguration
---------------

Partitions
~~~~~~~~~~

The four arrays form groups. A group is led by its lowest array, runs one
forward pass at a time and has the band width given below.

.. list-table::
   :header-rows: 1
   :widths: 12 18 40 30

   * - Code
     - Partition
     - Groups
     - Band widths
   * - ``3'b000``
     - 4x64
     - {0}, {1}, {2}, {3}
     - 64, 64, 64, 64
   * - ``3'b001``
     - 128+64+64
     - {0, 1}, {2}, {3}
     - 128, 64, 64
   * - ``3'b010``
     - 64+64+128
     - {0}, {1}, {2, 3}
     - 64, 64, 128
   * - ``3'b011``
     - 2x128
     - {0, 1}, {2, 3}
     - 128, 128
   * - ``3'b111``
     - 1x256
     - {0, 1, 2, 3}
     - 256

To change the partition you write its code to PARTITION. The write is
rejected, setting PART_STATUS.REJECTED and changing nothing, when the code is
not in the table or a change is already pending. A write of the code in force
with nothing pending has no effect. Otherwise PENDING is set and the change
drains only the affected arrays, those whose group differs between the two
partitions:

1. Jobs of the affected arrays that were picked but have not started are
   squashed back to their queues.
2. Jobs already running on the affected arrays finish their forward passes
   and walks. Their records and completion records are written afterwards as
   usual.
3. Meanwhile the leader of each new group picks, validates against the new
   partition and prefetches its first job (descriptor and first sequence
   bursts).
4. The partition changes as soon as the last forward pass and the last walk
   on the affected arrays have ended. The chain, the sequencers and the
   feeders take the new partition on one clock edge. In that cycle CURRENT
   takes the new code, PENDING clears and IRQ_STATUS.RECONF is set.
5. Each new group starts the first anti-diagonal of its first job within 64
   cycles of that end.

The drain ends in the first cycle from which every affected array is idle
(its STATUS.ACTIVE bit clear) and holds no job validated for the old
partition. PENDING clears within 3 cycles of that end. The 64 cycles of
step 5 run from the end of the drain to the cycle in which the direction
bytes of anti-diagonal 0 of the new group's first job leave the alignment
core. They apply to a job that was dispatched before the end of the drain
and whose first residues had arrived by then.

Arrays that are not affected keep running and lose no cycles. Their groups
pick in every cycle of the change, including the cycle after the write, and
their jobs start as they would without it. Only the leaders of affected
arrays skip the pick in the cycle after an accepted write.

A job being screened on an affected array has not started, so it is
squashed back with its slot in step 1. A drain never waits for screening. A
filtered job whose record waits in the completion path of an affected leader
has completed its work. It is written in its turn, and the drain ends only
once no such record waits on an affected array. A job that the leader of a
new group picks and filters during the drain is not such a record. It waits
in that completion path until the change takes effect, its start is
reported and its record written after the switch, and it does not hold the
drain. A screened first job of a new
group counts for step 5 once it has passed with its first residues in its
slot.

A queue that is halting or halted keeps its state, its ENABLE and its trap
registers across the change. The halt has already squashed its jobs younger
than the trapped job. A job older than the trapped job that waits to start on
an affected array is not squashed back, because its completion record must
come before the trap record, so it runs under the old partition and the
change takes effect after it. A trap that halts a queue while its squash-back
is still under way, or in the cycle in which the change is accepted, ends the
squash-back, and the halt's squash takes the jobs that it covered. After
RESUME or SKIP the queue's jobs run on the
group of its home array under the new partition, or park when their width
does not fit.

Steering
~~~~~~~~

A queue runs on the group that contains its home array. When you write a new
home to STEER while the queue has no job in flight, it moves at once. If it
has jobs in flight, STEER_PENDING is set and the queue is not picked until
they have all left flight, and it then moves and STEER_PENDING clears. A
second write while the change is pending replaces its target. No array stops
for a steering change. A job being screened, and a filtered job whose record
waits, are in flight, so the queue moves only after their records have
returned.

Width parking
~~~~~~~~~~~~~

A descriptor with a legal band width that differs from the width of the group
that validates it is not a trap. That is the group that contains the picking
leader's array under the partition in force, or under the pending partition
from the cycle after a change is accepted. The job returns to its queue without acquiring its set: FETCH
rolls back to it, PARKED is set and PARKED_BAND holds its width code. The
queue is not eligible while parked, and the group picks other queues. PARKED
clears as soon as the group of the queue's home array has width PARKED_BAND,
after a partition change is accepted or takes effect or a steering change
moves the queue, and PARKED_BAND then reads 0. A queue reset also clears
both. Only an illegal width code traps.

Traps
-----

A trap stops a job at a defined point. The job keeps everything up to that
point and nothing after it: no write of the job past the trap point reaches
memory. Causes found before or during the forward pass stop it at an
anti-diagonal, and the job's last committed anti-diagonal is the one before.

.. list-table::
   :header-rows: 1
   :widths: 6 14 45 35

   * - Code
     - Cause
     - Raised when
     - Trap point
   * - 1
     - TB_DEPTH
     - a traceback job has not terminated by the last anti-diagonal that the
       store holds, ``2^TB_DEPTH_LOG2 - 1``
     - anti-diagonal ``2^TB_DEPTH_LOG2`` (8,192)
   * - 2
     - WINDOW
     - a query row or target column that the job needs lies outside its
       declared window
     - the first anti-diagonal that needs the residue
   * - 3
     - DESC
     - a validation rule of cause DESC fails
     - before anti-diagonal 0
   * - 4
     - SET
     - the parameter set is not valid
     - before anti-diagonal 0
   * - 5
     - RESULT_OVF
     - the walk emits more records than fit in RESULT_SIZE
     - the first record that does not fit
   * - 6
     - AXI_READ
     - an error response on a beat of the descriptor, or on a sequence beat
       that holds a residue the job needs
     - before anti-diagonal 0 for the descriptor, otherwise the first
       anti-diagonal that needs a residue of the beat
   * - 7
     - AXI_WRITE
     - an error response to an operation record write
     - that write response

Query row ``i`` is needed from the first anti-diagonal on which the band holds
a cell ``(i, j)`` with ``1 <= j <= N``, and target column ``j`` from the first
on which it holds a cell ``(i, j)`` with ``1 <= i <= M``. A bad residue that
the job never needs, because the job terminates first, does not trap. When
two causes fall on the same anti-diagonal, the lower code wins. Before
anti-diagonal 0, a descriptor read error comes first, then DESC, then SET.

A cause on anti-diagonal ``r`` commits when the job has committed
anti-diagonal ``r - 1`` without terminating, or at once for ``r = 0``. A job
that terminates at or before ``r - 1`` (normally or on Z-drop) does not trap.
A traceback job whose last anti-diagonal is 8,191 therefore completes, and
one whose last anti-diagonal is 8,192 traps with LAST_D 8,191.

Trap record
~~~~~~~~~~~

The completion record of a trapped job has TRAPPED set and CAUSE given.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Trap point
     - Record contents
   * - before anti-diagonal 0
     - LAST_OK, MQE_OK and MTE_OK clear, all scores, cells and counts 0
   * - at anti-diagonal ``r``
     - LAST_D is ``r - 1`` (LAST_OK clear when ``r`` is 0). GMAX, MQE and
       MTE are the maxima up to LAST_D, SCORE and the end cell equal GMAX and
       its cell, CELLS counts up to LAST_D, OP_COUNT is 0
   * - RESULT_OVF
     - result fields as for a completed job. The records that fit are all
       written. They are the first ``RESULT_SIZE/4`` that the walk emits,
       which hold the end of the alignment, so OP_COUNT is ``RESULT_SIZE/4``
       and FIRST is 0
   * - AXI_WRITE
     - result fields as for a completed job, OP_COUNT 0. Record writes issued
       before the error response may have reached memory. No write of the
       job except its trap record is issued after the error response

The last beat of a trap record is accepted on the W channel within 300 cycles
of the cycle in which its faulting anti-diagonal would have started (before
anti-diagonal 0, of the dispatch, and for AXI_WRITE, of the error response),
whatever earlier jobs of the queue are doing. This holds with memory at
200 cycles of latency and 80% ready.

Halting
~~~~~~~

When a trap commits, the queue enters halting (from running or draining).
Its trap registers take the job's cause, descriptor index, sequence number,
last committed anti-diagonal and result score, with RECORD_FAILED clear. All
younger jobs of the queue are squashed, FETCH.INDEX is set to the trapped
job's descriptor index and FETCH.SEQ to one past its sequence number. The
trap record is written into its reserved slot. The queue enters halted, and
its pending interrupt bit is set, once the trap record is visible and all
squashed jobs have released their sets.

Failed completion record
~~~~~~~~~~~~~~~~~~~~~~~~

A completion record whose write returns an error cannot tell you anything,
so the queue's trap registers do instead. In the cycle after the error
response:

- TRAP_INFO.CAUSE takes the record's cause, or AXI_WRITE when it had none,
  and RECORD_FAILED is set. TRAP_POS and TRAP_SCORE take the record's values.
- The queue's pending interrupt bit is set.
- The job releases its parameter set.
- All younger jobs of the queue are squashed. FETCH.INDEX points at the
  failed job and FETCH.SEQ is rolled back to the failed slot.
- CPL_PROD does not pass the failed slot.
- The queue enters halting.

A STATUS read accepted in the cycle of the error response, or in the cycle
after it, still shows the earlier state. The queue becomes halted once its
squashed jobs have released their sets.

If an older job traps, or its completion record fails, while the queue is
halting for a younger job, the younger job is squashed with the rest and the
queue halts on the older one. The trap registers then describe the older job.
They keep their values until the next trap of the queue or a queue reset.

Queue states and commands
-------------------------

.. list-table::
   :header-rows: 1
   :widths: 6 12 82

   * - Code
     - State
     - Meaning
   * - 0
     - idle
     - not enabled and no job in flight
   * - 1
     - running
     - enabled, picks jobs
   * - 2
     - halting
     - a job trapped, younger jobs are being squashed and the trap record is
       not yet visible
   * - 3
     - halted
     - waits for resume, skip or reset
   * - 4
     - draining
     - ENABLE was cleared and jobs in flight are completing

Setting ENABLE moves an idle or draining queue to running. Clearing it moves
a running queue to draining, or straight to idle with nothing in flight, and
a draining queue becomes idle when its last job leaves flight. In halting and
halted ENABLE is stored and only takes effect on resume or skip.

The commands in CTRL act as follows.

.. list-table::
   :header-rows: 1
   :widths: 12 18 70

   * - Command
     - Accepted in
     - Effect
   * - RESUME
     - halted
     - the queue continues from FETCH.INDEX, so the trapped job runs again
       with sequence number FETCH.SEQ. That is a new slot after a trap and the
       same slot after a failed completion record
   * - SKIP
     - halted
     - FETCH.INDEX advances past the trapped job and the queue continues,
       so the next job takes FETCH.SEQ
   * - RESET
     - idle, halted
     - the queue becomes idle with ENABLE clear. DESC_PROD, FETCH,
       CPL_PROD, CPL_CONS, the trap registers, STATUS bits, the coalescing
       count and timer and the queue's IRQ_STATUS bit are cleared. Ring bases
       and sizes, STEER and COALESCE keep their values

After RESUME or SKIP the queue is running if ENABLE, as written in the same
write, is set, and idle otherwise. A command written in a state where it is
not accepted is ignored. It has no effect of its own, but it sets
STATUS.IGNORED and increments STAT_IGNORED. A write with more than one command
bit set is ignored in the same way, whatever the state. The ENABLE bit of a
CTRL write acts as in a write with no command bit, whether the command is
accepted or ignored, except that an accepted RESET leaves ENABLE clear.
Writes to DESC_BASE, CPL_BASE and RING_SIZE outside idle are ignored and
counted in the same way.

Statistics
----------

The statistics counters are 32 bits wide, read only, wrap at 2^32 and are
cleared by reset.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Counter
     - Counts
   * - STAT_BUSY[a]
     - cycles in which array ``a`` advances an anti-diagonal of a job,
       including anti-diagonals computed past the job's termination
   * - STAT_CELLS[a]
     - CELLS of each completion record whose write is issued, of a job that
       ran on a group led by array ``a``
   * - STAT_JOBS
     - completion records made visible, trap records included
   * - STAT_PUBLISH_REJECTS
     - rejected publish commands
   * - STAT_IGNORED
     - ignored queue commands and ring writes
   * - STAT_TRAPS
     - halts of all queues, on a trap or a failed completion record, with
       every queue that halts in a cycle counted
   * - STAT_SCREENED
     - completion records made visible with SCREENED set
   * - STAT_FILTERED
     - completion records made visible with FILTERED set

Every array of a group counts the same busy cycles as the group's leader,
because each anti-diagonal takes one cycle of all of them. A job that runs to
its last anti-diagonal adds exactly M + N - 1 to STAT_BUSY of every array of
its group. Cycles in which the job waits for residues or for the traceback
store are not counted, so this figure does not depend on memory timing. A job
that ends on Z-drop, a trap or an abort adds its anti-diagonals up to the end
(LAST_D + 1, or none when LAST_OK is clear) and the anti-diagonals computed
past the end, whose number depends on timing. A job squashed during its
forward pass adds the anti-diagonals computed before the squash.

STAT_CELLS counts a completion record in the cycle its write is issued, which
is before the record becomes visible. A record whose write then fails still
counts, because its forward pass ended before the write. A squashed job adds
no cells, wherever the squash finds it: in its forward pass, with its
completion waiting for the result writer, or with its record taken by the
result writer but its write not yet issued. The sum of STAT_CELLS therefore
equals the sum of CELLS over the completion records written, including those
whose write failed.

STAT_SCREENED and STAT_FILTERED count a record one cycle after STAT_JOBS
counts it, so a read in that cycle can see STAT_JOBS ahead of them by the
records of that cycle.

STAT_TRAPS counts every halt, including one of a queue that is already
halting. An older job that traps while its queue halts for a younger one
therefore adds a second count, and so does a trap record whose write fails.
STAT_TRAPS already includes a halt when you read the queue as halted.

Where requests meet
-------------------

The table lists the places where two requests can meet on one register,
index, parameter set or array, and what happens.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Requests
     - Outcome
   * - DESC_PROD write in the cycle of a pick of that queue
     - The pick sees the old value. A new descriptor is eligible from the
       next cycle.
   * - CPL_CONS write in the cycle of a pick, or of a completion of that
       queue
     - The pick's free-slot test sees the old value. The completion is not
       affected, because its slot was reserved at its pick.
   * - Publish in the cycle of a dispatch that acquires that set
     - The dispatch wins and acquires the old contents. The publish is
       rejected and counted.
   * - Publish of a set whose SET_STATUS.COUNT is nonzero, including in the
       cycle in which its last holder releases it
     - Rejected and counted. The publish sees the count before the release.
   * - Publish while a copy runs, to any set
     - Rejected and counted.
   * - Staging write (MATRIX or GAPS) during a publish copy
     - The write is not accepted until the copy has written its last row,
       so it cannot reach the set being copied. Register writes wait behind
       it.
   * - Dispatch naming a set that is being copied
     - The dispatch waits until the copy ends and then acquires the new
       contents.
   * - Dispatch naming a set that is not valid, in the cycle of an accepted
       publish of that set
     - The dispatch sees the set not valid and traps with cause SET.
   * - Dispatches of two groups acquiring one set in one cycle, or acquires
       and releases of one set in one cycle
     - All take effect. SET_STATUS.COUNT changes by the acquires less the
       releases.
   * - RESUME, SKIP or RESET written while the queue is running, halting or
       draining (or RESUME or SKIP while idle)
     - Ignored, STATUS.IGNORED set and STAT_IGNORED incremented. The ENABLE
       bit of the write acts as in a write with no command bit.
   * - A command written in the cycle in which the queue enters halted
     - The command sees the old state, halting, and is ignored.
   * - Two or more command bits in one CTRL write
     - Ignored and counted. The ENABLE bit of the write takes effect.
   * - RESET while a descriptor fetch of the queue is outstanding
     - A fetch is outstanding only for a job in flight, and RESET is accepted
       only with nothing in flight, so the RESET is ignored. A fetch of a
       squashed job returns and is dropped.
   * - Trap commit in the cycle in which ENABLE is cleared
     - The queue enters halting, with ENABLE stored clear.
   * - PARTITION write while a change is pending
     - Rejected, PART_STATUS.REJECTED set.
   * - Pick or dispatch on an affected array in the cycle a partition change
       is accepted
     - The job is squashed back to its queue if it has not started.
       Validation from the next cycle uses the new partition and the width
       of the group that contains the array, so a job in the dispatch stage
       of an array that no longer leads a group is parked or squashed back.
   * - STEER write while the queue has jobs in flight, or in the cycle of a
       pick of the queue
     - The picked job counts as in flight on the old group. The queue stops
       being picked and moves once its last job leaves flight.
   * - Counter read in the cycle of an increment
     - The read returns the value before the increment. The increment is not
       lost.
   * - W1C write in the cycle in which the same status bit is set again
     - The bit stays set.
   * - AXI4-Lite read and write to one register in one cycle
     - The read returns the value before the write.
   * - Read return for a job in the cycle in which that job is squashed
     - The return is dropped.
   * - Squash (a trap of an older job of the queue, a halt, a queue reset
       or a partition squash-back) of a job being screened
     - The walk is abandoned, the screening reads in flight are dropped when
       they return, the set is released and no record is written. RESUME
       screens the job again.
   * - Squash of a queue whose filtered job waits in a completion path
     - A filtered job that the squash covers is removed with no record and
       its set is released. An older filtered job of the queue is written.
   * - Publish in the cycle of the dispatch of a screened job
     - As for any dispatch, the dispatch wins and the publish is rejected.
   * - Screening verdict of a job in the cycle in which its queue is
       squashed
     - The squash wins. No record is written.
   * - Trap commits of different queues, or their completion records, in one
       cycle
     - Independent. The order between queues is free.
   * - A younger job's trap commits while an older job of the queue still
       walks or writes
     - The older job completes normally first. The trap record waits in its
       reserved slot and becomes visible after the older record.
   * - An older job traps, or its completion record fails, while the queue
       is halting for a younger job
     - The younger job is squashed and the queue halts on the older one.
