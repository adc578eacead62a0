Implementation
==============

Chenzhou-ACL is implemented on the ASAP7 PDK with OpenROAD-flow-scripts
(ORFS). ``make synth`` synthesizes one top with Yosys and times the netlist at
the slow corner with OpenSTA. ``make pnr`` takes one top through the stock ORFS
flow to a routed and checked layout, optimized at the slow corner and signed
off at the slow and fast corners. Both targets run outside the per-landing CI.
You need ``FLOW_HOME`` pointing at the ``flow`` folder of an ORFS install, and
you should set ``BUILD`` to a folder outside the repository.

Constraints
-----------

Every unit and the whole design use one config (``syn/config.mk``) and one
SDC (``syn/cz_acl.sdc``). The clock is 333 MHz, and every port has separate
minimum and maximum delays.

========================  =========
constraint                value
========================  =========
clock period (``clk``)    3000 ps
clock uncertainty         50 ps
input delay, maximum      1200 ps
input delay, minimum      100 ps
output delay, maximum     1200 ps
output delay, minimum     100 ps
========================  =========

Before placement the reset tree is a single unbuffered net, so ``make synth``
times data pins only. It cuts the paths from the reset synchronizer output
(``rst_sync_n``) for the whole design, or from the ``rst_n`` port for a unit.
These are the only timing exceptions. ``make synth`` reports port paths in
their own groups (``feedthrough``, ``inputs``, ``outputs``) apart from the
internal group ``clk``. A unit's ports carry the block's port budgets, so a
port path of a unit is pessimistic wherever its neighbour is a flop.

Memories
--------

The RAM wrappers (``cz_ram_1p``, ``cz_ram_1r1w``) keep an array of at most
4096 bits in flops. A larger one is tiled onto ASAP7 macros under
``SYNTHESIS``: one-port arrays onto ``fakeram7_*``, 1R1W arrays onto
``fakeregfile_*``. The wrapper charges each tile its bits plus 8192 bits of
overhead and picks the macro with the lowest total, so fewer, fuller macros
win.

==================  =======  ============================================  ================================
unit                build    array                                         macros
==================  =======  ============================================  ================================
cz_bucket_match     min      slot bank, 64 x 377 bits (8 per lane)         2 ``fakeram7_64x256`` each
cz_bucket_match     min      visibility, 64 x 22 bits                      none (1408 bits in flops)
cz_bucket_match     default  slot bank, 512 x 377 bits (16 per lane)       4 ``fakeram7_256x256`` each
cz_bucket_match     default  visibility, 512 x 39 bits                     4 ``fakeram7_256x32`` per lane
cz_result_resolver  any      action table, 16,640 x 86 bits                27 ``fakeram7_2048x39``
==================  =======  ============================================  ================================

Running the flow
----------------

Pick the top with ``SYNTH_TOP`` or ``PNR_TOP`` and the size with
``SYNTH_BUILD`` or ``PNR_BUILD``, one of the shipped builds of the Makefile.
Each top takes only the build parameters it declares.

======================  ==============================  ==========================
top                     parameters taken                used by
======================  ==============================  ==========================
``cz_acl_top``          TREES, LEAVES, SLOTS, OVERFLOW  ``make synth`` (default)
``cz_bucket_match``     LEAVES, SLOTS                   release layout, synthesis
``cz_result_resolver``  TREES                           release layout, synthesis
``cz_overflow_array``   OVERFLOW                        release layout, synthesis
``cz_update_engine``    TREES, LEAVES, SLOTS, OVERFLOW  release layout, synthesis
``cz_placement``        TREES, LEAVES, SLOTS, OVERFLOW  synthesis
``cz_epoch_ctrl``       TREES, LEAVES, SLOTS, OVERFLOW  synthesis
``cz_regs``             TREES, LEAVES, SLOTS, OVERFLOW  synthesis
``cz_tree_index``       TREES, LEAVES                   synthesis
``cz_hit_counters``     none                            synthesis
``cz_ring_fetch``       none                            synthesis
``cz_key_intake``       none                            synthesis
======================  ==============================  ==========================

=======  =====  ======  =====  ========
build    TREES  LEAVES  SLOTS  OVERFLOW
=======  =====  ======  =====  ========
default  4      512     16     128
min      2      64      8      32
max      8      4096    32     256
=======  =====  ======  =====  ========

For example::

    make synth BUILD=/path/out SYNTH_TOP=cz_overflow_array SYNTH_BUILD=max
    make pnr BUILD=/path/out PNR_TOP=cz_result_resolver NUM_CORES=4
    make pnr-release BUILD=/path/out NUM_CORES=4

Results land in ``$(BUILD)/synth`` or ``$(BUILD)/pnr`` under
``results/asap7/<top>/<build>``, with the reports beside them under
``reports`` and ``logs``. ``make synth`` also writes
``<top>_<build>_sta.log``, and it prints the wall time and peak memory of the
Yosys step, the worst path of each timing group, and the cell, flop and macro
counts. Yosys runs with ``TMPDIR=/tmp``, because its ABC step can hang on a
long temporary path.

Layout units and sizes
----------------------

The whole design is past 40,000 cells at every build, because the rule
directory (32,768 words), the two action tables (16,640 words each), the two
counter banks (16,384 words each) and the free list are sized by the rule
count and do not shrink with TREES, LEAVES, SLOTS or OVERFLOW. The release
flow therefore lays out units one at a time, at the ``min`` build, from the
same config and SDC (``make pnr-release``): ``cz_bucket_match``,
``cz_result_resolver``, ``cz_overflow_array`` and ``cz_update_engine``.

Results
-------

The figures below are what was measured on the current RTL. They are not the
targets, which are the 333 MHz clock, every net routed, no router DRC
violation and no negative setup or hold slack at either corner.

Synthesis and slow-corner timing
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every path between flops, and every path into or out of a macro, must meet
the 3.0 ns clock at the slow corner with an ideal clock before placement.
Slack in the tables is from ``make synth SYNTH_TOP=<top> SYNTH_BUILD=<build>``
unless a row says otherwise. Cells include the macros, and the area is the
Yosys cell area, macros included. Time and memory are the wall time and peak
resident size of the Yosys step on the shared build machine, so the times
vary with its load.

==================  =======  ======  ==========================  ==========  =====  ========  ============  ===================
top                 build    cells   macros                      area (um2)  flops  time (s)  memory (MiB)  internal slack (ps)
==================  =======  ======  ==========================  ==========  =====  ========  ============  ===================
cz_key_intake       default  1,185   none                        205         362    37        292           +2671.3
cz_tree_index       default  24,067  none                        2,450       390    169       344           +2596.2
cz_result_resolver  default  9,668   27 ``fakeram7_2048x39``     91,957      1,833  75        313           +1434.5
cz_hit_counters     default  66,510  512 ``fakeregfile_128x64``  147,071     1,749  330       491           -7266.6
cz_epoch_ctrl       default  14,810  9 ``fakeram7_2048x39``,     38,552      1,467  202       325           +1130.8
                                     19 ``fakeram7_256x32``
cz_regs             default  6,243   none                        822         865    78        306           +2273.5
==================  =======  ======  ==========================  ==========  =====  ========  ============  ===================

Port paths are reported apart from internal ones, in the groups ``inputs``,
``outputs`` and ``feedthrough``. They are timed against the block's port
budgets and are pessimistic wherever the neighbour unit has a flop at the
port.

==================  =======  ============================  ==========
top                 build    worst port path               slack (ps)
==================  =======  ============================  ==========
cz_key_intake       default  ``in_lookup_s1`` to           +1579.4
                             ``out_lookup_s2``
cz_tree_index       default  ``in_lookup_s2[352]`` to      +1174.1
                             ``out_leaf_s3[7]``
cz_result_resolver  default  ``inject[23]`` to             +215.7
                             ``inject_taken``
cz_hit_counters     default  ``hit_valid[1]`` to           -8257.0
                             bank 1 ``operation_p1[17]``
cz_epoch_ctrl       default  ``shadow_write[1]`` to        -225.8
                             ``inject_taken``
cz_regs             default  ``ecc_event[184]`` to         +1232.6
                             ``ecc_pick_memory_q[10]``
==================  =======  ============================  ==========

Worst internal paths
~~~~~~~~~~~~~~~~~~~~

The build is ``default`` unless the target names another.

===========================================  ============================  =============================  ==========
make target                                  startpoint                    endpoint                       slack (ps)
===========================================  ============================  =============================  ==========
``make synth SYNTH_TOP=cz_key_intake``       ``window_run_q``              ``window_phase_q[3]``          +2671.3
``make synth SYNTH_TOP=cz_tree_index``       ``out_leaf_s3[36]``           ``out_leaf_s3[36]``            +2596.2
``make synth SYNTH_TOP=cz_result_resolver``  ``context_valid_q[17]``       ``read_address_s1[0]``         +1434.5
``make synth SYNTH_TOP=cz_hit_counters``     ``request_pending_q[0]``      bank 0 ``operation_p1[14]``    -7266.6
``make synth SYNTH_TOP=cz_epoch_ctrl``       cleanup ``record_head_q[0]``  free list RAM macro,           +1130.8
                                                                           ``wd_in[20]``
``make synth SYNTH_TOP=cz_regs``             ``idle_violation_sum_q[1]``   ``idle_violation_count_q[7]``  +2273.5
===========================================  ============================  =============================  ==========

The hit counters fail on one net. Each bank's read address is the output of
the hit, request and scrub multiplexer, and that net drives the address pins
of 256 ``fakeregfile_128x64`` macros and the stage 1 operation flops (257
loads, 1280 fF) from a single AO21 cell. Its slew is 18 ns and the cell alone
takes 8.2 ns, against about 0.3 ns for the logic before it. Synthesis does not
build buffer trees, and OpenROAD ``repair_design`` on the unplaced netlist
only resized the driver (slack -3388.3 ps), so the path cannot close before
placement as the RTL stands. The RTL fix is to drive each group of macros from
its own registered copy of the read address (for example 16 copies of 16
macros each), so that no flop or gate drives more than a few dozen pins, and
to mark the copies so that synthesis keeps them apart.

The result resolver's and epoch controller's feedthrough from an input to
``inject_taken`` is the same combinational injection path as in the bucket
match. It misses the port budget in the epoch controller by 225.8 ps.

The bucket match and the overflow array below were synthesized on an earlier
revision, before the SECDED encoders moved to the write source, and are not
figures of the current RTL. The ``min`` bucket match was synthesized by the
synthesis stage of ``make pnr PNR_TOP=cz_bucket_match`` and the others by
``make synth``, and ``syn/synth_sta.tcl`` was run by hand on the bucket match
at ``min`` and on the overflow array.

=================  =======  =======  =========================  ==========  ======  ===================  ====================
top                build    cells    macros                     area (um2)  flops   internal slack (ps)  port-path slack (ps)
=================  =======  =======  =========================  ==========  ======  ===================  ====================
cz_bucket_match    min      169,366  32 ``fakeram7_64x256``     72,799      22,516  +1414.1              -607.1
cz_bucket_match    default  313,915  128 ``fakeram7_256x256``,  397,546     33,282  -730.8               -1838.1
                                     8 ``fakeram7_256x32``
cz_overflow_array  default  426,139  none                       60,289      59,634  +2113.8              +936.3
=================  =======  =======  =========================  ==========  ======  ===================  ====================

The bucket match paths at ``default`` all run through one unbuffered net,
the slot RAM address of a lane, which drives 69 loads (340 fF) from one AO21
cell and takes 2.2 ns on its own. The rest of the path is about 0.85 ns.
OpenROAD ``repair_design`` on the unplaced netlist only upsized that driver
(internal slack +639.6 ps). The worst port path at both sizes is the
feedthrough from ``in_valid_s3`` to ``inject_taken``, combinational through
the lane's RAM enable and the injection compare of every slot RAM. At the top
level both ends are internal, and that path was not timed.

Whole design at full size
~~~~~~~~~~~~~~~~~~~~~~~~~

``make synth`` of ``cz_acl_top`` at the ``default`` build has not been
started, because it cannot finish on the 24 GiB, 8-core build machine in two
hours. The units it instantiates add up to about 1.84 million cells without
the update engine and the ring fetch: four bucket matches of 313,915 cells
each, the overflow array (426,139), the hit counters (66,510), two tree
indexes (24,067 each), two result resolvers (9,668 each), the epoch
controller (14,810), the register block (6,243) and two key intakes (1,185
each). The update engine had reached 224,126 generic gates before ABC in an
earlier run, so the whole top is past two million cells.

The minimum-build top (``make gate-synth``) sets the scale. Its Yosys step
reached 2.4 GiB before technology mapping and handed ABC 504,582 gates after
22 minutes. ABC had not finished after 38 minutes on them (0.9 GiB), and
the run was stopped.
Memory would probably fit at four times that size, but ABC alone would run
well past two hours even if its time grew only linearly. These runs shared the
machine with other builds and a layout.

Gate-level checks
~~~~~~~~~~~~~~~~~

The gate-level checks run on the netlist of the whole design at the ``min``
build, outside the per-landing CI. ``make gate-synth`` synthesizes it with
``make synth`` into ``$(BUILD)/gate``, and both checks below build it first
when the RTL is newer. The RAM macros are simulated by the models in
``syn/models``, because the platform's macro Verilog is a black box.

- ``make gate-reset`` compiles the netlist with the platform's standard cell
  Verilog in Icarus and runs ``dv/gate/cz_gate_reset_tb.sv``. Every flop
  starts at X. The bench holds reset for 16 cycles with every input idle,
  releases it, and then fails if any control output (``acl_parser_ready``,
  both ``acl_action_valid`` bits, the valid and ready outputs of both AXI
  ports, ``irq``) is X or Z on any of the next ``GATE_CYCLES`` cycles (200
  by default).
- ``make gate-test`` reads the standard cells as their Liberty functions in
  Yosys, flattens the netlist (``syn/gate_flatten.tcl``) and runs the
  top-level testbench on it in Verilator with ``CZ_GATE`` defined. The test is
  ``random_mix`` with ``GATE_COMMANDS`` commands (200 by default). The bound
  checkers are left out, because their targets are gone after flattening, and
  so is the batch visibility figure, which reads nets between units.

Neither check has passed yet. The first ``make gate-synth`` had not come out
of ABC after 38 minutes (see above), so ``make gate-reset`` and
``make gate-test`` have not run on the design. The Icarus flow was tried only
on single ASAP7 flops, which leave X until reset or a clock edge as expected.
The flattening script was tried on the result resolver netlist, and
Verilator linted the flat netlist with the macro models without error.

Layout
~~~~~~

``cz_result_resolver`` at ``min`` (lane 0, TREES 2) was run with
``make pnr PNR_TOP=cz_result_resolver``. The die is 484 um square at 40%
utilization, and 27 ``fakeram7_2048x39`` macros (91,448 um2) hold the action
table beside 9,501 standard cells (1,341 um2) after floorplan.

The first run stopped in CTS. After the clock tree was built, 1,869 endpoints
failed hold, the worst of them fed from input ports into the action RAM and
the result flops. The hold repair inserted more than 2,400 buffers, and
detailed placement then failed to legalize them (DPL-0036).

A second run from the same placement skipped the CTS and post-route timing
repair (``SKIP_CTS_REPAIR_TIMING=1 SKIP_INCREMENTAL_REPAIR=1``) to see whether
the design routes. It is a diagnostic run and not a sign-off configuration.
Its CTS report shows the clock reaching a macro clock pin at 1938.8 ps and a
flop at 818.8 ps, the last stretch to the macro being a long unbuffered wire.

=============================================  ==============================
figure (diagnostic run, after global route)    value
=============================================  ==============================
global route overflow                          0 on every layer
worst setup slack, slow corner                 +131.7 ps
setup TNS                                      0
hold violations (endpoints)                    1,775
worst hold slack, slow corner                  -1208.0 ps (``inject[2]`` to an
                                               action RAM ``wd_in``)
worst removal slack, slow corner               -607.8 ps (``rst_n`` to
                                               ``lookup_read_s18``)
clock skew, macro against flop                 1158.5 ps
=============================================  ==============================

Detailed routing of the diagnostic run had not finished when this was
written. Its first iteration was 10% through after 18 minutes, so its DRC
count, whether every net routed and its fast-corner figures are not known.

The layout does not pass. Two causes are visible in the reports, and
neither has been fixed yet. The macro clock pins are reached through long
unbuffered wires, which is a matter for the CTS settings in
``syn/config.mk``.
The port delays are referenced to the ideal clock, so even a balanced tree
with the 818.8 ps flop latency above leaves every input port about 700 ps
short of hold against its 100 ps minimum delay. A unit layout needs its port
delays given against the clock as it arrives at the neighbour flops. The worst
setup path is the injection feedthrough from ``inject[22]`` to
``inject_taken``, and no resolver path between flops misses 3.0 ns in this
run.

Not run or not finished
-----------------------

- The layout of ``cz_bucket_match`` at ``min`` was stopped by hand at the
  floorplan. Its netlist has 169,366 cells, and at about 18 GB for 60,000
  ASAP7 cells a layout of that size does not fit the 24 GiB build machine.
  The unit needs a further split before ``make pnr-release`` can finish. One lane is half of
  it by construction, so a per-lane layout would still be past 80,000 cells.
- The layouts of ``cz_overflow_array`` and ``cz_update_engine`` at ``min``
  were not run for lack of time.
- ``make synth`` of the whole design (``cz_acl_top`` at ``default``) was not
  started, for the reasons under "Whole design at full size".
- ``cz_overflow_array`` at ``max`` (256 entries) and ``cz_update_engine`` at
  ``default`` were started with ``make synth`` on an earlier revision, before
  ``make synth`` set ``TMPDIR``. Neither had finished technology mapping in
  ABC (the engine after 70 minutes on 224,126 generic gates, the overflow
  array after 50 minutes on 720,382). Whether ABC was slow or hung on a long
  temporary path was not established.
- The bucket match, overflow array, placement and update engine have no
  figures of the current RTL at either build, and ``cz_ring_fetch`` has none
  at all. They were queued after the gate-level netlist and were not reached
  for lack of time.
- ``make elab-max`` (Yosys elaboration of the ``max`` build) was stopped
  after 58 minutes of wall time with a peak of 5.9 GiB. It had finished
  ``proc`` and was in the structural check.
