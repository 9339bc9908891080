=============
Design review
=============

Before design work the plan was reviewed by reviewers who had only the requirements and the plan
and who had to show a failing case for every fault they reported. That review gave fifteen findings
(DR-1 to DR-15). A second reading of the plan against the requirements, with no simulation, gave six
more cases (R2-1 to R2-6), and a later review of recovery three (R3-1 to R3-3). The plan was
fixed for each of them. The fixes are rules of the design specification, and the section named in
the fix column holds the rule. Each row names the test of the test plan that covers it, and says
"not yet written" until that test exists.

First review
============

.. list-table::
   :header-rows: 1
   :widths: 6 34 10 30 20

   * - id
     - failing case
     - severity
     - fix
     - test
   * - DR-1
     - LBA A is flushed in slot X of superblock B and a checkpoint commits. A host overwrite (or a
       GC move) takes B's count to zero, B goes straight to the free pool, a stream erases and
       reuses it, and the cut comes before the overwriting record is durable. Mount maps A to the
       erased X. A host read that looked up X before the erase can also reach the die after it.
     - data loss
     - Every superblock reaches the pool through the erase gate, which waits for protection to
       end, for its clearing records to be durable and for a read-epoch flip to drain. Victims
       are held in a collecting state. (Erase gate)
     - ``dv/top/test_top_gc_gate.py`` ``gate_read_epoch`` (zero-count superblock through the
       gate, host reads held at a die that is not ready across its erase);
       ``dv/top/test_top_cut.py`` ``gc_empties_new_superblock`` (every erase under GC checked
       against the newest root's S0, then a cut and mount); the
       cut case ``test_gate_zero_count_cut`` not yet written
   * - DR-2
     - A refresh of V queued while V is being collected survives V's erase and reuse. It then
       starts when V closes with programs and bitmap sets still in flight, misses slots, and V is
       erased with live data.
     - data loss
     - A refresh carries the erase generation and is dropped after an erase. It starts only on a
       closed superblock whose programs are confirmed and whose map operations have returned. A
       victim with a nonzero count after its walk is quarantined. (Refresh, Victim walk)
     - ``dv/top/test_top_health.py`` ``refresh_idle_open`` (a refresh of an open superblock
       walks it only after the early close is confirmed); not yet written:
       ``test_refresh_during_gc``
   * - DR-3
     - After a program failure a flush, erase gate or checkpoint waits for the word line that
       journals the failed records again but not for the re-driven data. A cut before the
       re-drive programs leaves the map on a failed slot while the previous copy may be erased.
       A host read of the failed PPA meanwhile returns uncorrectable and its poison beats the
       re-drive.
     - data loss
     - A failed slot stays unconfirmed until its re-driven copy programs, reads of it are served
       from the handle, and a barrier waits for the copies, whose die word lines are padded and
       issued at once. (Program failure, Barriers)
     - ``dv/top/test_top_redrive.py`` ``flush_waits_for_redrive`` (program failure while a flush
       waits, flush done only after the copy programmed), ``read_of_failed_slot_during_redrive``,
       ``gc_destination_last_word_line_fails``; ``dv/top/test_top_program_fail.py``
       ``overwrite_while_program_fails``; ``dv/top/test_top_cut.py`` ``program_fail_flush_cut``
       (cut once the flush behind the failed program completes)
   * - DR-4
     - The host moves X from P to Q, clearing P, while GC's compare-and-swap for P is in flight.
       It fails and GC clears P again, so the count drops by two. Repeated, a superblock reaches
       zero while it still holds valid slots.
     - count corruption, then data loss
     - A count changes only when the read-modify-write flips the bit. GC clears the victim bit
       after every failed compare-and-swap, which also removes orphans. (Valid tracking)
     - unit level: ``dv/unit/valid/test_valid_tracker.py`` ``double_clear_race`` (the count rule
       only); top level: ``dv/top/test_top_gc_race.py`` ``overwrite_during_relocation`` and
       ``trim_during_relocation``, one host change at every cycle of the relocation window
   * - DR-5
     - The host hot stream fills its last word line with the pool at the reserve and cannot open
       a successor. A trim's record has nowhere to go, the victim's erase waits for it and the
       pool never grows. An open record placed in the new superblock itself cannot be found by
       mount.
     - hang or loss of flushed data
     - A stream takes its successor and journals the OPEN records in its own superblock before
       its last word line. Host streams open only above RESERVE + A + 1, a trim or poison is
       accepted only with a record place reserved, and such records fall back to the GC stream
       while the hot stream waits. (Opening and closing, Record routing)
     - unit level: ``dv/unit/alloc/test_alloc.py`` checks the successor and its OPEN records
       before the last word line, and ``dv/unit/valid/test_valid_tracker.py``
       ``pool_grants_and_reserve`` checks the low-water rule; top level:
       ``dv/top/test_top_gc_gate.py`` ``reserve_trim_flush``; the cut: ``dv/top/test_top_cut.py``
       ``cut_after_open``
   * - DR-6
     - After a mount the streams open fresh superblocks whose open records have nowhere to go. A
       write flushed there is lost at a second cut before the next checkpoint.
     - data loss
     - Mount commits a root before it reports mounted, and that root names, as a resume
       position, the superblock where each stream continues, fresh or not, so the next mount
       scans it. (Resume)
     - ``dv/top/test_top_cut.py`` ``double_cut``, and ``mount_pad_no_room`` (a second cut after
       the stream resumed in a fresh superblock)
   * - DR-7
     - A deallocate of an unmapped range takes a sequence number per LBA without records, so
       neither the record-count trigger nor the throttle fires, and a later flushed record falls
       outside the sort area or past 2^31.
     - data loss
     - Only changes take sequence numbers, so they are dense, and the trigger and throttle use
       the span from the last committed S0. (Sequence numbers, Throttle)
     - ``dv/top/test_top_cut.py`` ``unmapped_trim_span`` (NEXT_SEQ unchanged by the trim, then
       cut and mount); ``dv/top/test_top_throttle.py`` ``throttle_below_span``
   * - DR-8
     - Reset cuts a program between its header and its slot beats. A mount read is taken as the
       next slot beat, and queued programs later fetch buffers that were forfeited and reused.
     - corruption and hang
     - The die side of the port resets with the block and drops partial and queued commands, and
       the block sends no die command until every die reports idle. (Reset)
     - unit level: ``dv/unit/port/test_die_port.py`` ``no_command_before_dies_idle``; top level:
       ``dv/top/test_top_reset.py`` ``reset_with_program_beats_half_sent``, ``reset_in_traffic``
       (state in the known issues)
   * - DR-9
     - A cold or GC stream stops receiving writes while its open superblock is read heavily. The
       refresh waits for a close that never comes, and reads turn uncorrectable.
     - data loss
     - A refresh of an open superblock closes it at once, padding its filling die word line.
       (Opening and closing)
     - top level: ``dv/top/test_top_health.py`` ``refresh_idle_open``
   * - DR-10
     - A read-disturb threshold per superblock low enough to protect one hot block makes uniform
       random reads relocate about 62 million slots a second at 3.4 million reads a second.
     - write path overrun
     - Read counts are kept per block in DRAM, and a refresh is queued when one block reaches
       READ_DISTURB. (Read counts)
     - unit level: ``dv/unit/health/test_health.py`` ``read_counts``; top level:
       ``dv/top/test_top_health.py`` ``read_disturb_uniform``, ``read_disturb_hot_block``
   * - DR-11
     - Full checkpoints rewrite superblocks 0 and 1, so one of them is erased every second
       checkpoint, hundreds of times the wear of a data superblock, and its bad blocks soon leave
       no room.
     - wear-out, then hang
     - Checkpoint images go to superblocks from the free pool. Superblocks 0 and 1 hold an
       append-only log of roots, one die word line each, searched at mount. (Checkpoint, Roots)
     - ``dv/top/test_top_checkpoint.py`` ``root_wrap`` (49 roots at ``small``, both switches);
       ``dv/top/test_top_cut.py`` ``cut_during_checkpoint_root`` and ``cut_during_root_switch``
   * - DR-12
     - Pacing counted only data slots while summary and padding slots also use space, so the
       pool lost about one superblock every 47 victims and the GC stream's opens then ate the
       reserve.
     - target miss
     - Grants count every slot on member planes on both sides, with a margin below GC_START, and
       the GC stream takes from the reserve only for a re-drive. (Pacing)
     - ``dv/top/test_top_gc_wa.py`` ``wa_random_overwrite``, with the free pool compared with
       RESERVE in every cycle; ``dv/top/test_top_gc_gate.py`` ``reserve_trim_flush`` does the same
       at the reserve plus one
   * - DR-13
     - With 256 commands at 3.4 million reads a second a read may take 75 us, but a 50 us read
       queued behind 1.5 ms programs averages about 125 us, about 2 million reads a second.
     - target miss
     - Host reads go first at the die port and carry a priority flag that lets the channel
       controller suspend a program or erase. The NAND model's timings are stated in the
       interface specification. (Die port)
     - reads only, at full size: ``dv/top/test_top_full.py`` ``read_rate_capacity``,
       ``read_rate_nominal`` and ``read_latency``; a die held busy:
       ``dv/top/test_top_busy_die.py``; with writes and GC underneath: not yet written
   * - DR-14
     - Record A: P0 to P1 is lost in a cut while the later record A: P1 to P2 is durable. Replay
       clears P1 and sets P2, and P0, set in the checkpoint's bitmap, stays set.
     - count invariant broken after most cuts
     - Replay clears both the record's old PPA and the PPA the map holds. (Replay)
     - ``dv/top/test_top_cut.py`` ``random_cuts`` (three seeds, three cuts each) and
       ``lost_record_orphan``, with the counts checked after every mount; failing seeds are listed in
       the known issues
   * - DR-15
     - A second write-back error during the checkpoint drain leaves DRAM stale and the checkpoint
       commits anyway. Separately, an uncorrectable summary ends a die's scan and loses the
       durable word lines after it.
     - data loss
     - A write-back error during the drain abandons the checkpoint without a root, and the next
       drain writes the kept line again before it walks the cache. Mount counts
       and skips an uncorrectable summary and ends a superblock only at a word line that reads
       erased on every die. (Checkpoint, Scan)
     - ``dv/top/test_top_cut.py`` ``checkpoint_dram_error_cut``, ``checkpoint_after_failed_drain``
       and ``mount_bad_summary``

Second review
=============

.. list-table::
   :header-rows: 1
   :widths: 6 34 10 30 20

   * - id
     - case that held for the plan
     - severity
     - fix
     - test
   * - R2-1
     - After a cut, mount replayed flushed LBAs onto slots whose program had failed or had been
       torn, because the failed word line's records were journaled again and a torn word line's
       summary page could still read clean.
     - data loss
     - Records that set a slot of a failed word line are not journaled again. Each live slot is
       re-driven by compare-and-swap, whose record supersedes the lost one, and a record whose
       slot failed is durable only with the record that next changes its LBA. Mount reads each
       die's tail word line in full and drops it if any page fails, and a MOUNT_PAD with
       PREV_DROPPED keeps a dropped word line dropped. (Program failure, Tail check)
     - ``dv/top/test_top_cut.py`` ``program_fail_flush_cut`` and ``trim_in_failed_word_line`` (a
       trim record in a failed die word line must be journaled again); not yet written:
       ``test_cut_torn_tail``
   * - R2-2
     - A program failure on the die word line holding a successor's open records caused them to
       be journaled again in the successor itself, where mount never looks for them.
     - data loss
     - OPEN records are journaled in the stream's own superblock, in the first die word line of
       its word line W-2, and again in its next die word line if that one fails. The stream
       opens nothing in the successor until they are durable, and stops with a fatal interrupt
       if no die word line is left. (Opening and closing)
     - unit level: ``dv/unit/alloc/test_alloc.py`` checks that nothing is programmed into the
       successor before its OPEN records are durable; top level: ``dv/top/test_top_cut.py``
       ``open_records_unreadable`` (the summary holding the OPEN records reads uncorrectable at
       mount, so a second copy is needed); the failure case ``test_program_fail_open_records`` is not yet written
   * - R2-3
     - The root search probed one die word line at a time, stopped at a die that the root log
       skips, and mounted an obsolete checkpoint.
     - data loss
     - Each probe reads the root slot of every die that is not excluded, a word line is empty
       only if all of them read erased, and the newest root is chosen by root sequence over the
       last non-empty word line and the one before it, in both root superblocks. (Root search)
     - not yet written: ``test_root_search_excluded_die``
   * - R2-4
     - Every mount opened three fresh superblocks, so a few short power cycles emptied the free
       pool.
     - hang
     - Each stream resumes where its scan ended after one MOUNT_PAD word line, and opens a fresh
       superblock only when fewer than two word lines remain after it. (Resume)
     - ``dv/top/test_top_cut.py`` ``mount_pad_no_room`` (a fresh superblock when the pad does not
       fit) and ``ninth_resume_position`` (nine short cut and mount cycles, the ninth taking a
       checkpoint), the second listed in the known issues
   * - R2-5
     - A program failure on the last word line of the GC destination needed re-drive slots from
       the GC stream, whose slot table entries for that die were still held by the failed slots,
       so the stream waited on itself.
     - hang
     - Failed slots move to a 96-entry holding table, which frees the stream's entries at once.
       If it is full the stream passes over that die, and re-drive destinations are padded and
       issued at once. (Holding table)
     - ``dv/top/test_top_redrive.py`` ``gc_destination_last_word_line_fails``
   * - R2-6
     - The front end took handles only for active commands, and a controller sent a handle of a
       younger overlapping write ahead of the older write's handles, which blocked the handle
       port for every write.
     - hang
     - Every handle of a write that waited on a conflict at acceptance must follow every handle
       of every older write, which acceptance order meets, and an assertion at the port checks
       it. The first form of the rule, limited to overlapping writes, still hung when the wait
       passed through a read (write A, a read over A, a write over only the read), which the
       front-end unit testbench met. (Writes)
     - unit level: ``dv/unit/frontend/test_frontend.py`` sends handles under the rule in every
       test, with the port assertion on; top level: ``dv/top/test_top_basic.py``
       ``handle_order_overlapping_writes`` and ``handle_order_interleaved_writes``

Review of recovery
===========
.. list-table::
   :header-rows: 1
   :widths: 6 34 10 30 20

   * - id
     - failing case
     - severity
     - fix
     - test
   * - R3-1
     - A trim of LBA A is journaled in die word line D of the hot stream, D's program fails, and a
       flush completes after the failure. The journal freed D's staging buffer without journaling
       the trim again, so after a cut mount maps A to its old data. A failed die word line with
       OPEN records also left the successor gated for good.
     - data loss
     - The journal reads a failed die word line back and journals its trims, poisons and RETIREs
       again, unchanged, and the durable hold waits for the copies. A set of OPEN records is sent
       again by its stream, which assigns word line W-1 only to hold a set until both sets are
       durable, so a die word line is left for it unless failures have reached every member die
       but at most one. The stream then stops and reports it, as it does when its superblock
       loses every member die before the first set. (Program failure, Records journaled again,
       Opening and closing)
     - unit level: ``failed_program_journals_its_trims_again`` (journal),
       ``open_records_sent_twice_and_again_after_failure``,
       ``open_records_without_room_stop_the_stream``,
       ``superblock_lost_before_open_records_stops_the_stream`` and
       ``one_die_superblock_set_fails_stops_the_stream`` (allocator); top level:
       ``dv/top/test_top_cut.py`` ``trim_in_failed_word_line``, and in
       ``dv/top/test_top_program_fail.py`` ``open_records_fail_twice``,
       ``open_records_fail_on_last_die``, ``open_records_again_then_cut``,
       ``open_records_fail_early_close`` and ``open_records_no_place_stops``
   * - R3-2
     - The summary holding a successor's OPEN records reads uncorrectable at mount. Mount skips
       it, cannot follow the successor and loses the flushed data written there.
     - data loss
     - Each successor's OPEN records are journaled twice, in two die word lines that are normally
       on two dies, and the successor is programmed only once both are durable. (Opening and
       closing)
     - unit level: ``open_records_sent_twice_and_again_after_failure`` (allocator); top level:
       ``dv/top/test_top_cut.py`` ``open_records_unreadable``
   * - R3-3
     - A block of die d is retired after its superblock opened, and a checkpoint commits. The
       root's stream position took its mask from the bad-block table at the checkpoint's start,
       so mount skips die d and loses the flushed data in its earlier word lines.
     - data loss
     - A stream position carries the member mask its superblock was opened with. (Stream
       positions)
     - unit level: ``stream_positions_keep_members_at_open`` (checkpoint); top level:
       ``dv/top/test_top_cut.py`` ``retired_die_in_checkpoint``
