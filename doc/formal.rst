===================
Formal verification
===================

Three properties of the block are proved with SymbiYosys on small harnesses, and each is also
written as concurrent SVA that Verilator checks in simulation. Yosys reads the design through
``read_slang`` with ``SYNTHESIS`` defined, so the RTL's own concurrent assertions are left out of
the proofs, and the harnesses state their properties as immediate assertions on history that
they keep themselves. ``make formal`` runs every proof, and ``make formal.<name>`` runs one. A
proof that fails, ends undecided or runs past 600 seconds fails the target.

.. list-table::
   :header-rows: 1
   :widths: 22 26 16 16 20

   * - proof
     - harness
     - engine
     - depth
     - result
   * - ``map_cas``
     - ``dv/formal/dcf_map_cas_formal.sv``
     - smtbmc, yices
     - k-induction, 3
     - proved, about 15 s
   * - ``map_commit_once``
     - ``dv/formal/dcf_map_commit_formal.sv``
     - smtbmc, yices
     - k-induction, 3
     - proved, about 2 s
   * - ``gc_progress``
     - ``dv/formal/dcf_gc_progress_formal.sv``
     - abc bmc3
     - bounded, 60 cycles
     - no violation, about 1 min

Every proof file also has a ``cover`` task that must reach the case the property is about (two
racing compare-and-swap operations, a commit split over two stall cycles, a relocation and a
finished victim), so a proof cannot pass because its assumptions exclude the case.

The concurrent versions are bind modules under ``dv/sva/``. The top-level testbench compiles every
file there into its build, so all three run in every top-level test.

.. list-table::
   :header-rows: 1
   :widths: 30 25 45

   * - bind module
     - bound into
     - checks
   * - ``dcf_map_cas_sva``
     - ``dcf_map_cache``
     - At every commit the entry seen is the one the previous commit to that LBA left, or the
       poison value after a double-bit error. A compare-and-swap changes its entry exactly when
       the entry equals its expected value. Of two compare-and-swap operations on one LBA with
       one expected value, the second loses when the first wrote a different value.
   * - ``dcf_write_once_sva``
     - ``dcf_top``
     - Every host-stream map update commits for a block of a write in flight, no block is
       updated twice, and a write that completes with ``OK`` has exactly ``nlb`` updates.
   * - ``dcf_gc_progress_sva``
     - ``dcf_gc_engine``
     - The bound of the GC progress proof, counted over prompt cycles only.

Compare-and-swap commit
=======================

The harness holds the back half of the map cache pipeline (D, E, C and W, one stage per cycle,
with the same stall and phase rules as ``dcf_map_cache``) around the real ``dcf_map_execute`` and
``dcf_map_commit``. It models one data macro word, the watched entry, at a way, set and LBA that
are chosen freely during reset and then held. The word is written only by W and read at D into a
registered output, as the macro is. Operations entering D are free, including their kind, path,
LBA, expected and desired values, ECC state and the stalls of the journal and valid-tracker
channels.

A reference value of the watched entry is updated at every commit of an operation on its LBA by
the specification's rules (update writes the desired value, trim unmaps, a compare-and-swap writes
the desired value only if the entry equals the expected one, a lookup leaves it). The proof shows:

* every operation on the LBA sees at commit the value that the operations before it in commit
  order left, and its ``changed`` flag and new value follow the rules above;
* the macro word holds the encoded reference value whenever W is not writing it;
* a write that changes the stored entry comes from an update, a trim, or a compare-and-swap whose
  expected value equals the stored entry;
* a failed compare-and-swap raises no journal record, so it takes no sequence number;
* of two compare-and-swap operations on the LBA with one expected value, the later one in commit
  order fails if the earlier one wrote a different value. Commit order is sequence order, so
  exactly one of two racing operations wins, and it is the first.

Assumptions:

* Expected, desired and starting entry values differ only in the poison flag and the three low
  address bits. The logic only compares and copies entries, so sixteen values stand for all of
  them. Without this the solver spends its time on the SECDED code.
* A read of the watched word may flip at most one bit, so double-bit errors, poison and refetch
  are left to the unit testbench. Other words read as zero.
* The line holding the watched entry stays in its way, so fills and evictions are not modelled.

The proof is unbounded (k-induction at depth 3). It needs strengthening invariants that the
harness asserts alongside the properties: the stage of each phase, the registered read matching
the word, and the reference value carried by C and W.

One update per written block
============================

A host write of ``nlb`` blocks passes three units before its updates reach the map: the command
front end turns it into ``nlb`` write blocks, the write allocator gives each block a slot and one
map update request, and the map cache commits each accepted request. The proof covers the last
step. Its harness drives ``dcf_map_commit`` with a free operation held at C while the stage stalls,
as in the cache, and counts the handshakes of the operation at C. It proves that every operation
leaves commit exactly once and returns a result one cycle later, and that one that changed its
entry sends exactly one journal record, and one valid-tracker operation when its old or new entry
is mapped, whatever the stalls of the two channels, and one that did not change sends neither. The
counts match the commit stage's own sent flags, which closes the induction at depth 3. The map cache's own assertion that accepted
operations equal returned ones plus those in flight covers the steps before commit in simulation.

The front end and allocator steps have no proof yet. The chain is checked end to end in simulation
instead, by ``dcf_write_once_sva`` at the top level. It records each write that the front end will
run and the LBAs of its blocks, attributes each host-stream update committed by the map cache to
the oldest write in flight on its LBA (conflicting writes execute in acceptance order), and checks
at the write's completion that every block was updated exactly once. A write runs when it is
accepted while the block is mounted, its tag is not in flight, its length is not zero and its range
ends within ``NUM_LBAS``. A tag stays in flight until the completion of its own command transfers,
so a command in the cycle of that completion is a duplicate. A rejection while unmounted cannot be
told from a duplicate's by its status, and the model relies on such rejections completing in
acceptance order. A lost update leaves its write without a completion, which the testbench's
progress watchdog reports, while a duplicate or a stray update fires at its commit. The property
counts updates, not their targets, so an update sent to another block of the same write is left to
the reference model's read checks. Events of a clock edge are applied to its records at the falling
edge, so the properties sample the history up to the previous edge.

GC progress
===========

The harness instantiates ``dcf_gc_engine`` with its walk and move units at one die, one plane,
four superblocks and one word line (status buffer of 4, word buffer of 2, no refresh requests, no
tracker events). Every ready of its neighbours is held high and the tracker is idle. Answers
stream back without gaps (``DELAY`` = 1): in every cycle in which the engine is owed a DRAM beat,
a victim read status (one per slot issued) or a relocation answer, one arrives, and the
selector's answer and the tracker's report arrive in the first cycle of their wait states.
Contents are free within the engine's interface rules (statuses carry the GC unit and a read
result, reports name the superblock asked for, relocation answers name the victim, DRAM
responses are ``OKAY``).

The property counts the cycles after the victim is marked ``COLLECTING`` in which no relocation
is offered, and restarts the count at every relocation. The count must stay below ``BOUND`` = 40
cycles until the victim reaches ``VICTIM_FINISH``. The proof is bounded: no run of 60 cycles from
reset breaks it. A victim is marked at the earliest 7 cycles after reset, so every gap that
starts in the first 20 cycles is covered. The cover task reaches a gap of 30 cycles (a victim
whose slots are all orphaned or lost, so the walk ends without a relocation), so the bound is
not met trivially.

The bound holds only with prompt neighbours. With ``DELAY`` = 3 at two dies, BMC finds a walk
that goes more than 60 cycles without a relocation (every status an orphan or lost). At one die
with ``DELAY`` = 3 and a bound of 70, the solver had not passed cycle 78 after three minutes and
the run was stopped, so the proof keeps the stricter environment. An unbounded proof with
``abc pdr`` and a bound of 100 had not finished after seven minutes.

``dcf_gc_progress_sva`` keeps the same counts in simulation. It leaves out every cycle in which a
ready is low, every die with a victim read waiting is busy, the tracker is busy during the drain,
or an answer has been owed for ``DELAY`` cycles or more. It checks that the remaining cycles after
a victim is marked reach ``BOUND`` only with a relocation or the finish. The GC engine is not yet
instantiated in ``dcf_top``, so this bind runs only where a testbench instantiates the engine,
which the top-level tests do not.

Planted faults
==============

Each bind module was shown to fire on a one-line fault applied to a copy of the tree. The map
cache and GC engine unit tests were run with the bind module added to their builds, and the same
builds without a fault pass with it. The last fault below is caught only by the proof.

.. list-table::
   :header-rows: 1
   :widths: 30 35 35

   * - fault
     - simulation
     - proof
   * - ``dcf_map_execute``: forwarding from W disabled
     - ``dcf_map_cas_sva`` fires in the map cache unit test (``test_random_traffic``), before
       the testbench's own checks
     - ``map_cas`` ends undecided because its induction fails, and a 12-cycle BMC shows an
       operation seeing the stale entry at step 7
   * - ``dcf_stream``: map update request kept valid after it is taken
     - ``dcf_write_once_sva`` fires (block updated twice) in the top-level test
       ``write_read_trim_flush``
     - none, the allocator has no proof
   * - ``dcf_stream``: host map update sent as a lookup, so the map is not changed
     - ``dcf_write_once_sva`` fires (write completed with 0 of 8 block updates) in the top-level
       test ``write_read_trim_flush``
     - none, the allocator has no proof
   * - ``dcf_gc_move``: room for a relocation compared the wrong way, so none is ever loaded
     - ``dcf_gc_progress_sva`` fires in the GC engine unit test (``walk_quiet``) at 1.1 us, long
       before the test's own watchdog
     - ``gc_progress`` fails at cycle 48, and its cover of a relocation is unreachable
   * - ``dcf_gc_engine``: the walk state waits for a busy move unit instead of an idle one
     - not caught, the seven reduced-geometry GC engine unit tests pass with the bind module in
     - ``gc_progress`` fails at cycle 48, a victim whose walk ends with the move unit idle stays
       in ``VICTIM_WALK``
