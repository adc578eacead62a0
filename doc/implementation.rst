Implementation
==============

Chenzhou-ACL is implemented on the ASAP7 PDK with OpenROAD-flow-scripts
(ORFS). ``make synth`` synthesizes the whole design at the ``default``
build one unit at a time, links the netlists and times them at the slow corner
with OpenSTA (Top-level timing). ``make pnr`` takes every layout top at the
``min`` build through the stock ORFS flow to a routed and checked layout,
optimized at the slow corner and signed off at the slow and fast corners,
then runs the gate-level checks and checks that no logic lies outside the
layout tops (Layout tops). Each target fails when any of its checks fails,
and both run outside the per-landing CI. You need ``FLOW_HOME`` pointing at
the ``flow`` folder of an ORFS install, and you should set ``BUILD`` to a
folder outside the repository.

Constraints
-----------

Every layout top and the whole design use one config (``syn/config.mk``) and
one SDC (``syn/cz_acl.sdc``). The clock is 333 MHz, and every port has
separate minimum and maximum delays.

========================  =========
constraint                value
========================  =========
clock period (``clk``)    3000 ps
clock uncertainty, setup  50 ps
clock uncertainty, hold   20 ps
input delay, maximum      1200 ps
input delay, minimum      50 ps
output delay, maximum     1200 ps
output delay, minimum     -50 ps
========================  =========

The minimum delays are one hold budget seen from both sides of a port. A
top's outputs must not change until 70 ps after the clock edge (the
negative minimum output delay and the 20 ps hold uncertainty), and a top's
inputs are taken to change no earlier than 50 ps after the edge. Two
neighbours that each pass their own hold checks therefore also pass a path
between them, provided that they meet through wires and that the clock
reaches their two reference flops within 40 ps of each other (the 20 ps
left between the two figures and the receiving side's own 20 ps of hold
uncertainty). The SDC stops with an error if the two minimum figures are
changed apart. A positive minimum on both sides would let the driving and
the receiving top each count the same 50 ps, and no layout would check the
path between them.

The maximum delays do not add up in the same way. Each side of a boundary
may take 1,750 ps of the period, so a path that is combinational on both
sides is checked only by ``make synth-top``, at the slow corner with an
ideal clock and before placement. Most unit outputs come straight from a
flop for this reason (Synthesis and slow-corner timing).

Every cell of the design lies in a layout top, and the top and the
wrappers between the units hold wiring only (``make pnr-coverage``, Layout
tops). The wires between the tops, among them the reset net from the
block control to every unit, are in no layout, because no flow assembles
the tops (Known issues).

The block's own ports carry the same budgets. If you integrate the block,
the logic that drives its inputs must hold them for at least 50 ps after
the clock edge at the block's flops and settle them within 1,200 ps of it.
The SDC asks the block to hold its outputs for at least 70 ps after the
edge and to settle them within 1,750 ps, so that your logic has 1,200 ps of
the period after the 50 ps setup uncertainty. Each output is checked
against these figures in the layout of the unit that drives it
(``acl_parser_ready`` in the block control, for example), with the wire
from the unit to the block's edge left out.

Hold has its own uncertainty of 20 ps, because hold is checked on one
clock edge. With the 50 ps of setup, a direct flop-to-flop step (about 61 ps
of data delay at the fast corner) would need about two ``BUFx2`` hold
buffers, more than the resizer's limit of 20% of the instances in a top
made mostly of pipeline flops.

The port delays are given against the clock at the clock pin of one of the
top's own flops (``-reference_pin``), not against the ideal clock. The flops
on the other side of a unit's ports hang on the same balanced tree, so they
see the clock when the unit's flops do. Against the ideal clock, every input
would miss hold by the whole insertion delay once the tree is built, and
every output would gain that much. A virtual I/O clock with a source latency
equal to the expected insertion delay does the same job at one corner, but
it carries one latency for both, while the tree is faster at the fast
corner (about 600 ps against 900 ps to the result resolver flops after clock tree
synthesis). The reference pin is timed at each corner with its own tree delay.
Before clock tree synthesis the reference pin sees the ideal clock like
every other flop.

Before placement the reset tree is a single unbuffered net, so ``make synth``
times data pins only. It cuts the paths through the driver of the
synchronized reset for the whole design, or from the ``rst_n`` port for a
unit alone. These cuts are made in ``syn/top_sta.tcl`` and
``syn/synth_sta.tcl`` and not in the SDC, so the layout times recovery and
removal on the buffered reset tree. They are the only timing exceptions.
``make synth`` reports port paths in their own groups (``feedthrough``,
``inputs``, ``outputs``) apart from the internal group ``clk``, and fails on
a negative setup slack in any group.

The config sets these beyond the platform defaults.

=============================================  ==========================================
setting                                        reason
=============================================  ==========================================
``PLACE_DENSITY`` 0.50, ``CORE_UTILIZATION``   room beside the logic for the hold
40                                             buffers that repair inserts
``HOLD_SLACK_MARGIN`` 20 ps                    routed parasitics do not reopen a hold
                                               path repaired to exactly zero
``DONT_USE_CELLS``, the weak cells listed by   the platform's ``*xp*`` pattern also bars
name without ``HB1xp67`` to ``HB4xp67``        the hold buffers, which left hold repair
                                               with ``BUFx2`` (about 13 ps at the fast
                                               corner against 34 ps for ``HB4xp67``)
``DIE_AREA``, ``CORE_AREA`` and                the RAMs of the result resolver (27),
``MACRO_PLACEMENT_TCL`` for                    the epoch controller (12), the update
``cz_result_resolver``, ``cz_epoch_ctrl``,     engine's front end (32) and a hit
``cz_update_front`` and                        counter group (16) are placed by
``cz_hit_counter_group``                       ``syn/macro_array.tcl`` in a die sized
                                               to them, see below. The front end's
                                               RAMs are 94% of its area, so at 40%
                                               utilization its die was 537 um wide
                                               and its router needed 22.2 GB
``CELL_PAD_IN_SITES_GLOBAL_PLACEMENT`` 2,      the logic of a macro top gathers in one
``CELL_PAD_IN_SITES_DETAIL_PLACEMENT`` 1 and   part of the die, where the global router
``CZ_LAYER_ADJUSTMENT`` (M2 0.5, M3 0.4) for   put its wire on M2 and M3 and left M4 to
the macro tops                                 M7 nearly empty, see Routing the macro
                                               tops
``HOLD_SLACK_MARGIN`` 70 ps for the macro      the result resolver's action RAM address
tops                                           pins lost 42 ps of BC hold slack between
                                               global and detailed routing and ended at
                                               -22.1 ps with the 20 ps margin, because
                                               hold repair sees only the global route
                                               parasitics
``BUFFER_PORTS_ARGS`` (a ``BUFx2``             ``buffer_ports`` otherwise picks the
port buffer) for                               smallest buffer that the dont-use list
``cz_hit_counter_bank``                        allows, a hold buffer, and on the bank's
                                               feedthrough from ``inject`` to
                                               ``group_write_code_p5`` the two port
                                               buffers (``HB2xp67`` and ``HB3xp67``)
                                               took 112 ps of its 550 ps budget
``POST_FINAL_REPORT_TCL``                      writes the per-corner sign-off report
                                               (``syn/pnr_signoff.tcl``)
=============================================  ==========================================

The clock tree options are the ORFS defaults, except that the descriptor
reader is built without dummy loads (``-dont_use_dummy_load``). With them,
on the RTL after the injection mask change, CTS put one of its 400 dummy
loads in the 4 um channel between two buffer RAMs, which their 2 um halos
fill, and detailed placement stopped on it (DPL-0036). Left to the macro placer, the
27 action RAMs of the result resolver spread around a 484 um die, away from
the flops, and their clock pins arrive about 470 ps after the flops, which
hold repair cannot recover. Buffering each macro clock pin like a flop
cluster (``-macro_clustering_size 1``) stops OpenROAD 26Q2 clock tree
synthesis with a segmentation fault, and the other options give a larger
skew. The table gives the skew (``report_clock_latency``) and the worst
hold slack after ``clock_tree_synthesis`` on the placed resolver, before
any repair.

=================================================  ==========  ==================
clock tree options beyond the defaults             skew        worst hold slack
=================================================  ==========  ==================
none (the defaults)                                471.8 ps    -134.8 ps
``-macro_clustering_size 2``                       816.6 ps    -201.6 ps
``-macro_clustering_max_diameter 20``              852.9 ps    -308.3 ps
``-distance_between_buffers 50``                   584.9 ps    -252.9 ps
=================================================  ==========  ==================

``-delay_buffer_derate`` (0, 2 and 4), ``-balance_levels`` and a macro
cluster diameter of 50 build the same tree as the defaults, so the skew is
set by the floorplan. ``syn/macro_array.tcl`` places the macros in
two tiers of pairs whose pin edges face narrow cell channels, with the clock,
enable and address pins of both tiers facing a middle band, in a die sized to
the array (425 x 370 um for the resolver). A hit counter group's 16
register files stand in two tiers of four pairs (135 x 85 um) in a
160 x 110 um die, which leaves about 11 um around the array for the port
registers and hold buffers. On the resolver the macro clock
pins then arrive about 460 ps before the flops, which hold repair recovers
(Layout results).

Routing the macro tops
~~~~~~~~~~~~~~~~~~~~~~

Detailed routing of the macro tops is slow because their dies are
large for their logic, because the build machine is shared, and because each
top puts all its logic in one cluster. The config can address only the last.

The router works the die in tiles of about 4 um, and every tile that a net
crosses costs set-up time and memory however little it holds. A die sized to
the macro array is large for the logic in it. The epoch controller's die
(192 x 370 um) is three times the bucket bank group's for about the same
number of cells, and the resolver's is seven times as large. With only its macro nets kept, the epoch controller's
first pass took about 0.23 s per tile on one thread of the loaded machine.
The router keeps the tiles of a batch in memory until the batch ends, so its
memory rises with the tiles it has covered, and one thread does not keep it
low. On one thread the epoch controller went from 1.1 GB before routing to
past 2.8 GB within two minutes of its first pass.

While ``make pnr`` routed ``cz_bucket_control`` with six threads, the router
averaged 1.4 cores at a load average of 17 to 20 on the eight-core build
machine, so a pass took about four times as long as on an idle machine.

Pin access is not the cause. Every macro pin sits on M4 at the macro edge
and gets a planar access point (1,053 on the epoch controller, none
missing), and so does every standard cell pin. Nor is the congestion
unusual. The global router found no overflow and used 3.9% of the routing
resources on the epoch controller, and in the densest 5 um square its route
guides take 82% of the M2 tracks and 70% of the M3 tracks, against 95% and
72% on the bucket bank group, which routes. What differs is that the logic
of a macro top sits in one cluster (the lower right of the epoch controller,
two channels of the resolver) while M4 to M7 stay nearly empty.

The macro tops therefore pad every cell by two sites on each side in
global placement and by one in detailed placement, and they derate M2 to 50%
and M3 to 40% of their tracks for the global router
(``CZ_LAYER_ADJUSTMENT``, which ``syn/macro_array.tcl`` applies at
floorplan). The table compares the epoch controller before and after, each
from ``make pnr PNR_TOP=cz_epoch_ctrl PNR_STAGE=grt NUM_CORES=1`` (commits
``b23f8aa`` and ``bdf995c``). The bin figures are taken from the placed
database and the route guides.

=======================================  ==========  ==========
figure (epoch controller, ``min``)       before      after
=======================================  ==========  ==========
densest 5 um bin, cell density           0.60        0.43
densest 5 um bin, signal pins            371         269
densest 5 um bin, M2 and M3 tracks       82%, 70%    54%, 55%
global route demand on M4 to M7          24%         30%
global route wire length                 203.5 mm    231.1 mm
global route overflow                    none        none
hold buffers, clock tree                 152         112
hold buffers, global route               0           5
worst setup slack after global route     +74.8 ps    +63.5 ps
worst hold slack after global route      +21.5 ps    +20.8 ps
pin access, CPU time                     8.6 min     0.4 min
=======================================  ==========  ==========

The router runs pin access again before its first pass, so padding saves
that time twice. The resolver and the hit counter group take the same
settings on the strength of this comparison. Padding takes the resolver's
densest 5 um bin after placement from 0.54 of cell area and 349 signal pins
to 0.41 and 195. With the settings (``make pnr PNR_TOP=cz_result_resolver
PNR_STAGE=grt NUM_CORES=1``, commit ``cf8fba0``) its global route has no
overflow and uses 3.9% of the routing resources, with 45% of the demand on
M6 over the RAMs. Clock tree synthesis inserts 415 hold buffers and global
route 16 more, and the worst setup and hold slack after global route are
+398.5 ps and +20.3 ps. All 2,300 macro pins get a planar access point, and
pin access takes 18 s of CPU time. Before its RAM groups moved out, the
hit counter bank held all 256 register files in a 600 x 430 um die and had
no placement with the settings. Its global placement (``make pnr
PNR_TOP=cz_hit_counter_bank PNR_STAGE=place NUM_CORES=1``, commit
``f4e7017``) reached iteration 290 with an overflow of 0.48, against the
target of 0.10, and was then stopped to leave memory for another layout.
Since the split, the bank logic and one RAM group are laid out apart, and
both route (Layout results).

The short routing probes above were stopped at a 2.8 GB limit within a few
minutes of their first pass, because a full run needs more memory than the
build machine can spare beside other layouts. Layout results gives the state
of each macro top.

Memories
--------

The RAM wrappers (``cz_ram_1p``, ``cz_ram_1r1w``) keep an array of at most
4096 bits in flops. A larger one is tiled onto ASAP7 macros under
``SYNTHESIS``: one-port arrays onto ``fakeram7_*``, 1R1W arrays onto
``fakeregfile_*``. Both wrappers take the macro from ``pick_macro()`` in
``cz_ram_pkg``, which holds one table of both macro kinds. It charges each
tile its bits plus 8192 bits of overhead and picks the macro of the wrapper's
kind with the lowest total, so fewer, fuller macros win. On a tie the macro
listed first in the table is taken.

==================  =======  ============================================  ================================
unit                build    array                                         macros
==================  =======  ============================================  ================================
cz_bucket_match     min      slot bank, 64 x 377 bits (8 per lane)         2 ``fakeram7_64x256`` each
cz_bucket_match     min      visibility, 64 x 22 bits                      none (1408 bits in flops)
cz_bucket_match     default  slot bank, 512 x 377 bits (16 per lane)       4 ``fakeram7_256x256`` each
cz_bucket_match     default  visibility, 512 x 39 bits                     4 ``fakeram7_256x32`` per lane
cz_result_resolver  any      action table, 16,640 x 86 bits                27 ``fakeram7_2048x39``
cz_hit_counters     any      counter group, 1,024 x 96 bits (16 a lane)    16 ``fakeregfile_128x64`` each
cz_ring_fetch       any      descriptor buffer, 128 x 780 bits             13 ``fakeregfile_128x64``
==================  =======  ============================================  ================================

Running the flow
----------------

``make synth`` and ``make pnr`` run the whole design. Pick one top instead
with ``SYNTH_TOP`` or ``PNR_TOP``, and another size with ``SYNTH_BUILD`` or
``PNR_BUILD``, one of the shipped builds of the Makefile. Each top takes only
the build parameters it declares.

=======  =====  ======  =====  ========
build    TREES  LEAVES  SLOTS  OVERFLOW
=======  =====  ======  =====  ========
default  4      512     16     128
min      2      64      8      32
max      8      4096    32     256
=======  =====  ======  =====  ========

For example::

    make synth BUILD=/path/out
    make pnr BUILD=/path/out
    make synth BUILD=/path/out SYNTH_TOP=cz_placement SYNTH_BUILD=max
    make pnr BUILD=/path/out PNR_TOP=cz_result_resolver NUM_CORES=4
    make pnr BUILD=/path/out PNR_TOP=cz_result_resolver PNR_STAGE=grt
    make pnr-release BUILD=/path/out PNR_UNITS="cz_regs cz_tree_index"

Results land in ``$(BUILD)/synth`` or ``$(BUILD)/pnr`` under
``results/asap7/<top>/<build>``, with the reports beside them under
``reports`` and ``logs``. ``make synth SYNTH_TOP=<top>`` also writes
``<top>_<build>_sta.log``, and it prints the wall time and peak memory of the
Yosys step, the worst path of each timing group, and the cell, flop and macro
counts. Yosys runs with ``TMPDIR=/tmp``, because its ABC step can hang on a
long temporary path.

``make pnr-check`` reads the ORFS reports of every layout top and prints,
per top, whether every net is routed, the router DRC count and the worst
setup and hold slack at the WC and BC corners, each with PASS or FAIL, and
then the verdict of the top. The DRC
count is the last violation count in the detailed-route log
(``5_2_route.log``). The routed flag and the slacks come from
``6_signoff.rpt``, which the final report step writes with OpenROAD's
``design_is_routed`` and ``report_checks -scenes <corner>``. Setup includes
recovery and hold includes removal. A missing report, a missing figure or a
line it cannot parse fails the top, and any failing top makes the target
fail. An endpoint that OpenSTA flags as violated fails the top even where
the printed slack rounds to 0.00. A route log older than the synthesized
netlist of its top, or a sign-off report older than the route log, fails
the top too, because it is left from an earlier run.
``make pnr-release`` clears the stage folders of each layout top, lays it
out, goes on past a top whose flow stops and then runs ``make pnr-check``
over all of them. It fails if any top's flow stopped or any top fails the
check. You can set ``PNR_UNITS`` to a subset. ``make pnr`` runs ``make pnr-release`` over
every layout top, then ``make gate-reset`` and ``make gate-test`` (Gate-level
checks) and ``make pnr-coverage``, goes on past a failing step and fails if
any step failed. ``make pnr-coverage`` synthesizes the top's own logic at
``min`` with every layout top as a black box (step 2 of Top-level timing)
and fails if any cell other than a tie cell remains outside the black boxes,
because such a cell is in no layout. A tie cell only straps a unit input,
which is a port of that unit's layout. ``make pnr PNR_TOP=<top>`` lays out
one top and ends in ``make pnr-check`` of it, unless ``PNR_STAGE`` stops it
early.

``make pnr-release`` runs several tops at once under a memory budget. Each
top has a memory figure in GB (``PNR_MEMORY_<top>`` in ``syn/syn.mk``), its
peak in Layout results rounded up, plus 1 GB, or an estimate for a top with
no result there. A top starts only when its figure fits in what the running
tops leave of ``PNR_MEMORY_BUDGET``, which defaults to the machine's total
memory less 2 GB (``PNR_MEMORY_RESERVE``).
The largest waiting top that fits starts first, and a top larger than the
budget runs alone. At most ``PNR_JOBS`` tops (4 by default) run at once,
and ``PNR_JOBS=1`` lays them out one at a time. Every run takes
``NUM_CORES`` threads, which is every core unless you set it, so the runs
share the cores. Lower the budget when other jobs share the machine,
because the kernel kills a layout that runs out of memory (Known issues).

Each top writes its flow output to ``$(BUILD)/pnr/logs/<top>.pnr.log``. The
console gets one line when a top starts, with the budget taken and the
memory available, and one when it ends, with its exit status, wall time and
peak memory. The last 20 lines of the log of a top whose flow stopped are
printed below its line.

Layout tops
-----------

The whole design is past 40,000 cells at every build, because the rule
directory (32,768 words), the two action tables (16,640 words each), the two
counter banks (16,384 words each) and the free list are sized by the rule
count and do not shrink with TREES, LEAVES, SLOTS or OVERFLOW. The release
flow therefore lays out the design unit by unit at the ``min`` build, from
the same config and SDC. A layout of about 60,000 ASAP7 cells takes about 18 GB,
so every layout top is meant to stay under about 50,000 standard cells after
synthesis. A macro counts as one cell.

Five units are split along physical lines for this. The overflow array is
grouped eight entries at a time (``cz_overflow_group``, with its own entry
flops, compare logic for both lanes and the first three reduction levels),
and the group winners are reduced by one ``cz_priority_tree`` per lane. A
bucket match lane is laid out as its bank groups (``cz_bucket_bank_group``,
two slot banks with their port registers, RAMs, SECDED decode and slot
compare) and its lane control (``cz_bucket_control``, the port schedule, write
queue, visibility RAM, scrubber, key copies and reduction), and the logic
that the two lanes of a tree share is a top of its own
(``cz_bucket_shared``, the re-cut read queue, lane grant and return path,
the ECC event merge and the status joins). A lane's hit
counters are laid out as the bank logic (``cz_hit_counter_bank``, the
choice of operation, the read-modify-write pipeline with its forwarding,
SECDED encode, injection and decode, and the scrubber) and its 16 RAM groups
(``cz_hit_counter_group``, each 1,024 words on 16 register files with their
port registers), and the host side of both lanes is ``cz_hit_counter_host``.
The ring fetch is laid out as its descriptor reader
(``cz_descriptor_reader``, the ring state, read channels, read burst queue,
descriptor buffer and command register) and its completion writer (``cz_completion_writer``, the record
buffer, write burst queue, write channels and CPL_TAIL). The update engine is
laid out as its four parts: the front end (``cz_update_front``, decode,
payload FIFO and rule directory), the placement (``cz_placement``), the
back end (``cz_update_back``, the queue ahead of issue, the back pipeline,
the write stages, the completion FIFO, the lane write queues and the SECDED
encode and select of every table write) and the re-cut sequencer
(``cz_update_recut``, with the merge of the re-cut words of every tree).
None of the splits
changes the behaviour or the stage of any result, except that the update
engine's parts register the flags that pass between them, which moves some
of the engine's events by a cycle (Microarchitecture, Update path).

The wrappers that assemble the units (``cz_acl_top``, ``cz_bucket_match``,
``cz_bucket_lane``, ``cz_overflow_array``, ``cz_hit_counters``,
``cz_update_engine`` and ``cz_ring_fetch``) hold wiring only. The block
control (``cz_acl_control``, the reset synchronizer, the parser ready flop
and the joins of the units' done and empty flags) is a layout top like the
others, and so is the key intake with the lane input register.
``make pnr-coverage`` checks that no cell of the synthesized design lies
outside the layout tops.

The layout tops are listed below in the order of ``PNR_UNITS``.

=========================  ==============================================
top                        unit covered
=========================  ==============================================
``cz_key_intake``          key intake with the lane input register, one lane
``cz_tree_index``          tree index, one lane
``cz_priority_tree``       overflow array reduction, one lane (4 inputs)
``cz_hit_counter_host``    hit counters, host requests and responses
``cz_bucket_bank_group``   bucket match, two slot banks of one lane
``cz_overflow_group``      overflow array, eight entries
``cz_bucket_control``      bucket match, lane control
``cz_completion_writer``   ring fetch, completion writer
``cz_descriptor_reader``   ring fetch, descriptor reader
``cz_regs``                registers, ECC event log and AXI4-Lite port
``cz_result_resolver``     result resolver with its action table
``cz_epoch_ctrl``          epoch controller, free list, cleanup
``cz_update_front``        update engine front end with the directory
``cz_placement``           update engine placement
``cz_update_back``         update engine back end with the table write
                           encode and select
``cz_update_recut``        update engine re-cut sequencer
``cz_hit_counter_bank``    hit counters, one lane's bank logic
``cz_hit_counter_group``   hit counters, one RAM group of 1,024 words
``cz_bucket_shared``       bucket match, logic shared by a tree's lanes
``cz_acl_control``         block control and reset synchronizer
=========================  ==============================================

The cells of each top at ``min`` are in the unit table of Top-level timing,
where the largest, ``cz_update_front``, has 63,516 cells (32 macros). The
whole update engine (96,500 cells at ``min`` before it was split) and the
whole ring fetch stay synthesis tops and are not laid out as one.

Synthesis and slow-corner timing
--------------------------------

Every path between flops, and every path into or out of a macro, must meet
the 3.0 ns clock at the slow corner with an ideal clock before placement.
The table gives the worst internal path (group ``clk``) and the worst port
path (groups ``inputs``, ``outputs`` and ``feedthrough``) of each unit at
``default``, and at the other builds where they have been run. Port paths
are timed against the block's port budgets and are pessimistic wherever the
neighbour unit has a flop at the port. Each figure is from ``make synth
SYNTH_TOP=<top> SYNTH_BUILD=<build>`` on the commit given. At ``max`` only
the bucket bank group, the overflow array's two parts and the placement have
a result (Known issues). No row is on the current logic of its unit. The
descriptor reader has since gained the re-cut's reserved-bit check, and the
other units have changed more. Their current figures at ``default`` are those
of ``make synth-top`` (Top-level timing), and ``cz_update_recut`` has no row.

=======================  =======  ========  ========================  ===========  ==============  ==============
top                      build    commit    cells (macros)            flops        internal slack  port-path slack
=======================  =======  ========  ========================  ===========  ==============  ==============
cz_key_intake            default  b2e7318   1,185                     362          +2671.3 ps      +1579.4 ps
cz_tree_index            default  b2e7318   24,067                    390          +2596.2 ps      +1174.1 ps
cz_bucket_match          min      7b90f3d   180,016 (32)              31,720       +1697.7 ps      +1241.1 ps
cz_bucket_match          default  7b90f3d   338,073 (136)                          +546.7 ps       +1163.1 ps
cz_bucket_control        default  7b90f3d   21,110 (4)                3,935        +2296.8 ps      +158.9 ps
cz_bucket_bank_group     default  b2e7318   20,566 (8)                             +1727.1 ps      +1177.5 ps
cz_bucket_bank_group     max      7b90f3d   20,681 (40)               2,752        +913.3 ps       +15.7 ps
cz_overflow_array        default  9b92701   430,753                                +2149.1 ps      +966.3 ps
cz_overflow_group        any      7b90f3d   27,763                    3,634        +2226.9 ps      +1121.2 ps
cz_priority_tree         max      7b90f3d   11,971                    1,542        +2324.5 ps      +1241.9 ps
cz_result_resolver       default  b2e7318   9,668 (27)                1,833        +1434.5 ps      +215.7 ps
cz_result_resolver       min      bcccace   8,896 (27)                             +293.7 ps       +1012.3 ps
cz_hit_counters          default  efc339b   80,720 (512)              5,943        +2144.2 ps      +262.5 ps
cz_hit_counter_bank      default  79a7676   40,062 (256)              2,892        +2142.5 ps      +266.9 ps
cz_epoch_ctrl            default  4335fa7   14,573 (28)               1,468        +1573.3 ps      +258.6 ps
cz_regs                  default  4d1d36e   6,382                     865          +2207.5 ps      +1223.6 ps
cz_ring_fetch            any      7eabd61   57,258 (13)                            +1406.4 ps      +392.7 ps
cz_completion_writer     any      42c7d94   12,751                    2,262        +1883.1 ps      +741.7 ps
cz_descriptor_reader     any      940d033   44,881 (13)               7,724        +1646.8 ps      +561.1 ps
cz_placement             min      151e17e   25,472                                 +2107.0 ps      +965.4 ps
cz_placement             default  49d4f2b   49,752 (16)               841          +2060.3 ps      +897.1 ps
cz_placement             max      49d4f2b   137,035 (256)             1,926        +1115.7 ps      +105.4 ps
cz_update_engine         default  375f59f   143,161 (48)              18,724       +754.9 ps       -135.8 ps
cz_update_front          min      151e17e   44,847 (32)                            +852.6 ps       +185.2 ps
cz_update_front          default  fbb40ce   44,912 (32)               8,631        +818.4 ps       +185.2 ps
cz_update_back           min      151e17e   30,471                    5,992        +2013.1 ps      +233.1 ps
cz_update_back           default  151e17e   50,899                    10,454       +1871.4 ps      +178.6 ps
=======================  =======  ========  ========================  ===========  ==============  ==============

Every unit meets 3.0 ns between flops and into and out of its macros. The
whole update engine at ``default`` (commit ``375f59f``) misses the 550 ps
feedthrough budget from ``epoch_busy`` to ``match_write`` (-135.8 ps) and
``match_push`` (-93.6 ps), through the lane queues' ready flags and rotating
grant, and to ``shadow_read`` (-63.6 ps), through the issue decision. Its
paths from the inputs to flops and macros meet with +642.9 ps and from flops
to the outputs with +693.6 ps. These per-port figures are read from the
netlist with OpenSTA, because the report's port groups overlap. The back end
now registers ``epoch_busy`` before issue and the lane queues, and the whole
engine, which is not a layout top, has no result on the current RTL and none
at ``max``.

The front end, placement and back end of the update engine met their port
budgets at ``min`` and ``default`` in the runs of the table, and the
placement at ``max``. Paths that were inside the
engine before the split pass through a part's ports and are timed against
the budgets, so every flag from a neighbouring part that gates an output is
registered first (the fatal flags, ``tree_empty``, ``epoch_busy``,
``epoch_idle``, the lane queues' full flags, the busy rule IDs, the epoch and
the directory write). The back end registers the placement decision at its
input as stage 5 and writes the shadow, overflow, directory, log and leaf
counter state at stage 6, and the placement applies its own last decision
to the overflow view, so no decision port reaches an output of the back
end. The front end writes the directory from its own registers one cycle
after stage 6. The placement picks the counter RAM write address between a
command and a release by its stage flags alone. ``adjust_tree`` still
selects a scrub write-back against a counter write, and that path to the
write address pins of a tree's 32 macros is the placement's worst port path
at ``max`` (measured before the decision was registered). The worst path
per port was read from each netlist with OpenSTA.

The descriptor buffer holds 128 descriptors on 13 ``fakeregfile_128x64``.
The descriptor reader and the result resolver register ``inject_taken`` with
``cz_inject_once``, so neither has a feedthrough from a RAM write enable to
its port. Every SECDED wrapper and the hit counter bank build the injection
mask from the armed request and the memory match alone, so no write enable
reaches the write-data pins of a RAM. That removed the reader's worst input
path of the survey below, from ``m_axi_rvalid`` to the buffer's write-data
pins (+276.0 ps). The reader's worst input path now runs from
``command_tail`` through the burst limit to ``requested_q`` (+561.1 ps),
and its worst internal path from ``fetch_index_q`` to ``requested_q``
(+1646.8 ps). On commit ``b23f8aa`` the resolver's worst internal path at
``min`` (+293.7 ps) ran from its write queue through the action RAM write
enable net, which synthesis drove from one ``HB1xp67`` to 30 loads. On
commit ``723af8f`` it runs from the priority tree's delayed error flag to
``read_address_s1`` (+543.4 ps).

A path that crosses a layout top's port with no flop on one side is timed in
layout only against the port budgets of the SDC, which leave 550 ps for a
feedthrough. A layout top whose port path misses its budget, or comes
within 100 ps of it, at synthesis therefore gets a register on one side of
that port before its layout is signed off.

The table gives every layout top at ``min`` from ``make synth
SYNTH_TOP=<top> SYNTH_BUILD=min``, run one top at a time. The rows of the
overflow group, the descriptor reader, the update front end, back end and
re-cut sequencer are on the current RTL (commit ``f47edd2``), and the
other rows on commit ``b23f8aa``, before the re-cut, except the result
resolver and the epoch controller, which are on commit ``723af8f``, their
current RTL. That
target reports the worst path of each kind on its own: between flops and
macros (internal), from an input to a flop or macro, from a flop or macro
to an output, and from an input to an output (feedthrough). A top with no
feedthrough has a dash in that column.

==========================  =============  ==========  ==========  ==========  ===========
top                         cells          internal    inputs      outputs     feedthrough
                            (macros)
==========================  =============  ==========  ==========  ==========  ===========
``cz_key_intake``           1,185          +2671.3 ps  +1570.5 ps  +1650.7 ps  \-
``cz_tree_index``           8,974          +2665.2 ps  +1117.4 ps  +1646.9 ps  \-
``cz_priority_tree``        1,734          +2409.1 ps  +1305.4 ps  +1650.8 ps  \-
``cz_bucket_bank_group``    18,835 (4)     +1665.6 ps  +1010.3 ps  +1358.9 ps  +310.4 ps
``cz_overflow_group``       27,599         +2197.7 ps  +1091.2 ps  +1632.5 ps  \-
``cz_bucket_control``       22,367         +2315.2 ps  +1213.3 ps  +1262.4 ps  +145.2 ps
``cz_completion_writer``    12,966         +1871.0 ps  +751.4 ps   +1096.1 ps  \-
``cz_descriptor_reader``    44,931 (13)    +1540.6 ps  +461.9 ps   +1325.3 ps  \-
``cz_regs``                 5,598          +2343.7 ps  +1262.7 ps  +1545.5 ps  \-
``cz_result_resolver``      9,202 (27)     +543.4 ps   +989.1 ps   +1467.7 ps  \-
``cz_epoch_ctrl``           30,750 (12)    +1210.0 ps  +549.4 ps   +1064.4 ps  +170.1 ps
``cz_update_front``         63,516 (32)    +703.6 ps   +696.4 ps   +1109.9 ps  +180.2 ps
``cz_placement``            25,472         +2107.0 ps  +965.4 ps   +1446.2 ps  \-
``cz_update_back``          45,204         +1931.7 ps  +1384.1 ps  +835.2 ps   +261.9 ps
``cz_update_recut``         19,585         +2317.8 ps  +1218.0 ps  +1337.1 ps  +264.9 ps
``cz_hit_counter_bank``     40,197 (256)   +2196.5 ps  +1133.8 ps  +1197.1 ps  +384.4 ps
==========================  =============  ==========  ==========  ==========  ===========

No top comes within 100 ps of a port budget. On the RTL with the re-cut
the update back end first missed its feedthrough budget (-52.6 ps at
commit ``0992957``, from ``recut_shadow_read`` through the issue hold to
``shadow_leaf``), so it now registers the sequencer's shadow flags itself
(Microarchitecture, Re-cut barrier and moves). The worst port path of each top runs between
these points:

==========================  ===========  ===============================================  ===============================================
top                         kind         start                                            end
==========================  ===========  ===============================================  ===============================================
``cz_key_intake``           input        ``in_valid_s1``                                  ``out_lookup_s2[278]``
``cz_tree_index``           input        ``in_lookup_s2[352]``                            ``out_leaf_s3[15]``
``cz_priority_tree``        input        ``in_candidate[135]``                            ``g_level[0].stage_candidate_q[51]``
``cz_bucket_bank_group``    feedthrough  ``bank_memory[10]``                              ``inject_taken``
``cz_overflow_group``       input        ``in_lookup_s3[352]``                            ``g_lane[0].match_s4[1]``
``cz_bucket_control``       feedthrough  ``in_valid_s3``                                  ``port_enable_s3[0]``
``cz_completion_writer``    input        ``completion_size[1]``                           ``beats_left_q[2]``
``cz_descriptor_reader``    input        ``command_tail[2]``                              ``u_read_bursts.entry_q[117]``
``cz_regs``                 input        ``ecc_event[30]``                                ``u_ecc_log.ecc_pick_memory_q[10]``
``cz_result_resolver``      input        ``bucket_candidate[109]``                        ``u_priority_tree.g_level[0].stage_candidate_q[52]``
``cz_epoch_ctrl``           feedthrough  ``match_push_full[0]``                           ``match_write[13]``
``cz_update_front``         feedthrough  ``placement_ecc_event[31]``                      ``ecc_event[10]``
``cz_placement``            input        ``rule_profile``                                 ``leaf[13]``
``cz_update_back``          feedthrough  ``overflow_visibility[18]``                      ``overflow_write[0]``
``cz_update_recut``         feedthrough  ``move_result_status[3]``                         ``shadow_read_ahead``
``cz_hit_counter_bank``     feedthrough  ``inject[27]``                                   ``inject_taken``
==========================  ===========  ===============================================  ===============================================

The closest is the lane control's port schedule (+145.2 ps), from
``in_valid_s3`` through the choice between the lookup and a queued write or
scrub to the port enables, which the bank groups register. In the whole
design the worst path from the tree index through the lane control into a
bank group's port registers has +2207.2 ps. The feedthroughs of the bank
group and the hit counter bank start at the strapped memory identifier or
the injection request. The update back end's runs from the overflow array's
visibility bits through the read-modify-write of an overflow clear, and in
the whole design both of its ends are flops of the overflow array, with
+2269.7 ps (Top-level timing). No synthesis took more than 408 MiB, the
largest being ``cz_hit_counter_bank`` (408 MiB) and ``cz_update_front``
(405 MiB).

The overflow array at ``max`` (about 850,000 cells) is synthesized as its
two parts, ``cz_overflow_group`` and ``cz_priority_tree`` with 32 inputs,
because the whole array takes 118 minutes at ``default`` already. The overflow
group takes no build parameter, so its row holds at every build.

Yosys merges register copies that have the same inputs, so the per-bank
port registers and key copies of the bucket match come out as one set when
the whole bucket match is synthesized flat. At ``default`` the worst path of
that run is one write-enable flop driving 68 macro pins through one inverter.
The copies stay apart where each bank group and the lane control are
synthesized or laid out as tops of their own. The hit counter groups keep
their address copies apart because each copy loads under its own group's
enable.

Whole design at full size
~~~~~~~~~~~~~~~~~~~~~~~~~

A flat ``make synth`` of ``cz_acl_top`` at the ``default`` build is not
used, because it cannot finish on the 24 GiB, 8-core build machine in two
hours. ``make synth-top`` times the whole design from unit netlists instead
(Top-level timing). The units add up to well past two million cells:
four bucket matches of 338,073 cells each, the overflow array (430,753),
the hit counters (80,720), two tree indexes, two result resolvers, the
update engine, the epoch controller, the ring fetch and the register block.
At ``min`` the whole top takes about 9 minutes in ``make gate-synth`` with
hierarchical synthesis (below).

Gate-level checks
~~~~~~~~~~~~~~~~~

The gate-level checks run on the netlist of the whole design at the ``min``
build, outside the per-landing CI. ``make gate-synth`` synthesizes it
through ORFS with ``SYNTH_HIERARCHICAL=1``, so that ABC maps one module at a
time with the same ASAP7 cells, macros and ABC script as the layout flow.
The slang frontend gives every instance a module of its own, so before
synthesis ``syn/gate_dedup.tcl`` (the ORFS ``SYNTH_CANONICALIZE_TCL`` hook)
merges the modules whose RTLIL is equal up to the generated names. At
``min`` it merges 501 instance modules into 109, and each unit is then
mapped once and shared by its instances, as the units of ``make synth-top``
are. A module that differs in any constant, width or connection is kept on
its own. ``syn/gate_flatten.tcl`` then expands the netlist module by module
into the Liberty functions of its cells, as Yosys reads them from the PDK's
WC libraries. The hierarchy is kept, and the macros are left as black boxes
for the models in ``syn/models``.

Every flip-flop of the expanded netlist is mapped onto one of two
primitives (``syn/gate_flops.v``), a rising-edge flip-flop and one with
asynchronous set and reset. Icarus spends time quadratic in the number of
event controls in a design, so one always block per flip-flop (about
123,000 of them) is out of its reach. Icarus takes the primitives as UDPs
(``syn/models/udp``), which start at X and turn X on a
clock edge with an unknown data input. Verilator takes always blocks of the
same behaviour (``syn/models/cz_gate_dff.sv`` and ``cz_gate_dffsr.sv``). Before the netlist is
compiled, ``dv/gate/cz_gate_flops_tb.sv`` compares the UDPs with the Yosys
simulation models of the same cells over 200,000 random input steps.

- ``make gate-reset`` compiles the expanded netlist in Icarus with
  ``dv/gate/cz_gate_reset_tb.sv``. Every flip-flop and every word and read
  register of the RAM models starts at X. The bench holds reset for 16
  cycles with every input idle, releases it, and then fails if any control
  output (``acl_parser_ready``, both ``acl_action_valid`` bits, the valid
  and ready outputs of both AXI ports, ``irq``) is X or Z on any of the next
  ``GATE_CYCLES`` cycles (200 by default).
- ``make gate-test`` runs the top-level testbench on the netlist in
  Verilator with ``CZ_GATE`` defined. The test is ``random_mix`` with
  ``GATE_COMMANDS`` commands (200 by default). The bound checkers are left
  out, because their targets are gone, and so is the batch visibility
  figure, which reads nets between units.

Verilator needs about 14 KiB a cell to read and link a netlist, and about
3 KiB a cell for each instance once it has built its scopes (measured below).
By these rates one run over the whole merged netlist (276,245 cells in its
58 modules, 832,249 in its instances) would need about 6 GiB. ``make gate-test`` therefore verilates each of the largest units (``GATE_BLOCKS``: the bucket
bank group, overflow group, bucket control, both ring fetch parts, epoch
controller, update front end, placement, update back end and hit counter
bank) on its own into a library with ``--lib-create``. The testbench run
takes the Verilog wrappers of these libraries in place of their netlists
and links the libraries. The expanded netlist is split into one file per
module, and every Verilator run finds its modules with ``-y``, so that each
run reads only its own part of the hierarchy. The libraries are built once
per netlist. Verilator runs at ``-O1 -fno-dfg``, and gcc compiles the
generated C++ at ``-O0``, with files split at 20,000 statements and
functions at 2,000. Every process of the build runs under an address-space
limit of ``GATE_MEMORY`` GiB (4 by default, set with ``prlimit``, against a
largest process of 1.1 GiB in the table below), so that a build that
outgrows the machine fails instead of taking memory from the layout runs
beside it.

These choices were measured by hand with the ``make gate-test`` flags on
hierarchical syntheses of two units at ``min``, expanded by the same
script. Memory is the peak resident size, as ``/usr/bin/time`` reports it.

==============================================  =========  ========
Verilator run                                   memory     CPU time
==============================================  =========  ========
``cz_update_back`` (36,740 cells), ``-O1``        516 MiB      38 s
same with ``-fno-dfg``                            491 MiB      33 s
same with ``-fno-gate``                           517 MiB      44 s
same with ``-fno-dfg -fno-gate -fno-table``       584 MiB      50 s
same with ``-fno-inline``                         565 MiB      36 s
same with ``-O0``                               1,108 MiB      51 s
``cz_overflow_array`` (113,520 cells), ``-O1``  1,544 MiB     166 s
merged instances (108,544 cells), ``-O1``       1,082 MiB      55 s
merged instances, ``-O1 -fno-dfg``                707 MiB      46 s
overflow group library alone                      313 MiB      19 s
``cz_overflow_array`` with the library wrapper     49 MiB       2 s
==============================================  =========  ========

The overflow array holds four overflow groups, which the merge makes one
module. Verilator's own statistics (``--stats``) put 360 MB of the merged
run with ``-fno-dfg`` in reading and linking the netlist and 340 MB in
building the scopes, so a shared module saves the parse of each copy but not
its scope. Turning off other optimizations gave no saving
and ``-O0`` doubled the memory. ``--hierarchical`` with the overflow group
as a block used 361 MiB, but its first pass reads the whole netlist (360 MB
on this unit), so on the whole design it would need the memory that the
libraries avoid.

The table gives each step on commit ``f6ea58c``, whose RTL predates the
re-cut, run on the 8-core build machine beside a layout in detailed routing
and the unit builds of other work, so the wall times vary with its load.
The cell expansion is the first step of both checks, and the libraries are
the first step of ``make gate-test``. Memory is the peak resident size of
the largest process.

==================================  ========  =========  ========================================
step                                wall      memory     result
==================================  ========  =========  ========================================
``make gate-synth``                 917 s     2.7 GiB    851,818 cells in 60 modules
cell expansion                      127 s     0.5 GiB    60 modules
``make gate-reset`` primitives                           pass: UDPs equal the Yosys cell models
                                                         over 200,000 steps
``make gate-reset`` build           95 s      4.7 GiB    Icarus build of the expanded netlist
``make gate-reset`` run             47 s      1.7 GiB    pass: every control output known on each
                                                         of the 200 cycles after reset
``make gate-test`` libraries        419 s     0.5 GiB    ten libraries, verilated and compiled
                                                         one after another
``make gate-test`` verilation       102 s     1.2 GiB    testbench, top-level glue and the
                                                         library wrappers
``make gate-test`` C++ build        67 s      1.0 GiB    testbench and glue, three jobs
``make gate-test`` run              359 s     43 MiB     pass: 9,223 lookups and 211 completions
                                                         checked, every lookup also matched by
                                                         brute force, ends at cycle 38,574
==================================  ========  =========  ========================================

Both checks pass on this netlist, and ``make gate-test`` took 15 min 47 s
with no process over 1.3 GiB. The random mix (seed 2202, 200 commands)
checks every lookup and completion against the reference model and ends at
cycle 38,574 with the same lookup and completion counts as the same run on
the RTL of that commit at ``min`` (the plain build of ``dv/run_list.sh``,
same plus-args). The README gives the checks on the current RTL.

Without the merge, ``make gate-synth`` took 4,324 s on commit ``5765bf6``
and wrote 286 modules in 137 MB of Verilog, against 1,372 s for the merged
flow run beside it on the same commit.

Layout results
--------------

The targets are every net routed, no router DRC violation and no negative
setup or hold slack at the WC and BC corners. A passing result is from
``make pnr-release`` at ``min`` on the commit given, which ends in
``make pnr-check``, whose figures the table repeats. Wall time and memory
are those that ``make pnr-release`` prints for each top (the peak resident
size of the largest flow step, in millions of KiB), on an 8-core build
machine shared with other builds, so the wall times vary with its load.

Detailed routing takes far more memory than the earlier stages. The
bucket bank group went from 1.1 GB to 11.9 GB in detailed routing in an
earlier run, and the placement (25,157 cells, 20.7% of the routing
resources, no overflow) peaked at 9.3 GB with six router threads. The
router's violations fall from thousands after its first pass to 0 within
a few passes once it has the memory it needs. Give each layout about 12 GB
to itself while it routes, and 18 GB for the macro tops.

Every row ran with the current SDC, with a minimum input delay of 50 ps and
a minimum output delay of -50 ps (Constraints), on the commit it names. No
file of a top's own hierarchy, nor its config settings, has changed since,
except that ``syn/front_pins.tcl`` no longer checks a fixed port count,
which leaves the pins it constrains the same. The tops were laid out one
after another, and a top's early stages could run while the previous top
routed. Only one detailed router ran at a time, and a router that would have
started beside another was held until the other ended. The build machine had
16 GB of swap added for these runs, outside the repository. The epoch
controller and the result resolver on commit ``723af8f`` ran one after the
other in ``make pnr-release PNR_UNITS="cz_epoch_ctrl cz_result_resolver"``,
which ended in ``make pnr-check`` of both, with testbench builds and the
gate-level synthesis beside them.

.. list-table::
   :header-rows: 1

   * - top
     - commit
     - die (um)
     - wall
     - memory
     - result
   * - ``cz_key_intake``
     - bd64dd2
     - 24.5 x 24.5
     - 0:03:12
     - 2.64 GB
     - pass: routed, 0 DRC, WC setup +1212.5 ps, WC hold +80.7 ps, BC setup
       +1499.7 ps, BC hold +30.7 ps
   * - ``cz_priority_tree``
     - bd64dd2
     - 27.8 x 27.8
     - 0:03:19
     - 2.79 GB
     - pass: routed, 0 DRC, WC setup +1050.5 ps, WC hold +70.8 ps, BC setup
       +1436.9 ps, BC hold +24.0 ps
   * - ``cz_regs``
     - bd64dd2
     - 47.3 x 47.3
     - 0:10:59
     - 4.72 GB
     - pass: routed, 0 DRC, WC setup +945.8 ps, WC hold +48.8 ps, BC setup
       +1358.8 ps, BC hold +17.6 ps
   * - ``cz_hit_counter_bank``
     - bd64dd2
     - 54.8 x 54.8
     - 0:09:50
     - 5.40 GB
     - pass: routed, 0 DRC, WC setup +44.9 ps, WC hold +43.1 ps, BC setup
       +314.4 ps, BC hold +15.7 ps
   * - ``cz_hit_counter_group``
     - bd64dd2
     - 160 x 110
     - 0:09:15
     - 6.79 GB
     - pass: routed, 0 DRC, WC setup +939.5 ps, WC hold +132.4 ps, BC setup
       +1344.5 ps, BC hold +49.9 ps
   * - ``cz_completion_writer``
     - bd64dd2
     - 71.2 x 71.2
     - 0:10:46
     - 6.44 GB
     - pass: routed, 0 DRC, WC setup +490.7 ps, WC hold +32.8 ps, BC setup
       +1163.8 ps, BC hold +13.7 ps
   * - ``cz_update_recut``
     - f47edd2
     - 86.8 x 86.8
     - 0:29:28
     - 8.50 GB
     - pass: routed, 0 DRC, WC setup +68.6 ps, WC hold +37.5 ps, BC setup
       +334.8 ps, BC hold +12.4 ps. The wall time includes 7.5 min in which
       its router waited for another top's router to end
   * - ``cz_tree_index``
     - bd64dd2
     - 60.5 x 60.5
     - 0:12:58
     - 6.51 GB
     - pass: routed, 0 DRC, WC setup +463.3 ps, WC hold +82.9 ps, BC setup
       +1097.2 ps, BC hold +10.5 ps
   * - ``cz_bucket_bank_group``
     - bd64dd2
     - 152.6 x 152.6
     - 0:43:17
     - 14.16 GB
     - pass: routed, 0 DRC, WC setup +15.4 ps, WC hold +75.3 ps, BC setup
       +301.4 ps, BC hold +6.7 ps
   * - ``cz_bucket_control``
     - bd64dd2
     - 94.3 x 94.3
     - 0:19:31
     - 10.19 GB
     - pass: routed, 0 DRC, WC setup +8.2 ps, WC hold +49.4 ps, BC setup
       +301.8 ps, BC hold +13.2 ps
   * - ``cz_epoch_ctrl``
     - 723af8f
     - 192 x 370
     - 0:34:28
     - 19.99 GB
     - pass: routed, 0 DRC, WC setup +49.4 ps, WC hold +131.4 ps, BC setup
       +312.8 ps, BC hold +53.1 ps, 30,750 cells after synthesis
   * - ``cz_result_resolver``
     - 723af8f
     - 425 x 370
     - 0:41:52
     - 14.79 GB
     - pass: routed, 0 DRC, WC setup +584.0 ps, WC hold +95.0 ps, BC setup
       +1135.3 ps, BC hold +14.1 ps, 1,701 hold buffers at the clock tree
   * - ``cz_overflow_group``
     - f5237fc
     - 99.6 x 99.6
     - 0:44:06
     - 11.57 GB
     - pass: routed, 0 DRC, WC setup +429.8 ps, WC hold +49.4 ps, BC setup
       +1108.5 ps, BC hold +22.2 ps, 27,599 cells
   * - ``cz_placement``
     - 0992957
     - 105.4 x 105.4
     - 0:47:16
     - 13.42 GB
     - pass: routed, 0 DRC, WC setup +317.7 ps, WC hold +51.8 ps, BC setup
       +1023.7 ps, BC hold +14.4 ps
   * - ``cz_update_back``
     - f47edd2
     - 146.7 x 146.7
     - 1:01:58
     - 19.27 GB
     - pass: routed, 0 DRC, WC setup +49.7 ps, WC hold +42.1 ps, BC setup
       +321.4 ps, BC hold +8.3 ps, second attempt, at 30% utilization. The
       first, on commit ``eb999ff``, missed WC setup by 114.4 ps on the
       feedthrough from ``recut_shadow_read`` to ``shadow_leaf``, which the
       back end now registers (Synthesis and slow-corner timing)
   * - ``cz_update_front``
     - f5237fc
     - 485 x 370
     - 1:56:55
     - 17.81 GB
     - pass: routed, 0 DRC, WC setup +19.3 ps, WC hold +80.3 ps, BC setup
       +307.0 ps, BC hold +34.3 ps, second attempt. The first, on commit
       ``eb999ff``, missed WC setup by 4.4 ps from ``move`` to
       ``rule_mask``, one gate whose two ports the IO placer had put on
       opposite edges, and ``syn/front_pins.tcl`` now keeps them on one
       edge. The worst path is now the feedthrough from
       ``placement_ecc_event`` to ``ecc_event``. The wall time includes
       9 min in which the run was stopped in clock tree synthesis to free
       memory for another top's router
   * - ``cz_descriptor_reader``
     - f47edd2
     - 160.4 x 160.4
     - 0:57:54
     - 18.90 GB
     - pass: routed, 0 DRC, WC setup +80.1 ps, WC hold +64.7 ps, BC setup
       +936.5 ps, BC hold +12.6 ps, without CTS dummy loads

Changes that keep the logic
---------------------------

Named constants replaced literals, register fields got package names and
top-level nets were renamed after release 1.0. Each of these changes was
compared before and after, on the unit alone, with one of two methods:
Yosys statistics (``read_slang``, ``proc``, ``flatten``, ``opt``, then
``stat``, with the RAM macros as black boxes where needed), which must give
the same cell count of every type, or a proof of equal outputs (eqy, or
Yosys ``equiv_make``, ``equiv_simple`` and ``equiv_induct``).

==============================  ==========================  =============================================
unit and change                 method                      result
==============================  ==========================  =============================================
``cz_update_fifo``,             statistics                  16, 3,708, 82 and 381 cells, every type equal
``cz_placement``,
``cz_rule_directory``,
``cz_update_front``, constants
``cz_write_queue``,             statistics after            119, 13,703, 32,082 (``default``), 44,670
``cz_update_lanes``,            ``techmap``                 (``min``) and 83,101 (``default``) cells,
``cz_update_back``,                                         equal
``cz_update_engine``,
constants
``cz_update_lanes``, constants  Yosys equivalence           17,853 of 17,853 points proved
``cz_update_engine``,           Yosys equivalence           not finished in 20 minutes, no result
constants
``cz_regs``, register fields    Yosys equivalence           3,203 of 3,203 (``default``) and 3,078 of
                                                            3,078 (``min``) points proved
``cz_protection_regs``,         Yosys equivalence           1,014 of 1,014 points proved
register fields
``cz_regs``, ring widths moved  statistics                  556 cells, every type equal
to the package
``cz_acl_top``, net renames     statistics (``min``)        28,126 cells, every type equal
``cz_ring_fetch``,              statistics                  36,176 and 6,395 cells, every type equal
``cz_hit_counter_bank``,
constants
``cz_ring_fetch``,              eqy                         stopped after 313 of 4,996 partitions, all
``cz_hit_counter_bank``,                                    proved, no result
constants
``cz_bucket_match``,            statistics                  8,303, 2,324 and 354 cells, every type equal
``cz_overflow_array``,
``cz_result_resolver``,
constants (``min``)
``cz_epoch_free_list``,         eqy (sat, depth 5)          equal, 6 s and 388 s
``cz_epoch_cleanup``
(``min``), constants
``cz_epoch_ctrl``, constants    statistics                  every type equal
``cz_acl_top`` (``min``), ECC   statistics                  28,155 cells, every type equal
event address, memory ID and
code bit widths taken from
one package constant each
==============================  ==========================  =============================================

The last row came after the CI, synthesis, gate-level and layout runs on
commits ``f6ea58c``, ``a24fa15`` and ``78dba9b``, so those runs were on the
logic of the RTL of that time, before the re-cut, but not on its files.

The flop enables added in the same change do alter the logic, because a
data flop now holds its value in cycles when its stage is empty. Those
flops are read only behind the valid of their stage, and the tests and
proofs of each unit were run again instead of an equivalence check.

Top-level timing
----------------

``make synth-top`` synthesizes and times the whole design at one build,
``default`` unless you name another with ``SYNTH_BUILD``. A flat synthesis
of ``cz_acl_top`` at the default build would give Yosys more than two
million cells in one module, so the design is synthesized one unit at a
time and the netlists are linked:

1. Each distinct layout top of ``PNR_UNITS`` is synthesized once, through
   the ORFS Yosys steps with the config, SDC, libraries and options of
   ``make synth``.
2. The top's own logic is synthesized with those units as black boxes
   (the ORFS ``SYNTH_BLACKBOXES`` setting). It is what the top and the
   wrappers between the units hold beyond wiring, which is nothing
   (``make pnr-coverage`` checks this), so this netlist holds only the unit
   instances and their tie cells.
3. The netlists are concatenated into one hierarchical netlist
   (``$(BUILD)/synth-top/<build>/cz_acl_top.v``), in which every instance
   of a unit refers to the single netlist of that unit.
4. One OpenSTA run (``syn/top_sta.tcl``) times the linked netlist at the
   slow corner with an ideal clock, and like ``make synth`` it times data
   pins only by cutting the paths through the driver of the synchronized
   reset.

Every path that crosses a unit port is timed through to the flop or macro
on the other side. The SDC's port delays (1,200 ps in and out) apply only
to the ports of ``cz_acl_top``. ``make synth-top-netlist`` stops after the
link. For example::

    make synth-top BUILD=/path/out
    make synth-top BUILD=/path/out SYNTH_BUILD=min

Instances of a unit that differed only in a constant take it as a strapped
input port, so that they share one netlist.

========================  =================  ===============================================
unit                      strapped port      value
========================  =================  ===============================================
``cz_bucket_bank_group``  ``bank_memory``    memory identifiers of its two slot banks
``cz_bucket_control``     ``bank_memory``    memory identifiers of the lane's slot banks and
                                             visibility RAM
``cz_overflow_group``     ``first_entry``    array index of the group's first entry
``cz_result_resolver``    ``action_memory``  memory identifier of the lane's action table
``cz_hit_counter_bank``   ``bank_memory``    memory identifier of the lane's counter bank
========================  =================  ===============================================

A unit netlist is made again only when it is older than a source file of
the unit's own hierarchy or than ``syn/config.mk``. slang writes the list
of those files beside each netlist (``units/<unit>.d``), and the build
parameters are fixed by the build folder. The top's own logic is
synthesized again after any RTL change. A second run with no change
therefore only links and times the netlist, and a change to one unit adds
that unit and the top's own logic. At ``min``, a change to
``rtl/cz_regs.sv`` makes ``make synth-top-netlist`` synthesize exactly
those two again, which takes about 99 s.

The report (``cz_acl_top_sta.log`` in the build folder) gives the cell,
flop and macro counts, the worst path of each path group (``clk`` for
internal paths, ``inputs``, ``outputs`` and ``feedthrough`` for the top's
ports), every endpoint with less than 100 ps of setup slack, the worst path
into and out of a macro, the worst slack through the ports of each unit,
and the worst path between each pair of neighbouring units. The slack
through a unit port is the worst slack of the leaf pins on its net, which
are the loads inside the unit for an input, and the loads in the top's own
logic or at a top port for an output. An output that drives another unit directly
is counted as that unit's input, and the clock and reset ports are left
out. Each pair's path is then found with ``-through`` its worst pin. In
the pair list, ``top`` is the top's own logic and ``port`` a top port, so
a path from one unit through the top's own logic into another appears
under two pairs.

The table gives the last runs of ``make synth-top`` on the 8-core, 23 GiB
build machine. The ``min`` run and the second ``default`` run are on commit
``723af8f``, the current RTL. They started together with no unit netlist,
beside the gate-level checks, and the ``default`` run's OpenSTA step ran
beside a ``bash .ci/run`` run. The first ``default`` run is on the release
1.0 RTL (commit ``a9a8241``). Synthesis is the sum of the
Yosys steps of every unit and the top's own logic, with the wall time of
each as ``/usr/bin/time`` gives it. OpenSTA memory is the peak resident size
that ``/usr/bin/time`` reports.

===============================  ======================  ======================  ======================
figure                           ``min``, ``723af8f``    ``default``, release    ``default``, ``723af8f``
===============================  ======================  ======================  ======================
cells (of them macros)           1,146,517 (719)         2,319,958 (1,199)       2,877,674 (1,343)
flops                            169,738                 312,343                 380,274
unit instances                   84                      137                     156
cells of the top's own logic     37,895                  15,461                  75,919
synthesis, all units             826 s                   1,570 s                 1,061 s
OpenSTA                          209 s, 4.2 GiB          1,097 s, 8.3 GiB        1,028 s, 9.9 GiB
whole run                        about 17 min            44 min 37 s             about 35 min
worst internal path              +543.4 ps               +285.7 ps               +517.3 ps
worst path through a unit port   +659.0 ps               +390.7 ps               +659.0 ps
worst path out of a macro        +2389.0 ps              +2389.0 ps              +2389.0 ps
worst top input, top output      +659.0 ps, +1133.9 ps   +390.7 ps, +1178.4 ps   +659.0 ps, +1133.9 ps
endpoints within 100 ps          none                    none                    none
===============================  ======================  ======================  ======================

The top's own logic grew from 15,481 to 75,919 cells with the re-cut.
Almost all of the growth is the re-cut read's return path. Each bucket
match picks the addressed slot pair from the corrected words of every slot
of both lanes (``recut_word`` to ``recut_data_word``, 2 x 367 bits, one
AND-OR term per lane and slot pair), and the top merged the pairs of every
tree into one register, which the re-cut sequencer does now. A
cell-by-cell attribution of a Yosys run with the
same units as black boxes (outside the repository, not ``make synth-top``)
put 52,079 cells in the pair select and 4,214 in the tree merge at
``default``, with 25,595 of the 25,762 ``AO22x1`` and ``AO32x1`` cells.
At ``f47edd2`` the worst internal path at ``default`` ran from
``lookup_head_q`` of the update engine's back end to the epoch
controller (+660.2 ps). At ``723af8f`` it runs in a result resolver from
``init_done`` to ``read_address_s1`` (+517.3 ps), a path that the tree
mask does not reach, and the worst port path from ``m_axi_rvalid`` to the
descriptor buffer count.

No path misses the 3.0 ns clock and no endpoint comes within 100 ps of it
in any run, so no RTL was changed for timing. Before the review changes
the worst internal path ran in the result resolver from its write queue's
``count_q[0]`` to the write data pins of the action RAM. Yosys buffered one
net of it (30 loads, 136 fF) with a single ``HB1xp67`` hold buffer, which
takes 1,328 ps alone. The config lets the HB cells through the dont-use
list for hold repair (see Constraints), so synthesis uses them too. With
the injection mask built without the write enable, that net no longer
reaches the write data pins, and on commit ``a24fa15`` (before the re-cut)
the worst internal path ran in the resolver from the write queue's
``count_q[1]`` to ``read_address_s1`` (+556.9 ps) and the worst path
through a unit port from ``m_axi_rdata`` to the descriptor buffer's
register files (+942.7 ps). The worst path out of a macro runs from a hit counter register
file to its read decode. At ``min`` on commit ``723af8f`` the worst internal
path runs in the result resolver from the priority tree's delayed error
flag to ``read_address_s1`` (+543.4 ps), the worst path between two units
from the update back end's ``lookup_head_q`` into the epoch controller
(+807.4 ps), and every other path between units has more than 1,300 ps.
The path from the epoch controller's ``tree_in_service`` flops through the
resolver's tree mask into its priority tree has +2330.9 ps.

The worst slack through the ports of each unit, with ``min`` on commit
``0992957`` and ``default`` on commit ``a24fa15``, before the re-cut:

=========================  ============  ============  ============  ============
unit                       inputs,       outputs,      inputs,       outputs,
                           ``min``       ``min``       ``default``   ``default``
=========================  ============  ============  ============  ============
``cz_key_intake``          +2645.6 ps    +2208.2 ps    +2645.6 ps    +2164.1 ps
``cz_tree_index``          +2208.2 ps    +2081.5 ps    +2153.6 ps    +1673.1 ps
``cz_priority_tree``       +2402.1 ps    +2156.3 ps    +2304.0 ps    +2803.0 ps
``cz_bucket_bank_group``   +1916.9 ps    +2211.6 ps    +1673.1 ps    +2228.4 ps
``cz_overflow_group``      +1450.1 ps    +2261.2 ps    +1270.0 ps    +1750.0 ps
``cz_bucket_control``      +1395.0 ps    +1395.0 ps    +1221.1 ps    +1221.1 ps
``cz_completion_writer``   +944.4 ps     +1133.9 ps    +970.7 ps     +1178.4 ps
``cz_descriptor_reader``   +659.0 ps     +1626.3 ps    +942.7 ps     +1626.3 ps
``cz_regs``                +1453.5 ps    +1367.0 ps    +1420.1 ps    +1507.0 ps
``cz_result_resolver``     +1927.4 ps    +1521.6 ps    +1983.4 ps    +1626.2 ps
``cz_epoch_ctrl``          +971.7 ps     +1367.4 ps    +996.9 ps     +1175.3 ps
``cz_update_front``        +1367.0 ps    +1367.4 ps    +1175.3 ps    +1175.3 ps
``cz_placement``           +1405.9 ps    +1890.7 ps    +1182.8 ps    +1834.9 ps
``cz_update_back``         +1390.3 ps    +971.7 ps     +1605.8 ps    +996.9 ps
``cz_update_recut``        +1759.2 ps    +1390.3 ps    not recorded  not recorded
``cz_hit_counter_bank``    +1982.4 ps    +1451.5 ps    +1954.4 ps    +1387.0 ps
``cz_hit_counter_group``   +1982.4 ps    +2364.5 ps    +1954.4 ps    +2364.5 ps
=========================  ============  ============  ============  ============

The worst path between each pair of neighbours at ``default`` on commit
``a24fa15``, before the re-cut, worst first, with the instance and register
at each end:

========================  ========================  ==========  =========================================================================================================================
from                      to                        slack (ps)  start and end point
========================  ========================  ==========  =========================================================================================================================
top port                  ``cz_descriptor_reader``  +942.7      ``m_axi_rdata[1]`` (port) to ``u_reader/u_descriptor_buffer`` (macro wdata_in)
top port                  ``cz_completion_writer``  +970.7      ``m_axi_bvalid`` (port) to ``u_writer/ring_full_q``
``cz_update_back``        ``cz_epoch_ctrl``         +996.9      ``u_back/lookup_head_q`` to ``u_epoch_ctrl/u_free_ram`` (macro wd_in)
top logic                 ``cz_descriptor_reader``  +1039.0     ``m_axi_bvalid`` (port) to ``u_reader/u_descriptor_buffer`` (macro wen_in)
``cz_update_front``       ``cz_descriptor_reader``  +1175.3     ``u_epoch_ctrl/init_done`` to ``u_reader/command_head[15]``
``cz_epoch_ctrl``         top logic                 +1175.3     ``u_epoch_ctrl/init_done`` to ``u_reader/command_head[15]``
top logic                 ``cz_update_front``       +1175.3     ``u_epoch_ctrl/init_done`` to ``u_reader/command_head[15]``
``cz_completion_writer``  top port                  +1178.4     ``u_writer/u_record_buffer.head_q[1]`` to ``m_axi_wdata[104]`` (port)
``cz_update_back``        ``cz_placement``          +1182.8     ``u_back/u_issue.write_stage[232]`` to ``u_placement/g_counter[3]`` (macro wdata_in)
``cz_bucket_control``     top logic                 +1221.1     ``u_control/u_queue.count_q[0]`` to ``u_control/u_queue.entry_q[1293]``
top logic                 ``cz_bucket_control``     +1221.1     ``u_control/u_queue.count_q[0]`` to ``u_control/u_queue.entry_q[1293]``
top logic                 ``cz_epoch_ctrl``         +1221.1     ``u_control/u_queue.count_q[0]`` to ``u_control/u_queue.entry_q[1293]``
top logic                 ``cz_overflow_group``     +1270.0     ``u_back/u_issue.back_valid_q[6]`` to ``u_group/entry_word_q[2902]``
``cz_update_back``        top logic                 +1270.0     ``u_back/u_issue.back_valid_q[6]`` to ``u_group/entry_word_q[2902]``
``cz_hit_counter_bank``   top logic                 +1387.0     ``u_bank/init_done`` to ``u_reader/command_head[15]``
top port                  ``cz_regs``               +1420.1     ``s_axil_arvalid`` (port) to ``u_regs/cut_selected_q[0]``
``cz_regs``               ``cz_update_front``       +1507.0     ``u_regs/u_protection_regs.inject_bit_second_q[3]`` to ``u_front/u_directory`` (macro wd_in)
``cz_update_front``       ``cz_epoch_ctrl``         +1511.5     ``u_back/u_issue.back_valid_q[4]`` to ``u_epoch_ctrl/u_free_ram`` (macro wd_in)
``cz_update_back``        ``cz_update_front``       +1511.5     ``u_back/u_issue.back_valid_q[4]`` to ``u_epoch_ctrl/u_free_ram`` (macro wd_in)
``cz_update_front``       ``cz_placement``          +1523.9     ``u_front/decode_command_q[867]`` to ``u_placement/eligible[0]``
``cz_regs``               top port                  +1599.0     ``u_regs/u_axil_subordinate.port_open_q`` to ``s_axil_awready`` (port)
top logic                 ``cz_update_back``        +1605.8     ``u_epoch_ctrl/init_done`` to ``u_back/u_lanes.u_free.entry_q[10]``
``cz_epoch_ctrl``         top port                  +1618.4     ``u_epoch_ctrl/epoch[6]`` to ``acl_action_epoch[6]`` (port)
``cz_result_resolver``    top port                  +1626.2     ``u_result_resolver/out_result[96]`` to ``acl_action_tag[15]`` (port)
``cz_descriptor_reader``  top port                  +1626.3     ``u_reader/m_axi_arlen[6]`` to ``m_axi_arlen[7]`` (port)
``cz_result_resolver``    top logic                 +1627.6     ``u_result_resolver/u_write_queue.count_q[1]`` to ``u_epoch_ctrl/u_free_ram`` (macro wd_in)
``cz_regs``               ``cz_descriptor_reader``  +1638.3     ``u_regs/command_size[2]`` to ``u_reader/requested_q[2]``
``cz_bucket_control``     ``cz_bucket_bank_group``  +1673.1     ``u_tree_index/out_valid_s3`` to ``u_bank_group/bank_address_q[16]``
``cz_tree_index``         ``cz_bucket_control``     +1673.1     ``u_tree_index/out_valid_s3`` to ``u_bank_group/bank_address_q[16]``
``cz_update_front``       ``cz_update_back``        +1711.9     ``u_front/u_payload.head_q[1]`` to ``u_group/g_entry_terms[2].profile``
``cz_update_front``       top logic                 +1735.4     ``u_front/u_directory.sweep_q`` to ``u_reader/command_head[15]``
``cz_regs``               ``cz_epoch_ctrl``         +1746.3     ``u_regs/u_protection_regs.inject_bit_first_q[3]`` to ``u_epoch_ctrl/u_free_ram`` (macro wd_in)
``cz_overflow_group``     ``cz_update_back``        +1750.0     ``u_group/visibility[8]`` to ``u_group/visibility[6]``
top logic                 ``cz_regs``               +1759.6     ``u_epoch_ctrl/init_done`` to ``u_regs/u_axil_subordinate.s_axil_rdata[0]``
``cz_regs``               ``cz_completion_writer``  +1833.1     ``u_regs/completion_size[3]`` to ``u_writer/beats_left_q[2]``
``cz_placement``          ``cz_update_front``       +1834.9     ``u_placement/sweep_q`` to ``u_reader/command_head[15]``
``cz_regs``               ``cz_bucket_control``     +1862.5     ``u_regs/u_protection_regs.inject_memory_q[5]`` to ``u_bank_group/g_bank[1].u_slot_ram`` (macro wd_in)
``cz_regs``               ``cz_hit_counter_bank``   +1954.4     ``u_regs/u_protection_regs.inject_bit_second_q[1]`` to ``u_group/write_data_q[95]``
``cz_hit_counter_bank``   ``cz_hit_counter_group``  +1954.4     ``u_regs/u_protection_regs.inject_bit_second_q[1]`` to ``u_group/write_data_q[95]``
``cz_update_back``        ``cz_completion_writer``  +1982.8     ``u_back/u_write.u_completion.count[0]`` to ``u_writer/ring_full_q``
``cz_regs``               ``cz_result_resolver``    +1983.4     ``u_regs/u_protection_regs.inject_memory_q[8]`` to ``u_result_resolver/u_action_ram`` (macro wd_in)
``cz_tree_index``         ``cz_overflow_group``     +2014.9     ``u_tree_index/out_valid_s3`` to ``u_group/g_lane[1].match_s4[0]``
``cz_completion_writer``  top logic                 +2029.6     ``u_writer/write_draining`` to ``u_reader/u_descriptor_buffer`` (macro wen_in)
top logic                 ``cz_result_resolver``    +2036.4     ``u_back/u_lanes.u_action_queue.head_q`` to ``u_result_resolver/u_write_queue.entry_q[186]``
``cz_update_front``       ``cz_regs``               +2046.6     ``u_placement/ecc_event[30]`` to ``u_regs/u_protection_regs.u_ecc_log.ecc_pick_memory_q[10]``
``cz_bucket_control``     ``cz_result_resolver``    +2059.5     ``u_control/u_priority_tree.out_candidate[15]`` to ``u_result_resolver/u_priority_tree.g_level[0].stage_candidate_q[51]``
``cz_regs``               ``cz_placement``          +2082.2     ``u_regs/u_protection_regs.inject_bit_second_q[1]`` to ``u_placement/g_counter[3]`` (macro wdata_in)
``cz_epoch_ctrl``         ``cz_update_back``        +2082.2     ``u_epoch_ctrl/g_shadow[0].u_ram.u_decode.read_code_q[10]`` to ``u_back/u_issue.decide_stage[0]``
``cz_result_resolver``    ``cz_hit_counter_bank``   +2104.4     ``u_result_resolver/context_valid_q[20]`` to ``u_bank/scrub_address_q[13]``
top logic                 ``cz_hit_counter_bank``   +2114.5     ``u_bank/init_done`` to ``u_bank/request_pending_q``
``cz_epoch_ctrl``         ``cz_placement``          +2149.3     ``u_epoch_ctrl/u_cleanup.release_valid`` to ``u_placement/tree_count[44]``
``cz_update_back``        ``cz_tree_index``         +2153.6     ``u_back/u_issue.cut[802]`` to ``u_tree_index/out_leaf_s3[38]``
``cz_key_intake``         ``cz_tree_index``         +2164.1     ``u_key_intake/out_lookup_s2[352]`` to ``u_tree_index/out_leaf_s3[26]``
``cz_tree_index``         ``cz_result_resolver``    +2170.2     ``u_tree_index/out_valid_s3`` to ``u_result_resolver/context_q[28]``
``cz_completion_writer``  ``cz_descriptor_reader``  +2221.3     ``u_writer/u_write_bursts.head_q[1]`` to ``u_reader/error_address[3]``
``cz_bucket_bank_group``  ``cz_bucket_control``     +2228.4     ``u_bank_group/out_corrected_s7[0]`` to ``u_control/walk_leaf_q[4]``
``cz_update_back``        ``cz_result_resolver``    +2229.8     ``u_result_resolver/u_write_queue.count_q[0]`` to ``u_result_resolver/scrub_address_q[8]``
``cz_descriptor_reader``  ``cz_regs``               +2287.6     ``u_reader/running`` to ``u_regs/u_axil_subordinate.s_axil_rdata[1]``
``cz_result_resolver``    ``cz_regs``               +2290.5     ``u_result_resolver/u_ecc_event.ecc_event[29]`` to ``u_regs/u_protection_regs.u_ecc_log.ecc_pick_memory_q[10]``
``cz_epoch_ctrl``         ``cz_regs``               +2295.7     ``u_epoch_ctrl/u_ecc_event.ecc_event[29]`` to ``u_regs/u_protection_regs.u_ecc_log.ecc_uncorrectable_sum_q[2]``
``cz_overflow_group``     ``cz_priority_tree``      +2304.0     ``u_group/g_lane[0].u_priority_tree.out_candidate[45]`` to ``u_priority_tree/g_level[0].stage_candidate_q[228]``
``cz_hit_counter_group``  ``cz_hit_counter_bank``   +2364.5     ``u_group/u_ram.g_macro.read_row_q[0]`` to ``u_bank/u_decode.read_code_q[79]``
``cz_epoch_ctrl``         ``cz_update_front``       +2376.8     ``u_control/u_queue.count_q[0]`` to ``u_front/u_directory.u_scrub_credit.credit_q``
``cz_overflow_group``     ``cz_epoch_ctrl``         +2389.8     ``u_group/visibility[11]`` to ``u_epoch_ctrl/u_cleanup.overflow_write[2]``
``cz_completion_writer``  ``cz_update_back``        +2421.3     ``u_writer/u_record_buffer.count[1]`` to ``u_back/u_write.u_completion.count[3]``
``cz_update_back``        ``cz_regs``               +2426.4     ``u_back/u_issue.batch_count[5]`` to ``u_regs/u_axil_subordinate.s_axil_rdata[6]``
``cz_descriptor_reader``  ``cz_update_front``       +2467.5     ``u_reader/command_valid`` to ``u_front/decode_valid_q``
``cz_placement``          ``cz_update_back``        +2540.6     ``u_placement/tree_count[5]`` to ``u_back/tree_empty_q[3]``
``cz_completion_writer``  ``cz_regs``               +2585.6     ``u_writer/completion_tail[3]`` to ``u_regs/u_axil_subordinate.s_axil_rdata[3]``
``cz_descriptor_reader``  top logic                 +2589.5     ``u_reader/u_inject_once.inject_taken`` to ``u_regs/u_protection_regs.inject_armed_q``
``cz_regs``               top logic                 +2619.6     ``u_regs/counter_request_valid`` to ``request_q[10]/D``
top logic                 ``cz_key_intake``         +2645.6     ``top_intake_valid_s1[0]/QN`` to ``u_key_intake/out_lookup_s2[278]``
``cz_key_intake``         ``cz_regs``               +2774.8     ``u_key_intake/idle_violation`` to ``u_regs/idle_violation_sum_q[0]``
``cz_priority_tree``      ``cz_result_resolver``    +2803.0     ``u_priority_tree/out_candidate[43]`` to ``u_result_resolver/u_priority_tree.g_level[0].stage_candidate_q[137]``
========================  ========================  ==========  =========================================================================================================================

The units and their synthesis, with the Yosys time of each at ``min`` and
``default``. Cells include macros, which are given in parentheses.

=========================  =========  ==============  ======  ==============  ======
unit                       instances  cells, min      time    cells, default  time
                           (default)
=========================  =========  ==============  ======  ==============  ======
top's own logic            1          37,895          70 s    15,481          123 s
``cz_key_intake``          2          1,185           6 s     1,185           10 s
``cz_tree_index``          2          12,547          20 s    24,062          79 s
``cz_priority_tree``       2          1,734           7 s     5,811           24 s
``cz_bucket_bank_group``   64         19,933 (4)      52 s    20,470 (8)      108 s
``cz_overflow_group``      16         27,599          62 s    27,599          100 s
``cz_bucket_control``      8          23,020          23 s    20,355 (4)      33 s
``cz_completion_writer``   1          14,237          26 s    12,966          37 s
``cz_descriptor_reader``   1          44,931 (13)     120 s   44,881 (13)     175 s
``cz_regs``                1          6,278           21 s    6,470           27 s
``cz_result_resolver``     2          9,202 (27)      16 s    9,824 (27)      24 s
``cz_epoch_ctrl``          1          30,750 (12)     95 s    15,044 (28)     74 s
``cz_update_front``        1          63,516 (32)     78 s    45,449 (32)     82 s
``cz_placement``           1          38,293          80 s    51,214 (16)     243 s
``cz_update_back``         1          45,204          103 s   53,276          159 s
``cz_update_recut``        1          19,585          26 s    not recorded
``cz_hit_counter_bank``    2          8,898           15 s    8,995           29 s
``cz_hit_counter_group``   32         1,621 (16)      6 s     1,621 (16)      12 s
=========================  =========  ==============  ======  ==============  ======

The ``min`` columns are from commit ``723af8f``, the current RTL, and the
``default`` columns from ``a24fa15``, before the re-cut. The unit figures of the
``default`` run on commit ``f47edd2`` were not recorded here. The times vary
with the load of the shared machine.
