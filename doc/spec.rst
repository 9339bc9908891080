=================================
Decorah-FTL design specification
=================================

Decorah-FTL is the flash translation layer of a 7.68 TB enterprise NVMe SSD, built as one
synchronous block in SystemVerilog for ASAP7 at 333 MHz (3.0 ns). It owns the map from 4 KiB
logical blocks (LBAs) to physical slots, allocates NAND space to host writes and relocations,
tracks which slots hold valid data, collects garbage, handles media errors and rebuilds its
state after a power cut. It serves 64 TLC dies on 16 channels through channel controllers, keeps
its map in DRAM behind an on-chip cache, and leaves policy to firmware through APB registers.

The NVMe controller, buffer manager, channel controllers with their LDPC engines, and DRAM are
outside the block. What is seen at the ports (port lists, beat formats, the DRAM layout, the
record, summary and root formats, the NAND timings of the testbench model and the register map)
is given in the interface specification. This document gives the behaviour behind the ports.

.. contents::
   :local:
   :depth: 1


Geometry and addresses
======================

Geometry
--------

Every size derives from five top-level parameters. Field widths never change with them, so a
reduced build uses the same formats as the full-size one.

.. list-table::
   :header-rows: 1
   :widths: 22 14 64

   * - parameter
     - full size
     - meaning
   * - ``NUM_DIES`` (D)
     - 64
     - dies, die d on channel d mod 16
   * - ``NUM_PLANES`` (P)
     - 4
     - planes per die
   * - ``NUM_SBS`` (B)
     - 1,024
     - blocks per plane, which is also the number of superblocks
   * - ``NUM_WLS`` (W)
     - 682
     - word lines per block
   * - ``NUM_LBAS`` (N)
     - 1,875,000,000
     - host LBAs of 4 KiB

A page is 16 KiB and holds four 4 KiB slots, and the slot is the mapping unit. Word line w
holds pages 3w (lower), 3w+1 (middle) and 3w+2 (upper). Pages 3W and above are never written, so
at full size pages 2,046 and 2,047 stay erased. A die word line is one word line of one die
across its planes, 12P slots, and is written by one multi-plane one-shot program. Superblock b
is block b of every plane of every die. Superblocks 0 and 1 are root superblocks and hold only
checkpoint roots. Every other superblock holds host data, relocated data or checkpoint data and
cycles through the free pool.

The legal range of each parameter is given in the interface specification (Parameters and
geometry).

Physical addresses
------------------

A physical slot address (PPA) is 31 bits with the fields die, plane, block, page and slot,
laid out as in the interface specification (Parameters and geometry). The block field is the
superblock number. Inside a die word line a slot has the position k (0 to 12P-1) defined there,
which orders the slots by plane, then page level, then slot. Only positions on member planes (see
below) are used.

Members
-------

The members of a superblock are its (die, plane) blocks that were good when the superblock was
last opened. The member mask is 256 bits, with bit 4d+p for die d and plane p. A die with at
least one member plane is a member die. The good-plane slot count of a member die is
S_d = 12 x (member planes of d), and the capacity of the superblock is C_b = W x (sum of S_d),
which counts every slot that can be programmed, whether it ends up holding data, a summary or
padding.

Map entries
-----------

A map entry is 32 bits, a poison flag and a PPA, in the format of the interface specification. The
all-zero entry means unmapped, which is safe because PPA 0 lies in root superblock 0 and never
holds host data. An entry is mapped when it is nonzero and not poisoned. The map holds N entries,
one per LBA, and the map index is the LBA.

Sequence numbers
----------------

Every change of a map entry takes the next 32-bit sequence number at the commit stage of the map
cache. Numbers are compared modulo 2^32: a is newer than b when (a - b) mod 2^32 lies in 1 to
2^31 - 1. The S0 of a checkpoint is the next number to be given when it starts, so every change
numbered below S0 is in its image. The span from the S0 of the last committed checkpoint to the
next number is kept below the sort-area size (see `Throttle`_), which is far below 2^31, so the
comparison is never ambiguous.

Policy settings
---------------

The rules below name firmware settings by their registers: ``RESERVE``, ``GC_START``,
``GC_STOP``, ``EPOCH_CLOSES``, ``CHECKPOINT_OPENS``, ``SEQ_SPAN_MARK``, ``ERASE_GATE_TIMEOUT``,
``READ_DISTURB``, ``CORRECTED_LIMIT`` and ``SORT_SIZE``. Their fields, reset values and the limits
that firmware must keep are in the register map of the interface specification. The mount sort
area holds SORT_ENTRIES = 256 x SORT_SIZE records.


Units
=====

The block is a set of units around one serialization point, the map arbiter. The top level,
``dcf_top``, instantiates and connects them. Its only logic of its own is the count of quarantine
reports shown in ``QUARANTINED``.

.. list-table::
   :header-rows: 1
   :widths: 20 20 60

   * - unit
     - module
     - job
   * - command front end
     - ``dcf_cmd_frontend``, ``dcf_cmd_table``, ``dcf_cmd_conflict`` and submodules
     - in-flight command table, conflict check, splitting, read results, completions, flush
   * - map arbiter
     - ``dcf_map_arbiter``
     - takes map operations from the three clients, keeps per-client order
   * - map cache
     - ``dcf_map_cache`` and submodules
     - 8-way cache of map lines with SECDED, 32 MSHRs, 8 write-back slots, the single commit stage
       and sequence numbers
   * - write allocator
     - ``dcf_write_alloc``, ``dcf_stream``, ``dcf_slot_table`` and submodules
     - three streams, die word line assembly, summary slots, program and erase issue, handle
       hold and release, in-flight read query, holding table
   * - valid tracker
     - ``dcf_valid_tracker``, ``dcf_sb_state``, ``dcf_free_pool`` and submodules
     - DRAM bitmap read-modify-write, 22-bit counts, per-superblock state, free pool, erase
       gate and its read-epoch flips
   * - victim selector
     - ``dcf_victim_select``
     - cost-benefit lists, epochs and generations, victim choice in fixed time
   * - GC engine
     - ``dcf_gc_engine``
     - victim walk, reads, compare-and-swap relocation, pacing grants
   * - health manager
     - ``dcf_health``
     - bad-block table, read counts, retirement, re-drive, poisoning, refresh requests
   * - journal
     - ``dcf_journal``
     - record staging, summary headers, durable sequence, barriers, span trigger
   * - checkpoint
     - ``dcf_checkpoint``
     - checkpoint image, roots
   * - mount sequencer
     - ``dcf_mount``, ``dcf_format``
     - root search, checkpoint load, summary scan, tail check, replay, rebuild, resume, format
   * - registers
     - ``dcf_apb_regs``
     - APB registers, statistics, interrupt
   * - die port
     - ``dcf_die_port``
     - die command arbitration and beat framing, status routing, read-epoch counts
   * - DRAM port
     - ``dcf_dram_port``
     - AXI4 arbitration and ID routing

The common pieces are a single-port and a 1R1W RAM wrapper (a behavioural model in simulation,
an ASAP7 fakeram macro in synthesis for arrays over 4,096 bits), a FIFO, a round-robin arbiter,
and the SECDED encoder and decoder.

On-chip storage
---------------

.. list-table::
   :header-rows: 1
   :widths: 30 40 30

   * - storage
     - size
     - placement
   * - map cache data
     - 2,048 lines x 16 entries x 39 bits
     - 16 single-port 2048x39 macros, one per entry offset
   * - map cache tags
     - 256 sets x 8 ways x (19-bit tag, valid, dirty)
     - single-port macro, one set per word
   * - map cache victim pointers
     - 256 x 3 bits
     - flops
   * - map cache waiting lists
     - 64 entries (client, request ID, kind, offset, new and expected entry, next pointer)
     - 1R1W macros, being over 4,096 bits
   * - map cache write-back slots
     - 8 x 16 entries x 32 bits
     - flops
   * - map cache fill buffer
     - 128 beats x 136 bits (MSHR, beat, error flag, data)
     - 1R1W macros, being over 4,096 bits
   * - stream slot tables
     - 3 x 64 dies x 48 positions x 16-bit handle
     - single-port macros
   * - holding table
     - 96 x (state, PPA, handle, LBA, destination die word line)
     - flops
   * - counts and superblock state
     - 1,024 entries
     - macros
   * - list links
     - 1,024 x 20 bits
     - macro
   * - in-flight commands
     - 256 entries
     - flops

Command front end
-----------------

The front end accepts read, write, trim and flush commands, holds up to 256 of them, checks
conflicts, splits commands into per-block or per-line map operations, and produces read results
and completions. It takes write handles and passes each block of a write to the write allocator.
For a read it looks up the entry, asks the allocator whether the slot is still unconfirmed, and
either returns the held handle or issues a one-slot read to the die. The rules are in
`Host commands`_.

Map arbiter and map cache
-------------------------

The arbiter takes operations from three clients (front end, allocator, health manager) and
passes them to the cache in one stream. Each client has its own queue of two
requests, and the clients are granted by round robin. A client's next operation is granted in the
slot after its previous one, while that one is still at tag compare, so a single client such as the
front end can issue one operation per slot. Operations of one client are accepted in their queue
order. The cache holds 2,048 lines of 16 entries, each entry with a (39,32)
Hsiao SECDED code, and commits every entry change in one stage. The rules are in
`Map operations`_.

Write allocator
---------------

The allocator runs the three streams (host hot, host cold, GC destination). It assigns slots,
builds die word lines, asks the journal for summary slots, issues programs and erases, holds
every buffer handle until its program succeeds, and answers the in-flight read query. It also
keeps the holding table of failed slots. The rules are in `Streams and die word lines`_ and
`Program failure`_.

Valid tracker
-------------

The valid tracker applies set and clear operations to the bitmap in DRAM, keeps the 22-bit
count and the state of each superblock, and runs the erase gate, which flips the read epoch. The
rules are in `Valid tracking`_ and `Erase gate`_.

Victim selector
---------------

The selector keeps every eligible superblock on one of 512 lists and returns a victim in a fixed
number of cycles. The rules are in `Victim selection`_.

GC engine
---------

The GC engine walks a victim, reads its valid slots, relocates each by compare-and-swap and
grants host slots while the free pool is low. The rules are in `Garbage collection`_.

Health manager
--------------

The health manager sees every die status. It keeps the bad-block table and read counts in DRAM,
retires blocks, drives re-drives and poisons, and queues refreshes. The rules are in
`Media errors`_.

Journal
-------

The journal receives every record from the commit stage and every control record, stages them
in DRAM in the summary areas of die word lines, tracks durability and runs barriers. The rules
are in `Journal and durability`_.

Checkpoint unit
---------------

The checkpoint unit writes the checkpoint image to free superblocks, runs the closing barrier
and appends roots. The rules are in `Checkpoint`_ and `Roots`_.

Mount sequencer
---------------

The mount sequencer finds the newest root, loads the checkpoint, scans and replays the journal,
rebuilds counts and state, resumes the streams and commits the mount root. It also runs format.
The rules are in `Mount`_ and `Format`_.

Registers
---------

The register unit holds the policy settings, the DRAM layout bases, the mount and format
controls, statistics and the interrupt status and mask. It drives ``o_irq`` as the OR of the
unmasked status bits. Read data and ``PSLVERR`` are taken in the setup phase from one address
decode, so every access completes in its first access cycle. The counters sit in
``dcf_regs_counters`` and the interrupt registers in ``dcf_regs_irq``.

Die port
--------

The die port arbitrates die commands from the units that use the dies. A beat is passed on only
for a die whose ready bit is set, so a busy die never blocks another. Host reads go first and
carry the priority flag that lets the channel controller suspend a program or erase on that die.
The port keeps, for each die, whether a command is open on it and which unit owns it, and
reports the open dies to its clients. It routes each status to the unit named by ``ctx[15:13]``
and holds the counters of outstanding host reads per read epoch.

DRAM port
---------

The DRAM port arbitrates the AXI4 master between the map cache and the other DRAM clients and
routes responses by ID, using the ID map of the interface specification (DRAM port). A client
that reads an address it has written waits for the write response first.


Unit interfaces
===============

Every channel between units is valid/ready unless it is marked as having no backpressure. A unit
that issues requests whose responses have no backpressure holds a credit, room for the response,
before it issues. Struct types are in the unit-interface part of ``dcf_pkg``.

Source files
------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - folder
     - modules
   * - ``rtl/frontend/``
     - ``dcf_cmd_frontend`` and its table, conflict and other parts
   * - ``rtl/map/``
     - ``dcf_map_arbiter``, ``dcf_map_cache`` and submodules
   * - ``rtl/alloc/``
     - ``dcf_write_alloc``, ``dcf_stream``, ``dcf_slot_table`` and submodules
   * - ``rtl/valid/``
     - ``dcf_valid_tracker``, ``dcf_sb_state``, ``dcf_free_pool`` and submodules
   * - ``rtl/gc/``
     - ``dcf_victim_select``, ``dcf_gc_engine``
   * - ``rtl/health/``
     - ``dcf_health``
   * - ``rtl/journal/``
     - ``dcf_journal``, ``dcf_checkpoint``
   * - ``rtl/mount/``
     - ``dcf_mount``, ``dcf_format``
   * - ``rtl/regs/``
     - ``dcf_apb_regs``, ``dcf_regs_counters``, ``dcf_regs_irq``
   * - ``rtl/port/``
     - ``dcf_die_port``, ``dcf_dram_port``
   * - ``rtl/``
     - ``dcf_top``

Map arbiter and cache
---------------------

.. list-table::
   :header-rows: 1
   :widths: 20 22 58

   * - channel
     - direction
     - content
   * - ``req[c]``
     - client c to arbiter
     - ``map_req_t``, one valid/ready channel per client (0 front end, 1 allocator, 2 health).
       Ready is asserted while the client's queue of two requests has room, so
       every client can hand over a request in the same cycle. The handshake places the request
       in the queue and is not its acceptance. At most one operation is accepted per cycle. A
       trim covers ``lba`` to ``{lba[30:4], last}``, other operations use ``lba`` only.
   * - ``resp``
     - cache to clients
     - ``map_resp_t`` broadcast with no backpressure, selected by its client field. A trim gives
       one response per entry of its range, in entry order. A lookup gives ``changed`` = 0 and
       the entry in ``previous``. Update, compare-and-swap and trim give the entry before the
       operation in ``previous``, and ``changed`` = 1 when the entry was written, in which case
       ``seq`` is valid. Compare-and-swap success is ``changed``.
   * - ``record``
     - cache to journal
     - ``map_record_t``, one per change, in sequence order
   * - ``valid_op``
     - cache to valid tracker
     - ``valid_op_t``, one per change, in sequence order (clear the previous PPA if mapped, set
       the new PPA if mapped). The commit stage stalls while either this or ``record`` is not
       ready.
   * - ``seq_next``
     - cache out
     - the next sequence number to be given, 32 bits
   * - ``drain_flip``, ``drain_done``
     - journal and cache
     - a flip pulse starts a new acceptance epoch, and done is asserted when every operation
       accepted before the last flip has returned. One flip is outstanding at a time.

The map cache owns AXI IDs 0 to 31. The allocator's request ID is {stream 2, die 6, position 6,
2 spare bits}, 16 bits.

Front end
---------

.. list-table::
   :header-rows: 1
   :widths: 22 22 56

   * - channel
     - direction
     - content
   * - host ports
     - top level
     - command, handle, result and completion as in the interface specification
   * - map client 0
     - to arbiter
     - lookups for reads and trims for trims, ID = read-tracker or trim index
   * - ``write_block``
     - to allocator
     - ``write_block_t`` {tag, offset, lba, handle, stream}
   * - ``block_done``
     - from allocator
     - {tag}, no backpressure, one per write block whose update has returned
   * - ``query``
     - to allocator
     - {ppa}, valid/ready. The answer ``query_answer_t`` {hit, handle} comes exactly
       ``QUERY_LATENCY`` cycles after acceptance, with no backpressure. On a hit the retain is
       already queued on the buffer stream ahead of any later release of that handle.
   * - ``retain_sent``
     - from allocator
     - one pulse per hit answer, in answer order, in the cycle after its retain transfers on
       the buffer port
   * - ``die_read``
     - to die port
     - one-slot host read, context unit front end with the read-tracker index, priority flag set.
       It is offered only while the ready bit of its die (``i_die_ready``) is high, and an offer
       that is not taken may be replaced by another read (see `Reads`_).
   * - read epoch
     - to die port
     - the front end tags each read with the epoch bit current when its lookup is accepted,
       counts it as outstanding in that epoch from then on, and reports its end when its die
       status returns or its result is given without a die read
   * - ``barrier``
     - to journal
     - ``barrier_req_t`` {target_seq}, target = ``seq_next`` at flush acceptance, and a
       ``barrier_done`` pulse back, in request order
   * - ``poison``
     - to health manager
     - ``poison_req_t`` {lba, ppa} for an uncorrectable host read
   * - ``mounted``, configuration
     - from mount and registers
     - mounted flag and settings
   * - ``throttle``
     - from top level
     - a level, no trim operation is issued while it is set (see `Throttle`_)

Write allocator
---------------

.. list-table::
   :header-rows: 1
   :widths: 22 22 56

   * - channel
     - direction
     - content
   * - ``relocation``
     - from GC engine
     - ``relocation_t`` {lba, victim ppa, handle}
   * - ``relocation_done``
     - to GC engine
     - {victim ppa, lba, success}, no backpressure
   * - map client 1
     - to arbiter
     - update for host blocks, compare-and-swap for relocations (expected = victim PPA) and
       re-drives (expected = failed PPA), and the holding table's lookups, whose request ID
       carries stream field 3
   * - buffer stream
     - top level
     - retain on a query hit, release on program success for every slot of the die word line
       that carries a handle, or at once for a dead failed slot
   * - ``retain_sent``
     - to front end
     - a pulse in the cycle after each retain transfers on the buffer port, so one per hit
       answer and in answer order, no backpressure
   * - programs, erases
     - to die port
     - context unit allocator, status back, started only on a die that can start a command
       (see `Die commands of the allocator`_)
   * - die ready and open dies
     - top level and die port
     - ``i_die_ready`` of the block and the die port's open dies
   * - ``pool_req``, ``pool_grant``
     - valid tracker
     - {stream, redrive} and {sb}. The tracker enforces the reserve rules for the stream named.
       A host request that waits may be replaced by a GC request, which then holds until taken.
       ``redrive`` is set on a GC request in every cycle in which a re-drive waits for a
       GC-stream slot, and may rise while the request waits.
   * - ``gate_sb``, ``gate_held``
     - valid tracker
     - the superblock at the head of the erase gate, and a register a cycle later that is set
       while a holding-table entry (an entry written in that cycle included) names it
   * - ``pacing``, ``host_grant``
     - from GC engine
     - GC active and the 26-bit grant count, both registered
   * - ``grant_take``
     - to GC engine
     - one per host stream, index 0 host hot and 1 host cold, {valid, S_d} in the cycle the
       stream assigns a die word line while ``pacing`` is asserted, no backpressure
   * - ``successor_wait``
     - to journal
     - one per stream, set while the stream waits for an erased successor, for its OPEN records
       to become durable at word line W-1 or at the end of its superblock, for a staging buffer
       of the die it opens next (``dwl_open_full``) or, for a host stream, for a pacing grant
   * - ``throttle``
     - from top level
     - a level, no write block or relocation is taken while it is set (see `Throttle`_)
   * - member mask
     - DRAM
     - read from the bad-block table as DRAM client allocator, ``id[4:2]`` = 6
   * - ``stream_sb``, ``stream_members``
     - to registers and checkpoint unit
     - levels, the current superblock of each stream and the member mask it was opened with
   * - ``stream_wl``
     - to registers
     - levels, the word line of each stream's current die word line
   * - ``dwl_open``
     - to journal
     - {stream, die, sb, wl} when a die word line is started, with ``records`` set when the die
       word line will hold the successor's OPEN records
   * - ``dwl_open_full``
     - from journal
     - one bit per stream and die, registered, set while neither staging buffer of that stream
       and die is free. A stream offers no open of such a die
   * - ``redrive_busy``
     - to journal
     - a level, set while a failed die word line waits for its walk to the holding table or a
       holding entry waits for its lookup, its re-drive slot or its compare-and-swap answer
   * - ``close``
     - top level
     - {sb}, a pulse with no backpressure in the cycle a refresh request transfers to the GC
       engine. The stream whose open superblock is sb closes it early
   * - ``dwl_seal``, ``dwl_staged``
     - journal
     - ``dwl_seal_t`` {stream, die, data slots, records, summary slots}. ``dwl_staged_t``
       comes back when every record of that die word line is in DRAM, with the staging page of
       its first summary slot (summary slot j is staged at that page + j), and the program is
       issued after it
   * - ``dwl_done``
     - to journal and valid tracker
     - {stream, die, sb, wl, ok}
   * - control records
     - to journal
     - OPEN records as ``control_record_t``
   * - ``pad``
     - from journal
     - {stream, die}, pad and seal the filling die word line now
   * - ``gc_pad``
     - from GC engine
     - pad and seal the GC stream's filling die word line if a relocation has been assigned in
       it, no backpressure
   * - ``sb_closed``
     - to valid tracker
     - the last die word line of a superblock has been confirmed
   * - ``stop``
     - to registers
     - a pulse when a stream stops because a set of OPEN records has no die word line left

Journal
-------

.. list-table::
   :header-rows: 1
   :widths: 22 22 56

   * - channel
     - direction
     - content
   * - ``record``
     - from cache
     - map records
   * - control records
     - from allocator, health manager, mount
     - OPEN and RETIRE as ``control_record_t``
   * - staging
     - DRAM client journal
     - two staging buffers per stream and die
   * - ``dwl_open_full``
     - to allocator
     - see `Write allocator`_
   * - ``durable_seq``
     - out
     - the durable sequence, 32 bits
   * - ``redrive_busy``
     - from allocator
     - a failed die word line is not yet settled (see `Durable sequence`_)
   * - ``barrier``
     - from front end, valid tracker, checkpoint
     - target sequence, done when ``durable_seq`` is the target or newer
   * - trim credits
     - front end
     - ``trim_credit`` (count, registered) out, ``trim_credit_take`` (0 to 16) and
       ``trim_credit_return`` (one credit) in
   * - poison credits
     - health manager
     - ``poison_credit`` out, ``poison_credit_take`` and ``poison_credit_return`` in, one
       credit each

A map record whose new entry is mapped goes to the die word line of that PPA, the stream being
found from the superblock. Every other record goes as in `Record routing`_. The journal follows
each stream's filling die word line from ``dwl_open``.

Checkpoint unit
---------------

.. list-table::
   :header-rows: 1
   :widths: 26 18 56

   * - port
     - direction
     - content
   * - ``i_enable``
     - from registers
     - ``MOUNTED``. No checkpoint starts while it is low, and triggers seen meanwhile wait.
   * - ``i_request``, ``i_gc_request``
     - from registers, GC engine
     - one-cycle requests, each held as one pending request until the next start
   * - ``i_stream_open``, ``i_checkpoint_opens``
     - from valid tracker, registers
     - a pulse per pool grant to a stream, and ``CHECKPOINT_OPENS`` (0 disables the count)
   * - ``i_span_ok``
     - from journal
     - low while the span from the last committed S0 has reached ``SEQ_SPAN_MARK``
   * - ``i_gc_active``, ``i_no_victim``
     - from GC engine, victim selector
     - GC is active (see `Start and stop`_), and the selector has no eligible superblock
   * - ``i_seq_next``
     - from map cache
     - S0 at the start and the barrier target after the image
   * - ``i_stream_sb``, ``i_stream_members``
     - from allocator
     - the current superblock of each stream and the member mask it was opened with
   * - ``i_dwl_open_valid``, ``i_dwl_open``, ``i_dwl_done_valid``, ``i_dwl_done``
     - allocator to journal
     - the ``dwl_open`` and ``dwl_done`` transfers, watched to place the stream positions
   * - ``o_clean_start``, ``i_clean_done``, ``i_writeback_fail``
     - map cache
     - a start pulse, the done pulse after every dirty line is written back, and the pulse of a
       second write-back error
   * - ``i_tracker_idle``
     - from valid tracker
     - every bitmap write taken so far is in DRAM
   * - ``o_table_read_valid``, ``i_table_read_ready``, ``o_table_read_sb``, ``i_table_report_valid``,
       ``i_table_report``
     - valid tracker
     - superblock record reads for the superblock table, one outstanding at a time
   * - ``o_pool_req_valid``, ``i_pool_req_ready``, ``i_pool_grant_valid``, ``i_pool_grant_sb``
     - valid tracker
     - one superblock per request, taken while the pool holds more than ``RESERVE`` (any superblock
       before mounted) and ahead of a stream request in the same cycle. The grant opens the
       superblock straight into ``CHECKPOINT``, unprotected, and comes one cycle after the handshake.
   * - ``i_no_superblock``
     - valid tracker
     - ``no_superblock``. While it is high the request is never granted, so the checkpoint is
       abandoned
   * - ``o_sb_update_valid``, ``i_sb_update_ready``, ``o_sb_update``
     - to valid tracker
     - ``GATED`` for superseded or abandoned checkpoint superblocks, ``SB_UPDATE_UNPROTECT`` when
       protections end. Merged with the GC engine's updates, one whole update at a time.
   * - ``i_sb_event_valid``, ``i_sb_event_op``, ``i_sb_event_previous``, ``i_sb_event``
     - from valid tracker
     - superblock events, watched for closes and protects that start a protection
   * - ``o_barrier_valid``, ``i_barrier_ready``, ``o_barrier_target``, ``i_barrier_done``
     - journal
     - the checkpoint barrier, one at a time
   * - ``o_s0_load``, ``o_s0``
     - to journal
     - the S0 of a newly committed root, for the span count
   * - ``i_cursor_load``, ``i_cursor``
     - from mount
     - a pulse with ``root_cursor_t``, where the next root goes (see `Roots`_)
   * - ``i_committed_load``, ``i_committed``
     - from mount
     - a pulse with ``checkpoint_info_t`` of the mounted root. Its superblocks are gated by the
       next checkpoint that commits.
   * - ``i_mount_root_valid``, ``o_mount_root_ready``
     - from mount
     - program the root that mount has written to the root staging page
   * - ``i_mount_checkpoint_valid``, ``i_mount_positions``
     - from mount
     - take a checkpoint in place of the mount root, with these stream positions, taken with
       ``o_mount_root_ready``
   * - ``i_format_valid``, ``o_format_ready``
     - from format
     - erase both root superblocks, take the fresh checkpoint and commit root 1
   * - ``o_root_done``, ``o_root_fail``
     - to mount and format
     - one pulse ends a mount root, a checkpoint for mount or a format request, ``o_root_fail``
       when no root committed
   * - ``o_cursor``, ``o_committed``
     - to registers
     - levels. ``ROOT_SEQ`` and ``ROOT_SB`` come from the cursor, ``CHECKPOINT_SEQ`` from the
       committed S0.
   * - ``o_checkpointing``, ``o_done``, ``o_fail``
     - to registers
     - busy level, and one pulse per checkpoint started by a trigger (``CHECKPOINT_DONE`` or
       ``CHECKPOINT_FAIL``)
   * - ``o_media_fail_valid``, ``o_media_fail_erase``, ``o_media_fail``
     - to health manager
     - ``media_fail_t`` {die word line, failing planes} and an erase flag, a pulse with no
       backpressure in the cycle a failed image or root status transfers
   * - die client
     - die port
     - context unit 4 with index {kind 1 bit, place 2 bits, word line 10 bits}. Kind 0 is for image
       programs and erases, whose place is the image superblock's number in the order taken, and
       kind 1 for root programs and root superblock erases, whose place is the root superblock.
       Erases carry word line 0. The die is the status's own. Statuses are always taken.
   * - DRAM client
     - DRAM port
     - client 3, sub-ID 0, one transaction at a time: bad-block rows, the superblock table, the
       root staging page

The unit is idle between requests and runs one of three sequences at a time: a checkpoint, a
mount root or a format. A format, mount root or mount checkpoint request that arrives with a
pending trigger goes first. A checkpoint for mount runs while ``i_enable`` is still low, takes its
stream positions from mount, and pulses neither ``o_done`` nor ``o_fail``.

Valid tracker
-------------

.. list-table::
   :header-rows: 1
   :widths: 22 22 56

   * - channel
     - direction
     - content
   * - ``valid_op``
     - from cache
     - set and clear
   * - ``victim_clear``
     - from GC engine
     - {ppa}, clear after a failed relocation or poison
   * - drain
     - GC engine
     - {sb} in, and a registered busy flag back while a set of that superblock is in the input
       registers, a buffered word or a write whose response has not returned
   * - ``replay``
     - from mount
     - the replay clears and set (``valid_op_t``). They share the input of the map cache's
       operations, which never arrive before ``MOUNTED``, and their count changes are dropped
       because the rebuild that follows sets every count.
   * - ``rebuild``
     - from mount
     - one ``sb_report_t`` per superblock (see `Rebuild`_)
   * - ``checkpoint_pool``, ``checkpoint_grant``
     - checkpoint unit
     - request, ready and the grant pulse one cycle after the handshake, with the superblock on
       the pool's grant output
   * - ``mounted``
     - from registers
     - ``MOUNTED``, which turns the reserve rules on (see `Opening and closing`_)
   * - ``pool_low``
     - to GC engine
     - high while the free pool holds RESERVE + A + 1 or fewer (see `Opening and closing`_)
   * - bitmap
     - DRAM client valid
     - read-modify-write through the coalescing buffer
   * - pool, ``sb_closed``
     - allocator, GC engine
     - as above
   * - ``seq_next``
     - from cache
     - next sequence number, taken as the bound of a queued gated superblock
   * - ``durable_seq``
     - from journal
     - the durable sequence, compared with the bound of the head of the gate
   * - ``gate_timeout``
     - from registers
     - ``ERASE_GATE_TIMEOUT``
   * - ``gate_barrier``
     - to journal
     - valid/ready with the target, then the done pulse, one barrier at a time
   * - ``gate_sb``, ``gate_held``
     - allocator
     - the head of the gate out, and whether the holding table names it in
   * - ``epoch_flip``, ``epoch_drained``
     - die port
     - one-cycle flip out, drained level in
   * - ``gated_count``
     - to registers
     - superblocks in state ``GATED``, NUM_SBS + 1 values
   * - ``no_superblock``
     - to top level, checkpoint unit and mount
     - high while a request made before ``MOUNTED`` finds the pool empty and no superblock
       queued in the gate (see `Opening and closing`_)
   * - count and state read port
     - registers and checkpoint unit, health manager, GC engine
     - 22-bit counts and per-superblock state
   * - ``sb_event``
     - to victim selector
     - operation, record before and after, epoch-end flag, no backpressure
   * - ``sb_event_room``
     - from victim selector
     - high while the selector can take events, and only reads are issued while it is low

GC engine
---------

.. list-table::
   :header-rows: 1
   :widths: 22 22 56

   * - channel
     - direction
     - content
   * - victim request
     - victim selector
     - request, and the answer {found, sb} a fixed number of cycles later, with ``no_victim``
   * - free pool
     - from valid tracker
     - the count of ``FREE`` superblocks and ``pool_low``
   * - ``refresh``
     - from health manager
     - ``refresh_req_t`` {sb, erase generation}
   * - superblock read
     - valid tracker reader 2
     - {sb} out, ``sb_report_t`` back
   * - superblock events
     - from valid tracker
     - ``sb_report_t`` of every change with its ``sb_op_t``, no backpressure
   * - drain
     - valid tracker
     - {sb} of the victim out, busy back while a set of it is buffered
   * - ``sb_update``
     - to valid tracker
     - state ``COLLECTING`` at selection, ``GATED`` or ``QUARANTINE`` at the walk end
   * - ``victim_clear``
     - to valid tracker
     - {ppa}
   * - tracker idle
     - from valid tracker
     - every bitmap operation and count change taken so far is applied
   * - ``relocation``, ``relocation_done``
     - allocator
     - as given under the write allocator
   * - ``gc_pad``
     - to allocator
     - one-cycle pulse, no backpressure (see `GC stream pad`_)
   * - pacing
     - to allocator
     - ``pacing`` (GC active) and the 26-bit grant count, registered
   * - grant takes
     - from allocator
     - one per host stream, {valid, S_d}
   * - buffer stream
     - top level
     - release of the read buffer of an orphan whose out-of-band LBA is N or more
   * - die reads
     - to die port
     - one beat per read, context unit GC, index {plane, page}, offered only for a ready die
       (``i_die_ready``), statuses back with no backpressure
   * - bitmap and member masks
     - DRAM client GC
     - reads on sub-ID 0, data taken in every cycle
   * - lost slot
     - to health manager
     - {ppa} of an uncorrectable or erased victim slot
   * - lost slot answer
     - from health manager
     - one pulse per lost slot in hand-over order, with a flag that asks for a clear
   * - quarantine
     - to registers
     - {sb} of a quarantined victim
   * - checkpoint request
     - to checkpoint unit
     - one-cycle pulse when the selector finds no eligible victim, and the active level
   * - collecting
     - to registers
     - ``GC_ACTIVE`` status bit

The engine has no map client of its own. Its compare-and-swap is issued by the allocator, which
assigns the GC slot first. GC is enabled by ``MOUNTED``, and
``GC_START`` and ``GC_STOP`` reach the engine straight from the registers.

The buffer port carries the messages of three sources, merged by round robin one message at a
time: the front end (0, releases of handles that no write expects), the allocator (1, retains and
releases of slot handles) and the GC engine (2, releases of orphan read buffers). Each source
keeps its own order. A buffer is held by one source at a time, because a GC read buffer passes to
the allocator with its relocation and the GC engine sends nothing for it afterwards, so the retain
before release rule of the interface specification (Where requests meet) is kept by the allocator
alone.

Mount sequencer
---------------

``dcf_mount`` runs the steps of `Mount`_ in turn through the submodules ``dcf_mount_root``,
``dcf_mount_clear``, ``dcf_mount_load``, ``dcf_mount_scan``, ``dcf_mount_replay``, ``dcf_mount_rebuild`` and
``dcf_mount_resume``, and only the running step drives the die and DRAM clients. Every valid and
ready output is low during reset.

.. list-table::
   :header-rows: 1
   :widths: 26 8 22 44

   * - port
     - dir
     - type
     - reaches and content
   * - ``i_start``
     - in
     - 1
     - registers, ``MOUNT`` command (one-cycle pulse), taken while idle or after a failure
   * - ``i_config``
     - in
     - ``regs_config_t``
     - registers, the layout bases and ``SORT_SIZE``
   * - ``o_busy``
     - out
     - 1
     - registers, ``MOUNTING``
   * - ``o_mounted``
     - out
     - 1
     - registers and every unit enabled by ``MOUNTED``, high from the cycle of ``o_done`` until reset
   * - ``o_done``, ``o_fail``, ``o_fail_cause``
     - out
     - 1, 1, ``fatal_cause_e``
     - registers, one-cycle pulses of ``MOUNT_DONE`` and ``MOUNT_FAIL``, the cause valid with
       ``o_fail``
   * - ``o_summary_lost``
     - out
     - 1
     - registers, ``summary_lost`` of ``error_events_t``, one pulse per skipped summary
   * - ``o_die_valid``, ``i_die_ready``, ``o_die``
     - out, in, out
     - 1, 1, ``die_beat_t``
     - die port client 5, reads with ``to_dram`` and mount pad programs
   * - ``i_die_ready_bits``, ``i_die_open``
     - in
     - 64, 64
     - ``i_die_ready`` of the block and ``die_open`` of the die port
   * - ``i_status_valid``, ``o_status_ready``, ``i_status``
     - in, out, in
     - 1, 1, ``die_status_t``
     - die port, statuses of context unit 5, always taken
   * - ``o_pad_fail_valid``, ``o_pad_fail``
     - out
     - 1, ``media_fail_t``
     - health manager (``mount_fail``), one pulse per failed mount pad with its die word line and
       failing planes
   * - ``o_dram_ar_*``, ``i_dram_r_*``, ``o_dram_r_ready``
     - out, in
     - ``dram_cmd_t``, ``dram_rbeat_t``
     - DRAM client mount (ID ``1_100_00``), read data taken in every cycle
   * - ``o_dram_aw_*``, ``o_dram_w_*``, ``i_dram_b_*``, ``o_dram_b_ready``
     - out, in
     - ``dram_cmd_t``, ``dram_wbeat_t``, ``dram_bresp_t``
     - DRAM client mount, the sort area, the map during replay, bad-block marks and the staged
       summary and root
   * - ``o_dram_error_valid``, ``o_dram_error``
     - out
     - 1, ``dram_error_t``
     - registers, a read with an error response
   * - ``o_cursor_load``, ``o_cursor``
     - out
     - 1, ``root_cursor_t``
     - checkpoint unit, one pulse when the root search ends, with where the next root goes
   * - ``o_committed_load``, ``o_committed``
     - out
     - 1, ``checkpoint_info_t``
     - checkpoint unit, one pulse when the mounted root's body has been read
   * - ``o_replay_valid``, ``i_replay_ready``, ``o_replay``
     - out, in, out
     - 1, 1, ``valid_op_t``
     - valid tracker, the replay clears and set (see `Replay`_)
   * - ``i_tracker_idle``
     - in
     - 1
     - valid tracker, every bitmap operation taken so far is in DRAM, awaited before the rebuild
   * - ``o_rebuild_valid``, ``i_rebuild_ready``, ``o_rebuild``
     - out, in, out
     - 1, 1, ``sb_report_t``
     - valid tracker, one record per superblock in increasing number (see `Rebuild`_)
   * - ``o_seq_load``, ``o_seq_start``
     - out
     - 1, 32
     - map cache and journal (``i_seq_load``, ``i_seq_start``), one pulse when the rebuild ends
   * - ``o_resume_load``, ``o_resume``
     - out
     - 1, ``resume_position_t`` x 3
     - write allocator, where each stream continues, with its member mask and skipped dies (see
       `Resume`_), one pulse with ``o_done``. ``open`` is set for every stream, and a stream that
       continues in a fresh superblock names it at word line 0, already erased
   * - ``o_mount_root_valid``, ``i_mount_root_ready``
     - out, in
     - 1, 1
     - checkpoint unit, the mount root's body is in ``SCRATCH_ROOT_STAGING``
   * - ``o_mount_checkpoint_valid``, ``o_mount_positions``
     - out
     - 1, ``root_position_t`` x 3
     - checkpoint unit, a checkpoint in place of the mount root (see `Resume`_), with where each
       stream continues, taken with ``i_mount_root_ready``
   * - ``i_root_done``, ``i_root_fail``
     - in
     - 1, 1
     - checkpoint unit, one pulse when the mount root or the checkpoint in its place has
       committed or has failed
   * - ``i_no_superblock``
     - in
     - 1
     - valid tracker (``no_superblock``), the checkpoint in place of the mount root can take no
       superblock, which fails mount with ``FATAL_NO_SUPERBLOCK``

Mount writes the map in DRAM itself during replay and has no map arbiter client. The
map cache holds no line during mount, because no map operation is accepted before ``MOUNTED``.
Mount and format both use DRAM client 4 and never run at the same time.

Die port
--------

Clients are the front end (host reads, served first), allocator (programs, erases), GC engine
(reads), health manager, checkpoint and mount sequencer (reads into DRAM, programs from DRAM).
Each client presents the beats of a command in order with first and last flags, and the port
passes a beat on only when its die is ready. A die is open from the transfer of a first beat
that is not also the last to the transfer of its last beat. While a die is open, beats for it
from other clients are not eligible, so the owner's beats stay consecutive for that die. A
client may have commands open on several dies and interleave their beats. The port outputs the
open dies (``die_open``, one bit per die, registered) so that clients can avoid them.

The clients follow these rules, and the port asserts the last two:

#. A first beat is presented only while that die's ready bit is high and the die is not open.
#. A first beat that was not taken may be withdrawn or replaced in the next cycle.
#. A beat after the first is held, unchanged, from the cycle it is presented until it is taken.
#. A first beat is presented only for a die that the client does not have open, and a later beat
   only for a die that it does.

Statuses go back by context unit on a valid/ready channel to each client. The port sends no
command until every ``i_die_idle`` bit has been seen set after reset.

The port keeps one count of outstanding host reads per read epoch. A read enters the count of
the epoch the front end tagged it with at lookup acceptance, and leaves it when the front end
reports its end. ``epoch_flip`` from the erase gate changes the current epoch, and
``epoch_drained`` is asserted while the count of the other epoch is zero. One flip is outstanding
at a time.

DRAM port
---------

The map cache's IDs 0 to 31 pass through, and every other client gets ID {1, client 3 bits, sub 2
bits}. An AW and its W burst are granted together. R and B are routed by ID. The GC engine and the
allocator only read, so the port has write channels for the map cache and DRAM clients 0 to 4
only.

The port keeps the start address of up to 64 outstanding read bursts and 32 write bursts, and holds
new requests of a direction whose table is full. A response is matched to the oldest burst of its
ID, because the AXI interconnect returns the bursts of one ID in order. Every response that is not
``OKAY`` is reported on the port's read or write error channel one cycle after it reaches its
client, with the ID and the burst's start address, and the register block counts both channels.

Registers
---------

The units report statistics to the register unit as counts of events per cycle, with no
backpressure, in ``stat_events_t`` and ``error_events_t``. Each count is registered once and then
added to its 32-bit counter, so no stage holds more than one 32-bit add. The fields are wide enough
for every event of one cycle, because each event kind passes one port that takes at most one
command, status or map operation per cycle. Slot counts are the slots of one die command.

.. list-table::
   :header-rows: 1
   :widths: 30 22 48

   * - events
     - from
     - when
   * - ``host_reads``, ``host_writes``, ``host_trims``, ``host_flushes``
     - front end
     - a completion of that command kind transfers with a status that counts as executed
   * - ``host_read_blocks``
     - front end
     - a read result transfers
   * - ``host_write_blocks``
     - front end
     - a write handle is taken by the write it belongs to
   * - ``slots_data``, ``slots_relocation``, ``slots_padding``, ``slots_summary``,
       ``slots_checkpoint`` (6 bits each)
     - die port
     - the last beat of a program transfers, with the slots of that program by kind
   * - ``nand_reads``, ``nand_programs``, ``nand_erases``
     - die port
     - the last beat of a command of that kind transfers
   * - ``relocations``, ``cas_failed``
     - map cache
     - a GC compare-and-swap succeeds, any compare-and-swap fails
   * - ``poisoned`` (3 bits)
     - map cache
     - entries changed to poisoned, up to four from one DRAM error beat
   * - ``map_hits``, ``map_misses``
     - map cache
     - an operation reaches the cache and finds its line present or not
   * - ``ecc_corrected``, ``ecc_double``
     - map cache
     - a single-bit or double-bit entry error is found
   * - ``program_fail``, ``erase_fail``, ``uncorrectable``
     - die status port
     - a status with that result transfers
   * - ``summary_lost``
     - mount sequencer
     - a summary is skipped

DRAM error responses come on the DRAM error channel with their details, and the write flag
chooses ``ERR_DRAM_READ`` or ``ERR_DRAM_WRITE``. The checkpoint unit pulses checkpoint done or
failed once per checkpoint. ``FREE_LOW`` and ``QUARANTINE`` are found in the register unit by
comparing the free pool and quarantine counts of the status inputs with ``RESERVE`` and with the
previous cycle.

Map operations
==============

Operations
----------

.. list-table::
   :header-rows: 1
   :widths: 20 45 35

   * - operation
     - effect
     - result
   * - lookup
     - none
     - the entry
   * - update
     - entry := new
     - the old entry
   * - compare-and-swap
     - entry := new only if entry = expected (all 32 bits)
     - success and the old entry
   * - trim
     - every entry in the range within one line := unmapped
     - the old entries
   * - replay
     - entry := new, with the replay clears (see `Replay`_)
     - none, mount only

An update, a successful compare-and-swap and a trim of a mapped or poisoned entry change the
entry, and every one of them takes a sequence number, even when the new value equals the old one
(which the block never asks for, because an update and a compare-and-swap always name a fresh
slot). A failed compare-and-swap and a trim of an unmapped entry change nothing, take no sequence number and
produce no record and no valid-tracker operation. Every change other than replay takes the next
sequence number and produces one map record (sequence, LBA, old entry, new entry) for the journal.
If the old or the new entry is mapped, it also produces one valid-tracker operation that clears the
old PPA if the old entry was mapped and sets the new PPA if the new entry is mapped. A trim of a
poisoned entry therefore makes a record and no valid-tracker operation. Results return to the client with its own request ID.

Ordering
--------

Operations on one LBA take effect in acceptance order (see `Pipeline`_). Operations on
different lines may complete in any order (hits under misses), and their sequence numbers follow
commit order, not acceptance order. Sequence numbers are dense: each names exactly one record.

Cache organization
------------------

A line is 16 entries (64 bytes, four AXI beats). The set is lba[11:4], the tag lba[30:12] and
the offset lba[3:0]. The data macros are one per offset, so an operation reads or writes one
macro at address {way, set}, and a victim line is read from all 16 at once. Each tag word holds
the 8 ways of one set (tag, valid, dirty), and each set has a 3-bit round-robin pointer for
victim choice.

Pipeline
--------

One operation enters the pipeline per access slot of two cycles. The even cycle of a slot is the
access cycle of the single-port macros (tag read, data read), and the odd cycle is the service
cycle (data writes, tag writes, fill beats). This gives one lookup hit every 2 cycles. With t the
even cycle in which an operation reads the tag macro, the stages are:

.. list-table::
   :header-rows: 1
   :widths: 8 10 82

   * - stage
     - cycle
     - work
   * - A
     - t-1
     - grant: the replay engine first, then the clients by round robin. A client is eligible
       while its queue holds an operation that is not yet in T0 or T1.
   * - T0
     - t
     - tag macro read of the set, MSHR CAM on the line address lba[30:4] (32 entries) and
       write-back CAM (8 slots)
   * - T1
     - t+1
     - tag word bypass, 8 tag compares of 19 bits, reserved-way mask from the MSHRs of the set,
       victim choice and the outcome (hit, join, allocate or reject). MSHR, waiting-list and
       write-back slot updates are registered at the end of the cycle.
   * - D
     - t+2
     - data read of one macro for a hit or a replay, of all 16 for a victim line
   * - E
     - t+3
     - data bypass from W, SECDED decode and correction, evaluation (the compare-and-swap
       compare), SECDED encode of the new entry
   * - C
     - t+4
     - commit: the sequence number of a change, the result with its request ID, the journal
       record and the valid-tracker operation
   * - W
     - t+5
     - data macro write of the changed or corrected entry, tag word write

An operation is accepted when it leaves T1 with any outcome but reject. The request handshake
happens earlier, when the arbiter places the request in its client's queue, and the queue holds
it until its last entry is accepted. A trim passes as one operation per entry of its range, in
entry order.

When an operation is rejected at T1, the next operation of the same client may already have been
granted in the same cycle. The cache drops that younger operation at T0, and both are granted
again from the client's queue, older first. Operations of one client are therefore accepted in
order, and operations on one LBA still take effect in acceptance order. The slot of the dropped
operation is lost. The pipeline model was written before the queue was added and still grants a
client at most every other slot, so it does not check the drop.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - condition at T1
     - outcome
   * - MSHR CAM hit
     - join: the operation is appended to the tail of that MSHR's waiting list. It needs 2 free
       waiting-list entries.
   * - tag hit, no MSHR
     - hit: the operation goes on to D. An update, compare-and-swap or trim sets the dirty bit of
       its way at T1.
   * - miss, no MSHR
     - allocate: the operation takes a free MSHR, a victim way and, for a dirty victim, a
       write-back slot, and heads the new waiting list. It needs 2 free MSHRs and 2 free
       waiting-list entries.
   * - a needed resource is missing
     - reject: nothing changes, and the operation stays in its client's queue and is granted
       again later. A younger operation of the same client that was granted beside it is
       dropped at T0.

A miss without resources is rejected rather than stalled, so it never holds up hits, joins or
replays behind it.

Commit stage
------------

Operations reach C in pipeline order, which is acceptance order for hits and list order for
replays. For each operation C decides whether the entry changes (an update always, a
compare-and-swap when the entry equals the expected value, a trim when the old entry is not
zero), gives a change the next sequence number, and sends the result, the journal record and the
valid-tracker operation. W then writes the entry and the tag word. C stalls while ``record`` or
``valid_op`` is not ready. An error poison or an ECC correction written at W takes no sequence
number and produces no record.

Hazards and bypasses
--------------------

- Tag word. Every operation in D, E, C and W carries the whole tag word of its set as it will
  be after that operation. T1 takes the tag word of the youngest older operation of the same set
  in E or W, and the macro output only when there is none. Tag words are written only at W, in
  operation order, so a write made from an older view is always followed by those of the younger
  operations. There is no tag stall.
- Dirty bit. It is set at T1 for every update, compare-and-swap and trim that hits, whether or
  not the entry changes, so that a victim chosen in the next slot already sees it. A failed
  compare-and-swap or a trim of an unmapped entry can therefore cause one needless write-back.
- Same-entry read-modify-write. The operation in E read its macro before the write of the
  operation one slot ahead, which is in W. The new entry in the W register is forwarded into E
  when {way, set, offset} matches. The bypass is per offset lane, so it also covers a victim line
  read that overlaps the write of an older hit on that line. There is no data stall.
- Victim line. A victim is read at D of the allocating operation, before any fill beat of the new
  line is written into that way. The victim way's tag is rewritten at allocation (new tag, valid
  clear), so an operation to the evicted line misses, finds its write-back slot in the write-back
  CAM and waits for the write response in a new MSHR.
- Refetch. When E meets a double-bit error in a clean line, T1 is held for one slot and
  evaluated again, so the operation behind sees the new MSHR. No client is granted in that slot.
  The hold is needed because the MSHR CAM is read at T0, before E allocates the refetch MSHR in
  the same slot.

Misses, waiting lists and replay
--------------------------------

There are 32 MSHRs, each with one four-beat AXI read whose ID is {0, MSHR index}. One MSHR is
kept free for a refetch after a double-bit error in a clean line, so ordinary misses use 31.

Waiting lists are linked lists in a shared buffer of 64 entries, with a head and a tail per MSHR,
a next pointer per entry and a free list. An entry holds the client, request ID, kind, offset,
new entry and expected entry. One entry is kept free for the refetch, and a join or an
allocation that finds fewer than 2 free entries is rejected.

The map cache takes every read beat in the cycle it is offered, and its RREADY is high in every
cycle outside reset. The read data channel is shared by every DRAM client, so a beat left waiting
would also hold up the reads of the others, among them the bitmap read that a stalled commit stage
may be waiting for. A beat goes to the fill register, which writes it into the four macros of the
beat at address {way, set} in any cycle in which those macros are not read at D or written at W.
While the fill register is busy, beats wait in arrival order in the fill buffer, a 1R1W RAM of 128
beats (four for each MSHR) followed by a two-entry output queue. Every beat in the buffer belongs
to an MSHR whose fill has not completed, so the buffer cannot overflow. A beat that finds the
buffer empty and the fill register free goes straight to the fill register. Beats of different IDs
may interleave, and they are written in arrival order.

A local fill from a write-back slot (see `Victims and write-back`_) uses the same fill register,
one beat at a time, in cycles in which no beat from DRAM or the fill buffer takes it.

When its last beat is written, the MSHR enters the replay queue (32 entries, in fill completion
order). The replay engine issues one waiting operation per slot and has priority at A. A replayed
operation skips the CAMs and the tag compare, uses the MSHR's way, sets the valid bit in its tag
word (and the dirty bit for a poisoned fill or for its own update, compare-and-swap or trim), and
then runs from D to W like a hit. The MSHR is freed when its last entry is issued. An append at
T1 and a pop in the same cycle are ordered append first, so an operation that joined in the slot
before the pop is replayed after it. An operation to the line after the MSHR is freed hits
through the tag word of the replayed operation ahead of it.

Victims and write-back
----------------------

A way is reserved while an MSHR of its set holds it. The victim is the lowest invalid unreserved
way, else the next unreserved way from the set's round-robin pointer. Round robin needs no state
update on hits, and host reads over a 7.5 GB map have almost no reuse in the 128 KiB of the
cache, so a replacement order based on use would gain little. If all 8 ways of the set are
reserved, the miss is rejected until one MSHR of the set is freed.

There are 8 write-back slots, each holding the 16 decoded entries of a dirty victim and writing
them in one four-beat burst with the ID {0, slot}. A miss with a dirty victim and no free slot is
rejected. The fill of a line that sits in a write-back slot is issued only after that slot's
write response has arrived. A slot whose write is refused twice keeps the line and its data and
is marked failed. A later miss on that line takes its fill from the slot instead of DRAM, marks
the line dirty and frees the slot.

A failed slot is written again, one attempt at a time, at the times that the interface
specification gives for the DRAM port. One retry timer of WB_RETRY_W bits serves all slots. It
counts while any slot is failed and restarts from 0 when none is. It fires three counts before it
wraps, because a slot's state change and the burst start take three cycles to reach the write
address. When it fires, every failed slot whose line is not being filled into the cache goes back
to sending, and no local fill starts in that cycle. An ``OKAY`` response frees the slot, and an
error response makes it failed again. A miss rejected for want of a free slot is therefore accepted
again once DRAM takes the lines. A checkpoint drain writes failed slots again as well, because DRAM
must hold every change up to S0, and an error response there fails the checkpoint.

The drain writes every failed slot again when it starts, except one whose line is being filled
into the cache, and then walks every set and writes back its dirty lines. No line is filled from
a failed slot while the drain runs, and the walk starts only after every line already taken from
one has been replayed into the cache as dirty. A line filled from a slot after the walk had
passed its set would otherwise stay out of DRAM.

Errors in the map
-----------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - event
     - action
   * - single-bit error met at E
     - corrected, counted, and the corrected entry is written at W with the line marked dirty,
       so the correction reaches DRAM
   * - double-bit error met at E, clean line
     - the line is invalidated at W, and the operation heads a new MSHR (the spare) on the same
       way, with T1 held for one slot
   * - double-bit error met at E, dirty line or replayed operation
     - the entry is poisoned with PPA 0 and written at W, the operation goes on with the
       poisoned entry as its old entry, and ``ECC_DOUBLE`` is raised
   * - double-bit error in a victim line
     - a dirty victim writes that entry back poisoned, and a clean victim is dropped
   * - SLVERR or DECERR on a fill beat
     - as the interface specification states for the DRAM port, with the poisoned entries written
       by the fill beat and the dirty bit set by the line's first replayed operation
   * - error response to a write-back
     - as the interface specification states for the DRAM port, and after the second error the
       slot keeps the line (see `Victims and write-back`_)

A replayed operation poisons instead of refetching because a refetch would have to undo the
replay, and the window is only the few cycles after a fill. An entry poisoned by a DRAM or SECDED
error takes no sequence number and makes no record, because its previous value is unknown. Its
previous slot stays set in the bitmap as an orphan until GC reads that slot, fails its
compare-and-swap and clears it. The reference model tracks orphans and includes them when it checks
the valid counts.

Throttle
--------

The top level keeps the throttle in a register, set while ``seq_next`` minus the last committed
S0 has reached the throttle span of the interface specification (Thresholds), two cycles after
``seq_next`` changes. No allowance is added for changes in flight, so SEQ_SPAN_MARK has always
triggered a checkpoint when the throttle sets.

The throttle acts where a change enters its unit, before it takes a slot or a credit:

.. list-table::
   :header-rows: 1
   :widths: 22 42 36

   * - unit
     - held while the throttle is set
     - let through
   * - write allocator
     - host write blocks and relocations, before slot assignment
     - re-drives, and the map operation of every slot already assigned
   * - front end
     - the issue of a trim operation
     - lookups, and trim operations already issued
   * - health manager
     - the load of a poison or lost-slot compare-and-swap into its request register
     - a request already loaded

Neither the map arbiter nor the commit stage looks at the throttle. A checkpoint's barrier waits
for every die word line that holds a record older than its target, and a die word line is
programmed only after the map operations of all its slots have returned. The operation of a slot
that has been assigned is therefore always let through, and so is a re-drive, whose copy the
barrier also waits for.

The margin of 65,536 records takes every change that can still commit once the throttle is set.
The operations of assigned slots belong to die word lines that are filling or awaiting program,
which the three slot tables hold, so there are at most 3 x 3,072 = 9,216 of them. Issued trims
and poisons hold side-queue credits, which allows at most 64 of them and one poison loaded
without a credit. The remaining 56,255 records cover the re-drives of more than 1,100 failed die
word lines of 47 data slots each.


Host commands
=============

What is seen at the host ports (the error statuses and their order, conflicts, the order of write
handles, read results, completion statuses and the scope of a flush) is specified in the
interface specification (Host side). This chapter gives how the front end meets it.

Table and conflicts
-------------------

Every command except a duplicate takes the entry of its tag in the 256-entry table. The conflict
check compares it with every entry in parallel, pipelined over as many stages as timing needs,
and the table accepts one command per cycle. A conflicting command waits in its entry without
blocking younger commands and becomes active once no older conflicting command is in flight.

A command rejected with ``NOT_READY``, ``ZERO_LENGTH`` or ``LBA_RANGE`` keeps its entry until its
completion transfers, so its tag stays in flight as the interface specification defines it
(Host command port). Once the block is mounted, a new command with that tag before then completes with
``DUPLICATE_TAG``. Before that it completes with ``NOT_READY``.
A duplicate owns no entry, and its completion frees nothing. Handles that arrive for a rejected
write are released at once.

Reset clears the state of every table and read-tracker entry, the valid bits of the pipeline
registers and the counts of the queues. Command fields, tracker fields and queue contents are
not reset and are read only where a reset state marks them in use. Every valid and ready output
of the front end is gated with ``i_rst_n``, so it is low in every cycle of reset.

Writes
------

Write handles pass through a two-entry queue in port order. When a handle transfers, the front
end reads the table entry of its tag. If the entry is a write under check, waiting or running,
and fewer than ``nlb`` handles have been counted to it, the handle is counted to that write and
queued with its block offset. Otherwise it is queued as unwanted. A rejection by the checks marks
the queued handles of that write unwanted as well. A counted handle therefore keeps its write in
the table until it leaves the queue, because the write cannot complete without it, and a later
command on the same tag never takes a handle sent for an earlier one.

An unwanted handle at the head is released on the buffer port. A counted handle at the head
waits until its write runs, so a handle of a waiting write holds the queue, and the port once
the queue is full. This is the reason for the handle order rule of the interface specification.
Each block goes to the allocator on ``write_block`` with the hot stream, or the
cold stream when the command's cold hint is set. The allocator assigns a slot, issues the update
and returns ``block_done`` when the update has returned. The write completes when every block is
done. Its data may still await its program, and the allocator holds its handles until then.

Reads
-----

A read is split into one lookup per block. The PPA of a mapped entry goes to the in-flight query
(see `In-flight read query`_), which answers ``QUERY_LATENCY`` cycles later. On a hit the result
carries the held handle, and it must not transfer before the retain of that handle has transferred
on the buffer port. The read-tracker index of every hit answer is therefore placed in a retain
queue in answer order, and the entry waits there. Each ``retain_sent`` pulse releases the entry at
the head of the queue, whose result can be offered from the second cycle after the pulse. On a miss
the front end issues a one-slot read to the die with the priority flag and forwards the handle from
the die status. A die status ``UNCORRECTABLE`` or ``ERASED`` gives an ``UNCORRECTABLE`` result and
a poison request to the health manager (see `Media errors`_). Each read takes the read epoch that
is current when its lookup is accepted (see `Read epochs`_).

At most eight hit answers can wait for their pulse, because the allocator's buffer queue holds
eight messages and a query is accepted only when there is room for its retain. The retain queue
has nine entries, so a hit answer that arrives in the cycle of a pulse always finds room when
eight are waiting. A hit answer that finds the queue full, or a pulse with no hit answer waiting,
is an assertion failure.

Reads that need the die are picked one per cycle, round robin among the tracker entries whose
die had its ready bit set in the previous cycle. The pick is registered and offered on
``die_read`` only while its die's ready bit is high. If the die port does not take it, the next
pick replaces it and the untaken read goes back among the candidates. A read for a die whose
channel controller queue is full therefore holds up no read for another die, and it is sent once
that die's ready bit returns.

Trims
-----

A trim is split into trim operations of at most one line each. A trim op also ends after as many entries as the front end holds trim credits (see
`Record routing`_), so it needs one credit to make progress. The credits are taken when the
op is formed, and the credit of an entry whose response shows no change goes back to the
journal one cycle after that response.

Flush
-----

At acceptance a flush takes as its target the next sequence number to be given (``seq_next``),
asks the journal for a barrier with that target, and completes when the barrier does (see
`Barriers`_). Every change of a write or trim that completed before that cycle is numbered below
the target.


Streams and die word lines
==========================

Streams
-------

There are three streams, each with its own open superblock: host hot, host cold and GC
destination. GC relocations and re-drives use the GC stream. A stream writes its superblock in
word-line order: word line 0 on dies 0 to D-1, then word line 1, and so on. It passes over a die
that is not a member die or that has been skipped after a program failure, and it passes over a
die whose failed slots could not move to the holding table (see `Holding table`_). A die word
line passed over stays erased.

A stream has one die word line filling at a time. It may have at most one die word line per die
awaiting program status, so a stream that reaches a die whose previous die word line has not
completed waits for it. The slot table of a stream is therefore indexed by die and position, 48
positions for each of the 64 dies, which is 3,072 handles or 12 MiB per stream.

The journal stages each stream's die word lines in two buffers per die (see `Records journaled
again`_). A stream also waits at a die while the journal reports neither buffer of that stream and
die free on ``dwl_open_full``, and offers the open only once one is free. The journal therefore
takes every open in the cycle it is offered, and a stream that waits for a buffer never holds up
the opens of the other streams on the shared ``dwl_open`` channel.

Slot assignment
---------------

Within a die word line, data slots fill member positions in increasing k and summary slots take
member positions from the highest k downwards. The highest member position (highest member
plane, upper page, slot 3) is always a summary slot. With r records placed in a die word line it
needs max(1, ceil(r / 255)) summary slots. Each data slot reserves one record place, and a
record that belongs to no slot of the die word line reserves one as well. A die word line with
``data`` data slots and ``r`` reserved records can take another data slot only while
(data + 1) + max(1, ceil((r + 1) / 255)) <= S_d, and another record only while
data + max(1, ceil((r + 1) / 255)) <= S_d. When neither fits the die word line is full. Member
positions between the last data slot and the first summary slot are padding.

Die word line program
---------------------

A die word line is programmed when it is full, when a barrier pads it or, in the GC stream, when
the GC engine asks for a pad (see `GC stream pad`_). It is programmed only once every map
operation for its slots has returned and every record of its summary has been written to DRAM
(write response received). The program carries one slot beat for every member position: the
buffer handle for a data slot, the DRAM address of a summary slot, or padding. Each data beat
carries the out-of-band LBA and sequence number of the slot's record. A data slot whose
compare-and-swap failed is still programmed from its handle and is never marked valid. The
out-of-band values of such a slot, of summary slots and of padding are given with the
``die_slot_t`` beat in the interface specification.

When the die reports success the allocator releases every handle of that die word line on the
buffer port, including the handles of slots overwritten meanwhile, and tells the valid tracker
and journal. The handling of a failure is in `Program failure`_.

Opening and closing
-------------------

A stream opens a superblock by taking one from the free pool, reading its member planes from the
bad-block table, erasing every member block and dropping from the members any block whose erase
fails (see `Erase failure`_). The per-block read counts of the superblock restart at 0. A
superblock that mount gives a stream is neither read from the table nor erased by the allocator,
because it comes with its member mask (see `Resume`_).

Above the reserve the pool keeps a checkpoint allowance of A superblocks, the number that a
checkpoint image (not that of format) fills at nominal capacity:

   A = min(4, ceil(I / (12 x P x D x W)))

where I is the image size in slots (interface specification, Checkpoint image). A is 1 at full
size and in the reduced build of 4 dies, 2 planes, 32 superblocks, 6 word lines and 8,192 LBAs,
and 4 in the write-amplification build of 2 dies, 2 planes, 512 superblocks and 4 word lines.

Host streams take a superblock only while the free pool holds more than RESERVE + A + 1, the
low-water mark. The GC stream takes one while the pool holds more than RESERVE + A, and takes one
below that only for a re-drive destination or for records that have no other place (see `Record
routing`_). The checkpoint takes superblocks while the pool holds more than RESERVE, and its
request goes ahead of a stream's. Superblocks opened since the last committed checkpoint are
protected, so when every closed superblock is protected only a checkpoint can make victims again,
and the allowance leaves it the room to do so without touching the reserve. An image whose
superblocks have so many bad blocks that it needs more than A of them waits at the reserve until
the gate frees one. A GC request is for a re-drive destination while a re-drive waits for a
GC-stream slot, and the tracker then grants it while the pool holds any superblock, also while a
checkpoint waits at the reserve.

These rules apply while the block is mounted. Before that, the tracker grants every request
while the pool holds any superblock. The requests are those of the streams' first superblocks at
format and of the checkpoint that format or mount takes, so the pool can start below the
low-water mark or the reserve, which ``FREE_LOW`` then reports. Format's sweep and mount's
rebuild fill the pool before the first request. After that, until the block is mounted, only the
erase gate adds a superblock to the pool, one that mount's rebuild left ``GATED`` or one of an
abandoned checkpoint. A request that finds the pool empty while no superblock is queued in the
gate can therefore never be granted. The tracker raises ``no_superblock`` for as long as such a request waits, which ends
format or mount with ``FATAL_NO_SUPERBLOCK`` (see `Format`_ and `Mount`_). The checkpoint unit
then abandons its checkpoint, while a stream's request waits until reset.

A stream S acquires its successor T before it assigns its first die word line of word line W-2. It
asks the free pool for T only once its cursor has reached the last member die of word line W-3 (or
word line W-2 when there is no W-3), so a stream that is not writing holds its current superblock
only. A refresh and a superblock left without member dies by program failures also start the
acquisition. At format each stream takes its first superblock and no successor. The successor's
member mask is journaled twice in S, each time as a set of four OPEN records (see the interface
specification for their fields), so that mount can still follow T when one of the two summaries
cannot be read. The first set goes in the first die word line that S assigns in word line W-2, and
the second in the next die word line that S assigns, which is on another die unless S has one
member die. The stream opens no die word line of T until both sets are durable in S. If the die
word line of a set fails, the whole set is journaled again in the next die word line that S
assigns, still in S. Until both sets are durable, S assigns a die word line of word line W-1 only to
hold a set, so the stream waits at word line W-1, or at the end of S when a set lies in its last die
word line, until the programs holding both sets have completed. If S has no die word line left
while a set still needs one, the stream stops in S, which sets ``STOPPED`` with ``FATAL_CAUSE`` 1
and raises ``FATAL``. This includes a superblock that loses every member die before its first set
is sent, because mount could not follow the stream into T. A stop needs a failed program on every
member die of S but at most one, where a die passed over for a full holding table counts as
failed, so a superblock with one member die stops its stream at any program failure before both
sets have programmed. When S has
assigned its last die word line and both sets are durable, S closes, and the stream continues at
word line 0 of T.

A refresh of an open superblock closes it early: the stream pads its filling die word line,
acquires a successor if it has none, journals each set of OPEN records not yet sent in the next die
word line it assigns in S, one set in each, and moves to T once both sets are durable. A set that
fails meanwhile is journaled again in the next die word line of S. The rest of S stays erased. A
die word line holding a set takes no other slot and is sealed as soon as the set is sent. If both
sets were already journaled, S ends once the padded die word line is sealed and both sets are
durable. The allocator marks every die word line that holds a set on ``dwl_open`` (``records``),
because it need not lie on word line W-2.

Mount therefore finds the OPEN records naming T in the summaries of S as follows:

- each set is four OPEN records of stream S with chunks 0, 1, 2 and 3 in this order in one die
  word line, and other records of that die word line can lie between them;
- the two sets are normally in the first two die word lines that S assigned from word line W-2
  on, or from the early close on, in die word line order;
- a die word line whose program failed may still read and show its set, and the set journaled
  again follows in a later die word line of S;
- every set naming T carries the same superblock and member mask, and only the ``seq`` field,
  which mount ignores, can differ.

Mount follows T once it has read all four chunks naming T, from any of the sets, and reading
further sets naming T changes nothing.

Host slot grants
----------------

While the GC engine asserts ``pacing``, the host hot and host cold streams pay for every die
word line they assign with host slot grants (see `Pacing`_). A stream assigns a die word line in
the cycle in which it first offers the ``dwl_open`` notice for it, and the offer is then held
until the journal takes it. In that cycle a host stream may assign the die word line only while
the grant count covers its S_d, the good-plane slots of that die whatever they end up holding,
and it takes S_d from the count in the same cycle on its own take port (index 0 for host hot,
1 for host cold).

The count is a register of the GC engine that already holds every take of earlier cycles, so
only the takes of the current cycle are combined, with host hot checked first:

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - stream
     - may assign and take while
   * - host hot
     - count >= S_hot
   * - host cold
     - count >= S_cold when host hot takes nothing in the cycle, else count >= S_hot + S_cold

The takes of one cycle therefore never exceed the count. The check compares the count with S_d
values held in registers, with no register stage after the count, so no take is in flight
when the next check is made. A stream's S_d register is loaded a cycle after its cursor or
member mask last changed, so a host stream offers an open no earlier than one cycle after its
cursor moves.

While ``pacing`` is deasserted nothing is checked or taken, whatever the count holds. An open
first offered in such a cycle is not paid for later, even if ``pacing`` is asserted before the
journal takes it. The GC stream takes nothing and never waits for a grant.

When the count is short, the host stream waits before its next die word line. Its write blocks
then wait at the allocator's write port and back up to the front end. The die word line it is
filling, which has been paid for, still takes slots, and seals, programs and releases go on, as
does every activity of the GC stream. From the cycle after a host stream finds the count
short it asserts its ``successor_wait`` flag until it assigns, so that records that set no slot
go to another stream (see `Record routing`_).

Record routing
--------------

The record of a change that sets a slot goes to the summary of that slot's die word line. OPEN
records go to the stream concerned as above. Every other record (a trim, a poison, a RETIRE, a
record journaled again after a program failure) goes to the filling die word line of the host hot
stream, or to that of the GC stream while the host hot stream asserts ``successor_wait``, that
is while it waits for a successor, for its OPEN records to become durable, for a pacing grant or
for a free staging buffer of the die it opens next. While the GC stream asserts ``successor_wait``
as well, such records go to the host cold stream, and while the cold stream waits too they wait
for the GC stream. A stream that has not yet
opened a die word line takes none of them. The GC stream may open a superblock from the reserve to
hold them, because the superblocks that could be erased may be waiting at the gate for exactly
those records.

The journal keeps records that set no slot (trims and poisons) in a side queue of
NOSLOT_ENTRIES = 64 entries, so records that set a slot never wait behind them. A record
leaves the side queue when the allocator grants it a place in the filling die word line
named above, and RETIRE records take turns with it for those grants. The entries are split
into two credit pools, 56 for the front end's trims and 8 for the health manager's poisons.
An operation that can change k entries is issued only while its user holds k credits from
its pool. The user gives a credit back for each entry the operation left unchanged, and the
journal gives one back to the pool of the record's kind when a record leaves the side queue.
The side queue therefore never overflows and the commit stage never waits for it. A record
in the side queue is not durable, so the durable sequence stays at or below the oldest of
them. Records appear in a summary in the order they are placed. Records that set a slot are
in sequence order and so are the others, but a record that waited for a place can follow
newer records that set a slot, and a record journaled again can follow newer records of any
kind.
The summary header is given in the interface specification (Summary slot).

In-flight read query
--------------------

The allocator answers, for any PPA, whether the slot is unconfirmed, that is, whether it is a
data slot of a die word line that is filling or awaiting program status in a stream slot table,
or a failed slot in the holding table. If it is, the allocator queues a retain for its handle on
the buffer stream in the cycle of the answer, ahead of any later release of that handle.

The buffer port can hold that retain back for any number of cycles, while the read result that
names the handle must not transfer before it. The allocator therefore pulses ``retain_sent`` in
the cycle after each retain transfers. Retains transfer in answer order, so the front end keeps
its hit answers in that order and holds each hit result until the matching pulse has arrived.

Die commands of the allocator
-----------------------------

The allocator chooses a command to start only among dies that can start one, that is, dies whose
ready bit is set and that are not open at the die port. Each cycle a stream picks, by round
robin, one of its staged die word lines on such a die, and offers that program header in the next
cycle if the die can still start a command. The pointer moves on at every pick, so a busy die
holds up no other die of the stream. An opener erases the member dies of its superblock in any
order, picking each cycle the lowest die that still needs its erase and can start a command.

The slot beats of a program follow its header from a four-beat queue in the stream. They are
offered only while their die is ready, and a slot beat that was offered and not taken is held
until it is taken. Between programs, erases and slot beats, the allocator passes on one beat a
cycle by round robin among those it may offer. A stream starts its next program only after the
last slot beat of the current one has been taken, so slot beats that wait on their die's ready
hold up that stream's other programs, but not the other streams or the erases. A slot beat that
was offered while its die was ready and lost to another client at the die port is held, and the
allocator sends nothing else until it is taken.


Valid tracking
==============

The bitmap holds one bit per slot at bit index {block, page, die, plane, slot}, so the bits of one
superblock are contiguous. The DRAM address of each bit is given in the interface specification
(DRAM layout). Set and clear are read-modify-writes of 128-bit words. A coalescing buffer keeps
operations on one word in order. A count changes only when an operation actually flips its bit, so
a repeated set or clear is harmless. GC bitmap reads pass through the coalescing buffer and see
every earlier operation.

The invariant is that every mapped entry has its bit set, and every set bit belongs to a mapped
entry or to an orphan. Each superblock's 22-bit count equals its set bits.

Superblock states
-----------------

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - state
     - meaning
   * - ``FREE``
     - in the free pool, erased when a stream or the checkpoint opens it
   * - ``OPEN``
     - a stream's current superblock
   * - ``CLOSED``
     - fully assigned, on a victim list once eligible
   * - ``COLLECTING``
     - being walked as a GC or refresh victim
   * - ``GATED``
     - count zero, waiting at the erase gate
   * - ``CHECKPOINT``
     - holds a checkpoint image
   * - ``ROOT``
     - superblocks 0 and 1
   * - ``QUARANTINE``
     - reported and never erased

Beside the state each superblock has its count, a protected flag, its close epoch, an erase
generation that advances at every erase, list links and a refresh-pending flag.

Superblock events
-----------------

Every operation on a superblock record except a read is reported to the victim selector as an
event that carries the record before and after the operation. These are count changes, closes,
state changes (the leaves of the erase gate among them), protects, unprotects, opens by a pool
grant and format writes. Events leave in the order the operations were issued, at most one per
cycle, two cycles after issue (three after the pool handshake for an open).

The tracker counts the close epoch E. A close takes the E current at its issue, and the close
that completes EPOCH_CLOSES closes since the last advance advances E and carries an epoch-end flag
on its event. A register value of 0 acts as 1. Because E is counted at issue, closes on
consecutive cycles on either side of an epoch end take E and E + 1.

While the selector has no room for events (see `Event queue`_), the tracker holds every source
whose operation makes an event at its handshake, the pool included, and only reads are issued. No
event is ever held inside the tracker's pipeline, so none is lost or reordered. A held count change
stalls the coalescing buffer and, behind it, the valid operations of the map cache. The selector
drains its queue without waiting on any unit, so the stall always ends.

After reset the tracker writes every record as a free superblock with count 0, not protected,
erase generation 0 and close epoch 0, one record per cycle, and issues no operation until all
NUM_SBS records are written. Format or mount then writes the real state.

Protection
----------

A superblock is protected from the time a stream opens it until a checkpoint whose S0 was taken
after every program in it was confirmed has committed its root. Every superblock scanned by a
mount is protected until the first checkpoint after that mount commits. A protected superblock is
never erased and is not on a victim list. Superblocks whose protection ends at the same commit
are enrolled in the order their last program was confirmed.

The checkpoint unit keeps a queue of superblocks whose protection can end, in a RAM of NUM_SBS
entries. A close of a protected superblock adds it, and so does a protect of a superblock that
is ``CLOSED`` or ``GATED`` (a mount scan). When a checkpoint starts, the unit marks the number of
entries in the queue. After its root commits and the previous checkpoint's superblocks have been
sent to the gate, the unit unprotects that many entries from the head, in queue order. Entries
added after the start wait for the next checkpoint, and an abandoned checkpoint ends no
protection. Checkpoint superblocks are opened unprotected and are never protected. The streams
leave the checkpoint allowance in the pool (see `Opening and closing`_), so a checkpoint can take
its image and end protections even when every closed superblock is protected.


Erase gate
==========

Every superblock reaches the free pool through the erase gate, whether GC emptied it, host
overwrites and trims took its count to zero, or a newer checkpoint superseded it. A superblock
enters the gate (state ``GATED``) in the operation that makes it eligible, so the event of that
operation carries the new state to the victim selector. The entries are:

- a count change that takes the count to zero while the superblock is ``CLOSED``;
- a close (``SB_OP_CLOSE``) of a superblock whose count is zero;
- a state update to ``GATED`` while the superblock is ``CLOSED``, ``COLLECTING`` or
  ``CHECKPOINT``, sent by the GC engine at the end of a walk or for a superseded checkpoint.

A victim whose count reaches zero while it is ``COLLECTING`` stays there until the GC engine's
update at the end of its walk, because reads and clears of the walk may still be in flight and
must not reach a superblock that has been erased and reopened. A state update to ``GATED`` in any
other state changes nothing. A gated superblock leaves the gate only through the
gate's own operation, so a state update of a ``GATED`` superblock changes nothing, and no state
update may ask for ``FREE``. The superblock leaves to ``FREE``, and is pushed to the free pool,
when all of these hold:

- it is not protected;
- every record that cleared one of its slots is durable;
- no holding-table entry names it;
- a read-epoch flip made after it entered the gate has drained.

Clearing bound
--------------

Valid operations carry no sequence number, so the gate bounds the clearing records instead of
naming the newest one. A record that cleared a slot of the superblock was numbered at the commit
stage before the count change that it caused, so it is numbered below the map cache's next
sequence number (``seq_next``) at any later cycle. The gate takes ``seq_next`` as the
superblock's bound when it queues the superblock (see below), and the clearing records are
durable once the durable sequence is the bound or newer, compared modulo 2^32 as in `Sequence
numbers`_. The bound may lie beyond the newest clearing record, which can only make the
superblock wait longer.

Gate queue
----------

The gate keeps a queue of up to NUM_SBS entries in a RAM. An entry holds the superblock, its
erase generation, its bound and the cycle it was queued. A superblock is queued when it enters
the gate unprotected, or when a gated superblock is unprotected. A protected superblock is
therefore not in the queue and never holds up the others.

Only the head of the queue is examined. The gate shows it to the allocator's holding table on
``gate_sb`` and takes the registered answer (``gate_held``) from the third cycle after the head
was loaded, so an answer about the previous head is never used. Once its bound is durable, no
holding-table entry names it and a flip made after it was queued has drained, the gate issues a
state change to ``FREE`` through the tracker's operation issue, under the event-room rule like
every source whose operation makes an event. The change takes effect only if the record is still
``GATED``, unprotected and of the queued erase generation, and the entry leaves the queue either
way. A superblock that was protected again while queued is thus skipped, and it is queued again
when it is unprotected. Superblocks leave in the order they were queued.

While the selector has room and no other source issues, the superblock at the head leaves (its
event is sent) at most 8 cycles after the last of its conditions holds, and the next entry
reaches the head at most 4 cycles after the one before left. The pool push is made in the cycle
of the event. ``gated_count`` gives the number of superblocks in state ``GATED``, queued or not.

Format (``format_clear``) empties the queue and must not be given while a leave is in flight.
Protecting a gated superblock is not expected, and an overflow of the queue is an assertion
failure.

Read epochs
-----------

The read epoch is one bit. A host read is outstanding from the cycle its lookup is accepted
until its die status returns, or until its result is given when it needs no die read. The front
end tags the read with the epoch current at that acceptance and reports its end to the counters
in the die port, which assert ``epoch_drained`` while no read of the other epoch is outstanding.
Because the epoch is taken at lookup acceptance, a read that looked up a slot of the superblock
is counted before the flip that follows the clearing change, even while it has not yet reached
the die.

The gate flips the epoch (``epoch_flip``, a one-cycle pulse) when a superblock queued since the
last flip is in the queue and ``epoch_drained`` is high, at most 2 cycles after both hold. One
flip serves every superblock queued before it. A superblock queued in the cycle of a flip waits
for the next one. A flip has drained once ``epoch_drained`` is seen high from the second cycle
after the flip on, which leaves room for one register stage between the die port and the gate.
Only one flip is outstanding at a time.

Durability timeout
------------------

If the superblock at the head has waited for durability for more than ERASE_GATE_TIMEOUT cycles
since it was queued, the gate asks the journal for a barrier with its bound as the target
(``gate_barrier``). A register value of 0 acts as 1. The request is raised between T + 1 and
T + 8 cycles after the superblock was queued (T being the timeout) when it is at the head with no
barrier outstanding, and otherwise at most 8 cycles after the later of its reaching the head and
the done pulse of the previous barrier. It is held with its target until the journal takes it.
One barrier is outstanding at a time. The superblock leaves as soon as its bound is durable,
without waiting for the done pulse, but the next request waits for it.

The superblock is erased later, when a stream or the checkpoint opens it.


Victim selection
================

The selector keeps every eligible superblock on one of 512 doubly linked lists, indexed by
utilization bucket (64) and generation (8). A superblock is eligible when it is closed, every
program in it is confirmed, every map operation for its slots has returned and the valid tracker
has applied their bitmap operations, no holding-table entry names it, it is not protected, not
collecting and not quarantined, and its count is nonzero. A victim with a holding-table entry
would read its failed slot as uncorrectable and poison data that the handle still holds.

Buckets
-------

Let C = 12 x P x D x W be the nominal superblock capacity of the build, counting every slot with
all planes good. The bucket of a count v is

   bucket(v) = min(63, floor(64 x v / C))

which is the top six bits of v scaled to 22 bits at this capacity. The hardware compares v with
a generated table of the 63 thresholds ceil(b x C / 64), b = 1 to 63, and needs no divider. A
superblock with bad blocks uses the same C.

Epochs and generations
----------------------

The epoch counter E advances when EPOCH_CLOSES stream superblocks have closed since it last
advanced. A superblock records E at its close (last die word line assigned). Eight generation
slots hold the epochs E-7 to E. The age of a generation is E - epoch + 1, from 1 to 8.

When E advances, each bucket list of the generation of epoch E-7 is spliced onto the list of the
same bucket of epoch E-6, with the older list ahead of the younger (its tail linked to the
younger list's head). Its slot then serves epoch E+1. A splice of 64 lists takes a fixed number
of cycles.

Lists
-----

- Enrolment places a superblock at the tail of list (generation of its close epoch, bucket of
  its count). If that generation has been spliced away, the oldest generation is used.
- A count change that changes the bucket moves the superblock to the tail of the list of its new
  bucket in the same generation.
- A superblock leaves its list when its count reaches zero (to the gate), when it is chosen as a
  victim or refresh target, or when it is quarantined.

The head of a list is therefore the superblock that was enrolled or moved onto it least recently,
with spliced entries ahead of the younger generation's own.

Score and choice
----------------

The weight of bucket b is the fixed-point value of (1 - u) / (1 + u) at the bucket mid-point
u = (2b + 1) / 128, as an unsigned 16-bit fraction rounded half up:

   weight(b) = floor((2 x 65536 x (127 - 2b) + (129 + 2b)) / (2 x (129 + 2b)))

so weight(0) = 64,520 and weight(63) = 257. The table is a generated constant. The score of a
non-empty list is weight(b) x age, an unsigned 20-bit value. The victim is the head of the list
with the highest score. Ties go to the older generation, then to the lower bucket. Because the
weight falls strictly with b, only the lowest non-empty bucket of each generation can win, and a
priority encoder per generation finds it. Selection takes a fixed number of cycles and searches
no RAM.

Event queue
-----------

The selector compares eligibility and bucket in the record before and after each event of the
valid tracker. An event that changes either, or that ends an epoch, becomes an entry of a 64-entry
queue in front of the list engine. The engine applies an entry in 4 cycles, and an epoch end takes
64 more cycles for its splice. It takes no entry while a selection is under way, and a request is
accepted only while the queue is empty and the engine is idle, so a choice sees every event that
arrived at least 2 cycles before the request was accepted. A request that has waited
REQUEST_WAIT (16) cycles takes the room away from the tracker until it is accepted, so the queue
drains and a steady stream of events cannot hold the request back. A request is therefore
accepted within REQUEST_WAIT cycles plus the time to apply a full queue.

The queue is kept from overflowing by backpressure into the tracker. The room signal
(``sb_event_room``) is registered and is high while the queue holds at most 58 entries. The
tracker sends an event at most 3 cycles after a cycle in which room was high, and the 6 places
above the limit hold every event that can still arrive. Entries therefore keep the tracker's
issue order and none is dropped. A pending bit per superblock was not used, because it keeps
neither the order of enrolments, which fixes the order of a list, nor the place of an epoch end
among them.


Garbage collection
==================

The GC engine (``dcf_gc_engine`` with ``dcf_gc_walk`` and ``dcf_gc_move``) collects one victim at
a time. The walk of a victim is pipelined: bitmap words are fetched ahead, reads go to every
ready die in turn, and statuses, relocations and clears are handled one per cycle, so many pages
of a victim are in flight together.

Start and stop
--------------

Let F be the number of ``FREE`` superblocks. GC becomes active when F <= GC_START, or when F is at
or below the low-water mark RESERVE + A + 1 where host streams stop opening (see `Opening and
closing`_), and stays active until F >= GC_STOP with no victim in progress. It also stops with no victim in progress while
F > GC_START when the last victim walked had no stale slot (see `Pacing`_), because walks of such
victims free no room and would otherwise go on for as long as F stays below GC_STOP. It then
becomes active again only by the start rule. While active it selects a victim whenever none is
in progress. A pending refresh is walked before any GC victim and also while GC is not active.
Nothing is selected while the block is unmounted.

When the selector answers that no superblock is eligible, GC asks once for a checkpoint (which
ends protections) and asks the selector again only after the selector reports a non-empty list
and at least RETRY_CYCLES cycles have passed.

Choosing a victim
-----------------

The engine takes the head of the refresh queue if there is one, and otherwise asks the victim
selector. It then reads the candidate's count, state, protection and erase generation from the
valid tracker. A GC candidate is taken only if it is still ``CLOSED``, unprotected and has a
nonzero count. Otherwise the engine waits RETRY_CYCLES cycles before it asks the selector again,
so that the selector can act on the change that made its answer stale. The engine sets the
victim's state to ``COLLECTING``, which also takes it off the selector's lists.

A candidate can reach the erase gate between the engine's read and the tracker's application of
``COLLECTING``, when its count reaches zero. The tracker then refuses the update (a ``GATED``
superblock leaves only by the gate), and the engine learns of it from the tracker's event for its
own update, the state change to ``COLLECTING`` of the victim, whose new state is not
``COLLECTING``. The engine drops the candidate without a read and waits RETRY_CYCLES cycles as for
a stale candidate. No walk starts before that event has arrived.

Sets still in the valid tracker's coalescing buffer are not in DRAM yet. Before the walk starts,
the engine names the victim on the drain port and waits until the tracker reports no set of that
superblock in its input registers, in a buffered word or in a write whose response has not
returned. Clears are not waited for. The walk then starts with a read of the victim's member mask
from the bad-block table.

Victim walk
-----------

The engine reads the victim's bitmap from DRAM in page order, one burst per page of
ceil(D / 8) words, because a 128-bit word holds the slots of eight dies. Room for every word is
reserved when its burst is requested, so read data is always taken. Each word is split into one
entry per die with the page and the slot masks of its planes, and the entry waits in a small
queue of that die.

One read is issued per cycle. The die is chosen by round robin among the dies with a head entry
whose ready bit was high in the previous cycle, and the chosen head is offered from a register in
the next cycle, only while that die's ready bit is still high, so no path runs from the ready bits
to the die command output. Its planes are read in increasing order, so reads to different dies are
in flight together and a busy die holds up no other. An offer that the die port does not take stays
until a new choice replaces it, and the offered die sits out the next choice, because taking its
read changes its queue head.
Each read names one plane and page with the mask of its valid slots, and carries the context
index {plane, page}. Every slot of a read is reserved in the status buffer when the read is
issued, so a status is taken in the cycle it arrives and never holds up the shared status
channel.

For each slot read with status ``OK`` the engine hands the out-of-band LBA, the victim PPA and
the read buffer's handle to the allocator, which assigns a GC-stream slot and issues a
compare-and-swap with expected = victim PPA and new = GC slot. The GC slot takes the read buffer's
handle as its data. On success the map record is made as for any change. On failure the LBA was
overwritten or trimmed meanwhile, or the slot was an orphan, and the engine clears the victim
slot's bit. A slot whose out-of-band LBA is N or more is treated as an orphan and cleared, and its
read buffer is released at once. Every relocation holds a place in the clear queue until it is
answered, because the answer has no backpressure and a failed one needs a clear.

An uncorrectable or erased read of a victim slot is reported on the lost-slot port. The slot's
LBA is then found in the summary slots of its die word line, by the record whose new entry names
the slot, and the health manager poisons that LBA by compare-and-swap (expected = victim PPA,
new = victim PPA with the poison flag). The health manager answers every lost slot, in the order
they were handed over, with a pulse that says whether the bit must be cleared. A successful
poison clears the bit through its own valid-tracker operation. A failed poison (the LBA was
written, trimmed or poisoned meanwhile) asks for a clear, which the engine sends to the tracker
ahead of its other clears. If the summary is unreadable or holds no such record, the bit stays
set, so the victim is quarantined and reported, and the walk goes on. The engine holds at most
as many lost slots unanswered or uncleared as the health manager's lost-slot queue takes
(LOST_DEPTH).

The bitmap is read directly from DRAM (DRAM client GC, sub-ID 0), after the drain described
under `Choosing a victim`_. A closed victim takes no set, so a clear still in the buffer only
makes the engine read a slot whose compare-and-swap then fails and whose bit it clears again,
which changes no count.

Walk end
--------

The walk ends when every bitmap word has been split, every read has returned all its statuses,
every relocation and every lost slot has been answered and every clear has been taken by the
tracker. The engine follows the victim's count through the tracker's results (its own reads and
every change, which leave the tracker in one stream and so in order). A count of zero is final, because a closed
victim takes no set, so a victim whose count has reached zero goes to the gate at once. Otherwise
the engine waits until the tracker is idle, reads the count again, and sends the victim to the
gate if it is zero and to ``QUARANTINE`` with a report if it is not. Both are state updates to
the valid tracker, ``GATED`` and ``QUARANTINE``.

A bitmap word with an error response is dropped, so its slots are not read and the victim ends
quarantined if any of them was valid. A member-mask read with an error response counts no member
plane, so the victim earns no grant. Both raise ``DRAM_ERROR``.

GC stream pad
-------------

A relocated slot waits in the filling die word line of the GC stream until that die word line
is full, and its read buffer is held until the program succeeds. While victims are walked one
after another, the next walk's relocations fill it. A barrier cannot be relied on to pad it,
because a relocation whose compare-and-swap failed leaves no record, and a die word line that
holds no record is never padded by a barrier.

The engine therefore sends a ``gc_pad`` pulse to the allocator in the cycle after one in which
it is idle, starts neither a victim choice nor a refresh, and has handed over a relocation since
its last pulse. This happens when GC stops after a walk, when the selector has no eligible
victim, after a stale choice and after a refresh walked while GC is stopped. A victim taken
straight after the previous walk sends no pulse, because its relocations fill the same die word
line.

The erase of a walked victim waits for the records of its relocations to become durable, so a
relocated slot must not wait without bound for later walks to fill its die word line (walks of
victims with few valid slots, of orphans or of overwritten slots, or walks held up at their reads
or at the allocator). The engine therefore also sends the pulse, whatever its state, PAD_CYCLES
cycles after the first relocation it has handed over since its last pulse. A relocated slot
waits in a partly filled die word line for at most PAD_CYCLES cycles and the pulse's two cycles.
While relocations flow without a pause, this pads at most one die word line every PAD_CYCLES
cycles.

The allocator pads and seals the GC stream's filling die word line when the pulse arrives,
provided a relocation has been assigned in it. A pulse that finds no such die word line is
ignored, so no empty die word line is programmed for it. Records that set no slot in a GC die
word line are covered by barriers as in the host streams.

Refresh requests
----------------

The engine holds up to four refresh requests in arrival order. A request for a superblock that is
already queued replaces that entry's erase generation, and a request for the superblock being
collected is dropped. The head is decided from the tracker's view of its superblock:

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - superblock
     - outcome
   * - ``CLOSED``, generation equal to the request's
     - walked as a victim
   * - ``OPEN``, generation equal to the request's
     - moved to the tail, and no refresh is tried for RETRY_CYCLES cycles
   * - any other state or generation
     - dropped

A superblock becomes ``CLOSED`` only when its last die word line is confirmed, which is taken as
the condition that every program in it is confirmed and every map update of its slots has
returned.

Pacing
------

While GC is active the engine grants host slots. Pacing is off while the selector has answered
that no superblock is eligible and still has none, because host writes would otherwise wait for
grants that no victim can earn, and no superblock could close to become one. Pacing is also off
from the grant of a victim that has no stale slot until the grant of the next victim. Such a
victim has v >= C_V - W x (member dies), the data slots it holds at one summary slot per die word
line (a mask read that failed counts no member and makes no victim full). Its walk frees no room
and earns nothing, so host writes would otherwise wait until the pool reached the reserve. The
grant counter starts at zero when GC
becomes active and is discarded when it stops. At each victim selection (GC or refresh) the
counter is increased by

   grant = max(0, C_V - (v + (v >> 3)) - M)

where C_V is the victim's capacity over its member planes (every slot that its erase frees, data,
summary and padding alike), v is its count at selection, v >> 3 allows for the summary and
padding slots of the GC destination, and M is the margin

   M = (GC_START - F) x (C_V >> 6) when F < GC_START, else 0

with F taken at selection. The member planes are those not marked bad in the bad-block table
when the walk starts, so C_V = 12W x (member planes). A selection made while GC is not active
adds nothing.

A host stream that assigns a die word line takes S_d from the counter, and may assign it only
while the counter covers S_d and the other host stream's take of the same cycle (see
`Host slot grants`_). GC-stream die word lines take nothing. The counter saturates at
2^26 - 1. Should the takes of one cycle ever exceed it, it is held at zero rather than wrapping
below it, and an assertion reports the case.

Together with the opening rules, and from a pool that starts above them, this keeps F at or above
RESERVE + A except while a checkpoint takes its image superblocks, and at or above RESERVE except
while a re-drive takes a destination from the reserve.

Engine sizes
------------

.. list-table::
   :header-rows: 1
   :widths: 24 12 64

   * - parameter
     - value
     - use
   * - ``STATUS_DEPTH``
     - 32
     - slot statuses of reads in flight or waiting, eight full-page reads or more
   * - ``CLEAR_DEPTH``
     - 16
     - relocations awaiting their answer plus clears not yet taken by the tracker
   * - ``WORD_DEPTH``
     - 16
     - bitmap words requested and not yet split
   * - ``DIE_QUEUE_DEPTH``
     - 2
     - pages waiting per die
   * - ``REFRESH_DEPTH``
     - 4
     - pending refresh requests
   * - ``RETRY_CYCLES``
     - 64
     - wait after an empty or stale choice and after a refresh of an open superblock
   * - ``PAD_CYCLES``
     - 8192
     - cycles from the first relocation since the last GC stream pad to the next pad


Media errors
============

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - event
     - action
   * - program failure
     - see `Program failure`_
   * - erase failure
     - see `Erase failure`_
   * - uncorrectable or erased host read
     - the read returns ``UNCORRECTABLE`` and the health manager poisons the LBA by
       compare-and-swap (expected = the entry the read looked up)
   * - uncorrectable GC read
     - the health manager finds the LBA in the summaries of the slot's die word line and poisons
       it (see `Lost GC slots`_)
   * - corrected-bit count above CORRECTED_LIMIT
     - the superblock is queued for refresh
   * - block read count reaches READ_DISTURB
     - the superblock is queued for refresh

Health manager operation
------------------------

The health manager (``dcf_health``) owns the bad-block table and the read counts in DRAM. It
watches every command beat on the die command port and every status on the die status port,
takes failure reports from the allocator, poison requests from the front end and lost slots from
the GC engine, and sends compare-and-swaps to the map, RETIRE records to the journal and refresh
requests to the GC engine. Its four paths work independently and share only the map client and
the DRAM client.

.. list-table::
   :header-rows: 1
   :widths: 24 22 54

   * - channel
     - direction
     - content
   * - ``poison``
     - from front end
     - ``poison_req_t`` {lba, ppa}, valid/ready, one per uncorrectable or erased host read
   * - map client 2
     - to arbiter
     - compare-and-swap with expected = {0, ppa} and new = {1, ppa}, ID 0 for a host poison and 1
       for a lost GC slot, response by client and ID
   * - poison credits
     - journal
     - ``poison_credit`` in, ``poison_credit_take`` and ``poison_credit_return`` out
   * - ``program_fail``, ``erase_fail``
     - from allocator
     - ``media_fail_t`` {die word line, failing planes}, a pulse with no backpressure
   * - ``checkpoint_fail``
     - from checkpoint unit
     - ``media_fail_t`` and an erase flag, a pulse with no backpressure
   * - ``mount_fail``
     - from mount sequencer
     - ``media_fail_t`` of a failed mount pad, a pulse with no backpressure
   * - ``retire``
     - to journal
     - ``control_record_t`` of kind RETIRE, valid/ready
   * - ``lost``
     - from GC engine
     - {ppa} of an uncorrectable or erased victim slot, valid/ready
   * - ``refresh``
     - to GC engine
     - ``refresh_req_t`` {sb, generation}, valid/ready
   * - superblock read
     - valid tracker reader
     - {sb} out, ``sb_report_t`` back with no backpressure
   * - command and status watch
     - die port, top level
     - every beat that transfers on the die command port, and every status that transfers on the
       die status port, with no backpressure
   * - die reads
     - to die port
     - context unit health manager, one summary slot into DRAM, offered only for a ready die that
       is not open, status back
   * - bad-block table, read counts, summaries
     - DRAM client health
     - sub-ID 0 for failure updates, 1 for read counts, 2 for member masks and summary reads
   * - lost report
     - to registers and GC engine
     - ``lost_report_t`` {ppa, outcome}, a pulse, and ``lost_done_clear`` high with it for
       outcome ``STALE``
   * - media error
     - to registers
     - ``media_error_t`` of every failure, uncorrectable host read and lost slot, a pulse
   * - ``dram_error``
     - to registers
     - a pulse per DRAM error response
   * - ``count_hold``
     - top level
     - registered level, high while the read count event queue is nearly full

Poisoning
---------

A poison request from the front end waits in a queue of four. The manager issues it as a
compare-and-swap only while the journal's poison credit count is nonzero, and takes one credit
with the request. A response with ``changed`` = 0 (the LBA was written, trimmed or poisoned
meanwhile) gives the credit back in the next cycle. A successful poison leaves its credit with
its record, which the journal returns when the record leaves its side queue. The map client
carries one request at a time in a register, and a lost GC slot is served ahead of a waiting
host poison.

Program failure
---------------

When a die reports a program failure on a die word line of a stream superblock S:

#. The failing plane's block is marked bad in the bad-block table and a RETIRE record (die,
   plane, block) is journaled. The die is skipped by its stream for the rest of S, also when
   the stream resumes in S after a mount (see `Resume`_).
#. The records of that die word line that set one of its slots are not journaled again.
#. Each such slot whose LBA still maps to it is re-driven: the allocator assigns a GC-stream slot
   and issues a compare-and-swap with expected = the failed PPA and new = the fresh slot. The
   handle moves with it. On success the new record supersedes the lost one. On failure (the LBA
   changed meanwhile) the fresh slot is still programmed from the handle and never marked valid,
   and the handle is released at that program's success. The holding entry then leaves without a
   release of its own, so every handle is released exactly once.
#. A failed slot whose LBA no longer maps to it is dead, and its handle is released at once.
#. Every other record of that die word line that is not an OPEN record (trims, poisons, RETIREs,
   records already journaled again once) is journaled again unchanged, so it keeps its original
   sequence number, and goes as in `Record routing`_. The journal reads these records back from
   the failed staging buffer (see `Records journaled again`_). A set of OPEN records in that die
   word line is sent again by its stream as in `Opening and closing`_.
#. A die word line holding re-drive destinations is padded and issued at once.

A record whose slot failed is durable only when the record that next changes its LBA is durable.
Until its re-driven copy has programmed, a failed slot stays unconfirmed, so reads of the failed
PPA are served from the handle and barriers wait for the copy. Replay clears both a record's old
PPA and the PPA the map holds (see `Replay`_), so the bit of the copy from before the failure is
cleared then.

Step 1 is done by the health manager as given in `Bad-block updates`_. The other steps belong to
the allocator and the journal.

A program failure of a checkpoint or root die word line, and an erase failure of a checkpoint or
root superblock, retires the block as in `Bad-block updates`_. The checkpoint itself is handled
in `Checkpoint`_ and `Roots`_, so a failed image abandons the checkpoint and a failed root is
written again at the next die word line.

Holding table
-------------

Failed slots move to the holding table (failed PPA, handle, LBA, destination die word line), 96
entries in flops, so the stream's slot table entries of that die are freed at once. The stream
walks the data slots of the failed die word line in position order, one a cycle, and an entry is
written for each. A slot whose map operation changed nothing (a relocation whose
compare-and-swap failed) is dead at once. Every other slot is looked up in the map (map client 1,
request ID {3, entry}). A slot whose LBA still maps to the failed PPA, unpoisoned, is re-driven,
and any other is dead.

Re-drives go to the GC stream ahead of the GC engine's relocations, and the request carries the
entry in its context, so the compare-and-swap answer returns to the holding table and not to the
GC engine. A dead slot's handle is released through the allocator's buffer stream and its entry
leaves then. A re-driven entry leaves when the program of its copy's die word line reports,
whether it succeeded or failed. The handle moved with the copy, so the GC stream releases it at
the copy's success, and a failed copy comes back through its own walk. Once no lookup or
re-drive is waiting, the GC stream's filling die word line is padded, so the copies program
without a barrier.

The in-flight read query checks the holding table beside the stream slot tables. A failed slot
leaves the stream slot table only once the holding table has taken it, and the die word line
stays in the stream until its last slot is taken. The holding table is compared in the answer
cycle, two cycles after the query, so a slot taken in the cycle after the query is still found.

When the table has no room for the slots of a failed die word line, they stay in the stream slot
table until it has. Their re-drives are issued at once regardless. Until the slots move, the
stream passes over that die instead of waiting for it, so a destination never waits for the slot
table entries of its own source.

Erase failure
-------------

The block is marked bad, a RETIRE record is journaled, and the superblock opens without it. The
OPEN records carry the mask after the erase. The health manager updates the table as for a
program failure.

Bad-block updates
-----------------

The allocator, the checkpoint unit and the mount sequencer report each program and erase failure
in one cycle with the failing planes, in the cycle its status transfers. The die port passes one
status a cycle, so no two reports meet. The manager queues the reports in a RAM of FAIL_DEPTH
entries, one for every program and erase of the allocator that can await its status. Reports are
handled one at a time in arrival order. The manager reads the 16-byte table word that holds the die's planes, sets
the bits of the failing planes below ``NUM_PLANES``, writes the word back and waits for its write
response, so the next report always reads the updated word. It then journals one RETIRE record per failing plane, lowest plane
first, with ``seq`` set to the newest sequence number given when the manager started on the report. Each
report is also passed to the registers as the last media failure, with the unit that reported it.

A table read with an error response leaves the word unwritten, because writing it would clear
the bits it could not read. A write with an error response is not retried. Both raise
``DRAM_ERROR``, and the RETIRE records are journaled in every case, so mount marks the blocks bad
from the journal.

Refresh
-------

A refresh request names a superblock and carries its erase generation. It is dropped if the
superblock has been erased since, and requests for one superblock are merged. A refresh of an
open superblock closes it early (see `Opening and closing`_). A refresh starts once the
superblock is closed, every program in it is confirmed and every map operation for its slots has
returned, and it then walks the superblock as a victim.

The health manager queues a candidate superblock when a read count reaches READ_DISTURB or when
a read status reports ``corrected`` above CORRECTED_LIMIT. It takes candidates in order, reads
the superblock's generation from the valid tracker and sends the request. A superblock that has
been requested is not requested again until an erase of one of its blocks is seen on the die
command port, as long as it is among the last RECENT_REQUESTS requested. A candidate for such a
superblock is dropped when it is queued and again when it reaches the head. The GC engine merges
any repeat that passes.

The corrected bits of a status are charged to the block of its read. For a host read the manager
takes the block from the command with the same read-tracker index, which it keeps in a table of
256 entries. For a GC read it takes the block of the latest GC read, because the GC engine has
reads of one victim only in flight. Statuses of other units are not charged. A read count
candidate always has a place in the candidate queue, because a read count read is issued only
while the queue has room for a candidate from every read in flight. A corrected-bit candidate is
dropped when the queue has no spare place beyond those, and the next high status of that block
queues it again.

Read counts
-----------

Each block has a 16-bit read count in DRAM, in the format of the interface specification (DRAM
layout). It is increased by one for every read command to a page of that block (host or GC)
through a small coalescing buffer.

The manager counts every read command header with context unit front end or GC that transfers
on the die command port, against the block of its plane. Every erase command header sets the
counts of its planes' blocks to 0, whichever unit issues it. Other reads and the slot beats of
programs are not counted. Events enter a queue of EVENT_DEPTH entries, and one event per cycle
moves from its head into the coalescing buffer.

The buffer has COUNT_ENTRIES entries, each holding one 16-byte word of the read count region
(eight blocks, those of two dies of one superblock), an 8-bit increment and a restart flag per
block. An event for a word already in the buffer adds to its entry in any state. An event for
another word takes a free entry, and waits at the head of the queue while no entry is free. An
entry with work is read from DRAM. When its data returns, each block's count becomes its DRAM
value (or 0 if its restart flag is set) plus its increment, saturating at 65,535, and the
increments and flags are cleared, so later events gather for the next read-modify-write. The
word is written back, and when its write response returns the entry reads again if new work
gathered, or else becomes free. One word therefore never has two read-modify-writes in
flight, and an increment saturates at 255 between two of them.

A block whose count goes from below READ_DISTURB to READ_DISTURB or above in one
read-modify-write queues its superblock for refresh. With READ_DISTURB set to 0 no count
queues a refresh.

A read with an error response leaves the word unwritten and drops the increments it carried. A
write with an error response loses them as well. Both raise ``DRAM_ERROR``. At 200 cycles of DRAM
latency COUNT_READS reads in flight keep up with one counted read to a new word every 25 cycles,
above the host read rate of the performance target (one every 98 cycles), and a burst of GC reads
over one superblock falls into at most 32 words.

No event is dropped. ``count_hold`` is set in the cycle after the event queue holds, with the
event entering it, EVENT_DEPTH - 3 events or more. While it is high the top level shows no ready
die to every unit whose commands are counted, so none of them offers a first command beat. These
are the front end and the GC engine, which read, and the allocator, the checkpoint unit and the
mount sequencer, which erase. An event enters the queue the cycle after its beat, so at most two
events arrive after the hold is decided, and the queue never overflows. Faster read streams are
slowed to the rate at which the coalescing buffer frees entries.

Lost GC slots
-------------

The GC engine reports an uncorrectable or erased victim slot on its lost-slot port, and the
manager handles one lost slot at a time from a queue of four:

#. It reads the table word of the slot's die and block, and takes the member planes of that die
   (not bad and below ``NUM_PLANES``).
#. It reads summary slot 0 of the slot's die word line, at the highest good position, with a die
   read to the last 4 KiB page of the scratch region, and then reads that page from DRAM in one
   burst of 256 beats.
#. The header must carry ``SUMMARY_MAGIC``, the slot's superblock, word line and die, and the
   summary index read. Summary 0 gives the number of summary slots.
#. The first of the ``records`` records that is a map record, is not a poisoning and names the
   slot in ``desired`` gives the LBA. If no record names it, the next summary slot (the next lower
   good position) is read in the same way, until every summary of the die word line has been
   read.
#. The LBA is poisoned by compare-and-swap (expected = the slot's PPA, new = the PPA with the
   poison flag) under a poison credit, as for a host poison.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - outcome
     - cause
   * - ``POISONED`` (0)
     - the compare-and-swap succeeded
   * - ``STALE`` (1)
     - the LBA no longer maps to the slot, so nothing changed
   * - ``NO_RECORD`` (2)
     - no summary of the die word line names the slot
   * - ``UNREADABLE`` (3)
     - the table word or a summary beat read with an error response, the die has no member
       plane, a summary slot read ``UNCORRECTABLE`` or ``ERASED``, or a header did not match

The outcome goes to the registers with the slot's PPA. The slot's bit stays set in every
outcome but ``POISONED``, so the victim's count stays above zero and the GC engine quarantines
the victim at the end of its walk. A successful poison clears the bit through the map's
valid-tracker operation, and if the GC engine reads the victim's count before the poison has
committed, the victim is quarantined as well. Member planes are read from the table when the
slot is handled, so a die word line written before a later retirement of its highest plane
gives ``UNREADABLE``.

Health manager sizes
--------------------

.. list-table::
   :header-rows: 1
   :widths: 26 12 62

   * - parameter
     - value
     - use
   * - ``FAIL_DEPTH``
     - 512
     - failure reports waiting, in a RAM, at least the 3 x 64 programs and 3 x 64 erases that
       can await a status
   * - ``EVENT_DEPTH``
     - 16
     - read and erase events waiting for the coalescing buffer
   * - ``COUNT_ENTRIES``
     - 32
     - read count words in the coalescing buffer
   * - ``COUNT_READS``
     - 8
     - read count read-modify-writes with their DRAM read in flight or their write waiting
   * - ``CANDIDATE_DEPTH``
     - 8
     - refresh candidates waiting for the generation read
   * - ``RECENT_REQUESTS``
     - 8
     - superblocks requested since their last erase that suppress a repeat
   * - ``POISON_DEPTH``
     - 4
     - host poison requests waiting for the map
   * - ``LOST_DEPTH``
     - 4
     - lost GC slots waiting


Journal and durability
======================

Records
-------

Map records and control records (OPEN and RETIRE) are 16 bytes, in the formats of the interface
specification (Records and summaries), which also tells how the kind of a record is found. Mount
acts on control records during its scan instead of replaying them. A MOUNT_PAD die word line is
marked by the flags of its summary header, not by a record.

Staging
-------

Records are staged in DRAM in the summary area of their die word line. The journal writes a
record to DRAM as soon as it has it, and writes the summary headers when the die word line is
full or padded.

Durable sequence
----------------

A map record is durable when the die word line holding it has programmed successfully and, if
it set a slot whose program failed, when the record that next changes its LBA is durable. If that
later record is already durable when the failure is handled, the lost record is durable at once,
because nothing later would resolve it. A record that sets no slot and was journaled again after
a failure is durable when the die word line holding its copy has programmed. The
durable sequence is the lowest sequence number whose record is not yet known to be durable, so
every record numbered below it is durable. It only advances. Flushes and the erase gate compare
against it.

The journal keeps this rule with a hold. When a program failure reaches it, the failed staging
buffer leaves the oldest-record tree and the hold takes the buffer's oldest sequence number, so
the durable sequence stays at or below it. While the allocator asserts ``redrive_busy``, the hold
bound follows the map cache's next sequence number. The hold ends once ``redrive_busy`` has
been low for two cycles, every failed buffer has been read back and its records placed again, and
every record numbered below the bound is durable. A re-driven copy's record and the record that
changed a dead slot's LBA are numbered below the bound, so a barrier never passes a failed record
before the data it lost is durable elsewhere. Several failures share one hold.

Records journaled again
-----------------------

The journal reads the records of a failed die word line back from its staging buffer in staging
order, in bursts of up to eight records that stay within one summary slot (DRAM sub-ID 2). It
keeps trims, poisons and RETIRE records, and drops records that set a slot and OPEN records. The
kept records wait in a queue of 16 and take the places of `Record routing`_ ahead of the side
queue and the RETIRE channel, unchanged. A burst is issued only while the queue has room for all
its records, so read data is never held.

The journal takes every program status as it arrives, a failed one also while a read-back runs,
because the kept records can need a die word line that their stream opens only after a later
status. A failed status marks its staging buffer as unread. One failed die word line is read back
at a time, and the next is found by a scan that visits one staging buffer a cycle, so an unread
buffer is reported within NUM_DIES x 8 cycles of the read-back becoming free. Failed die word
lines are therefore read back in no fixed order.

A failed buffer is freed as soon as every burst of its read-back has returned, because its kept
records are then in the queue and nothing reads the buffer again. Its stream can therefore open
that die again while the hold lasts, which the records read back may depend on. The hold
keeps the sequence number it took at the failure, so freeing the buffer does not move the durable
sequence. The hold waits until no buffer is unread, the read-back has ended, the queue is empty
and the oldest-record tree has seen every placed copy, 12 cycles after the last was placed. A
read-back beat with a DRAM error response is dropped and raises the journal's DRAM error.

When both buffers of a stream and die hold failed die word lines, the stream waits at that die
without offering its open (see `Streams`_), and the read-back then running may be one of those
buffers. The stream's wait sends the kept records to another stream as in `Record routing`_, so
the read-back ends, its buffer is freed and the stream opens the die. A read-back still waits
without end when all three streams wait at the same time, because the kept records then have no
place.

Barriers
--------

A barrier with target t waits until every map operation accepted before it has returned, pads
the filling die word line of every stream that holds a record numbered below t, and completes
when the durable sequence is t or newer. Re-drive destinations are padded and issued at once, so a
barrier also covers the copies of slots that failed. While a settled hold waits, the filling die
word lines that hold records below its bound are padded as for a barrier. While a failed buffer is
unread or its read-back has not ended (records in the queue of 16 included), the durable sequence
stays at or below the sequence number of the hold, so a filling die word line whose records are all
numbered at or after it is not padded then. The records read back therefore fill die word lines,
which seal when full, and are padded once the read-back has ended. Re-drive destinations are still
padded at once. Flushes, the
erase-gate timeout and the checkpoint use barriers.

Checkpoint triggers
-------------------

A checkpoint starts when CHECKPOINT_OPENS stream superblocks have opened since the last one
started, on request from a register, when GC finds no eligible victim, and when the span from the
last committed S0 to the next sequence number reaches SEQ_SPAN_MARK. It also starts while
protections hold up reclaim, that is while GC is active, the victim selector has no eligible
superblock and the protection queue (see `Protection`_) holds a superblock. Unlike the request of
GC, which is made once each time the lists run empty, this condition is a level and starts a
further checkpoint for superblocks that closed during the last one. One checkpoint runs at a time.
The count of opens restarts with every checkpoint, the fresh one of format included, so the
first superblocks that format opens do not count.


Checkpoint
==========

A checkpoint runs these steps while traffic continues:

#. It records S0, the next sequence number to be given, and for each stream its position: the
   superblock, its member mask and its oldest die word line not yet confirmed (word line and
   die).
#. It has the map cache write back every dirty line and the valid tracker drain its bitmap
   writes, so DRAM holds every change up to S0.
#. It takes superblocks from the free pool, up to four, erases them and programs the image
   straight from DRAM in die word line order over member positions, with no summary slots. The
   image holds the map, the bitmap, the bad-block table, the read counts and the superblock
   table, with the layout given in the interface specification.
#. It runs a barrier with the next sequence number to be given as the target.
#. It appends a root (see `Roots`_). The checkpoint commits when the root's program is confirmed.
#. The superblocks of the previous checkpoint go to the erase gate, and protections end as in
   `Protection`_.

The image may contain changes numbered S0 or later. The barrier makes their records durable before
the root commits, and replay repeats them harmlessly. A second write-back error during step 2, an
image that would need a fifth superblock, a program or erase failure in the image, or any failure
before the root commits abandons the checkpoint without a root. Its superblocks go to the gate, and
the checkpoint failure interrupt is raised.

Stream positions
----------------

The checkpoint unit watches each stream's ``dwl_open`` and ``dwl_done`` transfers. A stream starts
word line w on a die only after word line w - 1 on that die is confirmed, so nothing older than one
word line before the newest started die word line can be unconfirmed. The recorded position is
therefore that word line (0 if the newest is on word line 0) with the die of the newest start. It
may lie before the oldest unconfirmed die word line, which makes mount read a few more summaries
of the same superblock and nothing else. The position is chosen as follows:

- if the stream's previous superblock still has a die word line awaiting status, that superblock,
  one word line before its last started one, die 0;
- if the stream has started nothing in its current superblock and nothing awaits status, word
  line 0 of the current superblock;
- otherwise the superblock of the newest start, as above.

The member mask of a position is the mask its superblock was opened with, the one its OPEN
records carry. The allocator keeps that mask for each stream's current superblock and skips a
failed die without changing it. The checkpoint unit copies it when the first die word line of a
superblock starts and keeps it for the current and the previous superblock of each stream. A block
retired after the open therefore stays in the mask, and mount still reads the word lines that die
programmed before its failure.

Image programs
--------------

Image superblocks are taken one at a time, as the image needs them. Each is erased on its member
blocks (from the bad-block table) and then programmed without waiting for the erase statuses,
because a die starts its commands in arrival order. Programs follow one another on the die port
without waiting for their statuses. Once the image has ended, the unit waits for every status,
then abandons the checkpoint if any erase or program failed. The barrier target is the next
sequence number in the cycle the last image status has been seen.

Before it takes the first image superblock, the unit reads every superblock record from the valid
tracker, one at a time, and writes the superblock table, two records to each 16-byte word. It
shares the register unit's reader for this, which changes hands only while no report is
outstanding, so an ``SB_INFO`` read can take longer while a checkpoint writes the table.


Roots
=====

Roots are appended to the current root superblock, one die word line per root, in the order word
line 0 on dies 0 to D-1, then word line 1, and so on, skipping excluded dies. Every root,
including those that format and mount commit, is programmed by the checkpoint unit. A root
carries a root sequence number that advances by one for each root, S0, the checkpoint
superblocks, the stream positions, the resume positions written by mount (see `Resume`_), and the
64-bit exclusion mask of its root superblock. The root program and the root slot format are given
in the interface specification (Checkpoint and root).

A die is excluded from a root superblock when its plane 0 block there is bad or fails its erase,
and a die whose root program fails is excluded for the rest of that use of the superblock, the
root being written again at the next die word line. When the current root superblock has no die
word line left, the other one is erased and used from word line 0. Root superblocks never enter
the free pool.

Root cursor
-----------

The checkpoint unit keeps the place of the next root in ``root_cursor_t``:

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - field
     - meaning
   * - ``root_sb``
     - root superblock in use (0 or 1)
   * - ``wl``, ``die``
     - the die word line that takes the next root, never an excluded die
   * - ``full``
     - no die word line is left in ``root_sb``, so the next root first erases the other one
   * - ``excluded``
     - the exclusion mask of ``root_sb``
   * - ``root_seq``
     - the root sequence of the last committed root. The next root takes ``root_seq`` + 1.

Format sets the cursor, mount loads it from its root search, and every committed root moves it
to the next die word line in root order.

Root program
------------

A checkpoint's root is written to the root staging page (``SCRATCH_ROOT_STAGING``) as one burst of
256 entries. For a mount root the unit reads entry 0 of the page that mount has written, writes it
back with the new root sequence, and writes entry 94. The root is then programmed as the
interface specification gives, on plane 0 only: the root fills slot 0 of the lower page, and the
other slots of the lower page and the whole middle and upper pages are padding. A cut during this
program can therefore leave the root slot erased while the middle or upper page holds padding.
When the program fails, the die is excluded, the cursor moves to the next die word line in root
order, entry 94 is written again and the root is programmed there. Any number of such retries may
happen.

To use the other root superblock, the unit reads its bad-block row and erases plane 0 on every die
whose plane 0 block is good, waits for every status, and excludes the dies that are bad there or
whose erase failed. The root then goes to word line 0 of the first die not excluded. If every die
is excluded, no root is written: a checkpoint is abandoned, and a format or mount root request
ends with ``o_root_fail``.

Format erases root superblock 1 and then root superblock 0 in the same way, and starts the cursor
in superblock 0 with root sequence 0, so its root is root 1. A mount root keeps the committed
checkpoint, so no superblock goes to the gate and no protection ends when it commits.

Root search
-----------

Mount searches each root superblock in turn.

#. It reads the root slot of every die at word line 0. The readable root with the highest root
   sequence gives the exclusion mask of that superblock. If none is readable the superblock holds
   no root.
#. It binary-searches the word lines for the last non-empty one. At each probe it reads the root
   slot of every die that is not excluded, and the word line counts as empty only if every such
   die reads erased. The probe between a known non-empty word line lo and a bound hi is word line
   (lo + hi + 1) / 2.
#. It reads the roots of the last non-empty word line and of the word line before it, in case the
   last one holds only torn roots.

In step 2 and at the last non-empty word line of step 3, a die reads erased only when slot 0 of
all three pages of plane 0 reads ``ERASED``. The middle page is read only when the root slot reads
``ERASED``, and the upper page only when the middle page does too. Word line 0 in step 1 and the
word line before the last one in step 3 are read at the root slot only, because only their roots
are used.

The newest root is the readable root with the highest root sequence found over both superblocks.
A root is readable when the die reports ``OK`` and its magic matches. If no root is readable,
mount fails with ``FATAL_NO_ROOT``. A newest root whose ``dies``, ``planes``, ``sbs`` or ``wls``
differ from the parameters fails mount with ``FATAL_ROOT_PARAMETERS``.

Probes run one at a time. Each reads slot 0 of one page into the working page
``SCRATCH_MOUNT_ROOT`` and, when the root slot reads ``OK``, mount reads the header (entry 0) and
the exclusion mask (entry 94) from DRAM. When the search ends the newest root is read once more,
so that the working page holds it until the mount root has been built from it.

The search also gives the checkpoint unit its root cursor (``root_cursor_t``), which says where
the next root goes. The cursor stays in the superblock of the newest root and uses the exclusion
mask of that root. Its die is the first die that is not excluded above the highest die that did
not read erased in the last non-empty word line, on that word line. If there is none, the cursor
is the lowest die that is not excluded on the next word line, and ``full`` is set when that word
line is W. ``root_seq`` is the sequence of the newest root. A die word line that holds a torn root
in any of its pages is therefore never programmed again.


Mount
=====

Mount is started by firmware after reset, once the DRAM layout registers are set. The block sends
no die command until every die reports idle. Mount reads nothing else from NAND than the roots,
the chosen checkpoint, the summaries of the scanned superblocks and the tail-check word lines.
The steps below run in order, and a failure in any of them ends mount with ``MOUNT_FAIL`` and the
cause in the table at the end of this section. The block reports mounted only after the last
step.

A DRAM read beat that comes with an error response (``SLVERR`` or ``DECERR``) carries no data, so
no step acts on it or on any beat after it. The step takes and drops the beats still due to it,
waits for the write responses still due, and fails. The cause is ``FATAL_CHECKPOINT_READ``, except
in the resume step, where it is ``FATAL_ROOT_WRITE``.

Checkpoint load
---------------

After the root search, mount reads entries 1 to 21 of the newest root (checkpoint superblocks and
stream positions) and passes them with S0 to the checkpoint unit as the committed checkpoint. It
then reads the checkpoint image named by the root into DRAM, page by page in image order, each
read selecting the slots of one part. The member mask of each checkpoint superblock is read from
the root as that superblock is reached. Reads are issued one per cycle while the die is ready and
may all be outstanding. Any result other than ``OK``, or an image longer than the listed
superblocks, fails mount with ``FATAL_CHECKPOINT_READ``. The map cache holds no line at this
point, so it needs no invalidation.

An image with ``fresh`` set has no map or bitmap part. Mount then writes zero to the map entries
of LBAs 0 to N-1 and to the bitmap words of pages 0 to 3W-1 of the configured dies in every
superblock before it reads the other parts, because it relies on no DRAM content.

Scan
----

Before the scan, every entry of the sort area is written as a hole (only bit 95 set), because the
area may hold records of an earlier mount that would match their index.

For each stream, mount scans the chain of superblocks that starts at the root's stream position
and, after it, the chain that starts at each of the stream's resume positions that the earlier
chains did not reach, in mount order. In each superblock it reads the summaries of every member die
word line by word line, from the position's word line in the first superblock of a chain and from
word line 0 in the others. It finishes the superblock after the first word line in which every
scanned die reads erased, or after word line W-1. A die whose summary reads erased has nothing at
that word line, and later word lines of that die may still hold data. An uncorrectable summary is
counted, reported and skipped, and so is a summary whose magic, superblock, word line, die or
summary index differs from where it was read. The primary summary slot is the highest member
position, and its header gives the number of further summary slots below it.

The resume positions are read from the root in the working page ``SCRATCH_MOUNT_ROOT``, one
position (three entries) at a time when the chains before it have ended. The first position that
is not valid ends the stream's list, because mount fills them in order. A position whose
superblock a chain of the same pass has already scanned is skipped, which mount tells by one flag
per superblock (1,024 flops), cleared at the start of each pass.

Summaries are read one slot at a time into the working page ``SCRATCH_MOUNT_SUMMARY``. Their
records are read from there in bursts of up to eight, at most 16 records ahead of the one being
acted on, and are acted on one by one in summary order.

The chains are scanned twice. The first pass acts only on control records. It releases no word
line, runs no tail check, protects nothing and counts no lost summary. The second pass does all
that this section and `Tail check`_ describe, so every tail check sees every RETIRE record of the
mount, whichever chain holds it. Every summary is therefore read at least twice.

Control records are acted on as they are read:

- RETIRE marks the block bad in the bad-block table in DRAM (read-modify-write of its word), in the
  first pass only.
- OPEN records give a successor and its member mask. When all four chunks of a successor of this
  stream have been read, the chain continues with that successor after the current superblock.
  Both passes follow them. The journal writes the four records twice, in die word lines of two
  dies, so the chunks may come from either copy or from both. A chunk that names the successor
  already collected is taken again and changes nothing, and a chunk that names another
  superblock starts the collection afresh.
- A MOUNT_PAD summary with PREV_DROPPED drops the records of that die's highest programmed word
  line below it. A die's records are therefore held back until the die's next programmed word
  line, or the end of its scan, has been read.

A held word line is released by reading its summaries a second time and writing its map records to
the sort area, so only records of released word lines reach it. The highest sequence number is
taken on the first reading, dropped records included.

The last superblock of the last chain scanned for a stream is where the stream resumes. Every
scanned superblock is protected.

Tail check
----------

For each die of each scanned superblock, the tail word line is the highest word line whose
summary does not read erased. Mount reads it in full (every member plane, all three pages, all
four slots of each page). A page is lost when no slot of it reads ``OK`` or any slot of it reads
``ERASED``. If any page is lost, the records of that word line are dropped, because its program
may have been torn by the cut or may have failed. A program failure always leaves the failed die
word line as the die's tail in that superblock, since the die is skipped afterwards.

A cut and a program failure both act on whole pages. Each page of a torn program reads good,
``UNCORRECTABLE`` or ``ERASED`` in all four slots, and a failed program leaves every page of its
failing planes ``UNCORRECTABLE`` (interface specification, NAND model). An ``UNCORRECTABLE`` slot
in a page that also has an ``OK`` slot is therefore a media error on a completed program, and the
word line keeps its records. Its LBA reads uncorrectable, as after any media error, and the other
slots of the word line keep their data. A completed tail word line in which every slot of one page
has become uncorrectable cannot be told from a torn one by its pages, and its records are dropped.

When a RETIRE record or the bad-block table names a member block of a die in a scanned
superblock, the records of that die's tail word line are dropped whatever its full read finds,
because a failed program can leave its summary and pages readable and its records are journaled
again elsewhere with the same sequence numbers.

A tail word line whose summary is unreadable (uncorrectable, or lost for a header that differs)
has no records to drop, but it is still read in full. The programmed word line below it is then
read in full and checked in the same way, because the tail's PREV_DROPPED flag may have been
lost, and the bad-block rule does not apply to it. If that word line's summary is unreadable too,
the records held below it are released without a full read.

The check runs when the second pass of a superblock ends. It reads the superblock's two bad-block
words, which by then include every RETIRE record of the mount, and checks the word line each die
still holds back. The full reads land in the four scratch pages below the working pages (offset
0x1F_8000 of the scratch region).

When the second pass of a stream's last chain ends and the stream has room for a mount pad (see
`Resume`_), mount also reads word line L + 1 of the resume superblock in full on every member die,
retired dies included. The pad is programmed only if every page of that word line reads erased.
Otherwise the stream continues in a fresh superblock, as a stream without room does, because a
program torn by the cut can leave the summary page erased while other pages of the word line hold
data, and such pages cannot be programmed again. These pad reads count as tail-check reads.

Replay
------

Every map record numbered S0 or later is written to the DRAM sort area at index (sequence - S0).
Records numbered below S0, or whose index reaches SORT_ENTRIES, are ignored.
Two readable records with one sequence number cannot occur, because a record is journaled again
only when its first copy was in a failed die word line, which the tail check drops. Mount reads
each sort entry before it writes a record there, and an entry that already holds a record of the
same sequence number fails mount with ``FATAL_SEQ_REPEATED``. Replay then walks the sort
area in sequence order, skipping holes (an entry whose sequence does not match its index). For
each record it clears the bit of the record's old PPA if mapped, clears the bit of the PPA the
map holds at that moment if mapped, sets the bit of the new PPA if mapped, and writes the new
entry. This removes the orphans that records lost in the cut would leave.

The walk ends at the highest index written. The sort area is read in aligned bursts of eight
entries, at most 16 entries ahead of the walk. Mount reads and writes the map in DRAM itself, one
record at a time, as a read-modify-write of the 16-byte word that holds the entry. A record whose
word is the one written last takes it from a register, and any other map read waits until no write
but that last one is outstanding. A record therefore sees the map as the record before it left it,
although the DRAM port does not order a read behind a write. The scan waits in the same way before
it reads a bad-block word or a sort entry that an outstanding write may hold. The bitmap changes go
to the valid tracker as replay operations (``valid_op_t``) in record order: first a clear of the
old PPA, then a clear of the PPA the map holds together with the set of the new PPA. An operation
with nothing to clear or set is not sent.

Rebuild
-------

After replay each superblock's count is rebuilt in one of two ways:

- a superblock that replay touched, or that the loaded superblock table shows ``COLLECTING``, is
  counted by a popcount over its bitmap;
- every other superblock takes the count that the loaded superblock table holds for it.

A superblock is touched when a replay operation clears or sets one of its bits (``valid_op_t``
``clear_ppa`` or ``set_ppa``), whether or not the bit changes. Mount keeps one flag per
superblock (1,024 flops) for this, cleared when mount starts.

The checkpoint writes the table after S0 is taken and before it programs the bitmap, so a bitmap
change between the two comes from a map change numbered S0 or later. The barrier makes its record
durable before the root commits, and replay touches its superblock. The only bitmap change without
a record is the clear of an orphan (or of a slot whose poison failed) by a GC or refresh walk,
which is why a superblock walked while the table was written is counted again. At full size a
popcount takes 16,384 beats per superblock, so a mount whose replay touches a few superblocks
reads only their bitmaps instead of all 16.8 M beats.

States are rebuilt as follows:

- superblocks 0 and 1 are ``ROOT``, and the chosen checkpoint's superblocks are ``CHECKPOINT``;
- scanned superblocks are ``OPEN`` (the resume superblocks) or ``CLOSED``, and protected;
- the fresh superblock of each stream that gets no mount pad is ``OPEN`` and protected (see
  `Resume`_);
- superblocks ``QUARANTINE`` in the image stay so;
- every other superblock is ``CLOSED`` with a nonzero count and ``FREE`` with a zero count.

Epoch and generations restart at zero. Eligible superblocks are enrolled in increasing superblock
number. The sequence counter resumes one past the highest sequence number read in any summary,
dropped records included, or at S0 if there was none, and the durable sequence starts there.

Mount sends the valid tracker one ``sb_report_t`` per superblock, in increasing superblock number,
with the count, the state, the protected flag and zero generation and close epoch. The popcount
covers the words of pages 0 to 3W-1 of the configured dies, one burst per page, and the bursts are
issued back to back without waiting for their data. The table counts and states are read
from the superblock table that the image loaded into scratch, one 16-byte word for each two
superblocks. Mount then loads the sequence counter.

The popcount starts only when the valid tracker is idle after replay, because the tracker's
coalescing buffer may still hold replayed bitmap words that DRAM does not have yet. The tracker
empties its free pool and erase gate at the record of superblock 0 and writes each record as
format does, with its count. A ``CLOSED`` record with a zero count is written ``GATED``, as a close
would leave it. A protected record is written unprotected and then protected by a second
operation, so its event is a protect of a ``CLOSED`` or ``GATED`` superblock, which the checkpoint
unit queues (see `Protection`_). ``FREE`` records enter the pool in superblock order.

Resume
------

Each stream resumes in the superblock where its scan ended. Let L be the highest word line written
on any die of it, where a summary that does not read erased counts as written and so does every
word line below the one the scan of that superblock started at (L is -1 if none). If
L + 2 <= W - 2 and word line L + 1 reads erased in full (see `Tail check`_), mount programs one
MOUNT_PAD die word line at word line L + 1 on every member die not skipped after a program
failure, each a summary with no records and PREV_DROPPED set when the tail check of that die
dropped records, and the stream continues at word line L + 2. Otherwise the stream continues at
word line 0 of a fresh superblock, and the superblock where its scan ended is ``CLOSED``.

The rebuild chooses the fresh superblocks. Walking in increasing superblock number, it gives each
superblock that it would report ``FREE`` to the lowest-numbered stream still without one, and
reports that superblock ``OPEN`` and protected instead, so it never enters the free pool. A fresh
superblock may therefore be one of the reserve. In the resume step mount reads the fresh
superblock's two bad-block words, takes its good blocks of the configured dies and planes as its
members, and erases them with one erase per member die, die by die, each waiting for its status.
The stream gets no mount pad. Mount fails with ``FATAL_NO_OPEN_PLACE`` when the rebuild finds too
few free superblocks, when a fresh superblock has no good block, or when an erase fails.

A die counts as skipped when the bad-block table names one of its member blocks in that
superblock. Mount pads are programmed one at a time, stream by stream and die by die. Each one's
summary is first written to ``SCRATCH_MOUNT_SUMMARY``, and the program takes it from there as the
slot beat of the highest member position. Every other position is padding with out-of-band LBA
0xFFFF_FFFF. A program failure fails mount with ``FATAL_NO_OPEN_PLACE``.

The blocks of the failing planes of a failed mount pad are retired when its status transfers.
Mount reports the die word line and the failing planes to the health manager in that cycle, and
the manager marks the blocks bad in the bad-block table in DRAM and journals their RETIRE records
as in `Bad-block updates`_. The records wait in the journal until a mount succeeds, and a reset
loses them, while every mount loads the checkpoint's bad-block table over the marks. Before it
reports the failure, mount therefore appends the report to the retired-pad list in DRAM (scratch
page 0x1F_7000), which a reset keeps. Entry *k* of the list is the 16-byte ``retired_pad_t`` at
offset 16\ *k*, holding ``RETIRED_MAGIC`` (0xD5F3), the S0 of the committed checkpoint, the
``media_fail_t`` of the pad and zero in its remaining bits. After the sort area is cleared and
before the first pass of the scan, every mount reads the list from entry 0 up to the first entry
that does not hold the magic, its own S0 and zero bits, and sets the bad bits of each entry's
failing planes again by read-modify-write. The next failed pad is written at that entry. The tail
check then counts the die as skipped, so it gets no mount pad, and the stream skips the die when
it resumes. The list holds up to 256 pads, and a pad that
fails with the list full is not kept. The S0 ends the list at the next committed checkpoint, whose
bad-block table, programmed from DRAM after a mount that set the bits, holds the marks. A power cut
loses the list as it loses any RETIRE record not yet in NAND, and the block is programmed again by
the next mount pad that reaches it.

Mount then commits a root and waits for its program before it reports mounted. The root copies
the checkpoint superblocks, S0 and stream positions of the root it mounted from, keeps that
root's resume positions, and adds one resume position for each stream that continues in a fresh
superblock: that superblock at word line 0. A stream that continues in place needs none, because
the chains of the positions already in the root reach its superblock again, and its mount pad
keeps the scan of that superblock going past the word lines written before the cut. A stream
holds at most eight resume positions, so a ninth is needed only after eight mounts without a
checkpoint between them that each found the stream's superblock nearly full or its pad word line
written. A mount that would need a ninth takes a checkpoint instead, which starts with none. Its
stream positions are where the streams continue, at die 0 with the member mask: the fresh
superblock at word line 0, or the mount pad's superblock at word line L + 2. Every record is then
older than its S0, and it commits or fails in place of the mount root. Each mount therefore costs
at most one word line per stream, and a stream opens a fresh superblock only when its current one
is nearly full or a cut tore the word line above its highest written one.

Mount builds the root's body in ``SCRATCH_ROOT_STAGING``. It copies every entry of the mounted
root except entry 94 and writes the header with ``root_seq`` 0. The new position of a stream
takes its first resume position that is not valid, with die 0 and the member mask of the
superblock. Mount then raises ``o_mount_root_valid``, and the checkpoint unit fills in
``root_seq`` and entry 94, programs the root at the cursor and answers with ``i_root_done`` or
``i_root_fail``. Done sets ``MOUNTED`` and gives the allocator the resume positions.

Each resume position carries the superblock, the word line, the member mask and the skipped dies
(``resume_position_t``). A stream that continues in place keeps the mask that its superblock was
opened with, which is the mask the next mount scans it with, and skips every die that got no
mount pad for the rest of the superblock. The good planes of a die whose other plane failed are
not written again, because the next scan reads the die's summary at its highest member plane,
which may be the failed one. A stream in a fresh superblock takes the good blocks that mount
erased and skips no die.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - cause
     - mount failed because
   * - ``FATAL_NO_ROOT`` (3)
     - no root is readable
   * - ``FATAL_ROOT_PARAMETERS`` (4)
     - the newest root was written with other parameters
   * - ``FATAL_CHECKPOINT_READ`` (5)
     - a checkpoint page did not read ``OK``, or a DRAM access returned an error
   * - ``FATAL_NO_OPEN_PLACE`` (1)
     - a mount pad failed to program, or a stream without room for one found no free superblock
       with a good block, or the erase of its fresh superblock failed
   * - ``FATAL_NO_SUPERBLOCK`` (2)
     - the checkpoint taken in place of the mount root found no superblock (see `Opening and
       closing`_)
   * - ``FATAL_ROOT_WRITE`` (6)
     - the mount root, or the checkpoint taken in its place, failed, or a DRAM access of the
       resume step returned an error
   * - ``FATAL_SEQ_REPEATED`` (8)
     - two readable map records carry one sequence number


Format
======

Format prepares a new drive. Firmware first writes the factory bad-block table and the DRAM
layout registers, then sets ``FORMAT``. Format then runs these steps:

#. Unless ``PRECLEARED`` was set with ``FORMAT``, the format engine (``dcf_format``) clears the
   DRAM regions that the interface specification lists for format (DRAM layout). With
   ``PRECLEARED`` it relies on DRAM reading as zero.
#. It clears the on-chip counts and superblock state and puts every superblock except 0 and 1 in
   the free pool, except that a superblock whose every block is retired is left out in state
   ``QUARANTINE``. The bad-block table stays as firmware wrote it.
#. Both root superblocks are erased, and each stream opens its first superblock.
#. The checkpoint unit takes a checkpoint with the fresh flag set, whose image has no map or
   bitmap parts because those regions are zero, and commits the first root (root sequence 1,
   S0 = 1), which names the streams' first superblocks as their positions. The request reaches
   the unit once every stream has taken its first superblock.
#. The block reports mounted when that root has programmed.

Format therefore needs the checkpoint unit. A cut at any point after the first root has
programmed finds a root. A cut between the erase of the root superblocks and that point leaves no
readable root, so mount fails and the drive is formatted again.

The streams' first superblocks and the checkpoint's superblocks are taken whatever the thresholds,
so format ends at every legal setting of them and ``FREE_LOW`` reports a pool left at or below
``RESERVE``. When the factory bad blocks leave fewer usable superblocks than the streams and the
checkpoint take, format ends with ``MOUNT_FAIL`` and ``FATAL_NO_SUPERBLOCK`` (2) as soon as one of
them finds the pool empty (see `Opening and closing`_).


Reset
=====

The block has one clock and one synchronous active-low reset, so a reset always covers the whole
block. A reset alone keeps DRAM and NAND contents. What each port does during and after reset is
given in the interface specification (Reset). The die side of the die command port and the AXI
interconnect are reset with the block, because a channel controller that kept a partly sent
program would take the next command's header as one of its slot beats.

After reset the map cache, tables and counts are empty and the block is unmounted. It sends no
die command until every die reports idle, and issues no DRAM access until firmware starts mount
or format. A die status that arrives before the block has issued a command since reset is a
protocol error and is asserted.

RAM contents in reset
---------------------

Reset does not clear the RAMs. The RAM wrappers gate their write enables with ``i_rst_n``, so no
RAM is written in any cycle of a reset, the first one included, whatever the control state of its
unit holds before the first reset edge. In the map cache and the journal, a RAM word is used after
reset only behind state that is held in reset flops.

.. list-table::
   :header-rows: 1
   :widths: 26 22 52

   * - RAM
     - unit
     - guard after reset
   * - tag array
     - map cache
     - Reset starts a walk that writes every set invalid, and no operation is admitted until the
       walk has ended (``clearing_r``).
   * - data arrays
     - map cache
     - A way is read only when its tag, written since the walk, is valid.
   * - waiting-list entries
     - map cache
     - An entry is read only at the head of a list whose length (``length_r``) is not zero.
   * - side queue
     - journal
     - An entry is read only while the count of stored records (``stored_r``) is not zero.

The arrays of these units that are held in flops without reset (MSHRs, write-back slots, arbiter
queues, journal buffer table, FIFOs) follow the same rule with their own state or count registers.
The journal reads back from DRAM only records it has staged since reset.


Protocol models
===============

Two Murphi models check the map protocols at the smallest sizes at which requests collide.
``make model`` runs them with rumur outside CI, and a model that runs past five minutes is cut
down. Their findings and the decisions taken while writing them are part of the rules above.

Map cache pipeline model
------------------------

The pipeline model (``dv/murphi/map_pipeline.m``) steps the map cache one access slot per clock
rule, with the tag word, the data cells and their ECC state, the stage registers from A to W, the
MSHRs and their waiting lists, the write-back slots, the replay queue and the clients. DRAM
returns read bursts in any MSHR order and answers write-backs, and one error can be injected per
run: an error response on a fill beat, one or two error responses to a write-back, or a
double-bit error in a valid line. A run starts either empty or warm (line 0 dirty in way 0, line
1 clean in way 1).

The model checks the order of operations per LBA against acceptance tickets, that every result
is the value left by the previous operation on that entry, one sequence number per change (the
changes at idle equal the reference count), that no update is lost or duplicated (the cache, a
failed write-back slot and DRAM against a flat map updated in acceptance order), that a line is
written back before it is fetched again (at AR issue and at read data), that each line and each
way has at most one MSHR, and that a drain is reachable from every state.

The model has one set with 2 ways, 3 lines of 2 entries (6 LBAs, one entry per beat), 3 MSHRs
and 3 waiting-list entries (one spare each), 1 write-back slot and 2 clients. The host client
issues lookups, updates and trims, with a trim split into one operation per entry from its first
entry to the end of the line. The GC client issues compare-and-swap with the unmapped entry as
expected value. A run has a budget of 3 events, which are client operations and at most one
injected error. It runs with rumur's deadlock detection off, because the liveness check covers
it, and takes about 140 s on 8 threads for about 2.9 million states, or about 4 minutes on 2
cores. The model leaves out:

- the set compare in the CAMs, and round-robin pointers of more than one set
- the width of the data path, with one macro per beat group
- the even and odd cycle of a slot. Fill beats are written one per slot and collide only with
  the W write of the same macro, and their collision with D reads is not modelled.
- sequence numbers as 32-bit values and their wrap. Density is checked through acceptance
  tickets and the number of changes at idle.
- result routing, request IDs, the journal and valid-tracker outputs, interrupts and counters
- single-bit errors, read bursts of different IDs interleaved beat by beat, and the resends of a
  failed write-back by a drain or the retry timer, a second error taking the slot straight to
  failed
- starvation of clients by the replay engine, because liveness is checked only as a reachable
  drain
- the spare MSHR and waiting-list entry under a double-bit error with two misses outstanding,
  which needs more events than the budget

The model met no counterexample in the design as specified here. To show that its checks can
fail, each of the W-to-E bypass, the tag word bypass, the wait of a fill for its write response,
the way reservation and the hold after a refetch was removed in turn in a copy of the model, and
each removal was caught. Every such case is a directed test of the test plan (Protocol model
counterexamples).
- the checkpoint drain of dirty lines, reset and the register view

Map-update protocol model
-------------------------

The map-update model (``dv/murphi/map_protocol.m``) covers two LBAs, three buffer handles and
four data superblocks on one die, each one die word line of two data slots and a summary of three
records. Its units are the front end (write, trim, flush, one command per LBA in flight), the
allocator with a host and a GC stream, the commit stage (update, trim, compare-and-swap), the
valid tracker, the GC engine, the health manager (program failure, holding table, re-drive), the
journal with its durability rules and flush barrier, the checkpoint and the erase gate. A power
cut may come in any state. Every program in flight then ends programmed or torn, and the model
rebuilds from the checkpoint and the readable summaries what mount would find and checks it
against the host view. The cut leaves the state as it was, so that a stuck protocol still shows
as a deadlock.

The model checks that every LBA is unmapped or mapped to exactly one valid slot holding its
newest data, that the counts equal the set bits and the set bits equal the mapped slots, that
every held handle has exactly one owner and is never released twice or used after release, and
that no superblock is erased while the map needs one of its slots. At every cut it checks that
every write or trim completed before a completed flush reads back, that no mapped slot is
unreadable or holds another LBA, that no orphan is left, and that no two records have one
sequence number. Deadlock is checked in every state. A run has two host writes or trims, any
number of flushes and at most one program failure, and the drive then starts over from erased.
A run explores about 1.6 million states in about one minute on eight cores (about four CPU
minutes). The model leaves out:

- sequences that need three host writes or trims before the drive is idle (for example two
  overwrites of one LBA while GC moves it), which pass five minutes, so they are directed tests
- a second program failure, so a failing re-drive word line is not explored
- operation after a mount and a second cut before the next checkpoint, with mount resume,
  MOUNT_PAD and PREV_DROPPED
- the fuzzy checkpoint copy, the checkpoint being an atomic snapshot at S0
- the lag of the bitmap behind the map and the coalescing buffer, bit operations being applied
  at commit
- several dies, planes and word lines per superblock, OPEN records, the reserve rules beyond
  one free superblock for GC and two for the host stream, block retirement, poison,
  uncorrectable reads and orphans, host reads, the in-flight query and the read epoch, refresh,
  roots and the root search, and DRAM errors
- the difference between a lost and a torn program at a cut, both dropping the word line

The model met four counterexamples while it was written. Three were faults of the design as then
stated and led to the rules on the throttle at admission (`Throttle`_), the fall-back of records
to the GC stream (`Record routing`_) and a lost record whose successor is already durable
(`Durable sequence`_). The fourth was a fault of the model. Each is a directed test of the test
plan (Protocol model counterexamples). To show that the checks can fail, three rules were also
removed in turn in a copy of the model: the pending-clear condition of the erase gate, the second
clear of replay and the holding table's hold on a live failed slot's handle. Each removal was
caught.


Performance
===========

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - target
     - condition
   * - one read lookup every 2 cycles
     - every lookup hits
   * - one read lookup every 8 cycles
     - every lookup misses, DRAM latency 200 cycles
   * - write amplification within 5% of the reference model
     - 7% overprovisioning, fill then uniform random 4 KiB overwrite at reduced geometry
   * - free pool never below RESERVE
     - the same run, outside re-drives
   * - 3.4 million random 4 KiB reads per second
     - full size, reads only on the capacity timings (`Read rate`_), and with background writes
   * - 95% of the NAND model's own read rate under the ideal FTL
     - full size, reads only on the nominal timings (`Read rate`_)

With 31 MSHRs for ordinary misses, 200 cycles of DRAM latency and the pipeline's own cycles,
misses allow about one lookup every 7 cycles.
Write amplification is computed from the slot counters as the interface specification defines
it (Counters). No logic stage holds more than one
32-bit add or one 16x16 multiply.

Read rate
---------

With 256 commands in flight, 3.4 million reads per second leave each read 75 us. On 256 planes
with a 50 us array time a uniform random trace cannot meet that. The reads that land on a busy
plane queue while other planes have nothing to do, and a die starts its commands in arrival
order, so a read waiting for its plane also holds up the reads behind it on that die. About half
of the planes are idle at any time, and the NAND model alone delivers about 2.3 million reads per
second. The target of 3.4 million therefore applies to the block and is measured on a NAND model
whose array time is short enough to carry it. A second run at the nominal timings compares the
block with the NAND model's own rate on the same trace.

Both runs use the full-size build and the same workload:

- 3,008 LBAs are drawn with a fixed seed uniformly from the whole LBA range. They are written once
  through the host port, one block per command, at the scaled NAND timings, and then flushed. This
  fills die word line 0 of the host stream on every die (47 data slots and one summary slot each),
  so that every plane holds 11 or 12 of them. The testbench checks that every LBA sits at the die,
  plane, page and slot where the reference model's allocation rules put it.
- The trace is 2,048 one-block reads drawn with a fixed seed uniformly from those LBAs. The
  testbench host keeps 256 commands in flight and takes every result at once, DRAM latency is
  200 cycles, and the channel controllers keep their testbench depth of four queued commands per
  die. Because 3,008 scattered LBAs touch more lines than the map cache holds, lookups both hit and
  miss.
- The rate is counted over 1,024 completions after the first 512, which leaves 512 reads of tail,
  and is converted to reads per second at 3.0 ns per cycle.

The NAND model's own rate comes from an ideal FTL. It takes each LBA's slot from the reference
model, issues each read to its die in the cycle the read arrives and takes each status in the
cycle the status is posted, with 256 reads in flight on the same trace and window.

.. list-table::
   :header-rows: 1
   :widths: 16 44 40

   * - run
     - NAND timings
     - requirement
   * - capacity
     - array time 20 us (6,667 cycles), channel transfer 854 cycles per slot, the other figures
       nominal
     - NAND model alone above 4.5 million reads per second, block at least 3.4 million
   * - nominal
     - nominal figures of the interface specification (NAND model)
     - block at least 95% of the NAND model's own rate

At 20 us the 256 planes could deliver 12.8 million reads per second, so the 16 channels, which
carry at most 6.24 million slots per second, and the queueing in front of them set the NAND
model's rate.

The measured rates are:

.. list-table::
   :header-rows: 1
   :widths: 14 18 14 18 20 16

   * - run
     - NAND model alone
     - block
     - block over NAND model
     - target
     - met
   * - capacity
     - 5.35 M/s
     - 5.38 M/s
     - 100.5%
     - 3.4 M/s
     - yes
   * - nominal
     - 2.29 M/s
     - 2.36 M/s
     - 103%
     - 2.18 M/s (95%)
     - yes

Both figures come from ``make test`` (``dv/top/test_top_full.py``, ``read_rate_capacity`` and
``read_rate_nominal``), each over a window of 1,024 reads on one fixed-seed trace. On an idle
block a read spends 24 cycles in the block itself, counted from the command to the die read and
from the die status to the result (``read_latency``). In the rate runs the status to result part
stays at 3 cycles. The command to die read part averages 1,015 cycles (capacity) and 3,978 cycles
(nominal), almost all of it spent while the read's die cannot take another command, because
the channel controller's queue for that die is full.
