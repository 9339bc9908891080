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
   * - CI takes well over the ten minutes aimed at.
     - ``.ci/run`` took 34 minutes on an 8-core machine, 23.5 of them in ``make test``. The top
       level builds at two geometries (about 4 and 6.5 minutes at two compile jobs), and the
       full-size read-rate runs take 5 to 15 minutes each. No compile cache is used.
   * - The full-size read-rate runs measure one trace of 2,048 reads each.
     - Verilator evaluates the full-size design at a few hundred to a few thousand cycles per
       second, so a longer trace would not fit the CI time.

Not yet built
=============

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - feature
     - reason
   * - GC engine wiring in ``dcf_top``, pacing in the allocator and the erase gate
     - the GC engine is built and tested alone (``dv/unit/gc_engine``) but not yet connected, and
       the allocator does not yet take its host grants; without them a drive that is overwritten
       past its spare space stops taking writes
   * - GC engine summary lookup and poison after an uncorrectable or erased victim read
     - the slot is reported on the engine's lost-slot port, which has no consumer until the health
       manager exists, so such a victim ends quarantined
   * - Health manager (bad-block retirement, holding table, re-drive, poisoning, read disturb)
     - not yet built; on a program failure the allocator keeps the die's slots and skips the
       die, and the failed slots are never re-driven
   * - Checkpoint and roots, mount sequencer
     - not yet built; there is no power-loss recovery, and format commits no root
   * - Registers: error counters, statistics, interrupts and ``o_irq``
     - those offsets answer ``PSLVERR`` and ``o_irq`` is tied low
   * - Register header for firmware
     - not yet built
   * - Formal proofs, coverage, synthesis and layout runs
     - not yet built
   * - Write allocator: records journaled again after a failure, early close on a refresh,
       resume after mount
     - these wait for the health manager and the mount sequencer
   * - Valid tracker: erase gate, mount replay and count rebuild, DRAM error handling
     - the tracker flags a DRAM error response and uses the data as returned
   * - Journal: records journaled again after a program failure, barrier drain flip, DRAM
       error retry
     - a failed die word line's records stay non-durable and are reported for the health
       manager; barriers compare against the target sequence only
   * - Mutants
     - the shares of the health manager (1) and the mount sequencer are not yet drawn, because
       those units are not built

Failing and held tests
======================

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - test
     - reason
   * - ``dv/top/test_top_gc.py`` ``overwrite_into_gc``
     - not started: it overwrites several times the spare space and needs the GC engine wired
       in; host writes stop after about 70,000 cycles and the progress watchdog ends the test,
       which costs more than a minute of wall time
   * - ``dv/top/test_top_program_fail.py`` ``overwrite_while_program_fails``
     - runs and fails: it needs the health manager's holding table and re-drive, so the failed
       slot's handle is never released and the progress watchdog ends the test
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
   * - A change of a GC candidate's state between the GC engine's read and its ``COLLECTING``
       update is overwritten.
     - The tracker's state update is unconditional. A compare-and-set update is needed once the
       erase gate moves superblocks itself.
   * - The GC grant counter is held at zero instead of going negative if both host streams take
       more than it holds in one cycle.
     - Each stream sees only the registered count. An assertion flags the case.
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
   * - The GC engine has not been synthesized or timed.
     - No synthesis run has been made yet.

Targets not yet measured
========================

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - target
     - reason
   * - Write amplification within 5% of the reference model, free pool never below the reserve
     - needs the GC engine wired in. The model's own figure for the plan's run is 13.89 over the
       last 2N blocks, with the free pool never below 3 (``make test``,
       ``dv/tb/test_models.py``)
   * - Mount reads
     - needs the mount sequencer, and deviates as listed above. The model already computes the
       reads a mount may issue, and the test plan gives the checks.
   * - Read rate at full size with background writes
     - needs the GC engine
