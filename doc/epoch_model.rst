Epoch Protocol Models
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
slots and free action entries) are undefined, which keeps the state space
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
not expect is an assertion: a log push, free pop or release while the
controller is busy, a pop from an empty free list, an entry freed twice, a
queue overrun. A lookup records the rule set of the epoch it was stamped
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
cleanup walk of ``cz_epoch_cleanup`` and the back pipeline of
``cz_update_engine`` on one leaf of two slots.

The cleanup reads the shadow word, gets the data two cycles later, writes the
shadow one cycle after that and buffers the visibility-only push, which
leaves for the lane queue only after the drain. A logged part whose leaf is
still in the cleanup pipeline or its push buffer is dropped. ``busy`` drops
one cycle after nothing is left in the walk. The engine issues every second
cycle, reads the shadow at issue, writes it five cycles later and pushes
through its own lane FIFO while ``busy`` is low. With one leaf, the engine's
leaf interlock holds each command until the one ahead has written. The
commit is a barrier that waits for the engine FIFO and the lane queue.

Besides the queue and port assertions, it checks that the active plane of the
lane equals the committed rule set, that the shadow's being-built plane equals
the directory when no command is in flight, that the leaf counter equals the
occupied slots, that the lane word converges to the shadow word, and that an
engine push never overtakes a pending cleanup push.

It leaves out lookups in flight (the protocol model has them), the second
lane (both lanes retire the same entries), the overflow, the free list and a
second leaf, and it shortens the drain to two cycles.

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

Run times
---------

=======================  ==============  ==========  =====================
model                    states          time        measured by
=======================  ==============  ==========  =====================
``epoch_protocol``       2,098,284       69 s        ``make model``
``update_pipeline``      3,208           under 1 s   ``make model``
=======================  ==============  ==========  =====================

Counterexamples
---------------

Each copy run by ``make model-hazards`` fails as listed. Each trace is a
directed test case for the top-level testbench.

===================  ===============================================  ====================================
copy                 fix removed                                      failing case
===================  ===============================================  ====================================
``busy_early``       ``busy`` covers pushes not yet made              Insert into a leaf, commit, and
                                                                      issue the next batch's insert into
                                                                      the same leaf while the cleanup
                                                                      push waits on a full queue.
``cut_not_idle``     tree-cut waits for ``idle``                      Insert, commit, delete, commit,
                                                                      then a tree-cut of that tree right
                                                                      after the second commit.
``commit_not_idle``  commit waits for ``idle``                        Insert, commit, and a second commit
                                                                      at once, with lookups running.
``no_drain``         cleanup and the next batch wait for the          Empty commit with a lookup in
                     drain                                            flight, then an insert into the
                                                                      overflow right after the flip.
===================  ===============================================  ====================================
