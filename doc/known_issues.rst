============
Known issues
============

Each line is a missed target, a deviation or a feature not yet built, with its reason. A release
has none of the features missing and no known data corruption or hang.

Deviations
==========

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - issue
     - reason
   * - Mount reads pages beyond the summaries, which the mount-read target does not allow.
     - The tail check reads each die's tail word line in full (every member plane, all three
       pages) because a torn or failed program can leave the summary page readable while data
       pages are lost. Without it, mount could map flushed LBAs to torn slots. The mount test
       will report the count of tail-check pages beside the target.
   * - Mount also reads in full the word line below a tail word line whose summary is
       uncorrectable.
     - A PREV_DROPPED flag in an unreadable summary cannot be trusted, so the word line it would
       cover is checked again.
   * - A successor superblock is lost if the summary holding its OPEN records later becomes
       uncorrectable.
     - OPEN records are kept in one die word line of the predecessor, and no second copy is
       written. Data in the successor, flushed data included, cannot be found by mount then.
   * - The free pool can drop below RESERVE when a re-drive needs a GC destination, when records
       that belong to no slot have no other place, or when mount opens a fresh superblock for a
       stream that cannot resume in its old one.
     - Both cases need a superblock to make progress. The write amplification run, which checks
       the pool against RESERVE, has no program failure and no cut.
   * - Utilization buckets use the nominal capacity of the build, not each superblock's own.
     - This avoids a divider or a per-superblock reciprocal. A superblock with retired blocks is
       rated as emptier than it is and may be chosen somewhat early.
   * - Handles of different write commands interleave only for writes that did not wait on a
       conflict when they were accepted.
     - A wait can pass through a read or a trim, so a looser rule let a younger write's handle
       block the port ahead of an older write's handles. The controller keeps acceptance order
       (interface specification, Write handle port).
   * - CI takes well over the thirty minutes aimed at.
     - The top level builds at four geometries (reduced, map-cache, write-amplification and full
       size, about 4 to 7 minutes each), the full-size read-rate runs take 5 to 15 minutes each,
       and the write-amplification run alone takes more than 15 minutes. No compile cache is used.
       On an 8-core machine ``make test`` took 60 minutes and ``.ci/run`` took 84 minutes in
       all, its mutant step included.
   * - The full-size read-rate runs measure one trace of 2,048 reads each.
     - Verilator evaluates the full-size design at a few hundred to a few thousand cycles per
       second, so a longer trace would not fit the CI time.
   * - A superblock is not protected when a stream opens it.
     - Protection ends only when a checkpoint commits, and the checkpoint unit is not wired into
       ``dcf_top``, so protection at open would keep every superblock from GC. Nothing relies on
       it yet, because there is no power-loss recovery. It returns when the checkpoint unit is
       wired (design specification, Protection).
   * - A stream takes its successor superblock as soon as it opens a superblock, and each stream
       takes one at format.
     - The specification asks for the successor before the first die word line of word line
       W-2, which the block meets early. The idle cold and GC streams then hold two superblocks
       each for the whole run, and GC starts with a smaller free pool. This is the cause of the
       write amplification miss below.
   * - The checkpoint unit takes a stream position's member mask from the bad-block table when
       the checkpoint starts, not from the superblock's open.
     - A block retired after the open is then missing from the root's mask, and mount would not
       scan that die.
   * - The erase gate takes the map cache's next sequence number at entry as the bound that its
       clearing records must pass, not the newest clearing record's own number.
     - Valid-tracker operations carry no sequence number. The bound is never below the true one,
       so a superblock can only wait longer.
   * - A GC victim whose count reaches zero during its walk stays ``COLLECTING`` until the walk
       ends.
     - Reads and clears of the walk may still be in flight, and they must not reach a superblock
       that has been erased and opened again.
   * - Pacing is off while the victim selector has no eligible superblock.
     - Host writes would otherwise wait for grants that no victim can earn, while no superblock
       could close to become one.
   * - The read tracker's 256 x 31-bit PPA table is built from flops, and synthesis allows
       arrays up to 8,192 bits in flops for it.
     - Every entry's die field is read in each cycle to pick host die reads, so no macro can
       hold the table.
   * - The write-amplification run does not fit fifteen minutes.
     - The fill of the test plan's geometry alone takes about 850,000 cycles, 16 to 28 minutes
       at the simulation rate of a shared machine.
   * - The soak's ten-minute aim per seed is not shown, and GC runs only in the later part of
       each run.
     - The soak ran on a machine loaded well past its cores, at 110 to 170 cycles per second:
       ``soak_gc`` took 333,502 cycles and ``soak_failures`` 385,753 (seed 1), about 30 minutes
       each. A longer run (``DCF_SOAK_FACTOR``) keeps GC running for more of it, and has not
       been made.

Not yet built
=============

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - feature
     - reason
   * - Checkpoint unit and mount sequencer in ``dcf_top``
     - both are built (``dcf_checkpoint``, ``dcf_mount``) and pass their own testbenches, but
       neither is wired into the block. Wired alone, the checkpoint unit makes format commit a
       root, and a restart after a reset must then mount, which needs the mount sequencer and
       its receiving ports in the valid tracker (replay and rebuild), the allocator (stream
       resume) and the registers. There is no power-loss recovery yet, format commits no root,
       and the GC engine's checkpoint requests and the tracker's protections have no consumer
       or source.
   * - Mount: a fresh superblock for a stream whose mount pad does not fit (L + 2 > W - 2)
     - not built; such a mount fails with ``FATAL_NO_OPEN_PLACE``
   * - Mount: chains that start at a root's resume positions
     - the scan has no input for them; this matters only once mount can open fresh superblocks
   * - Mount: a checkpoint instead of a ninth resume position
     - not built; such a mount fails with ``FATAL_ROOT_WRITE``
   * - Records that set no slot in a failed die word line (trims, poisons, RETIRE and OPEN
       records) are not journaled again.
     - The journal frees the failed staging buffer when the durable hold ends without reading
       them back, so a mount could miss them.
   * - A failed die word line that holds OPEN records stops its stream at the successor.
     - The successor's programs stay gated until those records are durable, and they are not
       journaled again.
   * - The GC stream does not take a superblock from the reserve for a re-drive.
     - The free pool grants the GC stream only above ``RESERVE``, and the allocator sends no
       re-drive request. The top-level test of a failed last word line of a GC destination runs
       with the pool above the reserve.
   * - Erase gate: the holding-table condition
     - the holding table exists, but the erase gate has no input for it; the durable hold keeps
       the gate's clearing records from becoming durable until the re-driven copies have
       programmed
   * - Health manager: a failed poison of a lost GC slot does not clear the victim bit
     - there is no path from the health manager to the tracker's victim clear, so such a victim
       ends quarantined; the GC walk end also does not wait for a lost slot's poison
   * - Register inputs without a source: ``ERR_SUMMARY_LOST``, ``SUMMARY_LOST``,
       ``CHECKPOINT_DONE``, ``CHECKPOINT_FAIL``, mount done and fail
     - the mount sequencer and checkpoint unit are not wired, so the inputs are tied low
   * - The erase gate's waiting count, the health manager's lost-slot report and dropped
       read-count events have no register
     - no register field is specified for them yet
   * - Valid tracker: mount replay and count rebuild, DRAM error handling
     - the mount sequencer's replay and rebuild outputs have no receiving side yet; the tracker
       flags a DRAM error response and uses the data as returned
   * - Journal: barrier drain flip, DRAM error retry
     - barriers compare against the target sequence only
   * - Mutants of the checkpoint unit
     - none drawn yet; the unit is not wired and its testbench is new. The mount sequencer's
       share (M72 to M79) is in the table
   * - Layout
     - only synthesis and pre-placement timing are run (``doc/synthesis.rst``)

Failing and held tests
======================

Every case below runs in CI as an expected failure, so a fix shows as an unexpected pass.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - test
     - reason
   * - ``dv/top/test_top_gc_gate.py`` ``gate_read_epoch``
     - with every die idle after the final flush, GC destination die word lines stay
       unprogrammed and hold 83 buffer references, and the bitmap still changes during the end
       reads because GC relocates again. The GC stream pad did not change the outcome, so the
       cause is another one and is not yet found
   * - ``dv/top/test_top_gc_wa.py`` ``wa_random_overwrite``
     - runs to its end with the free pool never below the reserve, and fails its 5% check: the
       block's write amplification is 14.11 against 11.05 for the model without a checkpoint
       unit (see the targets below)
   * - ``dv/top/test_top_checkpoint.py``, all eight cases
     - the checkpoint unit is not wired into ``dcf_top``, so format reports mounted with no root
       on the media and ``ROOT_SEQ`` 0, and each case stops at its first root check
   * - ``dv/top/test_top_cut.py``, all seventeen cases (three random seeds and
       ``full_size_cut`` among them)
     - the mount sequencer is not wired into the block, and without the checkpoint unit format
       leaves no root to mount from
   * - ``dv/top/test_top_soak.py`` ``soak_cuts``, seeds 1 to 3
     - the checkpoint unit and the mount sequencer are not wired into the block, so format
       commits no root and the case stops at its first root check
   * - ``dv/top/test_top_gc_rate.py`` ``read_rate_with_writes_capacity``
     - at full size a superblock holds about 2 M slots, so no victim can be made in a simulation
       and GC never runs under the writes; the rate with writes and GC idle is printed
   * - ``dv/top/test_top_map_errors.py`` ``orphans_cleared_by_gc``
     - it asks for a checkpoint, which the block cannot commit without the checkpoint unit
   * - Mutant M16 (map cache clean walk)
     - survives: the fault only delays the report that a clean has finished, and the
       specification gives no timing for it, so no test can tell
   * - Mutant M20 (victim selector score tree)
     - survives: generations differ in age, the low part of the compared key, so no tie reaches
       this compare. An eqy run at a small geometry found the fault equivalent, and the table
       already holds its two waivers.
   * - Mutant M30 (victim selector place RAM enable)
     - survives: the extra read of the place RAM falls in an idle cycle whose data no stage
       uses, which is not yet shown equivalent


Weaknesses found and not yet fixed
==================================

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - weakness
     - reason and effect
   * - A stream starts its next program only after every slot beat of its current program has
       transferred.
     - Slot beats wait on their die's ready bit, so a die that drops its ready bit in the middle
       of a program holds up that stream's other programs. Other streams and erases go on.
   * - A slot beat offered while its die was ready but passed over at the die port for a host
       read is held until taken.
     - Beats after the first must be held, so the allocator sends no other die command until
       that die is ready again.
   * - A GC victim request waits while the victim selector's event queue holds entries.
     - A request is accepted only with the queue empty and the list engine idle, so list events
       arriving at one per 4 cycles or faster hold it back for as long as they last.
   * - The GC engine reads the victim bitmap directly from DRAM, not through the tracker's
       coalescing buffer.
     - A closed victim takes no set, and a set still buffered at close only leaves the victim
       quarantined, so no slot is lost, but the victim is not erased.
   * - A refresh starts once its superblock is ``CLOSED``, without a separate wait for the map
       updates of its slots.
     - ``CLOSED`` is set only after the last die word line is confirmed, and no unit reports
       outstanding map updates per superblock.
   * - A GC candidate that reaches the erase gate between the GC engine's read and its
       ``COLLECTING`` update is still walked.
     - The tracker refuses the update, but the engine does not learn of it. Found by reading the
       code, not by a test. The walk's compare-and-swaps can then only fail, and its clears meet
       unset bits, so no valid slot is lost, but the reads may reach a reopened superblock.
   * - A duplicate write's handles cannot be told apart from the original's.
     - Both carry the same tag, and the host must send none for the duplicate.
   * - The map cache pipeline model grants a client at most every other slot.
     - The arbiter's two-request queue per client and the drop of a younger operation after a
       reject were added after the model and are checked only by the unit testbench.
   * - The journal reads back the first record of each summary slot to fill its header.
     - This costs one DRAM round trip per seal and no storage.
   * - Outputs are not checked at the first clock edge of the power-up reset.
     - The flops still hold their random initial state at that edge. Every valid and ready
       output is gated with the reset, and the check runs from the first edge of every later
       reset.
   * - Common FIFO assertions can fire at time 0 under random initial state.
     - They sample before the first reset edge when a testbench releases reset at time 0; every
       testbench holds reset from time 0.
   * - While GC is active and every eligible victim is full, host writes wait.
     - A victim with no stale slot earns no grant, so with GC_START set above the number of
       superblocks that hold stale data, writes stop although the pool is well above the
       reserve. Seen at the top level with GC_START 24 right after format.
   * - The health manager drops read-count events when its queue of 16 is full.
     - A sustained rate above one new count word per 25 cycles under-counts read disturb; the
       drops are counted on an output that has no register yet.
   * - The health manager deduplicates refresh requests over the last eight superblocks only,
       and takes a lost slot's member planes from the current bad-block table.
     - A repeat past eight is merged by the GC engine's queue. A die word line written before a
       later retirement of its highest plane gives an unreadable summary and a quarantine.
   * - ``POISONED`` does not count an entry of a dirty victim line written back poisoned after a
       double-bit error.
     - The execute stage gives no count of such lanes; ``ERR_ECC_DOUBLE`` counts the event.
   * - The allocator does not reset its stream positions.
     - The top level shows a stream's position as 0 unless the stream is open, so the registers
       read 0 after reset.
   * - The map pipeline Murphi model has no shared DRAM read channel or fill buffer.
     - It could not find the read-data deadlock that the fill buffer removes.
   * - GC progress is proved only by a bounded check of 60 cycles from reset, at one die, with
       every ready high and answers arriving at once.
     - With answers up to 3 cycles late, walks at two dies run past 60 cycles without a
       relocation, and deeper or unbounded runs did not finish within minutes
       (``doc/formal.rst``).
   * - One map update per written block is proved only for the map cache's commit stage.
     - The front end and allocator are checked in simulation only, by a bind module at the top
       level that reports a lost update through the progress watchdog.
   * - The compare-and-swap proof leaves out double-bit errors and fills or evictions of the
       watched line, and draws entry values from 16 values.
     - Without those limits the solver spent its time in the SECDED logic and did not finish.
   * - A GC engine fault that keeps a finished walk in ``VICTIM_WALK`` passes every GC engine
       unit test.
     - Only the ``gc_progress`` proof catches it.
   * - Each time the GC engine goes idle after relocating, one partly filled GC die word line is
       padded.
     - The padding slots add to write amplification, and the write amplification run has not
       been repeated with the pad.
   * - All program failures in flight share one hold of the durable sequence.
     - A barrier waits until every failure is settled and every record numbered before the last
       of them is durable, so a run of failures delays every flush and erase-gate barrier.
   * - A stream passes over a die whose failed slots are still moving to the holding table only
       while the table is full.
     - Otherwise it waits, at most about one cycle per data slot (up to 48 slots).
   * - The DRAM port's burst address tables (64 read and 32 write entries, an ID compare and a
       rank count in one cycle) have not been through synthesis timing.
     - Only lint and Yosys elaboration were run on them; the unit synthesis of the DRAM port
       was run before they were added.
   * - Mount reads every summary of the scanned superblocks at least twice.
     - RETIRE records are marked in a first pass so that every tail check sees them, whichever
       chain holds them. The pages read are the same, so the mount-read count is unaffected.
   * - Mount replay, and the scan's release of records to the sort area, wait one DRAM round
       trip per map record.
     - The map read-modify-write and the sort-entry check before each write wait for their
       read; only scan records and sort entries are read ahead. Mount time is not measured at
       full size.
   * - The mount sequencer reports DRAM error responses without an address.
     - Its error detail carries only the cause.
   * - Mount and the checkpoint unit are tested at reduced geometries only.
     - Their unit testbenches run at 4 dies and 2 planes; neither runs at full size, and the
       top-level cut test at full size needs hours of simulation for its count rebuild once
       mount is wired (16.8 M bitmap beats).
   * - The soak makes no orphan and injects no error on bitmap, bad-block table or journal
       staging accesses.
     - At ``small`` the whole map stays in the map cache, so fills meet only unwritten lines. The
       valid tracker and the journal have no DRAM error handling yet, and a GC bitmap error
       quarantines its victim, which the small geometry cannot spare for long.
   * - The soak injects no program failure on a die word line whose summary holds OPEN records.
     - Such a failure stops the stream at its successor (Not yet built, above), which would end
       every seed in the progress watchdog. The soak counts the programs it passed over.
   * - ``dv/top/test_top_reset.py`` ``reset_in_traffic`` checks a command in the first cycle
       after reset while the host model still applies backpressure.
     - Whether the command is presented in that cycle then depends on the random draw; the
       fixed seed presents it.
Targets not yet measured or not met
===================================

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - target
     - state
   * - Write amplification within 5% of the reference model, free pool never below the reserve
     - missed after two attempts. Second attempt, like for like: on the test's shortened trace
       (fill of N, then N/12 one-block overwrites, measured over the last half) the block gives
       14.11 and the model without a checkpoint unit 11.05, with the free pool checked in every
       cycle and never below the reserve (lowest 5, reserve 2) (``make test``,
       ``dv/top/test_top_gc_wa.py``). The model with a checkpoint unit gives 15.42, and 14.68
       with its checkpoint slots left out. Victims agree (mean valid fraction 0.884 against
       0.882); the block walks more of them (269 against 207) because its successor rule holds
       three more superblocks out of the pool (see the deviations). With the block's successor
       rule the model gives 13.96. First attempt: 14.06 against 16.19 for a model that counted
       checkpoint slots. The model's figure for the plan's run is 14.05, and 11.03 without a
       checkpoint unit (``dv/tb/test_models.py``).
   * - Read rate at full size with writes and GC underneath
     - not measured with GC running, because no victim can be made at full size in a
       simulation. With 512 writes underneath and GC idle, capacity timings, the block gave
       4.12 M reads/s against 5.35 M reads only (``dv/top/test_top_gc_rate.py``, run on a
       branch before the erase gate and pacing were merged)
   * - Synthesis and timing of ``dcf_top`` at 333 MHz
     - not measured after two attempts. The first flat run was stopped in ABC after 45
       minutes; the second, with the large units kept as modules, passed the memory check (138
       macros) and was stopped after 84 minutes with ABC on its third module, on a loaded
       machine. Alone, the map cache (+155.4 ps), valid tracker (+309.8 ps), GC engine
       (+831.6 ps, after its die offer was registered), die port (+273.2 ps) and DRAM port
       (+759.5 ps) meet 3.0 ns (``make synth SYN_TOP=<module>``, ``doc/synthesis.rst``). The
       front end, allocator, journal, health manager, checkpoint unit and mount sequencer have
       not been synthesized alone.
   * - Mount reads
     - needs the mount sequencer wired into the block, and deviates as listed above. The model already computes the
       reads a mount may issue, and the test plan gives the checks.
