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
``cz_result_resolver``  TREES                           release layout
``cz_overflow_array``   OVERFLOW                        release layout, synthesis
``cz_update_engine``    TREES, LEAVES, SLOTS, OVERFLOW  release layout, synthesis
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
``<top>_<build>_sta.log``.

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

Slack is at the slow corner with an ideal clock. Cells include the macros,
and the area is the Yosys cell area, macros included.

==================  =======  ========  ===================================  ==========  =======  ==============  ==============
top                 build    cells     macros                               area (um2)  flops    internal slack  port-path slack
==================  =======  ========  ===================================  ==========  =======  ==============  ==============
cz_bucket_match     min      169,366   32 ``fakeram7_64x256``               72,799      22,516   +1414.1 ps      -607.1 ps
cz_bucket_match     default  313,915   128 ``fakeram7_256x256``,            397,546     33,282   -730.8 ps       -1838.1 ps
                                       8 ``fakeram7_256x32``
cz_overflow_array   default  426,139   none                                 60,289      59,634   +2113.8 ps      +936.3 ps
cz_result_resolver  min      9,155     27 ``fakeram7_2048x39``              91,879      1,697    see layout      see layout
==================  =======  ========  ===================================  ==========  =======  ==============  ==============

The runs were made as follows.

- ``cz_bucket_match`` at ``default`` and ``cz_overflow_array`` at ``default``
  were synthesized by ``make synth SYNTH_TOP=<top> SYNTH_BUILD=default``.
  The timing step of the overflow run looked for a netlist name that ORFS no
  longer writes, which ``syn/syn.mk`` now corrects, so ``syn/synth_sta.tcl``
  was run by hand on that netlist with the same libraries and SDC.
- ``cz_bucket_match`` and ``cz_result_resolver`` at ``min`` were synthesized
  by the synthesis stage of ``make pnr PNR_TOP=<top>``, and
  ``syn/synth_sta.tcl`` was run by hand on the bucket match netlist.

Worst paths
~~~~~~~~~~~

==================  =======  ===========  ==================================  ==================================================  ==========
top                 build    group        startpoint                          endpoint                                            slack
==================  =======  ===========  ==================================  ==================================================  ==========
cz_bucket_match     min      feedthrough  ``in_valid_s3[0]``                  ``inject_taken``                                    -607.1 ps
cz_bucket_match     min      inputs       ``in_valid_s3[0]``                  lane 0, bank 3 slot RAM macro, ``wd_in[120]``       +251.4 ps
cz_bucket_match     min      clk          lane 1 ``init_done``                lane 1, bank 7 slot RAM macro, ``wd_in[120]``       +1414.1 ps
cz_bucket_match     default  inputs       ``in_valid_s3[0]``                  lane 0 ``leaf_s4[0]``                               -1838.1 ps
cz_bucket_match     default  feedthrough  ``in_valid_s3[1]``                  ``inject_taken``                                    -1307.7 ps
cz_bucket_match     default  clk          lane 0 ``init_done``                lane 0 ``leaf_s4[0]``                               -730.8 ps
cz_overflow_array   default  inputs       ``in_lookup_s3[352]``               lane 0 ``match_s4[14]``                             +936.3 ps
cz_overflow_array   default  clk          entry 126 ``profile``               lane 0 ``match_s4[126]``                            +2113.8 ps
cz_overflow_array   default  outputs      ``visibility[247]`` flop            ``visibility[247]``                                 +1630.2 ps
==================  =======  ===========  ==================================  ==================================================  ==========

The bucket match paths at ``default`` all run through one net that synthesis
leaves unbuffered: the slot RAM address of a lane, which drives 69 loads
(340 fF) from one AO21 cell and takes 2.2 ns on its own. The rest of the
path is about 0.85 ns, so the figure measures the missing buffer tree more
than the logic depth. OpenROAD ``repair_design`` on
the unplaced netlist only upsized that driver (internal slack +639.6 ps,
input path -467.8 ps, feedthrough -298.4 ps). Whether the path closes once
placement buffers the net was not measured, because the ``default`` bucket
match was not placed.

The feedthrough from ``in_valid_s3`` to ``inject_taken`` is combinational
through the lane's RAM enable and the injection compare of every slot RAM. It
fails at both sizes against the block's port budgets (1200 ps in, 1200 ps
out). At the top level both ends are internal, so the real budget is set by
the register block that takes ``inject_taken``, and that path was not timed
here.

The overflow array compares every entry with the key from its input port in
stage 3 and meets timing with 936 ps to spare at 128 entries.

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
  run with this flow.
- ``cz_overflow_array`` at ``max`` (256 entries) and ``cz_update_engine`` at
  ``default`` were started with ``make synth``. Neither had finished
  technology mapping in ABC when this was written (the engine after 70
  minutes on 224,126 generic gates, the overflow array after 50 minutes on
  720,382), so neither has figures.
- The gate-level test of the synthesized netlist in Icarus, started from X,
  was not run.
