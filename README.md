# Chenzhou-ACL

Chenzhou-ACL is the ingress ACL stage of a 400GbE switch pipeline. It
classifies two packets per cycle against up to 16,384 multi-field rules held
in single-port SRAM, and returns every result exactly 24 cycles after its
lookup. Rules live in a forest of height-one decision trees whose leaves hold
buckets of rules, with a small linear overflow for rules that no tree can
take without duplication, following the decision-forest engine of "Low Power
Decision Tree-Based Flow Search Engine" (sections III and IV). Updates arrive
in batches through a command ring in host memory and become visible at a
commit, in one cycle, so traffic never stops and never sees half a batch.

```
              lane 0/1 lookups (320-bit key, profile, length, tag)
                                  |
                           +-------------+
                           | key intake  |  stamps the epoch parity
                           +-------------+
                                  |
                           +-------------+
                           | tree index  |  cut bits -> leaf address per tree
                           +-------------+
                 +----------------+----------------+---------------+
                 |                |                |               |
          +-------------+  +-------------+  +-------------+  +-----------+
          | bucket match|  | bucket match|  | bucket match|  | overflow  |
          |   tree 0    |  |   tree 1    |  |    ...      |  |  array    |
          | 16 banks +  |  |             |  |             |  | (flops)   |
          | visibility  |  |             |  |             |  |           |
          +-------------+  +-------------+  +-------------+  +-----------+
                 +----------------+----------------+---------------+
                                  |
                        +-------------------+       +--------------+
                        | result resolver   |------>| hit counters |
                        | + action table    |       +--------------+
                        +-------------------+
                                  |
                     lane 0/1 results (hit, rule ID, action, error)

  AXI4 manager <-> ring fetch -> update engine (directory, placement) -> lane write queues
  AXI4-Lite    <-> registers        epoch controller (shadow visibility, batch log, free list)
```

## Features

- Two lookups per cycle, results in order at a fixed 24 cycles, no backpressure.
- IPv4 (148 key bits) and IPv6 (320 key bits) profiles. Rules carry value and
  mask on addresses and exact fields, inclusive ranges on both ports, a 16-bit
  priority and a 64-bit action. An IPv6 rule takes an aligned slot pair.
- Highest priority wins across every tree and the overflow, lowest rule ID on
  a tie.
- Insert, delete, modify, commit and tree-cut commands from a 128-byte
  descriptor ring, with a 16-byte completion record per command.
- Batches under epochs: writes land in idle lookup slots in both lane copies
  while invisible, a commit flips the active epoch in one cycle, and the old
  epoch is cleaned up after its lookups drain.
- Placement by the least-filled eligible leaf, overflow fallback, per-leaf
  counters, duplicate-ID refusal.
- 40-bit packet and 48-bit byte hit counters per rule counter index, with
  read-and-clear.
- SECDED on every SRAM with scrubbing, error counters, error injection, and a
  configured fail action for lookups that meet an uncorrectable error. Check
  bits are computed once where a word is formed, so the two lane copies of
  every table share one set of encoders.
- AXI4-Lite register port, AXI4 ring-fetch manager, one interrupt.

The specification is in [doc/interface.rst](doc/interface.rst). The unit
contracts are in [doc/microarchitecture.rst](doc/microarchitecture.rst), the
design review results in [doc/design_review.rst](doc/design_review.rst), and
the Murphi models of the epoch protocol in
[doc/epoch_model.rst](doc/epoch_model.rst). Software sees the block through
[sw/include/cz_acl_regs.h](sw/include/cz_acl_regs.h).

## Parameters

| parameter | default | range |
|---|---|---|
| TREES | 4 | 2 to 8 |
| LEAVES (per tree) | 512 | 64 to 4,096, a power of two |
| SLOTS (per bucket) | 16 | 8 to 32, a power of two |
| OVERFLOW | 128 | 32 to 256, a power of two |

The live rule limit is 16,384 in every build. The tests run the default
build, a minimum build (2, 64, 8, 32) and a maximum build (8, 4,096, 32, 256).

## Building and testing

The test command is

```
make ci
```

which runs `lint`, then `elab` and `formal` together, then `coverage`
(the whole `test` regression built with coverage, and its report), then
`mutants`, each with its independent parts in parallel. `.ci/run` checks the
tools and calls it. It needs Verilator 5.052 with `verilator_coverage`,
slang, Yosys with `read_slang`, SymbiYosys with Yosys-SMT and eqy, all on the
PATH of the rtl-flow machines, and g++, make, perl and python3, which it
installs when missing.

| target | what it runs |
|---|---|
| `lint` | Verilator `-Wall` and slang on the default, minimum and maximum builds; waivers with reasons in `lint/verilator.vlt` and inline |
| `elab` | Yosys `read_slang` of the default and minimum builds, failing on latches, combinational loops, undriven or multiply driven nets (`elab-max` for the maximum build, outside CI) |
| `test` | unit testbenches (`dv/unit/*`) and the top-level regression (`dv/tests/cases/top.list`), assertions on |
| `test-top-<name>` | one top-level test, for example `make test-top-random_mix` |
| `coverage` | `test` built with line, branch and cover point coverage (the maximum build runs without it), then `coverage-report`, which prints the figures per RTL file and every cover point of doc/test_plan.rst and fails below 90% of lines or branches or on a missed cover point; exclusions with reasons in `dv/coverage_waivers.txt` |
| `model` | the Murphi models (outside CI, needs the Debian package `rumur`) |
| `synth`, `pnr` | synthesis and place and route through OpenROAD-flow-scripts on ASAP7 (outside CI), see [doc/implementation.rst](doc/implementation.rst) |
| `format` | Verible formatting of the RTL |
| `formal` | SymbiYosys proofs at small sizes, see [doc/formal.rst](doc/formal.rst) |
| `formal-faults` | the planted faults of the formal proofs, each of which must make its proof fail |
| `probes` | the planted faults of `dv/checkers/probes.tsv`, each applied to a copy of the RTL, whose test must stop on one of the bound checker assertions named for it (outside CI), see [doc/test_plan.rst](doc/test_plan.rst) |
| `mutants` | the 30 one-line RTL faults of `dv/mutants/mutants.tsv`, each applied to a copy of the RTL and run against its test, see [doc/mutants.rst](doc/mutants.rst) |

## Layout

| folder | contents |
|---|---|
| `rtl/` | the design, one module per file, file list `rtl/cz_acl.f` |
| `dv/tb/` | the class-based top-level testbench, reference model and rule generator |
| `dv/unit/` | unit testbenches: bucket match, placement, SECDED wrapper, reference model, register header |
| `dv/checkers/` | bound checker modules with the concurrent assertions, the shared start, hold and response checkers they instantiate, and the assertion probe table and runner |
| `dv/formal/` | SymbiYosys proof harnesses and files, and the list of planted faults |
| `dv/mutants/` | the mutant table, the script that drew it, the runner and the equivalence proofs |
| `dv/tests/cases/` | the top-level test list with named seeds |
| `model/` | Murphi models of the epoch protocol and the update pipeline |
| `syn/` | synthesis and place-and-route configuration, SDC, elaboration script |
| `sw/include/` | the C register header |
| `doc/` | specification, microarchitecture, design review, model notes |

## Measured results

Every figure below was printed by the named make target in the top-level or
unit regression of this landing. The targets are the requirements' figures.

| target | required | measured | make target |
|---|---|---|---|
| lookups per cycle, every result at exactly 24 cycles while updates run | 2 | 118,882 lookups in 63,395 cycles on two lanes at 15 in 16, 0 off 24 cycles | `make test-top-update_rate_mix` |
| sustained update rate over 4,096 commands in batches of 1 to 256, host memory latency 1 to 6 cycles | at most 40 cycles per update | 15.5 cycles per command (commits not counted) | `make test-top-update_rate_mix` |
| sustained update rate as above, host memory latency 300 cycles | at most 40 cycles per update | 15.7 cycles per command (commits not counted) | `make test-top-update_rate_mix_latency` |
| batch visibility after the batch's last lane write, latency 1 to 6 cycles | within 64 cycles | worst 45, mean 32.0 cycles over 31 batches | `make test-top-update_rate_mix` |
| batch visibility after the batch's last lane write, latency 300 cycles | within 64 cycles | worst 44, mean 30.3 cycles over 29 batches | `make test-top-update_rate_mix_latency` |
| batch visibility with idle cycles at adversarial phases | within 64 cycles | worst 41 cycles over 64 batches | `make test-top-r7_adversarial_idle` |
| Table I rules placed at the top level, Table III cut fields | 16,384, no reject | 16,384 placed, 0 rejected, 29 in overflow | `make test-top-table1_placement` |
| σ 5% profiles placed in full in the placement bench | at least 95 of 100 | 100 of 100 | `make unit-placement` |

Other figures, with no target: single-command batches run at 47.9 cycles per
update with a worst visibility of 41 cycles (`make test-top-r6_single_batches`,
design review finding R6). Corrected-error interrupts from planted errors in
consecutive hit counter words come exactly one scrub interval apart at 256
(the reset value), 37 and 0 (one word per cycle) cycles
(`make test-top-scrub_interval`). The Murphi models pass in 69 s and under 1 s
(`make model`, see doc/epoch_model.rst). The random mix at the minimum build
fills past capacity: a live-rule peak of 853, 590 FULL rejects, 40 overflow
placements of which 11 spilled from a full leaf, and 128 of 128 leaves full at
some time. At the maximum build an insert-only fill followed by 600 mixed
commands peaks at 4,161 live rules, which took 297 CPU seconds (`make
test-top-random_mix`). `make coverage` over the whole regression reaches
2,613 of 2,642 lines (98.9%) and 2,806 of 2,846 branches (98.6%) of the RTL
and hits all 160 cover point bins of doc/test_plan.rst that are not waived
as unreachable (22, each with its reason in `dv/coverage_waivers.txt`).

Place and route runs unit by unit at the minimum build (TREES 2, LEAVES 64,
SLOTS 8, OVERFLOW 32) from one config and SDC, because the whole design is
past 40,000 cells at every build. The overflow array is laid out as groups
of eight entries (`cz_overflow_group`) and its reduction tree, a bucket match
lane as its bank groups (`cz_bucket_bank_group`) and lane control
(`cz_bucket_control`), and the hit counters one lane's bank at a time
(`cz_hit_counter_bank`). `make pnr-release` lays out every top in turn and
`make pnr-check` reads their ORFS reports. The target for every top is every
net routed, no router DRC violation and no negative setup or hold slack at
the WC and BC corners. The runs are listed in doc/implementation.rst with
their figures.

| top | build | result | make target |
|---|---|---|---|
| `cz_tree_index` | min | pass: routed, 0 DRC, setup +556.9 ps (WC) and +1154.8 ps (BC), hold +36.9 ps (WC) and +22.9 ps (BC) | `make pnr PNR_TOP=cz_tree_index`, `make pnr-check` |
| `cz_key_intake` | min | pass: routed, 0 DRC, setup +1194.8 ps (WC) and +1479.9 ps (BC), hold +82.6 ps (WC) and +30.7 ps (BC) | `make pnr PNR_TOP=cz_key_intake`, `make pnr-check` |
| `cz_priority_tree` | min | pass: routed, 0 DRC, setup +1051.1 ps (WC) and +1437.1 ps (BC), hold +70.2 ps (WC) and +24.2 ps (BC) | `make pnr PNR_TOP=cz_priority_tree`, `make pnr-check` |
| `cz_regs` | min | pass: routed, 0 DRC, setup +1064.3 ps (WC) and +1432.0 ps (BC), hold +66.6 ps (WC) and +18.1 ps (BC) | `make pnr PNR_TOP=cz_regs`, `make pnr-check` |
| `cz_bucket_control` | min | pass: routed, 0 DRC, setup +82.8 ps (WC) and +325.0 ps (BC), hold +67.3 ps (WC) and +19.2 ps (BC) | `make pnr PNR_TOP=cz_bucket_control`, `make pnr-check` |
| `cz_result_resolver` | min | no figures: the third run met setup (+165.4 ps) and hold (+20.1 ps) after global routing and was stopped by hand early in detailed routing, which would not have finished in the machine time available | `make pnr PNR_TOP=cz_result_resolver` |
| `cz_hit_counter_bank` | min | no figures: the first run ended in global placement | `make pnr PNR_TOP=cz_hit_counter_bank` |
| `cz_completion_writer` | min | pass: routed, 0 DRC, setup +330.4 ps (WC) and +1089.0 ps (BC), hold +82.8 ps (WC) and +25.3 ps (BC) | `make pnr PNR_TOP=cz_completion_writer`, `make pnr-check` |
| `cz_bucket_bank_group` | min | no figures: the third run was killed for lack of memory in detailed routing | `make pnr PNR_TOP=cz_bucket_bank_group` |
| `cz_overflow_group` | min | no figures: the second run ended in its first detailed routing pass | `make pnr PNR_TOP=cz_overflow_group` |
| `cz_epoch_ctrl` | min | no figures: the second run met setup (+52.3 ps) and hold (+21.2 ps) after global routing and was stopped by hand in its second detailed routing pass | `make pnr PNR_TOP=cz_epoch_ctrl` |
| `cz_update_back` | min | no figures yet: the third run, on the finished back end, met setup (+6.0 ps) and hold (+20.2 ps) after global routing and was in detailed routing when this was written; the second ended at -42.3 ps setup after the clock tree | `make pnr PNR_TOP=cz_update_back` |
| `cz_descriptor_reader`, `cz_update_front`, `cz_placement` | min | not run | |

Synthesis at full size (`make synth SYNTH_TOP=<unit> SYNTH_BUILD=default`, and
`max` for the units that grow with the parameters) meets 3.0 ns between flops
in every unit, see doc/implementation.rst for the table. The update engine's three layout parts also meet their port budgets there.

## Known issues

Each line is an open item with its reason.

- `.ci/run` was not run in one piece on the landed tree. On a clean clone with an empty HOME of commit `373af91` (the landed RTL, `JOBS=6`, beside two layout runs and other builds), lint, elab and formal passed and the coverage regression passed every unit and top-level run (50) in about 35 minutes, but the coverage report failed on one cover point bin (an unknown opcode completing with FATAL, which the FATAL tests had reached only by chance) and on the new RAM package, which had no waiver as a file without coverage points. After the FATAL tests were given an unknown opcode after the stop and the package was waived, `make coverage` on a clean clone of `dca9c54` passed in 31 minutes (lines 2,626 of 2,655, 98.9%, branches 2,872 of 2,912, 98.6%, 160 bins hit and 22 waived), and `make mutants JOBS=4` on a clean clone of `076556c` (the same RTL) killed 28, with 1 proved equivalent, 1 waived and none surviving, in about 21 minutes of run time. Together that is past the half-hour aim of the six targets and the ten-minute aim of lint, test and elab.
- `make elab-max` (Yosys on the maximum build) had not finished after 58 minutes (peak 5.9 GiB) and was stopped in the structural check after `proc`, so the maximum build is linted by Verilator and slang but not elaborated by Yosys. It is not part of `make elab`.
- Mutant m12 (the epoch controller marks a scrubbed free-list word dirty on a read as well as a write) survives and is waived: no test places a free-list read between a control-memory scrub read and its write-back. `free_list_scrub` did not kill it either (applied to a copy with `dv/mutants/run.sh`, the run printed the same reports as on the unchanged RTL). Its planted errors land in the word a cleanup pushes, which is read again only after a full pass of pops (about 16,600 at the minimum build), and the control memories are scrubbed only while the engine and the epoch controller are idle (design review R10). By that reasoning, not shown in a run, the only pops that can meet a scrub read are those that refill the engine's prefetch buffer as a cleanup ends, and one of them would have to read the planted word.
- `free_list_scrub` checks the list position of every report against the reference model but accepts one or two reports of each planted error. The interface specification (Memory protection) gives the order and the fastest pace of the control memory scrubbers, not the cycle at which one reaches a word, so the model cannot tell whether a cleanup write drops the first write-back. The test checks that its busy phase is shorter than one scrub pass, so that at most one write-back can be dropped. In its run at the minimum build through `dv/run_list.sh` each of the four errors was reported once. Two runs took 388 s and 716 s of wall time (161 s and 186 s of CPU) on the shared build machine.
- The mutant draw classifies a line as control or datapath by the names it assigns, so m01 (`port_open_q`) and m09 (`record_head_q`), which hold control state, count among the 15 datapath rows.
- `make coverage` does not instrument the maximum build (its coverage build is about 166 MB of C++), so the random test at the maximum build adds nothing to the coverage figures.
- Verilator 5.052 covergroup counts were checked only in small probes outside the regression. A covergroup in a class declared inside a module gave garbage counts there, so the testbench declares covergroups only in package classes and in a bound module, and the coverage report cannot tell a wrong count from a right one.
- The bucket match at the default build meets 3.0 ns before placement (`make synth SYNTH_TOP=cz_bucket_match SYNTH_BUILD=default`, +546.7 ps between flops, +1163.1 ps on port paths), but the per-bank copies of the RAM port registers do not survive flat synthesis. Yosys merges them (18 address flops for the 288 address bits of both lanes), so the worst path is one write-enable flop that drives 68 macro pins through one unbuffered inverter (2,184 ps). The copies stay apart only where each bank group is synthesized or laid out as its own top.
- `make synth` of the whole design at full size has not been run, because it would not finish on the build machine (see doc/implementation.rst, "Whole design at full size"). Timing figures exist only for the units listed there.
- Of the update engine, only the placement was synthesized at the maximum build (`make synth SYNTH_TOP=cz_placement SYNTH_BUILD=max`, +1115.7 ps between flops, +105.4 ps on port paths). The whole overflow array at the maximum build (about 850,000 cells) was synthesized only as its group and reduction tree.
- Of the layout tops, `cz_tree_index`, `cz_key_intake`, `cz_priority_tree`, `cz_regs`, `cz_bucket_control` and `cz_completion_writer` have passed `make pnr-check` (routed, 0 DRC, no negative slack at WC or BC). `cz_regs` and `cz_bucket_control` passed on RTL from before the scrub credit and register split changes, which were not laid out again. `cz_epoch_ctrl` has no figures after two runs (its second met setup and hold after global routing and was stopped by hand in detailed routing), and the third run of `cz_update_back` was in detailed routing when this was written. `cz_result_resolver`, `cz_bucket_bank_group`, `cz_hit_counter_bank` and `cz_overflow_group` have no routed layout (their lines below), and `cz_update_front`, `cz_placement` and `cz_descriptor_reader` have not been laid out. Detailed routing takes 8 to 14 GB a top on this machine (`cz_epoch_ctrl` reached 13.4 GB), so no more than two run beside other builds. Every layout run is listed in doc/implementation.rst, "Layout results".
- `cz_bucket_bank_group` has no routed layout after three runs (`make pnr PNR_TOP=cz_bucket_bank_group`). The first stopped in clock tree hold repair at the resizer's buffer limit (-36.8 ps on a slot RAM address pin), and the second was stopped by hand in detailed routing. The third met setup (+116.0 ps) and hold (+20.2 ps) after global routing with no overflow, and was then killed by the kernel for lack of memory at 8.8 GB, halfway through the first detailed routing pass, on the shared 23 GiB machine. It needs about 9 GB to itself for detailed routing.
- `cz_result_resolver` has no routed layout after three runs (`make pnr PNR_TOP=cz_result_resolver`). Its best figures, from the third run after global routing with no overflow, are setup +165.4 ps and hold +20.1 ps with 521 hold buffers. The first run stopped in clock tree hold repair at -463.1 ps with the RAMs placed by the macro placer, the second lost its detailed routing to the kernel's memory limit, and the third was stopped by hand at 10% of its first detailed routing pass after 17 minutes at 8.7 GB, a rate at which it would not have finished in the machine time left.
- `cz_hit_counter_bank` (one run, 256 register files in four bands of the macro array) ended in global placement when the shell that started it ended, and has not been run again. `cz_overflow_group` has no figures after two runs: the first was killed in global routing and the second ended at 50% of its first detailed routing pass (1,740 violations), both when the shells that started them ended. Its best figures are from the first run after the clock tree, setup +609.9 ps and hold +20.0 ps.
- The clock tree options do not buffer macro clock pins like flop clusters. `-macro_clustering_size 1` stops OpenROAD 26Q2 clock tree synthesis with a segmentation fault, and a size of two or a diameter limit gave a larger macro to flop skew than the defaults (doc/implementation.rst, "Constraints"). The flow keeps the default options, and the macro to flop skew of the tops with many RAMs is set by the macro array placement instead.
- The gate-level random mix has not been run. `make gate-reset` passed on the netlist of commit `751a87e` (845,997 cells, `make gate-synth` 4,604 s at 2.7 GiB; Icarus build 152 s at 6.2 GiB, run 67 s, every control output known for 200 cycles after reset from X). `make gate-test` now compiles the generated C++ at -O0 under a 12 GiB limit a process, and Verilator is expected to need about 10 GiB for the whole netlist, scaled from a build of the ring fetch alone, and so it proved: started once with 22 GiB free, Verilator held 9.0 GiB for most of 50 minutes (within its limit) and was then killed by the kernel when a coverage build and a layout run had taken the rest of the machine's memory, before any C++ was built. The RTL has changed since `751a87e` (among others the update front end's registered directory writes and the 128-entry descriptor buffer), so the reset pass covers that commit (doc/implementation.rst, "Gate-level checks").
- It is not known whether a plain and a coverage build of the same run now agree. Before this fix `r3_barriers_default_harbor` differed between them by a few cycles. The testbench threads now run at fixed steps after each falling edge (the port loop, then the completion poller, then the test, then a forked command producer), and each seeds its own random stream from the run seed, because Verilator seeds a forked thread from the thread that ran last. At the minimum build, two plain builds that start the port loop and the completion poller in opposite orders then give the same run of `r3_barriers` (seed 8808, initialization done after 32,813 cycles, end at cycle 34,163), which they did not with the fixed steps alone. With the fixed steps alone, the default run still differed between the plain build (initialization done after 32,817 cycles, end at 35,297) and the coverage build (32,807 and 35,367, the same with `+verilator+seed+1`). The coverage build was not run again after the seeding, because it did not fit in the memory of the shared build machine beside the layout runs. The plain default build now ends at cycle 35,294 (`make test-top-r3_barriers`). Every result is checked against the model either way, but a failure seen in one build may not repeat in the other.
- Hit counter saturation of the summed read is covered only by the unit bench, with banks preloaded through the RAM model, because 2^40 hits cannot be reached in simulation.
- Each unit reports one ECC event per cycle, so two errors in different RAMs of one unit in one cycle are counted once (the bucket match holds one event over).
- The result resolver's scrubber never rewrites an uncorrectable action entry, so lookups that hit that rule keep returning the fail action until the rule is modified.
- The lane push bound (`assert_lane_wait` of `cz_update_lanes_checker` and `assert_lane_grant_within_trees` of `cz_update_checker`) does not catch a fixed-priority arbiter. With the arbiter's priority held at tree 0 in a copy of the RTL (a deliberate test bug, probes `lanes_fixed_priority_min` and `lanes_fixed_priority_default` of `dv/checkers/probes.tsv`), `lane_fairness_min_otter` and `lane_fairness_default_nutmeg` passed, as `random_mix_min_birch`, `random_mix_default_amber` and `update_rate_mix_default_delta` did before. A lane queue holds two writes and refills more slowly than the lanes are granted, so the first tree seldom stays ready for two grants in a row. The longest wait was the same as on the unchanged RTL (1 grant at the minimum build against a bound of 1, 2 grants at the default build against 3), and only the tree-cycles spent ready without a push grew at the minimum build (188 against 130). A test would need a tree whose queue stays ready while another tree waits, which the engine's push rate does not give.
- Credits for lane queue entries are taken in every tree a rule is eligible for, so one full lane queue can hold back an insert that another tree could take.
- Up to eight free action entries are held outside the free list, four read ahead by the epoch controller and four in the update engine's prefetch buffer, so a count of the free list after cleanup reads lower by up to eight.
- Several assertions of the ring fetch and AXI checkers have not been shown to fire (doc/test_plan.rst, Assertion probes, which lists every probe run). In `random_mix_min_birch` the planted faults fired `assert_ar_length`, `assert_descriptors_open` of `cz_ring_read_checker`, the descriptor buffer's `assert_buffer_push` and `assert_buffer_pop`, `assert_write_bursts_pop`, the AR and R hold checks, `assert_r_code` and `assert_b_follows`. `assert_descriptors_limit` of `cz_axi_checker` checks the same limit as `assert_descriptors_open` and the reader's `assert_read_bursts_push` and `assert_read_bursts_pop` the same rules as the queue's own `cz_update_fifo_checker`, which fail first in the same cycle, and Verilator stops at the first failure, so these three were not seen. An early WLAST stopped on `assert_w_count` before `assert_w_last`. `assert_aw_form` (a write burst of 9 records), `assert_writes_limit` (a write burst queue of 16), `assert_records_push` and `assert_write_bursts_push` did not fire, because at the memory latencies of `random_mix_min_birch` (2 to 24 cycles) the record buffer and the write burst queue never fill, and no run with a long write latency was made against these faults. The probes of `assert_records_pop`, the AW, B and command hold checks, `assert_r_requested` and `assert_w_full_strobe` have not been run.
- The descriptor reader and the whole ring fetch have not been synthesized since the descriptor buffer grew from 32 to 128 entries, so their figures in doc/implementation.rst are from the 32-entry buffer (commit `42c7d94`). By the RAM wrapper's cost function the buffer moves from 13 `fakeregfile_64x64` to 13 `fakeregfile_128x64`; this was worked out from the wrapper's code, not read from a netlist.
- The ring fetch is split into two layout tops, `cz_completion_writer` (12,751 cells, laid out and passed) and `cz_descriptor_reader` (44,578 cells with the 32-entry buffer, 13 of them macros), which has not been laid out. The reader's worst port path meets its budget by only 44.8 ps at synthesis (`make synth SYNTH_TOP=cz_descriptor_reader`): it runs from RVALID through the descriptor buffer's RAM write enable to `inject_taken`, which the buffer raises in the cycle of the write. Registering that flag as the other units do would move `inject_taken` one cycle later at the ring fetch's port, so it has not been done.
- The update engine's back end still carries feedthroughs, which meet their budgets but are thin. In `cz_update_back` the placement decision enters stage 5 and reaches the shadow, overflow, directory, batch log and leaf counter writes in the same cycle (worst +69.4 ps at the minimum build from `decision_fill` to `shadow_write`, +101.0 ps at the default build from `decision_location` to `overflow_write`, `make synth SYNTH_TOP=cz_update_back`). Registering the decision would move the state writes to a sixth stage and change the leaf interlock and the counter forwarding, so it has not been done. These paths start at flops of the placement, where the SDC's input delay assumes an arrival 1.2 ns into the cycle, and they were not timed at the top level.
- The whole update engine (`make synth SYNTH_TOP=cz_update_engine`) was last synthesized at the default build before its split into three layout tops, where it missed the 550 ps feedthrough budget from `epoch_busy` to `match_write` (-135.8 ps), `match_push` (-93.6 ps) and `shadow_read` (-63.6 ps). The back end now registers `epoch_busy`, and the whole engine has not been synthesized again, nor ever at the minimum or maximum build. It is not a layout top.
- Each leaf counter equals the occupied slots of the shadow word that every command reads beside it, so the counter RAMs duplicate state. Counting the shadow word's slots at stage 3 would remove them and their forwarding.
- The SDC's port delays (1,200 ps maximum, 100 ps minimum) are assumptions, not figures from a neighbouring block.
- Synthesis merges the bucket match's key copies. In `make synth SYNTH_TOP=cz_bucket_control SYNTH_BUILD=default` the two copies of each lane's key halves come out as one set of 160 flops per half, so each key bit drives the compare of every slot of the lane. A `keep` attribute on the copy registers did not stop Yosys from merging them in a small trial.
- `fatal_free_list` needs about 16,450 modifies (230,000 cycles at the minimum build, 136 s and 254 s of wall time in two runs through `dv/run_list.sh` on the shared build machine) to reach the poisoned free-list word, because an entry freed by a cleanup goes to the back of the hand-out queue and its word is read again only for hand-out 16,640 after the push (interface specification, Action entries). The reference model gives that hand-out, and the test checks that the engine stops within the eight hand-outs before it that the read-ahead allows.
- Simulation time goes to the design model, not the testbench. In `random_mix_default_amber`, perf puts 75% of the samples in the 128 slot-RAM wrapper instances, 17% in the rest of the design and 2% in the testbench classes (1.5% at the maximum build with 3,000 live rules).
- At the maximum build a slot bank is tiled onto 20 `fakeram7_2048x39` macros, so each bank's address register drives 20 macro pins, above the 16 aimed at. The bank group meets 3.0 ns there at synthesis (`make synth SYNTH_TOP=cz_bucket_bank_group SYNTH_BUILD=max`, +913.3 ps between flops), but it has not been placed.
- Of the bound checkers that carry the formal properties, `cz_write_queue_checker`, `cz_resolver_order_checker`, `cz_ring_order_checker`, `cz_update_lanes_checker`, `cz_update_fifo_checker`, `cz_priority_tree_checker`, `cz_lookup_checker`, `cz_overflow_visibility_checker`, `cz_epoch_checker`, `cz_ring_read_checker`, `cz_descriptor_reader_checker` and the read side of `cz_axi_checker` have fired on a planted fault in simulation (doc/test_plan.rst, Assertion probes). `cz_epoch_commit_checker` (`epoch_commit_waits_for_log`) and `cz_tree_index_checker` (`tree_index_extra_cut_bit`) did not fire, and `random_mix_min_birch` passed on both faults, for reasons not traced. The probes of `cz_key_intake_checker` and `cz_bucket_drain_checker` have not been run, and `cz_result_resolver_checker` and `cz_overflow_checker` have no probe of their own.
- The ring fetch's data properties have only bounded checks, of 16 cycles from reset for the command data and 13 cycles for the completion records' place and the ring space (`make formal-open`, doc/formal.rst), which is about as long as the first command takes. k-induction with helpers on the completion side had not finished after 15 minutes, and the command side has no induction helpers for the descriptor buffer's data. Simulation checks both through `cz_ring_order_checker`.
- Exclusive ownership of slots and overflow entries, the leaf counters and the action free list holding each index once have no formal proof, not even at a small size, because each needs a model of a RAM that the proofs cut. They rest on the top-level regression.
