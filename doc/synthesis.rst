=====================
Synthesis and timing
=====================

The full-size design (``dcf_top`` with its default parameters) is synthesized for ASAP7 with
OpenROAD-flow-scripts and timed at 333 MHz before placement. ``make synth`` runs the flow's
synthesis step on ``syn/config.mk`` and ``syn/constraint.sdc``, times the netlist with OpenSTA at
the slow corner (``syn/sta.tcl``) and checks the reports with ``syn/report.py``. The target fails
when a report section or figure is missing, a line where a figure is expected cannot be parsed,
or any slack is negative.

The flow must be installed with ``FLOW_HOME`` naming its ``flow`` folder. It runs in
``build/syn`` and nothing of it is copied into the repository. ``SYN_TOP`` names another top
module, so that one unit is synthesized alone (``make synth SYN_TOP=dcf_gc_engine``). The flow
reads ``rtl/top.f`` and then the files of the units that ``dcf_top`` does not yet instantiate
(the mount sequencer and the checkpoint unit), so that ``SYN_TOP`` can name any unit.
``SYN_CORES`` (default 2) is the flow's ``NUM_CORES``.

``make synth`` is not part of CI. The flow is not a Debian or PyPI package, so the CI machine
cannot install it, and the synthesis of the full design takes longer than the CI budget.

Flow settings
=============

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - setting
     - value
   * - front end
     - slang (``SYNTH_HDL_FRONTEND = slang``), with ``DCF_SYNTH_MACROS`` defined
   * - synthesis arguments
     - ``SYNTH_ARGS = -noabc``, technology mapping by the flow's own ABC step
   * - adder map
     - none (``ADDER_MAP_FILE`` empty)
   * - corners
     - ``CORNER = WC``, ``CORNERS = WC BC``, each corner's Liberty with the macros' Liberty
   * - macros
     - every fakeram and fakeregfile shape of the platform in ``ADDITIONAL_LEFS`` and
       ``ADDITIONAL_LIBS``, ``GDS_ALLOW_EMPTY = fake.*``, ``MACRO_PLACE_HALO = 2 2``
   * - memory limit
     - ``SYNTH_MEMORY_MAX_BITS = 8192`` (see below)
   * - hierarchy
     - ``SYNTH_HIERARCHICAL = 1``, modules over 10,000 NAND2 equivalents kept
       (``SYNTH_MINIMUM_KEEP_SIZE = 10000``)

The larger units are kept as modules, and the smaller ones are flattened into them. ABC then
maps each kept module on its own. A flat ``dcf_top`` went to ABC as one netlist, and the mapping
ran for more than 45 minutes without finishing. The netlist is still timed through the module
boundaries, but no logic is optimized across them, and ABC sizes the cells of a module without
the delays outside it.

The flow refuses an inferred memory over its limit. The limit was raised to 8,192 bits for the
read tracker's table of 256 PPAs (31 bits each, 7,936 bits), whose die fields are all read in
every cycle for the die-ready check. That table is now a packed array of flops and is no longer
inferred as a memory (see `Front end read tracker`_). The limit is left at 8,192 bits until a run
of ``dcf_top`` shows that no other inferred memory is over 4,096 bits.

Constraints
===========

.. list-table::
   :header-rows: 1
   :widths: 40 20 40

   * - constraint
     - value
     - applies to
   * - clock period
     - 3,000 ps
     - ``i_clk``
   * - input delay, maximum
     - 900 ps
     - every input but ``i_clk``
   * - input delay, minimum
     - 100 ps
     - every input but ``i_clk``
   * - output delay, maximum
     - 900 ps
     - every output
   * - output delay, minimum
     - -50 ps
     - every output
   * - driving cell
     - ``BUFx2_ASAP7_75t_R``
     - every input but ``i_clk``
   * - load
     - 4 fF
     - every output

The SDC holds no timing exception. Before placement the timing script adds one: paths from
``i_rst_n`` are false, because the reset net drives every flop without a buffer tree until
placement, and its delay means nothing before then. The reset paths are timed in the placed
design.

RAM mapping
===========

Every RAM sits behind ``dcf_ram_sp`` (single port) or ``dcf_ram_1r1w`` (one read and one write
port). In simulation and for arrays of 4,096 bits or less the wrapper is a flop array
(``g_flops.mem``). When ``DCF_SYNTH_MACROS`` is defined, an array over 4,096 bits is built from
ASAP7 macros (``g_macro``): fakeram shapes for ``dcf_ram_sp`` and fakeregfile shapes for
``dcf_ram_1r1w``.

The wrapper picks one shape per array, the one of least total area when each macro is charged
its bits plus 4,096 bits of periphery, and tiles the array with it. Columns of macros make up
the width and rows make up the depth. The upper address bits select the row, only that row is
enabled, and the row number is registered with the read so that the output multiplexer selects
the row that was read. The read latency is one cycle in both branches, and neither holds its
output after an idle cycle, so simulation and synthesis behave alike.

Neither wrapper has a write mask, so none is emulated. The fakeregfile write mask is tied high.

Results
=======

Every figure is at the slow corner before placement, with the settings above. Each unit was
synthesized alone with ``make synth SYN_TOP=<module>``, so every port carries the board-level
input and output delays of the SDC. Area includes the macros. The rows of the allocator and the
mount sequencer were measured with the resume inputs of the allocator and the failed-pad list of
mount, the allocator before its wait for a journal staging buffer (see `Allocator with the wait
for a journal staging buffer`_). The other rows come from earlier trees and were not run again.

A unit run bounds the paths that begin and end at flops of that unit, and those between the
unit and a flop on the other side of a port. It does not bound a path that crosses two units
combinationally. Inside ``dcf_top``, ``i_die_ready`` (900 ps input delay) reaches the allocator's
die choice through one gate, the choice reaches ``o_die`` combinationally, and the die port takes
that command to ``o_die_beat`` (900 ps output delay) combinationally as well. Both units' logic
therefore lies in series within the 1,200 ps that the two delays leave. From the unit runs below,
the allocator's part needs about 1,270 ps and the die port's about 930 ps at full size. Other
units that drive the die port from ``i_die_ready`` in the same cycle add their depth to the die
port's in the same way.

``dcf_top`` at the reduced geometry (4 dies, 2 planes, 32 superblocks, 6 word lines, 8,192 LBAs)
was synthesized and timed with ``make synth SYN_TOP=dcf_top SYN_PARAMS="NUM_DIES 4 NUM_PLANES 2
NUM_SBS 32 NUM_WLS 6 NUM_LBAS 8192"``, on the design as it stood before the handle queue of the
front end, the allocator's wait for its OPEN records and the map cache's retry timer were added.
It has 1,457,825 cells and 38 macros in 246,685 um2, and misses 3.0 ns by 849.4 ps on 7,076
endpoints. Its worst paths run from ``i_die_ready`` through the allocator's die choice and the die
port to ``o_die_beat`` through 46 levels. The run took 93 minutes of wall time on 2 cores. The
full-size ``dcf_top`` has not finished in two attempts (see the known issues).

.. list-table::
   :header-rows: 1
   :widths: 20 10 10 8 10 11 31

   * - unit
     - cells
     - flops
     - macros
     - area (um2)
     - worst slack (ps)
     - worst path
   * - ``dcf_map_cache``
     - 82,347
     - not counted
     - 24
     - 67,424
     - 155.4
     - ``i_dram_r[134]`` to ``o_dram_error_info[33]``, 22 levels
   * - ``dcf_valid_tracker``
     - 34,921
     - not counted
     - 32
     - 13,409
     - 309.8
     - ``i_bitmap_page[0]`` to ``o_dram_aw[41]``, 19 levels
   * - ``dcf_gc_engine``
     - 58,418
     - not counted
     - 0
     - 7,878
     - 831.6
     - ``i_dies_ready[11]`` to ``o_die_valid``, 10 levels
   * - ``dcf_die_port``
     - 12,451
     - not counted
     - 0
     - 1,693
     - 273.2
     - ``i_cmd[267]`` to ``o_die_beat[100]``, 19 levels
   * - ``dcf_dram_port``
     - 27,062
     - 4,623
     - 0
     - 3,824
     - 690.2
     - ``i_aw_valid[2]`` to ``o_aw_ready[7]``, 11 levels
   * - ``dcf_health``
     - 65,138
     - 8,646
     - 4
     - 9,406
     - 829.8
     - ``i_dram_r[132]`` to ``o_dram_error``, 9 levels
   * - ``dcf_checkpoint``
     - 32,684
     - 5,881
     - 8
     - 6,920
     - 555.2
     - ``i_bad_block_page[0]`` to ``o_dram_ar[41]``, 12 levels
   * - ``dcf_mount``
     - 109,078
     - 16,679
     - 0
     - 14,433
     - 683.8
     - ``i_die_open[5]`` to ``o_die_valid``, 13 levels
   * - ``dcf_write_alloc``
     - 281,605
     - 35,451
     - 96
     - 77,712
     - -67.7
     - ``i_dies_ready[7]`` to ``o_die[30]``, 31 levels
   * - ``dcf_cmd_frontend``
     - 610,447
     - not counted
     - 0
     - 73,977
     - -208.6
     - ``i_trim_credit[4]`` to the read tracker's ``state_r[918]``, 52 levels

A unit misses 3.0 ns when its worst slack is negative, and the miss is the amount by which its
slowest path exceeds the time allowed. A path is allowed the 3,000 ps period, less 900 ps for
each end that is a port and less the setup time of a flop at its end, so a path from an input
port to an output port has 1,200 ps. A failing endpoint is one whose worst path has negative
slack.

Every unit above but the allocator and the front end meets 3.0 ns. The allocator was run
with the resume inputs from mount (the member mask as opened and the skipped dies of each stream,
design specification, Resume) and with the streams' wait at word line W-1 for both sets of OPEN
records (design specification, Opening and closing). It misses 3.0 ns by 67.7 ps on 121 endpoints.
OpenSTA on the same netlist and constraints lists every failing endpoint, and each one is a bit of
``o_die`` between bits 12 and 135, reached from ``i_dies_ready[7]`` through a stream's die request
and the arbiter that selects the die command. That path takes 1,267.7 ps of the 1,200 ps that the
port delays leave. The resume inputs are on none of these paths. The worst path from any of them
(from ``i_resume_load`` into the state of the GC stream's superblock opener) has 1,381.0 ps of
slack. A run with the stream's wait for a journal staging buffer is compared with it under
`Allocator with the wait for a journal staging buffer`_. The front end misses by 208.6 ps on 7,884
endpoints, from the trim credit input into the read tracker's 256-entry state update, and its
610,447 cells are mostly that tracker. Neither has been pipelined for it yet. Both were run with
the prefix-OR arbiter (see `Round-robin arbiter`_). The other units with round-robin arbiters were
run before it, and the checkpoint unit and the mount sequencer have none. The DRAM port had 3,442
cells and 759.5 ps of slack before it reported the id and burst address of every error response.
The entries that keep the id, rank and burst address of each burst in flight (64 reads and 32
writes) make up most of its flops now.

The health unit's four macros are 128x64 register files in the retire job FIFO. Its run took 23
minutes, with technology mapping from the third minute, and the DRAM port's took 8 minutes. The
checkpoint unit was run after its stream positions took the member masks of their opens, and
its run took 12 minutes. The mount sequencer was run with the failed-pad list and the
resume positions that it gives the allocator (design specification, Resume). Its worst path runs
from ``i_die_open`` through the resume step to ``o_die_valid``, and the run took 3.9 minutes of
wall time and 3.5 minutes of processor time, 2.6 of them in ABC.

Most runs were made while the build machine was shared with simulation runs at a load average of
20 to 35, and a synthesis run got 10 to 30% of one core. Run times are therefore given both as
wall time and as processor time (the flow's Yosys process with its ABC children). Wall time was
four to six times the processor time in those runs. The last runs of the allocator and the mount
sequencer kept one core busy throughout, and their wall time is close to their
processor time.

Allocator with the wait for a journal staging buffer
----------------------------------------------------

A stream waits at a die while the journal reports neither staging buffer of that stream and die
free on ``dwl_open_full``, and offers the open of the die only once one is free (design
specification, Streams). The allocator with that wait was synthesized with ``make synth
SYN_TOP=dcf_write_alloc`` on a tree that differs from the one under Results in the wait and in
changes to the journal. The journal was not synthesized. The table compares the two runs. The
allocator as built also lets the host cold stream take records that set no slot while the hot and
GC streams both wait (design specification, Record routing), which widens each stream's
``o_extra_ready`` use by one stream, and that form has not been synthesized. The rows for each stream give the worst path from ``i_dies_ready`` through that
stream to ``o_die``, found by OpenSTA on each netlist with the constraints and the reset
exception of ``make synth``.

.. list-table:: ``dcf_write_alloc`` before and with the wait
   :header-rows: 1
   :widths: 40 30 30

   * - figure
     - before the wait
     - with the wait
   * - cells
     - 281,605
     - 281,748
   * - flops
     - 35,451
     - 35,451
   * - macros
     - 96
     - 96
   * - area (um2)
     - 77,712
     - 77,855
   * - worst slack (ps)
     - -67.7
     - -109.0
   * - total negative slack (ps)
     - -6,826.5
     - -12,279.8
   * - failing endpoints
     - 121
     - 122
   * - worst path
     - ``i_dies_ready[7]`` to ``o_die[30]``, 31 levels
     - ``i_dies_ready[4]`` to ``o_die[97]``, 31 levels
   * - through the hot stream (ps)
     - -5.2
     - 25.9
   * - through the cold stream (ps)
     - -67.7
     - -56.5
   * - through the GC stream (ps)
     - -20.4
     - -109.0
   * - worst path from ``i_dwl_open_full``
     - no such input
     - 308.3 ps, to ``o_dwl_open[17]``
   * - wall time
     - 11.5 minutes
     - 10.0 minutes
   * - processor time, of it in ABC
     - 10.6 minutes, 8.1
     - 9.6 minutes, 7.4

With the wait the allocator misses 3.0 ns by 109.0 ps, 41.3 ps more than before it. Every failing
endpoint of both runs is a bit of ``o_die`` reached from ``i_dies_ready``, and the run with the
wait adds ``o_die[129]`` to those of the run before it. Its worst path runs through the GC
stream's die request, where that of the run before runs through the cold stream's, and the GC
stream's path is 88.6 ps longer while those of the two host streams are shorter. ``i_dwl_open_full`` reaches
no bit of ``o_die``. The hot and cold streams are instances of one module, and their worst paths
of this kind differ by 62.5 ps in the run before the wait and by 82.4 ps in the run with the wait, which
is a spread of the same size as the change. The path misses in both trees and must be registered
either way.

Technology mapping of the large units
-------------------------------------

The runs of the front end, the write allocator and the journal had been stopped after 40
minutes of wall time, in technology mapping, and the mount sequencer was to be run again. Each
of the four units was looked at for a form of RTL that the tools expand badly. The table gives
what was found and what was changed.

.. list-table::
   :header-rows: 1
   :widths: 18 44 38

   * - unit
     - construct
     - change
   * - ``dcf_write_alloc``
     - The per-die word line fields of each stream (``dcf_stream``, 64 dies) and the entry
       fields of the holding table (``dcf_holding``, 96 entries) were unpacked arrays, written
       per entry in loops and read at variable indexes. Yosys inferred each as a memory with
       one write port per entry and field: 1,477 write and 608 read ports in each stream, 870
       write and 1,350 read ports in the holding table. A Yosys run on the unit was stopped
       after 6 minutes in its memory passes.
     - The fields are packed arrays, which are not inferred as memories. The streams keep two
       two-entry memories (5 write ports) and the holding table none. Yosys then finished all
       of its coarse passes in 5.2 minutes and reached a gate-level netlist of 195,627 cells
       before ABC in 10.6 minutes of wall time. The holding table is 53,801 of them and each
       stream about 31,100.
   * - ``dcf_cmd_frontend``
     - Six round-robin arbiters over 256 requesters (four in the read tracker, the completion
       and the issue arbiters). ``dcf_rr_arb`` isolated the lowest request as ``x & (~x + 1)``
       and formed the next mask from ``grant - 1``. The flow maps both to 256-bit adders
       through its Kogge-Stone map, and the index came from a chain of 256 multiplexers.
     - The lowest request and the mask come from log-depth prefix ORs, and the index is the
       OR of the indexes of the one-hot grant. Behaviour is unchanged, and the arbiters of the
       other units change in the same way (see `Round-robin arbiter`_). An arbiter alone
       went from 11,736 to 6,631 cells before ABC and took a quarter less processor time.
       The six arbiters are a small part of the unit, so this alone will not bring the front
       end's mapping within limits. The conflict check is large by design (see `Front end
       conflict check`_), and the unit was not run again.
   * - ``dcf_journal``
     - The buffer table (``dcf_journal_table``) keeps twelve fields of each of 512 indexes
       (384 in use) in flops and reads them at 67 variable indexes, 512 bits in all, or
       261,632 two-input multiplexers before the unused indexes are pruned. The fields had not
       been inferred as memories. In the flow ABC's input for the table is 410,286 gates,
       against 112,421 for the oldest-sequence search and 27,360 for the rest of the unit.
     - Not restructured. The reads serve the open, seal, program status, release, lookup,
       place, view and per-stream paths, which can all act in one cycle, and every buffer's
       counters can change in the same cycle, so moving the fields into RAM needs a new design
       of the table. The fields are now packed arrays, which changes the netlist by less than 1%.
   * - ``dcf_mount``
     - None. Its first run took 29 minutes of wall time and 7.1 minutes of processor time, of
       which ABC took 5.3 minutes (320 s). ABC's largest input was the top level, with the
       smaller blocks flattened into it, at 39,775 gates.
     - The replay count is registered (see `Mount replay count`_), which fixed the only
       negative slack.

.. list-table:: Unit runs after the changes
   :header-rows: 1
   :widths: 20 20 60

   * - unit
     - make target
     - state
   * - ``dcf_mount``
     - ``make synth SYN_TOP=dcf_mount``
     - Run with the failed-pad list, it finished with the figures under Results in 3.9
       minutes of wall time and 3.5 minutes of processor time.
   * - ``dcf_write_alloc``
     - ``make synth SYN_TOP=dcf_write_alloc``
     - Run with the packed fields and the earlier arbiter. ABC began after 33 minutes of wall
       time and 4.8 minutes of processor time. It took 17 minutes on the holding table (54,054
       gates in its input), mapped the RAM wrappers of the slot tables and the first stream
       (44,751 gates) in 9 minutes, and was on the second stream when the run was stopped
       after 64 minutes of wall time and 15 minutes of processor time. Run again with the
       prefix-OR arbiter, it finished in 77 minutes of wall time at a load average of 15 to
       23. The run with the resume inputs and the wait at word line W-1 for the OPEN
       records gave the figures under Results. It took 11.5 minutes of wall time, and Yosys
       used 10.6 minutes of processor time, 8.1 of them in ABC. It misses 3.0 ns.
   * - ``dcf_journal``
     - ``make synth SYN_TOP=dcf_journal``
     - Run with the packed table and the earlier arbiter. ABC began after 50 minutes of wall
       time and 9.6 minutes of processor time. It mapped the top level (27,360 gates) in 4
       minutes and the oldest-sequence search (``dcf_journal_oldest``, 112,421 gates) in 14
       minutes, and had been on the buffer table (410,286 gates) for 6 minutes when the run
       was stopped after 74 minutes of wall time and 16 minutes of processor time.
   * - ``dcf_cmd_frontend``
     - ``make synth SYN_TOP=dcf_cmd_frontend``
     - The run before the arbiter change, with the packed tracker fields, reached ABC after 12
       minutes, mapped the conflict check and was stopped at 20 minutes. Run again with the
       prefix-OR arbiter, it finished in 117 minutes of wall time at a load average of 4 to 23,
       about 50 minutes of it in ABC on the read tracker, with the figures under Results. It
       misses 3.0 ns.

The full-size ``dcf_top`` has no figures. Its run (``make synth``, units kept as modules)
passed the memory check, and the RAM wrappers placed 138 macros in the elaborated design (20 of
2048x39, 36 of 256x34, 4 of 256x32, 27 of 256x64, 8 of 512x8, 39 of the 128x64 register file and
4 of the 64x64 one). It was stopped after 84 minutes on a busy build machine. The steps before
technology mapping took about an hour, and ABC had mapped two modules (``dcf_apb_regs`` and
``dcf_bitmap_buffer``) and had run on the third (``dcf_cmd_conflict``) for 13 minutes.

Round-robin arbiter
-------------------

``dcf_rr_arb`` grants the lowest request at or above its pointer. A 256-requester arbiter was
synthesized alone with the flow's Kogge-Stone map and mapped with the flow's ABC script and
Liberty, in both forms. The processor times cover Yosys and ABC together.

.. list-table:: ``dcf_rr_arb`` with 256 requesters
   :header-rows: 1
   :widths: 40 30 30

   * - figure
     - carry chains
     - prefix ORs
   * - cells before ABC
     - 11,736
     - 6,631
   * - cells after ABC
     - 3,336
     - 3,485
   * - area (um2)
     - 397.0
     - 411.7
   * - processor time
     - 44.4 s
     - 33.8 s

Mount replay count
------------------

The first run of ``dcf_mount`` missed 3.0 ns by 31.0 ps on 10 endpoints. The worst path ran
for 47 levels from the scan's top sequence index (``u_scan/top_index_r``) through a 32-bit
ripple compare, which formed the replay count, and through the replay's burst length and
address to ``o_dram_ar``. The replay count is now registered in the scan. The top index is set
in the first pass of the scan, and the scan is done at least two cycles later, so the replay
sees the same count as before.

GC engine die read offer
------------------------

The GC walk offers a die read from a register. The read is picked from the dies that were ready
in the previous cycle, and the register drives ``o_die``. The valid is gated with the current
ready bit of the offered die and with the status credit, so the path from ``i_dies_ready`` is a
64-to-1 selection and two gates. When the pick was made from ``i_dies_ready`` in the same cycle,
the path to ``o_die`` missed the clock by 248.8 ps through 32 cells.

.. list-table:: Five worst paths of ``dcf_gc_engine``
   :header-rows: 1
   :widths: 30 40 15 15

   * - start
     - end
     - slack
     - levels
   * - ``i_dies_ready[11]``
     - ``o_die_valid``
     - 831.6 ps
     - 10
   * - ``i_dram_r[1]``
     - ``o_dram_error``
     - 1,032.3 ps
     - 4
   * - ``i_bitmap_page[0]``
     - ``u_walk/o_dram_ar[41]`` register
     - 1,105.4 ps
     - 22
   * - ``i_bitmap_page[0]``
     - ``u_walk/o_dram_ar[39]`` register
     - 1,133.7 ps
     - 21
   * - ``i_grant_take_slots[1]``
     - ``o_host_grant[10]`` register
     - 1,146.5 ps
     - 21

Front end read tracker
----------------------

The read tracker keeps five fields per entry (tag, offset, PPA, buffer handle and status) for its
256 entries. They were declared as unpacked arrays, written per entry in a loop and read at the
indexes picked by the arbiters. Yosys inferred each as a memory with one write port per entry and
assignment, 2,563 write ports over seven memories, and spent most of the run in its memory passes
(``opt_mem_priority`` alone took 435 s). The fields are now packed arrays, which are never
inferred as memories. Behaviour and timing of the tracker are unchanged, and a read at a picked
index is a 256-to-1 multiplexer as before. With the packed fields, the flow run of
``dcf_cmd_frontend`` reached technology mapping after 12 minutes, against 33 minutes before.

The figures below come from Yosys run on ``dcf_read_tracker`` alone (``synth -flatten -noabc``
with ``DCF_SYNTH_MACROS`` defined), on a build machine that was heavily loaded during both runs.

.. list-table:: ``dcf_read_tracker`` before technology mapping
   :header-rows: 1
   :widths: 40 30 30

   * - figure
     - unpacked fields
     - packed fields
   * - memories inferred (bits)
     - 7 (19,288)
     - 1 (72)
   * - coarse cells after elaboration
     - 29,795
     - 26,209
   * - gate-level cells
     - 148,520
     - 146,489
   * - run time to the gate-level netlist
     - 1,171 s
     - 232 s

Front end conflict check
------------------------

The conflict check compares a new command with all 256 entries and a retiring command with all
256 entries in the same cycle, two ``a < b`` compares of 31 bits each per pair, 1,024 in all.
Before mapping, the unit is 180,126 gate-level cells with Yosys's own carry tree. The slices
below suggest a similar count with the flow's Kogge-Stone map. In the 40-minute flow run of
``dcf_cmd_frontend`` the steps up to technology mapping took 33 minutes, and ABC then ran on
``dcf_cmd_conflict`` for 7 minutes before the run was stopped. In the run of ``dcf_top`` it had
run on the same module for 13 minutes when that run was stopped.

The run with the packed tracker fields reached ABC after 12 minutes. ABC mapped
``dcf_cmd_conflict`` within 8 minutes and was mapping the rest of ``dcf_cmd_frontend`` when the
run was stopped at 20 minutes, at the end of the time available, so the front end still has no
synthesis figures. Slices of the compare array were mapped alone with the flow's ABC
script to see whether smaller netlists would help. ABC time grows more slowly than the netlist,
so splitting the check into modules kept apart would not shorten the mapping, and the RTL was
left as it is.

.. list-table:: Compare slices mapped alone (loaded build machine)
   :header-rows: 1
   :widths: 25 25 25 25

   * - entries
     - cells before ABC
     - cells after ABC
     - ABC time
   * - 32
     - 20,446
     - 10,837
     - 198 s
   * - 64
     - 40,830
     - 21,322
     - 294 s

The compares were also written as trees of bit compares, which keeps them out of the carry
mapping. Yosys then elaborated 191,059 single-bit cells before any optimization, and its coarse
passes had not finished after 400 s, so that form was dropped.
