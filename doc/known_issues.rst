Known issues
============

This list holds the open items of Chenzhou-ACL. They are behaviour that you
might not expect, checks that have not run or not closed, and layout and
timing results that are missing. Each item gives its reason and its current
figure, with the make target that measured the figure.

Function
--------

- Each unit reports one ECC event per cycle, so two errors in different RAMs
  of one unit in the same cycle are counted once. The bucket match instead
  holds the second event over to the next cycle.
- The result resolver's scrubber never rewrites an uncorrectable action
  entry, so lookups that hit that rule keep returning the fail action until
  the rule is modified.
- Credits for lane queue entries are taken in every tree that a rule is
  eligible for, so one full lane queue can hold back an insert that another
  tree could take.
- Up to eight free action entries are held outside the free list (four read
  ahead by the epoch controller and four in the update engine's prefetch
  buffer), so a count of the free list after cleanup can read up to eight
  low.
- Each leaf counter equals the occupied slots of the shadow word that every
  command reads beside it, so the counter RAMs duplicate state. Counting the
  slots of the shadow word at stage 3 would remove the counter RAMs and
  their forwarding.

Verification
------------

- The two-core CI time has not been measured in one piece. A clean clone run
  as CI runs it under ``taskset -c 0,1`` on the shared build machine (load
  average 28 to 68) finished lint, elab, formal, the unit benches and 12 of
  its 50 top-level runs in 130 minutes. From the CPU seconds of its parts it
  is projected at about 75 minutes (Test plan, CI cost).
- The eight-core CI run took longer than the aim of 30 minutes and failed,
  and the whole CI has not been run again in one piece since its fixes.
  ``bash .ci/run`` on commit ``bcccace`` took
  38 min 51 s beside a layout and the whole-design timing run. It failed on
  a coverage waiver that no longer matched, on mutant m26, whose old text
  occurs twice in its file away from its moved line, and on m10, whose run
  hit the wall-clock limit of five times its baseline on the loaded machine.
  Commit ``a85d051`` dropped the waiver, and commit ``41bb539`` moved m26 to
  its line and raised the limit to ten times the baseline and at least ten
  minutes. The coverage report on that run's data then passed (lines 99.3%,
  branches 99.1%, 160 bins hit, 22 waived), and ``make mutants`` on commit
  ``41bb539`` killed 28, with 1 proved equivalent, 1 waived and none not
  run.
- ``make mutants`` builds its five testbenches plain on the unchanged RTL
  (981 CPU seconds on two cores), although ``make coverage`` builds the
  same benches at the same parameters with coverage in the same CI run (734
  CPU seconds). The mutant builds reuse the plain objects file by file, so
  sharing one build would make every mutant a coverage build, and this has
  not been done.
- The ring fetch proofs stop at 600 s of wall time (``timeout 600`` in
  ``cz_ring_read.sby`` and ``cz_ring_write.sby``), so they fail on a loaded
  machine. Beside other builds at a load average near 40, ``read_limits``,
  ``read_order``, ``write_limits`` and ``write_order`` timed out after
  603 s with 82 s and 40 s of CPU. ``make ci`` runs coverage and mutants at
  nice 10 so that the proofs keep the cores.
- ``make elab-max`` (Yosys on the maximum build) had not finished after 58
  minutes at 5.9 GiB, in the structural check after ``proc``. The maximum
  build is therefore linted by Verilator and slang but not elaborated by
  Yosys, and ``make elab`` leaves it out.
- Mutant m12 (the epoch controller marks a scrubbed free-list word dirty on
  a read as well as a write) survives and is waived, because no test places
  a free-list read between a control memory scrub read and its write-back.
  ``free_list_scrub`` does not kill it either. Its planted errors land in
  the word that a cleanup pushes, which is read again only after about
  16,600 pops at the minimum build, and the control memories are scrubbed
  only while the engine and the epoch controller are idle (design review
  R10). By reasoning not shown in a run, only the pops that refill the
  engine's prefetch buffer as a cleanup ends can meet a scrub read.
- ``free_list_scrub`` accepts one or two reports of each planted error,
  because the interface specification (Memory protection) gives the order
  and fastest pace of the control memory scrubbers but not the cycle at
  which one reaches a word. The model therefore cannot tell whether a
  cleanup write drops the first write-back. The test checks that its busy
  phase is shorter than one scrub pass, so at most one write-back can be
  dropped, and at the minimum build each of its four errors was reported
  once (388 s and 716 s of wall time, 161 s and 186 s of CPU, in two runs).
- The mutant draw classifies a line as control or datapath by the names it
  assigns, so m01 (``port_open_q``) and m09 (``record_head_q``), which hold
  control state, count among the 15 datapath rows.
- ``make coverage`` does not instrument the maximum build, because its
  coverage build is about 166 MB of C++. The random test at the maximum
  build adds nothing to the coverage figures.
- Verilator 5.052 covergroup counts were checked only in small probes
  outside the regression. A covergroup in a class declared inside a module
  gave wrong counts there, so the testbench declares covergroups only in
  package classes and in a bound module, and the coverage report cannot
  tell a wrong count from a right one.
- A plain and a coverage build of a top-level run with sustained lookup
  traffic can end at different cycles. The testbench no longer draws random
  numbers inside ``&&``, ``||`` or ``?:``, and the INIT_DONE poll now agrees
  in every run compared, but 7 of the 16 minimum-build runs still differ,
  and 2 of the 6 default-build runs compared (on the design before the sixth
  engine stage). For example, ``bad_commands_min_elm`` ends at cycle 35,099
  with 2,683 lookups checked in the plain build and at 34,999 with 2,532 in
  the coverage build. Every random draw agrees up to the cycle where the
  block raises ``m_axi_awvalid`` in one build only, and the cause has not
  been found. 32 default-build runs and the maximum build have not been
  compared (Test plan, Plain and coverage builds).
- The unit benches still draw random numbers inside ``&&``, ``||`` and
  ``?:``. Their 15 runs agreed between plain and coverage builds in the
  earlier comparison, but they have not been rewritten or compared again.
- Saturation of the summed hit counter read is checked only by the unit
  bench, with banks preloaded through the RAM model, because 2^40 hits
  cannot be reached in simulation.
- The lane push bound (``assert_lane_wait`` of ``cz_update_lanes_checker``
  and ``assert_lane_grant_within_trees`` of ``cz_update_checker``) does not
  catch a fixed-priority arbiter. With the priority held at tree 0 in a
  copy of the RTL (probes ``lanes_fixed_priority_min`` and
  ``lanes_fixed_priority_default``), ``lane_fairness_min_otter``,
  ``lane_fairness_default_nutmeg``, ``random_mix_min_birch``,
  ``random_mix_default_amber`` and ``update_rate_mix_default_delta`` pass.
  A lane queue holds two writes and refills more slowly than the lanes are
  granted, so the first tree seldom stays ready for two grants in a row.
  The longest wait equalled that of the unchanged RTL (1 grant against a
  bound of 1 at the minimum build, 2 against 3 at the default build), and
  only the tree-cycles spent ready without a push grew (188 against 130 at
  the minimum build). A test would need a tree whose queue stays ready
  while another tree waits, which the engine's push rate does not give.
- Eight assertions have never been seen to fail, because a twin that checks
  the same rule in the same cycle stops the run first and Verilator stops at
  the first failure. ``assert_read_bursts_push``, ``assert_read_bursts_pop``,
  ``assert_records_push``, ``assert_records_pop`` and
  ``assert_write_bursts_push`` sit behind the queues' own
  ``cz_update_fifo_checker``, ``assert_w_last`` behind ``assert_w_count``,
  ``assert_descriptors_limit`` of ``cz_axi_checker`` behind
  ``assert_descriptors_open`` of ``cz_ring_read_checker``, and
  ``assert_result_latency`` of ``cz_result_resolver_checker`` behind the
  port check of ``cz_lookup_checker`` (Test plan, Twins and write-side
  limits).
- ``make probes`` has not been run in one piece. Of its 50 active rows, 48
  ran in groups through ``dv/checkers/run_probes.sh`` or by hand with its
  steps. 40 fired their named assertion, 6 stopped on a twin and 2 passed
  their tests (the fixed-priority lane arbiter, above). Five results date
  from before the memory identifiers became strapped ports, and the
  descriptor reader rows that were not moved date from before the
  128-entry buffer. The two probes of the sixth engine stage
  (``interlock_skips_write_stage`` and ``overflow_view_skips_last_fill``)
  have not been run.
- ``epoch_commit_waits_for_log`` is kept out of ``make probes`` as a
  comment, because its fault cannot change the design. A commit request
  never meets a batch log push, which ``make formal-cz_commit_alone``
  proves on ``cz_update_issue``.
- The exclusion of a commit request and a write-stage command, which ``make
  formal-cz_commit_alone`` proves (1 s, with its planted fault caught in a
  12-cycle search), has no concurrent assertion in a bound checker, so the
  top-level tests do not check it.
- ``cz_leaf_count_checker`` and ``cz_free_list_checker`` have not been shown
  to fire in simulation. The free list fault cannot act in
  ``random_mix_min_birch``, which never returns an entry while the prefetch
  buffer has room, and a directory location fault stopped first on
  ``cz_update_checker``.
- ``cz_lookup_result_checker`` does not compare results that carry the
  error flag, because the fail action replaces them, and it has not been
  run at the maximum build.
- The ring fetch's data properties have only bounded proofs, 16 cycles from
  reset for the command data and 13 cycles for the place of the completion
  records and the ring space (``make formal-open``, Formal proofs, Not
  proved), which is about as long as the first command takes. k-induction
  with helpers on the completion side had not finished after 15 minutes,
  and the command side has no induction helpers for the descriptor
  buffer's data. Simulation checks both through ``cz_ring_order_checker``.
- The leaf counter invariant is not proved. Its bounded search
  (``dv/formal/open/cz_leaf_count.sby``) checked 37 of the about 45 cycles
  that a full leaf, a spill and a commit need, in 3,600 s, and ``make
  formal-open`` ends in a time-out at its 600 s limit, which counts as a
  failure. The harness drives only key bits 1 and 0 and cut positions 0 and
  1, so range eligibility is not covered, and error injection is off.
  ``cz_leaf_count_checker`` asserts the invariant in every top-level test.
  Its planted fault took 155 to 505 s in three runs against the 600 s
  limit, so ``make formal-faults`` may time out on it on a loaded machine.
- The lookup result proof (``make formal-cz_lookup_result``) is bounded at
  32 cycles, one short of the 33 at which a full leaf, an overflow spill and
  a commit first meet in a checked result. The 33-cycle run
  (``dv/formal/open/cz_lookup_result_deep.sby``) was undecided at step 32
  when its 1,800 s limit stopped it, so it counts as failed. The proof is
  not closed by induction. It covers one tree of 2 leaves and 4 slots, 4
  overflow entries, 4 action entries, 5 free key bits per half and 2-bit
  priorities, rule IDs and actions, without error injection. It starts
  registers without a reset, and RAM words, at zero, and relies without a
  check on the design never reading a word before writing it.
- The free list proof (``make formal-cz_free_list``, k-induction) runs at
  unit level, with the harness writing the list in place of the epoch
  controller's sweep, and without error injection, so the uncorrectable
  read that drops an entry is not covered. Exclusive ownership of slots and
  overflow entries has no proof of its own.
- The Murphi model of the update pipeline still describes a five-stage
  engine that writes the shadow word at its last stage. The engine now
  writes counters, lanes and the directory at stage 6 and the shadow word
  at stage 7, and the model has not been updated or rerun.
- The placement bench starts commands at least two cycles apart, because a
  command started one cycle after another no longer sees its leaf count.
  The engine never issues closer than that, but back-to-back commands into
  the placement are no longer tested.
- No test checks the cycle in which ECC_INJECT.armed clears, or the outcome
  of an ECC_INJECT write in the cycle that a memory takes the injection.
  The reference model does not model injection, and the tests poll the
  register every 16 cycles.
- The 64-cycle batch visibility is measured from the update engine's last
  lane push, an internal net that the testbench probes, because the ports
  do not show when a table write lands. At the ports each commit is only
  checked to flip the epoch after its descriptor arrives and no later than
  its completion record (``commit_latency`` worst 40 cycles over 52
  batches, ``make test-top-commit_latency``, default build only).
- The memory model checks that write bursts coalesce only when at least
  five other bursts were outstanding for the 16 cycles before AWVALID rose,
  one more than the specification's four, to allow for a burst formed just
  before the previous one raised its valid. A burst formed with exactly
  four outstanding is not checked.
- ``completion_backpressure`` measures how long the update engine is held
  by polling CMD_HEAD over the register port, about one read every 5
  cycles, so its stall figures (796 cycles at the minimum build and 757 at
  the default build, ``make test-top-completion_backpressure``) are
  accurate to one poll.
- ``fatal_free_list`` needs about 16,450 modifies (230,000 cycles at the
  minimum build, 136 s and 254 s of wall time in two runs) to reach the
  poisoned free-list word, because an entry freed by a cleanup goes to the
  back of the hand-out queue and its word is read again only at hand-out
  16,640 after the push (interface specification, Action entries). The
  reference model gives that hand-out, and the test checks that the engine
  stops within the eight hand-outs before it that the read-ahead allows.

Physical
--------

- A flat ``make synth`` of the whole design would not finish on the build
  machine. The whole design is timed from its linked unit netlists instead
  (``make synth-top``, Implementation, Top-level timing), where no path
  misses 3.0 ns at ``min`` or ``default``. The ``min`` run (commit
  ``d685a0f``) predates the sixth engine stage and the registered injection
  flags and has not been repeated on the current RTL. The whole design has
  not been synthesized or timed at ``max``.
- At the maximum build, only ``cz_bucket_bank_group``, ``cz_placement`` and
  the two parts of the overflow array (``cz_overflow_group``, and
  ``cz_priority_tree`` with 32 inputs) have been synthesized, each meeting
  3.0 ns between flops (Implementation, Synthesis and slow-corner timing).
  The other units that take build parameters (``cz_tree_index``,
  ``cz_bucket_control``, ``cz_regs``, ``cz_result_resolver``,
  ``cz_epoch_ctrl``, ``cz_update_front`` and ``cz_update_back``) have no
  synthesis result at ``max``.
- The whole update engine (``make synth SYNTH_TOP=cz_update_engine``) was
  last synthesized at the default build before it was split into three
  layout tops. It then missed the 550 ps feedthrough budget from
  ``epoch_busy`` to ``match_write`` (-135.8 ps), ``match_push`` (-93.6 ps)
  and ``shadow_read`` (-63.6 ps). The back end now registers
  ``epoch_busy``, and the whole engine, which is not a layout top, has not
  been synthesized again, nor ever at the minimum or maximum build.
- Synthesis maps buffers onto the ``HB1xp67`` hold buffer, because the
  config lets the HB cells past the dont-use list for hold repair. In the
  result resolver one such buffer drives the 30 action RAM write enable
  pins (136 fF) in 1,328 ps, which is the worst internal path of the whole
  design (+285.4 ps at the default build, ``make synth-top``). Keeping the
  HB cells out of synthesis alone has not been tried.
- ``cz_bucket_bank_group`` at the maximum build had +15.7 ps on a port path
  (``make synth SYNTH_TOP=cz_bucket_bank_group SYNTH_BUILD=max``, commit
  ``7b90f3d``), within 100 ps of its budget. It has not been measured again,
  because the port-path survey covered the minimum build only.
- The bucket match at the default build meets 3.0 ns before placement
  (``make synth SYNTH_TOP=cz_bucket_match SYNTH_BUILD=default``, +546.7 ps
  between flops, +1163.1 ps on port paths), but Yosys merges the per-bank
  copies of the RAM port registers in flat synthesis (18 address flops for
  the 288 address bits of both lanes). Its worst path is then one
  write-enable flop that drives 68 macro pins through one unbuffered
  inverter (2,184 ps). The copies stay apart only where each bank group is
  synthesized or laid out as its own top.
- Synthesis also merges the bucket match's key copies. In ``make synth
  SYNTH_TOP=cz_bucket_control SYNTH_BUILD=default`` the two copies of each
  lane's key halves come out as one set of 160 flops per half, so each key
  bit drives the compare of every slot of the lane. A ``keep`` attribute on
  the copy registers did not stop Yosys from merging them in a small trial.
- At the maximum build a slot bank is tiled onto 20 ``fakeram7_2048x39``
  macros, so each bank's address register drives 20 macro pins, above the
  16 aimed at. The bank group meets 3.0 ns there at synthesis (``make synth
  SYNTH_TOP=cz_bucket_bank_group SYNTH_BUILD=max``, +913.3 ps between
  flops), but it has not been placed.
- Six of the fifteen layout tops pass ``make pnr-check`` (routed, 0 DRC, no
  negative slack at WC or BC): ``cz_tree_index``, ``cz_key_intake``,
  ``cz_priority_tree``, ``cz_regs``, ``cz_bucket_control`` and
  ``cz_completion_writer``. ``cz_regs`` and ``cz_bucket_control`` passed on
  RTL from before the scrub credit and register split changes and have not
  been laid out again. The other four passed on RTL whose files differ from
  the current ones only in the shared package ``cz_acl_pkg``. ``cz_update_front`` and ``cz_descriptor_reader`` have
  not been laid out. Detailed routing takes 8 to 14 GB a top (13.4 GB for
  ``cz_epoch_ctrl``), so no more than two layouts fit on the build machine
  beside other builds.
- The layout figures of ``cz_bucket_bank_group``, ``cz_overflow_group``,
  ``cz_result_resolver``, ``cz_epoch_ctrl`` and ``cz_hit_counter_bank``
  below are from RTL older than their current files (Implementation, Layout
  results), so of the tops that have not been routed only ``cz_placement``
  has figures on the current RTL.
- ``cz_placement`` has no routed layout (``make pnr PNR_TOP=cz_placement``).
  On commit ``650f5c0``, the current RTL, it met setup (+331.7 ps) after
  global routing at 42% utilization, and its detailed routing had 929
  violations left after the third pass when the run ended. On this top of
  25,157 cells without macros the router held 5.7 GB with 8 threads in pin
  access, before its first pass.
- ``cz_bucket_bank_group`` has no routed layout (``make pnr
  PNR_TOP=cz_bucket_bank_group``). It meets setup (+116.0 ps) and hold
  (+20.2 ps) after global routing with no overflow, but its detailed
  routing needs about 9 GB to itself and ran out of memory at 8.8 GB
  halfway through the first pass on the shared 23 GiB machine.
- ``cz_result_resolver`` has no routed layout (``make pnr
  PNR_TOP=cz_result_resolver``). After global routing with no overflow it
  meets setup (+165.4 ps) and hold (+20.1 ps) with 521 hold buffers, but
  its first detailed routing pass reached only 10% in 17 minutes at
  8.7 GB, too slowly to finish in the machine time available.
- ``cz_epoch_ctrl`` has no routed layout (``make pnr
  PNR_TOP=cz_epoch_ctrl``). It meets setup (+52.3 ps) and hold (+21.2 ps)
  after global routing, and its first detailed routing pass ended with
  5,134 violations after 85 minutes at 13.4 GB. The second pass has not
  been run to its end.
- ``cz_update_back`` has not been laid out since the placement decision was
  registered at its input (``make pnr PNR_TOP=cz_update_back``). Its worst
  port path at synthesis is now +233.1 ps at the minimum build and +178.6 ps
  at the default build (``make synth SYNTH_TOP=cz_update_back``), where it
  was +69.4 ps. The last layout, on the RTL before that change (commit
  ``c88f127``), met setup (+6.0 ps) and hold (+20.2 ps) after global
  routing and had 1,037 violations left after its second detailed routing
  pass when it ended.
- ``cz_overflow_group`` has no routed layout (``make pnr
  PNR_TOP=cz_overflow_group``). Its best figures are setup +609.9 ps and
  hold +20.0 ps after the clock tree. Its two runs were interrupted, not
  stopped by a flow error, the later one at 50% of its first detailed
  routing pass with 1,740 violations.
- ``cz_hit_counter_bank`` (256 register files in four bands of the macro
  array) has no layout. Its one run was interrupted in global placement,
  not stopped by a flow error, and has not been repeated.
- The clock tree options cannot buffer macro clock pins like flop
  clusters. ``-macro_clustering_size 1`` stops OpenROAD 26Q2 clock tree
  synthesis with a segmentation fault, and a size of two or a diameter
  limit gave a larger macro to flop skew than the defaults (Implementation,
  Constraints). The flow keeps the defaults, and the macro array placement
  sets the skew of the tops with many RAMs.
- The gate-level random mix (``make gate-test``) has not run. Verilator
  needs about 10 GiB and more than 50 minutes to verilate the whole netlist
  at the minimum build, and its one attempt (9.0 GiB, within the 12 GiB
  limit a process) ran out of machine memory beside a coverage build and a
  layout. ``make gate-reset`` passed on the netlist of commit ``751a87e``
  (845,997 cells, ``make gate-synth`` 4,604 s at 2.7 GiB, Icarus build
  152 s at 6.2 GiB, run 67 s, every control output known for 200 cycles
  after reset from X). The RTL has changed since that commit (among others
  the registered directory writes of the update front end and the
  128-entry descriptor buffer), so the pass covers that commit only.
- The SDC's port delays (1,200 ps maximum, 100 ps minimum) are assumptions,
  not figures from a neighbouring block.
