Test plan
=========

The regression is the unit testbenches under ``dv/unit`` and the top-level
runs in ``dv/tests/cases/top.list``. Every run checks itself against the
reference model or, in a unit bench, against an independent implementation.
This guide lists what the regression must reach and how you measure it.

Running the coverage
--------------------

``make coverage`` builds every run of ``make test`` with Verilator line,
branch and cover point coverage (``COVERAGE=1``), runs the whole regression
once, and then runs ``make coverage-report``. The maximum build is the
exception: it is built and run without coverage (``COVERAGE_PLAIN_BUILDS`` in
``dv/dv.mk``), because its coverage build is about 166 MB of C++ and would be
the longest compile of the regression. Its run still passes or fails as in
``make test``, but its lines and cover points are not counted. You can run CI's coverage
target instead of ``make test``, because the same runs pass or fail either
way. The report merges the coverage file of every run with
``verilator_coverage`` and prints, for each RTL file and in total, the lines
and branches hit, then every cover point bin. It exits with an error when:

* lines or branches of the RTL are below 90% in total;
* a cover point bin is missed and is not listed as unreachable;
* a run that passed wrote no coverage file, or a coverage file has a line
  the report cannot parse;
* a cover point named below has no data, or data exists for one not named
  here;
* an exclusion matches nothing.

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
``--x-initial unique``). To repeat a run outside the runner, give the same
plus-args. A ``+verilator+seed`` in a list line overrides the run's seed
for the initial state only.

The top-level testbench seeds its main thread with
``process::self().srandom()``, so each thread it forks draws from a stream of
its own. Without that, Verilator serves every thread from one generator in
the order the threads wake, which differs between a plain and a coverage
build, and the same seed would give different rules in ``make test`` and
``make coverage``.

The bound checkers start at the first reset that reaches the flops. Until
then the flops hold their random initial values, and the internal reset may
not have been asserted yet.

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
``commit_latency``             default           Batches of 1 to 31 inserts, deletes, modifies or
                                                 insert and delete pairs, each written to the
                                                 ring with its commit, and small batches right
                                                 behind full ones. Every flip must come within 64
                                                 cycles of the batch's last lane push.
=============================  ================  ==================================================

The ports do not show when a table write lands, so ``commit_latency`` takes
the batch's last lane push from the update engine's push nets, which the
testbench probes at the top level as ``update_rate_mix`` does. A push comes
before its write lands, so this measure is the stricter one.

The memory model checks the write side of the memory port in every run.
More than 8 write bursts outstanding is an error, and so is a burst of more
than 8 records, a burst outside the completion ring, and a burst of fewer
than 8 records that does not end at the ring end or a 4 KB boundary when at
least five other bursts were outstanding for the 16 cycles before its
AWVALID rose. The fifth burst allows for a burst formed just before the
previous one raised its valid. The host driver also checks every commit
with OK status at the ports: ``acl_action_epoch`` must show the new epoch
after the last beat of the commit's descriptor arrives and no later than the
data beat of its completion record.

Assertion probes
----------------

An assertion of a bound checker counts as probed once a fault planted in a
copy of the RTL has stopped a top-level test on it. The faults are
deliberate test bugs, listed in ``dv/checkers/probes.tsv`` with the test
and the assertions each one should stop on. ``make probes`` applies each
row to its own copy of ``rtl/`` under the build folder through the mutant
runner (``dv/mutants/run.sh``), which first runs every named test on the
unchanged RTL, and then checks that the first assertion failure of the run
is one of those named. It never touches ``rtl/``. Verilator stops a run at
the first failed assertion, so a run shows one assertion even when the
fault breaks several in the same cycle.

The checkers share three small modules. ``cz_check_start`` raises
``reset_seen`` at the first reset, which every checker's
``default disable iff`` uses. ``cz_handshake_checker`` holds the valid,
ready and payload rule of one handshake, and ``cz_response_checker`` the
one-request-at-a-time rule with its response bound, which the two hit
counter checkers share. A failure in a shared module is reported from its
own file under the instance that the checker names (for example
``u_axil_checker.u_r_held.assert_held``).

The table gives the result of each probe that has been run. The seven
descriptor reader probes came from ``dv/checkers/run_probes.sh``, and so did
``inject_taken_on_load``. The others were built and
run by hand with the build and run steps of ``dv/mutants/run.sh``, against
the baseline builds of that run, because its process ended before it
reached them.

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
     - ``u_ring_fetch.u_ring_read_checker.assert_descriptors_open``
     - fired
   * - ``read_buffer_one_over``
     - a read burst may fill the descriptor buffer to 33
     - ``random_mix_min_birch``
     - ``u_ring_fetch.u_ring_read_checker.assert_descriptors_open``
     - fired
   * - ``read_claim_ignores_buffer``
     - the buffer claim leaves out the descriptors buffered
     - ``random_mix_min_birch``
     - ``u_ring_fetch.u_reader.u_descriptor_reader_checker.assert_buffer_push``
     - fired
   * - ``read_bursts_queue_of_two``
     - read burst address queue of 2 entries
     - ``random_mix_min_birch``
     - ``u_ring_fetch.u_reader.u_read_bursts.u_update_fifo_checker.assert_push_not_full``
     - did not fire (another assertion first)
   * - ``read_bursts_pop_every_beat``
     - read burst queue popped on every beat
     - ``random_mix_min_birch``
     - ``u_ring_fetch.u_reader.u_read_bursts.u_update_fifo_checker.assert_pop_not_empty``
     - did not fire (another assertion first)
   * - ``buffer_pop_when_empty``
     - descriptor load without checking the buffer
     - ``random_mix_min_birch``
     - ``u_ring_fetch.u_reader.u_descriptor_reader_checker.assert_buffer_pop``
     - fired
   * - ``inject_taken_on_load``
     - ``inject_taken`` also reported after every descriptor load
     - ``random_mix_min_birch``
     - ``u_ring_fetch.u_reader.u_descriptor_reader_checker.assert_inject_after_write``
     - fired
   * - ``records_push_when_full``
     - completion_ready ignores a full record buffer
     - ``random_mix_min_birch``
     - none
     - did not fire (test passed)
   * - ``write_issue_when_full``
     - write burst issued with the burst queue full
     - ``random_mix_min_birch``
     - none
     - did not fire (test passed)
   * - ``write_bursts_pop_on_last_beat``
     - write burst queue popped at WLAST instead of the response
     - ``random_mix_min_birch``
     - ``u_ring_fetch.u_writer.u_completion_writer_checker.assert_write_bursts_pop``
     - fired
   * - ``write_bursts_queue_of_sixteen``
     - write burst queue of 16 entries
     - ``random_mix_min_birch``
     - none
     - did not fire (test passed)
   * - ``aw_burst_nine_records``
     - write bursts of up to 9 records
     - ``random_mix_min_birch``
     - none
     - did not fire (test passed)
   * - ``wlast_early``
     - WLAST also on the second to last beat
     - ``random_mix_min_birch``
     - ``u_axi_checker.assert_w_count``
     - did not fire (another assertion first)
   * - ``update_fifo_head_from_tail``
     - FIFO head read from the tail entry
     - ``random_mix_min_birch``
     - ``u_update_engine.u_back.u_lanes.u_free.u_update_fifo_checker.assert_head_order``
     - fired
   * - ``priority_tree_loser_wins``
     - pair compare keeps the loser
     - ``random_mix_min_birch``
     - ``g_tree[0].u_bucket_match.g_lane[1].u_lane.u_control.u_priority_tree.u_priority_tree_checker.assert_best``
     - fired
   * - ``tree_index_extra_cut_bit``
     - one cut bit past the cut count is used
     - ``random_mix_min_birch``
     - none
     - did not fire (test passed)
   * - ``tree_index_extra_cut_bit``
     - one cut bit past the cut count is used
     - ``cut_positions_unused_min_saffron``
     - ``g_front[1].u_tree_index.u_tree_index_checker.assert_leaf``
     - fired
   * - ``tree_index_extra_cut_bit``
     - one cut bit past the cut count is used
     - ``cut_positions_unused_default_thistle``
     - ``g_front[1].u_tree_index.u_tree_index_checker.assert_leaf``
     - fired
   * - ``resolver_drops_back_to_back``
     - result of a lookup right behind another dropped
     - ``random_mix_min_birch``
     - ``u_lookup_checker.g_lane[1].assert_result_due``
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
   * - ``epoch_commit_waits_for_log``
     - a commit also waits for a cycle without a batch log push
     - ``random_mix_min_birch``
     - none
     - did not fire (test passed)
   * - ``epoch_free_return_in_drain``
     - freed action index returned before the drain ends
     - ``random_mix_min_birch``
     - ``u_epoch_ctrl.u_epoch_checker.assert_drain_quiet``
     - fired
   * - ``lanes_fixed_priority_min``
     - lane push priority never rotates
     - ``lane_fairness_min_otter``
     - none
     - did not fire (test passed)
   * - ``lanes_fixed_priority_default``
     - lane push priority never rotates
     - ``lane_fairness_default_nutmeg``
     - none
     - did not fire (test passed)
   * - ``axil_read_response_dropped``
     - RVALID dropped without RREADY
     - ``random_mix_min_birch``
     - ``u_axil_checker.u_r_held.assert_held``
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
   * - ``ar_dropped_before_ready``
     - ARVALID dropped without ARREADY
     - ``random_mix_min_birch``
     - ``u_axi_checker.u_ar_held.assert_held``
     - fired

Some faults stop on a twin of the assertion they were aimed at. The
read burst queue of the descriptor reader is a ``cz_update_fifo``, whose own
checker asserts the same push and pop rules as ``assert_read_bursts_push``
and ``assert_read_bursts_pop`` and fires first. ``assert_descriptors_limit``
of ``cz_axi_checker`` counts the same descriptors as
``assert_descriptors_open`` of ``cz_ring_read_checker``, which fires first
in the same cycle, so it has not been seen to fail. The early WLAST
stops on ``assert_w_count``, the burst length check, before
``assert_w_last``.

The write-side limits and queue checks did not fire in
``random_mix_min_birch``. At its memory latencies of 2 to 24 cycles the record
buffer never fills, fewer than 9 records coalesce into one burst and fewer
than 9 bursts wait for a response, so the faults that allow more are not
reached. ``completion_backpressure`` reaches both limits (see Directed
top-level tests), but these probes have not been run against it. The
fixed-priority arbiter passes both ``lane_fairness`` runs, as listed in the
README known issues. Why ``epoch_commit_waits_for_log`` passes
``random_mix_min_birch`` has not been traced. ``tree_index_extra_cut_bit``
cannot act there, because every cut set of the random mix at the minimum build
has count 6, which is log2(LEAVES), so no position past the count reaches the
leaf address. ``cut_positions_unused`` cuts below that count, and the fault
stopped it at both builds. Those runs were made with one-row copies of the
probe table retargeted to them, and ``dv/checkers/probes.tsv`` still names
``random_mix_min_birch``.

These probes have not been run yet: ``records_drain_when_empty``, ``key_intake_drops_bypass``, ``bucket_lane_queue_waits_for_scrub``, ``axil_write_response_dropped``, ``axil_read_unrequested``, ``aw_dropped_before_ready``, ``w_partial_strobe``, ``command_dropped_before_ready``.
