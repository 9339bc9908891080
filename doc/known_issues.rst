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
   * - Handles of different write commands interleave only for writes that did not wait on a
       conflict when they were accepted.
     - A wait can pass through a read or a trim, so a looser rule let a younger write's handle
       block the port ahead of an older write's handles. The controller keeps acceptance order
       (interface specification, Write handle port).
   * - CI takes well over the ten minutes aimed at.
     - The front end's Verilator build alone takes about ten minutes, the top level builds at two
       geometries, and every mutant rebuilds its unit. No compile cache is used.


Not yet built
=============

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - feature
     - reason
   * - GC engine, pacing and erase gate
     - not yet built; without them a drive that is overwritten past its spare space stops
       taking writes, and the victim selector is not yet wired into the top level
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
   * - Valid tracker: erase gate, GC bitmap reads, mount replay and count rebuild, DRAM error
       handling
     - the tracker flags a DRAM error response and uses the data as returned
   * - Journal: records journaled again after a program failure, barrier drain flip, DRAM
       error retry
     - a failed die word line's records stay non-durable and are reported for the health
       manager; barriers compare against the target sequence only
   * - Mutants
     - the shares of the GC engine (2), the health manager (1) and the mount sequencer are not
       yet drawn, because those units are not built

Failing and held tests
======================

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - test
     - reason
   * - ``dv/top/test_top_gc.py`` ``overwrite_into_gc``
     - not started: it overwrites several times the spare space and needs the GC engine
   * - ``dv/top/test_top_program_fail.py`` ``overwrite_while_program_fails``
     - not started: it needs the holding table and re-drive of the health manager
   * - ``dv/tb/test_models.py`` ``test_write_amplification_at_plan_geometry``
     - expected to fail: at the test plan's geometry (2 dies, 2 planes, 512 superblocks, 4 word
       lines) one checkpoint image needs 552 pages because every per-superblock bitmap part starts
       on a fresh page, four checkpoint superblocks hold 192, so no checkpoint commits, nothing
       loses protection and the model's run stalls after the fill. The test plan's geometry or the
       checkpoint image layout must change.
   * - ``dv/top/test_top_random.py`` ``random_traffic_backpressure`` and
       ``dv/top/test_top_reset.py`` ``reset_in_traffic``
     - fail and are not started in CI: the buffer port carries a retain of handle 0x0002, which
       the buffer manager model does not hold to the block (after a reset in traffic, a handle
       forfeited at the reset). Retains come only from the allocator's in-flight read query, so
       the query answers a hit it should not; not yet traced.
   * - ``dv/top/test_top_full.py`` ``read_rate_nominal``
     - fails and is not started in CI: 1.67 M reads per second at full size with the nominal NAND
       timings, against the 3.4 M target; the cause is not yet found.
   * - ``dv/top/test_top_basic.py`` ``overwrite_while_program_awaits_status``,
       ``handle_order_overlapping_writes``, ``handle_order_interleaved_writes``;
       ``dv/top/test_top_random.py`` ``random_traffic``; ``dv/top/test_top_reset.py``
       ``reset_idle``, ``reset_with_program_beats_half_sent``; ``dv/top/test_top_full.py``
       ``lookup_rate``, ``read_latency``, ``write_read_trim_flush``
     - not started in CI: they passed in an integration copy of the tree but have not been rerun on
       this tree since its last changes, and a hang would hold CI until a watchdog of many
       simulated milliseconds. Only ``write_read_trim_flush`` and ``immediate_errors`` of
       ``dv/top/test_top_basic.py`` run at the top level in CI.
   * - Mutant M16 (map cache clean walk)
     - survives: the fault only delays the report that a clean has finished, and the
       specification gives no timing for it, so no test can tell
   * - Mutant M20 (victim selector score tree)
     - survives the victim selector's tests; a tie may never reach that compare, which is not
       yet shown

Weaknesses found and not yet fixed
==================================

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - weakness
     - reason and effect
   * - The victim selector drops list events when its 64-entry event queue is full.
     - The valid tracker's event stream has no backpressure. A burst of more than about 80
       list-changing events faster than one per 4 cycles (for example protection ending on many
       superblocks at one checkpoint) loses events, and a superblock can stay on or off a list
       until its next event. An assertion flags the overflow.
   * - The victim selector's close epoch can be one epoch old for two closes within 2 cycles of an
       epoch end.
     - The tracker samples the epoch at close time.
   * - The front end frees the entry of a command rejected for range, zero length or not-ready two
       cycles after acceptance, before its completion transfers.
     - A host that reuses that tag within that window gets it accepted instead of
       ``DUPLICATE_TAG``.
   * - A duplicate write's handles cannot be told apart from the original's.
     - Both carry the same tag, and the host must send none for the duplicate.
   * - The allocator offers one die command at a time.
     - A program waiting for a busy die holds up the allocator's other programs and erases.
   * - The DRAM port's registered AXI valid outputs can be high in the first cycle of a reset.
     - The reset is synchronous, so they are low from the first clock edge in reset. No transfer
       is accepted then only if the DRAM side is also in reset, as the interface specification
       requires of the interconnect.
   * - RAM wrappers can be written in the first cycle of a reset.
     - Enables come from control state that is undefined until the first edge in reset. The
       address checks are held off in reset. Units that read RAM contents after reset without a
       valid flag in flops are exposed (see the reset test above).
   * - The map cache pipeline model grants a client at most every other slot.
     - The arbiter's two-request queue per client and the drop of a younger operation after a
       reject were added after the model and are checked only by the unit testbench.
   * - The journal reads back the first record of each summary slot to fill its header.
     - This costs one DRAM round trip per seal and no storage.
   * - Common FIFO assertions can fire at time 0 under random initial state.
     - They sample before the first reset edge when a testbench releases reset at time 0; every
       testbench holds reset from time 0.

Targets not yet measured
========================

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - target
     - reason
   * - Write amplification within 5% of the reference model, free pool never below the reserve
     - needs the GC engine; the model's own trace run exists but fails at the plan's geometry
       (see above)
   * - Mount reads
     - needs the mount sequencer, and deviates as listed above
   * - Read rate at full size with background writes
     - needs the GC engine
   * - Read lookups at the top level (one every 8 cycles with every lookup missing, one every 2
       on hits)
     - measured by ``dv/top/test_top_full.py`` ``lookup_rate`` in an integration copy (6.94 and
       2.00 cycles), not yet rerun on this tree; the map cache's own testbench measures both in
       ``make test``
   * - Read rate at full size, reads only
     - missed: 1.67 M reads per second against 3.4 M (see above)

