=========
Test plan
=========

Verification rests on one transaction-level reference model in Python, written from the design
specification and the interface specification without reference to the RTL. The model maps each
LBA to a data tag and sequence number and runs the same allocation, victim and pacing rules, so
it produces its own write amplification for a trace. Expected values come from the model or the
specification, never from the design.

Tests run under pytest through cocotb's Python runner with Verilator, each in its own build
directory. Builds use ``--assert`` and random initial state (``--x-assign unique
--x-initial unique``, run with ``+verilator+rand+reset+2``). Random tests use fixed seeds, and
a failing seed is kept as a directed case.

Unit tests build and run through ``run_unit`` in ``dv/tb/runner.py``, and top-level tests through
``run_top``, which builds the top level once per geometry for every test file at that geometry.
The model is compiled at -O1 and its start-up code at -O0, and Verilator's run-time library is
compiled once and copied into later builds. Under pytest-xdist the longest tests start first
(``dv/conftest.py`` lists their costs). Each worker holds one test queued behind the one it runs,
and a short one while it runs a long one.

Testbench
=========

The top-level testbench wraps ``dcf_top`` in a thin shell that renames the AXI and APB ports for
cocotbext-axi and cocotbext-apb. Its models are:

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - model
     - behaviour and checks
   * - NVMe host
     - issues commands and handles with random backpressure on every output, checks every read
       result and completion against the reference model
   * - buffer manager
     - reference counts per handle, flags a use after free, a double release, a release of an
       unknown handle and a handle still held at the end of a test
   * - channel controllers and NAND
     - out-of-band LBA and sequence per slot, the timings of the interface specification,
       plane-parallel reads, suspend on priority reads, injected program and erase failures,
       uncorrectable reads and corrected-bit counts, a log of every page read, and a power cut
       that loses unconfirmed programs and corrupts the other pages of a word line being
       programmed
   * - DRAM
     - AxiRam on a sparse memory, with injected SLVERR and DECERR on chosen reads and writes,
       and write responses that a case may hold back
   * - registers
     - cocotbext-apb master

Every top-level test checks, after each mount and at its end:

- every LBA is unmapped, poisoned, or mapped to exactly one slot whose bitmap bit is set;
- the counts equal the set bits, and the set bits equal the mapped LBAs plus the orphans the
  model knows of;
- every write acknowledged before a completed flush reads back its data after any cut;
- no relocation replaced a newer mapping (the model checks every relocation record against the
  LBA's history);
- every superblock's state, count and protection agree with the opens, programs and checkpoints
  seen since format, and a superblock whose every block was bad in the table written before
  format is ``QUARANTINE``, empty, unprotected and never erased.

The end checks learn the slot of each LBA by reading every LBA through the host port once GC
and checkpoints have stopped. Because one of those reads can start a refresh (corrected bits
above CORRECTED_LIMIT) whose walk moves LBAs already read, a pass during which GC read a victim
page is read again once the block is quiet. The check fails if GC reads during each of three
passes.

Every valid and ready output of the block is checked low in every cycle of reset. The one
exception is the first edge of power-up, at which the flops still hold their random initial
state.

A hang ends a test through a watchdog on progress. The test fails when work is outstanding
(host commands in flight or queued, a die not idle, a DRAM burst open, or a wait of the test for
the block) and no completion, die status or DRAM response has transferred for
(Q + 1) x (t_erase + t_suspend) + 4 x 48 x t_transfer cycles, where Q is the channel model's
command queue per die. This covers an erase queued behind a full die queue of erases, each
suspended once, after a full program's slot transfers on a channel shared by four dies. With
Q = 4 the limit is 19,136 cycles at the scaled timings and 6,030,638 cycles at the nominal
timings. Format, mount, flushes, drains and the end-of-test settling wait under the watchdog,
with no separate time-out of their own.

Geometries
----------

.. list-table::
   :header-rows: 1
   :widths: 16 10 10 10 10 14 30

   * - name
     - D
     - P
     - B
     - W
     - N
     - use
   * - ``small``
     - 4
     - 2
     - 32
     - 6
     - 8,192
     - directed and random tests, cuts
   * - ``wa``
     - 2
     - 2
     - 512
     - 4
     - 87,700
     - write amplification
   * - ``full``
     - 64
     - 4
     - 1,024
     - 682
     - 1,875,000,000
     - directed cases, lookup and read rates
   * - ``map``
     - 4
     - 2
     - 64
     - 12
     - 65,536
     - map cache errors at the top level

The map cache keeps 256 sets of 8 ways at every size, and the lines of one set lie 4,096 LBAs
apart. At ``small`` a set holds only two lines, so nothing is ever evicted. ``map`` gives 16 lines
per set, enough to evict any line by looking up the other 15 of its set one after another.

For ``wa`` the data slots of superblocks 2 to B-1 with every plane good are
(B - 2) x D x (12P - 1) x W = 93,840, and N = floor(93,840 / 1.07) gives 7% overprovisioning.
A checkpoint image at ``wa`` is 667 slots (the bitmap of each superblock is one slot), which
take 167 of the 192 pages of four checkpoint superblocks.

Directed tests
==============

Host port and front end
-----------------------

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - test
     - stimulus and check
   * - ``write_read_trim_flush`` (``dv/top/test_top_basic.py``, ``dv/top/test_top_full.py``)
     - bring-up: write, read back, flush, on ``small`` and ``full``
   * - ``immediate_errors`` (``dv/top/test_top_basic.py``)
     - not mounted, duplicate tag with the original still running, zero length, range past N,
       each with the status order of the specification
   * - ``conflict_ordering`` (``dv/unit/frontend/test_frontend.py``)
     - overlapping write, trim and read combinations, younger non-conflicting commands pass a
       waiting one, results match the model order
   * - ``handle_order_overlapping_writes``, ``handle_order_interleaved_writes`` (``dv/top/test_top_basic.py``)
     - two overlapping writes with handles in acceptance order complete; a testbench that
       violates the rule trips the port assertion (R2-6)
   * - ``test_read_status`` (not written)
     - reads whose blocks are unwritten, poisoned, uncorrectable and good in every mix; each result
       status as the entry demands, and the completion ``UNCORRECTABLE`` if any block was, else
       ``POISONED`` if any was, else ``OK``
   * - ``test_top_tag_reuse``
     - a command rejected for zero length, for its LBA range, or as not ready, with
       ``i_cpl_ready`` held low; the tag reused at once and 16 cycles later completes with
       ``DUPLICATE_TAG`` (a reuse while unmounted gives ``NOT_READY``, and the not-ready
       rejection is held across format so that the reuse after mount is a duplicate). The tag
       presented again in the cycle after the rejection's completion transfers is accepted and
       executes.
   * - ``surplus_handles_then_reuse``, ``surplus_handles_then_waiting_reuse`` (``dv/top/test_top_tag_reuse.py``)
     - three surplus handles of a write rejected with ``LBA_RANGE`` transfer with the buffer port
       held, then the tag is reused by a write, active or waiting on an older write; every surplus
       handle is released and each write completes with its own handles
   * - ``surplus_handles_before_tag_reuse`` (``dv/unit/frontend/test_frontend.py``)
     - two surplus handles of a write rejected with ``LBA_RANGE`` are queued with the buffer port
       held when the tag is reused by a write of two blocks; both are released and the write's
       blocks carry only its own handles
   * - ``range_errors_then_writes``, ``duplicate_in_completion_cycle`` (``dv/top/test_top_tag_reuse.py``)
     - writes rejected with ``LBA_RANGE`` (one whose lba + nlb overflows 32 bits, one past the last
       LBA while a write of its first LBA is in flight), then writes of the same LBAs; a command
       accepted in the cycle in which its tag's completion transfers completes with
       ``DUPLICATE_TAG`` and a write on the tag then executes. Every check passes, the
       write-once assertion included
   * - ``test_top_retain``
     - one block written, so its slot stays unconfirmed, then read with ``i_buffer_ready`` held
       low. The retain of its handle waits at the buffer port, and the read result must not
       transfer before it. The random tests with backpressure met this order first.
   * - ``test_read_inflight`` (not written)
     - read of a slot still awaiting its program is served from the handle with a retain ahead
       of the release
   * - ``test_flush_scope`` (not written)
     - commands in flight at the flush are not covered, those completed before it are, checked
       with a cut right after the flush completes
   * - ``random_traffic_backpressure`` (``dv/top/test_top_random.py``)
     - each output held not ready for long random stretches, no loss or reorder across the
       buffer stream

Die port
--------

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - test
     - stimulus and check
   * - ``test_top_busy_die``
     - two word lines of data on every die, confirmed. One die's ready bit is held low while 16
       reads go to it and 256 reads go to the other dies; the other dies' reads take at most 1.25
       times the cycles per result of the same reads with no die held, and the held die's reads
       complete only after it is released. Then a stripe of writes with the held die's word line
       filled first; the other dies' programs are issued within 10,000 cycles while that program
       waits, and their reads keep the same margin against a run with no die held.

Map cache
---------

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - test
     - stimulus and check
   * - ``test_lookup_rate_hit``
     - lookups that all hit, one accepted every 2 cycles
   * - ``test_lookup_rate_miss``
     - lookups that all miss, DRAM latency 200 cycles, one every 8 cycles or better
   * - ``test_map_dram_error``
     - SLVERR and DECERR on a fill poison the four entries of the beat and raise the interrupt;
       one write error retries, two raise the interrupt
   * - ``test_map_single_bit``
     - a single-bit error is corrected, counted and written back
   * - ``test_map_double_bit``
     - a double-bit error in a clean line refetches; in a dirty line poisons that entry and the
       orphan is cleared later by GC
   * - ``throttle_during_checkpoint``, ``throttle_below_span`` (``dv/top/test_top_throttle.py``)
     - ``SORT_SIZE`` 260 and ``CHECKPOINT_OPENS`` 0, with ``SEQ_SPAN_MARK`` 828, NAND timings five
       times shorter than the scaled ones and 16 writes in flight, or 1,000 and one write at a
       time; the writes go on past the span and a checkpoint commits
   * - ``refused_slots_written_again`` (``dv/top/test_top_map_errors.py``)
     - the first 16 map write-backs refused, with single-block writes to every line of two sets
       and 24 in flight; every write completes within 15,000 cycles with no checkpoint, and
       ``ERR_DRAM_WRITE`` reads 16
   * - ``test_map_refetch_spare`` (not written)
     - 31 misses outstanding, then a hit on a clean line with a double-bit error; the refetch
       takes the spare MSHR with no stall and no hang
   * - ``test_map_replay_priority`` (not written)
     - clients issue back to back while a fill completes; the waiting list replays within its
       length plus one slot
   * - ``test_map_list_full`` (not written)
     - joins until the waiting-list buffer has one free entry, then one more join; it is
       rejected, and the client is accepted after the replay
   * - ``test_all_ways_reserved`` (``dv/unit/map/test_map_cache.py``)
     - all 8 ways of a set pending fill, then a miss to a ninth line; it is rejected until a
       fill and its replay end, and hits to other sets go on
   * - ``test_map_fill_order`` (not written)
     - fills returned out of MSHR order; each waiting list replays in its own order and results
       carry their request IDs
   * - ``fill_error_poisons_beat`` (``dv/top/test_top_map_errors.py``)
     - error response on one fill beat; the four entries of that beat read poisoned and are
       written back poisoned, and the other entries are intact
   * - ``test_map_writeback_error`` (``dv/unit/map/test_map_cache.py``)
     - two error responses to one write-back, then a miss on that line; the interrupt is
       raised, no AR is sent for the line, its entries come from the failed slot and the line
       is dirty again
   * - ``test_map_writeback_retry`` (``dv/unit/map/test_map_cache.py``)
     - five error responses to one line's write-backs and no drain or miss after the second;
       the line is written again within the retry interval of each refusal and never twice in
       one interval, each refused retry is reported, DRAM holds the line after the first
       ``OKAY``, and a later miss on the line reads DRAM
   * - ``test_map_trim_line`` (not written)
     - trim of a whole line with one entry unmapped; one sequence number per mapped entry and
       none for the unmapped one

The same error paths run through the whole block in ``test_top_map_errors`` at ``map``. Errors are
injected only from the testbench, as DRAM responses or as bits flipped in the cache's data RAM.
Each case checks read results and DRAM contents against the model and ends with the end-of-test
checks, in which the model accounts for every orphan and finds it still set.

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - case
     - stimulus and check
   * - ``fill_error_poisons_beat``
     - SLVERR on one beat and DECERR on another line's beat of a refill; exactly the four
       entries of the failing beat read ``POISONED`` and the read completes ``POISONED``. The
       line, touched only by reads, is written back on eviction with those entries poisoned at
       PPA 0 and the rest unchanged. A later write of a poisoned LBA reads back its data
   * - ``fill_error_under_update``
     - error response on one beat of a fill started by an update of an entry in that beat; the
       update is replayed onto the poisoned entry and reads back, the other three entries of the
       beat read ``POISONED``, and the updated entry's old slot is an orphan
   * - ``trim_of_poisoned_entries``
     - a trim over one mapped and two poisoned entries takes three sequence numbers and leaves
       all three unwritten
   * - ``write_back_error_retried``
     - one error response to a write-back is followed by exactly one retry that lands. After
       two error responses DRAM is unchanged, a miss on the line sends no AR and reads every
       entry from the kept slot, and the line's next eviction writes it back. A line refused
       twice with no miss on it is written a third time, with no checkpoint, and DRAM then holds it
   * - ``single_bit_corrected_and_scrubbed``
     - single-bit errors in three entries of a clean line read back correctly with no refetch.
       A second flip in an entry already corrected is again corrected, which shows that the
       corrected word was written to the RAM. The line, touched only by reads, is written back
       on eviction and matches DRAM as it was
   * - ``double_bit_clean_refetched``
     - a double-bit error in a clean line, with an update of the same line right behind; the
       lookup reads the correct data after exactly one refetch, and the update is kept
   * - ``double_bit_dirty_poisoned``
     - a double-bit error in a dirty line reads ``POISONED`` with no refetch, the poison is
       written back, and a new write of the LBA reads back its data
   * - ``double_bit_dirty_victim``
     - a double-bit error in a dirty line that is evicted before any operation meets it; the
       entry is written back poisoned and then reads ``POISONED``
   * - ``errors_reported``
     - ``ERR_ECC_CORRECTED``, ``ERR_ECC_DOUBLE``, ``ERR_DRAM_READ`` and ``ERR_DRAM_WRITE`` after
       each error, the ``ECC_CORRECTED``, ``ECC_DOUBLE`` and ``DRAM_ERROR`` interrupt bits and
       ``o_irq``, clearing by writing 1, and a masked event that leaves ``o_irq`` low
   * - ``orphans_cleared_by_gc``
     - a fill error poisons a line whose slots lie in a closed superblock, every other LBA there
       is overwritten, and after a checkpoint GC collects the superblock; its orphan bits are
       cleared and the superblock leaves ``CLOSED``

Streams, GC and the erase gate
------------------------------

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - test
     - stimulus and check
   * - ``gc_stream_pad`` (``dv/unit/gc_engine``), ``gc_pad`` (``dv/unit/alloc``)
     - the GC engine pulses its pad once it idles after relocating, and the allocator pads the
       GC stream's filling die word line only when it holds a relocated slot, so relocated slots
       are programmed and their read buffers released once GC stops
   * - ``stop_after_walk`` (``dv/unit/gc_engine``)
     - GC starts at ``GC_START`` with two victims offered, and the free pool reaches ``GC_STOP``
       during the first walk. The engine asks the selector exactly once and walks no second
       victim after the first ends
   * - ``gate_read_epoch`` (``dv/top/test_top_gc_gate.py``)
     - the hot stream's first superblock is filled, overwritten down to 12 live LBAs and then
       emptied by host overwrites while die 0 is held not ready. One host read of die 0 is accepted
       before the last overwrites and a second among them, so both are held when the superblock
       reaches ``GATED`` with count zero. The superblock must not be erased while they are held,
       and after the release writes go on until a stream opens it again, whose erase must follow
       both reads' die statuses (DR-1)
   * - ``overwrite_during_relocation`` (``dv/top/test_top_gc_race.py``)
     - host overwrite against relocation of the same LBA, counts checked against the model
       (DR-4). 4,096 LBAs are written and overwritten once at random, and GC is then started by
       setting GC_START one below the free pool. The relocation window of an LBA runs from
       the GC read of its victim page to the program of its GC copy, both seen at the die port. The
       longest window of 64 undisturbed relocations is measured, and then one overwrite is issued at
       every offset from 0 to that length after the victim read of a fresh LBA, so that the host
       change falls before, at and after the compare-and-swap. At least one must be accepted inside
       its own window. Every LBA must read the host's data, and the end checks compare map, bitmap
       and counts with the model
   * - ``trim_during_relocation`` (``dv/top/test_top_gc_race.py``)
     - the same sweep with a trim of the LBA in place of the overwrite; the compare-and-swap fails
       and the bit is cleared once, so the LBA reads unwritten and the counts equal the set bits
   * - ``overwrite_pending_program_with_gc`` (``dv/top/test_top_gc_race.py``)
     - with GC running, 256 LBAs are each overwritten in the cycle that a program carrying their
       current copy (host or GC stream) reaches the die. At least one overwrite must complete
       before that program's status, and the buffer manager checks that no handle is released
       before its program succeeds
   * - ``gc_uncorrectable_slot``, ``gc_uncorrectable_summary`` (``dv/top/test_top_health.py``)
     - the slot of one LBA in a closed superblock is made uncorrectable (sticky), and reads of
       another LBA take the superblock past ``READ_DISTURB`` 64 so that GC walks it. The walk must
       read the slot, ``ERR_UNCORRECTABLE`` must equal the uncorrectable statuses seen at the die
       port, and ``UNCORRECTABLE`` must be set and clear by writing 1. In the first case the LBA
       must then read ``POISONED`` with no die read, and ``ERR_MEDIA_PPA`` must name the slot. In
       the second, every summary slot of the die word line is made uncorrectable too, so
       ``QUARANTINED`` must read 1, ``QUARANTINE`` must be set and clear by writing 1, and the
       victim's state must be ``QUARANTINE``. Both end with the end checks on every LBA
   * - ``score_tie``, ``splice_many``, ``random_streams`` (``dv/unit/gc/test_victim_select.py``)
     - constructed lists across generations and buckets, including ties and a splice; the
       victim matches the model's choice every time
   * - ``reserve_trim_flush`` (``dv/top/test_top_gc_gate.py``)
     - RESERVE 2, GC_START 4 and GC_STOP 5. Random writes until the free pool has stood at the
       reserve plus one, then an uncorrectable slot in every closed superblock and 3,000 writes,
       trims and flushes. No hang, every trim and flush completes, the pool never falls below
       RESERVE in any cycle, and the end checks pass (DR-5)
   * - ``buffered_set_drain`` (``dv/top/test_top_gc_gate.py``)
     - ERASE_GATE_TIMEOUT 2,000. The hot stream's first superblock is filled by one-block writes
       that cycle over 64 LBAs, so that at its close it holds at most 64 live slots, and it is
       the only closed superblock. Once it is known, GC_START is set to B-3 and GC_STOP to B-2,
       so GC is active with no eligible victim and chooses the superblock as soon as it closes.
       From its word line W-2 on, every DRAM write that sets a bit of its bitmap has its
       response held 2,500 cycles, so that when the last die word line is confirmed some sets
       are in writes without a response or not yet written at all. The case fails if none is.
       Each GC read of its bitmap must come after every such write has had its response and
       must hold the bit of every slot that the NAND contents and the model show live. The
       superblock must then reach ``FREE`` with count 0 (or be erased and opened again),
       QUARANTINED must read 0 with ``QUARANTINE`` clear, and the end checks pass
   * - ``test_refresh_during_gc`` (not written)
     - refresh requested while the same superblock is collected, then the superblock reused and
       filled; the stale request is dropped (DR-2)
   * - ``test_refresh_after_close`` (not written)
     - refresh right after close with updates in flight starts only after they return (DR-2)
   * - ``refresh_idle_open`` (``dv/top/test_top_health.py``)
     - read disturb and high corrected-bit counts on an idle open superblock close it at once
       (DR-9)
   * - ``read_disturb_uniform`` (``dv/top/test_top_health.py``)
     - uniform random reads below READ_DISTURB trigger no refresh (DR-10)
   * - ``read_disturb_hot_block`` (``dv/top/test_top_health.py``)
     - one hot block triggers exactly one refresh (DR-10)
   * - ``format_fast_erases_slow_dram`` (``dv/top/test_top_full.py``)
     - format with ``PRECLEARED`` at ``full``, erases of 100 cycles and a DRAM read latency of 200
       cycles; no read-count event meets a full queue, and a write then reads back

Media errors
------------

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - test
     - stimulus and check
   * - ``test_program_fail_gc_erase_cut`` (not written)
     - program failure on a GC destination word line, the victim's erase, cut, mount (DR-3)
   * - ``read_of_failed_slot_during_redrive`` (``dv/top/test_top_redrive.py``)
     - host read of a failed slot during its re-drive is served from the handle (DR-3)
   * - ``gc_destination_last_word_line_fails`` (``dv/top/test_top_redrive.py``)
     - program failure on the last word line of a GC destination, with and without a full
       holding table; no hang, every LBA readable (R2-5)
   * - ``open_records_fail_twice`` (``dv/top/test_top_program_fail.py``)
     - the second set of OPEN records and the set journaled again both fail; every write completes
       and the hot stream moves to its successor
   * - ``open_records_fail_on_last_die`` (``dv/top/test_top_program_fail.py``)
     - two member dies, the second set of OPEN records on the last member die of word line W-2
       fails; every write completes and the hot stream moves to its successor
   * - ``open_records_again_then_cut`` (``dv/top/test_top_program_fail.py``)
     - the two failures of ``open_records_fail_twice``, 32 writes in the successor, a flush and a
       cut, then every copy of the OPEN records but the set journaled again made uncorrectable;
       mount follows the successor and every flushed LBA reads back (R2-2)
   * - ``open_records_fail_early_close`` (``dv/top/test_top_program_fail.py``)
     - 64 writes and a flush, then a corrected-bit refresh closes the hot superblock early and
       the first program that holds a set of OPEN records fails on plane 0; 64 more writes land
       in the successor, and every LBA reads back before and after a cut and mount
   * - ``open_records_no_place_stops`` (``dv/top/test_top_program_fail.py``)
     - dies 1 to 3 bad in every stream superblock, the program of word line W-2 holding the first
       set of OPEN records fails on plane 0; ``STOPPED``, ``FATAL_CAUSE`` 1, ``FATAL`` and
       ``o_irq``, no hot write completes after the interrupt, the completed ones read back and a
       flush completes, and every flushed LBA reads back after a cut and mount
   * - ``trim_again_while_status_waits`` (``dv/top/test_top_program_fail.py``)
     - the statuses of three hot programs held, then the next hot die word line, holding 40 trim
       records, fails on plane 0, so the hot stream waits for a held status while the trims are
       read back; the second held program fails on plane 0, then cold programs on every die
       before the first held status is let go; every status is taken, every command completes,
       ``STOPPED`` and ``FATAL_CAUSE`` stay clear, both blocks are retired, the trims are
       journaled again unchanged and every LBA reads back
   * - ``resume_beside_failed_plane_die_1``, ``resume_beside_failed_plane_last_die`` (``dv/top/test_top_program_fail.py``)
     - CHECKPOINT_OPENS 0, 184 hot writes from LBA 0x100 whose program of word line 0 on die 1
       (on die 3 in the second case) fails on plane 1, a flush, a cut and a mount that resumes the
       hot stream in that superblock, then 184 writes from LBA 0x400, a flush, a second cut and
       mount with no checkpoint since format. Every flushed LBA reads back, and the superblock's
       ``SB_INFO`` count equals the flushed LBAs whose newest copy it holds
   * - ``trims_again_with_two_failures_on_one_die`` (``dv/top/test_top_program_fail.py``)
     - DRAM read latency 200 to 260 cycles; 2,400 trims land in the hot stream's die word line of
       word line 1 on die 0, whose program fails on plane 0, and the hot stream's next program of
       die 0 fails on plane 0 too, so the stream comes back to die 0 while the first read-back
       runs; every command and a flush complete, ``STOPPED`` and ``FATAL_CAUSE`` stay clear, both
       blocks are retired, every trim is found again in a programmed summary and every LBA reads
       back
   * - ``trims_again_with_two_failures_on_last_die_then_cut`` (``dv/top/test_top_program_fail.py``)
     - the same on die 3, then a cut after the flush and a mount, after which the trimmed LBAs
       read unwritten and every flushed LBA its data
   * - ``gc_stream_trims_fail_twice_on_one_die`` (``dv/top/test_top_again.py``)
     - the hot stream held at word line W-1 by a held program status, so 2,400 trims land in a GC
       die word line, whose program fails, then the GC stream's next program of that die fails
       and the GC stream comes back to the die during the read-back; the read-back goes on while
       the hot stream still waits, then every command and a flush complete, both blocks are
       retired and every trim is found again in a programmed summary
   * - ``trims_again_then_cut`` (``dv/top/test_top_again.py``)
     - 2,400 trims in one hot die word line whose program fails, then a flush with no other
       traffic completes, and after a cut and mount every trimmed LBA reads unwritten and every
       written LBA its data
   * - ``test_program_fail_cut`` (not written)
     - program failure, then a cut before the re-drive programs; flushed LBAs read back and no
       LBA maps to the failed slot (R2-1)
   * - ``test_redrive_cas_fails`` (not written)
     - write A, fail its word line, overwrite A before the re-drive compare-and-swap; the
       compare-and-swap fails, its copy is programmed and releases the handle once, the holding
       entry leaves, and a flush waits until the overwrite record is durable
   * - ``test_retired_tail_dropped`` (not written)
     - program failure on one plane of a die word line whose summary plane programs, then a cut
       and mount; the tail word line's records are dropped because the block is retired, and no
       two records with one sequence number are replayed
   * - ``overwrite_while_program_awaits_status`` (``dv/top/test_top_basic.py``), ``overwrite_while_program_fails`` (``dv/top/test_top_program_fail.py``)
     - overwrite while the previous copy awaits program status, with that program then passing
       or failing; the dead failed slot releases its handle at once
   * - ``erase_failure_at_open`` (``dv/top/test_top_health.py``)
     - erase failure at open; the superblock opens without the block and the OPEN mask says so

Checkpoints and roots
---------------------

The checkpoint cases (``dv/top/test_top_checkpoint.py``, at ``small``) read roots and image pages
straight from the NAND model's arrays and decode them by the formats of the interface
specification (Checkpoint and root). The decoder is ``dv/tb/roots.py``, and ``dv/tb/test_roots.py``
checks it on hand-built media. Before each request the testbench notes ROOT_SEQ, NEXT_SEQ, the
stream registers, the roots on the media and, for every LBA, the versions that a change numbered
below S0 may still show: the newest completed one and every one accepted after it. Once the root
has committed it checks the following.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - item
     - check
   * - root header
     - magic, the build's parameters, root sequence one above ROOT_SEQ before the request, S0 not
       below NEXT_SEQ before the request (exactly it with no traffic), ``fresh`` only from format
   * - root place
     - root n at the n-th die word line of the log after format: word line 0 on dies 0 to D-1, then
       word line 1, skipping excluded dies, then the other root superblock from word line 0
   * - checkpoint list
     - 1 to 4 distinct data superblocks, none of them in the previous root's list, each with
       word line and die 0 and the mask of its good blocks, and no more than the image needs
   * - stream positions
     - a superblock that the stream held between request and commit, with the mask of its good
       blocks, and every earlier die word line in stream order confirmed at the commit
   * - other entries
     - no resume positions, the exclusion mask of the root superblock, zero reserved bits and
       zero entries past entry 94
   * - image
     - every slot reads ``OK``. Each map entry is unmapped, poisoned or a slot whose data and
       out-of-band LBA belong to one of the noted versions. The bad-block part equals the table
       firmware wrote plus any block the case retired. With no map change after the request the
       bitmap holds exactly the slots of the image map, and the superblock table's counts equal
       the image bitmap. A fresh image has zero read counts and counts
   * - registers
     - ROOT_SEQ and CHECKPOINT_SEQ of the new root, ``ROOT_SB`` naming the superblock of the next
       root, ``CHECKPOINTING`` low

A checkpoint that has not ended after 200,000 cycles fails, besides the progress watchdog.

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - case
     - stimulus and check
   * - ``format_root``
     - after format exactly one root, root 1 at word line 0 of die 0 in root superblock 0, with S0
       1 and ``fresh``. Its stream positions name the superblocks of the stream registers at their
       first die word line, its checkpoint superblocks read ``CHECKPOINT``, the fresh image takes
       one die word line, and NEXT_SEQ is 1
   * - ``format_root_excluded_die``
     - the same with plane 0 of die 0 factory bad in root superblock 0; root 1 goes to die 1 and
       the exclusion mask has bit 0 set
   * - ``format_high_reserve``
     - format with ``PRECLEARED`` at RESERVE 26, GC_START 28, GC_STOP 30, SEQ_SPAN_MARK 1,500 and
       CHECKPOINT_OPENS 0 ends with ``MOUNT_DONE`` and ``FREE_LOW``, and FREE_POOL is NUM_SBS less
       the root superblocks and those format takes. Hot and cold writes, a flush and their read-back
       complete, and FREE_POOL does not change
   * - ``format_highest_reserve``
     - the same at RESERVE NUM_SBS - 5, GC_START NUM_SBS - 3 and GC_STOP NUM_SBS - 2
   * - ``format_without_stream_superblocks``
     - every block of superblocks 2 to NUM_SBS - 3 factory bad, RESERVE 2, format with
       ``PRECLEARED``; format ends within its erase bound with ``MOUNT_FAIL`` and not
       ``MOUNT_DONE``, FATAL_CAUSE 2, ``o_irq`` high, STATUS neither ``MOUNTED`` nor busy, and a
       host read completes not-ready
   * - ``format_without_checkpoint_superblock``
     - the same with three good superblocks, which the streams take, so the checkpoint finds none
   * - ``format_again_after_failure``
     - the first of these, then a reset, a corrected bad-block table and a second format, which
       mounts with the expected FREE_POOL and serves hot and cold writes, a flush and read-back
   * - ``mount_without_fresh_superblock``
     - format takes every good superblock, the hot stream is filled past room for a mount pad,
       and after a cut mount ends with ``MOUNT_FAIL`` and FATAL_CAUSE 1
   * - ``checkpoint_in_traffic``
     - a checkpoint requested in random reads, writes, trims and flushes over 2,048 LBAs; the
       next root sequence and an image that matches the model
   * - ``checkpoint_done_interrupt``
     - a checkpoint with no traffic; the exact image checks, S0 equal to NEXT_SEQ, and the
       registers. ``CHECKPOINT_DONE`` is set and ``CHECKPOINT_FAIL`` is not, ``o_irq`` follows
       ``INT_ENABLE`` and falls when the bit is cleared by writing 1
   * - ``checkpoint_opens_trigger``
     - CHECKPOINT_OPENS 2 and sequential writes with no request; a root follows once the streams
       have opened two superblocks since format, and not before
   * - ``previous_checkpoint_freed``
     - a second checkpoint; the superblocks of the first go from ``CHECKPOINT`` through the erase
       gate to ``FREE`` within 100,000 cycles, are not erased on the way, and FREE_POOL changes by
       the superblocks freed less those taken
   * - ``image_program_failure``
     - a program failure on one plane of the first image program; ``CHECKPOINT_FAIL`` and not
       ``CHECKPOINT_DONE``, ROOT_SEQ, CHECKPOINT_SEQ and the roots on the media unchanged. The
       next checkpoint commits, with the failed block in its bad-block part
   * - ``root_wrap``
     - 48 checkpoints after format at ``small`` (24 roots per root superblock), each after a few
       writes and checked in full. Root superblock 1 is erased only between roots 24 and 25 and
       root superblock 0 only between roots 48 and 49, which leaves root 49 alone in superblock 0
       and roots 25 to 48 in superblock 1 (DR-11)

Power cuts and mount
--------------------

A cut (``Environment.power_cut``) falls on a clock edge. The NAND model loses every program and
erase whose status has not transferred to the block and tears the pages of any that had started,
read buffers still at the channel controllers are dropped, DRAM is cleared, and the block is reset.
Firmware then programs the layout and sets MOUNT (``Environment.mount_checked``).

Before each mount the model computes from the media the reads allowed: root probes (slot 0 of a
page of plane 0 in superblocks 0 and 1, at most 2D x (3 ceil(log2 W) + 6) of them), one read
per image part on each page of the checkpoint named by the newest root, the summary slots of the
scanned superblocks, and every page of each die's tail word line (and of the programmed word line
below a tail whose summary is unreadable). Every page read between the MOUNT write and
``MOUNTED`` is checked against this set. A read outside it fails, and so does an image part,
summary slot or tail page left unread. ROOT_SEQ after mount must be one above the newest root
on the media. The number of reads and of tail-check pages is logged beside the mount-read target.
Then every LBA is read back against the model, in which each LBA may give its newest outcome
acknowledged before a completed flush or that of any later write or trim, and the map, bitmap and
counts are checked as at the end of every test. Once any read has found the slot of one of these
outcomes uncorrectable, before the cut or after it, the LBA may also read uncorrectable or
poisoned, and after a sticky error no longer its data.

A mount that has not ended after 400,000 cycles at ``small`` (20,000,000 at ``full``, where the
count rebuild alone reads 16.8 million bitmap beats) fails, besides the progress watchdog, and so
does a wait of a case for its cut point after 200,000 cycles.

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - case (``dv/top/test_top_cut.py``)
     - stimulus and check
   * - ``random_cuts``
     - seeds 1 to 3, CHECKPOINT_OPENS 2. Three rounds of random traffic over 2,048 LBAs, now and
       then a checkpoint request, and a cut 2,000 to 30,000 cycles in, each followed by a mount
       and the checks above (DR-14)
   * - ``cut_during_checkpoint_segments``
     - cut at a random cycle of the first image program; no new root is on the media and mount
       uses the previous one
   * - ``cut_during_checkpoint_barrier``
     - cut once every image program is confirmed, before or while the root is programmed
   * - ``cut_during_checkpoint_root``
     - cut at a random cycle of the root program; mount uses the previous root or the new one if
       it reads whole (DR-11)
   * - ``cut_after_summary_before_checkpoint``
     - 600 writes and a flush, 40 more writes, cut up to 400 cycles later with no checkpoint
       since format; mount replays the journal
   * - ``cut_during_mount``
     - cut, then a second cut at a random cycle after the first mount's eighth page read, then a
       full mount
   * - ``program_fail_flush_cut``
     - a program failure on one plane of the next stream program, a flush behind it, and a cut
       as soon as the flush completes (DR-3)
   * - ``cut_after_open``
     - RESERVE 2, GC_START 4, GC_STOP 5; writes with trims and flushes until the hot stream moves
       to its successor, then a cut (DR-5)
   * - ``double_cut``
     - cut, mount, 300 writes and a flush, a second cut with no checkpoint since the mount, and
       mount again (DR-6)
   * - ``unmapped_trim_span``
     - a trim of 4,096 unmapped LBAs leaves NEXT_SEQ unchanged, eight writes move it by eight,
       then flush, cut and mount; NEXT_SEQ resumes at or above its value at the cut (DR-7)
   * - ``cut_during_root_switch``
     - checkpoints until root superblock 0 is full, then a cut at a random cycle of the erase of
       root superblock 1 or of the root program after it; mount finds root 24 or 25 (DR-11)
   * - ``lost_record_orphan``
     - LBA 77 written, flushed and checkpointed, overwritten in the hot stream, whose die word
       line stays open, and again in the cold stream, whose die word line programs; cut. The
       counts must equal the set bits after mount (DR-14)
   * - ``checkpoint_dram_error_cut``
     - both write-backs of one dirty map line fail during the drain; ``CHECKPOINT_FAIL`` and no
       new root, then cut and mount (DR-15)
   * - ``checkpoint_after_failed_drain``
     - 128 writes and a flush, then both write-backs of the line of LBA 100 fail in a checkpoint
       drain, which commits no root. The next checkpoint must write the kept line and commit, and
       after a cut and mount every LBA of the line reads back (DR-15)
   * - ``mount_bad_summary``
     - 1,200 writes and a flush, a cut, then the primary summary of word line 1 on the first die
       of the hot stream's superblock made uncorrectable. Mount skips it, counts it in
       ERR_SUMMARY_LOST and raises ``SUMMARY_LOST``. The LBAs of that die word line may read
       unwritten, and every other flushed LBA reads back (DR-15)
   * - ``uncorrectable_slot_in_tail``
     - 200 writes and a flush, a cut, then one data slot of the tail word line of the first
       member die of the hot stream's superblock made uncorrectable. After mount every other
       LBA of that word line must read back its flushed data
   * - ``trim_in_failed_word_line``
     - 96 writes and a flush, a trim of LBA 40, then the next stream program fails on its lowest
       plane and must hold the trim record in its summary. A flush behind it completes, then a
       cut. LBA 40 must read unwritten after mount, not its old data (R2-1)
   * - ``open_records_unreadable``
     - writes until the hot stream moves to its successor, 32 writes there and a flush, a cut,
       then the first summary of the old superblock that holds the successor's OPEN records is
       made uncorrectable. Mount must reach the successor through another copy and read its data
       back. The LBAs of the unreadable die word line may read unwritten (R2-2)
   * - ``retired_die_in_checkpoint``
     - a word line of writes and a flush, a checkpoint request, another word line of writes and
       a flush, then the next program of die 1 in the hot superblock fails on its lowest plane
       while the checkpoint runs. After the root commits, 16 writes, a flush and a cut. The data
       flushed on die 1 before the failure must read back, so the root's member mask must be
       the one the superblock opened with
   * - ``mount_pad_no_room``
     - writes until the hot stream assigns word line W-3 and a flush, so L + 2 > W - 2, then a
       cut. The hot stream must resume at word line 0 of a fresh superblock, which the mount
       root names as its newest resume position. 64 writes, a flush, a second cut and a mount
       that reads them back (R2-4)
   * - ``ninth_resume_position``
     - CHECKPOINT_OPENS 0. Each round writes until the hot stream's superblock holds word line
       W-3, then flushes, cuts and mounts. Each mount root keeps S0 and the resume positions it
       mounted from, and adds one at word line 0 of a fresh superblock for exactly the streams
       whose superblock had no room for a mount pad (L + 2 > W - 2, L taken from the programs on
       the media), the idle streams included. The hot stream needs its ninth position at mount 9,
       which must take a checkpoint, with a newer S0 and no resume positions (R2-4)
   * - ``gc_empties_new_superblock``
     - superblocks 18 to 31 bad in every block, so format leaves 16 in the pool. CHECKPOINT_OPENS
       0, RESERVE 2, GC_START 6, GC_STOP 8. Up to 2,304 four-block writes over 768 LBAs with a
       flush every 100, so superblocks empty and are reused while GC runs. Every erase of a data
       block is checked against the newest root on the media: a block holding data recorded at or
       after that root's S0 is protected and must not be erased. Then a flush, a cut and a mount
       (DR-1). The pool stands at GC_START after mount, so the end reads wait until GC has stopped:
       ``GC_ACTIVE``, ``CHECKPOINTING`` and ``CHECKPOINT_PENDING`` clear and no die command for
       4,096 cycles, within 200,000 cycles
   * - ``torn_root_middle_page``
     - CHECKPOINT_OPENS 0, 200 writes and a flush, then a cut in the array time of the next root
       program, leaving plane 0's lower and upper pages erased and its middle page good. Mount
       must put its root on the next die word line and program nothing on the torn one
   * - ``mount_sort_read_error``
     - random traffic, a flush and a cut, then ``SLVERR`` with random data on mount's first one-beat
       read of a sort entry. Mount must end with ``MOUNT_FAIL`` and ``FATAL_CAUSE`` 5
   * - ``mount_summary_read_error``
     - the same with the error on the last beat of mount's first record burst from the summary
       working page
   * - ``mount_pad_bad_planes``
     - factory bad blocks at die 0 plane 0 of superblocks 2 to 4 and die 1 plane 1 of superblocks 5
       to 13, cold writes up to word line W-3, 16 hot writes, a flush and a cut. Mount gives the
       cold stream a fresh superblock and pads the others, and every LBA must read back
   * - ``mount_pad_program_fail``
     - 64 writes, a flush and a cut, then the first mount pad fails on its lowest plane. Mount
       must fail with ``FATAL_CAUSE`` 1, and no later program may reach the failed block through a
       second mount and the end checks
   * - ``mount_pad_fail_reset``
     - as ``mount_pad_program_fail`` with a reset before the second mount, then hot and cold
       writes. No program may reach the failed block
   * - ``mount_pads_fail_twice``
     - two mounts in a row whose pads fail in two places, then a mount with no failure and hot and
       cold writes. No program may reach either failed block
   * - ``mount_pads_fail_twice_reset``
     - the same with a reset before the mount with no failure
   * - ``reused_superblock_after_trim``
     - superblocks 2 to 14 with die 0 alone and 15 to 31 bad, CHECKPOINT_OPENS 0,
       ERASE_GATE_TIMEOUT 2,000, then GC_START 4 and GC_STOP 5. Hot writes fill superblocks A and B
       and put 32 LBAs in C, B is trimmed whole, then cold writes fill superblocks, each trimmed
       once full, until the cold stream erases B or has filled eight. A flush, a cut, and every
       flushed LBA must read back after mount
   * - ``full_size_cut``
     - at ``full``: 3,008 writes and a flush, 1,472 more writes and a cut at a random cycle of
       the first program among them, then mount and a read of every LBA written

The end of a mount is seen at the interrupt output as well. During these mounts the testbench
reads INT_STATUS, CONTROL and STATUS in that order every 64 cycles, so a ``MOUNT_DONE`` seen
before ``MOUNTED`` fails, and so does ``o_irq`` seen high before an enabled bit is set.

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - case (``dv/top/test_top_stats.py``)
     - stimulus and check
   * - ``mount_done_interrupt``
     - format, 300 random commands over 2,048 LBAs, a flush and a reset, then a mount with
       ``MOUNT_DONE`` and ``MOUNT_FAIL`` enabled. ``MOUNT_DONE`` is set and ``MOUNT_FAIL`` is
       not, FATAL_CAUSE reads 0, ``o_irq`` is high, follows INT_ENABLE and falls when the bit is
       cleared by writing 1. Every LBA then reads back against the model
   * - ``mount_fail_interrupt``
     - MOUNT after reset on blank media. The only die commands are the 2D root probes of word
       line 0 (slot 0, lower page, plane 0, each die of both root superblocks).
       ``MOUNT_FAIL`` is set and ``MOUNT_DONE`` is not, FATAL_CAUSE reads 3 (no readable root),
       ``o_irq`` follows INT_ENABLE and the W1C, and the block stays unmounted, so a host read
       completes with ``NOT_READY``. A format then ends with ``MOUNT_DONE``, and 100 random
       commands and the end checks follow
   * - ``stream_next_word_line``
     - rounds of six cold writes, a flush and idle dies; after each round ``STREAM_COLD`` gives
       the word line of the die word line that follows the cold stream's newest program
   * - ``relocation_statistics``
     - 640 writes close the first host superblock, and reads of one LBA take it past
       ``READ_DISTURB`` 64. At the first GC read of the victim the eight live LBAs last in its
       bitmap are overwritten, and eight more as GC reads them. The model counts every GC read of
       a live slot as one compare-and-swap, which must fail if a write of its LBA completed before
       the read returned, must succeed if no host change was accepted before its copy reached the
       die, and may do either otherwise. ``RELOCATIONS`` and ``CAS_FAILED`` must sum to that count
       and lie within those bounds, at least one must fail, and every other statistic must match
       the testbench's count. ``MAP_HITS`` and ``MAP_MISSES`` depend on the cache contents, which
       the ports do not show, so only their sum is checked against the map operations

Not yet written:

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - test
     - stimulus and check
   * - ``test_gate_zero_count_cut``
     - overwrite the last valid slot of a closed superblock, force its reuse, cut before the
       record's word line programs, mount, read back (DR-1)
   * - ``test_root_search_excluded_die``
     - a root superblock with an excluded die and with stale roots in a block that failed its
       erase; mount picks the newest root (R2-3)
   * - ``test_cut_torn_tail``
     - cut during a program with the summary page readable; the tail check drops the word line,
       a second mount still drops it through PREV_DROPPED (R2-1)
   * - ``test_repeated_short_mounts``
     - twenty cuts each shortly after mount reports mounted; the free pool does not shrink, and
       the ninth mount without a checkpoint takes one (R2-4)
   * - ``test_format``
     - format on a fresh NAND model, cut at once, mount finds the first root; format with
       ``PRECLEARED`` on a zeroed DRAM; format of a used NAND model whose root superblock 1 holds
       roots with higher root sequences, then cut and mount, which must find the new root
   * - ``test_trim_in_failed_word_line_cut``
     - a trim of a flushed LBA journaled in a hot die word line whose program then fails, a
       flush that completes after the failure, a cut and mount; the LBA reads unmapped
   * - ``test_open_summary_lost``
     - the stream moves to its successor and writes and flushes there, a cut, and the summary
       holding one set of OPEN records made uncorrectable; mount follows the other set and
       every flushed LBA in the successor reads back
   * - ``test_retired_after_open_checkpoint_cut``
     - writes on every die of the hot superblock, a program failure that retires a block of
       die 1 in it, a checkpoint, a cut and mount; the LBAs written earlier on die 1 read back

Reset
-----

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - test
     - stimulus and check
   * - ``reset_idle`` (``dv/top/test_top_reset.py``)
     - reset alone; every valid and ready output low during reset, unmounted after it
   * - ``reset_with_program_beats_half_sent`` (``dv/top/test_top_reset.py``)
     - reset between a program's header and its slot beats and with programs queued, then mount;
       the buffer manager sees no use after free (DR-8)
   * - ``reset_in_traffic`` (``dv/top/test_top_reset.py``)
     - reset in the middle of mixed traffic, then mount
   * - ``first_cycle_access`` (``dv/top/test_top_reset.py``)
     - reset while a release, a read result and a completion wait at their ports, which must
       drop in the first cycle of reset. A host command, a write handle and an APB write are
       presented in the first cycle after reset ends, and an APB read after a second reset. The
       command and the handle are taken within ``NUM_SBS`` + 256 cycles, the command completes
       with ``NOT_READY``, the handle is released at once, and both register accesses complete
       with their data. ``o_status_ready`` rises within the same time, and no die command or DRAM
       access is issued before format starts. A die status cannot be presented then, because
       none may arrive for a command issued before reset (DR-8).

Random tests
============

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - test
     - content
   * - ``random_traffic``, ``random_traffic_backpressure`` (``dv/top/test_top_random.py``)
     - mixed reads, writes, trims and flushes with random backpressure on ``small``, several
       seeds
   * - ``test_random_errors`` (not written)
     - the same with random program, erase, uncorrectable and DRAM errors
   * - ``random_cuts`` (``dv/top/test_top_cut.py``)
     - cuts at random cycles followed by mount, invariants checked after every mount (DR-14), as
       described under Power cuts and mount
   * - ``wa_random_overwrite`` (``dv/top/test_top_gc_wa.py``)
     - ``wa`` geometry: sequential fill, then uniform random 4 KiB overwrites of 3N blocks;
       write amplification over the last 2N blocks within 5% of the model's on the same trace, and
       the free pool compared with RESERVE in every cycle never below it (DR-12). The run that fits
       one case's time overwrites N/12 = 7,308 blocks and measures the last half of them, on
       shortened array times, and ``DCF_WA_OVERWRITES`` sets the plan's 3N
   * - ``soak_gc`` (``dv/top/test_top_soak.py``)
     - seeds 1 to 3 at ``small`` with RESERVE 2, GC_START 16 and GC_STOP 18: LBAs 0 to 2,047
       written once in 8-block writes, then random reads, writes and trims of 1 to 8 blocks
       (3, 6 and 1 in 10) with a flush for 2.5% of commands, until 3 x 2,048 blocks are written
       (``DCF_SOAK_FACTOR`` sets another multiple). GC starts once about eight superblocks are
       written and runs from then on. The shell counts the cycles in which the free pool is below
       RESERVE, which must be none, and the run ends with the end-of-test checks over every LBA
   * - ``soak_failures``
     - the same with failures at fixed rates: a program failure of one member plane on 1 in 60
       stream programs, an erase failure of one plane on 1 in 40 stream erases, an uncorrectable
       slot (sticky or transient) every 20,000 cycles and a corrected-bit count every 15,000
       cycles on a random programmed data slot, an error response on one beat of 5% of the map
       line fills and on the next read-count read or write every 20,000 cycles. The free pool may
       dip into the reserve for a re-drive, so it must stay at 1 or above
   * - ``soak_cuts``
     - the same failures with CHECKPOINT_OPENS 6, a checkpoint request every 60,000 cycles and
       an error response to one or two map write-backs every 30,000 cycles, in four rounds. Each
       round ends in a cut at a random cycle up to 20,000 cycles into more traffic, followed by a
       mount and the checks of Power cuts and mount
   * - ``read_rate_capacity``
     - ``full`` geometry, reads only, on the capacity NAND timings of the design specification
       (Read rate): at least 3.4 million reads per second, with the NAND model's own rate under
       the ideal FTL above 4.5 million (DR-13)
   * - ``read_rate_nominal``
     - the same workload on the nominal NAND timings: at least 95% of the NAND model's own rate
       on the same trace under the ideal FTL (DR-13)
   * - ``read_rate_with_writes_capacity`` (``dv/top/test_top_gc_rate.py``)
     - ``full`` geometry, capacity timings: the trace of ``read_rate_capacity`` run reads only and
       then again with a one-block write of an untouched LBA beside every fourth read. Both rates
       are reported, and the run with writes must reach 3.4 million reads per second with GC
       active in the window (DR-13)

Besides the progress watchdog, the soak fails a host command still in flight 200,000 cycles
after it was accepted, because reads and DRAM traffic keep the watchdog quiet while writes wait.
At the end it requires GC to have read at least one victim.

The soak keeps the map of ``small`` in the map cache, which holds 32,768 entries, so a line is
filled only at its first access after format or mount and is written back only by a checkpoint.
A fill error is therefore injected on a line that is not yet cached, with host traffic held off
the line until a read of the whole line returns, so the model knows each poisoned entry exactly.
At that point no entry of the line has been written, so the soak makes no orphan. Bitmap,
bad-block table and journal staging errors are not injected. A die word line whose summary holds
OPEN records fails at the same rate as any other stream program, and the soak counts the failures
it injects there.

The ``wa`` run uses GC_START 6, GC_STOP 8, EPOCH_CLOSES 8 and CHECKPOINT_OPENS 64, with the other
settings at reset values, and the model uses the same settings. Write amplification is the sum of
the programmed slots counted by the block's statistics registers (data, relocation, padding,
summary and checkpoint), read over APB at the window's start and end, over the host blocks
written, which is the definition of the interface specification (Counters). The test prints these
counts beside the model's, and the model's figure both with and without a checkpoint unit. While
the checkpoint unit is not wired into the block, the 5% check uses the model run without one
(``checkpoint_unit=False``: no protection, checkpoints or checkpoint padding). The shell of the testbench compares the valid tracker's free pool count
with the RESERVE that the test programs in every cycle after format.

Both read-rate runs report, beside the two rates, the block's own cycles per read (command to
die read, die status to result) and where the reads in flight wait, sampled every 128 cycles.
A read can wait at the command port, in the block while its die is ready (for up to or over
1,000 cycles) or not ready, queued at the die, in the array or on the channel, with its status
presented, or between status, result and completion. They also report how often the oldest read
held in the block has its die not ready, and how many die reads passed an older held read.

The NAND model and the ideal FTL have model-only tests (``dv/tb/test_nand_rate.py``), which
run without the RTL:

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - test
     - check
   * - single read, one plane, planes of one die, shared channel
     - one read takes the array time and one transfer; two reads on one plane serialize; reads
       on two planes overlap and take turns on the channel; dies 16 apart share a channel and
       dies 1 apart do not
   * - arrival order
     - a read for a free plane waits behind an older read of its die whose plane is busy
   * - placement
     - the workload's LBAs fill die word line 0 on every die, 12 per plane and 11 on the plane
       holding the summary slot
   * - ideal rate bounds
     - on both timings, no read is faster than one array time and one transfer, the rate is below
       the array and channel bounds and agrees with Little's law within 5%
   * - capacity timings
     - the NAND model alone exceeds 4.5 million reads per second

Unit testbenches
================

Only the hardest units get a testbench of their own: the map cache (ordering under misses,
MSHR and write-back hazards, SECDED and DRAM errors), the victim selector (list operations,
splices and choice against the model's rule), and the write allocator (die word line assembly,
summary slot counts, holding table).

Cover points
============

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - unit
     - cover points
   * - front end
     - command waits on a conflict; younger command passes a waiting one; duplicate tag; handle
       port held by a waiting command; all 256 entries in use
   * - map cache
     - hit under miss; all 31 MSHRs for misses busy; refetch in the spare MSHR; operation waits
       in an MSHR; join and replay pop in one cycle; miss rejected for a full waiting-list
       buffer, for no write-back slot and for every way reserved; fill waits
       for a write-back response; write-back retry; slot kept after a second write-back error
       and serving the next fill; tag word and W-to-E bypass taken; single-bit, clean, dirty,
       replayed and victim-line double-bit errors
   * - allocator
     - in-flight hit in a slot table and in the holding table; die word line with 1 and with more
       than one summary slot; die word line padded by a barrier; stream waits on a die; stream
       passes over a die for a full holding table; host stream waits for the pool; GC stream
       takes from the reserve for a re-drive; OPEN records journaled again; write blocks held by
       the throttle
   * - journal
     - record falls back to the GC stream; barrier with nothing to pad; durable sequence held by
       a failed slot
   * - valid tracker
     - repeated set or clear leaves the count; gate waits on protection, on durability, on a
       read epoch and on the holding table; gate timeout barrier; checkpoint grant inside the
       checkpoint allowance; request before ``MOUNTED`` with no superblock to come
   * - victim selector
     - splice at epoch end; enrolment into the oldest generation; bucket move; tie decided by
       generation; no eligible victim
   * - GC engine
     - pacing counter short; margin taken; pacing off for a victim with no stale slot; failed
       relocation; orphan cleared; victim quarantined for a nonzero count and for an unreadable
       summary
   * - health manager
     - refresh of an open superblock; refresh dropped by generation; merged refresh requests;
       read count saturates
   * - checkpoint and mount
     - checkpoint abandoned; root superblock switch; excluded root die; uncorrectable summary
       skipped; tail dropped; tail kept over an uncorrectable slot beside good ones; PREV_DROPPED
       applied; resume in place; fresh superblock named by a resume position; ninth resume
       position replaced by a checkpoint; that checkpoint without a superblock; sort-area hole;
       record journaled again after a program failure; tail dropped for a retired block

Formal properties
=================

Each property is written once for SymbiYosys, as immediate assertions on history that the
harness keeps, and once as concurrent SVA in a bind module that Verilator checks in simulation.
Harnesses, assumptions, engines and depths are given in the formal verification document.
``make formal`` runs the proofs.

.. list-table::
   :header-rows: 1
   :widths: 22 14 44 20

   * - property
     - unit
     - statement
     - proof
   * - compare-and-swap commit
     - map cache
     - every operation on an LBA sees at commit the value left by the one before it in commit
       order; a compare-and-swap writes only if the entry equals its expected value, and a failed
       one writes nothing new and takes no sequence number; of two with one expected value, only
       the first wins
     - ``formal.map_cas``, k-induction; ``dcf_map_cas_sva``
   * - one update per written block
     - front end, allocator, map cache
     - every block of a write produces exactly one committed map update before the write
       completes, and no update belongs to no write
     - ``formal.map_commit_once`` (commit stage only), k-induction; ``dcf_write_once_sva`` at the
       top level
   * - GC progress
     - GC engine
     - with every ready high and every answer within 3 cycles, a marked victim offers a
       relocation or finishes within a stated number of cycles
     - ``formal.gc_progress``, bounded; ``dcf_gc_progress_sva``
   * - dense sequence numbers
     - map cache
     - each record's sequence number is one more than the previous record's
     - RTL assertion only
   * - per-LBA order
     - map cache
     - operations on one LBA take effect in acceptance order
     - not written
   * - count on flip
     - valid tracker
     - a count changes by one exactly when a bit flips
     - not written
   * - erase gate
     - valid tracker
     - no superblock leaves the gate while protected, while its clearing sequence is not below
       the durable sequence, or before a read-epoch flip after its entry has drained
     - not written
   * - handle ownership
     - allocator
     - every held handle is released exactly once, and a dead failed slot releases at once
     - not written
   * - holding table
     - allocator
     - no entry is lost or duplicated, and an entry leaves only on its copy's success or failure
     - not written

Protocol model counterexamples
==============================

The first four cases are counterexamples that the map-update model met while it was written.
The first three were faults of the design as then stated, and the fourth was a fault of the
model whose scenario is still worth a test. They run at the top level on ``small``.

.. list-table::
   :header-rows: 1
   :widths: 24 38 38

   * - test
     - stimulus
     - expected
   * - ``test_throttle_commit_hang`` (not written)
     - SEQ_SPAN_MARK and the sort area set low, two writes whose blocks land in one die word
       line so that the throttle limit is reached between their commits, then a flush
     - both writes and the flush complete, a checkpoint commits, and nothing hangs
   * - ``test_records_no_place`` (not written)
     - free pool at RESERVE + 1 with the hot stream at the end of its superblock, a trim, and a
       program failure on the die word line that holds the trim record, then a flush
     - the record is journaled again in the GC stream, the flush completes, the gated
       superblocks are erased and host writes resume
   * - ``test_lost_record_superseded`` (not written)
     - write A, then trim A with its record forced into the GC stream's die word line, which
       programs before A's word line reports a program failure, then a flush and a cut
     - the flush completes, and after mount A reads as unwritten
   * - ``test_gc_skip_cleared_slot`` (not written)
     - a victim with LBA A valid, A overwritten before GC reaches its slot
     - GC skips the slot, the victim's count is zero after the walk and it passes the erase gate

The remaining cases are those that the map cache pipeline model caught when a rule of the
pipeline was removed. The model met no counterexample in the design itself. They run on the map
cache testbench.

.. list-table::
   :header-rows: 1
   :widths: 24 38 38

   * - test
     - stimulus
     - expected
   * - ``test_same_entry_back_to_back`` (``dv/unit/map/test_map_cache.py``)
     - two operations on one entry in consecutive slots, an update then a lookup as hits, and
       the same pair waiting on one fill and replayed back to back (a compare-and-swap then a
       lookup)
     - the lookup returns the updated entry in both cases
   * - ``test_map_tag_bypass`` (not written)
     - a miss that evicts dirty line L, then an update of L in the next slot
     - the update misses, waits for the write response of L, refills L, and the map ends with
       the update
   * - ``test_fill_waits_for_write_back`` (``dv/unit/map/test_map_cache.py``)
     - evict dirty line L with its write response held back, then a lookup of L
     - no AR for L before the write response, and the lookup returns the written-back entry
   * - ``test_map_way_reservation`` (not written)
     - two misses to different lines of one empty set in consecutive slots
     - the lines take different ways and both are valid after their fills
   * - ``test_map_refetch_hold`` (not written)
     - a double-bit error injected into an entry of a clean line, a lookup of that entry and, in
       the next slot, a compare-and-swap of it
     - one AR for the line, the lookup returns the DRAM entry, and the compare-and-swap sees the
       refetched entry
