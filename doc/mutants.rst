Mutation testing
================

The tests are checked by planting faults in the RTL and running the test
that should catch each one. A mutant is a deliberate test bug, in which one
line of one RTL file is changed, for example ``&&`` to ``||``. It is applied to a copy
of ``rtl/`` in the build folder, never to the repository, and never exists as
a switch in the design. A mutant is killed when its test fails by the
testbench's own checks, a concurrent assertion or the cycle watchdog.

The mutants are kept in one table, ``dv/mutants/mutants.tsv``. The table was
drawn once and committed before any mutant was run. A row leaves the table
only when its copy does not build or its line is gone from the RTL, and later
draws only add rows.

When a module is split and a row's line moves to another file with its text
unchanged, the row follows it there. Rows m21 and m22 moved in this way from
``cz_ring_fetch`` to ``cz_descriptor_reader``, and m26 from
``cz_update_front`` to ``cz_update_back``. Row m13 keeps its file and text,
and only its line number changed from 396 to 384 when the RAM groups moved
out of ``cz_hit_counter_bank``. Rows m16 and m17 followed the leaf counter
RAM into ``cz_placement_counter`` when the placement was split for the spare
tree, and their text lost the per-tree index (``count_write[tree]`` became
``count_write``), because that module holds the counters of one tree. The
fault of each is the same operator on the same expression. The re-cut
read made the port enable of ``cz_bucket_control`` a statement of two
lines, so row m04 now names its first line, which holds the same
``||`` that the fault turns into ``&&``. Rows m05 and m26 keep their text,
which now stands more than once in its file, so they name their new lines.

Row m08 keeps its fault on the new text of the injection flag in
``cz_ecc_inject`` (``assign inject_taken = write && inject_armed;``, line
24). Once the flip mask no longer depended on ``inject_taken``, the fault
changed only the flag, and ``ecc_ram_first`` passed with it. The bench now
checks ``inject_taken`` of both wrappers in every cycle and arms injections
during reads, and it kills m08 at the first armed read.

The bounded scrub visit and then the re-cut read added lines to
``cz_bucket_control`` above rows m04, m05 and m32, with the old and new text
unchanged. The table names lines 204 and 582 for m04 and m05. Row m32 still
names line 151, and the runner finds its text at line 164, where it occurs
once. Lines added above rows m01, m09, m10, m11, m12, m13, m19, m21, m22,
m25, m27, m28, m29 and m30 moved them in the same way, with their text
unchanged, and each text occurs once in its file, where the runner finds it
and prints a note.

Rows m06 and m07 were on the event merge of ``cz_bucket_match``, whose
lines are gone since the merge moved to ``cz_ecc_event_merge``. They left the
table, and a later draw of two datapath lines (``dv/mutants/draw.py
dv/mutants/mutants.tsv --control 0 --datapath 2``) added m31 and m32.

Running the mutants
-------------------

``make mutants`` runs ``dv/mutants/run.sh`` on the table, ``JOBS`` rows at a
time (4 when ``JOBS`` is not set). You can set ``ONLY`` to row ids or unit
names to run a subset, and ``KEEP=1`` to keep the object folders under
``build/mutants``. The runner works in three steps:

1. It verilates and compiles each testbench named in the table once on an
   unchanged copy of the RTL, and runs every named test there. Each must
   pass. A mutant's run may take ten times the baseline run, and at least
   ten minutes, of wall time. The testbench's cycle watchdog ends a hung run
   well before that, so a loaded machine does not turn a kill into a
   time-out.
2. For each row it copies ``rtl/``, checks that the old text is still on its
   line, and writes the new text in its place. When the line has moved and
   the old text occurs exactly once in the file, the fault is applied there
   and the move is printed. When the old text is gone, or occurs more than
   once away from its line, the row is not run.
3. It verilates the copy, reuses every baseline object whose generated
   source and headers are byte for byte the same, compiles the rest, and
   runs the test. A top-level run gets the testbench's cycle watchdog set to
   three times the cycles of its baseline run plus 10,000, because a
   top-level test that keeps checking lookups while its commands hang never
   trips its stall watchdog. ``make mutants`` also stops a top-level run at
   its first error (``ERROR_LIMIT=1``, passed to the testbench as
   ``+CZ_ERROR_LIMIT``), because the first error already kills the mutant.

A row whose waiver field begins with ``equivalent:`` is not simulated. Its
fault is proved equivalent by eqy with ``dv/mutants/equivalence/<id>.eqy``,
gold on ``rtl/`` and gate on the faulty copy, and the row fails the target
when the proof does not pass.

Object reuse is what keeps the target short. A one-line change often alters
one or two of the roughly 190 files that Verilator writes for the top-level
testbench, so a top-level mutant compiles only those. An object is reused
only when every input of its compile is identical: its source, every header
in its dependency file, and the precompiled header that it includes. When a
changed header leaves less than half of the objects reusable, the copy is
verilated again into four large files, which compile faster.

The runner prints one line per row and a summary. The target fails if any
row survives without a waiver, if more than two rows carry a waiver, or if
any row could not be run.

================  ==========================================================
result            meaning
================  ==========================================================
killed            the test failed by a check, an assertion or the watchdog
survived          the test passed on the faulty copy
waived            survived, with a reason in the table
not run           the old text is gone, the copy does not build, the run
                  exceeded its wall-clock limit, or the simulator stopped
                  without a message from the testbench
================  ==========================================================

A build error, a wall-clock time-out or a simulator crash is never counted
as a kill.

The table
---------

Each row holds these fields, separated by tabs.

=========  ===============================================================
field      contents
=========  ===============================================================
id         ``m01``, ``m02`` and so on, in order of file and line
unit       the module of the file
file       the RTL file
line       the line number at the draw
kind       ``control`` or ``datapath``
operator   the fault operator (see below)
old text   the line as drawn, without its indentation
new text   the faulty line
test       the run that should catch the fault, as ``list/run``, where the
           list is ``top`` (``dv/tests/cases/top.list``) or a unit
           (``dv/unit/<unit>/runs.list``)
waiver     the reason a surviving fault is accepted, or ``-``
=========  ===============================================================

Drawing the lines
-----------------

``dv/mutants/draw.py <table>`` lists every candidate line of the files in
``rtl/cz_acl.f``, shuffles them with ``shuf
--random-source=<(yes chenzhou)`` and takes the first 15 control and 15
datapath lines, at most two from any one file, so that the draw spreads
across the units. Run on an existing table, it keeps every row, leaves out
the lines already drawn, and appends the new rows with the next free ids.

A candidate line is a complete statement on one line: a continuous
assignment, an assignment in a procedural block, or an ``if`` or ``else if``
condition. These are left out:

* comments, declarations, port lists, instance connections and ``for``
  headers;
* the reset branches (``if (!rst_n)``) and generate conditions;
* the package, whose functions serve every unit, and the two RAM wrappers,
  whose simulation branch stands in for the SRAM macros.

A condition is control logic. An assignment is control logic when its target
names control state, for example a valid, ready, enable, push, pop, full,
empty, grant, busy, done, count, state, credit, request, commit, scrub or
interrupt signal. Every other line is datapath. The rule goes by names
only, so it can put a line that holds control state among the datapath rows
(Known issues).

Each line takes the first operator of this list that applies to its
expression (the right-hand side of an assignment, or the condition):

======  ============================  ==========================================
order   operator                      change
======  ============================  ==========================================
1       ``and_to_or``                 ``&&`` to ``||``
2       ``or_to_and``                 ``||`` to ``&&``
3       ``equal_to_unequal``          ``==`` to ``!=``
4       ``unequal_to_equal``          ``!=`` to ``==``
5       ``greater_equal_to_greater``  ``>=`` to ``>``
6       ``less_equal_to_less``        ``<=`` to ``<``
7       ``greater_to_greater_equal``  ``>`` to ``>=``
8       ``less_to_less_equal``        ``<`` to ``<=``
9       ``plus_to_minus``             binary ``+`` to ``-``
10      ``minus_to_plus``             binary ``-`` to ``+``
11      ``one_to_zero``               ``1'b1`` to ``1'b0``
12      ``zero_to_one``               ``1'b0`` to ``1'b1``
13      ``zeros_to_ones``             ``'0`` to ``'1``
14      ``ones_to_zeros``             ``'1`` to ``'0``
15      ``or_to_and_bitwise``         binary ``|`` to ``&``
16      ``and_to_or_bitwise``         binary ``&`` to ``|``
17      ``xor_to_or``                 binary ``^`` to ``|``
18      ``drop_not``                  ``!x`` to ``x``
19      ``drop_invert``               ``~x`` to ``x``
20      ``invert_condition``          ``if (c)`` to ``if (!(c))``
21      ``index_plus_one``            ``a[i]`` to ``a[i + 1'b1]``
======  ============================  ==========================================

Only the first match on the line is changed.

The test of a row is the fastest run whose purpose covers the file. Files
with a unit testbench of their own go to it: the bucket match files to
``bucket_match_slots8_leaves64_second_seed``, the SECDED wrappers to
``ecc_ram_first``, the hit counter bank to ``hit_counters_traffic``, the
rest of the hit counters to ``hit_counters_sum_saturation`` and the
placement arbiter to ``placement_minimum_build``. Every other file goes to
the top-level random mix on the minimum build (``random_mix_min_birch``).

Results
-------

The README (Measured results) gives the latest result of ``make mutants``
and its commit, and the Test plan (CI cost) gives its time. Most of the time
goes into the baseline builds of the five testbenches.

The first run of the table, before any new test, killed 24 of the 30 faults
in their tests. One (m10) hung the update engine and ran into the wall-clock
limit, because the top-level test kept checking lookups and its cycle
watchdog was then three million cycles. The runner now sets that watchdog
from the baseline run, and the watchdog catches the fault. Five faults
survived and were handled as follows.

=====  =======================  ===================================================
id     unit                     outcome
=====  =======================  ===================================================
m05    ``cz_bucket_control``    killed by the new run ``bucket_match_scrub_race``,
                                which writes a leaf in the cycle after its scrub
                                read, with a corrected error in that lane's
                                visibility word
m12    ``cz_epoch_ctrl``        waived, with the reason in the table
m13    ``cz_hit_counter_bank``  killed by the new run ``hit_counters_ecc_events``,
                                which plants corrected and uncorrectable words in
                                the counter banks and checks every ECC report and
                                the values read
m19    ``cz_regs``              killed by the new top-level test
                                ``register_readback_min_lantern``, which writes
                                the read-write registers in random order and reads
                                them all back
m20    ``cz_ecc_log``           proved equivalent by
                                ``dv/mutants/equivalence/m20.eqy``
=====  =======================  ===================================================

The three new runs pass on the unchanged RTL, and m12 is the only waiver.
m31 and m32 were killed in ``bucket_match_slots8_leaves64_second_seed``.
