Test plan
=========

The regression is the unit testbenches under ``dv/unit`` and the top-level
runs in ``dv/tests/cases/top.list``. Every run checks itself against the
reference model or, in a unit bench, against an independent implementation.
This guide lists what the regression must reach and how you measure it.

Build warnings
--------------

Every Verilator simulation build stops with an error when an elaboration
check of the RTL fires, whether the check is written as ``$fatal`` or
``$error``. That holds for the runs of ``make test`` and ``make coverage``,
the mutant and probe copies, and the gate-level testbench of ``make
gate-test``. Any other Verilator warning is printed in the build log and
does not stop the build, because the testbenches raise ``ZERODLY`` and
``SYMRSVDWORD`` warnings and the netlist raises ``UNOPTFLAT``. The builds
therefore pass ``-Wno-fatal`` together with ``-Werror-USERFATAL`` and
``-Werror-USERERROR``.

Running the coverage
--------------------

``make coverage`` builds every run of ``make test`` with Verilator line,
branch and cover point coverage (``COVERAGE=1``), runs the whole regression
once, and then runs ``make coverage-report``. The maximum build is the
exception: it is built and run without coverage (``COVERAGE_PLAIN_BUILDS`` in
``dv/dv.mk``), because its coverage build is about 166 MB of C++ and would be
the longest compile of the regression. Its run still passes or fails as in
``make test``, but its lines and cover points are not counted. You can run
``make coverage`` instead of ``make test``, because the same runs pass or
fail either way. The report merges the coverage file of every run with
``verilator_coverage`` and prints, for each RTL file and in total, the lines
and branches hit, then every cover point bin. It exits with an error when:

* lines or branches of the RTL are below 90% in total
* a cover point bin is missed and is not listed as unreachable, even when
  it is listed as a shortfall, whose entry only prints its reason
* a run that passed wrote no coverage file, or a coverage file has a line
  the report cannot parse
* a cover point named below has no data, or data exists for one not named
  here
* an exclusion matches nothing

Only files under ``rtl/`` count toward the line and branch figures.
Verilator instruments procedural blocks and functions only, so a continuous
assignment has no line or branch of its own, and a file made of instances
and assignments has no figure at all. Every
exclusion, of a source line or of an unreachable cover point bin, is listed
with its reason in ``dv/coverage_waivers.txt``. The annotated sources are
written to ``coverage_annotated`` in the build folder, marking each line
that was never reached.

Verilator 5.052 ignores ``binsof`` and returns 0 from ``get_coverage()``, so
the cover points use plain coverpoints and crosses, and the report reads the
counts from the coverage files.

Seeds and initial state
-----------------------

Every top-level run names its seed with ``+CZ_SEED``, and every unit run with
``+seed``. The runner also passes that value to Verilator as
``+verilator+seed``, together with ``+verilator+rand+reset+2``, so each run
starts the block from its own random initial state (the builds use
``--x-initial unique``). Note that Verilator 5.052 draws one value per
unpacked array, so every word of a RAM model, and every element of an array
of flops, starts from the same value as the others. To repeat a run outside
the runner, give the same plus-args. A ``+verilator+seed`` in a list line
overrides the run's seed for the initial state only.

The top-level testbench seeds its main thread with
``process::self().srandom()``, so each thread it forks draws from a stream of
its own. Without that, Verilator serves every thread from one generator in
the order the threads wake, which differs between a plain and a coverage
build, and the same seed would give different rules in ``make test`` and
``make coverage``.

The bound checkers start at the first reset that reaches the flops. Until
then the flops hold their random initial values, and the internal reset may
not have been asserted yet.

Plain and coverage builds
-------------------------

A plain and a coverage build of one run must give the same run, so that a
failure seen in ``make coverage`` repeats in ``make test`` and the coverage
figures belong to the stimulus of the tests. You compare them by running the
same list lines through ``dv/run_list.sh`` (the runner of ``make test`` and
``make coverage``) once with ``COVERAGE=0`` and once with ``COVERAGE=1``, and
comparing the two logs of each run. They must match line for line, apart
from the simulator's closing report of wall time and memory.

A coverage build of Verilator 5.052 puts a line counter after every
statement and into every function, and two of its optimizations then treat
testbench code differently from a plain build:

- A function that draws, in the right operand of ``&&`` or ``||`` or in a
  branch of ``?:``, is called unconditionally in a plain build and only when
  the left operand needs it in a coverage build.
- Neighbouring assignments to fields of one packed struct are merged into
  one statement in a plain build only. In ``make_rule`` of the top-level
  stimulus the merged statement called ``random_bits()`` ahead of the action
  and counter index draws, so both builds drew the same numbers in the same
  order but put them into different fields of the rule.

The second effect gave every top-level run with random rules different
rules in the two builds, until the testbenches were changed as described
below. In ``bad_commands_min_elm``, traced before that change, both builds made the same draws, value for value and in the same
order, yet the first lookup key aimed at a rule and the first descriptor
the block read already differed, and every later difference at the ports
(the ``m_axi_awvalid`` seen earlier among them) followed from them.

The block's initial state plays no part. Before the change, a plain build of
``bad_commands_min_elm`` gave the same log with ``+verilator+seed`` values of
1, 99 and 3232, and ``random_mix_min_birch``, ``lane_fairness_min_otter`` and
``completion_backpressure_min_puffin`` each gave the same log with an
initial-state seed other than their own. These runs cannot show a
dependence on RAM words that differ from each other (Seeds and initial
state).

The testbenches therefore draw in a statement of their own or under an
``if``, and into a variable of their own before the value goes into a
struct field. A note above ``cz_tb_log::chance`` says so, and the unit
benches follow the same rule.

After that change, every run of ``dv/tests/cases/top.list`` at the minimum
and default builds at the time gave the same log in both builds, and every
run passed in both. That is 20 runs at the minimum build and 39 at the
default build. The default runs were compared before a change to the ring
fetch and completion writer, and the two ``bus_error_restart`` runs that
came with that change after it. The runs added to the list since then have not been compared (Known
issues). The minimum build ran both ways through ``dv/run_list.sh`` with
``JOBS=1``. At the default build both models were made by Verilator with the runner's
flags, with their C++ compiled file by file instead of as one unit to keep
the compiler's memory down, and ran every list line with the runner's
plus-args. The maximum build has no coverage build and was not compared.
The 15 unit runs also gave the same log in both builds, through
``dv/run_list.sh`` with ``JOBS=1``. The figures below are the same in both
builds.

.. list-table::
   :header-rows: 1

   * - run
     - last cycle
     - lookups checked
     - completions checked
   * - ``random_mix_min_birch``
     - 66,476
     - 61,537
     - 2,752
   * - ``overflow_churn_min_ibis``
     - 57,254
     - 44,231
     - 1,292
   * - ``bad_commands_min_elm``
     - 35,181
     - 2,851
     - 80
   * - ``reserved_fields_min_wren``
     - 34,589
     - 1,713
     - 77
   * - ``fatal_free_list_min_flint``
     - 267,709
     - 104,551
     - 17,150
   * - ``register_readback_min_lantern``
     - 33,684
     - 0
     - 0
   * - ``action_ecc_min_cypress``
     - 33,765
     - 29
     - 6
   * - ``slot_corrected_min_dahlia``
     - 33,593
     - 14
     - 6
   * - ``visibility_uncorrectable_min_falcon``
     - 33,610
     - 45
     - 8
   * - ``counter_uncorrectable_min_gravel``
     - 33,487
     - 13
     - 2
   * - ``control_corrected_min_hazel``
     - 34,900
     - 64
     - 29
   * - ``descriptor_ecc_min_larch``
     - 34,515
     - 112
     - 10
   * - ``descriptor_ecc_reserved_min_nettle``
     - 34,719
     - 136
     - 12
   * - ``leaf_count_corrected_min_kelp``
     - 33,719
     - 32
     - 9
   * - ``free_list_scrub_min_marten``
     - 664,869
     - 710,111
     - 775
   * - ``lane_fairness_min_otter``
     - 58,233
     - 46,125
     - 1,006
   * - ``completion_backpressure_min_puffin``
     - 75,853
     - 75,913
     - 1,552
   * - ``cut_positions_unused_min_saffron``
     - 62,039
     - 53,388
     - 855
   * - ``bus_error_restart_min_quill``
     - 44,727
     - 17,398
     - 182
   * - ``bus_error_restart_fetch_min_yew``
     - 39,975
     - 10,847
     - 246
   * - ``random_mix_default_amber``
     - 61,179
     - 51,525
     - 1,242
   * - ``update_rate_mix_default_delta``
     - 95,593
     - 116,083
     - 4,137
   * - ``update_rate_mix_latency_default_fathom``
     - 98,394
     - 119,780
     - 4,133
   * - ``table1_placement_default_ember``
     - 198,271
     - 30,966
     - 16,456
   * - ``r1_modify_batch_default_fjord``
     - 55,457
     - 40,775
     - 1,036
   * - ``r2_commits_default_garnet``
     - 35,303
     - 3,856
     - 96
   * - ``r3_barriers_default_harbor``
     - 35,367
     - 3,412
     - 144
   * - ``r4_full_modify_default_indigo``
     - 36,265
     - 4,784
     - 158
   * - ``r6_single_batches_default_juniper``
     - 43,620
     - 18,720
     - 408
   * - ``r7_adversarial_idle_default_kestrel``
     - 57,175
     - 44,111
     - 1,075
   * - ``r10_control_ecc_default_lagoon``
     - 47,522
     - 25,918
     - 795
   * - ``r11_lane_scrub_ecc_default_meadow``
     - 49,222
     - 29,080
     - 555
   * - ``delete_reinsert_default_nectar``
     - 37,275
     - 6,743
     - 121
   * - ``overflow_spill_default_orchid``
     - 33,824
     - 1,482
     - 32
   * - ``overflow_churn_default_mistral``
     - 56,978
     - 43,680
     - 1,296
   * - ``range_straddle_default_pebble``
     - 36,220
     - 3,750
     - 53
   * - ``counter_clear_default_quartz``
     - 34,569
     - 3,038
     - 2
   * - ``uncorrectable_winner_default_raven``
     - 34,576
     - 2,936
     - 6
   * - ``cleanup_overlap_default_sierra``
     - 37,889
     - 8,268
     - 209
   * - ``reset_mid_fetch_default_tundra``
     - 108,305
     - 139,773
     - 335
   * - ``counter_ecc_scrub_default_umber``
     - 34,170
     - 2,182
     - 2
   * - ``cut_after_empty_default_violet``
     - 33,408
     - 593
     - 15
   * - ``first_cycle_default_willow``
     - 37,003
     - 67,927
     - 118
   * - ``bus_error_fetch_default_xenon``
     - 38,880
     - 9,791
     - 250
   * - ``bus_error_completion_default_yarrow``
     - 38,943
     - 9,845
     - 242
   * - ``completion_full_default_zephyr``
     - 40,110
     - 12,545
     - 69
   * - ``reset_mid_batch_default_alder``
     - 109,963
     - 142,915
     - 445
   * - ``reset_mid_traffic_default_basalt``
     - 109,460
     - 141,899
     - 394
   * - ``idle_violation_default_cedar``
     - 35,726
     - 2,440
     - 106
   * - ``leaf_count_fatal_default_birchwood``
     - 35,347
     - 4,319
     - 6
   * - ``scrub_interval_default_dune``
     - 38,459
     - 0
     - 0
   * - ``batch_limit_default_aspen``
     - 52,988
     - 36,154
     - 1,053
   * - ``fatal_directory_default_heron``
     - 72,977
     - 10,914
     - 119
   * - ``fatal_shadow_default_osprey``
     - 73,076
     - 11,088
     - 119
   * - ``fatal_batch_log_default_glacier``
     - 73,085
     - 11,093
     - 120
   * - ``lane_fairness_default_nutmeg``
     - 73,336
     - 74,362
     - 2,204
   * - ``completion_backpressure_default_rowan``
     - 77,527
     - 77,854
     - 1,556
   * - ``cut_positions_unused_default_thistle``
     - 77,513
     - 82,398
     - 2,691
   * - ``commit_latency_default_walnut``
     - 66,219
     - 61,036
     - 1,591

The row of ``r7_adversarial_idle_default_kestrel`` predates the idle
placement that swaps ends every window (Reset, lookup rate and drain
checks) and the batches aimed at the worst idle phase, which change its
stimulus, and the new run has not been compared.

Cover points
------------

The testbench samples the cover points in ``dv/tb/cz_coverage.svh`` from
what it sees at the ports and in its reference model. The points marked
internal are sampled by ``dv/tb/cz_coverage_probe.sv``, which is bound into
the top level and reads the nets between units.

=================================  ===========================================  ============================  ==========================
cover point                        bins                                         sampled at                    stimulus
=================================  ===========================================  ============================  ==========================
``command_cg.kind_status``         insert, delete, modify, commit, tree-cut     each completion record that   random mixes, r2_commits,
                                   and unknown opcode, each against the eight   the host driver checks        bad_commands, batch_limit
                                   status codes
``batch_cg.size_point``            commit batch count 0, 1, 2 to 255, 256,      each commit completion        r2_commits,
                                   257 and more                                                               r6_single_batches,
                                                                                                              r1_modify_batch,
                                                                                                              batch_limit
``placement_cg.profile_where``     IPv4 and IPv6 rules placed in a bucket and   each insert or modify with    random mixes,
                                   in the overflow                              status OK                     overflow_spill
``pair_cg.position_where``         an IPv6 rule in the first, an inner or the   each IPv6 placement           random mixes, r3_barriers,
                                   last aligned pair, in a bucket and in the                                  table1_placement
                                   overflow
``tree_cut_cg.tree_profile``       tree-cut of an empty tree (OK) and of a      each tree-cut completion      random mixes,
                                   non-empty one (TREE_NOT_EMPTY), for each     with either status            cut_after_empty,
                                   profile                                                                    r3_barriers
``queue_full_cg.queue_point``      a tree's lane write queue full, an action    every cycle (internal)        update_rate_mix,
                                   queue full                                                                 cleanup_overlap
``commit_cg.cleanup_point``        a commit reaching the update engine while    each commit the engine        r2_commits, update_rate_mix
                                   the previous drain or cleanup runs, and      accepts (internal)
                                   while the epoch controller is idle
``ecc_cg.class_kind``              corrected and uncorrectable errors in each   every error event a unit      r10_control_ecc,
                                   of the ten memory classes                    reports (internal)            r11_lane_scrub_ecc,
                                                                                                              counter_ecc_scrub,
                                                                                                              uncorrectable_winner,
                                                                                                              action_ecc, slot_corrected,
                                                                                                              visibility_uncorrectable,
                                                                                                              visibility_corrected,
                                                                                                              counter_uncorrectable,
                                                                                                              control_corrected,
                                                                                                              leaf_count_corrected,
                                                                                                              leaf_count_fatal,
                                                                                                              descriptor_ecc
``counter_clear_cg.event_point``   a counted hit on the index of a read-and-    each counted result while a   counter_clear
                                   clear between its COUNTER_INDEX write and    read-and-clear is in flight
                                   done, and two such hits on consecutive
                                   cycles
``idle_cg.lane_phase``             the idle cycle of each lane at each of the   each idle cycle the parser    every run with lookups
                                   16 phases of its window                      model places
``recut_status_cg.status_point``   ok, full, tree_not_empty, bad_command,       each re-cut completion        random mixes,
                                   fatal, not_eligible and unreadable           record the host driver        recut_refusals, recut_ecc
                                                                                checks
``recut_phase_cg.phase_point``     check, clear and move, each seen in a        each RECUT read by the host   recut_reset, recut_ecc
                                   RECUT read with running set                  driver
``recut_reset_cg.when_point``      a reset in the check pass, the clear, the    each reset that follows a     recut_reset
                                   move pass and the cleanup walk               RECUT read within 32 cycles
``recut_retry_cg.retry_point``     other_lane: an OK re-cut that read a rule    each OK re-cut completion     recut_ecc
                                   from its second lane copy
=================================  ===========================================  ============================  ==========================

Command types against statuses include pairs that the specification rules
out, for example a commit with DUPLICATE_ID. These bins are listed as
unreachable in ``dv/coverage_waivers.txt`` with the rule that excludes each.

Directed top-level tests
------------------------

The random mixes reach most of the specification, but some rules need a
test of their own. These runs are in ``dv/tests/cases/top.list``, and each
checks every completion record and every lookup against the reference model.

=============================  ================  ==================================================
test                           builds            what it drives and checks
=============================  ================  ==================================================
``cut_positions_unused``       min, default      Three rounds of tree-cuts with counts below
                                                 log2(LEAVES), whose positions past the count are
                                                 value-and-mask bits, port bits or IPv4 bits 148
                                                 and up, never a used position of the same tree.
                                                 Rules are exact on their tree's cut bits and
                                                 wildcarded or exact on its unused positions.
                                                 Lookups aim at the rules with the unused key bits
                                                 left random. CUT_COUNT and all 12 CUT_POSITION
                                                 registers are read back after each round of cuts.
``completion_backpressure``    min, default      A write response latency of 1,200 cycles and
                                                 responses at least 200 cycles apart
                                                 (``+CZ_WRITE_LATENCY``, ``+CZ_B_DELAY``) under a
                                                 1,500-command mix written to the ring at once.
                                                 The run fails unless 8 write bursts were
                                                 outstanding, a burst carried 8 records, and
                                                 CMD_HEAD stood still for 200 cycles or more with
                                                 commands waiting and 8 bursts outstanding.
                                                 Then 600 more commands (``+CZ_PULSE_COMMANDS``)
                                                 run in pulses. The memory model holds every
                                                 write response until a burst rises beside
                                                 exactly four others, and then answers within 1
                                                 to 6 cycles until at most one is outstanding.
                                                 The run fails unless 20 bursts of 8 records rose
                                                 beside exactly four others.
``commit_latency``             default           Batches of 1 to 31 inserts, deletes, modifies or
                                                 insert and delete pairs, each written to the
                                                 ring with its commit, and small batches right
                                                 behind full ones. Every flip must come within 64
                                                 cycles of the batch's last lane push.
``overflow_churn``             min, default      Eight batches of 160 inserts, moves and deletes
                                                 of rules that no tree takes, over an ID pool of
                                                 three quarters of ``OVERFLOW``, a third of them
                                                 IPv6 pairs. The completion ring (64 records) is
                                                 held full while each batch is fetched, so the
                                                 engine then runs the buffered commands back to
                                                 back. The run fails unless a quarter of the
                                                 commands were placed in the overflow and one
                                                 engine overflow write in 16 commands came two
                                                 cycles after another. ``cz_update_checker``
                                                 counts the overflow fills decided while the
                                                 taken fill ahead is still on the decision
                                                 outputs and placed above it, and
                                                 ``+CZ_REQUIRE_FILL_PAIRS`` sets how many the
                                                 run needs, 8 at the minimum build and none at
                                                 the default build, whose figure was not
                                                 measured. The minimum-build line reached 45
                                                 (``dv/run_list.sh``, the runner of ``make
                                                 test-top-overflow_churn``).
``slot_corrected_lanes``       min               Single-bit errors planted by ECC_INJECT in slots 0
                                                 and 1 of one leaf, slot 0 in the lane 0 copy and
                                                 slot 1 in the lane 1 copy. Both lanes then look
                                                 up the leaf 480 times each in the same windows,
                                                 so both report in the same and consecutive
                                                 cycles. ECC_CORRECTED must count every lookup
                                                 (960) after one cycle per lookup of lag, and
                                                 ECC_LAST_MEMORY and ECC_LAST_ADDRESS must name a
                                                 planted word. One more lookup on each lane alone
                                                 must then log that lane's word.
``visibility_corrected``       min               A single-bit error armed for the cleanup's rewrite
                                                 of a leaf's visibility word after a commit.
                                                 Lookups on the other lane count nothing, each
                                                 lookup on the lane with the error hits and counts
                                                 one corrected error, and ECC_LAST_MEMORY and
                                                 ECC_LAST_ADDRESS name the word. It holds the
                                                 corrected visibility bin of ``ecc_cg`` without
                                                 relying on the random ECC mixes.
``reserved_fields``            min               Deletes, commits, inserts, modifies and tree-cuts,
                                                 each with one reserved bit set inside words 0 to
                                                 23 (for a delete, among others, the profile,
                                                 priority, counter index, action, value and mask
                                                 bits, and for a commit also the rule ID). Each
                                                 must complete with BAD_COMMAND and no effect.
``bus_error_restart``          min               Every completion burst (``bus_error_restart``) or
                                                 descriptor burst (``bus_error_restart_fetch``)
                                                 in flight gets SLVERR. The host clears BUS_ERROR
                                                 and restarts the ring while at least one of
                                                 those error responses is still due, and fails
                                                 the run if none is. Every command after the
                                                 restart must complete, and BUS_ERROR and the
                                                 interrupt must stay clear.
``register_access``            min               Unmapped offsets, writes to read-only registers,
                                                 ones outside every read-write field, random byte
                                                 strobes, write data ahead of or behind its
                                                 address, nonzero AxPROT, reads started beside
                                                 writes under a command mix, ring registers
                                                 written while the ring runs, and a write to
                                                 IRQ_STATUS without byte 0. With
                                                 ``+CZ_BASE_LOW_BITS`` it also writes ones to the
                                                 alignment bits of the ring bases, which read 0.
``ring_geometry``              min               The random mix on two-entry rings, on rings that
                                                 straddle a 4 KB boundary from bases that are not
                                                 burst aligned, and on 2^15-entry rings with all
                                                 upper address bits set.
``index_wrap``                 min               Mostly empty commits, about 69,500 commands in
                                                 all, so that CMD_HEAD, CMD_TAIL, CPL_HEAD and
                                                 CPL_TAIL wrap at 2^16, and then the random mix
                                                 across the wrap of the 16-bit epoch, once on
                                                 small rings and once on 2^15-entry rings. Each
                                                 run takes about 1.4 million cycles.
``bus_error_last_beat``        min               A read error on the last beat of a fetch burst
                                                 of two or more descriptors, its earlier beats
                                                 OKAY.
``rule_id_span``               min, default      Rule IDs over the whole 15-bit range in groups
                                                 that differ in one of ID bits 10 to 14, counter
                                                 indices that differ in a high bit, and packet
                                                 lengths over the whole 14-bit port. Every hit
                                                 counter that took a hit is read back.
``rule_limit``                 default           The Table I fill to 16,384 rules, then inserts
                                                 past the limit (FULL), three deletes and five
                                                 inserts in one batch (three OK) and modifies at
                                                 the limit.
``cut_repeats``                min, default      Tree-cuts at the full count with repeated
                                                 positions, a destination port bit and the last
                                                 bit of the profile among them, then the random
                                                 mix.
``register_low_bits``          min, default      The random mix with random values in address
                                                 bits 1:0 of every register access. Then every
                                                 register and a dozen unmapped words are read
                                                 at each low-bit value, every read-write
                                                 register is written through each low-bit value
                                                 under random strobes (the ring layout with
                                                 ring_enable set and clear), and IRQ_STATUS,
                                                 BUS_ERROR, the counts, the read-only registers
                                                 and COUNTER_INDEX are written the same way.
                                                 Every read is compared with the register map
                                                 model, and a bit the model cannot know (the
                                                 ring_running bit) with a read of the aligned
                                                 word. Every write must be answered with OKAY,
                                                 the writes to read-only registers included,
                                                 except at an unmapped word (SLVERR), and
                                                 COUNTER_INDEX must read 0 with OKAY at each
                                                 low-bit value after every counter read is
                                                 started.
``ring_enable_clear``          min, default      Eight rounds that clear ring_enable at a random
                                                 point while a batch of 80 to 160 commands waits,
                                                 every second round with a read latency of 300
                                                 cycles, then a calibration round and eight aimed
                                                 rounds. An aimed round holds the read data of a
                                                 full fetch, releases it, waits for the first new
                                                 burst and places the write cycle of the clear
                                                 from two cycles before to two after the cycle in
                                                 which the second is due, as far apart as the
                                                 calibration round found them. No read burst may
                                                 start after the cycle following the write cycle
                                                 of the clear, in which BVALID rises. Three
                                                 STATUS reads beside the clear must show
                                                 ring_running unchanged up to the cycle after the
                                                 write cycle and 0 from the second cycle after
                                                 it. CMD_HEAD must stop between its value before
                                                 the clear and the last descriptor received when
                                                 the clear was answered, CPL_TAIL must equal it,
                                                 every completion must match the model, and
                                                 ring_stopped, BUS_ERROR and IRQ cause 1 must
                                                 stay clear while cause 0 is set for the records
                                                 written. The slow rounds set ring_enable again
                                                 while read bursts are still in flight, and the
                                                 first new burst must start at CMD_HEAD after
                                                 every earlier one has drained. Two STATUS reads
                                                 beside each restart must show ring_running 0 up
                                                 to the cycle after its write cycle, and it must
                                                 read 1 once the restarted ring has run its
                                                 commands.
``counter_busy``               min, default      Four counters with hits. In every counter read
                                                 COUNTER_STATUS.busy must read 0 in the write
                                                 cycle of COUNTER_INDEX and 1 in the cycle after
                                                 it, and done must be set when busy falls. Then
                                                 24 pairs of COUNTER_INDEX writes to two
                                                 different counters, each with or without clear.
                                                 The second write starts some cycles after the
                                                 first one's response, beside a COUNTER_STATUS
                                                 read that acts in its write cycle. When that
                                                 read shows busy, the second write must be
                                                 ignored (the results are the first counter's and
                                                 the second counter keeps its count), and
                                                 otherwise it must be taken. The gap grows by one
                                                 cycle a trial until two writes have found busy
                                                 clear, and is then drawn at random up to the
                                                 first gap that did.
``irq_clear_race``             min, default      The memory model holds completion write
                                                 responses and releases each in a chosen cycle.
                                                 The cycles from a response to the rise of
                                                 ``irq`` and from an IRQ_STATUS write to its
                                                 fall are measured four times each and must not
                                                 vary. A response is then swept from three
                                                 cycles before to three after the cycle of an
                                                 IRQ_STATUS clear of cause 0, and ``irq`` and
                                                 cause 0 must follow the rule that an event in
                                                 the cycle of its clear leaves the bit set.
``ecc_inject_race``            min, default      The memory model holds a descriptor's read data
                                                 and releases it in a chosen cycle, so the
                                                 descriptor buffer takes an armed injection in
                                                 the cycle T of the eighth beat. A hit counter
                                                 bank takes one in the cycle T that comes 25
                                                 cycles after a hit on its lane is presented.
                                                 Reads of ECC_INJECT around three takes of each
                                                 of the three memories must show armed 1 up to
                                                 T + 1 (buffer) or T (bank) and 0 after it. A
                                                 second ECC_INJECT write (double-bit) is then
                                                 placed with its write cycle from T - 2 to T + 2
                                                 around the take of a single-bit request, on the
                                                 buffer and on both banks. The outcome must
                                                 follow the interface specification (Memory
                                                 protection). The take gets the new request at
                                                 T - 1 and earlier and the old one from T on, and
                                                 the new one stays armed for the next write from
                                                 T + 1 on (buffer) or from T on (bank). The ECC
                                                 counts, the last event and the counter value
                                                 are checked after each trial, and the run fails
                                                 if a write cycle from T - 2 to T + 1 is not
                                                 reached.
``register_timing``            min, default      With BREADY and RREADY held high, sixteen
                                                 read-write registers are each written 16 times
                                                 beside a read of the same register that acts
                                                 from one cycle before to two cycles after the
                                                 write cycle, with the write data ahead of or
                                                 behind its address. A read must return the old
                                                 value up to the write cycle and the new one
                                                 after it, and BVALID and RVALID must rise in
                                                 the cycle after their access acts. CUT_SELECT
                                                 then switches between two cut sets beside reads
                                                 of CUT_COUNT and CUT_POSITION[0], which must show
                                                 the new set from the second cycle after the
                                                 write cycle. ``irq`` must change in the second
                                                 cycle after the write cycle of IRQ_ENABLE and
                                                 IRQ_STATUS writes, and rise in the third cycle
                                                 after the B handshake of a completion write
                                                 with cause 0 enabled.
``register_reset_values``      min               Every register whose value after reset the
                                                 interface specification gives, read while the
                                                 initialization sweep runs and again after it.
``same_leaf_pairs``            min, default      Twelve streams of about 100 commands on 16 leaves
                                                 of tree 0, in pairs on one leaf: two inserts, a
                                                 delete and an insert, a modify within the leaf
                                                 and an insert, a move to another leaf followed by
                                                 a command on either leaf, and two deletes.
``leaf_alternation``           min, default      Eight such streams that take two or four leaves of
                                                 tree 0 in turn, with inserts, deletes and modifies
                                                 within a leaf.
``release_then_insert``        min, default      192 rounds of a batch whose last command deletes
                                                 a committed rule, its commit, and at once an
                                                 insert that reads the counter of the freed
                                                 slot's leaf, and a second commit. Every rule
                                                 takes a leaf of tree 0 or one of tree 1.
                                                 The rounds vary the commands ahead of the delete
                                                 (0 to 11), the lookup load (100, 50, 20 and 5%)
                                                 and the idle cycle placement.
``hazard_busy_early``          min, default      A batch whose last command deletes or modifies a
                                                 rule of one leaf, its commit, and at once a batch
                                                 that works on that leaf, in many rounds (Idle and
                                                 drain counterexamples).
``hazard_no_drain``            min, default      An empty commit with lookups in flight, then an
                                                 insert into the overflow and its commit, in many
                                                 rounds (Idle and drain counterexamples).
``hazard_drain_reuse``         min, default      Batches of modifies that take every queued action
                                                 entry, each led by a modify of a rule that both
                                                 lanes look up across the flip, and right behind
                                                 the commit a modify that can take that rule's old
                                                 entry again (Idle and drain counterexamples).
``bus_error_clear_busy``       min, default      Eight rounds of about 150 commands under full
                                                 lookup load, each with one completion burst
                                                 answered with SLVERR or DECERR. BUS_ERROR is
                                                 cleared as soon as the error response has been
                                                 taken, and a read of STATUS after the clear
                                                 shows whether a command was still in the
                                                 engine. Once the engine is idle, the records
                                                 from the failed burst's position up to CPL_TAIL
                                                 must be those of the last commands fetched, in
                                                 ring order, written after the clear and equal
                                                 to the model's, and at least one completion
                                                 must have been dropped. The run fails unless a
                                                 round cleared BUS_ERROR with a command in the
                                                 engine.
``bus_error_both``             min, default      Eight rounds in which the memory model holds
                                                 the SLVERR or DECERR response of a completion
                                                 burst and the error data of a descriptor burst
                                                 and releases both in one cycle. BUS_ERROR must
                                                 hold both error bits and the response, and
                                                 BUS_ERROR_ADDR one of the two burst addresses.
                                                 A write with a single 1 in bit 0, 1, 2 or 3
                                                 must clear all four bits. CMD_HEAD must stay at
                                                 the dropped descriptor and CPL_TAIL at the
                                                 failed record, and the ring must restart.
``idle_violations_clear``      min, default      21 trials, each a window in which lane 0 alone
                                                 has no idle cycle and then one in which neither
                                                 lane has. A write of IDLE_VIOLATIONS is swept
                                                 from 10 cycles before to 10 after the second
                                                 window's last cycle. The count must end at 2
                                                 when the write cycle is at most the third cycle
                                                 after that window, in which both windows are
                                                 counted, and at 0 otherwise, and one write cycle
                                                 must fall in the counting cycle.
``irq_race_bus_error``         min, default      IRQ cause 1 from a completion write answered
                                                 with SLVERR, raced against its clear (see the
                                                 IRQ cause races below).
``irq_race_ecc_corrected``     min, default      IRQ cause 2 from a corrected descriptor buffer
                                                 error, and with ``irq_race_ecc_uncorrectable``
                                                 cause 3 from an uncorrectable one.
``irq_race_engine_fatal``      min, default      IRQ cause 4 from a delete that reads a rule
                                                 directory entry written with a double-bit error.
``irq_race_idle_violation``    min, default      IRQ cause 5 from a window in which neither lane
                                                 has an idle cycle.
=============================  ================  ==================================================

The ring fetch has a unit bench of its own (``dv/unit/ring_fetch``) for
timing that the top-level memory model cannot aim at. It answers a
completion write with SLVERR or DECERR from two cycles before to two cycles
after the cycle that sets ring_enable again, and checks that the ring stays
stopped with no read burst until BUS_ERROR is cleared and ring_enable is set
once more, and that it fetches after that.

The bucket match unit bench (``dv/unit/bucket_match``) plants single-bit
errors in several banks of one leaf through a backdoor, with lookups and
writes off, and lets the scrubber visit the leaf once. Every planted word
that is not stuck must hold its original code word when the scrubber reaches
the next leaf, and the visit must take one read per planted word plus one.

==============================================  ==============================================
run                                             planted errors
==============================================  ==============================================
``bucket_match_scrub_leaf_three_banks``         three banks
``bucket_match_scrub_leaf_all_banks``           every bank, then every bank with the highest
                                                stuck (SLOTS 8, and SLOTS 32 in the
                                                ``_slots32`` run)
``bucket_match_scrub_leaf_stuck_lowest``        two banks, then two banks with the lower one
                                                stuck, so that the higher one must still be
                                                written back in the visit
==============================================  ==============================================

IRQ cause races
~~~~~~~~~~~~~~~

The ``irq_race`` tests race IRQ causes 1 to 5 as ``irq_clear_race`` races
cause 0. Each places the event of its cause in a chosen cycle and sweeps it
from three cycles before to three after the write cycle of an IRQ_STATUS
write that clears that cause, and the bit and ``irq`` must follow the rule
that an event in the write cycle or later leaves the bit set. The events
come from these sources:

=====  =======================================================================
cause  event placed by the testbench
=====  =======================================================================
1      a completion write whose SLVERR response the memory model releases in
       a chosen cycle, after which the ring is restarted
2, 3   a commit descriptor written to the descriptor buffer with an injected
       single-bit or double-bit error, whose read data the memory model
       releases in a chosen cycle
4      a delete of a rule whose directory entry was written with a
       double-bit error, its descriptor released the same way
5      a window in which the lookup driver leaves neither lane idle
=====  =======================================================================

Before the sweep, the cycles from the event to the rise of ``irq`` and from
the clear's later handshake to its fall are measured four times and must
not vary. The fall must come 3 cycles after the handshake, and for causes 1
and 5, whose event cycles the interface specification gives (Interrupts),
the rise must come 3 cycles after the error response's handshake and 5
cycles after the window's last cycle. Causes 2 to 4 have no event cycle at
the ports, so their sweeps rest on the measured rise alone. It came 14
cycles after the descriptor's release for causes 2 and 3 and 21 cycles
after it for cause 4 on the minimum-build lines of ``make
test-top-irq_race_ecc_corrected``, ``test-top-irq_race_ecc_uncorrectable``
and ``test-top-irq_race_engine_fatal``. Cause 4 stops the engine until
reset, so each of its events starts from a reset and its sweep starts with
the cause clear. Every sweep must place one of its 7 trials in the write
cycle.

In ``bus_error_clear_busy_min_gorse`` every one of the 8 rounds cleared
BUS_ERROR with a command still in the engine, 38 records were written from
CPL_TAIL after the clears and 27 completions were dropped (the
minimum-build line of ``make test-top-bus_error_clear_busy``). In
``idle_violations_clear_min_kittiwake`` one of the 21 writes had its write
cycle in the cycle that counts both windows, and the count ended at 2
there as the specification requires.

``random_mix_quiet_min_hawthorn`` runs the random mix of
``random_mix_min_birch`` on a seed of its own with ``+CZ_QUIET_EVERY=1``.
After every batch of the mix it waits for the batch's completions and then
leaves the block idle for 128 to 512 cycles, so the engine and the epoch
controller go idle and ``cz_leaf_count_checker`` checks its properties
between batches. The fill of 1,100 inserts runs without idle windows. On the
unchanged RTL the run takes 86,183 cycles and the checker counts 12,645
checked quiet cycles, against 826 in 66,476 cycles for
``random_mix_min_birch``.

The ports do not show when a table write lands, so ``commit_latency`` takes
the batch's last lane push from the update engine's push nets, which the
testbench probes at the top level as ``update_rate_mix`` does. A push comes
before its write lands, so this measure is the stricter one.

The memory model checks the write side of the memory port in every run.
More than 8 write bursts outstanding is an error, and so is a burst of more
than 8 records, a burst outside the completion ring, and a burst of fewer
than 8 records that does not end at the ring end or a 4 KB boundary when
four or more other bursts are outstanding in the cycle its AWVALID rises.
Those others rose in earlier cycles and have not been answered, so they
were outstanding in the cycle before as well, and the specification's rule
applies whichever of the two cycles the block decides in.
``completion_backpressure`` fails unless 20 bursts of 8 records were formed
with exactly four others outstanding. Its first phase forms one, when the
write side first fills, and its pulse phase one in nearly every hold.
``completion_backpressure_min_puffin`` formed 54, 53 of them in the 54
holds of the pulse phase, when run through ``dv/run_list.sh`` as ``make
test-top-completion_backpressure`` runs it, on its list line alone. The
default-build run passed in the regression of ``bash .ci/run`` on commit
``ada8c3e``, so it formed at least 20, and its count was not recorded. The
host driver also checks every commit
with OK status at the ports: ``acl_action_epoch`` must show the new epoch
after the last beat of the commit's descriptor arrives and no later than the
data beat of its completion record.

Reset, lookup rate and drain checks
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A port monitor in the environment (``dv/tb/cz_port_monitor.svh``) watches
every reset of every top-level run. Count the cycles from the first cycle in
which ``rst_n`` is high, which is cycle 0. The internal reset is released on
the second rising edge, at the end of cycle 1, so in cycles 0 and 1
``acl_parser_ready``, both result valids and every ready and valid output of
the AXI4-Lite and AXI4 ports must be low. ``acl_parser_ready`` must rise in
cycle 3 and stay high until ``rst_n`` falls again, because the block has no
backpressure. RREADY and BREADY must be high from cycle 3 on.

The interface specification (Clock and reset) opens every port in cycle 3,
so a register access must be taken exactly in cycle 3. In
``first_cycle_not_ready_min_zinnia`` the block took the register access and
the first lookup in cycle 3 after each of its three resets (the
minimum-build line of ``make test-top-first_cycle``). The same line failed with 15 errors on a copy of
the RTL whose ``acl_parser_ready`` and register port open 16 cycles late, a
deliberate test bug that is not part of the repository.

At the end of every test the environment also fails the run when one of
three bound checkers compared nothing although the test gave it work. See
Free list, leaf count and lookup result checkers.

==========================  ======================================================
test                        what must be reached, or the run fails
==========================  ======================================================
``first_cycle``             Three resets. A register read (resets 0 and 2) or a
                            write (reset 1) is held valid from cycle 0, and its
                            address handshake, and the write's data handshake,
                            must come in cycle 3. Lookups are offered on
                            both lanes from the first cycle ``acl_parser_ready``
                            is high, and the first must be taken in cycle 3.
``update_rate_mix``         Once the lanes have opened, the lookup driver keeps
                            to its window schedule whatever ``acl_parser_ready``
                            shows, so a ready that falls refuses lookups instead
                            of pausing the driver. Every lookup offered must be
                            taken and must get its result on its lane, every
                            cycle that offers a lookup on both lanes must take
                            both, and in the N cycles of command traffic each
                            lane must take at least N - ((N + 14) / 16 + 1)
                            lookups, which allows one idle cycle in each aligned
                            window that the N cycles meet.
``r7_adversarial_idle``     Each lane's idle cycle takes the first and the last
                            cycle of its window in turn, lane 0 starting with
                            the first and lane 1 with the last, so every second
                            gap between idle cycles on a lane is 31 cycles.
                            Each lane must reach that spacing, measured at the
                            ports, and never a wider one. Phases are counted in
                            the 32-cycle period from a lane 0 idle cycle that
                            opens a 31-cycle gap. The memory model holds the
                            last descriptor of a batch and releases it so that
                            its last beat is taken at a chosen phase. Two sweeps
                            of batches of one insert over all 32 phases find the
                            phase with the longest delay from that beat to the
                            change of ``acl_action_epoch``, taking the shorter
                            delay of the two sweeps at each phase. Then 64
                            batches of 1 to 32 random commands, each ending on
                            an insert of a fresh rule ID and written with its
                            commit, release their last descriptor at that phase
                            once STATUS.epoch_idle shows the earlier writes have
                            landed. A batch is aligned when its last beat is
                            taken at that phase and the epoch changes no sooner
                            than the worst sweep delay after it. At least 48 of
                            the 64 batches must be aligned.
``reset_mid_fetch``,        Before each of the two resets the test waits up to
``reset_mid_batch``,        20,000 cycles for work of its kind at the ports:
``reset_mid_traffic``       read bursts and write transfers outstanding on the
                            memory port (fetch), a completion of the open batch
                            with more of its commands still to complete (batch),
                            or lookups in flight on both lanes with commands
                            still to complete (traffic). A reset without it
                            fails the run.
``delete_reinsert``,        A commit counts as met when the next command, an
``cleanup_overlap``         insert, delete or modify, had its descriptor's last
                            beat taken on the memory port no later than the
                            cycle ``acl_action_epoch`` changed. That command is
                            then in the block for the whole drain and cleanup,
                            which it must wait for. At least one round of
                            ``delete_reinsert`` and one batch of
                            ``cleanup_overlap`` must meet one.
``counter_clear``           At least one lookup must hit the counter.
==========================  ======================================================

A reset drops the lookups in flight. The scoreboard counts them, and the
results that came back before the model reached their epoch, and prints both
in its summary, because neither is compared.

Update pipeline counterexamples
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Three copies of the pipeline model each end in a trace (Epoch protocol
models, Counterexamples), and each trace is the pattern of one directed
test. The ports show neither the cycle in which the engine issues a command
nor its leaf counter reads, so ``cz_update_checker`` gathers one figure per
trace into ``cz_checker_stats_pkg``, and each test fails when its figure
shows that the condition was not reached. Every completion and lookup is
checked against the reference model as in the other tests.

=========================  ==========================  ===========================================  ======================
test                       copy                        figure and requirement                       min, default
=========================  ==========================  ===========================================  ======================
``same_leaf_pairs``        ``interlock_write_stage``   Cycles from each issue to the last earlier   317 and 331 pairs at
                                                       issue that shares a leaf with it (a          8 cycles, none under 8
                                                       candidate leaf in any tree or the old
                                                       leaf), also counted apart when nothing
                                                       issued between. No pair may be under 7
                                                       cycles, and at least 8 per stream must be
                                                       7 or 8 cycles apart with nothing between.
``leaf_alternation``       ``write_at_six``            Shadow writes that land in the cycle after   208 and 228
                                                       a command read the same tree's shadow RAM.
                                                       At least 16 per stream.
``release_then_insert``    ``count_read_cycle``        Leaf counter writes to the leaf of a         44 and 38 in the read
                                                       command's counter read, by the reading       cycle, 66 and 68 in
                                                       command's stage. At least one in the cycle   the request cycle,
                                                       of the RAM read.                             none later
=========================  ==========================  ===========================================  ======================

The figures are from one run of the six list lines through
``dv/run_list.sh`` with ``JOBS=2``, the runner that ``make
test-top-same_leaf_pairs``, ``make test-top-leaf_alternation`` and ``make
test-top-release_then_insert`` call. The six runs took 134 CPU seconds and
their two builds 397.
An issue 8 cycles after a command on a shared leaf, with nothing between, is
the first issue cycle that the interlock allows, because the engine issues
at most every second cycle and the first command reaches stage 7 at 7
cycles. With stage 6 left out of the interlock the model's trace issues the
second command at 6 cycles. A counter write in the request cycle lands
before the RAM read and is counted apart from one in the read cycle, which
the RAM does not return.

The two stream tests write 88 deletes of absent rule IDs ahead of each
stream and hold the completions, so that the 64-record completion ring and
the record buffer fill and the stream's descriptors wait in the descriptor
buffer. Once the completions are released the engine takes the stream back
to back. At full lookup load, tree 0's lane write queue drains only in the
idle cycle of each lane, and its credits then hold issue, so every second
stream runs at 25% load. In ``same_leaf_pairs_default_beacon`` the six
quarter-load streams gave 293 of the 331 pairs at 8 cycles and the six
full-load streams 38.

In ``release_then_insert`` the release write must come after the engine
has seen ``busy`` drop, which the pipeline model allows by up to two
cycles, so only some rounds reach the read cycle. In
``release_then_insert_min_elder`` the first 32 rounds (0 and 1 commands
ahead of the delete) reached it in none. An earlier version of the test
(128 rounds, 0 to 5 commands ahead, every rule in tree 0 only) reached it
only 4 times in the default build, 3 of them with 5 commands ahead, so the
rounds now go up to 11. Every rule of the test takes a leaf of tree 0 or a
leaf of tree 1, so a count that misses a release changes the least-filled
choice of a later insert.

Idle and drain counterexamples
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The copies ``busy_early`` and ``no_drain`` of the epoch models end in a
visibility bit that a lookup or a later command sees wrongly (Epoch protocol
models, Tests of the idle and drain copies). Each of the two tests below
repeats its trace over 160 rounds (``+CZ_ROUNDS``), at a lookup load of
100, 50, 20 and 5% in turn and with the lanes' idle cycles placed at random
or at the window ends, and checks every completion record and lookup
against the reference model. Every rule of a round has a VRF of its own, so
a key aimed at it matches no other rule, and both lanes aim most of their
lookups at the rules of the round, including deleted rules and the old
copies of modified ones.

The ports show neither the cycle in which ``busy`` drops nor the cycle in
which the engine takes a command. A round therefore counts as met when the
command of the trace had its descriptor's last beat taken on the memory
port no later than the cycle in which ``acl_action_epoch`` changed, as in
``delete_reinsert``, so that it waited in the block for the drain and the
cleanup.

=====================  ===========================================  ===========================
test                   condition, and the run fails when none met   min, default
=====================  ===========================================  ===========================
``hazard_busy_early``  A batch of up to six commands on other        93 and 97 of 160 rounds
                       leaves and, last, a delete or modify of a
                       rule that can take one leaf of tree 0 and
                       one of tree 1. Right behind its commit the
                       next batch starts with an insert, delete or
                       modify on those two leaves, in 40% of the
                       rounds behind one or two other commands.
                       Met when that command was first in its
                       batch, had arrived by the flip, and its
                       record and the record of the last command
                       ahead name a common leaf.
``hazard_no_drain``    A batch that deletes the previous round's     142 and 146 of 160 rounds,
                       rule, then a commit with no command ahead     131 and 122 on both
                       of it, an insert and a commit. The insert     lanes
                       goes to the overflow, from a full leaf of
                       tree 0 in even rounds and as a rule that no
                       tree can take in odd rounds. Met when the
                       insert had arrived by the empty commit's
                       flip, its record shows the overflow, and a
                       lookup aimed at the new rule was presented
                       in the 24 cycles before the flip. Half of
                       the other aimed lookups take the deleted
                       rule.
=====================  ===========================================  ===========================

The figures are from one run of each list line through
``dv/run_list.sh`` with ``JOBS=1``, the runner that ``make
test-top-hazard_busy_early`` and ``make test-top-hazard_no_drain`` call.
Both tests also print, from the top-level probe nets of the engine's lane
pushes, how many cycles after the flip the engine wrote. In the rounds
met, the first push of the next batch came 29 to 75 cycles after the flip
(median 37) at the minimum build and 29 to 83 (median 36) at the default
build, and the insert's overflow write came 27 or 28 cycles after the empty
commit's flip at both builds.

Note that ``hazard_no_drain`` can show the copy's fault only when the
overflow write reaches a lookup of the old epoch. Such a lookup compares
the overflow at its stage 3 (``STAGE_OVERFLOW_COMPARE``), at the latest 2
cycles after the flip. The package gives the drain as 19 cycles
(``DRAIN_CYCLES``), so without it, and with the rest of the path unchanged,
the write would still come about 8 cycles after the flip and the test would
pass. The run of ``epoch_drain_skipped`` with assertions off bears this out
(Probe results).

At the ports the drain matters most for the action table, which a lookup
reads at its stage 17 (``STAGE_ACTION_READ``), up to 16 cycles after the
flip. ``hazard_drain_reuse`` builds the case in which a cleanup frees a
modified rule's old action entry and the next modify takes it again at
once. The test fills the table with Table I rules under Table III cuts
(``+CZ_RULES``, 16,380 by default) and adds four rules that each have a VRF
of their own and a priority above every fill rule. Each of its 12 rounds
(``+CZ_ROUNDS``) is one batch, led by a modify of one of the four rules and
followed by modifies of fill rules until the batch takes every free entry
that the reference model has queued, or 256 commands. The batch's commit and
a modify of the next of the four rules are written to the ring together,
while both lanes aim 90% of their lookups at the rule of the round at full
load. Every modify keeps the match fields and takes a new action, so the
scoreboard expects the old action from every lookup presented before the
flip. A round is met when the reference model shows that the next modify
took the entry freed by the round's first modify, its descriptor had
arrived by the flip, and a lookup aimed at the rule was presented in the 17
cycles before the flip. The run fails when no round is met.

The free queue holds 16,640 entries less those held by present rules and
by the open batch, so a freed entry can be handed out at once only when
16,384 rules are present and each batch takes 256 entries. The minimum
build holds at most 1,056 rules. Its run (``hazard_drain_reuse_min_lichen``,
600 fill rules) found 15,813 to 15,836 hand-outs queued ahead of the freed
entry in all 12 rounds (15,806 to 15,832 in the run of the committed
test), so it is listed as a known failure. The default
build can hold the 16,384 rules, and ``hazard_drain_reuse_default_primrose``
passed in the regression of ``bash .ci/run`` on commit ``ada8c3e``, so at
least one of its rounds was met. Its count of rounds met was not recorded.
The ports do not show the cycle of an action table write, so the test prints
the cycles from the flip to the reusing modify's completion record instead.

Re-cut tests
~~~~~~~~~~~~

A re-cut moves every rule of a tree in service into the spare tree, which
then takes its place. The tests below drive the re-cut from the command ring
as a host does and check it in three ways. The host driver compares every
completion record with the reference model, and the scoreboard checks every
lookup of both lanes, which present lookups in 15 of every 16 cycles. Each
test also works out on its own what a re-cut must do. It takes the rules of
the re-cut tree from the model in walk order, places each one in the spare
by the leaf function and the lowest free slot or aligned pair, and checks
the status, the failing rule ID, the new home tree and the count of moved
rules in the raw record. Later deletes of moved rules must clear exactly
the predicted locations, and RECUT must name the spare that the completions
leave.

The directed tests cut their trees so that each rule can go to one tree
only. Tree 0 is cut on the top log2(LEAVES) bits of the destination address,
tree 1 on the source address where a test needs it, and every other tree on
one VRF bit that no rule of these tests specifies.

==================================  ===============  ==============================================
test                                builds           what it drives and checks
==================================  ===============  ==============================================
``recut_basic``                     min, default     A re-cut of an empty tree (OK, none moved), of
                                                     tree 0 with every leaf full, and of a source-cut
                                                     tree holding IPv4 rules, IPv6 pairs and mixed
                                                     leaves, into a spare cut one bit shorter, so
                                                     that two leaves share a spare leaf. One such
                                                     leaf is filled to its last slot and another
                                                     leaves a hole for pair alignment. Deletes and
                                                     inserts follow in each new home, and a tree-cut
                                                     of the last spare after RECUT.pending clears.
                                                     The default build fills 64 of tree 0's 512
                                                     leaves (``+CZ_FULL_LEAVES=64``), so only the
                                                     minimum build re-cuts a tree that is full.
``recut_batch``                     min, default     Review row R12. Behind a commit, one batch
                                                     inserts into tree 0, deletes, modifies within
                                                     tree 0, deletes and reinserts one ID, and
                                                     modifies a rule into tree 1. Then the re-cut of
                                                     tree 0 and, at once, a delete, a modify and an
                                                     insert in the new home and the delete of the
                                                     rule the batch inserted. Filler modifies then
                                                     hand out every queued action entry ahead of the
                                                     seven the batch freed, and seven inserts take
                                                     those entries while lookups aim at the moved
                                                     rules. The default build leaves out the reuse
                                                     (``+CZ_REUSE=0``), which takes about 16,500
                                                     modifies.
``recut_refusals``                  min, default     Review row R13. NOT_ELIGIBLE from a destination
                                                     port range that straddles a spare cut bit by
                                                     one value and from a wildcard on a spare cut
                                                     bit, FULL one slot short for an IPv4 rule and
                                                     for an IPv6 pair, TREE_NOT_EMPTY for the second
                                                     of two re-cuts in one batch (the first leaves
                                                     tree 0 empty in both planes), and BAD_COMMAND
                                                     for the spare, for trees TREES + 1 and 15 and
                                                     for five reserved bits. After each refusal the
                                                     spare, RECUT.pending and LIVE_RULES are read,
                                                     the failing rule is deleted from its old
                                                     location and reinserted with a probe in its
                                                     leaf, and the spare takes a tree-cut. A re-cut
                                                     written while RECUT.pending is set completes
                                                     with OK once the walk ends.
``recut_ecc``                       min, default     Review row R15. Uncorrectable errors in slot 0
                                                     of a leaf, planted through ECC_INJECT. Both lane
                                                     copies bad gives UNREADABLE with that location,
                                                     ECC_LAST naming the slot bank and no change. One
                                                     copy bad gives OK, with ECC_UNCORRECTABLE at
                                                     most 2 (one read in each pass), ECC_CORRECTED
                                                     at 0 and, when a read was counted, ECC_LAST
                                                     naming lane 0's slot bank and the leaf. Lane 0
                                                     bad and lane 1 with a
                                                     single-bit error, turned bad by a scrub
                                                     write-back once RECUT shows the clear or move
                                                     phase, gives FATAL while lookups go on.
``recut_scrub``                     min, default     Review row R16. A single-bit error in lane 0 of
                                                     slot 0 of leaf LEAVES / 4 of a full tree, with
                                                     30% of the keys steered into that leaf.
                                                     ECC_CORRECTED must equal the lane 0 lookups
                                                     that read the leaf over 4,000 cycles of full
                                                     load. The rule and its bank-group neighbour
                                                     are deleted, the rest of the tree is re-cut
                                                     with scrubbing on, and the error must be
                                                     scrubbed while the re-cut runs and within
                                                     (LEAVES + 2) x (256 + 32) cycles of
                                                     scrub_enable, with ECC_CORRECTED at exactly 1
                                                     afterwards. SCRUB_INTERVAL is left at its
                                                     reset value, which must read back.
``recut_reset``                     min, default     A reset in the check pass, the move pass, the
                                                     cleanup walk and, last, the spare clear of a
                                                     re-cut of a half-full tree (1,024 rules at the
                                                     default build), each found by reading
                                                     RECUT, and a RECUT read driven from the first
                                                     cycle after the reset. The block must then
                                                     show no rules, epoch 0, every cut count of
                                                     trees 0 to TREES at 0 and the spare at TREES,
                                                     and a later re-cut must complete with OK.
``recut_max``                       max              Review row R14. A re-cut puts tree 8 in service
                                                     over a single-bit error planted in its slot
                                                     bank, deletes and modifies follow there over
                                                     two commits, and a leaf counter error is
                                                     planted in tree 8. ECC_LAST must name tree 8
                                                     both times, at the leaf of the planted slot
                                                     and of the deleted rule. The re-cut into tree
                                                     8 is held to the time bound, and a random mix
                                                     with re-cuts follows.
``recut_time``                      min, default     The time of a re-cut of a full tree (min) or of
                                                     2,048 rules (default), with the idle cycles of
                                                     the lanes 31 cycles apart, against the bound of
                                                     48 x R + 4 x LEAVES + 1,024 cycles. The run
                                                     prints a ``target`` line with the cycles per
                                                     rule moved.
``recut_time``                      min              ``recut_time_scrub_min_peony``: 200 rules,
                                                     four to a leaf, with both lanes idle in the
                                                     same cycle of every window
                                                     (``+CZ_SHARED_IDLE``) and scrubbing on at
                                                     SCRUB_INTERVAL 0 (``+CZ_SCRUB_INTERVAL=0``),
                                                     against the bound with scrubbing on, here
                                                     80 x R + 4 x LEAVES + 1,040 cycles.
``recut_time``                      default          ``recut_time_scrub_default_rampion``: as
                                                     above, with each of the 200 rules alone in its
                                                     leaf of the re-cut tree and of the spare.
``recut_pending``                   min              RECUT during a re-cut (old spare, pending
                                                     clear) and after an OK re-cut with no commit
                                                     (new spare, pending set). Ahead of the commit
                                                     a tree-cut of the re-cut tree gives
                                                     TREE_NOT_EMPTY, an insert lands in the new
                                                     home, re-cuts of the new spare and with a
                                                     reserved bit give BAD_COMMAND and one of the
                                                     new home TREE_NOT_EMPTY. A commit, two
                                                     tree-cuts of the re-cut tree and a re-cut of
                                                     tree 1 into it, written together, complete
                                                     OK. RECUT reads must show
                                                     the walk open while the tree-cut waits and
                                                     pending clear in the second re-cut's check
                                                     pass. Cut sets of trees 0 and TREES are read
                                                     back through CUT_SELECT.
``recut_epoch_copies``              min              A lane 0 double-bit error in the slot of a
                                                     rule that is re-cut, with the scoreboard told
                                                     of it and 40% of the keys steered into its
                                                     leaf. Lane 0 lookups must fail before the
                                                     re-cut and between the re-cut and its commit,
                                                     and hit from the flip on, which tells the copy
                                                     in the re-cut tree from the one in the new
                                                     home. Each window must hold such lookups.
``recut_unreadable``                min              IPv6 pairs whose odd word, then even word, is
                                                     bad in both lane copies, in a tree whose spare
                                                     cannot take IPv6 rules: UNREADABLE at the odd
                                                     and the even slot, with ECC_LAST naming that
                                                     slot bank. A clean IPv6 rule earlier in walk
                                                     order then gives NOT_ELIGIBLE with its ID.
``recut_after_stop``                min              A delete that reads a poisoned directory entry
                                                     stops the engine. Re-cuts of tree 0, of the
                                                     spare, of tree 15 and with a reserved bit
                                                     follow and must complete FATAL with placement
                                                     0, RECUT still naming tree TREES.
``recut_fatal_drain``               min, default     Two IPv4 rules in slots 0 and 1 of leaf 3 of
                                                     tree 0, then a re-cut of tree 0 with a commit
                                                     and an insert behind it. Once a RECUT read
                                                     shows the clear phase, the testbench top flips
                                                     two bits of slot 1 in both lane copies, so the
                                                     move pass hands over the slot-0 move and then
                                                     finds slot 1 unreadable. The re-cut, the commit
                                                     and the insert must complete FATAL, the engine
                                                     must go idle, STATUS.engine_fatal and IRQ cause
                                                     4 must be set, ECC_LAST must name slot bank 1 of
                                                     tree 0 at leaf 3, and RECUT must still name the
                                                     old spare.
``spare_visibility_uncorrectable``  min, default     A double-bit error in one lane's leaf
                                                     visibility of the spare, planted by the
                                                     initialization sweep and found by a scrub
                                                     pass, with 40% of the keys steered into its
                                                     leaf. Lookups of both lanes must not fail with
                                                     the spare at rest and while a re-cut of tree 0
                                                     fills it around that leaf. The commit is made
                                                     with the damaged lane busy in every cycle, so
                                                     that no write replaces the word, and that
                                                     lane's lookups of the leaf must then fail. An
                                                     insert into the leaf rewrites the word. The
                                                     new home is then re-cut into tree 0, whose
                                                     first move write takes a double-bit injection
                                                     for the other lane. Lookups of that leaf must
                                                     not fail up to the commit, and must fail after
                                                     it on the held lane until the cleanup rewrites
                                                     the leaf. After each step ECC_UNCORRECTABLE
                                                     must equal the lookup reads of the damaged
                                                     word that the reference model counts,
                                                     ECC_CORRECTED must be 0 and ECC_LAST must name
                                                     the word and its leaf. The busy lanes break
                                                     the idle rule, so both runs turn its checkers
                                                     off (``+CZ_NO_IDLE_RULE``).
==================================  ===============  ==============================================

The random mixes at the minimum, default and maximum builds write a re-cut
batch every 30, 12 and 8 batches (``+CZ_RECUT_EVERY``), which is one to
three re-cut batches a run. It cuts the spare for both profiles, as a copy of the re-cut
tree's cut sets until one re-cut has completed with OK and then in 65% of
the batches, and from the stimulus patterns with a random count in the
rest, so that OK, NOT_ELIGIBLE and FULL all occur. One batch in ten adds a second re-cut of
another tree and one in ten a re-cut of the spare itself. Before each re-cut
batch the mix waits for every command to complete and checks RECUT against
the spare the completions leave, and the run fails when no re-cut completes
with OK. Each re-cut is written to the ring only once every command ahead
of it has completed. The random mixes, and the mix that ends
``recut_max``, also poll RECUT every 8 cycles, and the host driver compares
every read made with no command in flight with the model.

The ports do not show the cycle in which a re-cut starts, so
``recut_time`` counts from the last beat of the re-cut's descriptor to the
write of its record. The count is longer than the re-cut itself, and the
bound leaves 1,024 cycles for that. The host driver holds every re-cut of
the random mixes and of ``recut_max`` to the bound of the interface
specification (Re-cut) for the rules in the tree and the scrub setting
that the test wrote, counted in the same way. It refuses the count unless
the record of the command ahead was taken before the descriptor arrived and
that command was a tree-cut or a re-cut, which waits for the last cleanup.
``recut_ecc`` can only make lane 0's read the likely first one. It holds lane 1 busy for 64 windows of the check
pass, so the other-lane retry is a cover point rather than a check.
``recut_ecc`` and ``recut_scrub`` keep the lookups away from the planted
leaves, so that the planted words decide no result.

``spare_visibility_uncorrectable`` keeps the keys away from the damaged leaf
while a write to it can land at a time the ports do not show, from the
release of a held lane until the word is known to be rewritten. The
reference model holds the word as open for that time, and a lookup of a tree
in service that reads an open word fails the run. The interface
specification does not say whether the cleanup walk writes a leaf that its
batch left unchanged, so the model never takes a word of the re-cut tree or
of the new home as rewritten by the walk alone.

``recut_fatal_drain`` loses slot 1 through a backdoor in ``cz_tb_top``,
because an ECC_INJECT injection acts only on a write and the words of S are
not written between the passes. The test raises a request on the testbench
interface after its RECUT read, and the reference model is told of both lost
copies (``mark_slot_error``). The ports do not show whether the slot-0 move
was still ahead of issue when the engine stopped. On a copy of the RTL whose
fatal ends did not wait for move results, the minimum-build run stopped on
``assert_done_moves_returned`` and then on ``assert_queue_move_in_recut``
(Probe results), so it reaches that case. The default-build run was not
repeated on that copy.

Every run of the table passes in the regression of ``bash .ci/run`` on
commit ``ea78043``, ``recut_max`` included.

Specification rules without stimulus
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A rule of the interface specification is only checked when some run drives
it. The stimulus of the testbench (its generators, drivers, memory model and
tests) was read against the registers, rings, memory port, commands and
placement rules of the specification. The rules below had no stimulus in any
run of ``dv/tests/cases/top.list`` until the test in the last column was
added. The rules that still have none are listed with the reason.

===================================================  ====================================  ==============================
rule                                                 stimulus before                       driven now by
===================================================  ====================================  ==============================
unmapped offset: SLVERR, read data 0, write ignored  none                                  ``register_access``
write to a read-only register has no effect          none                                  ``register_access``
fields not listed read as 0                          only bits inside each field written   ``register_access``
WSTRB honoured per byte                              WSTRB always 0xF                      ``register_access``
AWPROT and ARPROT ignored                            always 0                              ``register_access``
AXI4-Lite write data before its address              address and data always together      ``register_access``
AXI4-Lite read and write at once                     one access at a time                  ``register_access``
base and size writes ignored while ring_enable is 1  none                                  ``register_access``
IRQ_STATUS cleared per byte                          WSTRB always 0xF                      ``register_access``
ring base alignment bits read 0                      none                                  ``register_access`` with
                                                                                           ``+CZ_BASE_LOW_BITS``
CMD_SIZE and CPL_SIZE at 1 and at 15                 sizes 4 to 10                         ``ring_geometry``
fetch burst cut at a 4 KB boundary                   command base always 4 KB aligned      ``ring_geometry``
ring base with upper address bits set                bases below 2^34                      ``ring_geometry``
16-bit ring indices wrap                             at most about 16,500 commands a run   ``index_wrap``
epoch wraps modulo 2^16                              at most a few hundred commits a run   ``index_wrap``
SLVERR or DECERR on a later beat of a read burst     error on every beat of the burst      ``bus_error_last_beat``
inserts of rule IDs 9,216 to 32,767                  a few IDs near 20,000 only            ``rule_id_span``
packet length 0 to 63 and 9,601 to 16,383            lengths 64 to 9,600                   ``rule_id_span``
insert with 16,384 rules present completes FULL      at most 16,384 inserts                ``rule_limit``
repeated cut positions allowed                       distinct positions only               ``cut_repeats``
lookup gets no result while acl_parser_ready is low  valid only while ready was high       ``reset_mid_traffic`` and
                                                                                           ``first_cycle`` with
                                                                                           ``+CZ_VALID_NOT_READY``
single-bit error in a check bit is corrected         payload bits only, in slot words and  ``slot_corrected`` and
                                                     action entries                        ``action_ecc`` with
                                                                                           ``+CZ_CHECK_BITS``
COUNTER_INDEX write while busy ignored               none                                  ``counter_busy``
event in the cycle of its IRQ_STATUS clear           none                                  ``irq_clear_race`` (cause 0)
                                                                                           and the ``irq_race`` tests
                                                                                           (causes 1 to 5)
BUS_ERROR cleared with commands still in the engine  cleared once the engine was idle      ``bus_error_clear_busy``
read and write error held together in BUS_ERROR      one error at a time                   ``bus_error_both``
IDLE_VIOLATIONS written as both windows are counted  lane 0 alone, no write near a window  ``idle_violations_clear``
write burst formed beside exactly four others        one a run                             ``completion_backpressure``
ECC_INJECT written in the cycle of the take          none                                  ``ecc_inject_race``
ECC_INJECT written around a hit counter bank's take  none                                  ``ecc_inject_race``
read in the write cycle of the register it reads     beside writes, cycle not checked      ``register_timing``
cut set read in the cycle after a CUT_SELECT write   reads after the write response only   ``register_timing``
ring_enable cleared as a read burst is due           cleared at a random cycle             ``ring_enable_clear``
address bits 1:0 ignored                             word-aligned addresses only           ``register_low_bits``
ring_enable cleared with commands waiting            cleared only after a bus error or     ``ring_enable_clear``
                                                     with the ring idle
hit and ECC counter saturation                       none                                  not driven: 2^32 or more
                                                                                           events
waiting ECC reports at their limit (Memory           none                                  not driven at the top level:
protection, Error counts)                                                                  about 37,000 cycles of reports
                                                                                           from both lanes at the
                                                                                           minimum build. The bucket
                                                                                           match bench drives it
                                                                                           (``bucket_match_event_full``)
===================================================  ====================================  ==============================

The interface specification gives the cycle in which each register access
acts (Registers, Access timing) and the cycle in which the descriptor buffer
and the hit counter banks take an armed injection (Memory protection).
``counter_busy``, ``ecc_inject_race`` and ``register_timing`` place their
accesses from these rules and take the cycles they check from the handshakes
at the ports, so they measure no timing beforehand. The specification does
not fix how long a counter read takes, so ``counter_busy`` reads the busy
state in the write cycle of each second write. ``ring_enable_clear`` aims its
late clears from the spacing of the first two bursts that its calibration
round sees after a release of held read data, because the specification
does not fix when the fetch requests a burst. The check that no burst
starts late does not depend on that aim. ``irq_clear_race`` still measures the timing it needs from
earlier accesses in the same run, with no lookups and every ready of the
testbench high, and fails if its measured timing varies. The ``irq_race``
tests place their clears the same way, and they check the fall of ``irq``
and the rise for causes 1 and 5 against the write and event cycles.
``idle_violations_clear`` checks each outcome against the write cycle of
its IDLE_VIOLATIONS write. Each of these runs fails if no access could be
placed on a cycle it needs.

In ``ecc_inject_race_min_eider`` (``make test-top-ecc_inject_race``) the
descriptor buffer and both hit counter banks took the second request with
the write cycle at T - 2 and T - 1 and the first request from T on, and the
second request stayed armed for the next write from T + 1 on at the buffer
and from T on at the banks, as the specification gives. In
``ring_enable_clear_min_bittern`` (``make test-top-ring_enable_clear``) a
burst started in its due cycle in all six aimed rounds whose write cycle
came at most one cycle before it, four of them in the write cycle of the
clear or the cycle after it, which the rule allows. In the two rounds whose
write cycle came two cycles before it, no burst started after the clear.

The first run of ``index_wrap`` stopped in the reference model at the epoch
wrap. The scoreboard compared a lookup's epoch with the model's as plain
numbers, so it resolved a lookup of epoch 0 against epoch 65,535 before the
model had run the commit. It now compares them modulo 2^16, and the block
passes the run.

Host checks and the reference model
-----------------------------------

Completion records
~~~~~~~~~~~~~~~~~~

The host driver compares all 128 bits of every completion record with the
record the reference model predicts. It keeps the block's own record,
decoded by the layout of the interface specification (Completion record),
so a test that reads a status, a batch count or a placement afterwards
reads what the block wrote.

A record is required at every position that CPL_TAIL counts. After a
completion write error the interface specification (Ring control) lets the
block drop the records of the commands it runs until BUS_ERROR is cleared.
``bus_error_completion`` and ``bus_error_restart`` therefore wait for
STATUS.engine_idle, take every record that CPL_TAIL counts and read
CMD_HEAD, all before they clear BUS_ERROR. Only the commands from the first
record not counted up to CMD_HEAD may lack a record. They run in the model
unchecked, and there must be at least one, because the records of the
failing burst are never counted. Records that reached memory after the
error are forgotten, since the block writes over them from CPL_TAIL. Any
other missing record fails the run. At the minimum build the single write
error left commands 154 to 163 without a record (``bus_error_completion``
with seed 2525), and the errors on every burst commands 4 to 67
(``bus_error_restart_min_quill``).

The check was shown to fail with a deliberate test bug, applied to a copy of
the testbench and not in the repository, in which the memory model drops
the first completion record written after the restart. On that copy the
minimum-build ``bus_error_completion`` run (seed 2525) stopped on the
missing record at ring position 154 (command 164) in cycle 36,653. The
testbench before this change passed the same copy and only logged that
command 164 ran without a record.

Update rate
~~~~~~~~~~~

``update_rate_mix`` and ``update_rate_mix_latency`` write 4,096 random
commands in batches of 1 to 256, each batch closed by a commit, and time
them from the first command to the last completion write. The mix contains
commands that change nothing (deletes of absent rule IDs, duplicate
inserts, tree-cuts of occupied trees, malformed commands) and inserts
refused with FULL. The tests therefore print two figures, cycles per
command and cycles per accepted update, and check the target of at most 40
cycles per update on the second. An accepted update is an insert, delete or
modify whose record from the block has status OK. Commits are not counted
as updates, because they change no rule, but their cycles stay in the
measured time, which makes the figure larger rather than smaller.
Tree-cuts are not counted either.

The default rows are ``update_rate_mix_default_delta`` and
``update_rate_mix_latency_default_fathom`` (``make
test-top-update_rate_mix``, ``make test-top-update_rate_mix_latency``). The
minimum rows ran the same tests and seeds at the minimum build through
``dv/run_list.sh``, with lines that are not in ``dv/tests/cases/top.list``.
Every batch became visible within 64 cycles in all four runs (worst 42
cycles).

.. list-table::
   :header-rows: 1

   * - test, build
     - memory latency
     - cycles
     - commands, accepted updates
     - cycles per command
     - cycles per accepted update
   * - ``update_rate_mix``, min
     - 1 to 6
     - 69,588
     - 4,096, 3,078
     - 16.99
     - 22.61
   * - ``update_rate_mix_latency``, min
     - 300
     - 68,872
     - 4,096, 3,001
     - 16.81
     - 22.95
   * - ``update_rate_mix``, default
     - 1 to 6
     - 61,904
     - 4,096, 3,287
     - 15.11
     - 18.83
   * - ``update_rate_mix_latency``, default
     - 300
     - 63,577
     - 4,096, 3,254
     - 15.52
     - 19.54

Reference model
~~~~~~~~~~~~~~~

The reference model answers every lookup by brute force. For each epoch
that a lookup can still carry (the active epoch and the seven before it),
and for the epoch being built, it keeps the visible rule versions of each
profile in search order: higher priority first, then the lower rule ID. The
search walks the lookup's epoch in that order and stops at the first
version that matches, which is the winner that the interface specification
(Results) defines. A miss therefore compares the key with every rule of its
profile in that epoch.

The order is kept up to date as commands run, and no lookup sorts anything.
An insert or a modify places its new version by binary search in the order
of the epoch being built, and a delete or a modify takes the old version out
of it. A commit starts the order of the next epoch as a copy of the one just
committed, and the order of an epoch is dropped once no lookup can carry it.

The model also answers every lookup through an index on groups of key bits
on which a rule is fully specified, with a linear bucket for the rules that
have none. The scoreboard compares the two answers on every lookup at every
build. A disagreement fails the run, and its error line gives the seed, the
lookup's cycle, lane, epoch and key, the search's answer as expected and the
index's answer as seen. A result from the block that differs from the search
fails the run with the same fields. Every run prints how many lookups were
compared and how many disagreed.

The unit bench ``ref_model_first`` (``make unit-ref_model``) checks the
search against the index and against a second matcher of its own, which
decodes rules field by field and keeps the lowest rule ID on a tie. After
every batch and every commit of its random rounds it checks that the order
of each kept epoch holds exactly the versions visible in that epoch, sorted.
Hand-worked cases cover a tie inserted out of rule ID order, a modify that
lowers the winner, a delete and reinsert of one ID in a batch, and older
epochs read after later commits.

The checks were shown to fail with two deliberate test bugs, each applied to
a copy of the testbench and not in the repository:

* A tie in the search order broken on the higher rule ID. ``make
  unit-ref_model`` failed 338 of its 35,080 checks, the first on the
  hand-worked tie (rule 50 found where 30 was expected). The minimum-build
  runs ``random_mix_min_birch`` and ``rule_id_span_min_tamarack`` passed on
  the same copy, because in neither does a tie between two matching rules
  decide a lookup (Known issues).
* The search order reversed on priority. ``random_mix_min_birch`` (seed
  2202) stopped at the error limit. Its first error was the lookup of cycle
  42,166 on lane 1, where the search gave rule 28 and the key index rule
  389, and the block's result (rule 389) was reported against the search in
  the next error line.

Searching every lookup costs little, because hits stop early and the search
reads only the versions of one epoch and one profile. The figures below are
CPU seconds of plain (not coverage) builds, measured with the runner of
``make test-top`` (``dv/run_list.sh``, at most three jobs) on lists holding
chosen lines of ``dv/tests/cases/top.list``, while other jobs kept the load
average of the 8-core machine between 7 and 29. The side-by-side rows
started both binaries at once with the runner's arguments. Before the
change the model searched every lookup at the minimum build, by a plain
scan of every stored version, and every 16th lookup at the larger builds.

.. list-table::
   :header-rows: 1

   * - runs
     - CPU seconds before
     - after
   * - the 59 default-build runs of the list, summed (``make test-top``)
     - 3,120
     - 2,937
   * - ``random_mix_default_amber`` (286 live rules at most)
     - 46.7
     - 61.7
   * - the same, both binaries run side by side
     - 52.9
     - 52.7
   * - ``update_rate_mix_default_delta`` (116,083 lookups)
     - 85.4
     - 101.8
   * - the same, both binaries run side by side
     - 85.0
     - 78.7
   * - ``update_rate_mix_latency_default_fathom``
     - 89.3
     - 99.2
   * - ``table1_placement_default_ember`` (16,384 rules)
     - 178.1
     - 171.8
   * - ``rule_limit_default_verbena``
     - 156.2
     - 171.2
   * - ``random_mix_min_birch``
     - 33.0
     - 21.1
   * - ``random_mix_quiet_min_hawthorn``
     - 54.7
     - 29.0
   * - ``random_mix_max_cobalt`` (4,161 live rules at most)
     - 203.1
     - 297.5

The load moved the figures of single runs in either direction, also in
runs with few lookups, by up to about 15 seconds in runs under a minute
(``irq_clear_race_default_ibex`` went from 24.6 to 39.7 and
``first_cycle_default_willow`` from 40.8 to 26.0) and by over 40 in the
longest (``reset_mid_fetch_default_tundra`` went from 117.5 to 75.9). No
cost of the search at the default build stands out from that spread. At
the minimum build the ordered search is cheaper than the plain scan it
replaced. The maximum build is where the search costs time, because its
random_mix run holds over 4,000 rules and 54% of its 94,512 lookups miss,
so each miss compares the key with every rule of its profile. Every run in
the table passed before and after the change.

Assertion probes
----------------

An assertion of a bound checker counts as probed once a fault planted in a
copy of the RTL has stopped a top-level test or a unit bench on it. The
faults are deliberate test bugs, listed in ``dv/checkers/probes.tsv`` with
the test and the assertions each one should stop on. ``make probes`` applies each
row to its own copy of ``rtl/`` under the build folder through the mutant
runner (``dv/mutants/run.sh``), which first runs every named test on the
unchanged RTL, and then checks that the first assertion failure of the run
is one of those named. It never touches ``rtl/``. Verilator stops a run at
the first failed assertion, so a run shows one assertion even when the
fault breaks several in the same cycle. A row that begins with ``#`` is
not run.

A row can name assertions to switch off for its run, in a seventh column,
when another assertion checks the same rule in the same cycle or catches the
fault earlier. Each entry is the tail of an assertion's hierarchical name,
for example ``u_read_bursts.u_update_fifo_checker.assert_push_not_full``, and
it matches every instance whose name ends with it. Verilator 5.052 ignores
the scope argument of ``$assertoff`` and switches off every assertion, so the
runner does not call it. It passes ``+verilator+error+limit+1000`` to such a
run instead, so the run goes on past a failure, and then takes the first
failure whose name matches no entry. The row fires only when that failure is
one of its named assertions. The entry ``testbench`` also lifts the test's
own limit of 20 errors (``+CZ_ERROR_LIMIT=100000``), for a fault that the
scoreboard or the memory model reports before the named assertion can see
it. The switched-off assertions stay in the build and are still checked,
and every other run, including the same test in ``make test``, stops at the
first failed assertion and at 20 errors as usual.

To run some of the probes, call the runner with ``ONLY`` set to their
names or to shell patterns, and with a work folder of your own, for
example::

   ONLY="counter_* tree_index_extra_cut_bit" JOBS=2 \
     dv/checkers/run_probes.sh dv/checkers/probes.tsv build/probes_some

The runner builds the bench of every named test once on the unchanged RTL
and runs the test, and each fault then rebuilds only the objects that it
changes. Group the probes that share a build in one call, because every
call builds its baselines again.

The checkers share three small modules. ``cz_check_start`` raises
``reset_seen`` at the first reset, which every checker's
``default disable iff`` uses. ``cz_handshake_checker`` holds the valid,
ready and payload rule of one handshake, and ``cz_response_checker`` the
one-request-at-a-time rule with its response bound, which the two hit
counter checkers share. A failure in a shared module is reported from its
own file under the instance that the checker names (for example
``u_axil_checker.u_r_held.assert_held``).

Probe results
~~~~~~~~~~~~~

The table gives the result of each of the 91 rows, with the comment row
left out, from the runs below. Every run used the RTL as it was before the
latest merge from the main line, which changed the descriptor reader, the
bucket match unit and the hit counters, and no row has been run on the
merged RTL except the rows of the runs in the last three items.

* One run of ``make probes JOBS=2`` on the 63 rows that the table then held.
  It ran on the shared 8-core machine beside a layout that was routing (one
  process of about 15 GB at raised priority, a load average of 14 to 27),
  and was stopped after 107 min 41 s of wall time with 53 rows done, so the
  last 10 rows have no result from it. Its baseline builds took 788 CPU
  seconds, the eleven baseline runs 213, the row builds 4,047 and the row
  runs 250 (from the runner's time files). Of its 53 rows, 51 fired.
* One run of six rows from the end of the table through
  ``dv/checkers/run_probes.sh`` (``ONLY`` and ``JOBS=1``), started during
  the first so that they would have a result. It took 365 CPU seconds in
  its baseline build, 22 in baseline runs, 550 in row builds and 42 in row
  runs. The table marks its rows as a separate run.
* One run of ``cleanup_live_plane_loses_fill`` alone, on the merged RTL,
  after its switch list had been extended (Free list, leaf count and lookup
  result checkers).
* Single-row runs of ``wlast_early``, ``read_open_one_over``,
  ``read_open_one_over_beats``, ``arlen_short_before_ready`` and
  ``ring_start_ignores_write_error`` on the merged RTL with the current checkers, each through
  ``dv/checkers/run_probes.sh`` with ``ONLY`` set to the row and
  ``JOBS=1``. Every baseline run passed, and each fault stopped its test on
  a named assertion (Single-row runs of the ring fetch probes).
* One run of ten rows through ``dv/checkers/run_probes.sh`` (``ONLY`` and
  ``JOBS=1``) on the merged RTL, after ``cz_update_checker`` had gained its
  count of overflow fills decided beside the fill ahead. It held
  ``overflow_view_skips_last_fill`` and ``cleanup_live_plane_loses_fill`` on
  the tests that they now name (Overflow view and the fill ahead, and Free
  list, leaf count and lookup result checkers) and the eight other
  minimum-build rows that name ``cz_update_checker``. All ten fired. It took
  295 CPU seconds in its baseline build, 119 in its seven baseline runs, 947
  in row builds and 33 in row runs.
* One run of the three re-cut sequencer rows through
  ``dv/checkers/run_probes.sh`` (``ONLY`` and ``JOBS=1``) on the RTL whose
  fatal ends wait for move results, described below the table.

Rows that none of these runs reached keep the result of the earlier run of
61 rows (``make probes JOBS=2``, 86 min, 6,946 CPU seconds, before the
switch column and the idle random mix existed), marked as the earlier run.
The eight rows added on the main line show the result of their own runs,
described below the table.

Of the 91 rows, 90 fired a named assertion and 1 did not fire.
``read_claim_ignores_requested_open`` stopped on a third checker, and its
fault cannot reach the assertions it names (Twins and write-side limits).
``make probes`` therefore ends with a failure status.

.. list-table::
   :header-rows: 1

   * - probe
     - fault
     - test
     - first failed assertion
     - result
   * - ``ar_burst_five_descriptors``
     - read bursts of up to 5 descriptors
     - ``random_mix_min_birch``
     - ``u_axi_checker.assert_ar_length``
     - fired
   * - ``ar_length_one_beat_long``
     - ARLEN one beat longer than the descriptors requested
     - ``random_mix_min_birch``
     - ``u_axi_checker.assert_ar_length``
     - fired
   * - ``read_claim_ignores_requested``
     - the buffer claim leaves out the descriptors in flight
     - ``random_mix_min_birch``
     - ``u_ring_fetch.u_reader.u_descriptor_reader_checker.assert_buffer_push``
     - fired
   * - ``read_buffer_one_over``
     - a read burst may fill the descriptor buffer one past its size
     - ``random_mix_min_birch``
     - ``u_ring_fetch.u_reader.u_descriptor_reader_checker.assert_buffer_push``
     - fired
   * - ``read_open_one_over``
     - a read burst may take the descriptors in flight one past the limit
     - ``random_mix_min_birch``
     - ``u_ring_fetch.u_ring_read_checker.assert_descriptors_open``
     - fired (single-row run), ``u_axi_checker.assert_descriptors_limit`` switched off
   * - ``read_open_one_over_beats``
     - the same fault
     - ``random_mix_min_birch``
     - ``u_axi_checker.assert_descriptors_limit``
     - fired (single-row run), ``u_ring_read_checker.assert_descriptors_open`` switched off
   * - ``arlen_short_before_ready``
     - ARLEN shows a one-descriptor burst in every cycle that ARREADY is low
     - ``random_mix_min_birch``
     - ``u_ring_fetch.u_ring_read_checker.assert_descriptor_received``
     - fired (single-row run), ``u_ar_held.assert_held`` switched off, test error limit lifted
   * - ``read_claim_ignores_buffer``
     - the buffer claim leaves out the descriptors buffered
     - ``random_mix_min_birch``
     - ``u_ring_fetch.u_reader.u_descriptor_reader_checker.assert_buffer_push``
     - fired
   * - ``read_bursts_queue_of_two``
     - read burst address queue of 2 entries
     - ``random_mix_min_birch``
     - ``u_ring_fetch.u_reader.u_descriptor_reader_checker.assert_read_bursts_push``
     - fired, ``u_read_bursts.u_update_fifo_checker.assert_push_not_full`` switched off
   * - ``read_bursts_pop_every_beat``
     - read burst queue popped on every beat
     - ``random_mix_min_birch``
     - ``u_ring_fetch.u_reader.u_descriptor_reader_checker.assert_read_bursts_pop``
     - fired, ``u_read_bursts.u_update_fifo_checker.assert_pop_not_empty`` switched off
   * - ``buffer_pop_when_empty``
     - descriptor load without checking the buffer
     - ``random_mix_min_birch``
     - ``u_ring_fetch.u_reader.u_descriptor_reader_checker.assert_buffer_pop``
     - fired
   * - ``records_push_when_full``
     - completion_ready ignores a full record buffer
     - ``completion_backpressure_min_puffin``
     - ``u_ring_fetch.u_writer.u_completion_writer_checker.assert_records_push``
     - fired, ``u_record_buffer.u_update_fifo_checker.assert_push_not_full`` switched off
   * - ``records_drain_when_empty``
     - record buffer drained past empty after a write error
     - ``bus_error_completion_default_yarrow``
     - ``u_ring_fetch.u_writer.u_completion_writer_checker.assert_records_pop``
     - fired, ``u_record_buffer.u_update_fifo_checker.assert_pop_not_empty`` switched off
   * - ``write_issue_when_full``
     - write burst issued with the burst queue full
     - ``completion_backpressure_min_puffin``
     - ``u_ring_fetch.u_writer.u_completion_writer_checker.assert_write_bursts_push``
     - fired, ``u_write_bursts.u_update_fifo_checker.assert_push_not_full`` switched off
   * - ``write_bursts_pop_on_last_beat``
     - write burst queue popped at WLAST instead of the response
     - ``random_mix_min_birch``
     - ``u_ring_fetch.u_writer.u_completion_writer_checker.assert_write_bursts_pop``
     - fired
   * - ``write_bursts_queue_of_sixteen``
     - write burst queue of 16 entries
     - ``completion_backpressure_min_puffin``
     - ``u_axi_checker.assert_writes_limit``
     - fired
   * - ``aw_burst_nine_records``
     - write bursts of up to 9 records
     - ``completion_backpressure_min_puffin``
     - ``u_axi_checker.assert_aw_form``
     - fired
   * - ``wlast_early``
     - WLAST also on the second to last beat
     - ``random_mix_min_birch``
     - ``u_axi_checker.w_last_check.assert_w_last``
     - fired (single-row run)
   * - ``update_fifo_head_from_tail``
     - FIFO head read from the tail entry
     - ``random_mix_min_birch``
     - ``u_update_engine.u_back.u_lanes.u_free.u_update_fifo_checker.assert_head_order``
     - fired
   * - ``priority_tree_loser_wins``
     - pair compare keeps the loser
     - ``random_mix_min_birch``
     - ``g_tree[0].u_bucket_match.g_lane[0].u_lane.u_control.u_priority_tree.u_priority_tree_checker.assert_best``
     - fired
   * - ``key_intake_drops_bypass``
     - bypass lookups dropped at stage 2
     - ``first_cycle_default_willow``
     - ``g_front[1].u_key_intake.u_key_intake_checker.assert_latency``
     - fired
   * - ``tree_index_extra_cut_bit``
     - one cut bit past the cut count is used
     - ``cut_positions_unused_min_saffron``
     - ``g_front[1].u_tree_index.u_tree_index_checker.assert_leaf``
     - fired
   * - ``bucket_lane_queue_waits_for_scrub``
     - lane write queue held while scrubbing is enabled
     - ``r11_lane_scrub_ecc_default_meadow``
     - ``g_tree[0].u_bucket_match.u_bucket_drain_checker.assert_full_bound``
     - fired
   * - ``resolver_drops_back_to_back``
     - result of a lookup right behind another dropped
     - ``random_mix_min_birch``
     - ``u_lookup_checker.g_lane[0].assert_result_due``
     - fired
   * - ``resolver_ignores_overflow``
     - overflow candidates left out of the resolve
     - ``random_mix_min_birch``
     - ``g_back[1].u_result_resolver.u_resolver_order_checker.assert_best``
     - fired
   * - ``overflow_pair_high_wrong_entry``
     - single-entry overflow write also writes the next entry
     - ``random_mix_min_birch``
     - ``u_overflow_array.u_overflow_visibility_checker.assert_visibility``
     - fired
   * - ``epoch_steps_by_two``
     - a commit adds two to the epoch
     - ``random_mix_min_birch``
     - ``u_epoch_ctrl.u_epoch_checker.assert_epoch_step``
     - fired
   * - ``commit_beside_write_stage``
     - the commit barrier leaves out the back pipeline
     - ``random_mix_min_birch``
     - ``u_update_engine.u_update_checker.assert_commit_alone``
     - fired (run alone, see below)
   * - ``epoch_commit_waits_for_empty_log``
     - a commit waits until the batch log is empty
     - ``random_mix_min_birch``
     - ``u_epoch_ctrl.u_epoch_commit_checker.assert_commit_bound``
     - fired
   * - ``epoch_free_return_in_drain``
     - freed action index returned before the drain ends
     - ``random_mix_min_birch``
     - ``u_epoch_ctrl.u_epoch_checker.assert_drain_quiet``
     - fired
   * - ``lanes_fixed_priority_min``
     - lane push priority never rotates
     - ``lane_fairness_min_otter``
     - ``u_update_engine.u_back.u_lanes.u_update_lanes_checker.assert_lane_rotation``
     - fired
   * - ``lanes_fixed_priority_default``
     - lane push priority never rotates
     - ``lane_fairness_default_nutmeg``
     - ``u_update_engine.u_back.u_lanes.u_update_lanes_checker.assert_lane_rotation``
     - fired
   * - ``lanes_push_into_full_match_queue``
     - lane push ignores a full bucket match queue
     - ``random_mix_min_birch``
     - ``g_tree[0].u_bucket_match.u_bucket_match_checker.assert_push_not_full``
     - fired, ``u_control.u_queue.u_write_queue_checker.assert_push_not_full`` switched off
   * - ``axil_read_response_dropped``
     - RVALID dropped without RREADY
     - ``random_mix_min_birch``
     - ``u_axil_checker.u_r_held.assert_held``
     - fired
   * - ``axil_write_response_dropped``
     - BVALID dropped without BREADY
     - ``random_mix_min_birch``
     - ``u_axil_checker.u_b_held.assert_held``
     - fired
   * - ``axil_read_exokay``
     - read response EXOKAY
     - ``random_mix_min_birch``
     - ``u_axil_checker.assert_r_code``
     - fired
   * - ``axil_write_response_lost``
     - no B response for a write without error
     - ``random_mix_min_birch``
     - ``u_axil_checker.assert_b_follows``
     - fired
   * - ``axil_read_unrequested``
     - read response with no read address taken
     - ``random_mix_min_birch``
     - ``u_axil_checker.assert_r_requested``
     - fired
   * - ``ar_dropped_before_ready``
     - ARVALID dropped without ARREADY
     - ``random_mix_min_birch``
     - ``u_axi_checker.u_ar_held.assert_held``
     - fired
   * - ``aw_dropped_before_ready``
     - AWVALID dropped without AWREADY
     - ``random_mix_min_birch``
     - ``u_axi_checker.u_aw_held.assert_held``
     - fired
   * - ``w_partial_strobe``
     - completion beats with a partial strobe
     - ``random_mix_min_birch``
     - ``u_axi_checker.assert_w_full_strobe``
     - fired
   * - ``command_dropped_before_ready``
     - engine command dropped before it is taken
     - ``random_mix_min_birch``
     - ``u_update_engine.u_update_checker.u_command_held.assert_held``
     - fired
   * - ``bucket_write_under_lookup``
     - lane RAM written in a cycle a lookup reads it
     - ``random_mix_min_birch``
     - ``g_tree[0].u_bucket_match.u_bucket_match_checker.g_lane[0].assert_write_idle``
     - fired
   * - ``write_queue_head_from_other_entry``
     - write queue head read from the other entry
     - ``random_mix_min_birch``
     - ``u_update_engine.u_back.u_lanes.g_lane[0].u_queue.u_write_queue_checker.assert_head_order``
     - fired
   * - ``action_event_both_classes``
     - an uncorrectable action read also reported corrected
     - ``action_ecc_min_cypress``
     - ``g_back[1].u_result_resolver.u_result_resolver_checker.assert_event_one_class``
     - fired
   * - ``overflow_free_ignores_odd_plane``
     - an overflow entry visible only in the odd epoch counted free
     - ``random_mix_min_birch``
     - ``u_overflow_array.u_overflow_checker.assert_word_into_free``
     - fired, ``u_update_checker.assert_overflow_fill_free`` switched off, test error limit lifted
   * - ``counter_scrub_under_hit``
     - counter scrub issued in a cycle with a hit
     - ``random_mix_min_birch``
     - ``u_hit_counters.g_bank[1].u_bank.u_hit_counter_bank_checker.assert_issue_free_cycle``
     - fired
   * - ``counter_ready_while_busy``
     - counter request accepted while one is in progress
     - ``random_mix_min_birch``
     - ``u_hit_counters.u_hit_counters_checker.assert_ready_idle``
     - fired
   * - ``counter_response_held``
     - counter response valid held after its cycle
     - ``random_mix_min_birch``
     - ``u_hit_counters.u_hit_counters_checker.u_response.assert_response_expected``
     - fired
   * - ``completion_tail_one_ahead``
     - CPL_TAIL one record ahead after each write response
     - ``random_mix_min_birch``
     - ``u_ring_fetch.u_ring_order_checker.assert_completion_tail``
     - fired
   * - ``tree_index_extra_cut_bit_default``
     - the same fault
     - ``first_cycle_default_willow``
     - ``g_front[0].u_tree_index.u_tree_index_checker.assert_leaf``
     - fired
   * - ``interlock_skips_write_stage``
     - the leaf interlock leaves out the write stage
     - ``random_mix_min_birch``
     - ``u_update_engine.u_update_checker.g_interlock[0].assert_interlock_write_stage``
     - fired
   * - ``overflow_view_skips_last_fill``
     - the overflow view ignores the last decided fill
     - ``overflow_churn_min_ibis``
     - ``u_update_engine.u_update_checker.assert_overflow_fill_free``
     - fired (run on the merged RTL, see below)
   * - ``inject_taken_on_load``
     - ``inject_taken`` also reported after every descriptor load
     - ``random_mix_min_birch``
     - ``u_ring_fetch.u_reader.u_descriptor_reader_checker.assert_inject_after_write``
     - fired
   * - ``free_list_return_uncounted``
     - a returned action entry is written to the list but not counted
     - ``random_mix_min_birch``
     - ``u_epoch_ctrl.u_free_list.u_free_list_checker.assert_listed_count``
     - fired
   * - ``free_list_head_kept``
     - the prefetch head does not advance, so one entry is handed out twice
     - ``random_mix_min_birch``
     - ``u_epoch_ctrl.u_free_list.u_free_list_checker.assert_handed_out_listed``
     - fired
   * - ``free_return_repeated``
     - the free part of a cleanup record is never marked done, so its entry is
       returned again
     - ``random_mix_min_birch``
     - ``u_epoch_ctrl.u_free_list.u_free_list_checker.assert_returned_not_listed``
     - fired
   * - ``free_list_keeps_dropped_read``
     - a list read that arrives uncorrectable still enters the prefetch
       buffer
     - ``fatal_free_list_min_flint``
     - ``u_epoch_ctrl.u_free_list.u_free_list_checker.assert_listed_count``
     - fired (run alone, see below)
   * - ``leaf_count_release_ignored``
     - a cleanup release leaves the leaf counter unchanged
     - ``random_mix_quiet_min_hawthorn``
     - ``u_leaf_count_checker.assert_counter_equals_slots``
     - fired (separate run), ``assert_release_mirror`` switched off, test error limit lifted
   * - ``directory_modify_not_present``
     - a modify writes an empty directory entry
     - ``random_mix_quiet_min_hawthorn``
     - ``u_leaf_count_checker.assert_directory_equals_plane``
     - fired (separate run)
   * - ``cleanup_live_plane_loses_fill``
     - the cleanup writes the AND of both planes into the upper plane, which
       loses the last batch's fills there
     - ``free_list_scrub_min_marten``
     - ``u_leaf_count_checker.assert_planes_equal``
     - fired (run on the merged RTL, see below)
   * - ``lookup_reads_other_parity``
     - bucket compare reads the other epoch's visibility bits
     - ``random_mix_min_birch``
     - ``u_lookup_result_checker.g_lane[1].assert_best_rule``
     - fired (earlier run)
   * - ``lookup_port_high_exclusive``
     - a lookup at a rule's high destination port misses it
     - ``random_mix_min_birch``
     - ``u_lookup_result_checker.g_lane[0].assert_best_rule``
     - fired (earlier run)
   * - ``directory_modify_not_present_quiet``
     - the same fault
     - ``free_list_scrub_min_marten``
     - ``u_leaf_count_checker.assert_directory_equals_plane``
     - fired (earlier run)
   * - ``leaf_count_release_dropped``
     - the cleanup never reports freed slots
     - ``free_list_scrub_min_marten``
     - ``u_leaf_count_checker.assert_counter_equals_slots``
     - fired (earlier run)
   * - ``cleanup_shadow_loses_fill``
     - the same, in the shadow word only, not in the lane writes
     - ``free_list_scrub_min_marten``
     - ``u_leaf_count_checker.assert_planes_equal``
     - fired (earlier run)
   * - ``ring_start_ignores_write_error``
     - the reader starts a fetch with a completion write error pending
     - ``ring_fetch_restart_write_error``
     - ``u_reader.u_descriptor_reader_checker.assert_stopped_not_running``
     - fired (single-row run)
   * - ``ecc_merge_drops_waiting``
     - the bucket and counter event merge drops every report that would wait
     - ``slot_corrected_lanes_min_kingfisher``
     - ``u_ecc_event_merge_checker.g_kind[0].assert_nothing_lost``
     - fired, in its own run (below)
   * - ``interlock_skips_write_stage_pairs``
     - the leaf interlock leaves out the write stage
     - ``same_leaf_pairs_min_amaranth``
     - ``u_update_engine.u_update_checker.g_interlock[0].assert_interlock_write_stage``
     - fired, in its own run (below)
   * - ``count_read_skips_read_cycle``
     - a counter write in the cycle of the RAM read is not taken
     - ``release_then_insert_min_elder``
     - ``u_update_engine.u_update_checker.g_tree[0].assert_count_read_matches_word``
     - fired, in its own run (below)
   * - ``shadow_write_at_write_stage``
     - the shadow write lands at stage 6, beside the issue's read
     - ``leaf_alternation_min_clover``
     - ``u_update_engine.u_update_checker.g_tree[0].assert_count_matches_word``
     - fired, in its own run (below)
   * - ``shadow_read_beside_write``
     - a shadow read strobe also in the cycle of the stage-7 write
     - ``leaf_alternation_min_clover``
     - ``u_update_engine.u_update_checker.assert_shadow_port_once``
     - fired, in its own run (below)
   * - ``read_claim_ignores_requested_open``
     - the same fault as ``read_claim_ignores_requested``
     - ``random_mix_min_birch``
     - ``u_ring_fetch.u_ring_order_checker.assert_descriptor_late``
     - did not fire (another assertion first) (separate run), ``u_descriptor_reader_checker.assert_buffer_push`` switched off, test error limit lifted
   * - ``resolver_drops_back_to_back_latency``
     - the same fault as ``resolver_drops_back_to_back``
     - ``random_mix_min_birch``
     - ``g_back[1].u_result_resolver.u_result_resolver_checker.assert_result_latency``
     - fired (separate run), ``u_lookup_checker.g_lane[0].assert_result_due`` and ``u_lookup_checker.g_lane[1].assert_result_due`` switched off, test error limit lifted
   * - ``lookup_queue_push_when_full``
     - the front end allows one more command in flight than the lookup queue holds
     - ``random_mix_min_birch``
     - ``u_update_engine.u_back.u_lookup_queue_checker.assert_push_not_full``
     - fired, in its own run
   * - ``lookup_queue_pop_when_empty``
     - issue no longer waits for a valid queue head
     - ``random_mix_min_birch``
     - ``u_update_engine.u_back.u_lookup_queue_checker.assert_pop_not_empty``
     - fired, in its own run
   * - ``lookup_queue_tail_behind_empty_head``
     - a push always writes the entry behind the head
     - ``random_mix_min_birch``
     - ``u_update_engine.u_back.u_lookup_queue_checker.assert_head_first``
     - fired, in its own run
   * - ``cleanup_record_one_over``
     - log reads may fill the record buffer one entry over
     - ``random_mix_min_birch``
     - ``u_epoch_ctrl.u_cleanup.u_epoch_cleanup_checker.assert_record_room``
     - fired, in its own run
   * - ``cleanup_record_pop_when_empty``
     - the record buffer head always reads as valid
     - ``random_mix_min_birch``
     - ``u_epoch_ctrl.u_cleanup.u_epoch_cleanup_checker.assert_record_not_empty``
     - fired, in its own run
   * - ``cleanup_push_one_over``
     - the shadow credit allows one entry over the push buffer
     - ``random_mix_min_birch``
     - ``u_epoch_ctrl.u_cleanup.u_epoch_cleanup_checker.g_tree[0].assert_push_room``
     - fired, in its own run
   * - ``cleanup_push_when_empty``
     - an empty push buffer is eligible for the grant
     - ``random_mix_min_birch``
     - ``u_epoch_ctrl.u_cleanup.u_epoch_cleanup_checker.g_tree[0].assert_push_not_empty``
     - fired, in its own run
   * - ``cleanup_start_while_active``
     - a commit is accepted while the cleanup is active
     - ``random_mix_min_birch``
     - ``u_epoch_ctrl.u_cleanup.u_epoch_cleanup_checker.assert_start_idle``
     - fired, in its own run
   * - ``descriptor_head_one_over``
     - reads run ahead one over the head queue places
     - ``random_mix_min_birch``
     - ``u_ring_fetch.u_reader.u_descriptor_buffer.u_descriptor_buffer_checker.assert_head_room``
     - fired, in its own run
   * - ``descriptor_unread_ignores_in_flight``
     - reads in flight are not taken off the unread count
     - ``random_mix_min_birch``
     - ``u_ring_fetch.u_reader.u_descriptor_buffer.u_descriptor_buffer_checker.assert_head_in_count``
     - fired, in its own run
   * - ``descriptor_discard_one_over``
     - a flush counts a read returning in its cycle as still to discard
     - ``ring_enable_clear_min_bittern``
     - ``u_ring_fetch.u_reader.u_descriptor_buffer.u_descriptor_buffer_checker.assert_discard_in_flight``
     - fired, in its own run
   * - ``directory_scrub_beside_engine``
     - the directory scrub starts without the engine and epoch idle
     - ``free_list_scrub_min_marten``
     - ``u_update_engine.u_front.u_directory.u_rule_directory_checker.assert_write_not_scrub``
     - fired, in its own run
   * - ``epoch_busy_drops_before_cleanup_writes``
     - the cleanup walk ends once the log records are taken, with its writes still to come
     - ``hazard_busy_early_min_thistle``
     - ``u_epoch_ctrl.u_epoch_checker.assert_push_only_busy``
     - fired, in its own run (below)
   * - ``epoch_drain_skipped``
     - ``drain_done`` held set, so the cleanup and the next batch skip the drain
     - ``hazard_no_drain_min_tamarind``
     - ``u_epoch_ctrl.u_epoch_checker.assert_drain_quiet``
     - fired, in its own run (below)
   * - ``recut_fatal_end_skips_moves``
     - the move pass's fatal end does not wait for move results
     - ``recut_fatal_drain_min_youngberry``
     - ``u_update_engine.u_recut.u_update_recut_checker.assert_done_moves_returned``
     - fired, in its own run (below)
   * - ``recut_fatal_end_strands_move``
     - the same fault
     - ``recut_fatal_drain_min_youngberry``
     - ``u_update_engine.u_update_checker.assert_queue_move_in_recut``
     - fired, in its own run (below), ``u_update_recut_checker.assert_done_moves_returned`` switched off
   * - ``move_result_on_insert``
     - every insert at stage 6 also returns a move result
     - ``recut_fatal_drain_min_youngberry``
     - ``u_update_engine.u_recut.u_update_recut_checker.assert_result_expected``
     - fired, in its own run (below)

The twelve rows of ``cz_lookup_queue_checker``, ``cz_epoch_cleanup_checker``,
``cz_descriptor_buffer_checker`` and ``cz_rule_directory_checker`` were each
run alone (``ONLY=<row> JOBS=1 dv/checkers/run_probes.sh``), after a passing
baseline run of the named test, and all twelve fired. The three descriptor
buffer rows first named the ring fetch unit run
``ring_fetch_restart_write_error``, which passed with each fault, because it
neither fills the head queue nor stops fetching with reads in flight. They
now name top-level tests, and the table gives those runs.

``commit_beside_write_stage`` was added after the earlier run of 61 rows
and was run alone (``ONLY=commit_beside_write_stage make probes JOBS=1``,
3 min 38 s of wall time, 338 CPU seconds with the baseline build). The baseline run of
``random_mix_min_birch`` passed, and the fault stopped it at 399,955 ps on
``assert_commit_alone``.

``free_list_keeps_dropped_read`` was added with the drop count of
``assert_listed_count`` and has also been run alone
(``ONLY=free_list_keeps_dropped_read make probes JOBS=1``, 12 min 21 s of
wall time, 537 CPU seconds with the baseline build). The baseline run of
``fatal_free_list_min_flint``, which reads one poisoned free-list word,
passed with the new count, and the fault stopped it at 2,269,925 ps on
``assert_listed_count``. Before the drop count the checker stopped
counting at the first drop.

``ecc_merge_drops_waiting`` was added with ``cz_ecc_event_merge_checker``
after the earlier run of 61 rows. It ran alone (``make probes
ONLY=ecc_merge_drops_waiting JOBS=1``) and fired in tree 0's bucket match.

The first three rows after it are the faults of the pipeline model's
copies ``interlock_write_stage``, ``count_read_cycle`` and
``write_at_six``, each applied to a copy of the RTL and run against the
directed test written from its trace (Update pipeline counterexamples). They
ran together (``ONLY="interlock_skips_write_stage_pairs
count_read_skips_read_cycle shadow_write_at_write_stage" KEEP=1 JOBS=1
dv/checkers/run_probes.sh``), and each baseline run passed. The faults
stopped their tests at 332,715 ps, 386,935 ps and 329,995 ps. The moved
shadow write stopped on ``assert_count_matches_word``, which expects each
shadow write one cycle after its counter write and so fails at the first
moved write, in the batch that places the first rules. The run therefore
never reached ``assert_shadow_port_once``. The row named only that
assertion when it ran, so the runner reported it as not fired, and it now
names ``assert_count_matches_word`` as well. Each faulty model was also
run with ``+verilator+noassert``, and each time the test itself failed on
completion records whose slot differed from the reference model's, at
cycles 33,306, 39,118 and 36,748, and stopped at its error limit of 20.
The first version of ``release_then_insert`` placed every rule in tree 0
only, where the count decides nothing, and with assertions off it passed
on the counter fault. Its rules now take a leaf of tree 0 or of tree 1.

``shadow_read_beside_write`` shows that ``assert_shadow_port_once`` can
fail. It raises the shadow read strobe also in the cycle of a stage-7
write, and stopped ``leaf_alternation_min_clover`` at 330,105 ps
(``ONLY=shadow_read_beside_write KEEP=1 JOBS=1
dv/checkers/run_probes.sh``, after a passing baseline run). None of the
four rows has been run in a full ``make probes``.

The last two rows are the faults of the epoch model copies ``busy_early``
and ``no_drain``, each run against the test written from its trace (Idle and
drain counterexamples). ``epoch_busy_drops_before_cleanup_writes`` ends the
cleanup walk once every log record has been taken, without waiting for the
shadow stages, the push buffers or the release report, so ``busy`` drops
with cleanup writes still to come. ``epoch_drain_skipped`` holds
``drain_done`` set, so neither the cleanup writes nor the next batch wait
for the drain. The two rows ran together (``ONLY="epoch_busy_drops_before_cleanup_writes
epoch_drain_skipped" KEEP=1 JOBS=2 dv/checkers/run_probes.sh``), and both
baseline runs passed. The faults stopped their tests at 331,675 ps on
``assert_push_only_busy`` and at 331,695 ps on ``assert_drain_quiet``
(cycles 33,167 and 33,169, about 390 and 330 cycles after initialization),
so each fires at an early cleanup and needs no round of its trace.

Each faulty model was also run from its kept build with
``+verilator+noassert``, against its own test and against
``random_mix_min_birch``. With ``busy`` dropping early, both tests failed on
completion records whose slot differed from the reference model's (first at
cycle 33,734 in ``hazard_busy_early`` and 37,689 in ``random_mix``) and
stopped at their error limit of 20, so the ports show this fault in any
batch with cleanup writes. With the drain skipped, both tests passed, so
only ``assert_drain_quiet`` sees that fault. In that run of
``hazard_no_drain`` the insert's overflow write came 12 to 16 cycles after
the empty commit's flip (median 14, over 138 rounds), which is still after
every lookup of the old epoch has compared the overflow.

The row was also run against ``hazard_drain_reuse_min_lichen``. Its fault
was applied to a copy of the RTL in the build folder, as the probe runner
does, and the run list line was run through ``dv/run_list.sh`` with
``+verilator+noassert`` added. No lookup or completion record differed from
the reference model (105,441 lookups and 3,705 records), and the run failed
only on its own condition, with 15,806 to 15,832 hand-outs queued ahead of
each freed entry. The same binary run with assertions on stopped at
355,865 ps on ``assert_drain_quiet``, so the fault was in place. At the
minimum build the scoreboard therefore cannot see the skipped drain.

The last three rows probe the re-cut sequencer's wait for move results. The
first two take that wait out of the move pass's fatal end, which leaves the
slot-0 move of ``recut_fatal_drain`` ahead of issue when ``recut_active``
clears, so it never issues and no later command completes.
``move_result_on_insert`` returns a move result for every insert at stage 6,
with no move taken. The three rows ran together (``ONLY="recut_fatal_end_skips_moves
recut_fatal_end_strands_move move_result_on_insert" JOBS=1
dv/checkers/run_probes.sh``, 14 min 14 s of wall time, 446 CPU seconds in the
baseline build and 575 in row builds), and the baseline run passed. The
faults stopped their test at 333,665 ps, 333,685 ps and 330,245 ps (cycles
33,366, 33,368 and 33,024). The second row went on past one failure of the
switched-off ``assert_done_moves_returned`` at 333,665 ps.

Single-row runs of the ring fetch probes
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Five rows were run one at a time after ``assert_w_last`` had been changed
(Twins and write-side limits), each with its own baseline build, through
``ONLY=<row> JOBS=1 dv/checkers/run_probes.sh dv/checkers/probes.tsv
<work folder>``. The runner builds and runs a unit bench row as it does a
top-level row, with the bench, file list and runs list of the unit under
``dv/unit``. The wall times include waits for other builds on the shared
machine.

.. list-table::
   :header-rows: 1

   * - probe
     - baseline run
     - the fault's run
     - wall time
     - CPU seconds (baseline build, baseline run, row build, row run)
   * - ``wlast_early``
     - ``random_mix_min_birch`` passed
     - stopped at 337,665 ps on ``assert_w_last``, WLAST on beat 0 of a
       2-beat burst
     - 5 min 26 s
     - 259, 7, 23, 3
   * - ``read_open_one_over``
     - ``random_mix_min_birch`` passed
     - stopped at 329,975 ps on ``assert_descriptors_open``, 33 descriptors
       open, with ``assert_descriptors_limit`` failing in the same cycle
     - 13 min 45 s
     - 281, 7, 27, 3
   * - ``read_open_one_over_beats``
     - ``random_mix_min_birch`` passed
     - stopped at 329,975 ps on ``assert_descriptors_limit``, 263 beats
       claimed against a limit of 256, one failure of the switched-off
       ``assert_descriptors_open`` in the same cycle before it
     - 8 min 1 s
     - 266, 6, 28, 3
   * - ``arlen_short_before_ready``
     - ``random_mix_min_birch`` passed
     - stopped at 329,015 ps on ``assert_descriptor_received``, after one
       failure of the switched-off ``u_ar_held.assert_held`` at 328,685 ps
       and the memory model's report of the changed payload
     - 28 min 3 s
     - 295, 7, 114, 3
   * - ``ring_start_ignores_write_error``
     - ``ring_fetch_restart_write_error`` passed
     - stopped on ``assert_stopped_not_running`` in the round with the
       write error in the cycle of the ring_enable rise, after the rounds
       2 and 1 cycles before it had passed
     - 2 min 16 s
     - 8, 0, 3, 0

Results per checker
~~~~~~~~~~~~~~~~~~~

Every bound checker has at least one probe, except ``cz_placement_checker``
and ``cz_update_recut_checker``, which came with the re-cut (Known issues).
The table gives the result per
checker from the runs of the table above, and names the assertions that
failed first and were switched off. ``cz_check_start`` and
``cz_checker_stats_pkg`` hold no assertion. A shared module counts under its
own name, with the instances that fired.

.. list-table::
   :header-rows: 1

   * - checker
     - probes
     - result
   * - ``cz_axi_checker``
     - ``ar_burst_five_descriptors``, ``ar_length_one_beat_long``, ``read_claim_ignores_requested``, ``read_open_one_over_beats``, ``write_bursts_queue_of_sixteen``, ``aw_burst_nine_records``, ``wlast_early``, ``w_partial_strobe``, ``read_claim_ignores_requested_open``
     - fired (``assert_ar_length``, ``assert_aw_form``, ``assert_w_full_strobe``, ``assert_writes_limit``), fired in single-row runs (``assert_descriptors_limit``, ``assert_w_last``), ``read_claim_ignores_requested`` stopped on ``assert_buffer_push`` of ``cz_descriptor_reader_checker``, ``read_claim_ignores_requested_open`` stopped on ``assert_descriptor_late`` of ``cz_ring_order_checker``, ``assert_descriptors_limit`` failed in the same cycle and was switched off in ``read_open_one_over``
   * - ``cz_axil_checker``
     - ``axil_read_exokay``, ``axil_write_response_lost``, ``axil_read_unrequested``
     - fired (``assert_b_follows``, ``assert_r_code``, ``assert_r_requested``)
   * - ``cz_bucket_drain_checker``
     - ``bucket_lane_queue_waits_for_scrub``
     - fired (``assert_full_bound``)
   * - ``cz_bucket_match_checker``
     - ``lanes_push_into_full_match_queue``, ``bucket_write_under_lookup``
     - fired (``assert_push_not_full``, ``assert_write_idle``)
   * - ``cz_completion_writer_checker``
     - ``records_push_when_full``, ``records_drain_when_empty``, ``write_issue_when_full``, ``write_bursts_pop_on_last_beat``
     - fired (``assert_records_pop``, ``assert_records_push``, ``assert_write_bursts_pop``, ``assert_write_bursts_push``)
   * - ``cz_descriptor_buffer_checker``
     - ``descriptor_head_one_over``, ``descriptor_unread_ignores_in_flight``, ``descriptor_discard_one_over``
     - fired (``assert_head_room``, ``assert_head_in_count``, ``assert_discard_in_flight``)
   * - ``cz_descriptor_reader_checker``
     - ``read_claim_ignores_requested``, ``read_buffer_one_over``, ``read_claim_ignores_buffer``, ``read_bursts_queue_of_two``, ``read_bursts_pop_every_beat``, ``buffer_pop_when_empty``, ``inject_taken_on_load``, ``ring_start_ignores_write_error``
     - fired (``assert_buffer_pop``, ``assert_buffer_push``, ``assert_inject_after_write``, ``assert_read_bursts_pop``, ``assert_read_bursts_push``), fired in a single-row run (``assert_stopped_not_running``), ``assert_buffer_push`` failed first and was switched off in ``read_claim_ignores_requested_open``
   * - ``cz_ecc_event_merge_checker``
     - ``ecc_merge_drops_waiting``
     - fired (``g_kind[0].assert_nothing_lost``) in its own run (Probe results)
   * - ``cz_epoch_checker``
     - ``epoch_steps_by_two``, ``epoch_free_return_in_drain``
     - fired (``assert_drain_quiet``, ``assert_epoch_step``)
   * - ``cz_epoch_cleanup_checker``
     - ``cleanup_record_one_over``, ``cleanup_record_pop_when_empty``, ``cleanup_push_one_over``, ``cleanup_push_when_empty``, ``cleanup_start_while_active``
     - fired (``assert_record_room``, ``assert_record_not_empty``, ``assert_push_room``, ``assert_push_not_empty``, ``assert_start_idle``)
   * - ``cz_epoch_commit_checker``
     - ``epoch_commit_waits_for_empty_log``
     - fired (``assert_commit_bound``)
   * - ``cz_free_list_checker``
     - ``free_list_return_uncounted``, ``free_list_head_kept``, ``free_return_repeated``, ``free_list_keeps_dropped_read``
     - fired (``assert_handed_out_listed``, ``assert_listed_count``, ``assert_returned_not_listed``), ``free_list_keeps_dropped_read`` not run (earlier run: fired (run alone, see below))
   * - ``cz_handshake_checker``
     - ``axil_read_response_dropped``, ``axil_write_response_dropped``, ``ar_dropped_before_ready``, ``aw_dropped_before_ready``, ``command_dropped_before_ready``
     - fired (``u_ar_held``, ``u_aw_held``, ``u_b_held``, ``u_command_held``, ``u_r_held``), ``u_ar_held`` failed first and was switched off in ``arlen_short_before_ready``
   * - ``cz_hit_counter_bank_checker``
     - ``counter_scrub_under_hit``
     - fired (``assert_issue_free_cycle``)
   * - ``cz_hit_counters_checker``
     - ``counter_ready_while_busy``
     - fired (``assert_ready_idle``)
   * - ``cz_key_intake_checker``
     - ``key_intake_drops_bypass``
     - fired (``assert_latency``)
   * - ``cz_leaf_count_checker``
     - ``leaf_count_release_ignored``, ``directory_modify_not_present``, ``cleanup_live_plane_loses_fill``, ``directory_modify_not_present_quiet``, ``leaf_count_release_dropped``, ``cleanup_shadow_loses_fill``
     - fired (``assert_counter_equals_slots``, ``assert_directory_equals_plane``), fired in the earlier run (``assert_planes_equal``), ``cleanup_live_plane_loses_fill`` fired ``assert_planes_equal`` in its own run
   * - ``cz_lookup_checker``
     - ``resolver_drops_back_to_back``
     - fired (``assert_result_due``), ``assert_result_due`` failed first and was switched off in ``resolver_drops_back_to_back_latency``
   * - ``cz_lookup_queue_checker``
     - ``lookup_queue_push_when_full``, ``lookup_queue_pop_when_empty``, ``lookup_queue_tail_behind_empty_head``
     - fired (``assert_push_not_full``, ``assert_pop_not_empty``, ``assert_head_first``)
   * - ``cz_lookup_result_checker``
     - ``lookup_reads_other_parity``, ``lookup_port_high_exclusive``
     - fired in the earlier run (``assert_best_rule``)
   * - ``cz_overflow_checker``
     - ``overflow_pair_high_wrong_entry``, ``overflow_free_ignores_odd_plane``
     - fired (``assert_word_into_free``), ``overflow_pair_high_wrong_entry`` stopped on ``assert_visibility`` of ``cz_overflow_visibility_checker``
   * - ``cz_overflow_visibility_checker``
     - ``overflow_pair_high_wrong_entry``
     - fired (``assert_visibility``)
   * - ``cz_priority_tree_checker``
     - ``priority_tree_loser_wins``
     - fired (``assert_best``)
   * - ``cz_resolver_order_checker``
     - ``resolver_ignores_overflow``
     - fired (``assert_best``)
   * - ``cz_response_checker``
     - ``counter_response_held``
     - fired (``u_response``)
   * - ``cz_result_resolver_checker``
     - ``resolver_drops_back_to_back``, ``action_event_both_classes``, ``resolver_drops_back_to_back_latency``
     - fired (``assert_event_one_class``, ``assert_result_latency``), ``resolver_drops_back_to_back`` stopped on ``assert_result_due`` of ``cz_lookup_checker``
   * - ``cz_ring_order_checker``
     - ``completion_tail_one_ahead``
     - fired (``assert_completion_tail``)
   * - ``cz_ring_read_checker``
     - ``read_claim_ignores_requested``, ``read_buffer_one_over``, ``read_open_one_over``, ``arlen_short_before_ready``, ``read_claim_ignores_requested_open``
     - fired in single-row runs (``assert_descriptor_received``, ``assert_descriptors_open``), ``read_claim_ignores_requested`` stopped on ``assert_buffer_push`` of ``cz_descriptor_reader_checker``, ``read_buffer_one_over`` stopped on ``assert_buffer_push`` of ``cz_descriptor_reader_checker``, ``read_claim_ignores_requested_open`` stopped on ``assert_descriptor_late`` of ``cz_ring_order_checker``, ``assert_descriptors_open`` failed in the same cycle and was switched off in ``read_open_one_over_beats``
   * - ``cz_rule_directory_checker``
     - ``directory_scrub_beside_engine``
     - fired (``assert_write_not_scrub``)
   * - ``cz_tree_index_checker``
     - ``tree_index_extra_cut_bit``, ``tree_index_extra_cut_bit_default``
     - fired (``assert_leaf``)
   * - ``cz_update_checker``
     - ``commit_beside_write_stage``, ``lanes_fixed_priority_min``, ``lanes_fixed_priority_default``, ``lanes_push_into_full_match_queue``, ``interlock_skips_write_stage``, ``overflow_view_skips_last_fill``, ``interlock_skips_write_stage_pairs``, ``count_read_skips_read_cycle``, ``shadow_write_at_write_stage``, ``shadow_read_beside_write``
     - fired (``assert_interlock_write_stage``), ``lanes_fixed_priority_min`` stopped on ``assert_lane_rotation`` of ``cz_update_lanes_checker``, ``lanes_fixed_priority_default`` stopped on ``assert_lane_rotation`` of ``cz_update_lanes_checker``, ``lanes_push_into_full_match_queue`` stopped on ``assert_push_not_full`` of ``cz_bucket_match_checker``, ``overflow_view_skips_last_fill`` fired ``assert_overflow_fill_free`` in its own run, ``assert_overflow_fill_free`` failed first and was switched off in ``overflow_free_ignores_odd_plane``, ``assert_release_mirror`` failed first and was switched off in ``leaf_count_release_ignored``, ``leaf_count_release_ignored``, ``commit_beside_write_stage``, ``interlock_skips_write_stage_pairs``, ``count_read_skips_read_cycle``, ``shadow_write_at_write_stage`` and ``shadow_read_beside_write`` fired in their own runs (``assert_commit_alone``, ``assert_interlock_write_stage``, ``assert_count_read_matches_word``, ``assert_count_matches_word``, ``assert_shadow_port_once``)
   * - ``cz_update_fifo_checker``
     - ``update_fifo_head_from_tail``
     - fired (``assert_head_order``), ``assert_pop_not_empty`` failed first and was switched off in ``read_bursts_pop_every_beat``, ``records_drain_when_empty``, ``assert_push_not_full`` failed first and was switched off in ``read_bursts_queue_of_two``, ``records_push_when_full``, ``write_issue_when_full``
   * - ``cz_update_lanes_checker``
     - ``lanes_fixed_priority_min``, ``lanes_fixed_priority_default``, ``lanes_push_into_full_match_queue``
     - fired (``assert_lane_rotation``), ``lanes_push_into_full_match_queue`` stopped on ``assert_push_not_full`` of ``cz_bucket_match_checker``
   * - ``cz_write_queue_checker``
     - ``write_queue_head_from_other_entry``
     - fired (``assert_head_order``), ``assert_push_not_full`` failed first and was switched off in ``lanes_push_into_full_match_queue``

Twins and write-side limits
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Some faults stop first on a twin of the assertion they were aimed at, which
checks the same rule in the same cycle, or on another checker that sees the
effect earlier. Each of these rows now switches the other assertion off, and
its own assertion must then be the first failure of the run. The twins stay
switched on in every other run.

The read burst queue of the descriptor reader and the record buffer and
write burst queue of the completion writer are ``cz_update_fifo``
instances. Their own checker asserts the same push and pop rules as
``assert_read_bursts_push``, ``assert_read_bursts_pop``,
``assert_records_push``, ``assert_records_pop`` and
``assert_write_bursts_push``, and fails in the same cycle.
With the ``cz_update_fifo_checker`` assertion of the queue switched off,
each of the five faults fired its own assertion of
``cz_descriptor_reader_checker`` or ``cz_completion_writer_checker`` in the
same cycle as the twin.

``completion_backpressure_min_puffin`` (a write response latency of 1,200
cycles and responses at least 200 cycles apart) fills the record buffer and
the write burst queue, which ``random_mix_min_birch`` never did at its
memory latencies of 2 to 24 cycles, so the two push faults run on it.

``assert_w_last`` of ``cz_axi_checker`` checks WLAST on every W beat
against the length of the beat's own AW. The specification lets WVALID rise
before AWREADY, so a W beat can be taken before its AW, in the same cycle or
after it. The checker takes an AW before a W beat of the same cycle. A beat
whose AW has been taken is checked at once. The beats of a burst taken ahead
of its AW are counted, and the count is checked when the AW is taken, so
an early WLAST shows as a burst that is too short and a missing WLAST as
one that is too long. An earlier version checked a beat only against an AW
of an earlier cycle and left bursts taken ahead of their AW to a separate
length check at the AW (``assert_w_count``, now part of ``assert_w_last``),
so ``wlast_early`` never reached ``assert_w_last``.

``assert_descriptors_limit`` of ``cz_axi_checker`` and
``assert_descriptors_open`` of ``cz_ring_read_checker`` are twins. The
first counts read beats and the second descriptors, both from the cycle
the burst's valid rises, and because only one descriptor is part received
at a time, both fail in the same cycle. ``read_open_one_over`` lets a read
burst take the descriptors in flight to 33, and each twin fired with the
other switched off, in the cycle the burst's valid rose (329,975 ps of
``random_mix_min_birch``). The earlier faults aimed at them cannot reach
either count. ``read_claim_ignores_requested`` and
``read_claim_ignores_requested_open`` leave the descriptors in flight out
of the buffer claim only, and the reader still limits them to 32 by a
separate term of the issue condition. The faults overfill the 128-entry
descriptor buffer and stop on ``assert_buffer_push`` of
``cz_descriptor_reader_checker``. With that switched off, the overfilled
buffer hands out a corrupted command, and ``assert_descriptor_late`` of
``cz_ring_order_checker`` stopped the run about 1,000 cycles after the
overfill. ``read_claim_ignores_requested_open`` therefore cannot fire and
is listed in Known issues.

``assert_descriptor_received`` of ``cz_ring_read_checker`` fails on a read
beat that completes a descriptor when none is counted open. The memory
model returns only the beats of bursts it has taken, so the count can fall
short only when ARLEN grows between the rise of ARVALID and ARREADY, and
``u_ar_held`` of ``cz_axi_checker`` reports that change in its own cycle.
``arlen_short_before_ready`` shows a one-descriptor ARLEN while ARREADY is
low. With ``u_ar_held`` switched off and the test's error limit lifted, the
checker counted too few descriptors and fired 33 cycles after the first
changed payload.

The dropped result of ``resolver_drops_back_to_back`` stops on the port
check of ``cz_lookup_checker``. ``resolver_drops_back_to_back_latency`` runs
the same fault with that check switched off, and ``assert_result_latency``
of ``cz_result_resolver_checker`` fired in the same cycle.

A lane push into a full bucket match queue
(``lanes_push_into_full_match_queue``) stops first on ``assert_push_not_full``
of the queue's own ``cz_write_queue_checker``. With that assertion switched
off, ``assert_push_not_full`` of ``cz_bucket_match_checker`` fired in the
same cycle, and so did ``assert_match_credit`` of
``cz_update_lanes_checker`` and ``assert_match_push_not_full`` of
``cz_update_checker``. An
overflow fill into an
entry that is still visible in the odd epoch
(``overflow_free_ignores_odd_plane``) stops first on
``assert_overflow_fill_free`` of ``cz_update_checker``, which checks the
fill as the engine issues it. With that assertion switched off,
``assert_word_into_free`` of ``cz_overflow_checker`` fired in the same
cycle, as the word reached the array.

Overflow view and the fill ahead
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``overflow_view_skips_last_fill`` leaves the fill on the decision outputs
out of the overflow view that the next decision reads. That fill is written
only in the following cycle, and the next decision starts in the same cycle
only when its command issued on the next issue slot. The fault therefore
acts only when two commands issue on consecutive slots, both are placed in
the overflow, and the first takes its fill. The second then takes the
first one's entry whenever that entry lies below its own, and
``assert_overflow_fill_free`` fails at its write, because the first write
has made the entry visible by then.

``cz_update_checker`` counts these pairs, an overflow fill decided beside a
taken overflow fill and placed above it. On the merged RTL
``random_mix_min_birch`` made none in its run, so the row passed there. It
had fired on that test in the earlier run of 61 rows, on RTL from before
the merges, which was not run again. The row now runs on
``overflow_churn_min_ibis``, which made 45 such pairs on the unchanged RTL
and must make 8, and there it fired at cycle 35,587.

Lane push arbiter
~~~~~~~~~~~~~~~~~

The engine pushes one tree's lane write per cycle (Microarchitecture,
"Update path"). The grant goes to the first ready tree at or after a one-hot
priority, the priority then moves to the tree after the one granted, and a
ready tree is granted within ``TREES`` grants. ``assert_lane_wait`` of
``cz_update_lanes_checker`` and ``assert_lane_grant_within_trees`` of
``cz_update_checker`` check the bound. ``assert_lane_rotation`` of
``cz_update_lanes_checker`` checks the rotation. It keeps a priority of its
own, moves it on every grant it sees, and requires each grant to go to the
first ready tree at or after it, with ready taken from the checker's own
count of queued writes, the full flags and ``epoch_busy``. It starts at the
first grant, because the reset value of the priority is not part of the
rule.

A fixed-priority arbiter cannot break the bound at the minimum build. The
engine takes each tree's full flag from the last cycle and treats a tree
pushed in that cycle as full. With two trees, a tree that stays ready while
the other is granted is therefore granted in the next cycle, and its count
restarts if it does not stay ready, so it never waits two grants. At the
default build the bound can be broken only when the other three trees take
four grants while the fourth stays ready, which needs queued writes and
room in the bucket match queues of three trees at once. The
``lane_fairness`` runs did not arrange that (Known issues). The rotation
check fails on the first grant that goes to another tree than the rotation
picks, so the probes ``lanes_fixed_priority_min`` and
``lanes_fixed_priority_default`` name it together with the bound. Both fired
it, at 338,645 ps in ``lane_fairness_min_otter`` and at 345,555 ps in
``lane_fairness_default_nutmeg``, each on a grant to tree 0 where the
rotation picks tree 1. 42 runs of ``top.list`` on the minimum and default
builds were run with the new assertion through ``dv/run_list.sh``, on the
tree before its last merge, and all passed. The other runs, the maximum
build among them, have not been run with it.

Free list, leaf count and lookup result checkers
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each of the three properties of ``cz_free_list_checker`` fired on a fault
of its own in ``random_mix_min_birch``, whose unchanged run hands out 1,218
action entries and returns 419. ``cz_lookup_result_checker`` fired on a
compare that reads the other epoch's visibility bits and on a destination
port range whose high bound is left out. The checkers of the bucket match
unit, the priority tree and the resolver compare against the candidates
that the faulty compare formed, so ``assert_best_rule`` was the first
failure in both runs.

``cz_leaf_count_checker`` checks its three properties only in quiet
cycles, once the engine and the epoch controller have been idle for six
cycles, because the directory, shadow and counter writes of one command land
in different cycles. ``random_mix_min_birch`` keeps the engine busy and
reaches 826 checked quiet cycles in its run of 66,476 cycles. In the earlier
probe run, ``directory_modify_not_present`` on it reached the test's limit
of 20 errors with no quiet cycle after the fault had acted. The row now runs
on ``random_mix_quiet_min_hawthorn`` (Directed top-level tests), which is
idle after every batch and reaches 12,645 checked quiet cycles, and
``leaf_count_release_ignored`` runs on
it as well. There ``directory_modify_not_present`` fired
``assert_directory_equals_plane`` at 515,535 ps (cycle 51,553), before the
scoreboard had reported any error. ``free_list_scrub_min_marten`` commits small
batches of modifies with idle gaps of up to 96 cycles and reaches 616,182
checked quiet cycles, and ``directory_modify_not_present_quiet`` runs the
same fault on it. There it fired ``assert_directory_equals_plane``.

Each of the three checkers adds what it compares to
``cz_checker_stats_pkg``. At the end of every test the environment fails
the run when a checker compared nothing although the test gave it work:
the lookup result checker when the scoreboard compared a result without the
error flag, the free list checker when the reference model handed out an
action entry since the last reset, and the leaf count checker when
STATUS.init_done was read set since the last reset. Where the checkers are
not bound (the gate-level run), the environment logs that and requires
nothing.

``leaf_count_release_ignored`` stops on ``assert_release_mirror`` of
``cz_update_checker``, which compares every release write of a leaf counter
with a mirror of its own in the cycle of the write. The row switches that
assertion off and lifts the test's error limit. On
``random_mix_quiet_min_hawthorn`` it then fired
``assert_counter_equals_slots`` at the next quiet window, 55 cycles after
the first failure of the mirror check.
``leaf_count_release_dropped`` drops the cleanup's release report instead,
so the counter and that mirror both keep the freed slots and only the
shadow words show them free. It fired ``assert_counter_equals_slots`` in
``free_list_scrub_min_marten``.

``cleanup_live_plane_loses_fill`` writes the upper plane of every word
that the cleanup copies as the AND of the two planes, in the shadow word and
in the lane writes. Depending on the epoch parity, the last batch's fills
are therefore lost from the live plane or from the plane being built, and
the two planes differ in every leaf that the batch filled.
``assert_planes_equal`` sees this at the first quiet cycle outside a batch
after such a cleanup. On ``random_mix_quiet_min_hawthorn`` that cycle comes
only after the fill of 1,100 inserts, which runs without idle windows. A
run of the fault on that test with the error limits lifted and nothing
switched off gave the first failure of ``assert_best_rule`` at cycle 35,643,
of ``assert_count_matches_word`` at 52,706, of ``assert_release_range`` (a
counter above SLOTS after a release, in the same cycle as
``assert_release_mirror``) at 54,068 and of
``assert_planes_equal`` at 56,416, with 94 leaves whose planes differed.
The counter checks fail on later effects of the fault, and their path from
the lost fills was not traced. The row therefore runs on
``free_list_scrub_min_marten`` with nothing switched off. That test waits
for each batch to complete and then idles, from its first commit on. There
``assert_planes_equal`` fired at cycle 33,787, the first quiet cycle after
the first commit, in the same cycle as ``assert_directory_equals_plane``
and before the scoreboard's first lookup error at cycle 33,818.
``cleanup_shadow_loses_fill`` puts the same fault into the shadow word
alone and fires the same assertion on the same test.

Tree index: the extra cut bit
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``tree_index_extra_cut_bit`` widens the gather of ``cz_tree_index`` from the
cut bits below the count to the bits up to and including it. The reasoning
below is not a formal proof. It is backed by the probe runs in the table.

The gather covers leaf address bits 0 to log2(LEAVES) - 1, so the fault
changes only bit ``count`` of a cut set whose count is below log2(LEAVES).
That bit becomes the key bit at ``position[count]``. The update engine
checks only the positions below the count (Interface, "Commands": positions
at and above the count are ignored) and stores all twelve as the tree-cut
wrote them, so a tree-cut can put any position from 0 to 511 there. When
that position is a key bit of the profile that lookups vary, every lookup
with the bit set reads leaf ``leaf + 2^count``, while placement put the rule
at ``leaf`` (Interface, "Placement": address bits at and above the count are
0). The lookup misses the rule, so the fault is not equivalent. For example,
at the default build the testbench's default cut set has count 8 and
position 8 at 0, and an IPv4 lookup with source address bit 0 set reads a
leaf 256 above the right one. A cut set whose count is log2(LEAVES), or
whose position at the count lies past the key or in IPv4 key bits 148 and up
(which the key intake clears), gives no difference.

``random_mix_min_birch`` cannot show the fault. At the minimum build
log2(LEAVES) is 6, and every tree-cut of the random mix is the testbench's
default cut set, whose count is log2(LEAVES) capped at 8, so every cut set
it programs has the full count of 6 and the gather never reaches past it.
The lookups start only after these cuts, so the reset cut sets (count 0) are
never read either. ``cz_tree_index_checker`` compares every leaf address
with its own gather and would have failed on the first changed bit, so the
assertion was not weak. The stimulus never made a cut set that the fault
changes.

Three runs now fail on the fault, each on ``assert_leaf`` of
``cz_tree_index_checker``. ``cut_positions_unused_min_saffron`` programs
counts below log2(LEAVES) with key bits that vary past the count, and
stopped at cycle 32,866 in the probe run above (simulation time 328,665 ps,
at 10 ps a cycle). ``first_cycle_default_willow`` sends lookups from the
first ready cycle, before any tree-cut, and stopped at cycle 11 (115 ps) on a
reset cut set (count 0 and position 0, so the extra bit is source address
bit 0). ``cut_positions_unused_default_thistle`` stopped too, in a run that
the verification of the new test made with a one-row copy of the probe
table. ``random_mix_default_amber`` was not run on the fault.

Epoch controller: a commit that waits for the batch log
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``epoch_commit_waits_for_log`` adds ``!log_push`` to ``commit_accept`` of
``cz_epoch_ctrl``, so a commit would wait for a cycle without a batch log
push. The fault does not even delay a commit by one cycle, because a commit
request and a log push never meet.

Proof. ``log_push`` is ``write_effect`` of ``cz_update_write``, which is
high only with ``write_valid``, the write stage of the update engine's back
pipeline (read from the RTL). ``cz_update_issue`` starts a commit only when
the back pipeline is empty, and while the commit is requested it lets no
command or clear pass in. The proof ``cz_commit_alone`` of ``make
formal`` shows with SymbiYosys (k-induction, smtbmc with yices) that
``commit_request`` and ``write_valid`` of ``cz_update_issue`` are never high
together after reset, with every input of the module left free. Its planted
fault ``commit_alone_without_barrier`` in ``make formal-faults`` leaves
``back_busy`` out of the commit barrier, and the property then fails from
reset. Run the proof alone with ``make formal-cz_commit_alone``.

The fault therefore never changes ``commit_accept``, and no test can see it.
The probe row is kept in ``dv/checkers/probes.tsv`` as a comment with this
reason. The exclusion itself is checked in every top-level test by
``assert_commit_alone`` of ``cz_update_checker`` (``commit_request`` never
high with a command at stage 6), and the probe ``commit_beside_write_stage``,
which leaves ``back_busy`` out of the commit barrier as the proof's planted
fault does, stops ``random_mix_min_birch`` on it. Note that the same exclusion also protects the batch log count,
which takes the commit over a push in the same cycle and would lose that
push's record.

A delay of one cycle would be seen. ``assert_commit_bound`` of
``cz_epoch_commit_checker`` fails when a commit request waits two cycles
with the table write queues of the bucket match units and the resolvers
empty, the controller idle and no ``commit_done``, so it allows only the one
cycle from acceptance to ``commit_done``. The probe
``epoch_commit_waits_for_empty_log``, whose fault holds any commit with a
batch logged, fired it in ``random_mix_min_birch``. No top-level test bounds
the latency that tightly. ``commit_latency`` allows 64 cycles from the
batch's last lane push to the flip, and the host driver only checks that the
new epoch shows at the lookup ports between the last beat of the commit
descriptor and the data beat of its completion record.

CI cost
-------

CI has 120 minutes, and ``bash .ci/run`` must finish within 100 minutes on
two cores and should take about 30 minutes on eight. The runners print the
wall time and CPU seconds of every build, run and proof, and ``make ci``
prints both for each of its five targets, so you can find the cost of each
part in the CI log.

The two-core figure was measured on a clean clone run as CI runs it
(``env -i PATH="$PATH" HOME= taskset -c 6,7 /usr/bin/time -v bash
.ci/run``, with ``nproc`` reporting 2) on the 8-core build machine, while
layouts and gate-level checks ran on the other six cores. On commit
``106fde9`` the run passed in 62 min 22 s of wall time and 7,365 CPU
seconds. It was not run under ``/usr/bin/time -v``, so its largest process
was not measured (3.4 GiB on commit ``f75b554``).

.. list-table::
   :header-rows: 1

   * - part
     - wall time on two cores
     - CPU seconds
     - make target
   * - lint, three builds
     - 93 s
     - 47
     - ``make lint``
   * - elab, two builds
     - 110 s
     - 65
     - ``make elab``
   * - formal, every proof
     - 922 s
     - 743
     - ``make formal``
   * - mutants, 5 baseline builds and 30 rows
     - 2,942 s
     - 1,950
     - ``make mutants``
   * - coverage, the unit benches (22 runs), 3 top-level builds and 113
       runs, and the report
     - 3,742 s
     - 4,560
     - ``make coverage``

On eight cores, on commit ``a24fa15`` (after the ordered search and the
two hazard tests), a clean clone run as CI runs it (``env -i PATH="$PATH"
HOME=<empty folder> /usr/bin/time -v bash .ci/run``) passed in 37 min 59 s
of wall time and 14,428 CPU seconds, with no process over 2.5 GiB. A
``make synth-top`` run shared the machine throughout, and a gate-level
build for its first ten minutes. Its parts took lint 74 s (78 CPU
seconds), elab 142 s (138), formal 604 s (1,341), mutants 1,886 s (3,820)
and coverage 2,279 s (9,050), with 117 top-level and 23 unit runs. Every
part used about twice the CPU seconds of the two-core run, the proofs and
lint included, whose work did not change, so the figure reflects the load
of eight busy cores rather than a larger regression. On two cores, commit
``a1e68e4`` passed in 64 min 30 s of wall time and 7,710 CPU seconds, with
no process over 3.5 GiB and nothing else on the machine. Its parts took
lint 79 s, elab 106 s, formal 1,048 s, mutants 3,351 s and coverage
3,870 s.

The five targets run side by side at nice 10 for coverage and mutants, so
the wall time is set by coverage, which starts its top-level runs as soon as
each build is done.

Simulation time goes to the design model, not the testbench. In
``random_mix_default_amber``, perf puts 75% of the samples in the 128 slot
RAM wrapper instances, 17% in the rest of the design and 2% in the
testbench classes (1.5% at the maximum build with 3,000 live rules).

Four measures keep the cost down:

* ``make ci`` starts coverage, mutants, formal, elab and lint together. In
  a serial order a core idles whenever a phase is down to its last job, for
  example the single-threaded end of a top-level build, the coverage
  report, and the mutant runner's waits for its slowest baseline build and
  run.
* Coverage and mutants run at nice 10 in CI, because the ring fetch proofs
  stop at 600 s of wall time (Known issues).
* The mutant builds compile the run-once code at ``-O0``, as the
  regression does. The top-level baseline build of the mutants took 512
  CPU seconds with every file at ``-O1`` and 489 with the run-once code at
  ``-O0``, so the saving is small. The coverage build of the same bench
  takes 260, because it compiles 12 large files where the mutant build
  compiles 227, one per module, so that a mutant can reuse all but the
  files its change touches.
* A top-level mutant run stops at its first error instead of its
  twentieth. The killed runs measured took under 7 CPU seconds either way
  (6 s for m09 with both limits), so this saves little.

The ordered search of every lookup in the reference model (Host checks and
the reference model) came after the two-core run above, which has not been
repeated. At the default build its plain-build runs added no CPU time
that stands out from the spread of a loaded machine. The 59 default-build
runs took 3,120 CPU seconds before it and 2,937 after, the two
minimum-build random_mix runs took 38 fewer, and ``random_mix_max_cobalt``
took 94 more. Counting only that increase, about 47 seconds on two cores,
the change keeps ``bash .ci/run`` within its 100 minutes. CI runs coverage builds, and the report counts the
RTL only. Coverage builds therefore leave the lines and branches of every
file under ``dv/`` uninstrumented (``coverage_off`` in ``dv/coverage.vlt``),
which keeps the covergroups and the checker cover properties.

The effect was measured with one coverage build at a time, before and
after, through ``COVERAGE=1 JOBS=2 dv/run_list.sh top cz_tb_top
dv/tb/files.f <list> <build dir>`` on a list of two runs per build, while a
layout routed on the same machine (load average near 10). The RTL line and
branch points, the covergroup bins and the cover property counts of all
four runs were identical before and after.

.. list-table::
   :header-rows: 1

   * - step
     - CPU seconds before
     - CPU seconds after
   * - minimum build, with coverage
     - 357
     - 330
   * - ``random_mix_min_birch``
     - 29.4
     - 20.2
   * - ``register_readback_min_lantern``
     - 12.0
     - 11.2
   * - default build, with coverage
     - 489
     - 523
   * - ``random_mix_default_amber``
     - 67.0
     - 62.6
   * - ``r2_commits_default_garnet``
     - 38.2
     - 37.0

The runs took 10% less CPU in total (146 to 131 seconds), most of it in the
minimum-build random run. The build times moved by less than the spread of
a loaded machine. The effect on the whole regression has not been measured.

The re-cut tests add 21 runs and ``hazard_drain_reuse_default_primrose``
one more, and the three random mixes of the default, minimum and maximum
builds gain one to three re-cut batches each. In the coverage regression
of ``bash .ci/run`` on commit ``ada8c3e`` (``JOBS=5``, beside a layout
run) they took these CPU seconds:

.. list-table::
   :header-rows: 1

   * - run
     - CPU seconds
   * - ``recut_scrub_default_jonquil`` (a full tree of 8,192 rules)
     - 219.2
   * - ``recut_batch_min_catkin``, most of it in 16,500 filler modifies
     - 139.9
   * - ``hazard_drain_reuse_default_primrose``
     - 125.6
   * - ``recut_time_default_oxlip`` (2,048 rules)
     - 67.6
   * - ``recut_reset_min_kale``
     - 33.0
   * - each other minimum-build re-cut run
     - 6.5 to 14.0

A re-cut of R rules whose reads find no ECC error may take up to
48 x R + 4 x LEAVES + 1,024 cycles with scrubbing off and
80 x R + 4 x LEAVES + 1,040 with it on, and the default build simulates
about 2,300 cycles per CPU second, so the full tree of ``recut_scrub_default_jonquil``, which is re-cut
with scrubbing on, can add about 290 CPU seconds and the other default-build
re-cuts less. The other default-build re-cut runs use fills of 1,024 or
2,048 rules for that reason, and ``recut_batch_default_dogwood`` leaves out
the action entry reuse. The random mixes space their re-cut batches to stay
within about 1.5 times their earlier run time. That figure is an estimate
from the bound, and neither it nor the effect on the whole regression has
been measured.

No test, run, mutant or target was dropped to save time. The stimulus of
the default-build re-cut runs is reduced and the random mixes space their
re-cut batches, as described above (Known issues). The largest remaining duplicate is the mutants' own plain
build of five benches that the coverage regression also builds (Known
issues).
