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
module for a unit that is not yet wired into ``dcf_top`` (``make synth SYN_TOP=dcf_gc_engine``).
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

The flow refuses an inferred memory over its limit. One array outside the RAM wrappers is larger
than 4,096 bits: the read tracker's table of 256 PPAs (31 bits each, 7,936 bits), whose die
fields are all read in every cycle for the die-ready check. It can only be built from flops, so
the limit is raised to 8,192 bits for it.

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

Measured with ``make synth SYN_TOP=dcf_gc_engine`` at the slow corner before placement. The
GC engine is synthesized alone because it is not yet wired into ``dcf_top``.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - figure
     - ``dcf_gc_engine``
   * - cells
     - 57,170
   * - macros
     - 0
   * - cell area
     - 7,760 um2
   * - worst slack
     - -248.8 ps
   * - total negative slack
     - -4,803 ps
   * - failing endpoints
     - 23

.. list-table:: Ten worst paths of ``dcf_gc_engine``
   :header-rows: 1
   :widths: 30 30 20 20

   * - start
     - end
     - slack
     - cells
   * - ``i_dies_ready[6]``
     - ``o_die[105]``
     - -248.8 ps
     - 32
   * - ``i_dies_ready[6]``
     - ``o_die[106]``
     - -248.8 ps
     - 32
   * - ``i_dies_ready[6]``
     - ``o_die[107]``
     - -248.8 ps
     - 32
   * - ``i_dies_ready[6]``
     - ``o_die[108]``
     - -248.8 ps
     - 32
   * - ``i_dies_ready[6]``
     - ``o_die[109]``
     - -248.8 ps
     - 32
   * - ``i_dies_ready[6]``
     - ``o_die[110]``
     - -248.8 ps
     - 32
   * - ``i_dies_ready[6]``
     - ``o_die[111]``
     - -248.8 ps
     - 32
   * - ``i_dies_ready[6]``
     - ``o_die[112]``
     - -248.8 ps
     - 32
   * - ``i_dies_ready[6]``
     - ``o_die[114]``
     - -248.4 ps
     - 32
   * - ``i_dies_ready[6]``
     - ``o_die[104]``
     - -248.4 ps
     - 32

Every failing path of the GC engine runs from an input port to an output port. Its worst path
between flops has 1,350 ps of slack.

The figures of the full-size ``dcf_top`` are not yet measured. Its synthesis passes the memory
check, and the RAM wrappers place 115 macros in the elaborated design (20 of 2048x39, 36 of
256x34, 4 of 256x32, 27 of 256x64, 8 of 512x8, 16 of the 128x64 register file and 4 of the 64x64
one), but its technology mapping by ABC runs for more than 30 minutes, and the run has not
completed.

Failing paths
=============

GC engine die read issue
------------------------

The GC walk picks a ready die with a 64-way round-robin arbiter on ``i_dies_ready`` and drives
the header of the picked die's queue head straight to ``o_die``. The port-to-port path takes
1,448 ps through 32 cells (the arbiter, its index encoder and the 64-way header multiplexer),
where the input and output delays leave 1,200 ps.

The proposed fix registers the offer. The pick is made from the ready dies of the previous cycle
into a header register that drives ``o_die``, and an offer whose die is no longer ready is
withdrawn and replaced in the next cycle, as the front end does for host die reads. This adds one
cycle of latency to a GC read issue.
