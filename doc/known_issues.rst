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
       pages are lost. Without it, mount could map flushed LBAs to torn slots.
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

Not yet built
=============

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - feature
     - reason
   * - Top level ``dcf_top``
     - not yet built; the top-level tests in ``dv/top`` are skipped until it exists, so no test
       has yet run through the top level
   * - Command front end
     - not yet landed
   * - Map arbiter and map cache
     - not yet landed; its microarchitecture is the one the pipeline model checks
   * - Journal (records, durability, barriers, throttle)
     - not yet landed
   * - Write allocator: holding table, records journaled again after a failure, early close on a
       refresh, resume after mount
     - the allocator is built for the main path; on a program failure it keeps the die's slots
       and skips the die, which waits for the health manager
   * - Valid tracker: erase gate, victim enrolment, GC bitmap reads, mount replay and count
       rebuild
     - the tracker is built for the main path and exposes the state changes these need
   * - Victim selector
     - not yet landed
   * - GC engine and pacing
     - not yet built
   * - Health manager
     - not yet built
   * - Checkpoint and roots
     - not yet built
   * - Mount sequencer
     - not yet built
   * - Format: checkpoint and first root
     - format clears DRAM and on-chip state but cannot commit its first root without the
       checkpoint unit, so a cut after format finds no root
   * - Format to valid tracker handshake
     - the format engine and the valid tracker were built against different handshakes; the
       two are joined when the top level is wired
   * - Registers: error counters, statistics, interrupts and ``o_irq``
     - those offsets answer ``PSLVERR`` until built
   * - Register header for firmware
     - not yet built; follows the register map
   * - Formal proofs, coverage and layout runs
     - not yet built; they need the units at the top level
   * - Mutants
     - only the shares of the landed units (common RTL, allocator, valid tracker, ports,
       registers, format) are drawn and run
   * - Write-amplification trace in the reference model
     - the model holds the allocation and victim rules but not yet the trace run that gives
       its own figure

Targets not yet measured
========================

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - target
     - reason
   * - Lookup rate on hits and on misses
     - the map cache is not yet built
   * - Write amplification within 5% of the reference model, free pool never below the reserve
     - needs GC, the allocator and the reference model
   * - Mount reads
     - needs the mount sequencer, and deviates as listed above
   * - Read rate at full size with and without background writes
     - needs the whole host path and the die port
