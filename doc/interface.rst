=======================
Decorah-FTL interface
=======================

Decorah-FTL (module ``dcf_top``) sits between an NVMe controller, a buffer manager, 16 ONFI channel
controllers and DRAM. The NVMe controller sends command descriptors and 4 KiB buffer handles and gets back
read results and completions. The buffer manager sees a single ordered stream of retain and release
messages. The channel controllers take die commands and return die status. DRAM holds the map, the valid
bitmap and the other tables behind a 128-bit AXI4 master port. Firmware sets the DRAM layout and the
policy thresholds, starts format, mount and checkpoints, and reads status and statistics through an APB4
slave. All of it runs on one clock, ``i_clk`` (333 MHz), with one synchronous active-low reset,
``i_rst_n``.

The types named in this document are the packed structs and enums of the package ``dcf_pkg``. Fields are
listed MSB first with the bit ranges of the packed struct. Numbers stored in DRAM or in a NAND slot are
little-endian, so byte 0 of a 16-byte entry holds bits 7:0 and a 4 KiB slot holds 256 entries of 16 bytes
with entry *i* at byte offset 16 *i*.

Parameters and geometry
=======================

The top level has five parameters. They reduce the geometry for simulation. Field widths do not change with
them, so every port, record and DRAM format below is the same at every size.

.. list-table::
   :header-rows: 1
   :widths: 16 14 22 48

   * - Parameter
     - Full size
     - Legal range
     - Meaning
   * - ``NUM_DIES``
     - 64
     - 1 to 64
     - Dies in use. Die *d* sits on channel *d* mod 16.
   * - ``NUM_PLANES``
     - 4
     - 1 to 4
     - Planes per die.
   * - ``NUM_SBS``
     - 1,024
     - 16 to 1,024
     - Blocks per plane, which is also the number of superblocks. Superblocks 0 and 1 are root superblocks.
   * - ``NUM_WLS``
     - 682
     - 4 to 682
     - Word lines per block. Word line *w* holds pages 3\ *w* (lower), 3\ *w* + 1 (middle) and
       3\ *w* + 2 (upper).
   * - ``NUM_LBAS``
     - 1,875,000,000
     - 16 to 1,875,000,000
     - Host LBAs of 4 KiB. Valid LBAs are 0 to ``NUM_LBAS`` - 1.

``NUM_LBAS`` must also leave at least 7% overprovisioning, that is ``NUM_LBAS`` must not exceed
0.93 x (``NUM_SBS`` - 2) x ``NUM_DIES`` x ``NUM_PLANES`` x ``NUM_WLS`` x 12. A configuration outside these
ranges is not supported.

A physical slot address (``ppa_t``, 31 bits) and a map entry (``entry_t``, 32 bits) are laid out as
follows. The all-zero entry means unmapped. A poisoned entry keeps the lost PPA in bits 30:0, and
an entry poisoned by a DRAM error response or a double-bit map cache error holds PPA 0.

.. list-table::
   :header-rows: 1
   :widths: 20 14 66

   * - Field
     - Bits
     - Meaning
   * - ``poison``
     - 31
     - Entry is poisoned (``entry_t`` only)
   * - ``die``
     - 30:25
     - Die
   * - ``plane``
     - 24:23
     - Plane
   * - ``block``
     - 22:13
     - Block, equal to the superblock number
   * - ``page``
     - 12:2
     - Page, 0 to 3 x ``NUM_WLS`` - 1. Pages 2,046 and 2,047 are never written.
   * - ``slot``
     - 1:0
     - 4 KiB slot within the 16 KiB page

Inside one die word line (the 12 x ``NUM_PLANES`` slots of one word line on one die) a slot has the
position *k* = plane x 12 + level x 4 + slot, where level 0, 1 and 2 are the lower, middle and upper page.
Positions on good planes are used in increasing *k* for data. Summary slots are taken from the highest
good *k* downwards, and the highest good *k* (highest good plane, upper page, slot 3) always holds a
summary.

Handshake rules
===============

Every port except the die command port and APB uses valid/ready. A beat transfers in a cycle in which both
valid and ready are high at the rising edge of ``i_clk``. The sender must not make valid depend on ready,
must keep valid high and the payload stable from the cycle it raises valid until the beat transfers, and
may raise valid in any cycle. The receiver may raise and drop ready in any cycle. The block checks these
rules on its inputs with assertions and keeps them on its outputs. The die command port has its own rule,
given with that port.

Host side
=========

Host command port
-----------------

.. list-table::
   :header-rows: 1
   :widths: 22 8 12 58

   * - Port
     - Dir
     - Width
     - Description
   * - ``i_cmd_valid``
     - in
     - 1
     - Command valid
   * - ``o_cmd_ready``
     - out
     - 1
     - Command accepted this cycle
   * - ``i_cmd``
     - in
     - 59
     - ``host_cmd_t``

.. list-table:: ``host_cmd_t``
   :header-rows: 1
   :widths: 14 12 74

   * - Field
     - Bits
     - Meaning
   * - ``op``
     - 58:57
     - 0 read, 1 write, 2 trim, 3 flush (``host_op_e``)
   * - ``tag``
     - 56:49
     - Command tag, 0 to 255
   * - ``lba``
     - 48:17
     - First LBA. Ignored for flush.
   * - ``nlb``
     - 16:1
     - Number of 4 KiB blocks, 1 to 65,535. Ignored for flush.
   * - ``cold``
     - 0
     - Write goes to the host cold stream. Ignored unless ``op`` is write.

The block accepts up to one command per cycle and holds up to 256 commands. A tag is in flight from the
cycle in which its command transfers through the cycle in which its completion transfers. A command is
checked on arrival in this order, and the first rule that applies gives its completion:

.. list-table::
   :header-rows: 1
   :widths: 50 20 30

   * - Condition
     - Completion status
     - Results and handles
   * - The block is not mounted
     - ``NOT_READY`` (7)
     - none
   * - Its tag is in flight
     - ``DUPLICATE_TAG`` (6)
     - none, the original keeps running
   * - ``nlb`` = 0 (not flush)
     - ``ZERO_LENGTH`` (5)
     - none
   * - ``lba`` + ``nlb`` > ``NUM_LBAS``, computed without overflow (not flush)
     - ``LBA_RANGE`` (4)
     - none

These error completions are sent without delay and do not wait for older commands. Every other command
executes. Two commands conflict when their LBA ranges overlap and at least one of them is a write or a
trim. A command that conflicts with an older command in flight waits until no older conflicting command is
in flight, and younger commands that do not conflict go ahead of it. Flush conflicts with nothing.

* A read gives one read result per block and then its completion.
* A write takes ``nlb`` write handles and completes when every block's map update has returned. The
  written slots may still be waiting for their programs at that point.
* A trim unmaps its range and completes when every trim operation of it has returned.
* A flush completes when every write and trim whose completion transferred before or in the same cycle as
  the flush command is durable. Commands still in flight when the flush transfers are not covered.

Durable means that after any later power cut and mount the LBA reads that data (or the unmapped state of
a trim) or the outcome of a later write or trim of the same LBA.

Write handle port
-----------------

.. list-table::
   :header-rows: 1
   :widths: 22 8 12 58

   * - Port
     - Dir
     - Width
     - Description
   * - ``i_handle_valid``
     - in
     - 1
     - Handle valid
   * - ``o_handle_ready``
     - out
     - 1
     - Handle accepted this cycle
   * - ``i_handle``
     - in
     - 24
     - ``write_handle_t``: ``tag`` [23:16], ``handle`` [15:0]

Each write takes exactly ``nlb`` handles carrying its tag, one per block in block order (offset 0 first).
A handle must transfer after its write command. It belongs to the command that its tag names in the
cycle in which it transfers, and a later command on the same tag never takes it. A handle whose tag
names no write that still expects a handle in that cycle (a write rejected with an error status, a
duplicate, or a surplus handle) is released on the buffer port, and so is a handle whose write is
rejected after the handle has transferred.

The block holds up to two handles that have transferred and passes them on in port order. A handle of a
write that is not yet active (accepted, but still being checked or waiting on a conflict) is held until
its write becomes active, and the handles behind it wait with it, so ``o_handle_ready`` goes low once two
handles are held. The NVMe controller must keep the write-handle order rule: every handle of a write that
waited on a conflict when it was accepted follows every handle of every older write. Handles of writes
that did not wait may interleave. The waiting chain can pass through a read or a trim (a write A, then a
read overlapping A, then a write overlapping only the read), so a rule limited to overlapping writes would
let the younger write's held handle stop A's handles behind it. The controller cannot see conflicts, so
it meets the rule by sending the handles of writes in acceptance order, and the block asserts the rule on
the held handle.

From the transfer of a handle the block holds one reference to that buffer. It releases the reference
only after the program of the slot holding that block has succeeded, even when the block was overwritten
or trimmed in the meantime.

Read result port
----------------

.. list-table::
   :header-rows: 1
   :widths: 22 8 12 58

   * - Port
     - Dir
     - Width
     - Description
   * - ``o_result_valid``
     - out
     - 1
     - Result valid
   * - ``i_result_ready``
     - in
     - 1
     - Result taken
   * - ``o_result``
     - out
     - 44
     - ``read_result_t``

.. list-table:: ``read_result_t``
   :header-rows: 1
   :widths: 14 12 74

   * - Field
     - Bits
     - Meaning
   * - ``tag``
     - 43:36
     - Tag of the read command
   * - ``offset``
     - 35:20
     - Block offset within the command, 0 to ``nlb`` - 1
   * - ``handle``
     - 19:4
     - Buffer holding the 4 KiB of data. Meaningful only with status ``OK``.
   * - ``status``
     - 3:0
     - ``OK`` (0), ``UNWRITTEN`` (1), ``POISONED`` (2) or ``UNCORRECTABLE`` (3)

A read gives one result for each offset. Results of one command may arrive in any offset order, and
results of different commands interleave. An unmapped entry gives ``UNWRITTEN`` and a poisoned entry gives
``POISONED``. A mapped slot whose program is not yet confirmed gives ``OK`` with the handle the block
holds for it, after a retain for that handle has transferred on the buffer port. Any other mapped slot is
read from the die and gives ``OK`` with the buffer named in the die status, or ``UNCORRECTABLE`` when the
die reports ``UNCORRECTABLE`` or ``ERASED``. An uncorrectable host read also poisons the LBA by
compare-and-swap (expected value = the PPA read), so a later read gives ``POISONED`` unless a newer write
or trim of the LBA has changed the entry. The
reference that comes with an ``OK`` handle passes to the NVMe controller, which releases that buffer
itself.

Completion port
---------------

.. list-table::
   :header-rows: 1
   :widths: 22 8 12 58

   * - Port
     - Dir
     - Width
     - Description
   * - ``o_cpl_valid``
     - out
     - 1
     - Completion valid
   * - ``i_cpl_ready``
     - in
     - 1
     - Completion taken
   * - ``o_cpl``
     - out
     - 12
     - ``completion_t``: ``tag`` [11:4], ``status`` [3:0]

Every command gets one completion. A read completion transfers after its last result. A read that
executed completes with ``UNCORRECTABLE`` if any of its results was uncorrectable, else ``POISONED`` if
any was poisoned, else ``OK`` (``UNWRITTEN`` results count as ``OK``). Writes, trims and flushes that
executed complete with ``OK``. Completions of different commands may arrive in any order.

Buffer port
-----------

.. list-table::
   :header-rows: 1
   :widths: 22 8 12 58

   * - Port
     - Dir
     - Width
     - Description
   * - ``o_buffer_valid``
     - out
     - 1
     - Message valid
   * - ``i_buffer_ready``
     - in
     - 1
     - Message taken
   * - ``o_buffer``
     - out
     - 17
     - ``buffer_msg_t``: ``op`` [16] (0 retain, 1 release), ``handle`` [15:0]

The buffer manager applies the messages in the order they transfer. The block holds a reference to a
buffer from the transfer of its write handle, of a retain, or of a die read status naming it, until it
sends a release, or until the read result that names a retained or die-read handle transfers, at which
point the reference belongs to the NVMe controller. The block sends retain only for a read of an
unconfirmed slot and release only for references it holds. Buffers that the channel controllers fill for
GC and refresh reads are released after the program that writes them out has succeeded, or at once when
no relocation is tried for the slot (its out-of-band LBA is ``NUM_LBAS`` or more). A re-driven slot keeps
the handle it already had.

Die side
========

Die command port
----------------

.. list-table::
   :header-rows: 1
   :widths: 22 8 12 58

   * - Port
     - Dir
     - Width
     - Description
   * - ``o_die_valid``
     - out
     - 1
     - Beat valid
   * - ``o_die_id``
     - out
     - 6
     - Die of this beat
   * - ``o_die_first``
     - out
     - 1
     - First beat of a command (the header)
   * - ``o_die_last``
     - out
     - 1
     - Last beat of a command
   * - ``o_die_beat``
     - out
     - 128
     - ``die_header_t`` on the first beat, ``die_slot_t`` on program slot beats
   * - ``i_die_ready``
     - in
     - 64
     - Bit *d*: the channel controller can take one beat for die *d* in this cycle
   * - ``i_die_idle``
     - in
     - 64
     - Bit *d*: die *d* has no queued, partial or running command and no status left to send

A beat transfers when ``o_die_valid`` is high and ``i_die_ready[o_die_id]`` is high. The block raises
``o_die_valid`` only for a die whose ready bit is high in that cycle, so every valid cycle is a transfer
and a busy die never holds up another. Because ``o_die_valid`` depends on ``i_die_ready``, the channel
controller must not derive ``i_die_ready`` from any output of the block in the same cycle. The beats of
one command are consecutive among the beats for that die, and beats for different dies may interleave.
The block does not address a die at or above ``NUM_DIES``. A read and an erase are one beat with
``o_die_first`` and ``o_die_last`` both high. A program is a header and then 12 slot beats per plane set in
``planes``, and ``o_die_last`` marks the final slot beat.

.. list-table:: ``die_header_t``
   :header-rows: 1
   :widths: 16 12 72

   * - Field
     - Bits
     - Meaning
   * - ``kind``
     - 127:126
     - 0 read, 1 program, 2 erase (``die_cmd_e``)
   * - ``die``
     - 125:120
     - Die, equal to ``o_die_id``
   * - ``ctx.unit``
     - 119:117
     - Unit that owns the status (see context routing)
   * - ``ctx.index``
     - 116:104
     - Unit-defined, returned unchanged
   * - ``priority_read``
     - 103
     - Read only. Host read that may suspend a program or erase.
   * - ``to_dram``
     - 102
     - Read only. Data goes to DRAM at ``dram_addr`` instead of a buffer.
   * - ``planes``
     - 101:98
     - Read: one plane bit. Program: the good planes written. Erase: the planes erased.
   * - ``block``
     - 97:88
     - Block on every plane named in ``planes``
   * - ``page``
     - 87:77
     - Read: the page. Program: the lower page 3\ *w* of word line *w*. Erase: 0.
   * - ``slots``
     - 76:73
     - Read: slot mask, at least one bit. Program and erase: 0.
   * - ``dram_addr``
     - 72:39
     - Read with ``to_dram``: 4 KiB-aligned destination. Otherwise 0.
   * - ``reserved``
     - 38:0
     - 0

.. list-table:: ``die_slot_t``
   :header-rows: 1
   :widths: 16 12 72

   * - Field
     - Bits
     - Meaning
   * - ``source``
     - 127:126
     - 0 buffer handle, 1 DRAM, 2 padding (``slot_source_e``)
   * - ``dram_addr``
     - 125:92
     - Source 1: 4 KiB-aligned address of the slot's data. Otherwise 0.
   * - ``handle``
     - 91:76
     - Source 0: buffer holding the slot's data. Otherwise 0.
   * - ``oob_lba``
     - 75:44
     - Out-of-band LBA of a data slot. 0xFFFF_FFFF for summary, checkpoint, root and padding slots
       and for a relocation whose compare-and-swap failed.
   * - ``oob_seq``
     - 43:12
     - Out-of-band sequence number. 0 when ``oob_lba`` is 0xFFFF_FFFF.
   * - ``reserved``
     - 11:0
     - 0

Read
   A read covers one page of one plane and the slots in ``slots``. With ``to_dram`` low the channel
   controller puts each slot that reads good into a buffer it allocates. With ``to_dram`` high the selected
   slots are written in increasing slot order to consecutive 4 KiB blocks from ``dram_addr``, and a slot's
   data is in DRAM before its status is presented. Host reads have ``ctx.unit`` 0, one slot, and
   ``priority_read`` high. No other read sets ``priority_read``.

Program
   A program writes one die word line (all three pages of word line *w*) on the planes in ``planes``.
   There is one slot beat per position *k* of those planes, in increasing *k*, so the slot beats run
   plane by plane, lower, middle and upper page, slot 0 to 3. A data slot takes its data from a buffer
   handle and carries the LBA and the sequence number of the map change that mapped it. A relocation
   whose compare-and-swap failed still takes its slot, with ``oob_lba`` 0xFFFF_FFFF. Summary, checkpoint
   and root slots come from DRAM and padding slots have no data. The channel controller reads a handle or
   a DRAM slot at any time between the slot beat and the program status, so the block leaves that buffer
   and that 4 KiB of DRAM unchanged until the status has transferred. Checkpoint slots are the one
   exception. They are copied from live DRAM regions, and any mixture of older and newer 16-byte words is
   allowed.

Erase
   An erase erases ``block`` on every plane in ``planes``.

Die status port
---------------

.. list-table::
   :header-rows: 1
   :widths: 22 8 12 58

   * - Port
     - Dir
     - Width
     - Description
   * - ``i_status_valid``
     - in
     - 1
     - Status valid
   * - ``o_status_ready``
     - out
     - 1
     - Status taken
   * - ``i_status``
     - in
     - 120
     - ``die_status_t``

.. list-table:: ``die_status_t``
   :header-rows: 1
   :widths: 16 12 72

   * - Field
     - Bits
     - Meaning
   * - ``ctx.unit``
     - 119:117
     - Copied from the command
   * - ``ctx.index``
     - 116:104
     - Copied from the command
   * - ``die``
     - 103:98
     - Die of the command
   * - ``result``
     - 97:95
     - 0 ``OK``, 1 ``PROGRAM_FAIL``, 2 ``ERASE_FAIL``, 3 ``UNCORRECTABLE``, 4 ``ERASED`` (``die_result_e``)
   * - ``slot``
     - 94:93
     - Read: the slot reported. Otherwise 0.
   * - ``last``
     - 92
     - Last status of the command
   * - ``failed_planes``
     - 91:88
     - Program or erase failure: the failing planes. Otherwise 0.
   * - ``corrected``
     - 87:80
     - Read ``OK``: corrected bits in the slot's codeword, 0 to 255. Otherwise 0.
   * - ``handle``
     - 79:64
     - Read ``OK`` without ``to_dram``: the buffer holding the slot. Otherwise 0.
   * - ``oob_lba``
     - 63:32
     - Read ``OK``: the slot's out-of-band LBA. Otherwise 0.
   * - ``oob_seq``
     - 31:0
     - Read ``OK``: the slot's out-of-band sequence number. Otherwise 0.

A read gives one status per slot in its mask, in increasing slot order, with ``last`` set on the highest
slot. The result is ``OK``, ``UNCORRECTABLE`` or ``ERASED``. A program gives one status with ``last`` set,
``OK`` or ``PROGRAM_FAIL``. An erase gives one status with ``last`` set, ``OK`` or ``ERASE_FAIL``. Statuses
of different commands may interleave in any order, also for one die. A program is confirmed when its
status transfers.

The block routes a status by ``ctx.unit`` and the owning unit interprets ``ctx.index``. The channel
controller returns both unchanged and does not interpret them.

.. list-table::
   :header-rows: 1
   :widths: 12 30 58

   * - Unit
     - Owner
     - Commands
   * - 0
     - Command front end
     - Host reads
   * - 1
     - Write allocator
     - Stream programs and erases of stream superblocks
   * - 2
     - GC engine
     - Victim and refresh page reads, summary reads after an uncorrectable victim read
   * - 3
     - Health manager
     - Summary reads into DRAM after an uncorrectable or erased victim read
   * - 4
     - Checkpoint
     - Checkpoint programs and erases, root programs and root superblock erases, including the roots
       of format and mount
   * - 5
     - Mount sequencer
     - Root probes, checkpoint reads, summary and tail reads, mount pad programs

Channel controller behaviour
----------------------------

The channel controller keeps a command queue per die and makes no promise about its depth. It takes a
beat for die *d* whenever ``i_die_ready[d]`` is high and may drop the bit in any cycle. Commands for one
die start in arrival order, with one exception: a priority read goes ahead of every queued non-priority
command for its die. If a program or an erase is running on that die, the priority read suspends it after
the suspend latency, the priority reads queued for that die run, and the suspended operation then resumes
with its remaining time. Non-priority reads wait for a running program or erase. Reads on different planes
of one die overlap, reads on one plane run one after another, and a program or erase starts only when no
read is running on the die.

``i_die_idle[d]`` is high when die *d* has nothing queued, no partial command, nothing running and no
status waiting to be sent.

When the block is reset, the channel controllers are reset with it. They drop every partial and queued
command and send no status for them. An operation already running on a die runs to the end on the media,
its status is discarded, and the die reports idle once it has finished. A suspended program or erase
counts as running. No status is presented while ``i_rst_n`` is low, and none is presented after reset
for a command issued before it.

NAND model
==========

The testbench NAND model stores, per slot, the 4 KiB data tag and the out-of-band LBA and sequence number
of the program slot beat. Its timings are testbench parameters. The full-size performance runs use the
nominal figures, and the functional tests at reduced geometry use the scaled cycle counts.

.. list-table::
   :header-rows: 1
   :widths: 40 16 22 22

   * - Operation
     - Nominal
     - Nominal cycles at 3.0 ns
     - Scaled cycles
   * - Page read (array time, per plane)
     - 50 us
     - 16,667
     - 100
   * - One-shot program of one die word line
     - 1.5 ms
     - 500,000
     - 1,500
   * - Erase
     - 3.5 ms
     - 1,166,667
     - 3,500
   * - Suspend latency of a program or erase
     - 20 us
     - 6,667
     - 20
   * - Channel transfer of one 4 KiB slot (1.6 GB/s)
     - 2.56 us
     - 854
     - 8

There are 16 channels and die *d* uses channel *d* mod 16. A channel moves one slot at a time, and dies
that share it take turns slot by slot. A read occupies its plane for the array time and then moves each
selected slot over the channel. Reads on different planes of one die overlap, and reads on one plane
serialize. A program moves all its slots over the channel and then keeps the whole die busy for the
program time. An erase keeps the die busy for the erase time. Time spent suspended does not count toward
the program or erase time.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Case
     - Model behaviour
   * - Read of a slot programmed since the block's last erase
     - ``OK`` with the stored data and out-of-band bytes, and a drawn ``corrected`` count (0 unless injected)
   * - Read of a slot not programmed since erase
     - ``ERASED``, no buffer, out-of-band fields 0
   * - Factory bad block (listed in the bad-block table that firmware loads)
     - Every program and erase fails on that plane. Every read gives ``ERASED``.
   * - Injected program failure
     - ``PROGRAM_FAIL`` with the failing planes in ``failed_planes``. The pages of those planes at that word
       line read ``UNCORRECTABLE`` until the block is erased. The other planes are programmed normally.
   * - Injected erase failure
     - ``ERASE_FAIL`` with the failing planes. Every page of those blocks reads ``UNCORRECTABLE`` until a
       later erase succeeds.
   * - Injected uncorrectable read
     - ``UNCORRECTABLE`` for one slot read. An injection is either transient (that read only) or sticky
       (every read of the slot until its block is erased).
   * - Injected corrected-bit count
     - Any ``corrected`` value from 0 to 255 on an ``OK`` slot

At a power cut every program whose status has not transferred to the block is lost. A program that had not
started leaves its word line erased. For a program that started (its data transfer or its array time had
begun), each page of the word line on each plane independently reads good, ``UNCORRECTABLE`` or
``ERASED``, drawn once at the cut. A good page holds the new data and out-of-band bytes of its four slots.
An erase whose status has not transferred leaves each page of its blocks independently ``ERASED`` or
``UNCORRECTABLE``. Pages of other word lines keep their contents. DRAM contents, the buffers and every
queue are lost, and the testbench starts the block from reset with a cleared DRAM.

DRAM port
=========

The DRAM port is an AXI4 master with 128-bit data, 34-bit addresses and 6-bit IDs. Only the signals below
exist. The testbench shell ties the other AXI signals of its memory model to their defaults.

.. list-table::
   :header-rows: 1
   :widths: 46 8 46

   * - Ports
     - Dir
     - Notes
   * - ``o_axi_awid`` [5:0], ``o_axi_awaddr`` [33:0], ``o_axi_awlen`` [7:0], ``o_axi_awsize`` [2:0],
       ``o_axi_awburst`` [1:0], ``o_axi_awvalid``
     - out
     - Write address
   * - ``i_axi_awready``
     - in
     -
   * - ``o_axi_wdata`` [127:0], ``o_axi_wstrb`` [15:0], ``o_axi_wlast``, ``o_axi_wvalid``
     - out
     - Write data
   * - ``i_axi_wready``
     - in
     -
   * - ``i_axi_bid`` [5:0], ``i_axi_bresp`` [1:0], ``i_axi_bvalid``
     - in
     - Write response
   * - ``o_axi_bready``
     - out
     -
   * - ``o_axi_arid`` [5:0], ``o_axi_araddr`` [33:0], ``o_axi_arlen`` [7:0], ``o_axi_arsize`` [2:0],
       ``o_axi_arburst`` [1:0], ``o_axi_arvalid``
     - out
     - Read address
   * - ``i_axi_arready``
     - in
     -
   * - ``i_axi_rid`` [5:0], ``i_axi_rdata`` [127:0], ``i_axi_rresp`` [1:0], ``i_axi_rlast``,
       ``i_axi_rvalid``
     - in
     - Read data
   * - ``o_axi_rready``
     - out
     -

Every burst is INCR with 16-byte beats (size 4), starts on a 16-byte boundary, has at most 256 beats and
does not cross a 4 KiB boundary. Every write beat has all 16 strobes set, so the bitmap and the read counts
are updated by read-modify-write of whole 16-byte words. Map cache lines move as aligned four-beat bursts.
The block may present write data before its address and may have several transactions outstanding on one
ID, relying on AXI ordering within an ID.

.. list-table:: AXI ID
   :header-rows: 1
   :widths: 22 78

   * - ID
     - User
   * - ``0_xxxxx``
     - Map cache, bits 4:0 are the MSHR (fills) or write-back slot (write-backs). ``o_axi_rready`` may be
       low for a beat of any ID, the map cache's included.
   * - ``1_000_xx``
     - Valid tracker (bitmap)
   * - ``1_001_xx``
     - Journal (staging, sort area)
   * - ``1_010_xx``
     - Health manager (bad-block updates on ``1_010_00``, read counts on ``1_010_01``, member masks and
       summary reads on ``1_010_10``)
   * - ``1_011_xx``
     - Checkpoint (drain, superblock table)
   * - ``1_100_xx``
     - Mount sequencer
   * - ``1_101_xx``
     - GC engine (victim bitmap and member mask on ``1_101_00``, summary lookups)
   * - ``1_110_xx``
     - Write allocator (member masks from the bad-block table)

A response of ``SLVERR`` or ``DECERR`` is an error, and both are treated alike. A map cache fill with an
error poisons the four entries of the failing beat, marks the line dirty so that the poison reaches DRAM,
returns poisoned results to the waiting operations, and raises ``DRAM_ERROR``. A map cache write-back with
an error is retried once. A second error raises ``DRAM_ERROR`` and fails any checkpoint in progress, and
the block keeps the line's data. It writes every kept line again once in every 1,024 cycles, the first time
at most 1,024 cycles after the error response that made it kept, or later while the write channel is busy
with other bursts. A checkpoint drain also writes kept lines again when it starts. Each of these writes is
a single attempt. An ``OKAY`` response ends the keeping of that line, and an error response raises
``DRAM_ERROR`` again. A miss on a kept line that is not being written takes the line back into the cache
without reading DRAM. Error handling for the other clients is given in the design specification. Every
error response is counted in ``ERR_DRAM_READ`` (each failing read beat) or ``ERR_DRAM_WRITE``, and
raises ``DRAM_ERROR``. ``ERR_DRAM_ADDR`` and ``ERR_DRAM_INFO`` hold the ID and the start address of
the burst of the last error response. When a read and a write error reach their clients in the same
cycle, both are counted and the write's details are kept.

DRAM layout
-----------

Each region starts at a 4 KiB-aligned base held in a layout register (address bits 33:12). Firmware places
the regions so that they do not overlap and sets the registers while the block is unmounted and idle.

.. list-table::
   :header-rows: 1
   :widths: 17 17 24 20 22

   * - Region
     - Base register
     - Size as a formula
     - Size at full size
     - Content
   * - Map
     - ``MAP_BASE``
     - 4 x ``NUM_LBAS`` bytes, rounded up to 4 KiB
     - 7,500,001,280 bytes
     - Entry of LBA *n* at base + 4\ *n*
   * - Valid bitmap
     - ``BITMAP_BASE``
     - ``NUM_SBS`` x 256 KiB
     - 256 MiB
     - One bit per slot
   * - Bad-block table
     - ``BAD_BLOCK_BASE``
     - ``NUM_SBS`` x 32 bytes, rounded up to 4 KiB
     - 32 KiB
     - One bit per block, 1 = bad
   * - Read counts
     - ``READ_COUNT_BASE``
     - ``NUM_SBS`` x 512 bytes, rounded up to 4 KiB
     - 512 KiB
     - 16 bits per block
   * - Journal staging
     - ``JOURNAL_BASE``
     - ``NUM_DIES`` x ``NUM_PLANES`` x 288 KiB
     - 72 MiB
     - Summary slots per stream and die word line
   * - Mount sort area
     - ``SORT_BASE``
     - ``SORT_SIZE`` x 4 KiB
     - set by firmware
     - 256 records per 4 KiB
   * - Scratch
     - ``SCRATCH_BASE``
     - 2 MiB
     - 2 MiB
     - Superblock table, root staging, mount and GC summary reads

Bitmap
   The bit of slot {die, plane, block, page, slot} has index *i* = {block, page, die, plane, slot}
   (31 bits). It is bit *i* mod 128 of the 16-byte word at ``BITMAP_BASE`` + 16 x (*i* div 128), so the
   2^21 bits of one superblock are contiguous. A set bit means the slot holds the current copy of a mapped
   LBA, or is an orphan left by a poisoned entry.

Bad-block table and read counts
   Block *b* of plane *p* on die *d* has index *j* = *b* x 256 + *d* x 4 + *p*. Its bad bit is bit *j* mod
   128 of the word at ``BAD_BLOCK_BASE`` + 16 x (*j* div 128), so the 256 bits of superblock *b* form two
   words. Its read count is the 16-bit number at ``READ_COUNT_BASE`` + 2\ *j*, which saturates at 65,535
   and restarts at 0 when the block is erased. Bits and counts of dies and planes beyond the parameters
   are 0.

Journal staging
   Holds the summary slots of every die word line that a stream is assembling or that waits for its
   program, up to two die word lines of 12 x ``NUM_PLANES`` slots per stream and die. The placement within
   the region is the block's own. Summary slot beats point into this region.

Mount sort area
   During mount a record with sequence number *s* is placed at ``SORT_BASE`` + 16 x (*s* - S0). The area
   holds ``SORT_SIZE`` x 256 records, and the block keeps the span from the last committed S0 to the
   newest sequence number below that. The block does not rely on the contents of the area before a mount
   starts.

Scratch
   The superblock table is at offset 0, 8 bytes per superblock (``NUM_SBS`` x 8 bytes). The 64-bit word of
   superblock *b* at ``SCRATCH_BASE`` + 8\ *b* holds ``sb_info_t`` in bits 41:0 (``count`` [41:20],
   ``state`` [19:17], ``is_protected`` [16], ``generation`` [15:8], ``close_epoch`` [7:0]) and 0 in bits
   63:42. Mount takes the counts and the ``QUARANTINE`` and ``COLLECTING`` states from it and
   rebuilds the rest (design specification, Rebuild). The last four 4 KiB pages of the region are
   working pages (``SCRATCH_*`` in ``dcf_pkg``): mount's root reads at
   offset 0x1F_C000, mount's summary reads at 0x1F_D000, the root being programmed at 0x1F_E000 and
   the health manager's summary reads at 0x1F_F000. The page at offset 0x1F_7000 holds the list of
   failed mount pads (design specification, Resume). The remainder of the region is the block's own.

Before it sets ``FORMAT``, firmware writes the factory bad blocks into the bad-block table. Format clears
the map entries of LBAs 0 to ``NUM_LBAS`` - 1, the bitmap words that hold slots of the configured dies,
planes and word lines, and the read counts, then clears the on-chip counts and superblock state. Firmware
whose DRAM already reads as zero (for example after the DRAM controller's own initialization) sets
``PRECLEARED`` in the same write as ``FORMAT``, and format then skips the DRAM clearing, which takes about
1.5 s at full size. Before it sets ``FORMAT``, firmware also writes zero to the first 16 bytes of the
failed-pad list at offset 0x1F_7000 of the scratch region, because a list left by a mount before the
format would otherwise match the new checkpoint. Mount loads every region it needs from the
checkpoint and relies on no other DRAM content than that list, whose entries are taken only when they
name the S0 of the checkpoint being mounted.

Records and summaries
=====================

Every change to a map entry produces one 16-byte record that carries its sequence number (design
specification, Map operations). The first sequence number after format is 1. Bit 95 tells a map record
(0) from a control record (1).

.. list-table:: Map record (``map_record_t``)
   :header-rows: 1
   :widths: 16 12 72

   * - Field
     - Bits
     - Meaning
   * - ``seq``
     - 127:96
     - Sequence number of the change
   * - ``control``
     - 95
     - 0
   * - ``lba``
     - 94:64
     - LBA
   * - ``previous``
     - 63:32
     - Entry before the change
   * - ``desired``
     - 31:0
     - Entry after the change

The kind is implied by ``desired``: 0 is a trim, a set poison bit is a poisoning, and anything else sets a
slot (host update, compare-and-swap, re-drive or replay).

.. list-table:: Control record (``control_record_t``)
   :header-rows: 1
   :widths: 16 12 72

   * - Field
     - Bits
     - Meaning
   * - ``seq``
     - 127:96
     - Newest map sequence number at staging, for diagnosis. Ignored by mount.
   * - ``control``
     - 95
     - 1
   * - ``kind``
     - 94:91
     - 1 ``OPEN``, 2 ``RETIRE``, 3 ``MOUNT_PAD`` (``control_kind_e``)
   * - ``stream``
     - 90:89
     - ``OPEN``: the stream, 0 hot, 1 cold, 2 GC. Otherwise 0.
   * - ``sb``
     - 88:79
     - ``OPEN``: the successor superblock. ``RETIRE``: the block retired.
   * - ``chunk``
     - 78:77
     - ``OPEN``: which quarter of the member mask, 0 to 3. Otherwise 0.
   * - ``die``
     - 76:71
     - ``RETIRE``: die of the retired block. Otherwise 0.
   * - ``plane``
     - 70:69
     - ``RETIRE``: plane of the retired block. Otherwise 0.
   * - ``reserved``
     - 68:64
     - 0
   * - ``payload``
     - 63:0
     - ``OPEN``: member mask bits 64 x ``chunk`` + 63 down to 64 x ``chunk``. Otherwise 0.

A member mask has 256 bits, and bit *d* x 4 + *p* is set when the block of plane *p* on die *d* is a good
member of the superblock. One ``OPEN`` chunk covers 16 dies, and a successor's mask takes four ``OPEN``
records. A ``RETIRE`` record is journaled whenever a block is retired after a program or erase failure.
The mount pad of a die is carried by the summary header flags, and the block writes no record of kind
``MOUNT_PAD``. Mount ignores control records of kind 0 and 4 to 15.

Control records take no sequence number and are acted on during the mount scan. Which die word line holds
each record is given in the design specification (Opening and closing, Record routing).

Summary slot
------------

A summary slot is 4 KiB. Entry 0 is a header and entries 1 to 255 are records. The records in a summary
are in staging order, and only the first ``records`` of them are meaningful. Summary slot number *i* of a
die word line (``summary_index`` = *i*) sits at the *i*-th highest good position *k*, so summary 0 is
always at the highest good position.

.. list-table:: Summary header (``summary_header_t``)
   :header-rows: 1
   :widths: 20 12 68

   * - Field
     - Bits
     - Meaning
   * - ``magic``
     - 127:112
     - 0xD5F1 (``SUMMARY_MAGIC``)
   * - ``stream``
     - 111:110
     - Stream that wrote the die word line
   * - ``mount_pad``
     - 109
     - Die word line programmed by mount when the stream resumed
   * - ``previous_dropped``
     - 108
     - Mount pad only. The previous word line of this die was dropped by the tail check, and a later
       mount must drop it too.
   * - ``sb``
     - 107:98
     - Superblock
   * - ``wl``
     - 97:88
     - Word line
   * - ``die``
     - 87:82
     - Die
   * - ``records``
     - 81:74
     - Records in this summary slot, 0 to 255
   * - ``summary_index``
     - 73:68
     - Index of this summary slot within the die word line
   * - ``summaries``
     - 67:62
     - Summary slots in the die word line, 1 to 48
   * - ``first_seq``
     - 61:30
     - ``seq`` of entry 1, or 0 when ``records`` is 0
   * - ``reserved``
     - 29:0
     - 0

When a record is durable is given in the design specification (Durable sequence).

Checkpoint and root
===================

A checkpoint copies DRAM regions into superblocks taken from the free pool and is committed by a root in
root superblock 0 or 1. Roots are appended one per die word line in stream order (word line 0 on dies 0 to
``NUM_DIES`` - 1, then word line 1, and so on), skipping the dies excluded from that root superblock. A
root program sets only plane 0 in ``planes``. Position *k* = 0 (plane 0, lower page, slot 0) holds the
root from DRAM and positions 1 to 11 are padding. When a root superblock is full, the other one is erased
and used. Mount probes a word line by reading slot 0 of the lower page of plane 0 on every die that is not
excluded. Which dies are excluded and how mount finds the newest root are given in the design
specification (Roots, Root search).

Root slot
---------

The root is 4 KiB of 16-byte entries. Entries not listed are 0.

.. list-table:: Root header (entry 0)
   :header-rows: 1
   :widths: 18 12 70

   * - Field
     - Bits
     - Meaning
   * - ``magic``
     - 127:112
     - 0xD5F2
   * - ``root_seq``
     - 111:80
     - Root sequence, 1 for the root written by format, then one higher for every root
   * - ``s0``
     - 79:48
     - Checkpoint S0. Every change with a lower sequence number is in the checkpoint image.
   * - ``dies``
     - 47:41
     - ``NUM_DIES``
   * - ``planes``
     - 40:38
     - ``NUM_PLANES``
   * - ``sbs``
     - 37:27
     - ``NUM_SBS``
   * - ``wls``
     - 26:17
     - ``NUM_WLS``
   * - ``checkpoint_sbs``
     - 16:14
     - Checkpoint superblocks in use, 1 to 4
   * - ``fresh``
     - 13
     - The image has no map and bitmap parts, which are all zero (the checkpoint made by format)
   * - ``reserved``
     - 12:0
     - 0

Positions take three entries each: a position entry and then the 256-bit member mask, bits 127:0 in the
second entry and bits 255:128 in the third.

.. list-table:: Position entry
   :header-rows: 1
   :widths: 18 12 70

   * - Field
     - Bits
     - Meaning
   * - ``sb``
     - 127:118
     - Superblock
   * - ``wl``
     - 117:108
     - Word line
   * - ``die``
     - 107:102
     - Die
   * - ``valid``
     - 101
     - Position in use
   * - ``reserved``
     - 100:0
     - 0

.. list-table:: Root entries
   :header-rows: 1
   :widths: 20 80

   * - Entries
     - Content
   * - 0
     - Root header
   * - 1 to 12
     - Checkpoint superblocks 0 to 3 in image order (``wl`` and ``die`` 0, mask = members when written)
   * - 13 to 21
     - Stream positions of hot, cold and GC: the stream's superblock at S0 and its oldest die word line
       (``wl``, ``die``) not yet confirmed at S0, with the superblock's member mask at its open
   * - 22 to 93
     - Resume positions, 8 per stream. Position *j* of stream *s* starts at entry 22 + 3 x (8\ *s* + *j*).
       Each names a fresh superblock where the stream continued after a mount, at word line 0, in mount
       order.
   * - 94
     - Exclusion mask of the root superblock that holds this root: bit *d* of bits 63:0 is set when die *d*
       is excluded. Bits 127:64 are 0.

A root written by a checkpoint has no resume positions. What a root written at the end of a mount holds
is given in the design specification (Resume).

Checkpoint image
----------------

The image is a sequence of parts laid end to end by slot, so one page can hold the end of one part and
the start of the next. Only the unused slots of the image's last page are padding. Slot *j* of a part is
copied from the part's DRAM address + 4096 x *j*.

.. list-table::
   :header-rows: 1
   :widths: 26 30 22 22

   * - Part, in image order
     - DRAM source
     - Slots
     - Slots at full size
   * - Map (absent when ``fresh``)
     - ``MAP_BASE``
     - ceil(``NUM_LBAS`` / 1024)
     - 1,831,055
   * - Bitmap of superblock *b*, for *b* = 0 to ``NUM_SBS`` - 1 (absent when ``fresh``)
     - ``BITMAP_BASE`` + *b* x 256 KiB
     - ceil(3 x ``NUM_WLS`` / 32)
     - 64 each, 65,536 in all
   * - Bad-block table
     - ``BAD_BLOCK_BASE``
     - ceil(``NUM_SBS`` / 128)
     - 8
   * - Read counts
     - ``READ_COUNT_BASE``
     - ceil(``NUM_SBS`` / 8)
     - 128
   * - Superblock table
     - ``SCRATCH_BASE``
     - ceil(``NUM_SBS`` / 512)
     - 2

The full-size image is 1,896,729 slots in 474,183 pages, which fits one superblock (523,776 pages with
no bad blocks). Pages are laid over the checkpoint superblocks in list order, within a superblock by die
word line in stream order, and within a die word line over the good planes of the recorded member mask in
increasing *k*, so page by page in the order plane, then lower, middle and upper page. Checkpoint
superblocks hold no summaries. Die word lines past the end of the image are not programmed. A checkpoint
that would need a fifth superblock, or that meets a program or erase failure, is abandoned without a root
and raises ``CHECKPOINT_FAIL``.

Mount reads the image page by page with ``to_dram`` set. A page that holds slots of more than one part is
read once per part, each read selecting that part's slots, so that every slot lands at its own DRAM
address.

Registers
=========

The APB4 slave decodes a 4 KiB space of 32-bit registers at offsets that are multiples of 4. Every access
completes with zero wait states, so ``o_apb_pready`` is high in every access phase outside reset. An
access to an offset not in the table, or with ``i_apb_paddr[1:0]`` not 0, completes with
``o_apb_pslverr`` high, reads 0 and writes nothing. A write to an RO register is ignored without an error.
For RW registers only the byte lanes set in ``i_apb_pstrb`` are written, and W1C and W1S bits act only in
enabled lanes. ``i_apb_pprot`` is ignored. Reading does not change a register.

.. list-table::
   :header-rows: 1
   :widths: 9 24 8 14 45

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ``ID``
     - RO
     - 0x4443_4601
     - [31:0] identification ("DCF", version 1)
   * - 0x004
     - ``GEOMETRY``
     - RO
     - parameters
     - [26:16] ``NUM_SBS``, [10:8] ``NUM_PLANES``, [6:0] ``NUM_DIES``
   * - 0x008
     - ``WORD_LINES``
     - RO
     - ``NUM_WLS``
     - [9:0] ``NUM_WLS``
   * - 0x00C
     - ``LBAS``
     - RO
     - ``NUM_LBAS``
     - [31:0] ``NUM_LBAS``
   * - 0x010
     - ``CONTROL``
     - W1S
     - 0
     - [3] ``PRECLEARED``, [2] ``CHECKPOINT``, [1] ``MOUNT``, [0] ``FORMAT``
   * - 0x014
     - ``STATUS``
     - RO
     - 0x0000_0100
     - [9] ``ROOT_SB``, [8] ``DIES_IDLE``, [7] ``GC_ACTIVE``, [6] ``THROTTLED``, [5] ``STOPPED``,
       [4] ``CHECKPOINT_PENDING``, [3] ``CHECKPOINTING``, [2] ``MOUNTING``, [1] ``FORMATTING``,
       [0] ``MOUNTED``
   * - 0x018
     - ``FREE_POOL``
     - RO
     - 0
     - [10:0] superblocks in the free pool
   * - 0x01C
     - ``STREAM_HOT``
     - RO
     - 0
     - [31] open, [19:10] next word line, [9:0] superblock
   * - 0x020
     - ``STREAM_COLD``
     - RO
     - 0
     - as ``STREAM_HOT``
   * - 0x024
     - ``STREAM_GC``
     - RO
     - 0
     - as ``STREAM_HOT``
   * - 0x028
     - ``CHECKPOINT_SEQ``
     - RO
     - 0
     - [31:0] S0 of the last committed checkpoint
   * - 0x02C
     - ``ROOT_SEQ``
     - RO
     - 0
     - [31:0] root sequence of the last committed root
   * - 0x030
     - ``NEXT_SEQ``
     - RO
     - 0
     - [31:0] sequence number the next map change will take
   * - 0x034
     - ``QUARANTINED``
     - RO
     - 0
     - [10:0] quarantined superblocks
   * - 0x038
     - ``FATAL_CAUSE``
     - RO
     - 0
     - [3:0] cause of ``STOPPED`` or of the last mount failure
   * - 0x03C
     - ``SB_SELECT``
     - RW
     - 0
     - [9:0] superblock shown in ``SB_INFO``. Writing it starts a read of that superblock.
   * - 0x040
     - ``MAP_BASE``
     - RW
     - 0
     - [21:0] address bits 33:12
   * - 0x044
     - ``BITMAP_BASE``
     - RW
     - 0
     - [21:0] address bits 33:12
   * - 0x048
     - ``BAD_BLOCK_BASE``
     - RW
     - 0
     - [21:0] address bits 33:12
   * - 0x04C
     - ``READ_COUNT_BASE``
     - RW
     - 0
     - [21:0] address bits 33:12
   * - 0x050
     - ``JOURNAL_BASE``
     - RW
     - 0
     - [21:0] address bits 33:12
   * - 0x054
     - ``SORT_BASE``
     - RW
     - 0
     - [21:0] address bits 33:12
   * - 0x058
     - ``SORT_SIZE``
     - RW
     - 0
     - [21:0] sort area size in 4 KiB units
   * - 0x05C
     - ``SCRATCH_BASE``
     - RW
     - 0
     - [21:0] address bits 33:12
   * - 0x060
     - ``SB_INFO``
     - RO
     - 0
     - [31] ``BUSY``, [27] protected, [26:24] state (``sb_state_e``), [21:0] valid count
   * - 0x080
     - ``GC_START``
     - RW
     - 8
     - [10:0] GC runs while the free pool is at or below this
   * - 0x084
     - ``GC_STOP``
     - RW
     - 12
     - [10:0] GC stops once the free pool reaches this
   * - 0x088
     - ``RESERVE``
     - RW
     - 2
     - [10:0] superblocks kept for the GC stream, at least 2
   * - 0x08C
     - ``ERASE_GATE_TIMEOUT``
     - RW
     - 333,333
     - [31:0] cycles a gated superblock waits before the journal runs a barrier
   * - 0x090
     - ``READ_DISTURB``
     - RW
     - 50,000
     - [15:0] block read count that queues a refresh
   * - 0x094
     - ``CORRECTED_LIMIT``
     - RW
     - 96
     - [7:0] ``corrected`` value above which a refresh is queued
   * - 0x098
     - ``EPOCH_CLOSES``
     - RW
     - 16
     - [15:0] superblock closes per victim-selection epoch, at least 1
   * - 0x09C
     - ``CHECKPOINT_OPENS``
     - RW
     - 64
     - [15:0] superblock opens between checkpoints, 0 disables the trigger
   * - 0x0A0
     - ``SEQ_SPAN_MARK``
     - RW
     - 0x0010_0000
     - [31:0] span since the last committed S0 that starts a checkpoint
   * - 0x100
     - ``ERR_DRAM_READ``
     - RO
     - 0
     - [31:0] read responses with an error
   * - 0x104
     - ``ERR_DRAM_WRITE``
     - RO
     - 0
     - [31:0] write responses with an error
   * - 0x108
     - ``ERR_ECC_CORRECTED``
     - RO
     - 0
     - [31:0] single-bit map cache errors corrected
   * - 0x10C
     - ``ERR_ECC_DOUBLE``
     - RO
     - 0
     - [31:0] double-bit map cache errors
   * - 0x110
     - ``ERR_PROGRAM_FAIL``
     - RO
     - 0
     - [31:0] program statuses ``PROGRAM_FAIL``
   * - 0x114
     - ``ERR_ERASE_FAIL``
     - RO
     - 0
     - [31:0] erase statuses ``ERASE_FAIL``
   * - 0x118
     - ``ERR_UNCORRECTABLE``
     - RO
     - 0
     - [31:0] read slot statuses ``UNCORRECTABLE``, all units
   * - 0x11C
     - ``ERR_SUMMARY_LOST``
     - RO
     - 0
     - [31:0] summaries skipped at mount as uncorrectable or not matching
   * - 0x120
     - ``ERR_DRAM_ADDR``
     - RO
     - 0
     - [31:0] address bits 31:0 of the last error response
   * - 0x124
     - ``ERR_DRAM_INFO``
     - RO
     - 0
     - [31] write, [13:8] ID, [1:0] upper address bits 33:32 of the last error response
   * - 0x128
     - ``ERR_MEDIA_PPA``
     - RO
     - 0
     - [30:0] PPA of the last media failure. For a program or erase failure the plane is the lowest
       failing plane, the slot is 0, and the page is 0 for an erase.
   * - 0x12C
     - ``ERR_MEDIA_INFO``
     - RO
     - 0
     - [6:4] unit, [2:0] result (``die_result_e``) of the last media failure
   * - 0x200
     - ``HOST_READS``
     - RO
     - 0
     - [31:0] read commands executed
   * - 0x204
     - ``HOST_WRITES``
     - RO
     - 0
     - [31:0] write commands executed
   * - 0x208
     - ``HOST_TRIMS``
     - RO
     - 0
     - [31:0] trim commands executed
   * - 0x20C
     - ``HOST_FLUSHES``
     - RO
     - 0
     - [31:0] flush commands executed
   * - 0x210
     - ``HOST_READ_BLOCKS``
     - RO
     - 0
     - [31:0] read results sent
   * - 0x214
     - ``HOST_WRITE_BLOCKS``
     - RO
     - 0
     - [31:0] write handles taken by writes
   * - 0x218
     - ``SLOTS_DATA``
     - RO
     - 0
     - [31:0] host stream slots programmed with a handle
   * - 0x21C
     - ``SLOTS_RELOCATION``
     - RO
     - 0
     - [31:0] GC stream slots programmed with a handle
   * - 0x220
     - ``SLOTS_PADDING``
     - RO
     - 0
     - [31:0] padding slots of stream programs
   * - 0x224
     - ``SLOTS_SUMMARY``
     - RO
     - 0
     - [31:0] summary slots of stream programs
   * - 0x228
     - ``SLOTS_CHECKPOINT``
     - RO
     - 0
     - [31:0] slots of checkpoint programs
   * - 0x22C
     - ``NAND_READS``
     - RO
     - 0
     - [31:0] read commands sent
   * - 0x230
     - ``NAND_PROGRAMS``
     - RO
     - 0
     - [31:0] program commands sent
   * - 0x234
     - ``NAND_ERASES``
     - RO
     - 0
     - [31:0] erase commands sent
   * - 0x238
     - ``RELOCATIONS``
     - RO
     - 0
     - [31:0] successful GC compare-and-swaps
   * - 0x23C
     - ``CAS_FAILED``
     - RO
     - 0
     - [31:0] failed compare-and-swaps, all clients
   * - 0x240
     - ``POISONED``
     - RO
     - 0
     - [31:0] map changes to a poisoned entry
   * - 0x244
     - ``MAP_HITS``
     - RO
     - 0
     - [31:0] map operations that found their line present
   * - 0x248
     - ``MAP_MISSES``
     - RO
     - 0
     - [31:0] map operations that did not
   * - 0x300
     - ``INT_STATUS``
     - W1C
     - 0
     - one bit per event, see below
   * - 0x304
     - ``INT_ENABLE``
     - RW
     - 0
     - same bits as ``INT_STATUS``
   * - 0x308
     - ``INT_SET``
     - W1S
     - 0
     - writing 1 sets the ``INT_STATUS`` bit, reads 0

Bits not named read as 0 and ignore writes. Every other offset up to 0xFFC is unmapped.

The C header ``include/dcf_regs.h`` gives firmware the offset, access type, reset value and field masks
of every register in this table and the ``INT_STATUS`` bits. It is generated from this table by
``make header`` (``scripts/gen_regs_header.py``), so the table stays the only description. A register
whose reset is given as the parameters has no reset macro and resets to the parameters in its named
fields.

Control and status
------------------

Writing 1 to a ``CONTROL`` bit requests the operation, and the bit reads as 1 while the operation is
pending or running. ``FORMAT`` and ``MOUNT`` are accepted only while the block is unmounted and no format
or mount is running, and at most one of them may be set by one write. ``CHECKPOINT`` is accepted only
while the block is mounted, and a request during a running checkpoint is held as one pending request. A
request that is not accepted changes nothing and raises ``COMMAND_ERROR``. A request written while the
block is still clearing its tables after reset waits for the clearing to finish.

Format starts a new drive from the bad-block table and the cleared regions in DRAM. It erases both root
superblocks, writes a checkpoint with ``fresh`` set, commits the first root (root sequence 1, S0 = 1) and
reports mounted. The steps are given in the design specification (Format). Mount finds the newest root,
loads its checkpoint into DRAM, scans and replays the streams, resumes them and commits a root, and only
then sets ``MOUNTED``. Both end with ``MOUNT_DONE``, or
with ``MOUNT_FAIL`` and ``FATAL_CAUSE`` when they cannot finish, in which case the block stays unmounted.
After ``FATAL_CAUSE`` 2 a stream's request for a superblock can still wait, so firmware resets
the block before it writes ``FORMAT`` or ``MOUNT`` again.

.. list-table:: ``STATUS``
   :header-rows: 1
   :widths: 8 24 68

   * - Bit
     - Name
     - Meaning
   * - 0
     - ``MOUNTED``
     - Host commands execute
   * - 1
     - ``FORMATTING``
     - Format running
   * - 2
     - ``MOUNTING``
     - Mount running
   * - 3
     - ``CHECKPOINTING``
     - Checkpoint running
   * - 4
     - ``CHECKPOINT_PENDING``
     - A checkpoint request waits
   * - 5
     - ``STOPPED``
     - A stream stopped on a fatal condition, see ``FATAL_CAUSE``
   * - 6
     - ``THROTTLED``
     - Map changes held by the span throttle (see Thresholds)
   * - 7
     - ``GC_ACTIVE``
     - GC or refresh is collecting a victim
   * - 8
     - ``DIES_IDLE``
     - Every ``i_die_idle`` bit below ``NUM_DIES`` is high
   * - 9
     - ``ROOT_SB``
     - Root superblock that takes the next root

``STREAM_HOT``, ``STREAM_COLD`` and ``STREAM_GC`` show where each stream writes. The superblock is the
stream's current one, and the next word line is the word line of the die word line that the stream
fills now or starts next. When the stream seals a die word line, full or padded, it moves on to the next
good die of that word line, and after the last good die to the first good die of the next word line. After
the last word line the register keeps its value until the stream takes its successor. It reads 0 while
``open`` is 0.

.. list-table:: ``FATAL_CAUSE``
   :header-rows: 1
   :widths: 10 90

   * - Value
     - Cause
   * - 0
     - None
   * - 1
     - A stream had no die word line left for its ``OPEN`` records, or mount found no place to resume
       a stream
   * - 2
     - Before ``MOUNTED``, a stream or the checkpoint of format or mount found no superblock it may take
   * - 3
     - Mount found no readable root
   * - 4
     - The newest root was written with other parameters
   * - 5
     - The checkpoint named by the newest root could not be read
   * - 6
     - Format could not write a root, or mount could not write its root or the checkpoint in its
       place, or met a DRAM error in its resume step
   * - 7
     - Format met a DRAM error response while clearing or reading the bad-block table
   * - 8
     - Mount read two map records with one sequence number

A stopped stream takes no further slot until reset. Its writes, and any write accepted after the
stop, may then stay in flight until reset, because the host streams share one path into the write
allocator. Reads still complete. A flush may stay in flight until reset as well, because records
numbered before it can wait for the stopped stream. Firmware is expected to reset the block and
mount it again, and mount resumes the stream as after a cut.

Superblock state
----------------

Firmware and the testbench read the state of one superblock at a time. Writing ``SB_SELECT``
starts a read of that superblock from the valid tracker, and ``SB_INFO`` holds the answer. While the
read is under way ``BUSY`` (bit 31) reads 1 and the other fields keep the previous answer, so a
reader polls ``SB_INFO`` until ``BUSY`` is 0. The read takes a few cycles, and ``SB_INFO`` is a
snapshot taken after the write, so ``SB_SELECT`` is written again for a fresh value. A write of a
number at or above ``NUM_SBS`` reads ``SB_INFO`` as 0 at once and issues no read, and a newer
write makes the answer of an older one stale, so ``SB_INFO`` always belongs to the last write.
After a reset every superblock reads as free with a count of 0 until format or mount writes it,
and the first answer can take up to ``NUM_SBS`` cycles after reset.
Both registers read 0 after reset. Every access still completes with no wait state.

.. list-table:: ``SB_INFO`` state
   :header-rows: 1
   :widths: 10 90

   * - Value
     - State
   * - 0
     - ``FREE``
   * - 1
     - ``OPEN``
   * - 2
     - ``CLOSED``
   * - 3
     - ``COLLECTING``
   * - 4
     - ``GATED``
   * - 5
     - ``CHECKPOINT``
   * - 6
     - ``ROOT``
   * - 7
     - ``QUARANTINE``

Thresholds
----------

Firmware keeps 2 <= ``RESERVE``, ``RESERVE`` + 2 <= ``GC_START`` < ``GC_STOP`` <= ``NUM_SBS`` - 2,
``EPOCH_CLOSES`` >= 1, and ``SEQ_SPAN_MARK`` below the throttle span, ``SORT_SIZE`` x 256 - 65,536.
A threshold may be written at any time and applies to decisions taken after the
write completes. The rules by which streams, the checkpoint and mount take superblocks from the free pool
are given in the design specification (Opening and closing, Resume). The erase gate timeout is counted in
cycles from the cycle a superblock enters the gate.

The span throttle is set while ``NEXT_SEQ`` - ``CHECKPOINT_SEQ`` is at or above the throttle span, and
``THROTTLED`` shows it. While it is set, host writes, trims, GC relocations and poisons wait before they
take a slot or a sequence number. Lookups, re-drives and the changes admitted before it was set go on.
Because ``SEQ_SPAN_MARK`` is below the throttle span, the span trigger of a checkpoint is active whenever
the throttle is set, and the throttle clears once a checkpoint commits whose S0 brings the span below the
throttle span.

Counters
--------

Error counters saturate at 0xFFFF_FFFF and statistics counters wrap at 2^32. Both clear only on reset, and
events in reset cycles are not counted.
A host command counts as executed when its completion transfers with a status other than
``NOT_READY``, ``DUPLICATE_TAG``, ``ZERO_LENGTH`` and ``LBA_RANGE``. Slot and NAND counters count when the
last beat of the command transfers. ``SLOTS_DATA`` counts slots of the host hot and cold streams with
source handle, and ``SLOTS_RELOCATION`` counts those of the GC stream (relocations, refresh moves and
re-drives). Root programs and mount pad programs are counted only in ``NAND_PROGRAMS``. A map operation counts once as a hit or
a miss when it reaches the map cache, and an operation that joins an outstanding miss counts as a miss.
Write amplification is (``SLOTS_DATA`` + ``SLOTS_RELOCATION`` + ``SLOTS_PADDING`` + ``SLOTS_SUMMARY`` +
``SLOTS_CHECKPOINT``) / ``HOST_WRITE_BLOCKS``.

Interrupts
----------

An event sets its ``INT_STATUS`` bit whether or not it is enabled, and writing 1 to an ``INT_SET`` bit
sets it as an event would. ``o_irq`` is high while any bit is set in both ``INT_STATUS`` and
``INT_ENABLE``. It is a register that changes at the same clock edge as the ``INT_STATUS`` or
``INT_ENABLE`` bit that changes it (for a register write, the edge that ends its access phase), so it
is high exactly while a bit is set in both. Writing 1 to an ``INT_STATUS`` bit clears it, and an event in the same cycle as the
clear leaves the bit set. A condition that lasts (``FREE_LOW``) sets its bit once when it begins, so a
clear holds until the condition ends and begins again. Quarantines rebuilt by mount raise no
``QUARANTINE``.

.. list-table:: ``INT_STATUS``
   :header-rows: 1
   :widths: 8 22 70

   * - Bit
     - Name
     - Event
   * - 0
     - ``MOUNT_DONE``
     - Format or mount finished and the block is mounted
   * - 1
     - ``MOUNT_FAIL``
     - Format or mount gave up
   * - 2
     - ``CHECKPOINT_DONE``
     - A checkpoint started by a trigger committed its root
   * - 3
     - ``CHECKPOINT_FAIL``
     - A checkpoint started by a trigger was abandoned
   * - 4
     - ``DRAM_ERROR``
     - An AXI error response
   * - 5
     - ``ECC_CORRECTED``
     - A single-bit map cache error was corrected
   * - 6
     - ``ECC_DOUBLE``
     - A double-bit map cache error
   * - 7
     - ``PROGRAM_FAIL``
     - A program failed
   * - 8
     - ``ERASE_FAIL``
     - An erase failed
   * - 9
     - ``UNCORRECTABLE``
     - A read slot status was ``UNCORRECTABLE``, as counted in ``ERR_UNCORRECTABLE``
   * - 10
     - ``POISONED``
     - An entry was poisoned, as counted in ``POISONED``
   * - 11
     - ``QUARANTINE``
     - ``QUARANTINED`` rose while the block was mounted
   * - 12
     - ``SUMMARY_LOST``
     - Mount skipped a summary
   * - 13
     - ``FREE_LOW``
     - The free pool fell to ``RESERVE`` or below while mounted, or was there when the block mounted
   * - 14
     - ``FATAL``
     - ``STOPPED`` was set
   * - 15
     - ``COMMAND_ERROR``
     - A ``CONTROL`` request was refused

Where requests meet
===================

Order below means acceptance order on the host command port unless stated otherwise. Where the table says
the order is free, the testbench must accept every order.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Requests that meet
     - Outcome
   * - Read and write or trim on overlapping LBAs
     - They conflict, and the younger waits until the older completes. A read returns, for every block, the
       data of the newest overlapping write or trim older than it, and not that of a younger one.
   * - Two reads on overlapping LBAs
     - No conflict. Their results and completions are in free order.
   * - Two writes, or a write and a trim, on overlapping LBAs
     - They conflict and execute in acceptance order. The map ends with the younger one's outcome.
   * - Commands on disjoint LBA ranges
     - Free order of results, completions and map changes.
   * - Flush and commands in flight
     - The flush covers the writes and trims whose completion transferred before or in the same
       cycle as the flush command. It neither waits for nor covers others. Flushes complete in free order.
   * - Duplicate tag
     - The new command completes at once with ``DUPLICATE_TAG``, takes no handle, and the original keeps
       running. The host sends no handles for a duplicate write.
   * - Handles of two writes
     - Handles of a write that waited on a conflict at acceptance follow every handle of every older
       write. Other handles may interleave (the block asserts this, see `Write handle port`_).
   * - Write handle and a new command on its tag
     - The handle belongs to the command its tag named when the handle transferred. A handle that no
       write expected then, or whose write was rejected later, is released, and the new command takes
       only handles that transfer after it.
   * - Read of a slot whose program is unconfirmed
     - The retain for its handle transfers before the read result that carries it, and the read takes no
       die read.
   * - Retain by a read and release by the allocator of one handle
     - Both go on the one buffer stream, and a retain issued while the handle is held always precedes the
       release. The buffer's reference count does not reach zero while a result names it.
   * - Overwrite or trim while the previous copy awaits program status
     - The new write takes a new slot at once. The previous copy's handle is released only after its
       program succeeds. If that program fails, the dead slot is not re-driven and its handle is released
       at once.
   * - Read of a slot whose program failed, before its re-drive programs
     - Served from the handle as an unconfirmed slot.
   * - GC relocation and host write or trim of the same LBA
     - Decided by compare-and-swap at the map cache. Exactly one wins, in sequence order. If the host
       change comes first the CAS fails, GC clears the victim slot's bit and the GC slot is programmed dead.
       If the CAS comes first the host change replaces the GC copy. The LBA ends with the host outcome.
   * - Re-drive after a program failure, or poisoning by the health manager, and a host change of the same
       LBA
     - Compare-and-swap, as for GC. A re-drive or poisoning whose expected PPA is no longer mapped changes
       nothing.
   * - Trim or poisoning while the host hot stream waits for a successor superblock, a pacing grant, its
       OPEN records or a free staging buffer of the die it opens next
     - The records go to the GC stream's current die word line instead of the host hot stream's, or to the
       host cold stream's while the GC stream waits in the same ways, and the GC stream may take a reserved
       superblock for them, so the trim completes and a later flush covers it. While all three streams
       wait, the records wait with them.
       A trim or poisoning is accepted at the map only once the journal has reserved a place for each of
       its records, so it may wait for one but never completes without it.
   * - Two map operations on one cache line
     - Applied in acceptance order at the map cache, so sequence numbers follow that order for one LBA.
       Operations on different lines may complete in free order.
   * - Fill and write-back of one map line
     - The fill's AXI read is issued only after the write-back's write response, so DRAM is not read
       ahead of a pending write of the same line.
   * - Two bitmap operations on one 16-byte word
     - Applied in order. A count changes only when a bit flips, so a repeated set or clear is harmless.
   * - Commands to one die
     - Issued in the block's order. Host reads go first at the die port. The channel controller keeps
       that order per die except that priority reads overtake. Statuses return in free order.
   * - Erase and an outstanding host read of the same superblock
     - A host read is outstanding from the acceptance of its lookup at the map until its die status
       returns, or until its result is given when it needs no die read. The erase is issued only after
       every host read that was outstanding when the superblock entered the erase gate has ended (read
       epoch), so a host read does not return data erased after its lookup.
   * - Refresh and GC of one superblock
     - At most one collection of a superblock runs. A refresh of a superblock being collected is merged,
       and a refresh request older than the superblock's last erase is dropped.
   * - Refresh of an open superblock
     - The stream closes it at once, padding its current die word line, and the refresh starts when every
       program in it is confirmed and every map update of its slots has returned.
   * - Checkpoint and traffic
     - Traffic continues. The image may hold changes newer than S0, which replay repeats harmlessly.
   * - Register write and traffic
     - Threshold and enable writes act on decisions after the write completes, with no fixed cycle. Layout
       writes while mounted or busy are ignored. Counters read at different times are not one snapshot.
   * - Two ``CONTROL`` requests
     - A checkpoint request during a checkpoint is held as one. ``FORMAT`` or ``MOUNT`` while busy or
       mounted is refused with ``COMMAND_ERROR``.
   * - Two streams and the free pool
     - Each free superblock is handed to one stream. Host streams stop taking superblocks at
       ``RESERVE`` + 1, and host slot assignment pauses while GC pacing has no grant.

Reset
=====

``i_rst_n`` is synchronous and active low. The block is in reset in every cycle in which ``i_rst_n`` is
low at the rising edge, and reset ends with the first edge at which it is high. The die side of the die
command port and the DRAM interconnect are reset together with the block, and the buffer manager takes
back the references the block held. A reset alone keeps DRAM and NAND contents.

The AXI valid and ready outputs and ``o_apb_pready`` are gated with ``i_rst_n`` itself, so they are low in
every reset cycle, the first one included, also where a register drives them.

.. list-table::
   :header-rows: 1
   :widths: 16 38 46

   * - Port
     - During reset
     - After reset
   * - Host command
     - ``o_cmd_ready`` low, nothing accepted
     - Commands in flight are dropped with no results and no completion. New commands complete with
       ``NOT_READY`` until ``MOUNTED`` is set.
   * - Write handle
     - ``o_handle_ready`` low
     - Handles for dropped commands are accepted and released at once.
   * - Read result, completion
     - ``o_result_valid`` and ``o_cpl_valid`` low
     - Nothing is sent for commands accepted before reset.
   * - Buffer
     - ``o_buffer_valid`` low
     - Every reference the block held is forfeited to the buffer manager, and no release is sent for it.
   * - Die command
     - ``o_die_valid`` low
     - No command is sent until every ``i_die_idle`` bit below ``NUM_DIES`` is high. The channel
       controllers have dropped partial and queued commands.
   * - Die status
     - ``o_status_ready`` low
     - No status arrives for commands issued before reset.
   * - DRAM
     - Every AXI valid and ready output low
     - Outstanding transactions are abandoned with the interconnect.
   * - Registers
     - ``o_apb_pready`` low, no access completes
     - Every register holds its reset value, so firmware writes the layout again. The first cycle after
       reset may be the setup phase of an access, which then completes with no wait state.
   * - Interrupt
     - ``o_irq`` low
     - ``INT_STATUS`` and ``INT_ENABLE`` are 0.

After reset the block is unmounted and clears its internal tables, which takes at most ``NUM_SBS`` + 256
cycles. The valid/ready inputs may be driven from the first cycle after reset, and the block raises its
ready outputs within that time. A command presented in the first cycle after reset completes with
``NOT_READY``. Firmware then writes the layout registers and sets ``FORMAT`` or ``MOUNT``.

After a power cut followed by a mount, every LBA reads the outcome of its newest durable write or trim, or
the outcome of a later write or trim of that LBA that was accepted before the cut, or is poisoned if the
data was lost to an uncorrectable read. The valid counts equal the mapped LBAs plus the orphans that
poisoned entries left.
