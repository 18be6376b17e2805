Marettimo-PTP implementation
============================

Marettimo-PTP is implemented with OpenROAD-flow-scripts (ORFS) in the ASAP7
PDK. The core clock and every recovered RX clock run at 390.625 MHz (T =
2.56 ns), and timing is signed off at the slow corner (SS, 0.63 V, 100 C)
with RVT cells.

Synthesis and timing
--------------------

Running synthesis
~~~~~~~~~~~~~~~~~

You synthesize the default build (``NUM_PORTS`` = 4, ``DDMTD_LOG2N`` = 14,
``TS_FIFO_DEPTH`` = 16) and time it with::

   make synth

``FLOW_HOME`` must point to the ORFS ``flow`` directory. The target runs the
ORFS synthesis step with ``syn/config.mk``, which reads the file lists of
``rtl/mto.f`` through ``read_slang`` and maps the design to ASAP7 cells with
the slow-corner libraries. The units (``mto_regs``, ``mto_tod``,
``mto_servo``, ``mto_exch``, ``mto_ddmtd`` and each port's ``mto_rxts`` and
``mto_txts``) are kept as hierarchy, so no logic is shared or removed across
a unit boundary, as in the unit-by-unit layout. ``syn/unit_table.py`` then
prints the cells, flops and area of every unit from the Yosys statistics.
OpenSTA reads the netlist at the slow and fast corners with ``syn/mto.sdc``
and runs ``syn/sta.tcl``, which prints the summary as it goes. The target
fails when a report is missing or a figure cannot be read. It is not part of
CI. On commit ``3baead0`` the default build took 24 minutes of wall time on
a loaded machine, about 15 of them in ABC, and the peak resident memory was
1.5 GB in Yosys and 1.9 GB in OpenSTA. Run only one synthesis at a time on a
shared machine.

You can synthesize another build by naming it as in
``dv/tests/ci_tests.txt``. It is written to a folder of its own
(``build/synth_P1_N10_D16`` here), which ``make gate`` reads::

   make synth SYNTH_CONFIG=P1_N10_D16

The SDC counts the RX clocks from the ports, but ``ddmtd_log2n`` in the SDC
must be changed by hand when ``DDMTD_LOG2N`` is not 14.

Everything is written below ``build/synth`` or the folder of the build:

==========================================  ==================================
File                                        Contents
==========================================  ==================================
``results/asap7/mto/base/1_2_yosys.v``      Netlist
``results/asap7/mto/base/1_synth.odb``      Database for floorplanning
``reports/asap7/mto/base/synth_stat.txt``   Cells and area by type
``orfs.log``, ``sta.log``                   Logs of the two steps
``commit.txt``                              Commit that the run was started on
``unit_table.txt``                          Cells, flops, area and share of
                                            the total area per unit
``sta_summary.txt``                         The figures printed by the run
``sta_setup_wc.rpt``                        10 worst setup paths of every
                                            path group at the slow corner
``sta_hold_wc.rpt``, ``sta_hold_bc.rpt``    10 worst hold and minimum-delay
                                            paths of every path group
``sta_gray_wc.rpt``, ``sta_gray_bc.rpt``    Gray copies into the RX
                                            synchronizers
``sta_sampler_wc.rpt``                      Clock pins to the DDMTD samplers
``sta_half_cycle_wc.rpt``                   ``cnt_reg`` to ``gray_fall``
``sta_check.rpt``                           Unclocked or unconstrained
                                            points (empty when clean)
==========================================  ==================================

Clocks
~~~~~~

=============  ============  ==============================================
Clock          Period (ps)   Port
=============  ============  ==============================================
``clk``        2560          ``clk``
``rx_clk<p>``  2560          ``rx_clk[p]``, one clock for each port
``hclk``       2560.156      ``hclk``, ``clk`` x (1 - 2^-14)
=============  ============  ==============================================

``hclk`` comes from the same oscillator as ``clk``, but the two have no
common period, so they are timed as asynchronous clocks.

Constraints
~~~~~~~~~~~

Every crossing between clocks goes through a wrapper of ``rtl/common`` or a
Gray counter, so the SDC bounds these paths instead of cutting them. Note
that ``set_clock_groups`` and clock-level false paths are not used, because
in OpenSTA they override every ``set_max_delay`` on the same paths,
including the DDMTD bounds. OpenSTA has no ``-datapath_only`` option, and
``-ignore_clock_latency`` is used in its place.

============================  ====================  ==========================
Path                          Bound                 Reason
============================  ====================  ==========================
Between two clocks            max T and min 0,      Synchronizers accept any
                              data path only        phase. The floor replaces
                                                    the hold check.
Gray pointers and counters    max T, data path      The sampled value is off
                              only                  by one step at most.
Clock pin to sampler D        max T/32, no hold     A clock sampled as data is
                              check                 not a timing path, but the
                                                    constant phase offset must
                                                    stay small.
Gray copies to RX sync        min T/32, max T/8     The copies change after the
                                                    samplers can see the
                                                    ``clk`` edge and within
                                                    T/8 of it.
Difference of the ``rx_clk``  T/512 at each corner  It is a constant phase
and ``clk`` sampler paths,    (sign-off only)       error of the port's
``hclk`` skew included                              timestamps that differs by
                                                    corner.
``cnt_reg`` to ``gray_fall``  T/2                   Falling-edge copy, timed by
                                                    the normal check.
============================  ====================  ==========================

The Gray pointers are those of every ``mto_async_fifo`` and the Gray counter
is the RX cycle counter of ``mto_ddmtd_rxcnt``. The Gray copies are
``gray_rise`` and ``gray_fall``, bounded up to the first flop of their
synchronizers. ``mto_ddmtd`` holds the copies and one pair of synchronizers
for each port, and passes the synchronized counts (``rx_gray_rise``,
``rx_gray_fall``) to the port's ``mto_rxts`` in the RX clock. Each bound has a ``-comment`` that names it in the OpenSTA reports.

No SDC command bounds the difference of two paths, so the sampler skew is
held by placement and measured at sign-off. The ``mto_ddmtd`` run groups the
``clk`` and ``rx_clk`` pins on one edge (``syn/mto_ddmtd_pins.tcl``, before
pin placement) and moves the sampler flops to one point beside them after
global placement, where detailed placement puts them side by side
(``syn/mto_ddmtd_sampler.tcl``).

Every data port is timed against its own clock with 640 ps (T/4) of
external delay on each side. The minimum delay is 50 ps on inputs and 0 ps
on outputs. Inputs are driven by ``BUFx2_ASAP7_75t_R`` and outputs see
3.9 fF. ``link_up`` is asynchronous, and its ``clk`` budget only bounds the
wire to its synchronizer.

Resets before placement
~~~~~~~~~~~~~~~~~~~~~~~

``rst``, ``hrst`` and ``rx_rst`` are synchronous and fan out to thousands of
flops. They are buffered during placement, so before placement
``syn/sta.tcl`` makes the reset port nets ideal and puts every path from a
reset port into a path group of its own (``reset``). This group is reported
on its own line and is not part of the per-clock figures. The buffers that
ABC has already placed on the reset nets are still timed.

Results
~~~~~~~

The default build was measured with ``make synth`` at commit ``3baead0``,
with the units kept as hierarchy. Every clock meets setup at the slow corner
before placement. The netlist has ideal wires, so the margins will shrink
after placement.

=====================================  ==============================
Figure                                 Value
=====================================  ==============================
Cells                                  453,760
Flops (``DFFHQx4``, ``DFFLQx4``)       81,348
Area                                   66,375.5 um2
Sequential area                        29,651.3 um2
``fakeregfile_64x64`` macros           0
Worst setup slack, ``clk``             712.1 ps
Worst setup slack, ``hclk``            63.6 ps
Worst setup slack, each ``rx_clk``     46.6 ps
Worst setup slack, ``reset`` group     271.0 ps
Worst hold slack, BC                   36.7 ps
Worst minimum-delay slack, BC          -29.3 ps
=====================================  ==============================

The ``hclk`` and ``rx_clk`` figures are set by the sampler and Gray copy
bounds, not by logic. The worst ``clk`` paths are:

=====================  ==========================  ==========================  ==========
Unit                   Start                       End                         Slack (ps)
=====================  ==========================  ==========================  ==========
``mto_servo``          ``ofs_cur_reg[2]``          ``ofs_abs_reg[62]``         712.1
``mto_tod_pulse``      ``per_due_ns_reg[0]``       ``per_next_sec_reg[46]``    844.2
``mto_ddmtd``          ``cnt_reg[0]``              ``gray_fall[0]``            849.6
``mto_tod_pulse``      ``x_sec_reg[1]``            ``pps_due_reg[46]``         857.3
=====================  ==========================  ==========================  ==========

The six worst ``clk`` paths all start at ``ofs_cur_reg[2]`` of ``mto_servo``
and end in bits 58 to 63 of ``ofs_abs_reg`` in ``mto_servo_lock``. The run
at commit ``dfea1a1`` flattened the units and gave 452,024 cells, 66,459 um2
and a worst ``clk`` slack of 634.3 ps on a ``mto_ddmtd_tracker`` path.

The only failing check is the minimum bound of the Gray copies at the fast
corner. The clock-to-Q of ``gray_rise`` and ``gray_fall`` plus the reset
gate is about 58 ps, below the 80 ps floor and 7 ps of hold time, on every bit
into every port. This is left to hold repair after clock tree synthesis,
when the ``clk`` insertion delay to these registers also counts.

Area per unit
~~~~~~~~~~~~~

``make synth`` keeps every instance of a unit as a module of its own, so no
logic is shared across a unit boundary. ``syn/unit_table.py`` reads the Yosys
statistics of every module, adds up the instances of each unit and checks
the sums against the totals of the design. The top-level glue is the logic
left in ``mto_top`` itself, the ``link_up`` synchronizers and a few gates.
The table below comes from commit ``3baead0``. Cells, flops and area are the
sums over the instances, and the share is of the total area.

==================  =========  =======  ======  ==========  =======
Unit                Instances  Cells    Flops   Area (um2)  Share
==================  =========  =======  ======  ==========  =======
``mto_rxts``        4          150,359  29,785  22,025.5    33.2 %
``mto_txts``        4          119,654  21,200  17,767.4    26.8 %
``mto_ddmtd``       1          48,607   7,125   7,005.7     10.6 %
``mto_exch``        1          39,536   6,713   5,701.1     8.6 %
``mto_regs``        1          40,499   5,916   5,425.3     8.2 %
``mto_tod``         1          30,856   6,959   5,037.1     7.6 %
``mto_servo``       1          24,229   3,642   3,409.5     5.1 %
Top-level glue      1          20       8       3.9         0.0 %
Total                          453,760  81,348  66,375.5    100 %
==================  =========  =======  ======  ==========  =======

No unit uses a ``fakeregfile_64x64`` macro at depth 16. ABC maps every
instance on its own, so the four ``mto_rxts`` range from 36,669 to 38,079
cells and the four ``mto_txts`` from 29,773 to 30,020. The host record FIFOs,
one in each ``mto_rxts`` and ``mto_txts``, hold 18,620 of the flops (23 %),
16 entries of 123 bits (122 in ``mto_txts``) and three output registers of
the same width each.

State per unit
~~~~~~~~~~~~~~

You count the flop bits of every unit of the default build with::

   make synth-flops

The target runs ``syn/unit_flops.tcl`` in Yosys, which keeps the units as
hierarchy, maps the memories to flops and removes the flops that nothing
reads, and ``syn/unit_flops.py`` prints the table. It stops before
technology mapping, so it gives no cells or area, but it takes minutes
instead of the half hour of ``make synth``. The table below gives the bits
before and after the parse result fields that no consumer reads were
dropped from ``mto_rxts``. The before figures come from the same script on
the RTL of commit ``6d3c2a7``.

==================  =========  ===========  ==========
Unit                Instances  Before       After
==================  =========  ===========  ==========
``mto_rxts``        4          31,220       30,688
``mto_txts``        4          22,084       22,088
``mto_exch``        1          9,225        9,225
``mto_ddmtd``       1          7,273        7,273
``mto_tod``         1          7,211        7,211
``mto_regs``        1          5,968        5,968
``mto_servo``       1          3,727        3,727
Top-level glue      1          8            8
Total                          86,716       86,188
==================  =========  ===========  ==========

Each ``mto_rxts`` loses 133 bits. The 17 bits that are no longer carried
leave each of the four result FIFO entries, the held result and the RX
record, and the parser registers that fed only them go too. The read-hold
fix of ``mto_sync_fifo`` adds one flop bit to every record FIFO, which is the
change in ``mto_txts`` and is included in the ``mto_rxts`` figure.

On commit ``3baead0`` the target gives 83,676 bits. Each ``mto_rxts`` has
24 bits fewer than the After column and ``mto_ddmtd`` 96 more, because the
Gray copy synchronizers moved into ``mto_ddmtd``, and ``mto_exch`` has 6,713
bits since its two channels share one difference pipeline. The other units
are unchanged. The mapped flops of Area per unit are 2,328 fewer again,
because this run stops before the fine synthesis and mapping of the flow.

Memories
~~~~~~~~

Every single-clock array goes through ``mto_ram_1r1w``, which builds arrays
up to 4,096 bits from flops and larger ones from ``fakeregfile_64x64``
macros. Only the record FIFOs of builds with 64 entries reach a macro.

The memory of ``mto_async_fifo`` is a flop array inside the FIFO and does
not go through the wrapper. Its three instances in each ``mto_rxts`` are
small:

===============  =====  =======  =====
FIFO             Width  Entries  Bits
===============  =====  =======  =====
``u_sfd_fifo``   17     4        68
``u_res_fifo``   341    4        1,364
``u_sts_fifo``   4      16       64
===============  =====  =======  =====

Every one is below the 4,096 bits at which the wrapper itself changes from
flops to macros. A macro would also be a poor fit. Its 64 rows would hold 4
entries, the 341-bit result would take six macros side by side, and its
registered read would add a cycle in front of the first-word-fall-through
output.

Compares and carries in front of wide adds
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Three paths outside the servo put a wide compare or a first add in front of
a wide add in one cycle. None of them is pipelined, because each has at least
a quarter of the period to spare at the slow corner before placement:

=====================  ======================================  ==========
Path                   Logic in one cycle                      Slack (ps)
=====================  ======================================  ==========
Merge seconds carry    30-bit compare with 10^9, then the      1,316.5
                       48-bit seconds increment
                       (``mto_ddmtd_merge``, ``out_ts_reg``)
TOD pulse half carry   32-bit fraction compare, then the       1,731.0
                       30-bit ns add (``mto_tod_pulse``,
                       ``half_ns_reg``)
Tracker residue        Two chained 48-bit adds                 892.7
                       (``mto_ddmtd_tracker``, ``res_reg``)
Tracker phase update   Rate add, then the alpha add            903.2
                       (``mto_ddmtd_tracker``, ``phase_reg``)
=====================  ======================================  ==========

These slacks come from a synthesis of each module on its own with the flow's
ABC script and the slow-corner RVT libraries, timed by OpenSTA with ideal
clocks and no wires. The ``mto_tod_pulse`` figure starts at the
``tod_frac`` port, so the clock-to-Q and the tap select in ``mto_tod`` in
front of it still come off it. The compare feeds only the carry into bit 0 of
an increment, so the mapped logic runs the compare in parallel with the
carry chain instead of in front of it. In the synthesis of the whole default
build at commit ``dfea1a1`` the tracker residue was the worst ``clk`` path,
at 634.3 ps. At commit ``3baead0``, with the units kept as hierarchy, it is
not among the ten worst ``clk`` paths, which start at 712.1 ps.

The unit layouts (see Layout results) confirm these margins with wires, so
none of the four paths is pipelined. In the routed ``mto_ddmtd``, which holds
the merge and the tracker, the worst ``clk`` setup slack at the slow corner is
316.5 ps. In the routed ``mto_tod``, which holds ``mto_tod_pulse``, it is
27.9 ps on the slew remainder path, so the pulse half carry has at least that.
In the routed ``mto_servo`` the clamps are the worst paths of the unit. The
FFW clamp runs from the ``cfg_ffw_max`` input through the limit compare into
``ffw_lim_reg`` with 59.7 ps of slack, and the trim clamp into
``trim_new_reg`` has 62.2 ps, both behind the 768 ps input delay that the
budget gives a ``cfg_*`` port.

Size for place and route
~~~~~~~~~~~~~~~~~~~~~~~~

The default build is about ten times the 40,000 cells that a place and
route run can take, and one port alone does not fit either. A hierarchical
synthesis of ``NUM_PORTS`` = 1 and ``TS_FIFO_DEPTH`` = 8, run once outside
the make targets on an earlier release that already contained the one-step
editor, gave these sizes:

========================  =======
Unit                      Cells
========================  =======
``mto_rxts`` (one port)   32,443
``mto_txts`` (one port)   27,903
``mto_tod``               23,663
``mto_regs``              20,164
``mto_servo``             17,454
``mto_exch``              15,914
``mto_ddmtd`` (one port)  14,189
Top-level glue            2,160
Total                     153,883
========================  =======

Place and route is therefore run unit by unit, with ``NUM_PORTS`` = 1,
``TS_FIFO_DEPTH`` = 8 and ``DDMTD_LOG2N`` = 14, so that the per-port units
are as small as they get. The flow's own synthesis in the layout runs gives
other sizes than this table. The synthesis step of ``make layout`` mapped
``mto_exch`` to 47,166 cells with 9,187 flops, ``mto_servo`` to 22,303
cells and ``mto_ddmtd`` to 13,846 cells.

``mto_exch`` was reduced after that run, with every output unchanged (see
Exchange size in ``doc/design_review.rst``). You measure one unit with the
flow's own synthesis, for example::

   TMPDIR=/tmp TERM=xterm make -C $FLOW_HOME DESIGN_CONFIG=$PWD/syn/mto_exch.mk \
       WORK_HOME=$PWD/build/exch_synth synth

and read ``build/exch_synth/reports/asap7/mto_exch/base/synth_stat.txt``.
Note that the step reports an error after that file is written, when
OpenROAD reads the netlist with the unit SDC (STA-2204 from
``mto_reference_pin``). The error does not touch the figures, and it
appeared in both runs below.

============  ======  =====  ==========
Commit        Cells   Flops  Area (um2)
============  ======  =====  ==========
``e7f2e65``   47,166  9,187  7,061.8
``2106eb4``   29,142  6,086  4,542.6
============  ======  =====  ==========

Unit layout
-----------

Running a unit
~~~~~~~~~~~~~~

You lay out one unit from RTL to a routed and extracted design, and check
it, with::

   make layout UNIT=mto_servo

``make pnr`` is the same target. The target runs the ORFS flow up to its
final report with ``syn/<unit>.mk`` and ``syn/<unit>.sdc``, and then
``make layout-sta``, which reads the routed design with OpenSTA and writes
the sign-off figures. On a shared machine you pin the run and set the number
of threads, for example::

   taskset -c 4-7 make layout UNIT=mto_servo NUM_CORES=4

The ``mto_servo`` run stayed under 1 GB of memory up to global route and
used about 2.8 GB in detailed route. Run one layout at a time.

``make layout-report`` prints one table over every unit found below
``build/layout`` and a verdict for each unit. It fails when a unit misses
sign-off (see Sign-off checks), or when a report, a section or a figure is
missing or cannot be read.

========================  ==============================================
File                      Contents
========================  ==============================================
``syn/unit.mk``           Settings shared by every unit: PDK, corners,
                          synthesis, floorplan and timing repair
``syn/<unit>.mk``         Unit name and the parameters the unit has
``syn/unit.sdc``          Clock periods, port budget and bound procedures
``syn/<unit>.sdc``        Clocks, port classes and bounds of the unit
``syn/layout_sta.tcl``    Sign-off timing and checks of a routed unit
``syn/sta_procs.tcl``     Timing procedures shared with ``syn/sta.tcl``
``syn/layout_report.py``  The table of ``make layout-report``
========================  ==============================================

==============  ================================================  ==================
Unit            Parameters                                        Clocks
==============  ================================================  ==================
``mto_rxts``    ``TS_FIFO_DEPTH`` = 8                             ``clk``, ``rx_clk``
``mto_txts``    ``TS_FIFO_DEPTH`` = 8                             ``clk``
``mto_ddmtd``   ``NUM_PORTS`` = 1, ``DDMTD_LOG2N`` = 14           ``clk``, ``hclk``,
                                                                  ``rx_clk``
``mto_tod``     ``DDMTD_LOG2N`` = 14                              ``clk``
``mto_regs``    ``NUM_PORTS`` = 1, ``DDMTD_LOG2N`` = 14,          ``clk``
                ``TS_FIFO_DEPTH`` = 8
``mto_servo``   ``NUM_PORTS`` = 1, ``DDMTD_LOG2N`` = 14           ``clk``
``mto_exch``    ``NUM_PORTS`` = 1                                 ``clk``
==============  ================================================  ==================

Everything is written below ``build/layout/<unit>``. The ORFS results,
reports and logs are in ``results``, ``reports`` and ``logs``. The sign-off
step adds:

=====================================  =====================================
File                                   Contents
=====================================  =====================================
``signoff.txt``                        The figures that the table reads
``setup_wc.rpt``, ``setup_bc.rpt``     Five worst setup paths of every
                                       path group at each corner
``hold_wc.rpt``, ``hold_bc.rpt``       Five worst hold and minimum-delay
                                       paths of every path group
``electrical.rpt``                     Slew, capacitance and fanout
                                       violators
``antenna.rpt``                        Antenna check of the routed nets
``unrouted.rpt``                       Signal nets without routed wire
                                       (empty when clean)
``check.rpt``                          Unclocked or unconstrained points
                                       (empty when clean)
``commit.txt``                         Commit that the run was started on
=====================================  =====================================

Port budget
~~~~~~~~~~~

A unit run keeps the block's clocks and the bounds of every crossing that
lies inside the unit, and times every other port against the clock of its
domain. A port between two units is shared as follows. The time that the
sender uses from its clock edge to its output port and the time that the
receiver uses from its input port to the capturing flop add up to no more
than the period less the wire allowance (W = T/10 = 256 ps). The allowance
covers the wire between the units and the clock skew between them. Each side
is constrained with the other side's share plus W as its external delay.

=======================================  ============  ============  ====================
Port class                               Sender share  Receiver      External delay,
                                                       share         output / input
=======================================  ============  ============  ====================
Driven straight from a flop: ``cfg_*``   512 ps (T/5)  1792 ps       2048 ps / 768 ps
and the record FIFO pops
(``*_fifo_pop``) of ``mto_regs``, and
the TOD commands (slew, align, trim,
step and pending step) of ``mto_servo``
and ``mto_regs``
Every other port between units           1152 ps       1152 ps       1408 ps / 1408 ps
Wired straight to a block port           as the block  as the block  640 ps (T/4)
=======================================  ============  ============  ====================

The minimum input delay is 50 ps, one clock-to-Q, and a sender's outputs
must not change earlier, so the minimum output delay between units is
-50 ps. A port wired straight to a block port keeps the block's minimum
delays (50 ps in, 0 ps out). A port that goes both to a block port and to
another unit, such as ``tod_sec``, takes the budget between units, which is
the tighter of the two. Because every sender of a flop port is checked
against its short share in its own run, the uneven split is verified on
both sides. The TOD commands joined this class when the ``mto_tod`` layout
showed the 64-bit remainder add behind ``s_slew_add`` needing about
1,560 ps at the slow corner, more than the even share. The FIFO pops joined
it when the ``mto_txts`` layout showed the pop going through the record
FIFO's read count straight to the ``cnt_inc`` output, a path that passes
through the unit without a flop and so needs both shares of an even split.
With the pop in the flop class that path keeps 384 ps less the logic.

Every external delay is referred to the clock arrival at one flop of the
unit in the port's domain (``set_input_delay -reference_pin``), the first
clock pin of that domain in name order, and not to the ideal edge at the
unit's clock port. In the assembled block the sender's flops sit behind a
clock tree that is balanced with the receiver's, so at each corner the
unit's own insertion delay stands for the sender's. A fixed latency on a
virtual clock would not follow the corner, because the tree is faster at the
fast corner, and would make the hold checks of the inputs optimistic there.
Before clock tree synthesis both arrivals are ideal and the budgets are the
same as in the table. Referred to the ideal edge instead, hold repair padded
every input path by the whole insertion delay, about 250 ps in ``mto_exch``,
and the output budgets grew by the same amount.

The Gray copies of the core cycle counter and the first flops of their RX
synchronizers are both in ``mto_ddmtd``, and so are the DDMTD samplers and
the clock ports that they sample. Every bound of the table in Constraints
therefore lies inside one run. The synchronizers were moved because
``mto_ddmtd`` and one ``mto_rxts`` together would be about 46,000 cells
(13,846 and 32,443), twice ``mto_servo``, whose run took about 1.5 hours to
reach detailed route on four shared cores. The move adds 24 flops to
``mto_ddmtd`` for each port and removes them from ``mto_rxts``.

Sign-off checks
~~~~~~~~~~~~~~~

``syn/layout_sta.tcl`` reads the final database of ORFS with the SPEF that
OpenRCX extracted after detailed route, at the slow and the fast corner with
propagated clocks. A unit is signed off when:

- setup and hold slack is at least zero on every clock at both corners,
- the slack of every named bound is at least zero at both corners after hold
  repair (the Gray copies, the sampler delay and the sampler skew, all in
  ``mto_ddmtd``),
- every signal net with two or more terminals has routed wire in the final
  database,
- the detailed router leaves no DRC violation,
- no net fails the antenna check, and no pin exceeds its maximum slew,
  capacitance or fanout,
- ``check.rpt`` is empty.

The script writes every report and ``signoff.txt`` first, and the last line
of ``signoff.txt`` is the number of misses. It then prints one line for each
miss and exits with an error, so ``make layout-sta`` and ``make pnr`` fail.
``make layout-report`` counts the misses again from the figures and fails
when its count differs. A check that cannot run (a missing file or bound, or a
router log that disagrees with the DRC report) stops the script at once.

The sampler skew of port p is the skew between the sampler of ``rx_clk[p]``
and the sampler of ``clk`` in ``u_sampler``, at each corner::

   e = (A_D(rx_clk[p]) - A_CK(rx_clk[p])) - (A_D(clk) - A_CK(clk))

A_D is the late arrival at the sampler's D pin of the clock edge that leaves
the clock port at time zero, and A_CK is the late ``hclk`` arrival at the
same flop's clock pin. The skew is taken at the rising and at the falling
edge of the sampled clock, and ``signoff.txt`` gives the one of larger
magnitude for each corner and port (``sampler_skew <corner> <p> <e>``). The
sign-off checks the largest magnitude of e at both corners against
``sampler_skew_max`` (ps), which the unit constraints must set.

Cells, flops and area leave out fill, tap and antenna cells. Utilization
is that area over the core area.
The hold buffer count is the sum of what every repair step of the flow
reports in its log, and the insertion delay is the earliest and latest clock
arrival at the flops of each clock over both corners.

Fast-corner arcs of XOR and half-adder cells
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The fast-corner SIMPLE library of the platform gives the XOR and XNOR cells
and the ``SN`` output of ``HAxp5`` one more arc per input than the
slow-corner library: a non-unate arc without a ``when`` condition, beside the
positive-unate and negative-unate arcs that both libraries give with their
conditions. OpenSTA links every instance to the slow-corner cell and times
the fast corner only on the arcs that the slow-corner cell also has, so it
drops the extra arc and warns (STA-1111). The dropped arc carries the tables
of one of the two conditional arcs and applies them to both input edges.
The conditional arcs that stay still time every input-to-output transition,
each with the table of the input state in which it occurs, and OpenSTA
ignores the conditions when it times them. The fast-corner hold figures
therefore hold on paths through these cells, by the same arcs the slow
corner uses. They are less pessimistic than a tool that also times the
unconditional arc. A register-XOR-register path timed with the fast
library alone had 1.2 ps less hold slack than in the two-corner setup, and
the largest difference between a conditional table and the unconditional one
is 34 ps at the largest slew and load of the tables.

Layout results
~~~~~~~~~~~~~~

The table below is the output of ``make layout-report`` over the runs of the
commits it names, made with ``make layout UNIT=<unit>`` one unit at a time and
timed with the sign-off of this release (``make layout-sta UNIT=<unit>``).
Slacks, insertion delays and the sampler skew are in ps.

.. code-block:: text

   =========  =======  =====  =====  ========  ======  ======  =========  ========  ========  =======  =======  ========  ========  ============  ========  ===  ========  =======  ====  ===  ======
   Unit       Commit   Cells  Flops  Area um2  Util %  Clock   Insertion  Setup WC  Setup BC  Hold WC  Hold BC  Gray min  Gray max  Sampler skew  Hold buf  DRC  Unrouted  Antenna  Slew  Cap  Fanout
   =========  =======  =====  =====  ========  ======  ======  =========  ========  ========  =======  =======  ========  ========  ============  ========  ===  ========  =======  ====  ===  ======
   mto_rxts   dc02a19  31577  6459   4886.6    41.4    clk     121-246    238.7     317.2     27.8     14.6     n/a       n/a       n/a           0         0    0         0        0     0    0
                                                       rx_clk  106-202    667.1     941.5     49.6     32.9
   mto_txts   dc02a19  24401  4320   3813.4    41.2    clk     107-208    239.6     317.6     41.0     14.8     n/a       n/a       n/a           119       0    0         0        0     0    0
   mto_ddmtd  9753a06  13912  2534   2202.5    41.4    clk     96-210     384.5     536.8     19.5     14.5     7.6       40.7      0.8           6         0    0         0        0     0    0
                                                       hclk    58-119     132.6     116.0     65.1     33.5
                                                       rx_clk  51-98      40.7      183.5     76.3     7.6
   mto_tod    dc02a19  30684  6959   5190.9    41.6    clk     130-243    37.7      625.8     55.7     13.6     n/a       n/a       n/a           0         0    0         0        0     0    0
   mto_regs   dc02a19  27864  4053   3804.3    42.5    clk     109-209    127.3     419.8     82.7     14.1     n/a       n/a       n/a           0         0    0         0        0     0    0
   mto_servo  ff1ccc7  22434  3529   3305.0    41.1    clk     105-199    57.6      388.8     52.2     12.7     n/a       n/a       n/a           0         0    0         0        0     0    0
   mto_exch   dc02a19  29919  6086   4768.6    42.1    clk     128-242    313.6     749.1     22.8     14.0     n/a       n/a       n/a           0         0    0         0        0     0    0
   =========  =======  =====  =====  ========  ======  ======  =========  ========  ========  =======  =======  ========  ========  ============  ========  ===  ========  =======  ====  ===  ======

Every unit is signed off. ``mto_ddmtd`` and ``mto_servo`` were laid out
again on the commits of their last RTL changes, and the other five units,
whose RTL has not changed since, on commit ``dc02a19``. The worst path of
``mto_servo`` now runs from the ``cfg_align_max`` input into ``align_reg``.
Its switchover is judged from the registered ``commit_handover`` in cycle
E + 2, and its first product starts in cycle E + 3, so the input no longer
reaches ``setpoint_new_reg`` in one cycle. On commit ``dc02a19`` that path
missed setup by 50.6 ps. ``mto_txts`` needed 119 hold buffers,
``mto_ddmtd`` 6 and the other units none. The runs took 8 minutes
(``mto_ddmtd``) to 20 minutes (``mto_rxts``) on four or five cores, with a
peak of 6.7 GB (``mto_ddmtd``) to 12.3 GB (``mto_rxts``) in detailed route.
Both sampler flops of ``mto_ddmtd`` sit on one ``hclk`` leaf buffer, and the
sampler skew is -0.8 ps at both corners. A run of the same unit without the
pin group and the sampler placement gave -12.2 ps. An earlier ``mto_ddmtd``
run, with the external delays referred to the ideal clock edge, needed 1,741
hold buffers.

What the unit runs do not cover
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Note that a path between two units is covered only by the budgets of its
two ports. The top-level glue (the ``link_up`` synchronizers and the gates
between units, 20 cells in ``make synth`` at commit ``3baead0``) is not laid out, and neither are the wires
and buffers between the units, nor the clock tree from the block's clock
ports to the units. The difference in clock insertion delay between two
units is assumed to fit in the wire allowance together with the wire. The
units are laid out at one port, ``DDMTD_LOG2N`` = 14 and ``TS_FIFO_DEPTH``
= 8 only, so the register file macros of the deeper FIFOs are not placed in
any run. The bounds of the Gray copies and the samplers include the clock
insertion inside ``mto_ddmtd`` but not the top-level clock tree that feeds
it, and must be checked again on an assembled top level.

The reference flop stands for the sender's flops only as far as the
top-level clock tree balances the units against each other. The difference
between the insertion delays of two units' flops must fit in the wire
allowance together with the wire, and ``make layout-report`` prints the
insertion delay range of every clock of every run so that the units can be
compared.
