Formal proofs
=============

The properties that simulation misses most easily are proved with
SymbiYosys at small sizes: ordering and fixed latency, nothing lost or
duplicated in the queues, and progress within a stated bound. Each proof is
a harness module in ``dv/formal`` (``*_formal.sv``) that instantiates one
unit, drives its inputs freely under the unit's stated contract, and checks
the property with immediate assertions of one expression each, using helper
flops for history. The same property is written as a concurrent assertion in
a bound checker under ``dv/checkers``, which runs in Verilator in every
top-level test.

Running the proofs
------------------

``make formal`` runs every ``dv/formal/*.sby`` file and fails unless every
task ends in PASS. A failed, undecided or timed-out proof fails the target.
``make formal-<name>`` runs one proof, for example
``make formal-cz_lookup_latency``. The proofs need ``sby``, Yosys with
``read_slang`` and the ``yices`` solver, and the free list proof also needs
``bitwuzla``. Each proof stops after 600 seconds and then counts as failed,
except the lookup result proofs and their reach run, which stop after 1,800
seconds, and the leaf counter proofs, the walk proof and their reach runs,
which stop after 900 seconds.

Run it as ``make -j2 formal`` to run two proofs at a time. The table gives
the time of each proof on the shared 8-core build machine, at the load
average given. The load inflated these wall times, and the proofs have not
been timed on a quiet machine. The first thirteen rows are from one run of
``make -j2 formal``, which passed every proof it then held in 805
seconds of wall time and 432 seconds of CPU time. The other rows are from
``make formal-<name>``, with one figure for each run. The re-cut proofs
(Re-cut proofs) have not been timed on their own.

=======================  ===================  ================  ==========
proof                    wall time (s)        CPU time (s)      load
=======================  ===================  ================  ==========
cz_bucket_drain          160                  \-                22 to 35
cz_epoch_commit          109                  \-                22 to 35
cz_epoch_drain           14                   \-                22 to 35
cz_lookup_front          70                   \-                22 to 35
cz_lookup_latency        227                  \-                22 to 35
cz_overflow              111                  \-                22 to 35
cz_priority_tree         35                   \-                22 to 35
cz_result_resolver       10                   \-                22 to 35
cz_ring_read             269                  \-                22 to 35
cz_ring_write            371                  \-                22 to 35
cz_update_fifo           56                   \-                22 to 35
cz_update_lanes          47                   \-                22 to 35
cz_write_queue           2                    \-                22 to 35
cz_lookup_result         528, 338             307, 264          19 to 25
cz_lookup_reach          126, 110             84, 79            19 to 25
cz_free_list             46, 69               33, 21            25, 28
cz_free_list_drop        166                  34                28
cz_commit_alone          1                    1                 7
cz_leaf_count            245, 471, 149        142, 180, 119     25, \-, 15
cz_leaf_count_reach      307, 287             192, 193          25, \-
=======================  ===================  ================  ==========

The lookup result proof and its reach run ran side by side, and no process
used more than 1.1 GB in the engine comparison under Lookup result proof.
The second pair of leaf counter runs ran one after the other beside a
top-level build, and the third run of the proof beside a top-level build.
The longest tasks of the ring proofs were ``read_order`` (266 s of wall
time and 70 s of CPU time) and ``write_order`` (368 s and 155 s). With
``yices`` the induction step of ``cz_free_list`` took from 4 minutes to more
than the 600-second limit, so that proof uses ``bitwuzla``.

``cz_epoch_flip`` came after all of these. ``make formal-cz_epoch_flip``
passed in 3 s of wall time and 5 s of CPU time, run while the machine was
shared with other builds. ``make formal-cz_priority_tree`` and ``make
formal-cz_result_resolver``, run again after their reference winner changed
(see Proofs), passed in 1 s and 2 s of wall time. The resolver proof passed
again in 3 s of wall time once it took the trees in service, run beside
four other proofs.

``make formal-faults`` plants each fault of ``dv/formal/faults.list`` in a
copy of the RTL under the build folder and checks that its proof fails. It
never touches ``rtl/``. ``make formal-open`` runs the proofs in
``dv/formal/open``, which have not closed (see Not proved).

Abstractions
------------

Proofs that contain a RAM cut ``cz_ecc_ram``, ``cz_ecc_ram_1r1w``,
``cz_ram_1p`` and ``cz_ram_1r1w`` to free outputs (the Yosys ``cutpoint``
pass on modules read as black boxes), so read data, ``read_valid``, the ECC
flags and ``inject_taken`` take any value in every cycle. The lookup latency
proof also cuts the units that are off the lookup path (update engine, ring
fetch, register block, AXI4-Lite front end, hit counters, epoch controller)
and ``cz_bucket_compare``. Every
behaviour of the real design is a behaviour of the cut design, so a safety
property proved on the cut design holds on the real one. The converse does
not hold, so a property that depends on RAM contents cannot be proved this
way, and none of the proofs below does, except the two that follow.

The leaf counter proof and the free list proof depend on RAM contents, so
they keep every RAM as a memory and read the words by hierarchical
reference. They run at sizes small enough for that. The update engine, its
parts, the epoch controller and the free list take the sizes that the
specification fixes as parameters, which default to the specification's
values and which only these proofs lower:

=================  ====================================  =======  =========
parameter          size                                  shipped  proof
=================  ====================================  =======  =========
``RULE_COUNT``     live rules before an insert is FULL   16,384   2
``RULE_ID_COUNT``  rule directory words                  32,768   2
``BATCH_LIMIT``    counted commands in a batch, batch    256      2
                   log words
``ACTION_DEPTH``   action entries on the free list       16,640   4 and 6
=================  ====================================  =======  =========

The leaf counter proof drives only the command fields that reach placement:
the opcode (any value from 0 to 7, so unknown opcodes too), the profile, a
rule ID of 0 or 1, key bits 1 and 0 of value and mask, and for a tree-cut the
tree, a count from 0 to 3 and a first position of 0 or 1, with the reserved
flag free. Priority, action, counter index and the other key bits are zero,
and no descriptor arrives uncorrectable. Priority, action and counter index
do not reach the shadow words, the leaf counters or the directory, and the
key bits reach them only through eligibility and the leaf address. A cut at bit 0 or 1 makes a tree eligible
at either leaf or not eligible, but cuts on port bits (ranges that cross a
cut bit) are not covered. The lane queue flags (``match_push_full``,
``resolver_push_full`` and ``queues_empty``) and ``completion_ready`` are
free in every cycle, and no error is injected. The harness keeps the
overflow visibility bits as ``cz_overflow_array`` does.

Scrubbing is off in the leaf counter proof (``scrub_enable`` is tied low).
With no error injected, a scrub read finds nothing to correct and writes
nothing back, so scrubbing changes only the cycles in which the RAM ports
are free. The directory and the epoch controller scrub only while the
engine is idle, and the counter scrub only in cycles without a command or
release read of the counters. With scrubbing free and the same script,
``abc bmc3`` checked cycles 0 to 32 in 309 seconds of solver time, about
100 of them for cycle 32 alone, because every scrub read of a word written
by a command must be shown to find no error. The whole proof with
scrubbing off takes 142 seconds of CPU time, so scrubbing stays off to keep
``make formal`` short, and scrubbing with traffic is checked in simulation
only.

The free list proof takes ``cz_epoch_free_list`` with its SECDED list RAM.
The harness writes each list position's own index before ``fill`` rises, as
the epoch controller's sweep does, and injects no error.
``cz_free_list_drop`` runs the same harness with ``DROP_READS`` set, so that
any list read can arrive uncorrectable (a free input raises
``ram_read_uncorrectable`` in the cycle the read data arrives). The harness
marks the entry of each such read as dropped. The property then becomes the
count rule of the interface specification (Action entries): a dropped entry
is nowhere in the list, the reads in flight, the prefetch buffer or the
engine, so it is never handed out, and every other entry is there exactly
once. The engine stop that follows a drop is outside the unit and not part
of the proof, so pops and returns go on after it. The RAM words stay clean,
because the flag is raised beside the RAM rather than by a flipped code
word. In simulation ``assert_listed_count`` of ``cz_free_list_checker``
counts the drops and checks the same count, but it cannot tell which entry
was dropped, because the word was read uncorrectable.

The drain proof also frees the epoch controller's initialization sweep
counter (the Yosys ``abstract -state`` pass), so the sweep can end in any
cycle instead of after 16,640 cycles. This too only adds behaviours. The
proof then closes by k-induction with helper assertions: the controller's
drain counter equals ``DRAIN_CYCLES`` in the cycle of ``commit_done``,
counts down by one per cycle after it, and is nonzero only while the
cleanup is active. An overflow write comes only with the counter at zero,
and the cleanup holds a batch log record or a pending log read only while
it is active. The harness reads these signals by hierarchical reference,
and the helpers are proved along with the property.

The two ring fetch proofs, ``cz_ring_read`` and ``cz_ring_write``, share one
harness. It fixes the high address bits of both ring bases, so the address
adders fold to constants above bit 11. A base can still sit at any aligned
offset in its page, so every page and ring end case remains. The harness
follows one ring slot and one completion, chosen freely, the way the queue
proofs follow one entry. Ring indices are compared as 16-bit distances, so
states on both sides of the index wrap at 65,535 are covered. The request
form proofs keep the descriptor buffer RAM. The read limits, read order,
write limits and write order proofs cut the raw RAM (``cz_ram_1r1w``) but
keep the SECDED wrapper's two-cycle read pipeline, so the descriptor
buffer's counts stay exact and only its data is free. These four close by
k-induction with helper assertions, which the harness proves along with the
property and which read the unit's state by hierarchical reference:

* read side: the unit's count of requested descriptors equals the harness's
  count by the interface rule, its beat counter equals the harness's beat
  phase, the beats it expects equal the beats accepted and not returned plus
  those of a waiting request, a waiting request starts at the fetch index
  less its descriptors, CMD_HEAD, the load index, the fetch index and
  CMD_TAIL lie in that order, and the fetch index leads the load index by
  the descriptors requested and buffered
* descriptor buffer: the reads in flight match the RAM's read pipeline, a
  flush discards at most the read in its last stage, and the head queue and
  the reads in flight never exceed the entries held
* write side: the unit's burst queue, burst lengths and drain flag match the
  harness's count of open bursts and its queue of burst lengths, the burst
  in flight has the address and length of its AW, its beats left match the
  harness's beat count, and the record buffer holds exactly the records
  taken and not yet written before the first write error.

Every harness starts in reset and lets ``rst_n`` fall again at any later
cycle. The assumptions are the contracts of the units' neighbours:

* a pusher never pushes into a full queue, and a reader never pops an empty
  one
* rule IDs are unique, so two valid candidates never share one
* the update engine pushes lane writes only after initialization, and holds
  ``commit_request`` until ``commit_done``
* for the lane write bound, each lane has at least one cycle without a
  lookup at stage 3 in every aligned window of 16 cycles, at any phase
* cut sets fit the build and the profile, as the engine enforces
* the update engine pushes a lane or action write only into a queue whose
  count shows room, and consumes a free index only when one is held (its
  issue credits, which ``cz_update_lanes_checker`` asserts in simulation)
* for the ring fetch, the host moves CMD_TAIL only forward and never more
  than one ring ahead of CMD_HEAD, moves CPL_HEAD only forward and never
  past CPL_TAIL, and keeps the ring bases and sizes fixed (the register block
  ignores writes to them while the ring is enabled). The bases lie at any
  aligned offset in one 4 KB page, and the ring sizes take any value from 1
  to 15. The host rewrites the followed slot only while no waiting index
  maps to it. ``init_done`` stays set once it rises, and the engine holds a
  completion with its data until it is taken
* the memory fabric follows the AXI4 rules, with read data only for a beat
  of an accepted burst, a write response only after the burst's AW and last
  W beat, every response held until taken, and any response code. RLAST is
  left free, because the unit uses it only to choose the address that
  BUS_ERROR_ADDR reports, which no ring fetch proof checks
* a bypass lookup reaches the resolver with no candidate and no error, and
  the miss and fail actions do not change during the proof
* the engine pops a free action entry only while one is offered, and the
  cleanup returns only entries that the engine holds, each once, and only
  after the list has taken the sweep.

Lookup result proof
~~~~~~~~~~~~~~~~~~~

The lookup result proof (``cz_lookup_result``) keeps the RAMs. Its harness
connects key intake, tree index, one bucket match per tree, the overflow
array, one result resolver per lane and ``cz_write_encode`` the way
``cz_acl_top`` does. It drives the lane writes, the overflow writes and the
action writes through that write path, with SECDED encoding, and it drives
the epoch parity and free lookups on both lanes. The build has one tree of
2 leaves with 4 slots, 4 overflow entries in two groups of two, and an
action table of 2 entries. One task checks the results of both lanes
(``CHECK_LANES`` of the harness selects them). The units take these sizes
through their parameters (``GROUP_ENTRIES`` of ``cz_overflow_array`` and
``ACTION_DEPTH`` of ``cz_result_resolver``). Only ``cz_acl_top`` checks the
specification's ranges, so the units build below them.

Keys and rule words are free at five bit positions of each key half (bits 0,
64, 80, 96 and 112 of the half), and every other key, value and mask bit is
zero. In half 0 these are the lowest bits of the IPv4 source address, both
ports, the protocol and the TCP flags, and IPv6 source address bits. In half
1 they are IPv6 destination address bits and the lowest bits of both IPv6
ports, so a port bound is one bit wide. Priorities, rule IDs and action
values take 2 bits each, so ties in priority and in rule ID occur, and a
rule names one of the two action entries.

The script maps every memory to registers (``memory_map``) and starts every
register that has no reset at zero (``setundef -zero -init``), so that the
zero bits of the stored words fold to constants. This removes the arbitrary
power-up contents of the RAMs, the write queues and the data registers. The
proof relies on the design never reading such a register before writing it:
the initialization sweep writes every RAM word before the first lookup that
reads the tables, and the other registers are loaded with their valid bits.
The proof does not check this.

The harness keeps its own shadow of what was written: the words of every
slot and overflow entry at their free bits, both visibility planes, and the
action values. When a lookup is presented, it computes the best rule of the
lookup's parity from the shadow, with its own match functions (value and mask
on the compared fields, low and high bounds on the ports, an IPv6 rule on an
aligned pair with both halves visible, highest priority first and the lowest
rule ID on a tie). Exactly 24 cycles later it asserts that the result has
that hit flag, rule ID and action and no error flag. A lookup presented
before initialization ends must miss. The action is not compared when two
matching rules share the winner's priority and rule ID but name different
actions, which unique rule IDs in an epoch exclude.

The assumptions are the write contract of the update engine and the epoch
controller:

* writes come only out of reset and after initialization, go only into
  queues with room, stay inside the build, and a pair write starts at an
  even slot or entry
* a commit flips the parity only when every lane and action queue is empty
  and the previous commit's ``DRAIN_CYCLES`` are over, and no write goes
  with it
* while a parity is live (active, or left by a commit fewer than
  ``DRAIN_CYCLES`` cycles ago), no write changes its visibility bits,
  rewrites a word visible in it, or rewrites an action that such a word
  names
* the cut configuration, MISS_ACTION and FAIL_ACTION hold their values after
  reset, and no error is injected.

The parity out of reset is free, so that both parities are covered at the
same depth. Scrubbing, its ticks and ``rst_n`` after the first cycle are
free.

The proof is bounded. It checks every result due in the first 32 cycles,
steps 0 to 31 (``abc bmc3``, mode ``bmc``, depth 32). Before the first
commit nothing is visible in the active parity, so every result is a miss
until a lookup presented after a commit comes out. A hit on an overflow
entry written in step 4 can come out in step 30, and the shortest way to a
lookup that sees a lane write takes 7 cycles:

========  ===============================================================
step      event
========  ===============================================================
0         reset
1 and 2   initialization sweep of both leaves and both action entries
3         the sweeps end
4         ``top_all_init_done`` (the bucket match registers its lanes' flags), the
          first lane write, overflow write or action write
5         the lane write and the action write leave their queues
6         commit, with every queue empty
7         lookup presented in the new parity
31        its result
========  ===============================================================

With 4 action entries the action table sweep ended last, in step 4, and
moved every later event one step, so the first such result came in step 32.
The harness therefore runs with 2 action entries, which leaves every case of
the action path in place (a rule names either entry, and an action can be
rewritten while the other one is in use).

The reach run ``cz_lookup_reach`` (mode ``cover``, same harness, depth 32,
``smtbmc yices``) shows that the proof reaches the cases it is meant to
include. For each parity, a result checked in step 31 is the hit of a
lookup presented after a commit, while all four slots of its leaf and at
least one overflow entry are visible in its parity, and a matching tree
rule and a matching overflow rule with different rule IDs share the
winner's priority, so the resolver decides between them by rule ID. No
earlier step reaches it. Note that only one lane write fits ahead of that
commit, so at most two slots of the full leaf hold written words. The
others hold the zero word of the initialization sweep, an IPv4 rule of
priority 0, rule ID 0 and action entry 0 with zero bounds, made visible by
a visibility write. A leaf of four written words needs a second lane
write. A cover run to depth 33 on a copy of the harness, whose cover
condition also required every slot of the full leaf to have been written,
reached it first in step 32 in both parities. That step is the depth-33
proof in ``dv/formal/open/cz_lookup_result_deep.sby`` (see Not proved).

The engines were compared on this proof at depth 32 with lane 0 checked
alone (``CHECK_LANES`` 1), by running copies of the sby file with the
engine line changed on the shared machine (load average 20 to 35 on 8
cores). The table gives how far each engine got. Step 31, the first in
which a lane write can be seen, took most of the time of every engine that
reached it.

====================  ==================================================
engine                result
====================  ==================================================
``abc bmc3``          pass, step 31 in 176 s, 204 s of CPU time in all
                      (lane 1 alone 202 s, both lanes in one task 316 s)
``smtbmc yices``      steps 0 to 30 in 105 s, step 31 undecided after 5
                      minutes, stopped (the same with only the hit and
                      rule ID asserted)
``smtbmc bitwuzla``   step 16 after 5 minutes, stopped
``smtbmc boolector``  step 8 after 80 s, stopped
``btor btormc``       bound 13 after 2.5 minutes, stopped
====================  ==================================================

Both lanes in one task cost less CPU time than a task per lane, so the
proof runs as one task. An earlier run with yices, 2 trees and the old
action table size had not decided its first step with a possible hit after
17 minutes of solver CPU time, which is why the proof has one tree.

``cz_lookup_result_checker`` states the same property at full size in every
top-level test. It is bound to ``cz_acl_top``, keeps its own shadow of every
lane write, overflow write and action write as it is pushed, computes the
best visible rule of each lookup's parity by brute force over the addressed
leaf of every tree and the whole overflow, and asserts
(``assert_best_rule``) that each result has that hit flag, rule ID and
action, with MISS_ACTION as sampled 20 cycles after the lookup. A result
with the error flag set is not compared, because the fail action replaces
it, and the checker prints per lane how many results it compared and how
many it left. With the RTL unchanged, ``random_mix_min_birch`` (61,979
results compared), ``random_mix_default_amber`` (51,129),
``r3_barriers_default_harbor`` (3,340), ``uncorrectable_winner_default_raven``
(1,978 compared and 979 with the error flag left),
``completion_backpressure_min_puffin`` and ``cut_positions_unused_min_saffron``
passed with it bound. The maximum build was not run with it.

Leaf counter proof
~~~~~~~~~~~~~~~~~~

The leaf counter proof (``cz_leaf_count``) checks that each leaf counter
equals its valid slots and agrees with the rule directory. Its harness
(``cz_leaf_count_formal``) connects ``cz_update_engine`` and
``cz_epoch_ctrl`` with every RAM kept: the rule directory, the leaf
counters, the shadow words, the batch log and the free list. The build has 2 trees of 2 leaves with 2 slots, 2 overflow entries, 2
rule IDs, ``RULE_COUNT`` 2, ``BATCH_LIMIT`` 2 and ``ACTION_DEPTH`` 4, so one
IPv6 rule fills a leaf. The harness reads the RAM words by hierarchical
reference and asserts the following in every cycle in which the engine is
idle (``engine_idle``), the epoch controller is idle and not busy, and no
leaf counter read or write, release or directory write is still in flight:

* each leaf counter equals the slots set in either plane of its shadow
  word
* the present directory entries cover exactly the slots, and the overflow
  entries, whose bit is set in the plane being built (parity of the active
  epoch plus one), each once
* outside a batch (``batch_open`` clear) the two planes of every shadow
  word and of every overflow entry are equal.

Commands arrive in any order: inserts, deletes, modifies, tree-cuts,
commits, unknown opcodes and commands with the reserved flag. Spills to the
overflow and every reject (FULL, DUPLICATE_ID, NOT_FOUND, BATCH_FULL,
TREE_NOT_EMPTY, BAD_COMMAND) are therefore included.

The proof is bounded. ``abc bmc3`` checks every cycle from reset through
cycle 35 (depth 36). The reach run ``cz_leaf_count_reach`` (mode ``cover``,
``smtbmc yices``, same harness and depth) shows what that depth reaches:

===========================================================  ====
case                                                         step
===========================================================  ====
a full leaf, with the properties checked                     19
a rule in the overflow, with the properties checked          33
``commit_done`` for a batch that holds a full leaf and a     35
rule in the overflow
===========================================================  ====

Like the lookup result proof, both runs map the memories to registers and
start every register without a reset at zero (``setundef -zero -init``),
which lets the constant fields of the command payloads fold away. The
initialization sweeps write every RAM word before the engine takes its first
command, so the start value of the RAM words does not matter. For the other
registers the proof relies on the design loading each one before it reads
it, which the proof does not check. With every such register free at the
start instead, ``abc bmc3`` found no counterexample in cycles 0 to 34 but did not
finish cycle 35 within the 900-second limit (590 s of CPU time, load
average about 25 on 8 cores).

Proofs
------

All sizes are the minimum build (TREES 2, LEAVES 64, SLOTS 8, OVERFLOW 32)
unless the table says otherwise. "pdr" is ``abc pdr`` and "k-induction" is
``smtbmc yices`` in prove mode, both unbounded. The checker column names the
bound checker that carries the concurrent form.

The priority tree and result resolver proofs, and their checkers
``cz_priority_tree_checker`` and ``cz_resolver_order_checker``, compute the
reference winner in the harness. Each candidate is ranked by its valid bit,
then its priority, then its inverted rule ID, and the highest rank wins,
with the trees and the overflow ranked alike. They do not call
``candidate_wins`` of ``cz_acl_pkg``, which the RTL uses, so a wrong order
in that function fails them (planted fault ``priority_tie_to_higher_id``).

.. list-table::
   :header-rows: 1

   * - property
     - unit
     - size
     - engine
     - proof kind
     - result
     - checker
   * - one result per lookup, exactly 24 cycles later, with its own tag, on
       both lanes
     - ``cz_acl_top`` with the cuts above
     - minimum build
     - pdr
     - unbounded
     - pass
     - ``cz_lookup_checker``
   * - FIFO order, nothing lost or duplicated, ``empty`` exact, ``full`` only
       when holding an entry
     - ``cz_write_queue``
     - 4-bit entries
     - pdr
     - unbounded
     - pass
     - ``cz_write_queue_checker``
   * - FIFO order, nothing lost or duplicated, ``count``, ``empty`` and
       ``full`` exact
     - ``cz_update_fifo``
     - 4-bit entries, depth 2, 4 and 8
     - pdr
     - unbounded
     - pass
     - ``cz_update_fifo_checker``
   * - best candidate out (highest priority, lowest rule ID on a tie), error
       flags ORed, exactly ``LATENCY`` cycles
     - ``cz_priority_tree``
     - 8 inputs with latency 6, 3 inputs with latency 2
     - k-induction
     - depth 8 and 4
     - pass
     - ``cz_priority_tree_checker``
   * - key intake registers a lane input while ready, with the epoch parity
       and the bypass flag, and clears the bits outside the profile in the
       next cycle, tree index gathers the cut bits in one cycle, lookups
       carried unchanged
     - ``cz_key_intake`` and ``cz_tree_index``
     - TREES 2, LEAVES 64
     - k-induction
     - depth 4
     - pass
     - ``cz_key_intake_checker``, ``cz_tree_index_checker``
   * - winner is the best candidate of the trees in service in the
       lookup's epoch parity and the overflow, their bucket errors kept, no
       error flag on a lookup with neither a candidate nor such an error,
       bypass lookups miss, miss and fail actions substituted, one counter
       request per error-free hit at stage 20, result at stage 24 with its
       tag. The trees in service of each parity are a free input
     - ``cz_result_resolver``
     - TREES 2
     - k-induction
     - depth 24
     - pass
     - ``cz_resolver_order_checker``, ``cz_result_resolver_checker``
   * - a result is the highest-priority rule visible in the lookup's epoch
       parity (lowest rule ID on a tie): hit, rule ID and action, no error
       flag, on both lanes and in both parities, with the tables written
       through the lane write path
     - key intake to result resolver (``cz_lookup_result``), RAMs kept
     - TREES 1, LEAVES 2, SLOTS 4, OVERFLOW 4, 2 action entries
     - abc bmc3
     - bounded, depth 32
     - pass
     - ``cz_lookup_result_checker``
   * - each leaf counter equals the slots set in either plane, the
       directory covers exactly the slots and overflow entries of the plane
       being built, and outside a batch both planes are equal, in every
       cycle with nothing in flight
     - ``cz_update_engine`` and ``cz_epoch_ctrl`` (``cz_leaf_count``), RAMs
       kept, scrubbing off
     - TREES 2, LEAVES 2, SLOTS 2, OVERFLOW 2, 2 rule IDs, ``BATCH_LIMIT`` 2
     - ``abc bmc3``
     - bounded, depth 36
     - pass
     - ``cz_leaf_count_checker``
   * - lane writes all land within 64 cycles of the last push, and
       ``push_full`` never stays set for 32 cycles
     - ``cz_bucket_match``
     - LEAVES 64, SLOTS 8
     - pdr
     - unbounded
     - pass
     - ``cz_bucket_drain_checker``
   * - an entry's visibility bits change only by a write to it (both bits of
       a pair write), a candidate exactly 10 cycles after each lookup, none
       for a bypass lookup
     - ``cz_overflow_array``
     - OVERFLOW 32
     - k-induction
     - depth 12
     - pass
     - ``cz_overflow_visibility_checker``, ``cz_overflow_checker``
   * - the epoch steps by one exactly in the cycle ``commit_done`` is set,
       and never otherwise
     - ``cz_epoch_ctrl``
     - minimum build
     - k-induction
     - depth 4
     - pass
     - ``cz_epoch_checker``
   * - a commit request that meets ``queues_empty`` and ``idle`` with the
       engine running (``fatal`` clear) gets ``commit_done`` in the next cycle
     - ``cz_epoch_ctrl``
     - minimum build
     - k-induction
     - depth 8
     - pass
     - ``cz_epoch_commit_checker``
   * - a first and a second ``commit_done`` are reached, and from reset
       the epoch steps by one with ``commit_done`` and a commit request that
       meets empty queues and an idle controller is done in the next cycle
     - ``cz_epoch_ctrl``, sweep freed (``cz_epoch_flip``)
     - minimum build
     - ``smtbmc yices``, cover and bmc
     - bounded, depth 40 (second commit at step 24)
     - pass
     - ``cz_epoch_checker``, ``cz_epoch_commit_checker``
   * - no cleanup lane write, overflow write or free-list return in the
       cycle of ``commit_done`` or in the ``DRAIN_CYCLES`` - 1 cycles after
       it
     - ``cz_epoch_ctrl``, sweep freed
     - minimum build
     - k-induction
     - depth 4
     - pass
     - ``cz_epoch_checker``
   * - each tree's lane writes leave in push order, each once, and the
       action writes likewise, lane and action counts are exact, one tree
       is pushed at a time, never into a full bucket lane queue or during
       cleanup, and a ready tree is pushed within ``TREES`` cycles
     - ``cz_update_lanes``
     - TREES 2 and 4
     - pdr
     - unbounded
     - pass
     - ``cz_update_lanes_checker``
   * - a commit request never meets a command in the write stage
       (``commit_request`` and ``write_valid`` are never high together
       after reset), with every input of the unit free
     - ``cz_update_issue``
     - TREES 2, SLOTS 8
     - k-induction
     - depth 8
     - pass
     - ``cz_update_checker``
   * - every action entry is exactly once in the free list (its list RAM
       from the head, the two reads in flight and the prefetch buffer) or
       held by the engine, and the offered entry is a valid index
     - ``cz_epoch_free_list`` with its SECDED list RAM
     - ``ACTION_DEPTH`` 6
     - k-induction with ``smtbmc bitwuzla``
     - depth 4
     - pass
     - ``cz_free_list_checker``
   * - as above, with any list read arriving uncorrectable: a dropped entry
       is nowhere and never handed out, every other entry is there exactly
       once
     - ``cz_epoch_free_list`` with its SECDED list RAM (``cz_free_list_drop``)
     - ``ACTION_DEPTH`` 6
     - k-induction with ``smtbmc bitwuzla``
     - depth 4
     - pass
     - ``cz_free_list_checker`` (the count only)
   * - read requests are INCR bursts of 1 to 4 whole descriptors, aligned,
       at or above the command ring base, inside one 4 KB page and held until
       accepted
     - ``cz_ring_fetch`` (``cz_ring_read``, task ``read``)
     - the unit has no build parameters
     - pdr
     - unbounded
     - pass
     - ``cz_axi_checker``
   * - read bursts end inside the command ring and read only slots between
       CMD_HEAD and CMD_TAIL, and no more than 32 descriptors are requested
       and not yet received, each counted from the cycle its burst's ARVALID
       rises until its own last beat
     - ``cz_ring_fetch`` (``cz_ring_read``, task ``read_limits``), raw RAM
       cut
     - ring sizes 2 to 32,768 descriptors
     - k-induction
     - depth 2
     - pass
     - ``cz_axi_checker``, ``cz_ring_read_checker``
   * - commands reach the engine in ring order, each once, and are offered
       only while CMD_TAIL differs from CMD_HEAD
     - ``cz_ring_fetch`` (``cz_ring_read``, task ``read_order``), raw RAM
       cut
     - ring sizes 2 to 32,768 descriptors
     - k-induction
     - depth 2
     - pass
     - ``cz_descriptor_reader_checker``, ``cz_ring_order_checker``
   * - write requests are INCR bursts of 1 to 8 records, aligned, at or above
       the completion ring base, inside one 4 KB page and held until
       accepted, and each write burst's beats follow its own AW, with WLAST
       on exactly the last beat and full strobes
     - ``cz_ring_fetch`` (``cz_ring_write``, task ``write``)
     - the unit has no build parameters
     - pdr
     - unbounded
     - pass
     - ``cz_axi_checker``
   * - write bursts end inside the completion ring, no more than 8 are
       outstanding, and CPL_TAIL moves only by the records of bursts answered
       OKAY, never for a burst still open after a write error
     - ``cz_ring_fetch`` (``cz_ring_write``, task ``write_limits``), raw RAM
       cut
     - ring sizes 2 to 32,768 records
     - k-induction
     - depth 1
     - pass
     - ``cz_axi_checker``, ``cz_ring_order_checker``
   * - the block holds no more than 16 records before the first write error,
       and a W beat's data and WLAST are held until WREADY
     - ``cz_ring_fetch`` (``cz_ring_write``, task ``write_order``), raw RAM
       cut
     - ring sizes 2 to 32,768 records
     - k-induction
     - depth 1
     - pass
     - ``cz_ring_order_checker``, ``cz_axi_checker``

The lane write bound follows from the idle rule. From any cycle the next
idle cycle of a lane is at most 31 cycles away (idle first in one window and
last in the next), and a lane retires its queue head in its first idle cycle
after initialization, ahead of the scrubber.

Re-cut proofs
~~~~~~~~~~~~~

The re-cut added two proofs, and the leaf counter and lane proofs were
sized for TREES + 1 physical trees.

.. list-table::
   :header-rows: 1

   * - proof
     - property
     - unit and size
     - engine
     - proof kind
   * - ``cz_epoch_walk_order``
     - the cleanup walk takes every leaf of the re-cut tree and of the new
       home exactly once and in order, and the pending flag clears only in
       the cycle after the walk ends
     - ``cz_epoch_ctrl`` with its RAMs, TREES 2, LEAVES 4
     - k-induction
     - unbounded at that size (depth 6)
   * - ``cz_epoch_walk_gap``
     - at most 16 cycles between walk steps once the drain is over and no
       lane queue is full
     - as above
     - k-induction
     - unbounded at that size (depth 20)
   * - ``cz_epoch_walk_reach``
     - a complete walk and a merged step are reached
     - as above
     - cover
     - reached by step 30 (depth 40)
   * - ``cz_leaf_count_spare``
     - each leaf counter of every physical tree equals its slots set in
       either plane through moves, check moves, the spare's counter clear
       and the swap, with the engine side modelled in the harness
     - ``cz_placement``, TREES 2, LEAVES 2, SLOTS 2, OVERFLOW 2, scrubbing
       off
     - bmc
     - bounded, 25 cycles
   * - ``cz_leaf_count_spare_reach``
     - a move refused by a full spare leaf, a cleared spare that held rules
       and an insert into the old spare after a swap are reached
     - as above
     - cover
     - reached at steps 11 to 17 (depth 25)

``cz_leaf_count`` on the whole engine assumes that no re-cut command
arrives, because its harness does not model the lane words that a re-cut
reads (Known issues). The concurrent forms of the walk properties are in
``cz_epoch_cleanup_checker``, and those of the spare's counter rules in
``cz_placement_checker`` and ``cz_leaf_count_checker``.

Planted faults
--------------

Each proof except the re-cut proofs ``cz_epoch_walk`` and
``cz_leaf_count_spare``, which have no planted fault yet (Known issues), was
shown to fail. The faults below are deliberate test bugs.
``make formal-faults`` applies each one to a copy of the RTL under the build
folder, runs the proof on the copy with a 600-second limit (its own limit
where that is longer), and prints the assertion that
failed. The fault in the lookup latency proof is searched
with a bounded run of 30 cycles from reset (``smtbmc``) instead, because
``abc pdr`` took close to the limit to find it, and the drain fault with a
bounded run of 32 cycles and the two ring read faults with runs of 16 and
20 cycles, so that they fail with a trace from reset. The free list fault is
searched with a bounded run of 16 cycles, like the dropped-read fault, and
the commit barrier fault with one of 12 cycles. These bounded runs
leave out the induction helpers, so the property itself must fail. A fault counts as caught
only when the proof ends in FAIL with a counterexample. A proof that ends
in UNKNOWN, where only the induction step fails and the base case finds no
trace from reset, is undecided and counts as not caught.

The two epoch faults are searched with ``cz_epoch_flip`` instead of
``cz_epoch_commit``. With the initialization sweep in place no commit can
happen within any depth that a bounded run reaches, so ``cz_epoch_commit``
could only leave them undecided. ``cz_epoch_flip`` runs the same harness
with the sweep counter freed, as the drain proof does, and asserts both
commit properties (the epoch steps by one with ``commit_done``, and a
commit request that meets empty queues and an idle controller gets
``commit_done`` in the next cycle) in a bounded run of 40 cycles from
reset. Its ``reach`` task covers a first and a second ``commit_done``,
which shows that commits are reachable under the harness's assumptions.
Freeing the sweep only adds behaviours, but it also means that each fault's
trace reaches its commit with the sweep ended after a few cycles instead of
16,640.

.. list-table::
   :header-rows: 1

   * - fault
     - unit
     - change
     - failed assertion
   * - ``write_queue_tail_fixed``
     - ``cz_write_queue``
     - the tail always equals the head
     - the followed entry is the head when it is popped
   * - ``update_fifo_head_from_tail``
     - ``cz_update_fifo``
     - the head reads the tail entry
     - the followed entry is the head when it is popped
   * - ``priority_tree_loser_wins``
     - ``cz_priority_tree``
     - the pair compare keeps the loser
     - the output candidate is valid exactly when the best one is
   * - ``key_intake_drops_bypass``
     - ``cz_key_intake``
     - a bypass lookup loses its valid
     - the key intake output is valid one cycle after each input
   * - ``tree_index_extra_cut_bit``
     - ``cz_tree_index``
     - one address bit past the cut count is used
     - the leaf address equals the gathered cut bits
   * - ``bucket_lane_queue_waits_for_scrub``
     - ``cz_bucket_control``
     - the queue head waits while scrubbing is enabled
     - ``push_full`` is set for fewer than 32 cycles in a row
   * - ``resolver_drops_back_to_back``
     - ``cz_result_resolver``
     - the result of a lookup right behind another is dropped
     - a result is valid exactly 24 cycles after each lookup
   * - ``resolver_counts_misses``
     - ``cz_result_resolver``
     - a counter request for every result, hit or not
     - one counter request per error-free hit
   * - ``lookup_visible_either_parity``
     - ``cz_bucket_compare``
     - a slot visible in either parity matches
     - the result's hit flag is that of the best visible rule of the
       lookup's parity (step 28, on both lanes)
   * - ``overflow_pair_high_wrong_entry``
     - ``cz_overflow_array``
     - a single-entry write also writes the next entry's bits
     - the visibility bits equal the reference
   * - ``epoch_steps_by_two``
     - ``cz_epoch_ctrl``
     - a commit adds two to the epoch
     - the epoch steps by one with ``commit_done`` (step 3 from reset,
       proof ``cz_epoch_flip``)
   * - ``epoch_commit_waits_for_log``
     - ``cz_epoch_ctrl``
     - a commit also waits for a cycle with no batch log push
     - the commit completes in the next cycle (step 4 from reset, proof
       ``cz_epoch_flip``)
   * - ``epoch_free_return_in_drain``
     - ``cz_epoch_cleanup``
     - a freed action index is returned to the free list without waiting
       for the drain
     - no cleanup write within ``DRAIN_CYCLES`` of a flip (32 cycles from
       reset)
   * - ``lanes_fixed_priority``
     - ``cz_update_lanes``
     - the push priority never rotates
     - a ready tree is pushed within ``TREES`` cycles
   * - ``lanes_write_from_first_tree``
     - ``cz_update_lanes``
     - the pushed write is always tree 0's queue head
     - the followed write leaves with its own leaf and slot
   * - ``ring_read_length_one_beat_long``
     - ``cz_ring_fetch`` (``cz_ring_read``)
     - ARLEN is one beat longer than the descriptors requested
     - a read burst is 1 to 4 whole descriptors
   * - ``ring_read_open_one_over``
     - ``cz_ring_fetch`` (``cz_ring_read``)
     - a read burst is issued when it brings the descriptors in flight to 33
     - no more than 32 descriptors are requested and not yet received (16
       cycles from reset)
   * - ``ring_read_restart_skips_head``
     - ``cz_ring_fetch`` (``cz_ring_read``)
     - a start loads descriptors from CMD_HEAD + 1 on
     - a command's ring index is CMD_HEAD (20 cycles from reset)
   * - ``ring_write_last_early``
     - ``cz_ring_fetch`` (``cz_ring_write``)
     - WLAST is also set on the second to last beat
     - WLAST is set on exactly the last beat of the burst
   * - ``free_list_read_beside_return``
     - ``cz_epoch_free_list``
     - a prefetch read is issued in the cycle of a return, so the read is
       lost and the prefetch buffer takes the previous read's data again
     - each entry is exactly once in the list or held (16 cycles from
       reset)
   * - ``free_list_keeps_dropped_read``
     - ``cz_epoch_free_list``
     - a list read that arrives uncorrectable still enters the prefetch
       buffer
     - a dropped entry is nowhere (step 11, proof ``cz_free_list_drop``)
   * - ``commit_alone_without_barrier``
     - ``cz_update_issue``
     - the commit barrier leaves out the back pipeline (``back_busy``)
     - a commit request and a write-stage command are never high together
       (12 cycles from reset)
   * - ``priority_tie_to_higher_id``
     - ``cz_acl_pkg`` (``candidate_wins``)
     - a tie in priority goes to the higher rule ID
     - the output candidate is the best one (task ``resolver_min``)
   * - ``leaf_count_pair_counted_once``
     - ``cz_update_write``
     - an IPv6 rule placed in a leaf adds one to the leaf counter instead of
       two
     - the leaf counter equals the slots set in either plane (cycle 19)
   * - ``resolver_error_of_spare``
     - ``cz_result_resolver``
     - the error flag of a tree out of service in the lookup's epoch is
       kept
     - no error flag on a lookup with neither a candidate nor an error of a
       tree in service

Five of the bound checkers were also shown to fire in simulation with the
minimum-build random test (``random_mix_min_birch``) on a copy of the RTL. A
run with both ``write_queue_tail_fixed`` and ``resolver_counts_misses``
applied stopped on ``assert_counted`` of ``cz_resolver_order_checker``, and
a run with ``write_queue_tail_fixed`` alone stopped on ``assert_head_order``
of ``cz_write_queue_checker``. A run with ``completion_tail_q`` advanced by
the records of the burst being issued instead of the burst answered stopped
on ``assert_completion_tail`` of ``cz_ring_order_checker``, and a run with
``lanes_write_from_first_tree`` applied stopped on ``assert_lane_order`` of
``cz_update_lanes_checker``. With the RTL unchanged, the same test passed
with both of these checkers bound. A run with
``lookup_visible_either_parity`` applied stopped on ``assert_best_rule`` of
``cz_lookup_result_checker`` (lane 1, a hit where the best visible rule gives
a miss), and the scoreboard reported the same lookup. ``cz_ring_read_checker``, which counts
read descriptors by the interface rule, passed in
``update_rate_mix_latency`` (memory latency 300 cycles). The probes of the
other checkers, some of them with the faults above, are listed in the test
plan under Assertion probes.

``cz_free_list_checker`` and ``cz_leaf_count_checker`` fire in simulation
on probes of their own (Test plan, Assertion probes), but not on this
fault. ``random_mix_min_birch`` passed on a copy of the RTL with
``free_list_read_beside_return`` applied. In the block the fault
takes effect only when a return meets a prefetch read, which needs room in
the prefetch buffer. The cleanup returns entries only after the drain, and
the engine takes no entry while the cleanup runs, so the buffer has refilled
by then unless the list holds fewer entries than the buffer, which that test
does not reach. The free list proof drives pops and returns in any order and
catches it.

Not proved
----------

These properties have no proof yet and rest on simulation.

* The ring fetch's data, in ``dv/formal/open/cz_ring_fetch_open.sby``
  (run by ``make formal-open``), which uses the harness of the ring fetch
  proofs above:

  * a command carries the data the memory held for its slot while the slot
    was between CMD_HEAD and CMD_TAIL, unless the descriptor buffer marked
    it uncorrectable (task ``read_data``, with the descriptor buffer RAM
    kept)
  * up to the first write error, each completion is written once, at its
    own ring record, and never over a record the host has not consumed
    (task ``write_data``).

  Both run as bounded checks from reset. On the shared machine (load
  average about 30 on 8 cores), ``read_data`` checked 16 cycles and
  ``write_data`` 13 cycles without a counterexample before the 600-second
  limit. That is about as long as the first command takes to reach the
  engine, so these bounds show little. The write data task also carries
  k-induction helpers (the burst in flight placed in the ring, CPL_TAIL
  between CPL_HEAD and the records taken through the records of the bursts
  waiting for a response, and the chosen record followed through the record
  buffer), with which k-induction at depth 1 and 2 had not finished after
  15 minutes. These properties are checked in simulation by
  ``cz_axi_checker``, ``cz_descriptor_reader_checker``,
  ``cz_completion_writer_checker`` and ``cz_ring_order_checker``.
* The commit bound above does not cover a commit that waits for the previous
  cleanup, nor a commit that is still being fetched. The cleanup's length
  depends on the batch log and on the lane queues. After a long cleanup the
  next batch's commit may still be in host memory, and the descriptor buffer
  depth that keeps it within 64 cycles rests on an argument about the
  engine's issue rate (Microarchitecture, Update path). The 64-cycle
  visibility target is measured only in simulation.
* The lookup result property beyond 32 cycles from reset. By the step table
  under Lookup result proof, ``make formal`` can check a hit only in steps
  30 and 31, for a lookup that follows exactly one commit and sees at most
  one lane write, one action write and the overflow writes of steps 4 and
  5. A second commit, a hit in the old parity during the drain and a leaf
  of four written words are therefore not reached. The depth-33 run in
  ``dv/formal/open/cz_lookup_result_deep.sby`` (``make formal-open``, same
  harness and engine) is the next step, in which a leaf can hold four
  written words. In its one run (``dv/formal/run_proof.sh`` on that file,
  load average about 23 on 8 cores), steps 0 to 31 passed and step 32 was
  undecided when the 1,800-second limit stopped it, after 1,181 s of CPU
  time in all, so that proof counts as failed. A copy with 1-bit priorities
  and action values took as long on step 31 and had not decided step 32
  after 20 minutes. The property was not closed by induction either, which would need invariants that tie every word of both lane
  copies and every queued write to the shadow. The bounded proof also
  leaves out uncorrectable errors (nothing is injected), a second tree, cut
  changes, key and word bits outside its five free positions per half,
  action tables of more than 2 entries, and wider priorities, rule IDs,
  actions and port bounds. ``cz_lookup_result_checker`` checks the
  property on every result without the error flag in the top-level tests.
* The update engine's lane credits (no push into a full lane or action
  queue) are an assumption of the lane queue proof. ``cz_update_lanes_checker``
  asserts them in simulation.
* The leaf counter invariant beyond cycle 35 from reset (see Leaf counter
  proof). The first state after a commit in which the properties are
  checked comes after the drain of ``DRAIN_CYCLES`` and the cleanup walk,
  later than cycle 35, so the proof never checks the plane copy of a
  cleanup. A release of freed slots to the counters needs a rule committed
  in one batch and deleted in the next, and the delete can issue only after
  the first cleanup has ended, so the proof does not reach releases either.
  It also leaves out scrubbing, error injection, cuts on port bits and the
  key bits above bit 1.

  The proof is not closed by k-induction. The properties hold only in a
  quiet state. With no helpers, the induction step of ``smtbmc yices`` at
  depth 3 fails on a state in which the epoch controller is still in its
  initialization sweep and one overflow entry has its bit set in one plane
  only, and which turns quiet when the sweep ends three cycles later. That
  state cannot be reached from reset, because the overflow bits are reset
  to zero and written only by commands and the cleanup after a commit.
  Excluding it and every other such state needs helper invariants that tie
  every in-flight command to the RAMs: the shadow word, the leaf counter
  count and the decision carried by each of the six back
  pipeline stages and the stage-7 shadow write, the counts held by the
  placement's counter pipeline, the directory entries in the front end's
  read and the queue ahead of issue, the batch log and the cleanup's record
  buffer, shadow stages, push buffers and release, the overflow writes of
  stages 6 and 7, and the SECDED check bits of every RAM word. These were
  not written. ``abc pdr`` on the same harness and script (mode ``prove``)
  ended in TIMEOUT at a 1,200-second limit, having reached frame 29 without
  converging. Two shorter tries on an earlier form of the harness, which
  checked the properties only after six idle cycles, were stopped after
  about 3 minutes at frame 24.

  In simulation ``cz_leaf_count_checker`` asserts the same three
  properties in every top-level test, against mirrors of the shadow, counter
  and directory writes.

