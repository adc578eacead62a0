# Chenzhou-ACL

Chenzhou-ACL is the ingress ACL stage of a 400GbE switch pipeline. It
classifies two packets per cycle against up to 16,384 multi-field rules held
in single-port SRAM, and returns every result exactly 24 cycles after its
lookup. Rules live in a forest of height-one decision trees whose leaves hold
buckets of rules, with a small linear overflow for rules that no tree can
take without duplication. The forest follows the decision-tree engine of
"Low Power Decision Tree-Based Flow Search Engine" (sections III and IV).
Updates arrive in batches through a command ring in host memory and become
visible at a commit, in one cycle, so traffic never stops and never sees
half a batch.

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

- Two lookups per cycle, with results in order at a fixed 24 cycles and no
  backpressure.
- IPv4 (148 key bits) and IPv6 (320 key bits) profiles. A rule carries value
  and mask on the addresses and exact fields, inclusive ranges on both ports,
  a 16-bit priority and a 64-bit action. An IPv6 rule takes an aligned slot
  pair.
- The highest priority wins across every tree and the overflow, and the
  lowest rule ID wins a tie.
- Insert, delete, modify, commit and tree-cut commands from a ring of
  128-byte descriptors, with a 16-byte completion record per command.
- Batches under epochs. Writes land in idle lookup slots of both lane copies
  while they are invisible, a commit flips the active epoch in one cycle, and
  the old epoch is cleaned up after its lookups drain.
- Placement in the least-filled eligible leaf, with overflow fallback,
  per-leaf counters and refusal of duplicate IDs.
- Re-cutting a tree in hardware through a spare tree. A re-cut command
  checks every rule of the tree against the spare's cut sets, then moves
  them into the spare within the open batch, so lookups see each rule
  exactly once in every epoch. The spare then enters service and the
  emptied tree becomes the spare.
- A 40-bit packet and a 48-bit byte hit counter per counter index, with
  read-and-clear.
- SECDED on every SRAM, with scrubbing, error counters, error injection and
  a configured fail action for lookups that meet an uncorrectable error.
- An AXI4-Lite register port, an AXI4 ring-fetch manager and one interrupt.

Four build parameters set the number of trees, the leaves per tree, the
slots per leaf and the overflow entries. The default build has 4, 512, 16
and 128, and the tests also run a minimum build (2, 64, 8, 32) and a maximum
build (8, 4,096, 32, 256). The live rule limit is 16,384 in every build.

The block holds one tree more than TREES, the spare. It has its own bucket
memories in both lane copies, a shadow visibility RAM and a leaf counter
RAM, so the bucket memories grow by 1/TREES (a quarter at the default
build, where the spare's slot banks hold 8,192 code words of 377 bits,
about 3.1 Mbit, in each lane copy).
Its area has not been measured in synthesis (Known issues).

## Documents

| document | contents |
|---|---|
| [Interface specification](doc/interface.rst) | ports, timing, commands, rings, registers, memory protection and the outcome of concurrent requests |
| [Microarchitecture](doc/microarchitecture.rst) | the units, the lookup and update pipelines and the memories |
| [Design review](doc/design_review.rst) | the failing cases found in review, their fixes and the runs that cover them |
| [Epoch protocol models](doc/epoch_model.rst) | the Murphi models and their counterexamples |
| [Test plan](doc/test_plan.rst) | coverage, cover points, directed tests, assertion probes and CI cost |
| [Formal proofs](doc/formal.rst) | the SymbiYosys proofs, their bounds and planted faults |
| [Mutation testing](doc/mutants.rst) | the one-line RTL faults and their results |
| [Implementation](doc/implementation.rst) | synthesis, layout tops, place and route and the gate-level checks |
| [Known issues](doc/known_issues.rst) | open items, each with its reason |

Software sees the block through the C header
[sw/include/cz_acl_regs.h](sw/include/cz_acl_regs.h).

## Building and testing

You run the per-landing checks with `make ci`, which starts `coverage`,
`mutants`, `formal`, `elab` and `lint` together and prints the wall time and
CPU seconds of each. `JOBS` (the number of cores by default) sets how many
builds and runs each target keeps in flight. CI calls `bash .ci/run`, which
checks the tools, installs g++, make, perl and python3 when they are missing,
and runs `make ci`. You need Verilator 5.052 with `verilator_coverage`,
slang, Yosys with `read_slang`, SymbiYosys with yices and bitwuzla, and eqy
on the PATH.

| target | what it runs |
|---|---|
| `lint` | Verilator `-Wall` and slang on the default, minimum and maximum builds, with waivers and their reasons in `lint/verilator.vlt` and inline |
| `elab` | Yosys `read_slang` of the default and minimum builds, failing on a latch, a combinational loop, or an undriven or multiply driven net (`elab-max` for the maximum build, outside CI) |
| `test` | the unit testbenches (`dv/unit/*`) and the top-level regression (`dv/tests/cases/top.list`), with assertions on |
| `test-top-<name>` | the runs of one top-level test, for example `make test-top-random_mix` |
| `coverage` | `test` with line, branch and cover point coverage (the maximum build without it), then `coverage-report`, which fails below 90% of lines or branches or on a missed cover point, with exclusions and their reasons in `dv/coverage_waivers.txt` |
| `formal` | the SymbiYosys proofs at small sizes |
| `formal-faults` | the planted faults of the proofs, each of which must make its proof fail |
| `mutants` | the 30 one-line RTL faults of `dv/mutants/mutants.tsv`, each applied to a copy of the RTL and run against its test |
| `probes` | the planted faults of `dv/checkers/probes.tsv`, each of which must stop its test on a named bound checker assertion (outside CI) |
| `model`, `model-hazards` | the Murphi models and their hazard copies (outside CI, needs the Debian package `rumur`) |
| `synth`, `synth-top`, `pnr`, `pnr-check`, `pnr-release` | synthesis, whole-design timing and place and route through OpenROAD-flow-scripts on ASAP7 (outside CI) |
| `gate-synth`, `gate-reset`, `gate-test` | the gate-level checks of the synthesized netlist (outside CI) |
| `format` | Verible formatting of the RTL |

## Repository layout

| folder | contents |
|---|---|
| `rtl/` | the design, one module per file, file list `rtl/cz_acl.f` |
| `dv/tb/` | the class-based top-level testbench, reference model and rule generator |
| `dv/unit/` | unit testbenches for the bucket match, placement, re-cut sequencer, SECDED wrapper, hit counters, ring fetch, reference model and register header |
| `dv/checkers/` | bound checker modules with the concurrent assertions, and the assertion probe table and runner |
| `dv/formal/` | SymbiYosys proof harnesses and files, and the list of planted faults |
| `dv/mutants/` | the mutant table, the script that drew it, the runner and the equivalence proofs |
| `dv/gate/` | the gate-level testbenches |
| `dv/tests/cases/` | the top-level test list with named seeds |
| `model/` | Murphi models of the epoch protocol, the update pipeline and the re-cut |
| `syn/` | synthesis and place-and-route configuration, SDC and elaboration script |
| `sw/include/` | the C register header |
| `doc/` | the documents above |

## Release 1.0

Release 1.0 is the RTL of commit `106fde9`, unchanged through commit
`a9a8241`. On that RTL every layout top passed `make pnr-check` with the
SDC of that time, whose minimum port delays were positive on both sides of
every port (Implementation, Layout results, gives the commit of each run,
whose files differ from the
release at most in the shared package `cz_acl_pkg`), the default build has
no failing path in `make synth-top`, `make gate-reset` and `make gate-test`
pass on the minimum-build netlist, and `bash .ci/run` passes. Every item of
the [Known issues](doc/known_issues.rst) as they stood at release (commit
`6092556`) was read for data corruption and hangs, and none is either: each
is a counting or reporting limit, a detected error answered with the fail
action or an engine stop as the interface specification defines, a test or
proof that reaches less than it could, or a physical figure. The items added
since, with the re-cut, have not been read in this way.

## Measured results

Every figure below was printed by the named make target on the commit given.
The simulation figures of commit `ada8c3e` come from the regression of
`bash .ci/run` on that commit (`make coverage`). Its RTL differs from the
current RTL in two places: a re-cut that ends FATAL now waits for its moves,
and the update back end keeps its own registered copy of the re-cut
sequencer's shadow flags, which gives the same values in every cycle.
Plain and coverage builds were compared log for log only on the runs that
the Test plan (Plain and coverage builds) names, and the runs added
since, the re-cut runs among them, have not been compared (Known issues).
The single-command figure of commit `bd64dd2` comes from a plain build of
the same RTL. Each test of the first table fails when its
target is missed. The Murphi row is from commit `f75b554`, whose models
predate the re-cut model, and was not taken again. What has not run on the
current RTL is listed in the Known issues, under Verification and Physical.
The targets are the requirements' figures.

| target | required | measured | commit | make target |
|---|---|---|---|---|
| lookups per cycle, every result at exactly 24 cycles while updates run | 2 | 116,083 lookups in 61,911 cycles on two lanes at 15 in 16, both lanes taken in all 54,419 cycles both offered, `acl_parser_ready` never low outside reset, 0 off 24 cycles | `ada8c3e` | `make test-top-update_rate_mix` |
| sustained update rate over 4,096 commands in batches of 1 to 256, host memory latency 1 to 6 cycles | at most 40 cycles per update | 18.83 cycles per accepted update (3,287 inserts, deletes and modifies completed OK, commits not counted), 15.11 cycles per command | `ada8c3e` | `make test-top-update_rate_mix` |
| sustained update rate as above, host memory latency 300 cycles | at most 40 cycles per update | 19.54 cycles per accepted update (3,254 completed OK), 15.52 cycles per command | `ada8c3e` | `make test-top-update_rate_mix_latency` |
| batch visibility after the batch's last lane write, latency 1 to 6 cycles | within 64 cycles | worst 42, mean 26.8 cycles over 33 batches | `ada8c3e` | `make test-top-update_rate_mix` |
| batch visibility after the batch's last lane write, latency 300 cycles | within 64 cycles | worst 39, mean 30.2 cycles over 29 batches | `ada8c3e` | `make test-top-update_rate_mix_latency` |
| batch visibility with idle cycles at adversarial phases | within 64 cycles | worst 32 cycles over 128 batches, each batch end aimed at the worst of 32 idle phases (64 of 64 aligned at the default build, 62 of 64 at the minimum) | `ada8c3e` | `make test-top-r7_adversarial_idle` |
| Table I rules placed at the top level, Table III cut fields | 16,384, no reject | 16,384 placed, 0 rejected, 29 in overflow | `ada8c3e` | `make test-top-table1_placement` |
| re-cut time under 15-in-16 lookup load (interface specification, Re-cut) | at most 48 x R + 4 x LEAVES + 1,024 cycles for R rules with scrubbing off, 80 x R + 4 x LEAVES + 1,040 with scrubbing on, while no read of the re-cut tree finds an ECC error | scrubbing off: 2,048 rules in 54,787 cycles (26.8 per rule) against 101,376 at the default build, 512 rules in 14,017 cycles against 25,856 at the minimum build. SCRUB_INTERVAL 0, both lanes idle in the same cycle: 200 rules in 16,894 cycles against 19,088 (default) and 9,674 against 17,296 (minimum). All counted from the descriptor's arrival | `ada8c3e` | `make test-top-recut_time` |
| σ 5% profiles placed in full in the placement bench | at least 95 of 100 | 100 of 100 | `ada8c3e` | `make unit-placement` |
| RTL lines hit by the regression | at least 90% | 99.9% | `110ac8b` | `make coverage` |
| RTL branches hit by the regression | at least 90% | 99.6% | `110ac8b` | `make coverage` |
| cover point bins of the test plan | every bin not waived as unreachable | 175 hit, 22 waived as unreachable with a reason | `110ac8b` | `make coverage` |
| one-line RTL faults | 30, each killed or proved equivalent, at most 2 waived | 28 killed, 1 proved equivalent (m20), 1 waived (m12), none surviving | `110ac8b` | `make mutants` |
| CI wall time | about 30 minutes (the requirements' aim), and within 100 minutes on two cores | eight cores with `JOBS=4`, beside layout runs in detailed routing: 72 min 5 s, passing, 142 top-level runs and 1 listed known failure (coverage 4,325 s, mutants 3,442 s, formal 1,113 s, elab 84 s, lint 45 s) (`110ac8b`). With `JOBS=5` beside one layout: 45 min 49 s (`ada8c3e`). Two cores: 64 min 30 s, passing, 7,710 CPU seconds (`a1e68e4`, before the re-cut) | `110ac8b`, `ada8c3e`, `a1e68e4` | `bash .ci/run` |

Further figures have no target.

| figure | measured | commit | make target |
|---|---|---|---|
| commit written to the ring with its batch, some behind full batches | worst 42 cycles from the batch's last lane push to the epoch flip over 52 batches | `ada8c3e` | `make test-top-commit_latency` |
| completion backpressure, write latency 1,200 cycles and B responses 200 cycles apart | longest stall with commands waiting 823 cycles (min) and 807 (default), measured by CMD_HEAD polls about 5 cycles apart, 8 write bursts outstanding, every completion and lookup checked | `ada8c3e` | `make test-top-completion_backpressure` |
| single-command batches, each lane idle one cycle in 16 at its own random place, host memory latency 1 to 6 cycles | 49.9 cycles per batch of one random update and its commit over 200 batches, refused updates (27) counted, worst visibility 44 cycles (design review finding R6). Four more seeds run by hand gave 50.0 to 51.2 | `bd64dd2` | `make test-top-r6_single_batches` |
| corrected-error interrupts from planted errors in consecutive hit counter words | one scrub interval apart at 256 (the reset value), 37 and 0 (one word per cycle) cycles | `ada8c3e` | `make test-top-scrub_interval` |
| random mix at the minimum build, filled past capacity | live-rule peak 852, 601 FULL rejects, 39 overflow placements (15 spilled from a full leaf) | `ada8c3e` | `make test-top-random_mix` |
| random mix at the maximum build, insert-only fill then 600 mixed commands | live-rule peak 4,161, 272.9 CPU seconds in the coverage regression | `ada8c3e` | `make test-top-random_mix` |
| Murphi models of the epoch protocol and the six-stage update pipeline | pass, 2,098,284 states in 144 s and 727,121 states in 167 s at a load average near 28, and every hazard copy gives its counterexample | `f75b554` | `make model`, `make model-hazards` |

## Place and route

Every build of the whole design is past 40,000 cells, so place and route
runs unit by unit at the minimum build (TREES 2, LEAVES 64, SLOTS 8,
OVERFLOW 32), from one config and SDC. The larger units are split into
layout tops along physical lines, and
[Implementation](doc/implementation.rst) lists them with the method and the
constraints. `make pnr-release` lays out every top in turn and
`make pnr-check` reads their reports. The target for every top is every net
routed, no router DRC violation and no negative setup or hold slack at the
WC and BC corners.

| top | result | setup slack, WC and BC | hold slack, WC and BC | make target |
|---|---|---|---|---|
| `cz_key_intake` | pass, routed with 0 DRC, commit `bd64dd2` | +1212.5 ps, +1499.7 ps | +80.7 ps, +30.7 ps | `make pnr-release`, `make pnr-check` |
| `cz_priority_tree` | pass, routed with 0 DRC, commit `bd64dd2` | +1050.5 ps, +1436.9 ps | +70.8 ps, +24.0 ps | `make pnr-release`, `make pnr-check` |
| `cz_regs` | pass, routed with 0 DRC, commit `bd64dd2` | +945.8 ps, +1358.8 ps | +48.8 ps, +17.6 ps | `make pnr-release`, `make pnr-check` |
| `cz_hit_counter_bank` | pass, routed with 0 DRC, commit `bd64dd2` | +44.9 ps, +314.4 ps | +43.1 ps, +15.7 ps | `make pnr-release`, `make pnr-check` |
| `cz_hit_counter_group` | pass, routed with 0 DRC, commit `bd64dd2` | +939.5 ps, +1344.5 ps | +132.4 ps, +49.9 ps | `make pnr-release`, `make pnr-check` |
| `cz_completion_writer` | pass, routed with 0 DRC, commit `bd64dd2` | +490.7 ps, +1163.8 ps | +32.8 ps, +13.7 ps | `make pnr-release`, `make pnr-check` |
| `cz_update_recut` | pass, routed with 0 DRC, commit `f47edd2` | +68.6 ps, +334.8 ps | +37.5 ps, +12.4 ps | `make pnr-release`, `make pnr-check` |
| `cz_tree_index` | pass, routed with 0 DRC, commit `bd64dd2` | +463.3 ps, +1097.2 ps | +82.9 ps, +10.5 ps | `make pnr-release`, `make pnr-check` |
| `cz_bucket_bank_group` | pass, routed with 0 DRC, commit `bd64dd2` | +15.4 ps, +301.4 ps | +75.3 ps, +6.7 ps | `make pnr-release`, `make pnr-check` |
| `cz_bucket_control` | pass, routed with 0 DRC, commit `bd64dd2` | +8.2 ps, +301.8 ps | +49.4 ps, +13.2 ps | `make pnr-release`, `make pnr-check` |
| `cz_epoch_ctrl` | pass, routed with 0 DRC, commit `723af8f` | +49.4 ps, +312.8 ps | +131.4 ps, +53.1 ps | `make pnr-release`, `make pnr-check` |
| `cz_result_resolver` | pass, routed with 0 DRC, commit `723af8f` | +584.0 ps, +1135.3 ps | +95.0 ps, +14.1 ps | `make pnr-release`, `make pnr-check` |
| `cz_overflow_group` | pass, routed with 0 DRC, commit `f5237fc` | +429.8 ps, +1108.5 ps | +49.4 ps, +22.2 ps | `make pnr-release`, `make pnr-check` |
| `cz_placement` | pass, routed with 0 DRC, commit `0992957` | +317.7 ps, +1023.7 ps | +51.8 ps, +14.4 ps | `make pnr-release`, `make pnr-check` |
| `cz_update_back` | pass, routed with 0 DRC, commit `f47edd2`, second attempt (the first, on commit `eb999ff`, missed WC setup by 114.4 ps on a feedthrough, fixed in the RTL) | +49.7 ps, +321.4 ps | +42.1 ps, +8.3 ps | `make pnr-release`, `make pnr-check` |
| `cz_update_front` | pass, routed with 0 DRC, commit `f5237fc`, second attempt (the first, on commit `eb999ff`, missed WC setup by 4.4 ps on the wire of a feedthrough, fixed by a pin constraint) | +19.3 ps, +307.0 ps | +80.3 ps, +34.3 ps | `make pnr-release`, `make pnr-check` |
| `cz_descriptor_reader` | pass, routed with 0 DRC, commit `f47edd2` | +80.1 ps, +936.5 ps | +64.7 ps, +12.6 ps | `make pnr-release`, `make pnr-check` |

Each row ran through `make pnr-release` on the commit it names, with the
current SDC (minimum input delay 50 ps, minimum output delay -50 ps). No
file of a top's own hierarchy, nor the SDC or the top's config settings,
has changed since the commit of its row in a way that changes the layout,
and Implementation, Layout results, gives the die, wall time and memory of
each.

The gate-level checks run on the netlist of the whole design at the minimum
build (1,175,039 cells, `make gate-synth`, commit `723af8f`). `make
gate-reset` passes (every control output known for 200 cycles after reset
from X, in Icarus), and `make gate-test` passes (the random mix with seed
2202 and 200 commands, 9,258 lookups and 211 completions checked against
the reference model, ending at cycle 38,717). The same run on the plain
RTL build of that commit ends at the same cycle with the same counts.

## Synthesis and timing

At the default build no path between flops misses 3.0 ns in the linked
whole design below. Each unit also met 3.0 ns when synthesized alone (`make
synth SYNTH_TOP=<unit> SYNTH_BUILD=default`, Implementation, Synthesis and
slow-corner timing), but those runs predate the re-cut, and the re-cut
sequencer has no figure of its own. At the maximum build only the bucket
bank group, the overflow array's two parts and the placement have been
synthesized.

| target | required | measured | make target |
|---|---|---|---|
| whole design at the default build, synthesized unit by unit, linked and timed in one run at the slow corner with an ideal clock | no path misses 3.0 ns | 2,877,674 cells (1,343 macros), worst internal path +517.3 ps, worst path through a unit port +659.0 ps, no endpoint within 100 ps, commit `723af8f` | `make synth-top` |
| the same at the minimum build | no path misses 3.0 ns | 1,146,517 cells (719 macros), worst internal path +543.4 ps, worst path through a unit port +659.0 ps, no endpoint within 100 ps, commit `723af8f` | `make synth-top SYNTH_BUILD=min` |

## Known issues

The [Known issues](doc/known_issues.rst) list holds the open items,
grouped by function, verification and physical design, each with its reason.
