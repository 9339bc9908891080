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
       pages are lost. Without it, mount could map flushed LBAs to torn slots. It also reads the
       word line of each stream's mount pad in full, because a torn program can leave the summary
       page erased and other pages written, and a pad programmed there would meet pages that are
       not erased.
   * - A block retired after a failed mount pad is programmed again by a mount after a power cut
       that came before a mount succeeded, or after more than 256 failed pads under one checkpoint.
     - The failed pads are kept in a list in DRAM, which a power cut loses, because a mount that
       fails writes nothing to the media. A pad on a block that fails again fails that mount in the
       same way and is reported again.
   * - Mount also reads in full the word line below a tail word line whose summary is
       uncorrectable.
     - A PREV_DROPPED flag in an unreadable summary cannot be trusted, so the word line it would
       cover is checked again.
   * - A tail word line that completed before the cut loses its records when every slot of one
       of its pages has become uncorrectable.
     - A cut leaves each page of a torn program wholly uncorrectable or erased, so mount keeps a
       tail word line whose uncorrectable slots share a page with a good slot. A wholly
       uncorrectable page looks the same as a torn one, and the flushed LBAs of the other slots
       then read unwritten after mount. No test makes such a page.
   * - The free pool can drop below RESERVE when a re-drive needs a GC destination, when records
       that belong to no slot have no other place, when mount opens a fresh superblock for a
       stream that cannot resume in its old one, or when format or mount takes its superblocks.
     - Each needs a superblock to make progress, and before ``MOUNTED`` only the erase gate can
       return one to the pool once format or mount has filled it.
   * - A checkpoint whose image superblocks have so many bad blocks that the image needs more
       than the checkpoint allowance waits at the reserve for the gate.
     - The allowance is counted at nominal capacity. If every closed superblock is protected
       then, nothing leaves the gate and the block hangs. No test makes such an image.
   * - A stream stops, with ``FATAL_CAUSE`` 1, when program failures leave its superblock no die
       word line for a set of OPEN records, also when the superblock loses every member die
       before its first set is sent.
     - Mount follows a stream into its successor only through the OPEN records. Word line W-1
       waits until both sets are durable, so a stop needs failures on every member die of the
       superblock but at most one. A superblock with one member die, which is every superblock
       when ``NUM_DIES`` is 1, stops its stream at any program failure before both sets have
       programmed.
   * - A stopped stream holds up the writes of the other host stream until reset.
     - Both host streams share one path into the write allocator, and a stopped stream takes no
       further slot. The block has no degraded mode in which the other stream takes the stopped
       stream's writes, and a write has no error completion for it.
   * - The reference model journals one set of OPEN records per successor, not two.
     - The model was written before the second set. It counts four records fewer in the die word
       line of the second set, which can change the summary slots there and so its write
       amplification figure. The effect has not been measured.
   * - Utilization buckets use the nominal capacity of the build, not each superblock's own.
     - This avoids a divider or a per-superblock reciprocal. A superblock with retired blocks is
       rated as emptier than it is and may be chosen somewhat early.
   * - Handles of different write commands interleave only for writes that did not wait on a
       conflict when they were accepted.
     - A wait can pass through a read or a trim, so a looser rule let a younger write's handle
       block the port ahead of an older write's handles. The controller keeps acceptance order
       (interface specification, Write handle port).
   * - CI takes well over the thirty minutes aimed at.
     - The last CI run on record did not finish ``make test`` within its 120 minutes. Since then
       the top-level build makes only the shell's ports and the RAM models' arrays public, not
       every signal. With every signal public, Verilator treated nearly all of the block's
       combinational logic as written from outside and placed it in the input region that it
       evaluates on every call (74,458 lines of that region's code, against 21,134 now). The RAM
       models' reset check was a concurrent assertion over the array, so every evaluation copied
       each array whole (the map cache's data alone is 256 KiB); it is now an immediate assertion
       at the clock edge with the same rule. Together the two changes took ``test_top_cut``
       ``cut_after_open`` from 483 s to 203 s of wall time in runs started side by side, and the
       clock written at once (below) saves about a fifth more.

       ``.ci/run`` of this revision, before its last four commits, ran on an otherwise idle 8-core
       machine. Package installation and lint took about 4 minutes. ``make elab formal mutants``
       beside the tests passed (53 of 53 mutants killed or on the known list) and had ended within
       25 minutes. In ``make
       test`` every case but two had ended within 70 minutes, and five map error cases failed
       only because their bit injection could no longer reach the RAM arrays, which the last
       commits made public again (the five then passed in 126 s, build included). The
       write-amplification case, started first, ran for more than 80 minutes: about 24 minutes,
       build included, to its measurement at cycle 1.47 M, then more than 55 minutes in its end
       checks, whose bound is now lower (see its row under the failing tests). ``full_size_cut`` ran for more than 50 minutes under a mount bound that had grown
       with the pages of a full-size mount; its bound is fixed again. No two of the four
       top-level geometries can share a build: the map-error cases need 65,536 LBAs so that a
       cache set holds more lines than ways, more than the reduced geometry's 18,432 slots, and
       the write-amplification and full sizes are the test plan's.

       The Verilator model, not the testbench's Python, takes most of a top-level case's processor
       time. In ``test_top_cut`` ``cut_after_open`` a sampling profile put about 62% of the samples
       in the model and 35% in Python, and the largest function of the model is its
       input-combinational region, which Verilator runs at every evaluation. In ``test_top_basic``
       ``write_read_trim_flush`` (64,282 cycles) that region took 19% of the samples. Counted with
       a probe on the model's evaluation function, the basic case made 269,690 evaluations, 4.2 per
       cycle, because a deposited clock takes effect only after the simulator has evaluated the
       unchanged inputs once more in every half period. The clock is now written at once, and the
       case makes 141,124 evaluations, 2.2 per cycle: one at each falling edge, one at each rising
       edge and a second one after a rising edge at which the testbench changes an input. A clock
       with both phases needs at least two evaluations per cycle, so no further cut was tried.

       The testbench's exchange also reads a payload only when its valid is high, passes over the
       monitors of idle ports and writes its inputs only in cycles that change them. In pairs of
       runs of the basic case started together, the exchange change took 44.4 s of processor time
       against 46.4 s, which is within the noise, the clock written at once took 37.8 s against
       42.5 s, and both together took 36.8 s against 44.7 s. The count entries of the health
       manager and the bitmap buffer's word entries were rewritten so that their loops depend on
       registered state only. Their unit tests passed and the basic case ended at the same time,
       but the input-combinational region still took 19% of the samples, and the basic case took
       50.1 s against 50.1 s with the health manager's change and 50.9 s against 49.6 s with both,
       so the RTL was left as it was. Compiling the model's fast code at -O2 rather than -O1 took
       459 s of compiler time, and the basic case then took 105.5 s against 100.8 s, so -O1 stays.
       Verilator's threads were not tried, because CI already runs one simulation per core. The
       processor time of one case varied by a factor of two between runs (35 s to 105 s for the
       basic case at load averages of 17 to 31, with synthesis and other simulations running), so
       only runs started together are compared, and every pair named here ended at the same
       simulation time (192,847.5 ns). ``cut_after_open`` was not measured again, because at a
       load average of about 20 it reached only 132 us of its 933 us in 13 minutes.

       A top-level build (reduced geometry, 28 MB of C++ in 45 files) takes 28 s in Verilator and
       286 s of compiler time at -O1, and 263 s with the start-up code at -O0 as now. At -O0
       throughout it takes 139 s, but the basic case then simulates in 329 s of processor time
       instead of 61 s. Every build also compiled Verilator's run-time library (32 s, against 2 s
       for the design of the round-robin arbiter). It is now compiled once and copied, and a small
       unit test takes 15 s instead of 65 s. Under pytest -n 2, builds included, the longest unit
       tests took 800 s per geometry (write allocator), 580 s (front end), 467 s (mount), 346 s
       (victim selection at full size) and 327 s (map cache), and the 18 tests of the common RTL
       took 22 to 28 s each instead of 100 to 160 s. The lint, elaboration and formal steps take 85
       s, 190 s and 85 s of processor time. Each of the 53 mutants runs a unit test file, 7 of them
       the write allocator's, and its simulation ends at the first failing test. Tests and mutants now start longest first. These figures were taken
       on the shared build machine at a load average of about 35, where a wall time is two to four
       times that of a quiet machine, and the whole CI run was not repeated.

       The 25 checkpoint and cut cases that now stop after format or at their first mount will take
       longer once they pass. Each runs up to 20,000 cycles of traffic per cut or checkpoint and
       then a mount with a read-back check. At the basic case's 800 cycles per second of processor
       time, 50,000 to 200,000 cycles each would add 25 to 100 minutes of processor time, or about
       3 to 12 minutes of CI on 8 cores.
   * - The full-size read-rate runs measure one trace of 2,048 reads each.
     - Verilator evaluates the full-size design at a few hundred to a few thousand cycles per
       second, so a longer trace would not fit the CI time.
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
     - In the last full ``make test`` (eight workers, coverage on) the ``soak_failures`` seeds took
       about 140 s each, and ``soak_cuts`` seeds 1 to 3 took 934, 1,162 and 629 s, because every
       mount writes the whole sort area first. A longer run (``DCF_SOAK_FACTOR``)
       keeps GC running for more of it, and has not been made.

Not yet built
=============

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - feature
     - reason
   * - Mount: retirement of a block whose erase fails in a fresh superblock
     - not built; such a mount fails with ``FATAL_NO_OPEN_PLACE``
   * - The GC stream does not take a superblock from the reserve for records that have no
       other place.
     - Only a re-drive waiting for a GC-stream slot marks a GC pool request for the reserve.
   * - The erase gate's waiting count and the health manager's lost-slot report have no
       register
     - no register field is specified for them yet
   * - Valid tracker: DRAM error handling
     - the tracker flags a DRAM error response and uses the data as returned
   * - Journal: barrier drain flip, DRAM error retry
     - barriers compare against the target sequence only
   * - Mutants of the checkpoint unit
     - none drawn yet. The mount sequencer's share (M72 to M75 and M77 to M79) is in the table.
       M76 left it when the tail check replaced its line
   * - Layout
     - only synthesis and pre-placement timing are run (Synthesis and timing)

Failing and held tests
======================

Every case below runs in CI as an expected failure, so a fix shows as an unexpected pass.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - test
     - reason
   * - ``dv/top/test_top_gc_wa.py`` ``wa_random_overwrite``
     - fails its 5% check: write amplification 24.90 against 15.42 for the model with the
       checkpoint unit, with 447 victims against 279, 76,673 relocation slots against 47,630 and
       4,704 checkpoint slots against 2,688. An earlier tree gave 17.19 with 308 victims and
       3,360 checkpoint slots, and the tree before the format and read-back mends gives the same
       24.90, so the rise came with an earlier change and has not been traced. The block keeps the checkpoint allowance in the free pool and starts checkpoints when
       protected superblocks hold up reclaim, and the reference model does neither yet. Before
       those rules it gave 15.96, and its end checks then did not finish. A run that read the status
       registers found GC stopped and the dies idle after the last write, with the read-back of
       the LBAs not yet started about 80,000 cycles later, so the wait is in the first steps of
       the end checks, and GC is not the cause. Under a bound of 500,000 cycles the end checks ran
       for more than an hour of wall time, most of it in the testbench's Python, which set the
       length of the whole CI run. The bound is now 100,000 cycles, too short for a read-back of
       all 87,700 LBAs, so the case cannot pass until the cause is found and the bound raised.
       A profile of the end checks put 76% of the samples in Python and 0.3% in the model, most of
       it in the NAND model's event queue, at roughly 50 to 100 cycles per second. The NAND model
       schedules another wake-up of a die (``try_start``) on every call made while a plane is
       busy, and each wake-up that finds the plane busy again schedules one more, so with many
       reads queued to the two dies of this geometry the queue fills with duplicates. That is the
       likely cause of the slow end checks and is not yet fixed
   * - ``dv/top/test_top_cut.py`` ``full_size_cut``
     - a full-size mount from the format root, whose image is fresh, first writes zero to the
       whole 7.5 GB map and to the bitmap of every superblock (design specification, Checkpoint
       load), about 469 M DRAM beats, which no simulation of the full-size block reaches. The case
       ends at its 50,000-cycle mount bound
   * - ``dv/top/test_top_soak.py`` ``soak_failures``, seed 3
     - the program of die 0, block 13, word line 4 at cycle 198,768, which holds the hot
       stream's OPEN records for superblock 15, fails on plane 1. The run goes on, but at the end
       the block still holds 47 buffer references with every die idle (e.g. handle 0x214f). All
       of them are GC read buffers of a walk still running while every die is idle, and they are
       released later in the end checks. The buffer check waits for every die to be idle, not for
       GC to stop. With a wait for GC to stop before it the case passes, but that wait makes
       ``throttle_during_checkpoint`` end at the progress watchdog in its end reads, which is not
       yet understood
   * - ``dv/top/test_top_gc_rate.py`` ``read_rate_with_writes_capacity``
     - at full size a superblock holds about 2 M slots, so no victim can be made in a simulation
       and GC never runs under the writes; the rate with writes and GC idle is printed
   * - Mutant M16 (map cache clean walk)
     - survives: the fault only delays the report that a clean has finished, and the
       specification gives no timing for it, so no test can tell
   * - Mutant M20 (victim selector score tree)
     - survives: generations differ in age, the low part of the compared key, so no tie reaches
       this compare. An eqy run at a small geometry found the fault equivalent, but no script in
       the repository repeats that proof, so the row is listed here and not waived.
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
   * - Records journaled again after a program failure wait without end, and the block hangs,
       while the host hot, GC and host cold streams all wait at once.
     - Records that set no slot have only those streams' filling die word lines as places, and
       each stream waits for a successor, its OPEN records, a pacing grant or a free staging
       buffer of the die it opens next. The journal stages two buffers per stream and die, so
       two failed die word lines of one stream and die during one read-back keep that stream
       waiting. No case has been seen to fail this way.
   * - A stream that waits at a die for a journal staging buffer sends records that set no slot
       elsewhere for as long as both buffers of that die are in use.
     - ``dwl_open_full`` reports both buffers in use, failed or not. A stream opens a die only
       once that die's previous die word line has completed, so without a failed buffer the
       report is clear there. With one failed buffer, the other can still wait a few cycles for
       the journal to take its status, and records go to the GC or cold stream for those
       cycles, which can cost a padded die word line later. No test counts such cycles.
   * - The checkpoint that mount takes in place of its root is abandoned when the pool is empty
       before ``MOUNTED``, and only the mount unit testbench reaches that step.
     - A top-level case would need nine mounts without a checkpoint between them. A checkpoint
       abandoned after it has taken some superblocks, which then go to the gate, is not run
       either.
   * - A superblock that stays queued in the erase gate before ``MOUNTED`` keeps
       ``no_superblock`` low, so a mount whose checkpoint request then finds the pool empty
       waits instead of failing.
     - The report waits for the gate's queue to empty, because a superblock that leaves it can
       still be granted. No run shows a gated superblock that cannot leave during mount.
   * - After a format that leaves the pool empty, the host hot stream stopped programming the
       die word lines of word line 3 that it had assigned, while it waited for a successor.
     - Seen once while the case ``mount_without_fresh_superblock`` was being built (superblocks
       2 to 27 bad, hot writes only, 33 writes in flight and no word line 3 program within
       19,136 cycles). The committed case writes only up to word line W-3 and flushes. Whether
       those programs must go ahead while the successor waits has not been settled from the
       documents.
   * - The end-of-case buffer check waits for every die to be idle, not for GC to stop.
     - A GC walk can leave every die idle while its relocations still hold read buffers, which
       the check then reports (``soak_failures`` seed 3). A wait for GC to stop before the check
       passes that seed, but two quiet waits back to back then outlast the progress limit at
       short NAND timings unless the quiet span counts from the last progress. That pair of
       changes has been run on the throttle, GC, basic and checkpoint cases only.
   * - A sticky media loss found after a cut drops the data outcome of the LBA in the reference
       model even when the lost slot is a stale copy.
     - Mount's tail check also reads slots of data that GC has since moved, so the model can
       reject a correct read of the moved copy. No case has been seen to fail this way.
   * - A stream starts its next program only after every slot beat of its current program has
       transferred.
     - Slot beats wait on their die's ready bit, so a die that drops its ready bit in the middle
       of a program holds up that stream's other programs. Other streams and erases go on.
   * - A slot beat offered while its die was ready but passed over at the die port for a host
       read is held until taken.
     - Beats after the first must be held, so the allocator sends no other die command until
       that die is ready again.
   * - A refresh starts once its superblock is ``CLOSED``, without a separate wait for the map
       updates of its slots.
     - ``CLOSED`` is set only after the last die word line is confirmed, and no unit reports
       outstanding map updates per superblock.
   * - The valid tracker applies ``COLLECTING`` to a superblock in any state but ``GATED``.
     - A GC candidate that passed the gate and reached ``FREE`` or ``OPEN`` between the engine's
       read and its update would be marked and walked. The window is a few cycles against a gate
       that waits for durable records and a drained read epoch, and no test reaches it. The
       tracker should take ``COLLECTING`` only from ``CLOSED``.
   * - Read counting holds the front end, GC engine, allocator, checkpoint unit and mount
       sequencer off the die port while the count event queue is nearly full.
     - Programs and uncounted reads wait as well as counted reads and erases, because the hold
       takes every ready bit of those units. The hold starts only above one new count word per
       25 cycles.
   * - Every mount writes the whole sort area as holes before its scan.
     - That is ``SORT_SIZE`` x 256 beats, 2,097,152 with the 8,192 pages that the testbench sets
       to stay above the reset value of ``SEQ_SPAN_MARK``, so each mount at the top level is a
       long simulation.
   * - Mount takes an entry of the failed-pad list as its own when the entry holds the magic, the
       S0 of the checkpoint being mounted and zero in its other bits.
     - After a power cut the list is whatever the DRAM holds, so a stale or random entry that
       matches by chance (about 98 bits must agree) would mark a good block bad. A reset while
       mount writes an entry loses that entry.
   * - The two format cases at a high ``RESERVE`` read back only their own writes and skip the
       usual end check.
     - At those thresholds the pool stays at the reserve after format, so GC stays active and a
       checkpoint it asks for can never take a superblock, and the usual end check waits for both
       to stop.
   * - A duplicate write's handles cannot be told apart from the original's.
     - Both carry the same tag, and the host must send none for the duplicate.
   * - The map cache pipeline model grants a client at most every other slot.
     - The arbiter's two-request queue per client and the drop of a younger operation after a
       reject were added after the model and are checked only by the unit testbench.
   * - The journal reads back the first record of each summary slot to fill its header.
     - This costs one DRAM round trip per seal and no storage.
   * - The journal reads back one failed die word line at a time, with one burst of up to eight
       records in flight.
     - Later failed die word lines wait for their turn, which lengthens the hold over the durable
       sequence. Program statuses are taken meanwhile.
   * - A read-back beat with a DRAM error response loses its record.
     - The journal raises its DRAM error and does not read the beat again, so a trim, poison or
       RETIRE in it is not journaled again.
   * - The journal's release input frees a failed staging buffer whether or not its read-back
       has ended, and waits for good if the read-back has already freed the buffer.
     - Nothing drives it (``dcf_top`` ties it off), and failed buffers are otherwise freed when
       their read-back ends.
   * - Outputs are not checked at the first clock edge of the power-up reset.
     - The flops still hold their random initial state at that edge. Every valid and ready
       output is gated with the reset, and the check runs from the first edge of every later
       reset.
   * - Common FIFO assertions can fire at time 0 under random initial state.
     - They sample before the first reset edge when a testbench releases reset at time 0; every
       testbench holds reset from time 0.
   * - A victim with a few stale slots holds pacing on although it earns no grant.
     - Only a victim with no stale slot turns pacing off. One whose count leaves a few slots
       short of its data slots earns nothing either (v + v/8 covers them), so host writes wait
       until a later victim earns a grant or the pool reaches GC_STOP.
   * - The GC engine walks victims that have no stale slot while the pool is at or below
       GC_START.
     - Such a walk frees no room, and the GC stream pad and summaries of its copies cost a few
       slots each time, so GC started well above the number of superblocks holding stale data
       keeps relocating until the host writes make some. Above GC_START, GC stops after one such
       walk. The pacing test sets GC_START back before its end checks for this reason.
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
   * - Each time the GC engine goes idle after relocating, and PAD_CYCLES after the first
       relocation since the last pad, one partly filled GC die word line is padded.
     - The padding slots add to write amplification, and the write amplification run has not
       been repeated with the pad.
   * - The failure report queue of the health manager (FAIL_DEPTH) is sized for the programs and
       erases of the allocator that can await status, and the checkpoint unit reports into it too.
     - Image programs follow one another without waiting for status, so their number in flight
       has no fixed bound. Only failed commands take an entry, and an assertion reports an
       overflow, but no test fails more than one image program at a time.
   * - All program failures in flight share one hold of the durable sequence.
     - A barrier waits until every failure is settled and every record numbered before the last
       of them is durable, so a run of failures delays every flush and erase-gate barrier.
   * - The erase gate asks the holding table only, not the stream slot tables.
     - Failed slots that wait in a stream slot table for room in the holding table are not seen,
       so a superblock whose count is zero (every such slot dead) could leave the gate before
       they have moved. Found by reading the code, not by a test.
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
       read; only scan records and sort entries are read ahead, and summaries are read one slot
       at a time. Mount time therefore grows with the records since the last committed S0. At
       the reduced geometry the two mounts of ``soak_cuts`` seed 3, both from the format root,
       took 477,804 and 554,712 cycles, and the mounts of ``ninth_resume_position`` grew from
       about 220,000 cycles for the first to about 465,000 for the eighth. The top-level tests
       therefore bound a mount at 400,000 cycles plus 1,000 for each summary or tail-check page
       and 400 for each record that the reference model finds in the summaries, and a mount
       that stops making progress is ended by the progress watchdog. Mount time is not measured
       at full size.
   * - Mount and the checkpoint unit are tested at reduced geometries only.
     - Their unit testbenches run at 4 dies and 2 planes, and neither runs at full size.
   * - A GC or refresh walk that starts after a checkpoint has written its superblock table and
       clears an orphan before that superblock's bitmap is programmed leaves the rebuilt count
       one above the bitmap after a mount from that checkpoint.
     - The rebuild takes the table count for a superblock that replay did not touch and that
       the table does not show ``COLLECTING``, and an orphan clear carries no record. Such a
       superblock cannot reach a zero count.
   * - The soak makes no orphan and injects no error on bitmap, bad-block table or journal
       staging accesses.
     - At ``small`` the whole map stays in the map cache, so fills meet only unwritten lines. The
       valid tracker and the journal have no DRAM error handling yet, and a GC bitmap error
       quarantines its victim, which the small geometry cannot spare for long.
   * - ``RELOCATIONS`` and ``CAS_FAILED`` are checked exactly only where no host change raced the
       relocation.
     - A relocation whose LBA was written or trimmed between the GC read and the program of its
       copy may commit on either side of that change, and the ports do not show which. Such
       relocations are checked as a range (8 of 552 in ``relocation_statistics``).
   * - ``MAP_HITS`` and ``MAP_MISSES`` are not checked one by one.
     - A hit depends on the lines that the map cache holds, which the ports do not show, so only
       their sum is checked against the map operations that the testbench counts.

Targets not yet measured or not met
===================================

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - target
     - state
   * - Coverage of 90% of the RTL's lines and branches, and the test plan's cover points
     - not met for branches and cover points. Over the 162 simulations of ``make test``,
       ``make coverage`` gives 97.3% of the line points (7,664 of 7,878), 88.0% of the branch
       points (38,513 of 43,780) and 69 of the 75 cover properties, with no exclusion. The
       expected misses are listed in ``scripts/coverage.py``. The test plan's cover points are
       prose and are not yet tied to named cover properties, so they are not counted.
   * - Write amplification within 5% of the reference model, free pool never below the reserve
     - not met. With superblocks protected from their open, the checkpoint allowance in the
       pool (4 superblocks at this geometry) and checkpoints started when protected superblocks
       hold up reclaim, the block gives 24.90 against 15.42 for the model on the same trace
       (62% apart), with 447 victims against 279, 4,704 checkpoint slots against 2,688 and the
       free pool never below 3 with RESERVE 2 (``make test``, ``dv/top/test_top_gc_wa.py``). It
       gave 17.19 with 308 victims on an earlier tree, and the rise has not been traced. The
       reference model has neither rule yet. Fourth attempt, after the count of stream
       opens restarted at the checkpoint of format: on the same trace the block gives 15.96 and
       the model with a checkpoint unit 15.42 (3.5% apart), with 286 victims against 279, 2,688
       checkpoint slots on both sides and 371 padding slots against 114, and the free pool never
       below the reserve (lowest 2, reserve 2) (``make test``, ``dv/top/test_top_gc_wa.py``). The
       case's end checks after the measurement did not finish (see the failing tests). Third attempt, with the checkpoint unit wired in and each
       successor taken at word line W-2: on the same trace the block gives 17.02, the model with
       a checkpoint unit 15.42 and the model without one 11.05. The block walked 304 victims
       against the model's 279 (mean valid fraction 0.891 against 0.889), and wrote 3360
       checkpoint slots against 2688 and 408 padding slots against 114. The free pool was never
       below the reserve (lowest 2, reserve 2) (``make test``, ``dv/top/test_top_gc_wa.py``). The
       cause of the remaining gap is not yet found. Second attempt, like for like: on the test's shortened trace
       (fill of N, then N/12 one-block overwrites, measured over the last half) the block gives
       14.11 and the model without a checkpoint unit 11.05, with the free pool checked in every
       cycle and never below the reserve (lowest 5, reserve 2) (``make test``,
       ``dv/top/test_top_gc_wa.py``). The model with a checkpoint unit gives 15.42, and 14.68
       with its checkpoint slots left out. Victims agree (mean valid fraction 0.884 against
       0.882); the block walked more of them (269 against 207) because its successor rule then
       held three more superblocks out of the pool, and with that rule the model gives 13.96.
       First attempt: 14.06 against 16.19 for a model that counted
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
       (+831.6 ps, after its die offer was registered), die port (+273.2 ps), DRAM port
       (+690.2 ps) and health manager (+829.8 ps) meet 3.0 ns (``make synth SYN_TOP=<module>``,
       Synthesis and timing, Results), and so do the checkpoint unit (+555.2 ps) and the mount
       sequencer (+683.8 ps). The front end and the allocator miss it alone: the front end by
       208.6 ps on 7,884 endpoints, from ``i_trim_credit`` into the read tracker's state through
       52 levels, and the allocator by 109.0 ps on 122 endpoints with its wait for a journal
       staging buffer (67.7 ps on 121 before it), from ``i_dies_ready`` to ``o_die`` through 31
       levels in the 1,200 ps that the input and output delays leave. The allocator as built,
       whose cold stream also takes records that set no slot, has not been synthesized. The
       journal's run has not finished after two attempts; the second was stopped after 74
       minutes, on its buffer table (Synthesis and timing, Technology mapping of the large
       units). The full-size ``dcf_top`` was not run again. The unit runs do
       not bound paths that cross two units combinationally. ``dcf_top`` at the reduced geometry
       misses 3.0 ns by 849.4 ps on 7,076 endpoints, worst from ``i_die_ready`` through the
       allocator's die choice and the die port to ``o_die_beat`` (``make synth SYN_TOP=dcf_top
       SYN_PARAMS=...``, Synthesis and timing, Results). At full size the unit runs give about
       1,270 ps for the allocator's part and 930 ps for the die port's, within the 1,200 ps
       that the port delays leave. Neither unit registers that path yet. The front
       end's handle queue now decides each handle's owner at its transfer, from ``i_handle`` through
       256-way selects of the command table into its per-entry count enables, and that path has not
       been through synthesis.
   * - Mount reads
     - not met, by the tail-check pages (see the deviations). The power-cut cases check every
       page that mount reads against the model of the reads it may make. At the reduced geometry
       (4 dies, 2 planes, 6 word lines) the three mounts of ``random_cuts`` seed 1 read 214, 345
       and 535 pages: 21 root probes, 4 image pages, 69, 176 and 318 summary reads and 120, 144
       and 192 tail-check pages, with nothing else. The mount of ``cut_during_checkpoint_root``
       read 342 pages, 144 of them for the tail check, and that of
       ``cut_during_checkpoint_segments`` 286 pages, 108 of them for the tail check. Those of
       ``lost_record_orphan`` and ``retired_die_in_checkpoint`` read 191 and 214 pages, 90 and 78
       of them for the tail check.
