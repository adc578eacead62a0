Epoch protocol models
=====================

Three Murphi models check the epoch protocol, the pipelines that read and
write its state, and the re-cut of a tree through the spare tree. You run
them with ``make model``, which needs the Debian
package ``rumur`` (the target installs it when it is missing), compiles the
generated verifier with ``-O2 -mcx16`` and fails when a model reports an error
or runs past five minutes. The models are not part of CI. Rumur checks with
one thread per core unless you set ``MODEL_THREADS`` (for example
``MODEL_THREADS=2`` on a shared machine).

``make model-hazards`` runs copies of the models with one fix removed each.
Every copy must end in a counterexample, so the target fails if a copy passes.
The copies are written to the build folder and never replace the models.

Each model runs at the smallest size at which requests collide. Fields that
hold nothing (empty queue entries, lookups not in flight, the words of free
slots and free action entries) are left undefined. This keeps the state space
small and turns any read of a stale word into an error.

Protocol model
--------------

``model/epoch_protocol.m`` follows the messages between the update engine,
the epoch controller and the two lanes. Every step is one message or one
lane event, in any order.

=====================  ===================================================
element                modelled size
=====================  ===================================================
trees, leaves          1 tree with 1 leaf
slots                  2, plus 1 overflow entry
rule IDs               1, inserted, modified and deleted
action entries         3 (one live rule plus ``BATCH_MAX``)
batch limit            2 commands
lane write queues      2 lanes, 2 entries each, for the tree and the
                       action table
lookups in flight      1 per lane, with separate overflow compare, bucket
                       read and action read steps
=====================  ===================================================

The engine places a rule in any free location, so the model covers every
placement the arbiter could choose. A message that the receiving state does
not expect fails an assertion. Such messages are a log push, free pop or
release while the controller is busy, a pop from an empty free list, an
entry freed twice and a queue overrun. A lookup records the rule set of the epoch it was stamped
with, taken from the model's own record of committed versions, and its
result is checked after the action read.

The model checks these properties:

- Ownership: a slot word is written only while both of its lane bits are
  clear, an action entry is rewritten only while no readable copy points to
  it, and every action entry is exactly once on the free list, in use or
  waiting in the log.
- Data: a lookup sees exactly one copy of its rule, of its own epoch, with
  that epoch's action, or no rule when its epoch has none.
- Order: the leaf counter equals the occupied slots, the directory agrees
  with the planes, and outside a batch the two planes are equal.
- Deadlock: every reachable state can return to an idle controller with
  empty queues and to an engine that accepts a command.

It leaves out cycle timing (the drain is "no lookup of the old parity before
its action read"), several trees and leaves, pairs, errors and scrubbing.

Pipeline model
--------------

``model/update_pipeline.m`` steps one clock cycle per rule and follows the
back pipeline of ``cz_update_engine`` (``cz_update_issue``,
``cz_update_write`` and the leaf counters of ``cz_placement``) and the
cleanup walk of ``cz_epoch_cleanup``.

=====================  ===================================================
element                modelled size
=====================  ===================================================
trees, leaves          1 tree with 2 leaves
slots                  2 per leaf
commands               insert, delete, modify within a leaf or to the
                       other leaf, commit
batch limit            2 commands
engine lane FIFO       2 entries
lane write queue       1 lane, 2 entries
cleanup push buffer    2 entries (4 in the RTL)
drain                  2 cycles
=====================  ===================================================

The engine issues in every second cycle. A command reads the shadow word
and requests its leaf counter at stage 0, reads the counter RAM at stage 1,
takes the lowest free slot at stage 3 and its count at stage 4, and writes
the directory, the batch log, the leaf counter and the lane FIFO at stage 6. Its shadow word is registered and lands at stage 7, in the
phase without issue, so the shadow RAM sees one access per cycle. The leaf
interlock holds a command whose candidate leaf or old leaf is read or
written by a command at stages 1 to 6, and the front end holds a delete or
modify while its rule is in flight. A modify that moves to the other leaf
takes a second pass, two cycles behind the first, that clears its old
slot. Lane FIFO entries are reserved at issue, so stage 6 never waits. A
commit waits for an empty pipeline, stage 7 and a waiting second pass
included, and an empty lane FIFO, and holds issue and the lane FIFO until
``commit_done``. The engine sees ``busy`` and the epoch one cycle late, as
the RTL registers them.

The cleanup reads the shadow word of each logged part, gets the data two
cycles later, writes the shadow one cycle after that and buffers the
visibility-only push, which leaves for the lane queue only after the
drain. A part whose leaf is still between its read and its push is
dropped. A part that frees slots sends a release, whose counter is read one
cycle after the request and written three cycles after the read. ``busy``
drops one cycle after nothing is left in the walk, so a release write can
still come two cycles later. Every count held between its RAM read and its
write, the engine's and the release's, takes each write to its leaf made
in the cycle of the read or later, and the stage-4 count also takes a
write of its own cycle.

Besides the queue, credit and port assertions, the model checks these
properties:

- Data: the active plane of the lane equals the committed rule set, and the
  shadow's plane being built equals the directory when no command is in
  flight.
- Ownership: each leaf counter equals the occupied slots of its shadow word
  when nothing is in flight, every counter read at stage 4 and every
  counter write at stage 6 equals the occupied slots of the shadow word
  beside it, a fill goes only into a free slot, and no command is at stage
  6 while a commit is requested (as ``assert_commit_alone`` checks in
  simulation).
- Order: the shadow RAM takes one access and the lane queue one push per
  cycle, a command and a release never write a counter in the same cycle,
  an engine push never overtakes a pending cleanup push, and once quiet
  the lane words equal the shadow words.
- Deadlock: every reachable state can return to an idle controller with an
  empty lane queue and no open batch.

It leaves out lookups in flight (the protocol model has them), the second
lane (both lanes retire the same entries) and a second tree, so the
least-filled choice between trees is not exercised, although every count
is read, forwarded and written as in the RTL. It also leaves out pairs,
the overflow and its decision view, action entries, the free list,
completions, tree-cuts, errors and scrubbing. The cleanup takes the head
record of the batch log at once, without the log RAM latency and record
buffer. A command that waits at the head of the engine can be replaced by
another in the next cycle, which allows more orders than the front end
does.

Decisions
---------

These choices were made while writing the models, and the RTL follows them.

- A slot filled and cleared within one batch is free at once. Cleanup finds
  nothing to release there, so the engine decrements the leaf counter when
  it clears a being-built bit whose active bit is clear.
- A leaf logged twice is cleaned once. A second pass that read the word before
  the first pass wrote it would count the same slots again, so the cleanup
  drops a part whose leaf is already in flight.
- ``busy`` covers the whole walk, including words that have been computed
  but not pushed, so every cleanup push is queued ahead of the next batch.
- An action entry is rewritten only after the drain. The engine takes no
  free entry and changes no plane while ``busy`` is set.
- A tree-cut waits for ``idle``, so a tree emptied by a committed delete is
  seen empty.

The pipeline model was brought to the six-stage engine after its RTL had
been written, and it found no error there. It checks three choices of that
RTL, each of which has a copy below with the choice removed:

- The leaf interlock covers stage 6. A command that issues while the one
  ahead on its leaf is at stage 6 reads the shadow word before that
  command's word lands, but its counter after that command's counter write.
- The stage-6 shadow write is registered and lands at stage 7. The shadow
  RAM has one port, and stage 6 falls in the issue phase.
- A count takes a write made in the cycle of its RAM read, which the RAM
  does not return. ``busy`` can drop with a release write still to come,
  and a command that starts at once reads its counter in that cycle.

Run times
---------

The figures below are from one run of ``make model`` and one of ``make
model-hazards`` on the shared 8-core build machine at a load average of
about 28. Rumur checks with one thread per core, and every process stayed
under 180 MB.

=======================  ==============  ============  =======  ==============
model                    states          rules fired   time     measured by
=======================  ==============  ============  =======  ==============
``epoch_protocol``       2,098,284       10,407,696    144 s    ``make model``
``update_pipeline``      727,121         4,898,312     167 s    ``make model``
=======================  ==============  ============  =======  ==============

``update_pipeline`` took 74 s in an earlier run of the same model at a lower
load. Its liveness check takes about half of that time.

Counterexamples
---------------

Each copy run by ``make model-hazards`` fails as listed. The traces of
``commit_not_idle`` and ``cut_not_idle`` are the top-level tests
``r2_commits`` and ``cut_after_empty``, and the traces of the other five
copies have tests of their own (Directed tests of the pipeline copies, and
Tests of the idle and drain copies, below). ``cz_update_checker`` also
checks the rules of the pipeline copies in every top-level run
(``assert_interlock_write_stage``, ``assert_count_read_matches_word``,
``assert_count_matches_word`` and ``assert_shadow_port_once``).

.. list-table::
   :header-rows: 1

   * - copy
     - fix removed
     - failing case
     - failed check
   * - ``busy_early``
     - ``busy`` covers the cleanup pipeline, the push buffer and the release
       request
     - Inserts into both leaves and their commit. ``busy`` drops once the log
       is read, while the cleanup's writes are still in its pipeline.
     - being-built plane equals the directory (113 states)
   * - ``interlock_write_stage``
     - the leaf interlock covers stage 6
     - Two inserts into one leaf, six cycles apart. The second reads the
       shadow word before the first one's word lands and its counter after the
       first one's counter write.
     - leaf counter read apart from its shadow word (87 states)
   * - ``count_read_cycle``
     - a count takes a write made in the cycle of its RAM read
     - A batch that frees a slot of a leaf, its commit, and an insert into
       that leaf in the first cycle after the engine sees ``busy`` drop. Its
       counter read meets the release write of that slot.
     - leaf counter read apart from its shadow word (29,519 states)
   * - ``write_at_six``
     - the stage-6 shadow write lands at stage 7
     - An insert into one leaf and, six cycles later, an insert into the
       other.
     - shadow port used twice in one cycle (41 states)
   * - ``cut_not_idle``
     - tree-cut waits for ``idle``
     - Insert, commit, delete, commit, then a tree-cut of that tree right
       after the second commit.
     - tree-cut refused after a committed delete (202,318 states)
   * - ``commit_not_idle``
     - commit waits for ``idle``
     - Insert, commit, and a second commit at once, with lookups running.
     - directory agrees with the visibility planes (1,633 states)
   * - ``no_drain``
     - cleanup and the next batch wait for the drain
     - Empty commit with a lookup in flight, then an insert into the overflow
       right after the flip.
     - lookup sees a rule outside its epoch (1,350 states)

Directed tests of the pipeline copies
-------------------------------------

The ports show neither the cycle in which the engine issues a command nor
its counter reads, so each test below drives the trace's commands through
the command ring and reads the condition from figures that
``cz_update_checker`` gathers (``cz_checker_stats_pkg``). Each test fails
when its condition was not reached, and checks every completion and lookup
against the reference model. The Test plan (Update pipeline
counterexamples) gives the figures and the planted faults.

.. list-table::
   :header-rows: 1

   * - copy
     - test
     - condition shown
   * - ``interlock_write_stage``
     - ``same_leaf_pairs``
     - Two commands on one leaf in consecutive issue slots, the second
       issued 7 or 8 cycles after the first with nothing between, so it was
       held while the first passed stage 6.
   * - ``count_read_cycle``
     - ``release_then_insert``
     - A cleanup release writes the leaf counter in the cycle in which an
       insert into the same leaf reads that counter from the RAM.
   * - ``write_at_six``
     - ``leaf_alternation``
     - A shadow write lands in the cycle after a command on another leaf of
       the same tree read the shadow RAM, which is the cycle that the
       copy's stage-6 write would have shared with the read.

Tests of the idle and drain copies
----------------------------------

The traces of ``busy_early`` and ``no_drain`` end in a wrong visibility
bit, which a lookup or a completion record at the ports shows. Each test
below repeats its trace over many rounds, with the lookup load, the idle
phase of the lanes and the commands around the trace varied from round to
round, and checks every completion and lookup against the reference model.
The ports show neither the cycle in which ``busy`` drops nor the cycle in
which the engine takes a command. Each test therefore counts the rounds in
which the command of the trace had arrived on the memory port by the cycle
in which ``acl_action_epoch`` changed, so that it waited in the block for
the whole drain and cleanup, and fails when no round met its condition.
The Test plan (Idle and drain counterexamples) gives the figures, and why
``hazard_no_drain`` may not show the copy's fault in this RTL.

.. list-table::
   :header-rows: 1

   * - copy
     - test
     - condition shown
   * - ``busy_early``
     - ``hazard_busy_early``
     - The last command of a batch deletes or modifies a rule of one leaf,
       and the first command of the next batch works on that leaf, as the
       completion records of the two commands show. It had arrived when the
       commit between them flipped the epoch.
   * - ``no_drain``
     - ``hazard_no_drain``
     - A commit with no command ahead of it in its batch flips the epoch
       while lookups aimed at the next rule are in flight. The insert of that
       rule had arrived by the flip, and its record places it in the
       overflow.

Re-cut model
------------

``model/recut_protocol.m`` adds the re-cut of a tree through the spare tree to
the messages of the protocol model. The front end decodes a command and reads
its directory entry or its eligibility in one step, and the back end executes
it in a later step, so a command can be decoded while a re-cut runs. The
re-cut sequencer takes one step per rule in its check pass, one per leaf to
clear the spare and one per rule in its move pass. Its completion swaps the
spare and sends both trees to the epoch controller. After the commit the
cleanup takes the batch log and then walks every leaf of the re-cut tree S and
then every leaf of the new home. The lookup, the lane write queues and the
cleanup interleave with every step of the re-cut.

=====================  ===================================================
element                modelled size
=====================  ===================================================
trees                  2 of 2 leaves, S and the spare, which change roles
                       at every re-cut
slots                  2 per leaf, no overflow
rule IDs               2, inserted and deleted, each copy with a version
cut sets               3: every rule in leaf 0, rule r in leaf r, and rule
                       0 in leaf 1 with rule 1 not eligible
batch limit            2 inserts or deletes (re-cuts and tree-cuts do not
                       count)
lane write queues      1 lane, 2 entries per tree
lookups in flight      1, stamped with the active parity at its start and
                       read at a later step
=====================  ===================================================

The host can write any of these commands in any state: an insert of an
absent rule, a delete of a present one, a re-cut of either tree, a tree-cut
of the spare and a commit. A batch can therefore delete and reinsert one rule
ID around its re-cut, insert and delete rules of S before and after the
re-cut, and hold a second re-cut, and a re-cut can follow a commit at once.
Both trees start with every rule in leaf 0, as after reset.

A message that the receiving state does not expect fails an assertion. Such
messages are a log push or a re-cut completion while the controller is busy,
a re-cut completion while another re-cut is pending, a release outside
cleanup, an insert placed into the spare, a move that finds no eligible leaf
or no room after a clean check pass, a moved word whose rule ID has another
directory entry, a fill of an occupied slot, a queue overrun and a slot word
written while visible.

The model checks these properties:

- Data: a lookup sees every rule of the epoch it was stamped with exactly
  once, as that epoch's copy and in the leaf that the tree's cut gives for
  it, and no other rule. The active plane of the shadow words holds exactly
  the active rule set, each rule once across both trees.
- Ownership: the directory agrees one to one with the plane being built,
  except for the spare's bits while the check pass and the spare clear run.
  Every leaf counter equals the slots set in either plane at every step,
  which is stronger than the rule for an idle block. The spare is empty in
  both planes unless a re-cut runs or is pending.
- Order: outside a batch, with no re-cut pending, the two planes are equal.
- Deadlock: every reachable state can return to an idle controller and
  sequencer, no re-cut pending, no command waiting and empty queues.
- Reach: each of these orders occurs, or the run fails (Rumur ``cover``
  properties): a check pass that meets a rule not eligible in the spare, a
  re-cut of a tree with a rule deleted in the batch, moves of a rule inserted
  in the batch, of a rule reinserted in the batch and to another leaf, an
  insert and a delete in the new home before the walk, a second re-cut
  refused by the pending flag alone, a re-cut waiting for the walk of another,
  and a lookup that straddles the flip of a re-cut.

It leaves out IPv6 pairs (the walk visits a pair once, at its even slot), the
overflow, a third tree and so the least-filled choice between trees, modify,
action entries and the free list (a re-cut does not touch them, and the
protocol model checks them), uncorrectable reads (UNREADABLE and FATAL),
reset, the second lane, completion records and commands that fail. A check
pass cannot end in FULL at this size, because two rules always fit a leaf of
two slots. Tree-cuts are written for the spare only. There is no cycle model
of the sequencer and its back pipeline passes, so the stalls, the read
latency and the shadow port sharing of the re-cut are not checked here.

Decisions for the re-cut
~~~~~~~~~~~~~~~~~~~~~~~~

These choices were made while writing the re-cut model. The specification
and the RTL must follow them.

- A tree-cut holds the front end like a re-cut, because it changes the
  eligibility of the commands behind it. The front end holds younger
  commands behind a tree-cut already.
- A re-cut written right after a commit waits for the cleanup to end, walk
  included, so it never sees the pending flag of an earlier batch. The
  pending flag refuses only a second re-cut in the batch of the first. After
  the walk the old tree is empty in both planes, and a re-cut of the new home
  is accepted when its rules are eligible in the spare's cut sets.
- The sequencer takes the rule ID from the slot word that it reads. The
  move writes the directory entry of that ID, which must point to the slot
  being moved.
- The spare clear writes both planes of every shadow word of the spare and
  every leaf counter of the spare to zero. It pushes no lane write, because
  the check pass wrote none.
- The move pass searches S's plane N from leaf 0, slot 0 for every move.
  Each move clears the bit it found, so this is walk order.
- The front end leaves out the spare it sees at decode when it computes
  eligibility, and the back end never places an insert into the spare.
- The epoch controller takes a re-cut completion only while it is idle and
  no re-cut is pending. A checker of the epoch controller can assert both.
- The walk pushes a visibility-only lane write only for a leaf whose planes
  differ, while a batch-log step pushes one for every logged leaf.

Run time of the re-cut model
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Earlier versions of the model, with three trees (a second tree in service)
or with a batch limit of three, had not finished within the five-minute
limit, so the model was cut down to the size above. The figure below is from one run on the
shared 8-core build machine with two threads, at a load average of about
24. The liveness check takes about a fifth of the time.

=====================  ==========  ============  =====  =============================================
model                  states      rules fired   time   measured by
=====================  ==========  ============  =====  =============================================
``recut_protocol``     3,721,544   13,202,396    212 s  ``make model-recut_protocol MODEL_THREADS=2``
=====================  ==========  ============  =====  =============================================

Counterexamples of the re-cut model
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The re-cut model found no error. Each copy below has one fix removed, as a
deliberate test fault, and ``make model-hazards`` shows its
counterexample. Rules are numbered 0 and 1, and tree 1 is the spare after
reset.

.. list-table::
   :header-rows: 1

   * - copy
     - fix removed
     - failing case
     - failed check
   * - ``recut_front_early``
     - the front end decodes nothing behind a re-cut until it completes
     - A re-cut of tree 0 with both trees empty. The insert of rule 0 behind
       it is decoded while the re-cut runs and is placed after it, into tree
       0, which is the spare by then.
     - insert placed into the spare (1,198 states)
   * - ``recut_front_early_delete``
     - the same, for deletes only (inserts still wait)
     - An insert of rule 0 into tree 0, a re-cut of tree 0 and a delete of
       rule 0, in one batch. The delete reads the directory while the re-cut
       runs, and after the move it clears the old slot in tree 0. Rule 0 stays
       set in tree 1 with no directory entry.
     - directory agrees with the shadow (5,147 states)
   * - ``recut_not_pending``
     - a re-cut is refused while another re-cut is pending
     - Two re-cuts in one batch with both trees empty, of tree 0 and then of
       tree 1. The second completes while the first one's walk is pending.
     - re-cut done while another one is pending (3,470 states)
   * - ``recut_no_walk``
     - the cleanup walks both trees of the re-cut
     - An insert of rule 0 into tree 0, a re-cut of tree 0 and a commit. The
       cleanup takes the batch log and skips the walk, so tree 1 keeps rule 0
       in the new plane only, and the plane of the next batch lacks it.
     - directory agrees with the shadow (34,108 states)

With three trees, the second re-cut of ``recut_not_pending`` would leave the
new home of the first one unwalked, which is the loss the pending flag
prevents. The model has two trees and shows the completion that the epoch
controller does not expect instead.
