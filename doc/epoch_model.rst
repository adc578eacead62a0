Epoch protocol models
=====================

Two Murphi models check the epoch protocol and the pipelines that read and
write its state. You run them with ``make model``, which needs the Debian
package ``rumur`` (the target installs it when it is missing), compiles the
generated verifier with ``-O2 -mcx16`` and fails when a model reports an error
or runs past five minutes. The models are not part of CI.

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
