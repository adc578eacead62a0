Chenzhou-ACL interface specification
====================================

Chenzhou-ACL is a multi-field packet classifier for up to 16,384 rules. It
takes two lookups per cycle and returns each result exactly 24 cycles later,
in order and with no backpressure. You load rules through a command ring in
host memory. Commands are grouped into batches, and a commit makes a whole
batch visible to lookups in one cycle, so traffic never stops and never sees
half of a batch.

This guide specifies what you see at the ports and registers of
``cz_acl_top``. Shared widths, bit layouts and register offsets are defined
once in the package ``rtl/cz_acl_pkg.sv``, and this guide refers to them by
name. The rule placement and the test workloads follow "Low Power Decision
Tree-Based Flow Search Engine" (sections III to V).

Build parameters
----------------

=========  =======  ================  ===========================================
parameter  default  range             meaning
=========  =======  ================  ===========================================
TREES      4        2 to 8            decision trees
LEAVES     512      64 to 4,096       leaves per tree, a power of two
SLOTS      16       8 to 32           rule slots per leaf, a power of two
OVERFLOW   128      32 to 256         overflow entries, a power of two
=========  =======  ================  ===========================================

A tree can use up to log2(LEAVES) cut bits. The live rule limit is 16,384 in
every build. The BUILD register reports the parameters.

The block holds TREES + 1 physical trees, numbered 0 to TREES. TREES of them
are in service and take rules through placement. The other one is the spare,
which a re-cut fills (see Re-cut). After reset the spare is tree TREES, and
the RECUT register names it. Every tree number that you write or read (in a
tree-cut or re-cut command, a completion, CUT_SELECT and a memory ID) is a
physical tree number.

Clock and reset
---------------

The block has one clock, ``clk``, which also clocks both AXI ports, and one
active-low reset, ``rst_n``. The reset asserts asynchronously and is released
inside the block on the second rising edge of ``clk`` after ``rst_n`` rises
(the internal reset). A reset clears every rule, the cut sets, every
register, the ring indices and the hit counters, and sets the epoch back
to 0.

While the internal reset is asserted, no port accepts a transfer:
``acl_parser_ready`` is low, the result valids are low, and every AXI ready
and valid output is low. A lookup in flight when ``rst_n`` falls gets no
result. The memory fabric behind the AXI4 manager port must
be reset together with the block, so that no response to a transfer issued
before the reset reaches the block after it.

Count the first cycle in which ``rst_n`` is high as cycle 0. The internal
reset ends at the end of cycle 1, and every port opens in cycle 3. No
port accepts a transfer before cycle 3, and from cycle 3 on the AXI4-Lite
port accepts accesses, ``acl_parser_ready`` is high until the next reset,
and RREADY and BREADY of the AXI4 manager port are high.

============================  ===================================================
event                         first cycle
============================  ===================================================
register access accepted      cycle 3
lookup accepted               cycle 3, with ``acl_parser_ready`` high
ring fetch                    after STATUS.init_done and CONTROL.ring_enable
lookups read the rules        after STATUS.init_done (misses before it)
============================  ===================================================

After reset an initialization sweep writes every protected memory word. It
takes about 33,000 cycles in the default build, set by the rule directory's
32,768 words. While it runs, lookups are accepted and return a miss (hit 0,
MISS_ACTION, error 0), registers work, and the command ring is not fetched.
STATUS.init_done rises when the sweep is complete.

Ports
-----

Lookup lanes, ``LANES`` = 2, indexed by lane:

========================  =========  =====  ===============================================
port                      direction  width  meaning
========================  =========  =====  ===============================================
acl_parser_ready          out        1      lanes accept lookups, common to both lanes
parser_acl_valid          in         2      a lookup is presented in this cycle
parser_acl_key            in         2x320  key, see Key profiles
parser_acl_profile        in         2      0 IPv4, 1 IPv6
parser_acl_length         in         2x14   packet length in bytes, added to byte counters
parser_acl_tag            in         2x16   returned unchanged with the result
========================  =========  =====  ===============================================

Result lanes:

========================  =========  =====  ===============================================
port                      direction  width  meaning
========================  =========  =====  ===============================================
acl_action_valid          out        2      a result is presented
acl_action_tag            out        2x16   tag of the lookup
acl_action_hit            out        2      a rule matched
acl_action_rule_id        out        2x15   ID of the matching rule, 0 otherwise
acl_action_action         out        2x64   action of the rule, or MISS_ACTION or FAIL_ACTION
acl_action_error          out        2      an uncorrectable memory error decided the result
acl_action_epoch          out        16     active epoch number
========================  =========  =====  ===============================================

Register port: AXI4-Lite subordinate ``s_axil_*`` with 16-bit addresses and
32-bit data. Memory port: AXI4 manager ``m_axi_*`` with 64-bit addresses and
128-bit data, and no ID signals. Interrupt: ``irq``, active high, level.

Lookups
-------

Timing
~~~~~~

A lookup is presented in cycle t when ``parser_acl_valid`` is high at the
rising edge that ends cycle t while ``acl_parser_ready`` is high. Its result
is presented in cycle t + 24 on the same lane, with ``acl_action_valid``
high for exactly that cycle. Every lookup gets exactly one result, and the
lanes are independent. A valid while ``acl_parser_ready`` is low is ignored
and gets no result.

The lookup uses the rule set of the epoch shown on ``acl_action_epoch`` in
cycle t. A commit changes ``acl_action_epoch`` at the start of a cycle f, and
lookups presented in cycle f and later use the new rule set.

Each lane must leave at least one cycle without a lookup in every aligned
window of 16 cycles, the windows being counted from the first cycle in which
``acl_parser_ready`` is high. Table writes use these idle cycles. A window
without an idle cycle on a lane is a protocol violation, which increments
IDLE_VIOLATIONS and sets IRQ cause 5. The lookups are still served correctly,
and table writes wait for the next idle cycle.

Results
~~~~~~~

=============================  ===  ==========  ==============  =====
case                           hit  rule ID     action          error
=============================  ===  ==========  ==============  =====
a visible rule matches         1    best rule   rule's action   0
no visible rule matches        0    0           MISS_ACTION     0
initialization sweep running   0    0           MISS_ACTION     0
uncorrectable error (below)    0    0           FAIL_ACTION     1
=============================  ===  ==========  ==============  =====

The best rule is the matching rule with the highest 16-bit priority. Among
equal priorities the lowest rule ID wins. Rules in every tree and in the
overflow compete equally.

An uncorrectable error gives the fail result when the lookup reads a leaf
visibility word with an uncorrectable error in a tree in service in its
epoch, when a slot or overflow entry that is visible to the lookup has one,
or when the action entry of the winning rule has one. Outside the
initialization sweep, every lookup reads one leaf of each physical tree, the
spare included, at the address that the tree's cut set for its profile gives
(leaf 0 while that cut set has no cut bits).

The trees in service in an epoch are every physical tree but the spare of
that epoch. After reset the spare of the epoch is tree TREES. A commit whose
batch holds a re-cut of tree S with OK makes S the spare of the epoch that
it starts, and any other commit keeps the spare of the epoch before it.
While a re-cut's batch is open, the spare that it fills stays out of service
and S stays in service, although RECUT already names S as the spare. An
error in a tree out of service, or in a slot that is not visible to the
lookup, is counted and logged (see Memory protection) but does not change
the result, because neither holds a rule that the lookup can see.

MISS_ACTION and FAIL_ACTION are sampled when the result is formed, 20 cycles
after the lookup is presented. A register write that lands while lookups are
in flight can affect any of them, so the order is free within 24 cycles of
the write.

Key profiles
~~~~~~~~~~~~

The IPv4 profile uses key bits 147:0. Bits 319:148 are ignored and can hold
any value.

=================  =========  =====
IPv4 field         key bits   match
=================  =========  =====
source address     31:0       value and mask
destination addr.  63:32      value and mask
source port        79:64      range
destination port   95:80      range
protocol           103:96     value and mask
DSCP               109:104    value and mask
TCP flags          115:110    value and mask
VLAN ID            127:116    value and mask
ingress port       135:128    value and mask
VRF                147:136    value and mask
=================  =========  =====

The IPv6 profile uses all 320 bits.

=================  =========  =====
IPv6 field         key bits   match
=================  =========  =====
source address     127:0      value and mask
destination addr.  255:128    value and mask
source port        271:256    range
destination port   287:272    range
next header        295:288    value and mask
DSCP               301:296    value and mask
TCP flags          307:302    value and mask
VRF                319:308    value and mask
=================  =========  =====

Addresses are stored with the most significant bit at the highest key bit,
so a prefix of length n sets the top n mask bits of the field.

Rules
~~~~~

A rule has a profile, a 15-bit rule ID, a 16-bit priority, a 64-bit action, a
14-bit counter index, and value and mask words over the 320 key bits. A rule
matches a lookup when all of these hold:

* the lookup's profile equals the rule's profile
* for every value-and-mask bit of the profile whose mask bit is 1, the key
  bit equals the value bit
* for each port field, low <= key port <= high, where the low bound is held
  in the value word and the high bound in the mask word at the port's
  position.

A fully wildcarded port has low 0 and high 0xFFFF. A value bit whose mask bit
is 0 is ignored and is stored as 0.

Commands
--------

Descriptor
~~~~~~~~~~

A command is a 128-byte descriptor of 32 little-endian words. The opcode
decides which fields are used. Every bit not listed for the opcode is
reserved and must be zero, otherwise the command completes with BAD_COMMAND.

=============  ======  ========  =================================================
opcode         value   word      fields
=============  ======  ========  =================================================
insert         1       0         7:0 opcode, 8 profile, 31:16 priority
modify         3       1         14:0 rule ID, 29:16 counter index
                       2, 3      action bits 31:0, 63:32
                       4 to 13   value, key bits 31:0 in word 4 up to 319:288
                       14 to 23  mask, key bits 31:0 in word 14 up to 319:288
delete         2       0         7:0 opcode
                       1         14:0 rule ID
commit         4       0         7:0 opcode
tree-cut       5       0         7:0 opcode
                       1         3:0 tree, 8 profile, 19:16 cut count
                       4 to 9    cut position i in halfword i (word 4 bits 15:0
                                 is position 0, word 4 bits 31:16 position 1);
                                 bits 15:9 of each halfword are reserved
re-cut         6       0         7:0 opcode
                       1         3:0 tree
=============  ======  ========  =================================================

Any other opcode completes with BAD_COMMAND and no effect.

Completion record
~~~~~~~~~~~~~~~~~

Each command produces one 16-byte completion record, written in ring order.

====  =======  ===========================================================
word  bits     field
====  =======  ===========================================================
0     15:0     ring index of the descriptor (the free-running CMD_HEAD value)
0     23:16    opcode as read
0     31:24    status
1     14:0     rule ID for insert, delete and modify, otherwise 0
1     31:16    epoch: the active epoch after the command
2     31       placed
2     30       location is an overflow entry
2     29       location is an IPv6 pair
2     27:24    tree
2     19:8     leaf
2     7:0      slot, or overflow entry, the even one of a pair
3     8:0      batch count, see Batches
3     30:16    rules moved by a re-cut
====  =======  ===========================================================

Placement word 2 is nonzero only when the command succeeded. For insert and
modify it gives the new location, and for delete the location cleared, with
tree and leaf 0 for an overflow entry. For
a re-cut that succeeded, placed is 1 and the tree field is the new home tree,
and the other bits are 0. The one exception is a re-cut that completes with
UNREADABLE, whose word 2 gives the unreadable slot with placed 0. In every
other case word 2 is 0. Word 1 bits 14:0 of a re-cut are the ID of the rule
that failed for NOT_ELIGIBLE and FULL and 0 otherwise, and word 3 bits 30:16
are 0 for every command but a re-cut with OK.

Status codes
~~~~~~~~~~~~

===  ==============  ==========================================================
#    status          cause
===  ==============  ==========================================================
0    OK              the command took effect
1    DUPLICATE_ID    insert of a rule ID present in the epoch being built
2    NOT_FOUND       delete or modify of a rule ID absent from it
3    FULL            16,384 rules present (insert), or no eligible leaf with
                     room and no overflow room (insert, modify), or no room
                     in the spare's leaf for a rule (re-cut)
4    BATCH_FULL      the 257th or later counted command of a batch
5    TREE_NOT_EMPTY  tree-cut of a tree holding a rule in either epoch plane,
                     or re-cut while the spare holds a rule in either plane or
                     an earlier re-cut waits for its cleanup walk
6    BAD_COMMAND     see the list below
7    FATAL           the update engine has stopped after an uncorrectable
                     error in a control memory
8    NOT_ELIGIBLE    re-cut of a tree holding a rule that the spare's cut set
                     for its profile cannot take
9    UNREADABLE      re-cut of a tree holding a rule whose slot words are
                     uncorrectable in both lane copies
===  ==============  ==========================================================

A command completes with BAD_COMMAND when it has an unknown opcode or a
nonzero reserved bit, when an insert or modify has a port with low > high or
is an IPv4 rule with a nonzero value or mask bit in key bits 319:148, when
a tree-cut names a tree > TREES, a count > log2(LEAVES), or a position
among its first ``count`` positions that lies outside the profile (148 or
more for IPv4), and when a re-cut names a tree > TREES or the spare.
Positions at and above the count are ignored, and repeated positions are
allowed.

Only one status is reported. The checks apply in this order: FATAL, then
BATCH_FULL, then BAD_COMMAND, then DUPLICATE_ID or NOT_FOUND, then
TREE_NOT_EMPTY or FULL. A re-cut is checked for FATAL, BAD_COMMAND and
TREE_NOT_EMPTY in that order and then reports the outcome of its rules (see
Re-cut). A command with any status other than OK has no
effect. A FATAL completion reports the active epoch, placed 0, and the batch
count as it stood before the command.

Batches and epochs
------------------

A batch is the set of commands since the previous commit. Inserts, deletes
and modifies change only the epoch being built and are invisible to lookups
until the commit. A commit makes the whole batch visible in one cycle. The
active epoch increments by one (modulo 2^16), ``acl_action_epoch`` and the
EPOCH register show the new number, and the commit's completion reports it.

* Commands execute and complete in ring order. Two commands on one rule ID
  in a batch take effect in ring order, and "present" always refers to the
  epoch being built, including earlier commands of the same batch.
* A modify replaces the whole rule (profile, priority, value, mask, action
  and counter index) under the same rule ID from the next commit. It always
  takes a fresh slot and a fresh action entry.
* Insert, delete and modify count toward the batch whatever their status,
  except one read from the descriptor buffer with an uncorrectable error
  (see Memory protection).
  The 257th and later complete with BATCH_FULL and have no effect. Tree-cut,
  re-cut, commit and unknown opcodes do not count. Word 3 of a completion is the
  count including this command, and for a commit it is the batch's count.
  The count saturates at 511.
* A commit with no reserved bit set always succeeds and flips the epoch,
  even for an empty batch or a batch of rejected commands. Back-to-back commits are legal, and each
  flips. A commit waits until the previous commit's cleanup is complete and
  every write of its batch has landed. The epoch changes within 64 cycles
  of the batch's last table write when you write the commit to the command
  ring together with the rest of its batch and host memory returns read data
  within 300 cycles. Commands between the last table write and the commit
  that write no table add their own execution time.
* A lookup presented before the flip uses the old rule set, including the
  old action of a modified rule, even if its result leaves after the flip.

Because the old copy of a rule stays visible until the commit, a modify, or
a delete followed by a reinsert of the same ID in one batch, needs a second
free location. When the rule's eligible leaves and the overflow are all
full, the modify completes with FULL and the old rule stays unchanged. In
the delete and reinsert case the delete takes effect and the reinsert
completes with FULL, so the rule is absent after the commit. A slot freed by
a committed delete or modify is free for every command after that commit. A
slot whose rule was inserted and deleted within the open batch is free at
once.

Tree-cut
~~~~~~~~

A tree-cut sets the cut set of one physical tree for one profile, the spare
included. It takes effect at
once, needs no commit, and does not count toward the batch. It completes with
TREE_NOT_EMPTY when the tree holds any occupied slot. A tree-cut waits until
the previous commit's cleanup is complete before it checks, so a tree emptied
by a committed delete is always empty by then. After reset every cut set has
count 0. The CUT_SELECT, CUT_COUNT and CUT_POSITION registers read the cut
sets back. Positions at and above the count read back as the last accepted
tree-cut wrote them.

Re-cut
~~~~~~

A re-cut moves every rule of one tree in service, S, into the spare under
the spare's cut sets. The spare then enters service with those rules, and S
becomes the spare. The move is part of the open batch, so lookups see the
rules in S up to the commit and in the new home from the commit on, exactly
once in every epoch. Action entries, the free list and the hit counters are
not touched, and a moved rule keeps its action entry.

You re-cut a tree in three steps:

1. Write a tree-cut for each profile of the spare. The spare is empty, so
   they complete with OK.
2. Write a re-cut naming S. Commands after it in the same batch may insert
   into the new home, and never place into S.
3. Commit. After the commit's cleanup, including the cleanup walk below, S
   is empty and you can set its cut sets for the next re-cut.

A re-cut waits, like a tree-cut, until the previous commit's cleanup is
complete and every earlier command has finished. Commands behind it wait
for its completion. It does not count toward the batch.

The rules moved are those of S present in the epoch being built, so a rule
inserted into S earlier in the batch is moved, and one deleted from S
earlier in the batch is not. They are taken in walk order: leaves 0 to
LEAVES - 1 of S, and within a leaf, slots in increasing order. An IPv6 rule
is taken at its even slot. Each rule is placed in the spare by the rules of
Placement with the spare as the only tree and no overflow: its leaf is given
by the spare's cut set for its profile, and it takes the lowest free slot or
aligned pair of that leaf, counting the rules moved before it. A rule is
then in the spare in the epoch being built, its slot in S is free in that
epoch, and its directory entry names the new location. Because the check
below runs the same walk first, every location can be predicted from the
rule set alone.

The re-cut completes with the first status that applies:

================  ===========================================================
status            when
================  ===========================================================
FATAL             the engine has stopped
BAD_COMMAND       a reserved bit is set, S > TREES, or S is the spare
TREE_NOT_EMPTY    the spare holds a rule in either epoch plane, or an earlier
                  re-cut completed with OK and its cleanup walk has not ended
UNREADABLE        the first failing rule in walk order has slot words that
                  are uncorrectable in both lane copies
NOT_ELIGIBLE      that rule is not fully specified on a cut bit of the
                  spare's cut set for its profile (see Placement)
FULL              that rule finds no free slot or aligned pair in its leaf
                  of the spare
OK                every rule was moved
================  ===========================================================

For one rule, UNREADABLE is checked before NOT_ELIGIBLE and FULL. Every
status but OK has no effect: the directory, every visibility word, the leaf
counters, the overflow, the action table and the free list are as before the
command. The completion fields of a re-cut are given under Completion
record. An uncorrectable word read from one lane copy of a rule being moved
is read again from the other copy, so a rule is UNREADABLE only when both
copies are bad at the same slot. The location of an UNREADABLE rule is the
even slot of a pair when its even word is bad and otherwise the bad slot.
Read errors found by a re-cut are counted and logged like any other (see
Memory protection), and the words of S are not written back.

If both copies of a rule's slot turn bad after the re-cut has checked every
rule, the re-cut can no longer move it. The engine stops and the re-cut
completes with FATAL, like any uncorrectable control-memory error. The moves
made so far are invisible, so lookups keep their results.

The cleanup after the commit processes the batch as usual, then walks every
leaf of S and then every leaf of the new home in leaf order. The walk makes
the old epoch plane equal to the new one and frees the slots of S. It adds up
to 2 x LEAVES cleanup steps, and the next batch's commands wait for it as
they do for any cleanup. RECUT.pending is set from the OK completion until
the walk ends. A second re-cut in the same batch therefore completes with
TREE_NOT_EMPTY, while a re-cut written after the commit waits for the walk
and then runs.

The phase in RECUT shows a running re-cut: check (every rule is tried
against the spare without changing anything visible), clear (the spare's
bookkeeping returns to empty), and move. Lookups keep their fixed latency
throughout. RECUT.running falls shortly before an OK re-cut sets
RECUT.pending and changes the spare field, and all three changes come
before the completion record is written (see Registers). The completion record, not
RECUT, tells you whether a re-cut succeeded.

When both lanes are idle at least one cycle in every aligned 16,
scrubbing is off and no read of the re-cut tree's lane memories finds an
ECC error, a re-cut of a tree holding R rules in the epoch being built
completes within 48 x R + 4 x LEAVES + 1,024 cycles of the cycle it
starts in. Each rule needs at most three accesses to the re-cut tree's
lane memories (a read in each pass and its share of a visibility write), and
when both lanes are idle in the same cycle only one of them is served in
that cycle. With CONTROL.scrub_enable set, the bucket scrubbers can take an
aligned 16 from the re-cut's reads once per scrub tick and at most once per
re-cut read (see Memory protection), so with the lanes and memories as
above the re-cut completes within 80 x R + 4 x LEAVES + 1,040 cycles at
every SCRUB_INTERVAL. Table writes and the other work of the re-cut are not
delayed by the scrubbers.

A reset at any point of a re-cut or its cleanup walk leaves the block as any
reset does: no rules, every cut count 0, the spare back at tree TREES and
RECUT.pending clear.

Placement
---------

Placement is deterministic, so the location in every completion can be
predicted. The spare tree is never eligible for an insert or a modify.

A slot is occupied when it holds a rule visible in the active epoch or in the
epoch being built. A tree is eligible for a rule when the rule is fully
specified on each of the tree's cut bits for the rule's profile:

* at a value-and-mask bit, the mask bit is 1
* at bit j of a port field, (low >> j) equals (high >> j), so a range that
  crosses the bit by a single value is not eligible.

The leaf address gathers one bit per cut bit, which is the value bit of a
masked field or bit j of the low bound of a port. Cut bit i gives leaf address bit i, and
address bits at and above the count are 0. A tree with count 0 is eligible
for every rule at leaf 0.

1. Among eligible trees whose leaf has a free slot (an IPv4 rule) or a free
   aligned pair 2k, 2k + 1 (an IPv6 rule), take the leaf with the fewest
   occupied slots. A tie goes to the lowest tree.
2. Within that leaf take the lowest free slot, or the lowest free aligned
   pair.
3. Without such a leaf, take the lowest free overflow entry, or the lowest
   free aligned pair of entries.
4. Otherwise the command completes with FULL.

A modify is placed by the same rules while its old copy still occupies its
location.

Action entries
~~~~~~~~~~~~~~

Each copy of a rule, including the old copy of a modified rule until the
commit, holds one entry of the action table, which contains its action and
counter index. The table has 16,640 entries (16,384 rules and one batch of
256), numbered from 0, and ECC_LAST_ADDRESS reports this number for an
action table error.

Free entries are handed out in queue order:

* After reset the queue holds entries 0 to 16,639 in increasing order.
* Every insert or modify that completes with OK takes the entry at the head
  of the queue. No other command takes one.
* The cleanup after a commit appends the entries freed by that batch, in the
  ring order of its deletes and modifies that completed with OK. A delete
  frees the entry of the rule it removes, and a modify the entry of the old
  copy. An entry freed in a batch is therefore never handed out again before
  that batch's commit.

Counting from 0 after reset, the n-th insert or modify to complete with OK
takes entry n when n < 16,640, and the entry freed k-th (counting from 0)
when n = 16,640 + k.

The queue is kept in the action free list, one word per list position from
0 to 16,639, and ECC_LAST_ADDRESS reports the position for a free-list error.
After the initialization sweep, position p holds entry p. The k-th entry
freed since reset is written at position k mod 16,640, and the n-th entry
handed out is read from position n mod 16,640. The block reads the list
ahead of use and holds up to eight entries that it has read but not yet
handed out, so the word for hand-out n is read after hand-out n - 8 and
before hand-out n. An entry read with an uncorrectable error is never
handed out, and the update engine stops (see Memory protection).

Rings
-----

Command ring
~~~~~~~~~~~~

The command ring holds 2^CMD_SIZE descriptors, with CMD_SIZE from 1 to 15,
from CMD_BASE, which is 128-byte aligned because the block does not store
its bits 6:0 (they read as 0 whatever is written). Descriptor i is at
CMD_BASE + (i mod 2^CMD_SIZE) * 128. You write CMD_TAIL, a free-running 16-bit producer
index, and the block advances CMD_HEAD, the free-running index of the next
descriptor to execute. (CMD_TAIL - CMD_HEAD) mod 2^16 descriptors are
waiting.

The block fetches up to four consecutive descriptors in one read burst. A
burst never reaches past CMD_TAIL, the end of the ring or a 4 KB boundary,
so a short burst is issued where the ring allows no more. Up to 128
descriptors can be requested or buffered in the block at once, and at most
32 of them are requested and not yet received (see Memory port).

Completion ring
~~~~~~~~~~~~~~~

The completion ring holds 2^CPL_SIZE records, with CPL_SIZE from 0 to 15,
from CPL_BASE, which is
16-byte aligned because the block does not store its bits 3:0. Record i is at CPL_BASE + (i mod 2^CPL_SIZE) * 16. The block
advances CPL_TAIL, and you write CPL_HEAD as you consume records. The ring is
full when the records completed but not yet consumed, together with those
still buffered in the block or being written, number 2^CPL_SIZE. Then no
command completes until you free a record.

The block buffers up to 16 records and writes every record it holds in one
burst of up to eight, in ring order. A write burst never reaches past the end
of the ring or a 4 KB boundary. While four or more write bursts are
outstanding, a burst waits until it holds eight records or reaches the end
of the ring or a 4 KB boundary. Records therefore go out one at a time while
write responses are fast, and coalesce into longer bursts while they are
slow. When a burst's OKAY response arrives, CPL_TAIL advances by its records
and reads the new value from the cycle after the B handshake, which is the
event cycle of IRQ cause 0.

Memory port
~~~~~~~~~~~

Every transfer on ``m_axi_*`` is an INCR burst of full 16-byte beats (ARSIZE
and AWSIZE 4, WSTRB all ones) with ARCACHE and AWCACHE 0b0010 and ARPROT and
AWPROT 0. The port has no ID signals, so read data and write responses must
return in request order. A read burst is requested only when the block has
reserved buffer space for all of its data, so RREADY and BREADY are high
whenever the block is out of reset. WVALID can rise before AWREADY.

The fabric must accept these limits. A write burst counts as outstanding
from the cycle its valid rises until its response. Read descriptors are
counted one at a time, from the cycle their burst's valid rises until the
descriptor's own last beat, so a burst of four frees one place at every
eighth beat.

====================================================  ==========
limit                                                 value
====================================================  ==========
descriptors per read burst (8 beats each)             1 to 4
descriptors requested and not yet received            32
records per write burst (1 beat each)                 1 to 8
write bursts outstanding                              8
====================================================  ==========

At a read latency of L cycles the 32 descriptors in flight carry the fetch to
at most one descriptor every (L + 40) / 32 cycles or so, which is 11 cycles at
L = 300. Eight write bursts of up to eight records carry up to 64 records
per write latency, so at that latency the completions are not the limit.

Ring control
~~~~~~~~~~~~

Write the base and size registers while CONTROL.ring_enable is 0. Writes to
them while it is 1 are ignored. The head and tail indices return to 0 only on
reset. The completion writer uses the completion base and size current when
it issues each burst, and it still writes records after ring_enable is
cleared. Before you change the completion ring, wait until STATUS.engine_idle
is set and either CPL_TAIL equals CMD_HEAD or BUS_ERROR holds a write error.

Clearing ring_enable stops the ring as a bus error does, without setting
STATUS.ring_stopped or BUS_ERROR. The clear acts at the end of the write
cycle of the CONTROL write (see Registers, Access timing). A read burst can
still be requested in that cycle, so ARVALID of a new burst can rise up to
the cycle in which BVALID of the CONTROL write rises, and never after it. The
block drains the outstanding bursts and discards their data. A descriptor
already offered to the update engine is still executed, later ones are
dropped, and CMD_HEAD stays at the first of them. How far the engine has got
is not visible at the ports, so CMD_HEAD stops at a value from the one it
holds in the write cycle up to one past the last descriptor whose last beat
was received before the write cycle. The commands in the engine finish and
their completions are written. Setting ring_enable again resumes fetching at
CMD_HEAD once every read burst has drained.

STATUS.ring_running is set while the ring fetches. It rises when fetching
starts, at the earliest in the second cycle after the write cycle of the
write that sets ring_enable, and only once init_done is set, BUS_ERROR is
clear, every read burst has drained and the update engine has taken the
descriptor on offer to it. Apart from reset it falls in two cases:

* after a write that clears ring_enable, it reads 0 from the second cycle
  after the write cycle;
* after an R beat or a B response with SLVERR or DECERR that stops the ring,
  it reads 0 from the cycle after the handshake of that response.

A SLVERR or DECERR response on R or B stops the ring. STATUS.ring_stopped
and BUS_ERROR are set (bit 0 read error, bit 1 write error, bits 3:2 the
response) from the cycle after the handshake of the response,
BUS_ERROR_ADDR holds the burst address, and IRQ cause 1 is set.
ARVALID of a new read burst can rise up to the cycle of the handshake, and
never after it. The block drains the outstanding read bursts and discards
their data. A read error response that arrives while STATUS.ring_running is
clear is not reported. A descriptor already offered to the update engine is still
executed. Later descriptors, including the buffered ones, are dropped, so
CMD_HEAD stays at the first of them. Commands already in the engine finish.
After a read error their completions are still written. After a write error
they are dropped until you clear BUS_ERROR,
and those that complete after the clear are written from CPL_TAIL, so wait
for STATUS.engine_idle before the clear if you want every one of them
dropped. After a write error, AWVALID of a new write burst can still rise in
the cycle after the handshake, and no later one rises before the clear. That
burst and any burst whose data has started are completed on the bus, the
other buffered records are discarded, and no write response that arrives
after the error advances CPL_TAIL or reports an error. After the clear, new
write bursts wait until every earlier one has been answered, so you can
restart before then. To restart,
clear BUS_ERROR by writing 1s and set ring_enable again (0, then 1). A write
with a 1 in any of bits 3:0 clears all four bits, so a read error and a write
error are cleared together. The clear acts at the end of the cycle after the
write cycle, so BUS_ERROR and STATUS.ring_stopped read 0 from the second
cycle after the write cycle. An error response whose handshake falls in the
cycle after the write cycle is kept, and the clear then has no effect. One
whose handshake comes earlier is cleared with the rest, although it still
sets IRQ cause 1. Fetching resumes at CMD_HEAD and completions at CPL_TAIL,
so any record that reached memory after the error is overwritten.

Registers
---------

Registers are 32 bits wide. WSTRB is honoured per byte, and AWPROT and ARPROT
are ignored. Address bits 1:0 are ignored, so an access that is not word
aligned selects the register that holds its address. A read of an unmapped
address returns 0 with SLVERR, and a write to one is ignored with SLVERR.
Fields not listed read as 0.

======  ==================  ======  =========================================================
offset  name                access  fields
======  ==================  ======  =========================================================
0x000   ID                  RO      0x435A4143
0x004   BUILD               RO      3:0 TREES, 7:4 log2 LEAVES, 15:8 SLOTS, 24:16 OVERFLOW
0x008   CONTROL             RW      0 ring_enable, 1 scrub_enable
0x00C   STATUS              RO      0 init_done, 1 ring_running, 2 ring_stopped,
                                    3 engine_fatal, 4 engine_idle, 5 epoch_idle,
                                    6 batch_open
0x010   EPOCH               RO      15:0 active epoch
0x014   LIVE_RULES          RO      15:0 rules present in the epoch being built
0x020   CMD_BASE_LO         RW      command ring base bits 31:7, 6:0 read 0
0x024   CMD_BASE_HI         RW      command ring base bits 63:32
0x028   CMD_SIZE            RW      3:0 log2 of the ring entries
0x02C   CMD_TAIL            RW      15:0 producer index
0x030   CMD_HEAD            RO      15:0 next descriptor to execute
0x040   CPL_BASE_LO         RW      completion ring base bits 31:4, 3:0 read 0
0x044   CPL_BASE_HI         RW      completion ring base bits 63:32
0x048   CPL_SIZE            RW      3:0 log2 of the ring entries
0x04C   CPL_HEAD            RW      15:0 consumer index
0x050   CPL_TAIL            RO      15:0 next record to write
0x058   BUS_ERROR           W1C     0 read error, 1 write error, 3:2 response
0x05C   BUS_ERROR_ADDR_LO   RO      failing burst address bits 31:0
0x060   BUS_ERROR_ADDR_HI   RO      failing burst address bits 63:32
0x070   MISS_ACTION_LO/HI   RW      miss action bits 31:0 and 63:32 (0x074)
0x078   FAIL_ACTION_LO/HI   RW      fail action bits 31:0 and 63:32 (0x07C)
0x080   COUNTER_INDEX       WO      13:0 counter index, 31 clear
0x084   COUNTER_STATUS      RO      0 busy, 1 done
0x088   COUNTER_PACKETS_LO  RO      packet count bits 31:0
0x08C   COUNTER_PACKETS_HI  RO      7:0 packet count bits 39:32
0x090   COUNTER_BYTES_LO    RO      byte count bits 31:0
0x094   COUNTER_BYTES_HI    RO      15:0 byte count bits 47:32
0x0A0   ECC_CORRECTED       RO/WC   corrected errors, saturating at 2^32 - 1
0x0A4   ECC_UNCORRECTABLE   RO/WC   uncorrectable errors, saturating at 2^32 - 1
0x0A8   ECC_LAST_MEMORY     RO      13:0 memory ID of the last event, 16 it was
                                    uncorrectable
0x0AC   ECC_LAST_ADDRESS    RO      15:0 word address of the last event
0x0B0   ECC_INJECT          RW      13:0 memory ID, 16 double, 31 armed
0x0B4   ECC_INJECT_BITS     RW      9:0 first code-word bit, 25:16 second bit
0x0B8   SCRUB_INTERVAL      RW      15:0 cycles between scrub reads, 0 for every
                                    free cycle, reset value 256
0x0C0   CUT_SELECT          RW      3:0 tree, 8 profile
0x0C4   CUT_COUNT           RO      3:0 count of the selected cut set
0x0C8   RECUT               RO      3:0 spare tree, 8 running, 9 pending,
                                    13:12 phase (0 idle, 1 check, 2 clear,
                                    3 move)
0x0E0   IRQ_STATUS          W1C     one bit per cause, see Interrupts
0x0E4   IRQ_ENABLE          RW      same bits
0x0E8   IDLE_VIOLATIONS     RO/WC   windows without an idle cycle, both lanes summed,
                                    saturating at 2^32 - 1
0x100   CUT_POSITION[i]     RO      8:0 position i of the selected cut set, at
                                    0x100 + 4i for i = 0 to 11
======  ==================  ======  =========================================================

RO/WC registers clear on any write with at least one WSTRB bit set.
COUNTER_INDEX reads as 0 with an OKAY response. A write to a read-only
register changes nothing and is answered with OKAY, and only an unmapped
address answers SLVERR. Every RW register except SCRUB_INTERVAL
resets to 0, and so do the counts, the indices and the counter results
(COUNTER_PACKETS and COUNTER_BYTES), which keep 0 until the first counter
read completes.

STATUS.engine_idle is set when the update engine has no command in flight,
epoch_idle when the initialization sweep is done, no drain or cleanup is in
progress and no table write is waiting for an idle lookup cycle, and
batch_open when a counted command has executed since the last commit.

RECUT.running is set from the cycle a re-cut starts, and phase is 0 whenever
running is clear. RECUT.pending is set after a re-cut's OK completion until
the cleanup walk after the following commit ends, and the spare field changes
in the same cycle as pending rises. Count the first cycle in which running
reads 0 as cycle c. After an OK re-cut of tree S, RECUT reads as follows:

==========  =======  =======  =========
cycle       running  pending  spare
==========  =======  =======  =========
c - 1       1        0        old spare
c, c + 1    0        0        old spare
c + 2 on    0        1        S
==========  =======  =======  =========

The write burst that carries the re-cut's completion record starts (AWVALID
rises) in cycle c + 4 or later, and CPL_TAIL passes the record after the B
handshake of that burst (see Completion ring). After a re-cut with any other
status, running falls in the same way and pending and the spare field do not
change. A read in cycle c or c + 1 therefore shows an OK re-cut as neither
running nor pending, so learn the outcome of a re-cut from its completion
record. Once CPL_TAIL has passed that record, RECUT names the new spare.
CUT_SELECT may name any tree up to 15, and a tree above TREES reads count 0
and positions 0.

Access timing
~~~~~~~~~~~~~

The port serves one write and one read at a time, and the two channels are
independent. Each access acts in a single cycle that you can tell from the
port:

======  ==============================================================  ===========================
access  acts in                                                         response
======  ==============================================================  ===========================
write   its write cycle, the cycle after the later of its AW and W      BVALID rises in the cycle
        handshakes, or after the B handshake of the previous write if   after the write cycle
        that is later. The write lands at the end of this cycle.
read    its read cycle, the cycle after its AR handshake, or after the  RVALID rises in the cycle
        R handshake of the previous read if that is later. The read     after the read cycle
        returns the values held during this cycle.
======  ==============================================================  ===========================

A read therefore returns the value of a write when its read cycle is later
than the write cycle, which is when its RVALID rises after the BVALID of the
write. When the two cycles are the same, the read returns the old value. With
BREADY and RREADY held high, the first read to see a write is one whose AR
handshake comes one cycle after the later of the write's AW and W
handshakes. A read changes nothing. A write whose outcome depends on block
state (COUNTER_INDEX while busy, a base or size while ring_enable is 1) uses
the state of its write cycle, which is what a read in that cycle returns.

A few writes act on other registers or on ``irq`` later than the end of the
write cycle:

=================================  ==============================================================
write                              later effect
=================================  ==============================================================
CONTROL, clearing ring_enable      STATUS.ring_running reads 0 from the second cycle after the
                                   write cycle, see Ring control
BUS_ERROR, a 1 in bits 3:0         BUS_ERROR and STATUS.ring_stopped read 0 from the second cycle
                                   after the write cycle, see Ring control
CUT_SELECT                         CUT_COUNT and CUT_POSITION show the newly selected cut set from
                                   the second cycle after the write cycle
IRQ_STATUS, IRQ_ENABLE             ``irq`` follows one cycle later, see Interrupts
=================================  ==============================================================

Interrupts
~~~~~~~~~~

``irq`` is high in the cycle after any cycle in which IRQ_STATUS &
IRQ_ENABLE is nonzero, so it trails the two registers by one cycle. A cause
bit is set at the end of its event cycle and reads 1 from the next cycle. It
stays set until you write 1 to it. A clearing write removes the events of
the cycles before its write cycle, and an event in the write cycle or later
leaves its bit set.

===  ======================================================  ===========================================
bit  cause                                                   event cycle
===  ======================================================  ===========================================
0    a completion record has been written                    the cycle after the OKAY B handshake of
                                                             the write burst, in which CPL_TAIL also
                                                             advances
1    bus error, the ring has stopped                         the cycle after the handshake of the error
                                                             response, in which BUS_ERROR is also set
2    a correctable memory error was corrected                no fixed cycle at the ports
3    an uncorrectable memory error was seen                  no fixed cycle at the ports
4    the update engine has stopped with FATAL                no fixed cycle at the ports
5    a lane had no idle cycle in an aligned 16-cycle window  the third cycle after the last cycle of the
                                                             window, at the end of which IDLE_VIOLATIONS
                                                             counts it
===  ======================================================  ===========================================

Hit counters
------------

Each counter index has a 40-bit packet count and a 48-bit byte count. A
result with hit 1 and error 0 adds 1 packet and the lookup's length in bytes
to the counter index of the winning rule. Both lanes count, each in its own
bank, and each bank saturates. All counters are 0 after reset.

To read a counter, write COUNTER_INDEX with the index, and with bit 31 set to
clear it as well. COUNTER_STATUS.busy reads 1 and done reads 0 from the cycle
after the write cycle until the result registers hold the answer. In the cycle in which busy
falls, done rises and the result registers show the answer. The value is
the sum of both banks, saturated at 2^40 - 1 packets and 2^48 - 1 bytes. A
write to COUNTER_INDEX while busy is ignored, and so is one with no WSTRB
bit set. The bytes of an accepted write whose strobe is low are taken from
the last accepted COUNTER_INDEX write (0 after reset). A read-and-clear is
atomic with respect to hits. Every hit is counted once, either in the value
returned or in the counter left behind, including hits on consecutive
cycles.

Memory protection
-----------------

Every memory word carries SECDED check bits. A single-bit error is corrected
and counted in ECC_CORRECTED (IRQ cause 2). A double-bit error is counted in
ECC_UNCORRECTABLE (IRQ cause 3), and ECC_LAST_MEMORY and ECC_LAST_ADDRESS log
the last event of either kind. When CONTROL.scrub_enable is set, a scrubber
reads every word in cycles that lookups and table writes leave free and writes
corrected words back.

A lookup, a command or a counter update that reads a single-bit error uses the
corrected word and does not write it back, so the error stays in the memory
until the scrubber reaches the word or a table write replaces it. Every table
write replaces a whole word with fresh check bits, which clears an error of
either kind in that word. The cleanup after a commit rewrites, in both lane
copies, the leaf visibility word of every leaf that the batch changed.

ECC_LAST_ADDRESS holds the word address of the logged event within its
memory.

===============================================  ==============================
memory                                           word address
===============================================  ==============================
slot bank, leaf visibility, shadow visibility,   leaf
leaf counter
action table                                     action entry index
hit counter bank                                 counter index
rule directory                                   rule ID
action free list                                 list position
batch log                                        record position within the
                                                 batch (0 to 255)
descriptor buffer                                buffer entry (0 to 127)
===============================================  ==============================

The ring fetch keeps fetched descriptors in a 128-entry descriptor buffer until
the update engine takes them. The buffer is not scrubbed, because an entry
lives only that long. Descriptors take the buffer entries in ring order,
starting at entry 0 each time fetching starts, which is when ring_enable is
set after reset or after being cleared. The descriptor at ring index i
therefore takes entry (i - h) mod 128, where h is CMD_HEAD when fetching
started, and entry i mod 128 if ring_enable has not been cleared since it was
first set. ECC_LAST_ADDRESS reports this entry. An entry is read, and an
error in it reported, before the engine takes the descriptor, so a
descriptor dropped by a ring stop can still report an error.

A descriptor with a single-bit error is corrected and executes normally.
One with an uncorrectable error completes with BAD_COMMAND and no effect,
whatever its opcode reads as, so the host can write it to the ring again. It
never counts toward the batch, even when the batch is full, so its record
reports rule ID 0 and the batch count as it stood before it. The opcode field
of its record is as read back and may be corrupt.

Each scrubber (the banks of every physical tree, each lane's action table and hit
counter bank, and the control memories) starts one scrub read per
SCRUB_INTERVAL cycles. A read that finds its memory busy waits for the next
free cycle, and a scrubber holds at most one waiting read, so a busy memory is
scrubbed more slowly and never catches up in a burst. With SCRUB_INTERVAL at 0 or 1 a
scrubber reads in every free cycle, with two exceptions. The control memory
scrubbers (below) have one word in hand at a time. While a re-cut read
waits, the bucket scrubber of the first lane copy that the read may use
gives it the next free cycle after each of its own scrub reads, and the
held scrub read keeps its credit. The other lane copy's scrubber is not held
back, so at any interval a re-cut read loses a cycle that is free in both
lane copies only when both make a scrub read in it. A new value applies from the second cycle
after its write. While a hit counter bank sees no hits and no counter
requests, its scrub reads are exactly SCRUB_INTERVAL cycles apart (one cycle
at 0), one word each, in increasing address order.

The reset value of 256 suits lanes that are idle one cycle in sixteen. Table
writes and scrub reads share those idle cycles, and at 256 a scrubber takes at
most one of the sixteen idle cycles in each 256, leaving the others to table
writes. A full pass of a 16,384-word hit counter bank then takes 4.2 million
cycles, 12.6 ms at 333 MHz.

The control memories have two scrubbers of their own, which read only while
STATUS.engine_idle and STATUS.epoch_idle are both set. The epoch
controller's scrubber reads at most one word every three cycles (four after
a word with a single-bit error), and the rule directory's one word every four
cycles. Each
reads every word in turn, whether or not it holds live data, in this order:

================  ===========================================================  =========================
scrubber          words, in order, then from the first again                   reads per pass
================  ===========================================================  =========================
rule directory    rule IDs 0 to 32,767, and with each read one leaf counter    32,768
                  word of every physical tree, leaves 0 to LEAVES - 1 in turn
epoch controller  shadow visibility leaves 0 to LEAVES - 1 of tree 0, then     (TREES + 1) x LEAVES
                  of trees 1 to TREES (the spare included), free-list          + 16,896
                  positions 0 to 16,639, then batch-log records 0 to 255
================  ===========================================================  =========================

Both scrubbers start at the first word after reset and keep their place
while they wait for scrub_enable or the two idle bits. The descriptor buffer is not scrubbed (see
below).

A scrub read that finds a single-bit error writes the corrected word back
with fresh check bits, and the scrubber then moves to the next word. The
write-back never lands over newer data. When it is dropped, the word keeps
its error until the next pass or until a write replaces it.

==========================  =====================================================
memory                      the scrub write-back is dropped when
==========================  =====================================================
rule directory              never, because the scrub holds the directory from
                            its read to its write-back and a command's
                            directory read waits for it (at most four cycles)
leaf counter                the counter of that leaf is written after the scrub
                            read, or a counter of that tree is written in the
                            write-back cycle
shadow visibility,          that memory is written after the scrub read, it is
free list, batch log        read or written in the write-back cycle, or by then
                            scrub_enable or either idle bit is clear
==========================  =====================================================

A read of the word between the scrub read and the write-back gets the
corrected word and reports the error again, so one error can add 2 to
ECC_CORRECTED. A scrub read that finds an uncorrectable error writes nothing
back and stops the update engine (below), even when the word holds no live
data, such as a free-list position whose entry has been handed out, a
batch-log record beyond the open batch or the entry of an absent rule ID.
A scrub write-back is a write to its memory, so an armed ECC_INJECT for that
memory is applied to it.

The effect of an uncorrectable error depends on the memory:

==========================  =================================================
memory                      effect
==========================  =================================================
slot bank, visibility word  lookups that read it get the fail result in
                            the cases given under Results
action table                lookups whose winner uses the entry get the fail
                            result
hit counter bank            the error is reported and that bank's count of
                            the index restarts from 0 (see below)
directory, shadow           the update engine stops (see below): commands
visibility, free list,      from the first FATAL completion on complete with
batch log, leaf counter     FATAL and no effect, STATUS.engine_fatal and IRQ
                            cause 4 are set, and lookups go on with the last
                            committed rules until reset
descriptor buffer           the command read from that entry completes with
                            BAD_COMMAND and no effect, and later commands run
==========================  =================================================

A hit counter word with an uncorrectable error is taken as zero by the
operation that reads it, which reports the error once. A hit leaves that bank
holding the hit alone (1 packet and its length), a host read adds 0 for that
bank to the sum it returns and writes 0 back, and a scrub read writes 0 back.

A leaf counter holds the number of occupied slots of one leaf. Every insert,
delete and modify reads the counters of the leaves it places into or clears.

A command that reads an uncorrectable directory entry, shadow visibility word
or leaf counter completes with FATAL, and so does every later command. An
error that no command reads (a free-list read, a batch-log, shadow visibility
or leaf counter read of the cleanup after a commit, or any scrub read) is not
tied to a command. In both cases the engine stops a few cycles after the
read, and a command that takes effect before then completes normally. The
first FATAL completion can therefore be any command that had not completed
when the error was read, and it is never later than the command that read
it. Every command completes either normally with its effect or with FATAL and
no effect, and every FATAL completion follows every normal one.

A commit completes with OK when the epoch flips, before its cleanup reads
the batch log. An uncorrectable batch-log record, shadow visibility word or
leaf counter read by that cleanup therefore leaves the commit complete with
OK, and lookups use the whole committed batch until reset. An insert, delete
or modify after the commit that would take effect waits for the cleanup, so
it completes with FATAL and no effect. A command after the commit that would
change no table (one that would complete with DUPLICATE_ID, NOT_FOUND or
BAD_COMMAND) can still complete with that status if it completes before the
engine stops.

To test the error paths, write ECC_INJECT_BITS, then ECC_INJECT with the
memory ID and armed set. The next write to that memory takes the injection.
It flips the first bit, and the second bit too when double is set, and no
other write takes the same injection. Wait until armed reads 0 before you
write ECC_INJECT again.

A memory write takes the request that ECC_INJECT and ECC_INJECT_BITS hold in
its cycle, so a register write reaches the memory writes from the cycle
after its write cycle (see Registers, Access timing). Two kinds of memory
write have a fixed cycle at the ports. The descriptor buffer writes a
descriptor in the cycle of the handshake of its eighth R beat, when
STATUS.ring_running is set in that cycle and the ring does not stop in it.
A hit counter bank applies an injection one cycle ahead of its RAM write,
in the cycle after the result of a hit on its lane (25 cycles after the
lookup is presented). Its other writes (initialization, counter requests and
scrubbing) and the writes of every other memory have no fixed cycle at the
ports.

After a take, armed clears at the end of the take cycle for a hit counter
bank, and at the end of the next cycle for every other memory. ECC_INJECT
therefore reads armed 0 from the cycle after the take, or from the second
cycle after it. An ECC_INJECT write whose write cycle is the cycle in which
armed clears keeps its own value. In the cycle after a take, the memories
that share an injection port with the one that took it see no request.
These groups share a port:

* the slot banks and the leaf visibility of one lane and tree;
* the action table of one lane;
* the rule directory;
* the leaf counters of every tree;
* the shadow visibility of every tree, the action free list and the batch log.

The descriptor buffer and each hit counter bank have a port of their own. An
ECC_INJECT write with write cycle W that meets a take in cycle T has this
outcome:

==========  =====================================================================
W           outcome
==========  =====================================================================
T - 1 or    the memory write in T takes the new request when it names that
earlier     memory, and the old request is never taken
T           the memory write in T takes the old request. After a hit counter bank
            took it, the new request stays armed from T + 1. After any other
            take, the new request is armed in T + 1 only, a write in T + 1 to the
            memory it names takes it unless that memory shares the injection port
            of the one that took the old request, and armed reads 0 from T + 2
T + 1       the new request is armed from T + 2 until a write to its memory takes it
==========  =====================================================================

A memory ID is class in bits 13:10, lane in bit 9, tree in bits 8:5 and bank
in bits 4:0. The tree is a physical tree, the spare included. Control memories use lane 0 and bank 0, and tree 0 except the
shadow visibility and leaf counter memories, which use their tree. Code-word
bits [payload width - 1:0] are the payload in the package's struct layout,
least significant bit first, and the check bits follow. The descriptor
buffer's payload is 769 bits. They are descriptor bits 767:0 (words 0 to 23)
and then one bit that is set when any bit of words 24 to 31 is set, so its
check bits are code-word bits 779:769. A bit number at or beyond the code-word width
flips nothing, and the write still clears armed.

=====  =========================  ======================================
class  memory                     lane, tree, bank
=====  =========================  ======================================
0      slot bank                  lane, tree, slot
1      leaf visibility            lane, tree, 0
2      action table               lane, 0, 0
3      hit counter bank           lane, 0, 0
4      rule directory             0, 0, 0
5      shadow visibility          0, tree, 0
6      action free list           0, 0, 0
7      batch log                  0, 0, 0
8      leaf counter               0, tree, 0
9      descriptor buffer          0, 0, 0
=====  =========================  ======================================

A leaf counter word is addressed by its leaf and carries a 6-bit count in
code-word bits 5:0.

Error counts
~~~~~~~~~~~~

Every read that finds an error adds 1 to ECC_CORRECTED or ECC_UNCORRECTABLE
and is logged in ECC_LAST_MEMORY and ECC_LAST_ADDRESS. This includes a
lookup's read of a leaf of a tree out of service in its epoch, such as the
spare, although that error does not change the result (see Results). The memories of each
group below report at most one error a cycle, so errors that one group finds
in the same cycle add 1, to ECC_UNCORRECTABLE if any of them is
uncorrectable and to ECC_CORRECTED otherwise, and one of those memories is
logged:

* the slot banks and the leaf visibility of one tree in one lane, which a
  read of a leaf reads together
* the shadow visibility memories, the action free list and the batch log
* the rule directory and the leaf counters

The two lane copies of a tree's bucket memories, and the two hit counter
banks, share one report path that passes one report a cycle. When both lanes
report in one cycle, one report waits. Waiting reports are counted per lane
and kind and passed on one a cycle, uncorrectable before corrected, taking
the two lanes in turn from lane 0 after reset. A report is counted and
logged when it is passed on, so the counts can lag the reads by one cycle
for every report waiting ahead. A waiting report is logged with the location
of the latest report of its lane and kind.

Each lane holds a limited number of waiting reports of each kind:

===========================  ==============================================
memories                     waiting reports per lane and kind
===========================  ==============================================
slot banks and leaf          2^(log2(LEAVES) + 8) - 1, which is 16,383 at
visibility of one tree       LEAVES 64, 131,071 at 512 and 1,048,575 at 4,096
hit counter bank             32,767
===========================  ==============================================

A report that arrives while its lane's count of that kind is full, and is
not passed on in that cycle, is not counted. The tree limit holds every
corrected read that both lanes can make in a full scrub pass of LEAVES
leaves at the reset SCRUB_INTERVAL, even when every lookup of both lanes
reads a word with a single-bit error, so no such report is lost before the
scrubber corrects the word. With a longer interval, with scrubbing off, or
when lookups keep reading a word with an uncorrectable error, the count can
fill and ECC_CORRECTED or ECC_UNCORRECTABLE then counts fewer reads than were
made. A hit counter bank reports each error once, because every operation
writes its word back, so its limit is above the 16,384 words of a bank.

Concurrent requests
-------------------

These are the cases where two requests meet on one address or resource, and
the outcome you can rely on.

=============================================  ==========================================
requests                                       outcome
=============================================  ==========================================
a lookup and a table write to the slot or      the lookup's result depends only on its
visibility word it reads                       epoch, and batch writes and cleanup
                                               writes never change it
two commands on one rule ID in a batch         ring order, see Batches and epochs
a commit while the previous cleanup runs       the commit waits, then flips, and the
                                               result equals the commands run one at
                                               a time
a tree-cut next to an insert into that tree    ring order (an earlier insert makes the
                                               tree-cut TREE_NOT_EMPTY, and a later
                                               insert uses the new cut set)
a tree-cut just after a commit that emptied    the tree-cut waits for the cleanup and
its tree                                       completes with OK
a re-cut next to inserts, deletes and          ring order: commands before it act on S,
modifies of its tree's rules in one batch      and commands after it see the rules in
                                               the new home
a second re-cut in the batch of an OK re-cut   TREE_NOT_EMPTY
a re-cut just after the commit of another      it waits for that commit's cleanup walk,
re-cut                                         then runs
a scrub read next to a re-cut read of one      a scrub read that holds its credit goes
lane copy                                      first, and the first lane copy that the
                                               re-cut read may use then leaves its next
                                               free cycle to that read, see Memory
                                               protection
an insert or modify reusing a slot freed by    the slot is free for every command after
the last commit                                the commit
a host read-and-clear next to hits on the      each hit is counted once, in the returned
same counter                                   value or in the counter left behind
a scrub of a word next to a write to it        the write wins, and the scrubber never
                                               writes back stale data
a scrub of a hit counter next to hits or a     no hit and no clear is lost
clear
a scrub of a control memory word next to a     the scrub waits or drops its write-back,
read or write of that memory                   see Memory protection
entries freed by a cleanup and entries taken   queue order, see Action entries
by inserts and modifies
a write of MISS_ACTION or FAIL_ACTION next to  order free within 24 cycles of the write
lookups
a read and a write of one register             the read returns the new value when its
                                               read cycle is later than the write cycle,
                                               see Registers, Access timing
an IRQ cause event next to the write that      the bit stays set when the event cycle is
clears its IRQ_STATUS bit                      the write cycle or later, see Interrupts
events next to the write that clears their     the events of the write cycle are kept,
count (ECC counts, IDLE_VIOLATIONS)            so the count restarts at their number (up
                                               to 2 for IDLE_VIOLATIONS, whose lane
                                               windows end together)
a CMD_TAIL write during a fetch                the new descriptors are fetched later,
                                               and the order is free
a COUNTER_INDEX write while busy               ignored when busy is set in its write
                                               cycle, see Hit counters
an ECC_INJECT write near a memory's take of    set by the write cycle, see Memory
the armed injection                            protection
base or size writes while ring_enable is 1     ignored
a ring_enable clear next to a read burst       ARVALID of a new burst rises at the latest
request                                        in the cycle in which BVALID of the clear
                                               rises, see Ring control
an R or B error response next to a BUS_ERROR   kept, and the clear has no effect, when
clear                                          its handshake falls in the cycle after
                                               the write cycle, see Ring control
a write error response in the cycle that       the ring stays stopped until you clear
ring_enable is set                             BUS_ERROR and set ring_enable again
=============================================  ==========================================

Error cases
-----------

===============================================  =============================================
event                                            effect
===============================================  =============================================
command error (DUPLICATE_ID to BAD_COMMAND)      that status, no effect, later commands run
uncorrectable error seen by a lookup             fail result with error 1
uncorrectable error in a control memory          FATAL from then on, IRQ cause 4
AXI error response on fetch or completion write  ring stops, BUS_ERROR, IRQ cause 1
completion ring full                             commands wait, nothing is lost
lane without an idle cycle in a window           IDLE_VIOLATIONS, IRQ cause 5, results stay
                                                 correct
unmapped register address                        SLVERR, read data 0, write ignored
reset at any time                                everything returns to its reset state, and
                                                 no port takes a transfer until the reset
                                                 ends
===============================================  =============================================
