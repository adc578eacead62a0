Microarchitecture
=================

Chenzhou-ACL runs the lookups of each lane through a 24-stage pipeline, and
an update path writes the tables in the idle lookup cycles of both lanes.
Each unit keeps the contract given here at its ports, and you need this
guide when you change a unit or add a checker. What is seen at the block's own ports and
registers is specified in the Chenzhou-ACL interface specification. Shared
types, widths and stage numbers are defined in ``rtl/cz_acl_pkg.sv``, and
``rtl/cz_acl_top.sv`` shows every connection.

Clock, reset and naming
-----------------------

Every unit runs on ``clk`` and takes the synchronized reset ``rst_n`` from
the block control (``cz_acl_control``), which asserts asynchronously and
releases two cycles after the port reset. Control state is reset. Data
registers that are only read under a valid bit carry no reset. A signal that
crosses units is named ``source_destination_meaning``. The source or
destination ``top`` is one of the joins of the units' done and empty flags,
which the block control makes, and the destination ``all`` means several units
(``regs_all_scrub_tick``). A suffix ``_sK`` marks a value that belongs to the
lookup at stage K.

Lookup pipeline
---------------

A lookup presented at the lane port in cycle t is at stage K in cycle t + K.
The stage constants in the package name the stage whose logic does the work,
and a register written at the end of stage K feeds stage K + 1.

=====  ===================  =============================================
stage  unit                 work
=====  ===================  =============================================
0      key intake           register the lane inputs, epoch parity, and the
                            bypass flag (set while the initialization sweep
                            runs)
1      key intake           zero the bits outside the profile
2      tree index           gather the cut bits of each physical tree into
                            a leaf address
3      bucket match         pick the owner of the RAM port and register the
                            bank controls (the port schedule stage)
3      overflow array       compare every entry with the key
4      bucket match         the bank registers drive every slot bank and the
                            visibility RAM (the RAM read stage)
5      bucket match         register the raw code words
6      bucket match         SECDED correction
7      bucket match         field compare, pair combine, visibility
8-12   bucket match         priority tree, padded to reach stage 13
4-12   overflow array       priority tree, padded to reach stage 13
13-16  result resolver      best of the physical trees and the overflow,
                            error merge
17     result resolver      action table read stage
18-19  result resolver      register, then SECDED correction
20     hit counters         winner's counter index and length arrive
20-23  result resolver      miss and fail substitution, delay line
24     result resolver      result registers drive the port
=====  ===================  =============================================

Unit outputs that the table places at stage 13 are registered at the end of
stage 12, so the resolver sees every tree and the overflow in the same cycle
for every legal build. ``cz_priority_tree`` takes a ``LATENCY`` parameter that
pads its output with delay registers for this purpose.

The lookup side has one tree index output and one bucket match for each of
the PHYSICAL_TREES = TREES + SPARE_TREES trees, so the spare is looked up
like any tree and yields no candidate while none of its slots is visible.
At stage 13 the resolver drops the candidate and the error flag of every
tree out of service in the lookup's epoch. It picks the epoch controller's
``tree_in_service`` mask of the lookup's parity, which it carries from stage
3 with the tag. A lookup that reads a leaf visibility word with an
uncorrectable error in the spare or in a tree that a committed re-cut has
emptied therefore keeps its result, and the bucket match still reports the
error. Both lanes take the same mask, which comes from flops.
The resolver reduces PHYSICAL_TREES + 1 candidates (10 at the maximum build)
in the RESOLVE_LEVELS_MAX levels of stages 13 to 16. An elaboration check
in ``cz_result_resolver`` stops a build whose candidates need more levels,
so the latency of 24 cycles holds at every build.

A lane RAM is written only in a cycle in which no lookup of that lane reads
it at the RAM's read stage (stage 4 for bucket RAMs, stage 17 for the action
table). A lookup with the bypass flag reads no RAM and yields a miss with no
error, and a lookup whose winner is a miss or an error reads no action
entry, so the action table can be written beside it.

Lane write queues
-----------------

Each ``cz_bucket_match`` holds two ``cz_write_queue`` instances of
``tree_code_write_t``, one per lane, and each ``cz_result_resolver`` holds
one of ``action_code_write_t``. A push goes to both lanes' queues in the same
cycle, so a pusher checks ``push_full`` (either lane full) first. A bucket
lane retires its head in the first cycle with no lookup at its port schedule
stage and writes it one cycle later, and a resolver lane retires its head in
the first cycle with no lookup at its read stage. ``queues_empty`` is set
when both lanes have retired every entry, which is how the epoch controller
knows that a batch has landed.

A tree write always writes the visibility word of its leaf. When
``slot_write`` is set it also writes ``code_low`` to ``slot`` and, with
``pair`` set, ``code_high`` to ``slot + 1``. ``slot`` is even for a pair.
The update engine and the epoch controller's cleanup are the two pushers.
The cleanup pushes only while the engine is held off, and its encoded
writes pass through the engine's back end, which merges them with its own.
The back end picks its own lane write whenever it pushes and the cleanup's
otherwise, so that each input from the epoch controller passes a single
gate to the engine's outputs. For the overflow write the cleanup also sends
the valid of its next cycle (``overflow_write_next``), which the back end
registers into a copy of the cleanup's valid flop and uses as the select,
so that no select reaches every bit of the write from a port. The update
checker asserts that the two never push, nor write the overflow array, in
the same cycle, and that the copy equals the cleanup's valid in every
cycle.

Slot words and matching
-----------------------

A rule is held as value and mask over the key (``rule_t``). At port
positions the value holds the low bound and the mask the high bound. A slot
word holds one 160-bit key half. An IPv4 rule uses half 0 in one slot, and an
IPv6 rule keeps half 0 in slot 2k and half 1 in slot 2k + 1. A slot compares
its half of the key (half 0 for IPv4, half 0 or 1 for IPv6 by slot parity) as
masked equality on the profile's masked fields and as low <= key <= high on
the two port fields of that half. A candidate exists at slot s when the slot
is visible in the lookup's parity, its profile equals the lookup's, and it
matches. For IPv6 both halves of the aligned pair must match, and the
candidate is formed at the even slot only. The overflow array applies the
same rules to its entries.

The overflow array is built from groups of eight entries
(``cz_overflow_group``). Each group stores its entries, compares them with
both lanes' keys at stage 3 and reduces its matches over the first three
levels of the priority tree. The array then reduces the group winners of
each lane over the remaining levels. The levels are the same as those of
one tree over all entries, so the winner and its stage do not depend on the
grouping.

The bucket match error flag is set when the lookup reads a visibility word
with an uncorrectable error, or when a slot that is visible in the lookup's
parity has one. Errors in invisible slots are counted but not flagged.

Bucket RAM port
---------------

Each lane of a bucket match (``cz_bucket_lane``) contains only the bank
groups and the lane control. A bank group (``cz_bucket_bank_group``)
contains two slot banks with their port registers, the RAM wrappers with
their SECDED decode, the corrected word registers and the slot compare of its
two slots, so an IPv6 pair never crosses a group. The lane control
(``cz_bucket_control``) contains the write queue, the port schedule, the
visibility RAM with its port registers and SECDED decode, the key pipeline
and key copies, the sweep and the scrubber, the ECC event logic and the
priority tree. Both are layout tops. The lane control drives the stage 3
bank controls of every group from its port schedule without a register, and
the groups register them, so the path from ``in_valid_s3`` to the bank
enable registers crosses the boundary between the two.

The port of the next cycle is decided at stage 3 and registered per bank.
Every bank, and the visibility RAM, has its own copy of the enable, write,
address and write code registers, so one register drives only the macros of
its bank (four ``fakeram7_256x256`` at the default build). The owner is, in
order of priority:

1. a lookup at stage 3 that is not a bypass lookup, which reads every bank
2. the initialization sweep, which writes the all-zero code word
3. the write queue head, which writes its visibility word and its slot or
   slot pair
4. the scrubber's write-back of the corrected code word it kept
5. a scrub read of a whole leaf, which needs a scrub credit or tick
6. a re-cut read of one bank group (see Re-cut read port)

Only the first choice depends on the lookup valid. The write code of the
next write is picked from registered state alone (the sweep flag, the queue
head and the scrubber state) and loaded whenever a write is pending, so the
lookup valid reaches only the enable and address registers. A bypass lookup
reads no RAM, so it does not hold off the sweep.

The scrubber visits one leaf at a time. It reads the whole leaf, writes back
one corrected word per read, and reads the leaf again after each write-back.
The lane control keeps a mask of the banks taken in the visit
(``scrub_taken_q``, BANKS bits with BANKS = SLOTS + 1). A read picks the
lowest corrected bank outside the mask and adds it to the mask, and the visit
ends at the first read that finds no corrected bank outside it. Each group
keeps the corrected word of its lowest corrected bank outside the mask, which
it receives as ``hold_skip_s6``, and the lane control writes back the word of
the bank it picked. Every single-bit error found in a leaf is therefore
written back once within that visit unless its write-back is dropped. Scrub reads
are paced by ``scrub_tick`` as described under Memories and protection, and
every read of a visit takes a credit. Each lane control reports one ECC
event per read, uncorrectable before corrected, and the bucket match merges
the two lanes' reports in ``cz_ecc_event_merge`` (see Memories and
protection).

A visit is bounded so that the walk cannot stay on one leaf. A bank enters
the mask when it is picked, so a write-back that is dropped because a write
was pushed after its read counts like one that was written, and the bank is
not picked again in that visit. Each read but the last adds one bank to the
mask, so a visit takes at most BANKS + 1 reads and BANKS write-backs (10 and
9 at the minimum build). A word with a stuck bit reads corrected after its
write-back too, but it is in the mask by then, so it takes one write-back and
the banks above it in the same leaf are still written back in that visit.
A leaf whose write-backs keep being dropped under continuous table writes
leaves its errors to the next pass.

The mask adds one AND gate ahead of the lowest-bit select, at stage 7 in the
lane control and at stage 6 in each group, and it comes straight from a flop
in both. The scrub pick therefore keeps its stages.

An injection is taken by the write that lands in the RAM, and the lane
reports ``inject_taken`` in the next cycle. In that cycle the injection is
still armed in the register block, so the lane masks it, and no second write
can take it.

Re-cut read port
----------------

The re-cut sequencer reads the slot words of the tree being re-cut through
a read port of that tree's bucket match. A request names one bank group (a
leaf and an even slot) and the lane copies that may serve it. Both words of
the group come back corrected, with an uncorrectable flag per slot, so an
IPv4 rule in an even or odd slot and an IPv6 pair each take one read.

===============================  =========  =======================================================
port                             direction  use
===============================  =========  =======================================================
``recut_read_valid``             input      request, held until ``recut_read_ready``
``recut_read_lanes``             input      lane copies allowed to serve it (``2'b11`` lets either)
``recut_read_leaf``              input      leaf of the group
``recut_read_slot``              input      even slot of the group (bit 0 is ignored)
``recut_read_ready``             output     the request queue has room, from the count register
``recut_data_valid``             output     words of the oldest request, one request per cycle
``recut_data_lane``              output     lane copy that served it
``recut_data_word``              output     corrected payloads of slots 2k and 2k + 1
``recut_data_uncorrectable``     output     per slot, the word was uncorrectable in that lane copy
===============================  =========  =======================================================

The bucket match's shared unit (``cz_bucket_shared``, which also merges
the two lanes' ECC events and joins their status flags) queues up to two
requests (``recut_entry_q``) and serves the head on the first lane that its mask allows and whose lane control
reports ``recut_free``. A lane is free for a re-cut read in a cycle with no
reading lookup at stage 3, after the sweep, with no write pending (queue
head or scrub write-back) and no scrub read ready to issue. A scrub read
whose credit waits normally goes first, so at the reset interval the re-cut
read gives up at most one free cycle in 256.

At SCRUB_INTERVAL 0 a credit is always ready, and the scrubber would take
every free cycle that the lookups leave, so a re-cut read could wait
forever. Each lane control therefore sets ``recut_turn_q`` with every scrub
read and, while it is set, holds its next scrub read back for one free cycle
if the bucket match reports a waiting head for that lane
(``lane_recut_wait``). Only the first lane that the head's mask allows is
told, so a head that either lane may serve slows the scrubber of lane 0
alone. The scrubber then gets at least every second free cycle, and a scrub
read held back this way keeps its credit, so at the reset interval it is
late by one free cycle at most and its interval still holds. The read
enables the two slot banks of the group, not the visibility RAM, and writes
nothing back.

Requests are served one a cycle and return in request order. The words
reach the group's corrected word registers at stage 7 and are registered in
the bucket match one cycle later, so ``recut_data_*`` is valid exactly 5
cycles after the cycle in which the lane control scheduled the read, and at
least 6 cycles after the request was taken. The re-cut sequencer merges
the words of every tree, each gated by its own ``recut_data_valid``, and
registers them (``data_*_q``), 7 cycles after the schedule. A re-cut read
reports corrected and uncorrectable errors as ECC events like a lookup
read, with the leaf of the read as the address.

The address and the bank enables of the read are picked from registered
state (the queue head and the lane control's pending work), so the read
adds no path from the lookup valid beyond the enable and address registers,
the queue pop and the read valid flops that follow the read to stage 7.
Lane 1's grant waits for lane 0's ``recut_free``, which makes
``in_valid_s3`` of lane 0 reach the bank enable registers of lane 1 through
a few gates in the bucket match. This path crosses from one lane control to
the other lane's bank groups, and its timing must be checked where the
lanes are assembled.

A bypass lookup reads no RAM, so a re-cut read can share its cycle. Its
compare at stage 7 sees a clear read flag and yields no candidate and no
error, so the words of the re-cut read never reach a lookup result.

Update path
-----------

The register port is split in two. ``cz_axil_subordinate`` captures the
AXI4-Lite channels, in either order, and hands ``cz_regs`` one write (word
index, data, byte strobe) and one read (word index) at a time. ``cz_regs``
decodes the word index and holds the register bank, the idle-window counter,
the interrupt logic and the read multiplexer. The memory protection
registers (ECC_CORRECTED to SCRUB_INTERVAL) sit in ``cz_protection_regs``,
which takes the decoded write strobes and returns each register's value to
the multiplexer. It holds the injection request, the scrub interval counter
that makes ``scrub_tick``, and ``cz_ecc_log``, which sums the ECC events of
every unit, counts them and keeps the location of the last one.
``cz_regs`` reads back the cut sets of every physical tree for CUT_SELECT, and
it builds RECUT from the engine's ``spare_tree`` and ``recut_phase`` and the
epoch controller's ``recut_pending``.

``cz_ring_fetch`` delivers parsed ``command_t`` values to
``cz_update_engine`` on a valid/ready handshake and takes ``completion_t``
values back in order. It only wires its two parts, which are laid out as
separate tops and split the AXI4 manager by channel.

==========================  ====================================================
part                        work
==========================  ====================================================
``cz_descriptor_reader``    ring state and BUS_ERROR, CMD_HEAD, the AR and R
                            channels, the descriptor buffer and the command
                            register toward the engine
``cz_completion_writer``    completion ring space, the record buffer, CPL_TAIL
                            and the AW, W and B channels
==========================  ====================================================

A write error stops the ring. The reader therefore watches the B channel
itself and takes from the writer only the address of the burst waiting for its
response and ``write_drain_q``, both from flops, so no path runs from a port of
the ring fetch through both parts. The reader stops the ring in the cycle of
the error response and keeps the first error, as it does for a read error.
Responses that arrive while ``write_drain_q`` is set, and read beats that
arrive while the ring is not running, belong to bursts issued before the stop.
Their errors are ignored, because the host may already have restarted the ring
and a late error would stop it again. Each part opens its own ports one cycle
after reset.

The parts keep their transfers in three ``cz_update_fifo`` queues of flops
and in the descriptor buffer (``cz_descriptor_buffer``), a queue in a
SECDED-protected 1R1W RAM of 128 words. The RAM answers two cycles after a
read, so the buffer reads ahead into a head queue of four flop entries and
hands the engine one descriptor per cycle.

=======================  ========  =======  ====================================
queue                    part      entries  contents
=======================  ========  =======  ====================================
``u_read_bursts``        reader    32       address of each read burst in
                                            flight, for BUS_ERROR_ADDR
``u_descriptor_buffer``  reader    128      beats 0 to 5 of each descriptor and
                                            one flag that ORs beats 6 and 7
                                            (RAM)
``u_record_buffer``      writer    16       packed completion records waiting
                                            to be written
``u_write_bursts``       writer    8        address and record count of each
                                            write burst waiting for its
                                            response
=======================  ========  =======  ====================================

A read burst of up to four descriptors is issued when the descriptors it
covers, those already requested and those in the buffer fit in 128 entries,
and the descriptors requested and not yet received stay within 32, so read
data always has a place and RREADY stays high. The 32 in flight set the
steady fetch rate, about one descriptor every 11 cycles at 300 cycles of read
latency. The rest of the buffer matters after the engine has waited for a
long cleanup. The buffer is full by then, and the next read returns only one
latency after the engine starts taking descriptors again. The engine issues
at most one command every two cycles, so 128 buffered descriptors last at
least 256 cycles, and a commit just past them arrives within 64 cycles of the
batch's last write. With 32 entries the engine ran out after about 170
cycles, and the commit of the next batch arrived 108 cycles after that
batch's last write in the latency run of the update-rate test.

Beats 6 and 7 of a descriptor are reserved in every layout, so only their OR
is kept. The descriptor is parsed from the buffer head into a command
register, which keeps the head queue mux and the parse off the engine's
input paths.
After a stop the buffer is emptied one entry per cycle, and a restart waits
until it is empty and every requested descriptor has returned.

A write burst takes every buffered record up to eight, the ring end and the
page, and is issued once the previous burst's W beats have gone. Once four
bursts are outstanding, only a burst that cannot grow is issued. Without that
rule, single-record bursts can take all eight slots at 300 cycles of latency,
and the record buffer then fills within one latency and stalls the engine on
its completions. While
responses are slow the records pile up, so each burst grows and the record
rate keeps up with the engine. A write
error empties the record buffer outside a burst, and ``write_drain_q`` holds
completions back until every burst has answered.

``completion_ready`` comes from flops only. The ring full flag is registered
from the take index of the next cycle and CPL_HEAD of this one, so a record
freed by the host lets the next completion in one cycle later than an
unregistered flag would, and the ring is never overfilled.

The engine keeps the tree cut configuration in flops (output ``cut``) and
starts a command at most every second cycle. Every per-tree structure of the
engine exists for the ``TREES + 1`` physical trees: the cut sets, the
eligibility and leaf of each tree, the shadow ports, the lane write queues,
the leaf counters and the queue credits. The spare is the one tree that
ordinary commands never fill. It is built from four parts,
each of which is synthesized and laid out as a top of its own, and
``cz_update_engine`` only wires them together.

=====================  ======================================================
part                   work
=====================  ======================================================
``cz_update_front``    decode, the payload FIFO, the move FIFO, the re-cut
                       barrier, the rule-ID interlock, the rule directory
                       (``cz_rule_directory``) and its read, and the engine's
                       idle, initialization and ECC event outputs
``cz_placement``       tree eligibility, the leaf counters, the placement
                       decision and the spare register
``cz_update_recut``    the re-cut sequencer: the walk over the re-cut tree,
                       its reads through the bucket match and the moves
``cz_update_back``     a two-entry queue of commands with their directory
                       entries, issue and the back pipeline
                       (``cz_update_issue``), stage 6 (``cz_update_write``),
                       the lane write queues and free index buffer
                       (``cz_update_lanes``), and the engine's fatal flag
=====================  ======================================================

Inside the back end, ``cz_update_issue`` holds the status check before
placement, the leaf interlock, the queue credits, the barriers, the commit
handshake and the back pipeline registers. ``cz_update_write`` holds
stage 6: the final status, the shadow, directory, overflow and lane writes,
the batch log, the live-rule count and the completion FIFO. A command enters
the back pipeline at stage 0 and moves one stage per cycle:

=====  ==================================================================
stage  work
=====  ==================================================================
0      issue, shadow read and leaf counter read request
1      leaf counter RAM read (the request is registered ahead of the RAM)
2      shadow data
3      decision, first cycle: free slot per tree and free overflow entry
       (placement), leaf counter data
4      decision, second cycle: least-filled leaf, with a counter write of
       this cycle forwarded (placement)
5      decision in the placement's output flops, registered by the back
       end, and the command's leaf counter error flag
6      final status, directory, overflow, lane, action and batch log
       writes, leaf counter write, completion
7      shadow write, and the second overflow write of a modify that moves
       from one overflow entry to another
=====  ==================================================================

The front end hands each command to the back end's queue as an
``engine_lookup_t`` (the decoded command and its directory entry) with the
eligible trees and the leaf per tree beside it. Issue therefore starts from
flops of its own part, and the back end reports the rule IDs in its queue to
the front end's interlock with those of its pipeline. The payload FIFO stays in the front end, and its head
(``payload_head``) is a port of both parts.

Each part is timed against the block's port budgets, which leave about 550 ps
for a path from an input to an output. A flag from a neighbouring part that
gates an output is therefore registered in the receiving part first, and
the pipeline waits where the extra cycle could matter:

==============================  ============================================
flag                            registered use
==============================  ============================================
directory error                 each command carries its own entry's error
                                from the front end (``lookup_uncorrectable``)
                                and issues FATAL, the back end's copy of
                                ``directory_fatal`` stops the engine one
                                cycle later
``placement_fatal``             stops the engine one cycle later
leaf counter error              taken from the placement at stage 5
                                and registered, so it stops the command at
                                its own stage 6 as before
``tree_empty``                  a tree-cut also waits one cycle after the
                                back pipeline drains
``epoch_busy``, ``epoch_idle``  issue, the lane queues and the free index
                                prefetch see them one cycle late, and the
                                prefetch also stops while a commit waits
``match_push_full``             a tree pushed in the last cycle is skipped
``epoch``                       stage 6 and the completions, because the
                                epoch changes only while a commit holds the
                                pipeline empty
``spare_tree``                  issue, a cycle late. A command behind a
                                re-cut issues at least five cycles after the
                                swap
``recut_pending``               issue of a re-cut, a cycle late
re-cut fatal flag               stops the engine one cycle later
re-cut completion               pushed one cycle after the sequencer's
                                ``done_valid``, with the swap
move result                     registered in the back end before it
                                reaches the sequencer
``directory_write``             the front end writes the directory a cycle
                                after stage 6, and its busy IDs hold the rule
                                ID for that cycle
==============================  ============================================

The cleanup starts in the cycle of ``commit_done``, while the commit still
holds issue and every lane queue is empty, so nothing starts in the cycle
before the engine sees ``epoch_busy``. The update checker asserts this and
that a tree-cut issues on current ``tree_empty`` flags. The front end moves a
command from decode into its front stage only when that stage is empty, so
``command_ready`` and ``rule_valid`` come from its own flops. That is one
command in two cycles, the rate at which issue takes them. The front end also
registers the back end's busy rule IDs and queue count for its interlock, and
adds the command it pushed in the last cycle to both, because a rule ID enters
that list only through that push.

The placement registers its decision at the end of stage 4, with the filled
slots decoded as a mask (``decision_fill``) and the filled overflow entries
as another, which it keeps. The back end registers the decision again at the
end of stage 5, so no decision port reaches a stage-6 write or an output of
the back end. Stage 6 sets the filled slots from the registered mask, and a
modify clears its old slot only once it is placed.

A later command must see the effect of every earlier one on a leaf, an
overflow entry and a rule ID:

* Leaf: issue holds a command that reads or writes a leaf (its candidate leaf
  in each eligible tree, or its old leaf) that a command at stages 1 to 6
  also reads or writes. The shadow RAM has one port, and stage 6 falls in the
  same phase as entry, so the stage-6 shadow write is registered and lands
  at stage 7. The next command that may read that leaf enters one cycle after
  stage 7.
* Overflow entry: the entries are not interlocked. The decision reads the
  overflow visibility at stage 3, when the command ahead of it may be at
  stage 5 and the one before that may have a second overflow write at
  stage 7. The back end applies the stage-7 clear and a stage-5 delete's
  clear to the view it sends (``decide_visibility``). The stage-5 command's
  fill and a modify's clear depend on its decision, which is still in the
  placement's output flops, so the placement applies them itself. The back
  end reports from flops whether that command takes its fill
  (``decided_fill_ready``) and which entries its modify frees once placed
  (``decided_move_free``). The fill goes last, because it may take an entry
  that the stage-7 clear frees. The stage-5 command's status is checked as
  stage 6 will check it, except for the fatal flag, which stops the reading
  command as well.
* Rule ID: the front end holds a command whose rule ID is in its directory
  read, in the back end's queue or at stages 0 to 6, and the directory write
  of stage 6 lands one cycle later while the registered busy list still
  holds the ID.

A commit, a tree-cut and a re-cut wait until stage 7 is empty as well.

The engine pushes one tree's lane write per cycle. The tree is picked by a
rotating priority. A one-hot priority register selects the first ready tree
at or after it, found with a find-first-set over the ready vector written
twice side by side (so the search wraps), and the priority moves to the tree
after the one granted. A tree whose queue is full or empty is skipped, so no
tree waits behind a full one, and a ready tree is granted within ``TREES``
grants. The full flags are a cycle old, so a tree pushed in the last cycle is
skipped as well.

A command takes its tree-lane queue entries and its free action index as
credits at issue, so stage 6 never waits. Credits are taken in every tree the
rule is eligible for, because the tree is not known until stage 4. One full
lane queue can therefore hold back an insert that another tree would take.
Issue masks the spare out of an ordinary command's eligible trees, so no
credit, shadow read or interlock of such a command involves the spare.

The epoch controller owns the shadow visibility RAMs, one per physical tree
(the spare included), each
``LEAVES`` words of ``2 * SLOTS`` bits with parity 0 in the low half. The
engine reads and writes them through per-tree ports with a read latency of
two cycles (``shadow_read_data`` is valid two cycles after ``shadow_read``).
The engine uses these ports only while ``epoch_busy`` is low. The epoch
controller also owns the action free list (a prefetched head in
``free_index`` while ``free_available`` is set, taken by ``free_pop``) and the
batch log (one ``batch_record_t`` per ``log_push``).

The engine prefetches up to four free action indices into its own buffer
(``cz_update_lanes``), and the epoch controller reads up to four more ahead
of use (``FREE_LIST_READ_AHEAD``), so up to eight entries are outside the free
list at any time. They
are still free, because only the engine takes from the list. A check that
counts the free list after cleanup must allow for them (``ACTION_ENTRIES``
minus live rules minus the entries held in the two buffers).

``cz_placement`` keeps the leaf counters and the occupied-slot count of each
physical tree in flops for tree-cut. Each tree's counters sit in a
``cz_placement_counter``, which holds one ``cz_ecc_ram_1r1w`` of ``LEAVES``
words with a 6-bit count each, its request register and the stage flops that
follow each read to its write. A command requests the counter of every leaf it
reads the shadow word of, in the same cycle, and writes the new count at
stage 6, one cycle before its shadow word lands. A release from the cleanup requests its
counter and writes it four cycles later. The request is registered before it
reaches the RAM, so the read address pins of a tree's macros (32 at the
maximum build) hang on one flop and not on the engine's issue logic or the
release port. The write address and data are picked by the stage flags
alone, and the adjust compare gates only the write enable, so the adjust
ports stay off the write address pins. The counter data therefore comes at stage 3, and a bad counter
read by a command is carried to its stage 5 inside the placement
(``count_read_uncorrectable``) and registered by the back end. The port inputs never collide, because a
release comes only while ``epoch_busy`` is set, the engine starts no
state-changing command then, and the commit before it waited for an empty
pipeline. A write in the request cycle lands before the RAM read, and every
count held between the read and its write takes any write to the same leaf
made after that, including a write in the read's own cycle, which the RAM
does not return. The decision's second
cycle also takes a write of its own cycle, and it compares the counts of
every pair of candidate trees at once, so that a forwarded count passes one
comparator before the choice. A command therefore sees the
count left by every release and by every command that started two or more
cycles before it, without relying on the leaf interlock. The engine starts a
command at most every second cycle, so that is every earlier command. The
placement testbench starts its commands at the same rate. The counters are swept to the all-zero code word after reset
and ``engine_init_done`` waits for that sweep.

The placement also holds the spare register (``spare_tree``), which is reset
to tree ``TREES`` and takes ``spare_swap_tree`` in a cycle with
``spare_swap``. A one-hot copy of it, kept in flops beside it, masks the
trees in the decision's first cycle, in parallel with the free-slot search,
so the mask adds no level to the decision's path. An insert or modify never
places into the spare. A move or check move, flagged by ``issue_move`` at
its stage 0 and carried in the placement's own flops to stage 3, may place
only into the spare and never into the overflow. The spare's room counts the
slots set in either plane, as for every tree. The decision reports
``decision_not_eligible`` for a move whose rule the spare's cut set cannot
take, and ``decision_full`` when the spare's leaf has no free slot or aligned
pair. The two are never set together. Eligibility at decode covers every
physical tree and is not masked, so the engine can take the spare's
eligibility of a move from the same port.

``counter_clear`` writes zero to the spare's counter of ``counter_clear_leaf``
and sets the spare's occupied-slot count to zero. The request is registered
and goes through the same write selection as a counter write, one cycle
later, so a scrub read of that word in flight does not write the old count
back. You must issue a clear only when no command or release is between its
counter read and its counter write. The sequencer clears the spare while the
pipeline is empty, and ``cz_placement_checker`` asserts this.

The directory's scrubber paces the counter scrub. Each directory scrub read
(``scrub_step``) also reads the next counter word in every tree, unless a
command or release reads a counter in that cycle. A corrected word is written
back three cycles after the request unless a counter write reached that word in between or
takes the write port in that cycle.

An uncorrectable error in the directory, in a leaf counter or in any RAM of
the epoch controller stops the engine (``engine_fatal``). A command that reads
an uncorrectable counter carries the error to its stage 6 like a bad shadow
word, and a counter read by a release or the scrubber raises the placement's
registered ``fatal`` one cycle after the data. A command at stage 6 one
cycle after the error is reported, or later, completes FATAL with no effect,
and so does every command behind it. Its completion reports the batch count of the
commands that took effect before it. The epoch controller's ``epoch_fatal``
enters the engine through the engine's own fatal flop in the same way, so
that no input port drives the stage-6 write enables, and a command at stage 6
in the cycle a flag rises completes with its own status and effect. A bad
shadow word or leaf counter read by a command does not depend on these flags,
because the command carries the error to its own stage 6. The shadow write of
a command at stage 6 in that cycle still lands in the next one.

A commit is a barrier. When the engine pipeline is empty and every earlier
command has pushed its writes, the engine raises ``commit_request`` and holds
it. The epoch controller accepts when it is idle and ``queues_empty`` is set
and the overflow writes are done, increments the epoch, and pulses
``commit_done`` in the cycle the new epoch appears. ``busy`` stays set from
the flip until the cleanup has pushed its last lane write and returned its
last action entry. ``idle`` is set when no drain or cleanup is in progress
and every cleanup write has landed. The engine starts no state-changing
command while ``busy`` is set, and a tree-cut waits for ``idle``.

The drain lasts ``DRAIN_CYCLES`` after the flip. The cleanup walks the batch
log. For each logged location it reads the shadow word, sets the old
parity's plane equal to the new one, writes the shadow word back, pushes a
visibility-only lane write for that leaf, and reports the number of slots
that became free on ``release_*`` so the placement counters decrement. For
overflow locations it writes the visibility bits through
``overflow_write``. Logged action entries return to the free list.

A re-cut that completes with OK pulses ``recut_done`` with the tree it
emptied (``recut_old_tree``) and the new home (``recut_new_tree``). The
controller keeps both and holds ``recut_pending`` until the walk of the next
cleanup ends, and the engine refuses a second re-cut while it is set. That
cleanup processes the batch log first. In the cycle after the last record has
left the record buffer, the walk starts, and it steps through leaves 0 to
LEAVES - 1 of the old tree and then of the new home. A walk step enters the
same shadow pipeline as a logged location. It reads the shadow word afresh,
copies the new plane over the old one, writes the word back and reports the
freed slots on ``release_*``, but it pushes a lane write only when the two
planes differed. A walk step whose leaf is still in flight or waits in a push
buffer is not read again, because the earlier step writes the same word.
``recut_pending`` clears in the cycle ``busy`` falls, so ``busy`` and
``idle`` cover the walk, and the next batch's state changes and tree-cuts
wait for it.

The controller also keeps ``tree_in_service``, one mask of physical trees
for each epoch parity, reset to every tree but tree ``TREES``. At a flip the
new parity takes every tree but ``recut_old_tree`` when ``recut_pending`` is
set, which at a flip means a re-cut completed in the batch, and the active
parity's mask otherwise. The old parity's mask stays until the next flip,
which waits for the cleanup and therefore for the drain of the old parity's
lookups, so every lookup in flight reads the mask of its own epoch. A
re-cut's completion and a commit never meet in one cycle, because the commit
is behind the re-cut in the barrier.

The stage-3 write holds the one port of its shadow RAM, so steps into one
tree issue three in every six cycles. With no lane write waiting, the walk
takes about 4 x LEAVES cycles.

Re-cut barrier and moves
~~~~~~~~~~~~~~~~~~~~~~~~

A re-cut is a barrier in the whole engine. Once decode has moved a re-cut into
the front stage, the front end holds every younger command in decode until the
re-cut's completion is pushed. No command behind it therefore reads the
directory or asks the placement for its eligible trees, and both see the
directory entries, the trees in service and the spare as the re-cut left them.

Issue holds the re-cut until the back pipeline has been empty, the epoch
controller idle and every lane and action queue of the engine empty for three
cycles in a row. A lane write leaving the engine reaches the bucket match's
queue a cycle later, and the registered ``epoch_idle`` falls one cycle after
that, so a single quiet cycle is not enough. Issue then checks FATAL,
BAD_COMMAND (the re-cut tree is the spare) and TREE_NOT_EMPTY (the spare's
``tree_empty`` flag or ``recut_pending``). A re-cut that fails these checks runs
down the back pipeline like a tree-cut and completes at stage 6. One that
passes does not enter the pipeline. It starts ``cz_update_recut`` with the
re-cut tree, the spare and the plane of the epoch being built (plane N), and
issue takes nothing but moves until the sequencer's completion.

A move enters through the front end like a command. The sequencer hands a
``move_command_t`` to the front stage, which is free while decode is held.
While the re-cut holds decode, the front end presents the offered move's rule
to the placement's eligibility stage in every cycle its front stage is free,
so no flag of the sequencer reaches the placement's ports. The move reads no directory entry, because it carries its
old location and action index, and its rule waits in a four-entry move FIFO
until its stage 6. In the back end a move is handled like a modify whose only
eligible tree is the spare. Issue sets its status to NOT_ELIGIBLE when the
spare is not eligible, and the placement never gives it an overflow entry. The
leaf interlock, the lane credits and the stage plan are those of a modify. A
check move reserves no lane entry, and neither kind takes a free action index
or a completion entry.

===========  =================================================================
kind         stage 6
===========  =================================================================
check move   sets plane N at the chosen slots of the spare's shadow word and
             raises its leaf counter. No lane, directory or action write, no
             batch log record, nothing of the re-cut tree.
move         writes the rule's slot words into the spare's lane queue with plane
             N set, clears plane N at the old slots of the re-cut tree with a
             visibility-only lane write, lowers the old leaf's counter for a
             slot whose old plane was clear, and points the directory entry at
             the new location with the same action index. No batch log record
             and no free-list pop.
===========  =================================================================

The sequencer gets each move's status one cycle after its stage 6. A move that
fails on eligibility or room is an error, which the update checker reports.

The sequencer reads the re-cut tree's shadow words and clears the spare's
through the engine's shadow ports, in any cycle and with data two cycles
after a read. Its access takes the port of that tree, and issue holds in the
same cycle. The sequencer gives its read and clear flags one cycle ahead
(``shadow_read_ahead``, ``shadow_clear_ahead``), and the back end registers
its own copy of them, so the issue hold and the shadow port select start
from a flop of the back end. Taken straight from the sequencer's port, they
ran through the issue logic into the shadow RAM address and missed the
550 ps feedthrough budget of the back end's layout. A stage-7 write of the re-cut tree that meets a sequencer read
waits in a four-entry queue and lands in the next cycle without one. Issue
holds while that queue holds a write, so every later read sees it. The
sequencer must read no leaf of the re-cut tree that a move in flight still
has to write, and must clear the spare only with the pipeline empty. The
update checker asserts both.

The sequencer's completion is registered in the back end and pushed in the
next cycle, with the fields of a re-cut completion. If it is OK, the back end
pulses ``spare_swap`` (the placement's spare becomes the re-cut tree) and
``recut_done`` (with ``recut_old_tree`` and ``recut_new_tree``) in the cycle
of the push. The front end then releases decode, and the next command's
eligibility already sees the new spare. The sequencer's fatal flag, raised when
both lane copies of a slot are bad in the move pass, stops the engine like the
other fatal causes, and the re-cut completes FATAL. Writes held back and
sequencer clears are dropped once the engine has stopped.

Re-cut sequencer
----------------

``cz_update_recut`` runs a re-cut once the engine has passed its status
checks. It walks tree S twice, reads every rule present in plane N (the
parity given with ``start``) through the read port of S's bucket match,
rebuilds the rule with ``rule_from_slots`` and hands it to the back pipeline
as a ``move_command_t``. The engine takes a move like a command at issue and
answers at stage 6 with ``move_result_*``. The sequencer is a layout top of
its own inside the engine, and every output it drives comes from a flop,
except the per-tree ``recut_read_valid``, which decodes the request flop
with ``recut_read_tree``.

=============================  ==============================================
port group                     use
=============================  ==============================================
``start``, ``start_tree``,     one-cycle start with S, the spare and plane N
``start_spare``,
``start_parity``
``running``, ``phase``         ``recut_phase_e`` for RECUT, running while the
                               phase is not idle
``shadow_*``,                  shadow reads of S (data two cycles later),
``counter_clear``              clears of the spare's shadow word and leaf
                               counter at ``shadow_leaf``
``recut_read_tree``,           bank group reads of S at the bucket match of
``recut_read_*``,              ``recut_read_tree`` (the back end's re-cut
``recut_data_*``               tree), one port per tree, valid held until
                               ready, words back in request order
``move_*``,                    moves offered and taken, results in take order
``engine_stopped``, ``fatal``  and the engine's fatal flag, ``fatal`` raised
                               for a rule lost in the move pass
``done_*``                     completion: status, failing rule ID,
                               UNREADABLE location and rules moved
=============================  ==============================================

The walk
~~~~~~~~

A pass scans the leaves of S in order, one shadow read per cycle, and keeps
the plane-N bits of up to four leaves that hold a rule. A leaf whose plane-N
bits are all zero is dropped after its one read. The head leaf gives one
bank group per cycle, the lowest group with a plane-N bit set, and that group
is read once through the bucket read port with both lanes allowed. Both
words come back together.

A returned group splits into rules in slot order. The even slot is a rule of
its own when its plane-N bit is set, and it is an IPv6 rule that covers the
odd slot when its word has profile 1. The odd slot is a rule of its own when
its bit is set and the even slot did not cover it. A move carries the source
location (tree S, leaf, even slot and pair for IPv6), the action index of the
even word and the rebuilt rule, with ``check`` set in the first pass. Moves
are offered strictly in walk order.

Reads in flight
~~~~~~~~~~~~~~~

The port answers at a fixed latency but the sequencer does not rely on the
value. Every group gets an entry in walk order when its read is requested
(``READ_ENTRIES``, 4 by default), and a queue of entry numbers in request
order tells which entry the next returned words belong to. Up to four reads
are therefore in flight while earlier entries wait for the engine, and the
data path has no backpressure because every read has its entry before it is
requested. An entry is handed to the move stage only when it is complete and
at the head, so a late read never reorders the moves. An entry holds two slot
words, their flags and the location, about 760 bits.

Other-lane read
~~~~~~~~~~~~~~~

A word is checked only where its slot has its plane-N bit set. When such a
word comes back uncorrectable, the entry asks for a second read of the group
with only the other lane in ``recut_read_lanes``. These reads go ahead of new
groups. The second read replaces only the words that were bad, so a pair
whose even word is bad in one copy and odd word in the other is still
rebuilt. A word bad in both copies makes its rule unreadable when the rule
reaches the head:

* In the check pass the sequencer stops, waits for the results of the moves
  ahead of the rule and completes with UNREADABLE, unless one of them was
  refused. The location is the even slot of a pair whose even word is bad
  and otherwise the bad slot.
* In the move pass it raises ``fatal`` for one cycle, withdraws any move it
  offers, and completes FATAL once its reads have returned and every move it
  handed over has its result. The engine stops on ``fatal``.

An uncorrectable shadow word of S also raises ``fatal``. A bad word in a
slot whose plane-N bit is clear is ignored.

Check pass, clear and move pass
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The check pass offers every rule with ``check`` set and watches the results.
The first NOT_ELIGIBLE or FULL stops new reads and moves in the same cycle,
and its rule ID is taken from a queue of the IDs of the moves in the engine
(``MOVE_ENTRIES``, 8). A move already offered stays offered until taken, and
its result is ignored.

The pass ends when the walk is done, or a rule failed, and every read has
returned and every move has its result. One more cycle passes so that the
last stage-7 shadow write of the spare has landed. The clear then writes
``shadow_clear`` and ``counter_clear`` for leaves 0 to LEAVES - 1 of the
spare, one leaf per cycle, with no move in the engine. If the check failed,
the re-cut completes with that status after the last leaf, and otherwise the
move pass starts.

The move pass repeats the walk with ``check`` clear and counts the results
that are OK. In this pass the engine reads and writes the shadow word of S
for every move (stage 0 and stage 7), so the sequencer makes a shadow read
only in a cycle in which it offers no move and every move it handed over
has had its result at least one cycle before. It does so in bursts: once
fewer than two leaves are held ahead, it offers no new move until the
engine has drained, and then reads until four leaves are ahead or the scan
ends. A move pass result other than OK cannot happen because S and the empty
spare are as they were in the check. If one comes, the sequencer raises
``fatal`` and the checker reports it.

The phase follows the passes:

=========  ===============  ==================================================
``phase``  value            from, to
=========  ===============  ==================================================
idle       0                reset and every completion
check      1                the cycle after ``start``, to the clear or, on a
                            fatal stop, to idle
clear      2                exactly LEAVES cycles, to the move pass or idle
move       3                to idle
=========  ===============  ==================================================

``done_valid`` is set for one cycle as the phase returns to idle.

=================  ===========================================================
``done_status``    other completion fields
=================  ===========================================================
OK                 ``done_moved``, the rules moved
NOT_ELIGIBLE,      ``done_rule_id``, the first refused rule in walk order
FULL
UNREADABLE         ``done_location``: tree S, leaf and slot, pair and
                   overflow clear
FATAL              none
=================  ===========================================================

A reset clears every control flop, so the phase is idle in the first cycle
after it. When ``engine_stopped`` is set during a re-cut, the sequencer
offers nothing more and completes FATAL once its reads have returned and
every move it handed over has its result. It must wait for those results,
because issue takes a move only while ``recut_active`` is set, and that flag
clears once the back end pushes the completion. A move still between the front end
and issue would otherwise never issue, and no later command would complete.
Once the engine has stopped, a move issues with status FATAL and needs no
interlock or credit, so the wait is a few cycles.

Time bound
~~~~~~~~~~

The interface specification bounds a re-cut of R rules at 48 x R +
4 x LEAVES + 1,024 cycles with both lanes idle at least one cycle in 16,
scrubbing off and no ECC error found in the re-cut tree's lane memories.
The sequencer is held to 32 x R + 4 x LEAVES + 1,024 cycles of its own, which
leaves 16 cycles per rule for the engine's lane writes of S. Its share is
made of these parts:

* Leaves. Each pass scans LEAVES shadow words at one per cycle, and the
  clear takes LEAVES cycles, so 3 x LEAVES at most. The scan of the check
  pass runs under the reads, and the move pass scans in bursts.
* Reads. With four reads in flight the sequencer keeps a request waiting
  at the port whenever a group is known, so each group costs what the port
  takes to find an idle lane cycle for it, once per pass.
* Fixed cost. The start, the end of each pass and the drain before the
  clear take about 30 cycles.
* Refills in the move pass. Each burst waits for the engine to drain (about
  8 cycles) every three or more leaves that hold rules.

The engine's lane writes in the move pass are outside this share. Note that
they share the ports of S with the group reads: each move pushes a
visibility write of S into both lane copies, so at one idle cycle in 16 per
lane a move of a group that holds one rule needs three idle port cycles of
S (two writes and a read), or 24 cycles. The check pass reads need 8 cycles
per group when the two lanes are idle in different cycles and 16 when they
are idle in the same cycle, because the port serves one read per cycle.

The unit testbench measures the sequencer alone (``make
unit-update_recut``). Its engine takes a move every second cycle and writes
no lane, and its read port serves one read per cycle on a lane that is idle
one cycle in 16, and it fails a run that misses the sequencer's own budget
of 32 x R + 4 x LEAVES + 1,024 cycles. The figures below are from the
default build.

==============================================  =======  ========  =========
run                                             rules    cycles    budget
==============================================  =======  ========  =========
``update_recut_default_build``, lanes idle in   2,611    35,058    86,624
different cycles
``update_recut_aligned_idle_default_build``,    4,096    131,614   134,144
lanes idle in the same cycle, one IPv6 rule
per bank group
==============================================  =======  ========  =========

In the second run the reads alone take 32 cycles per rule. The move pass's
lane writes of S add about 8 cycles per rule there, which the specification's
48 cycles per rule cover. Serving a read on each lane in the same cycle, or
writing S's visibility word once per leaf, would bring the worst case down
to about 32 cycles per rule.

Hit counters
------------

``cz_hit_counters`` contains no logic of its own. It connects
``cz_hit_counter_host``, the host side of the counters, to one
``cz_hit_counter_bank`` per lane and the 16 ``cz_hit_counter_group`` RAM
groups that hold each bank's words. The host side takes one request at a
time from the register block, starts it in both banks, adds the two values
they return with saturation and registers the sum as the response. It also
merges the two banks' ECC reports into one per cycle in
``cz_ecc_event_merge`` and reports the initialization sweep done when both
banks have finished it.

A bank is a read-modify-write pipeline over 16,384 words of 96 bits (88
payload bits and 8 check bits). In every cycle it starts at most one
operation: the lane's hit, else the waiting host request, else a scrub read.
A host request therefore enters a lane in its first cycle without a hit, and
the idle rule bounds that wait.

=====  ==================================================================
stage  work
=====  ==================================================================
p0     pick the operation and load the port registers of the RAM group
       that holds its index
p1     the group's port registers drive its macros
p2     select the group's read data and register the code word
p3     SECDED correction, and compare the index with the younger results
p4     take the newest matching result or else the word as read, add the
       hit or clear the counter, and return the old value of a host request
p5     encode the result, apply an armed injection and load the write port
       registers of the group
p6     the write lands
=====  ==================================================================

The read of an operation at the end of p1 does not see the results of the
five operations before it, so p4 keeps those five results and takes the
newest one with the same index in place of the word as read. An operation
that takes a forwarded value reports no ECC error, because the word as read
was not used. An uncorrectable word restarts from 0. A scrub read goes
through the same pipeline and always writes its word back, re-encoded. A host
value is returned by each bank five cycles after its request enters, and the
response follows two cycles after the later bank.

A lane's words are held in 16 ``cz_hit_counter_group`` instances of 1,024
words, which sit beside the bank in ``cz_hit_counters``, so that the bank
holds the logic only and each can be laid out on its own. In synthesis each
group is eight rows of two ``fakeregfile_128x64`` macros behind
``cz_ram_1r1w``, and it has its own read and write port registers, loaded
only when an operation reads or writes that group. No register then drives
more than 16 macro pins, and no port of a group reaches a macro pin without
a register between them. The copies of a port register load under different
enables, so synthesis does not merge them. A group's read data comes
straight from its macros. The bank selects the group's word at p2 and
registers it in its decoder, so the groups add no stage.

==========================  =========  ==============================================
bank port                   direction  use
==========================  =========  ==============================================
``group_read_load_p0``      output     one bit per group, loads its read port
                                       registers at p0
``group_read_address_p0``   output     word within the group, shared by all groups
``group_write_load_p5``     output     one bit per group, loads its write port
                                       registers at p5
``group_write_address_p5``  output     word within the group, shared by all groups
``group_write_code_p5``     output     code word to write, after any injection,
                                       shared by all groups
``group_read_code_p2``      input      every group's read code word, valid at p2
==========================  =========  ==============================================

A load goes to the group named by bits 13 to 10 of the counter index, and
the address carries bits 9 to 0. The group sizes (``COUNTER_GROUPS``,
``COUNTER_GROUP_WORDS``) and the code word width (``COUNTER_CODE_W``) are
set in ``cz_acl_pkg``. After reset each bank sweeps its own words through
the write port, and the unit's ``init_done`` is set when both banks are
done.

Memories and protection
-----------------------

``cz_ecc_ram`` (one port) and ``cz_ecc_ram_1r1w`` wrap ``cz_ram_1p`` and
``cz_ram_1r1w`` with SECDED decoding. They take a whole code word on
``write_code`` and hold no encoder, because the check bits are computed
once where a word is formed. Read data is valid two cycles after the
address, already corrected, with ``read_corrected`` and
``read_uncorrectable`` flags, and ``read_check`` gives the corrected check
bits, so that ``{read_check, read_data}`` is the corrected code word.

Tree and action table writes are encoded once for every slot bank,
visibility RAM and action table of both lanes. The engine's back end encodes
its own writes with ``cz_write_encode`` between the lane queues and its
outputs. The cleanup encodes the visibility-only write at the head of each
tree's push queue with ``cz_tree_write_encode`` before it grants a tree, so
that the path from a lane's full flag to the cleanup's write holds only the
grant and the select. The lane queues carry code words (``tree_code_write_t``,
``action_code_write_t``). The initialization sweep writes the all-zero code
word, which is valid for a zero payload, and the bucket and action table
scrubbers write back the corrected code word. The control RAMs (directory,
shadow visibility, free list, batch log) and the counter banks have one
encoder each at their owner, in front of the wrapper or RAM groups. Each instance has its memory identifier, built
with ``memory_id()``, strapped on its ``memory`` port rather than set by a
parameter, so that every RAM of one shape shares one simulation model. The register block broadcasts ``ecc_inject_t``. The
instance whose identifier matches flips the chosen code-word bits on its next
write and raises ``inject_taken``, which disarms the injection. The flip mask
is built from the armed request and the memory match alone, because a RAM
ignores its write data when it does not write, so no write enable reaches
the write-data pins. Only ``inject_taken`` waits for the write. The bucket
lanes, the epoch controller, the placement, the rule directory, the result
resolver and the descriptor reader register ``inject_taken`` with ``cz_inject_once`` and report
it one cycle after the write, masking the still armed injection in that
cycle, so that the flag does not depend on their RAM port schedule.
Each unit reports at most one ``ecc_event_t`` per cycle, registered in its
own ``cz_ecc_event_reg``. The flags are loaded every cycle. The memory and
address are loaded on a reported error in the bucket lane control and the
result resolver, on every returned read in the descriptor buffer, on every
stage 4 operation in a hit counter bank, and every cycle in the other units.

The bucket match and the hit counters take two reports a cycle, one from
each lane, but pass one a cycle to the register block. They merge them in
``cz_ecc_event_merge``, which counts the reports that wait, per lane and
kind, and keeps the location of the latest report of each. In every cycle
it sends one report. An uncorrectable report goes before a corrected one,
and between two lanes with a report of that kind ready, the lane that was
not sent last goes first. A report
that is sent in the cycle it arrives does not touch its count, so each count
moves by at most one a cycle and needs an incrementer, a decrementer and a
zero test, with no adder between the lanes. The sent report is registered,
one cycle after the lane's own event register.

A count stops at its maximum, and a report that arrives then and is not sent
in that cycle is dropped. The widths come from the rate at which a lane can
report an error before the error goes away:

=====================  ======================  ================================================
unit                   count width             reason
=====================  ======================  ================================================
``cz_bucket_match``    log2(LEAVES) + 8        a single-bit error waits at most one scrub
                                               pass, and a lane's count rises at most every
                                               second cycle, so the count holds every report
                                               of a pass of up to 2 x LEAVES scrub reads at
                                               the reset SCRUB_INTERVAL (below)
``cz_hit_counters``    COUNTER_INDEX_W + 1     every operation writes its word back, so a
                                               bank reports each error once, at most once per
                                               word of the bank
=====================  ======================  ================================================

The bucket count argument is as follows. A visit takes one read plus one
read per write-back, written or dropped, and every read waits for a scrub
credit. A pass of one lane therefore takes LEAVES + W scrub reads, where W
is the number of write-backs in the pass, and (LEAVES + W) x 256 cycles at the
reset SCRUB_INTERVAL. While no uncorrectable report is ready, the merge
grants the two lanes in turn, so between two rises of a lane's corrected
count that lane is granted at least once, and the count rises at most every
second cycle. A count of log2(LEAVES) + 8 bits holds
LEAVES x 256 - 1 reports and so fills in no fewer than 2 x LEAVES x 256 - 2
cycles. Every report of a pass is held when W is below LEAVES, that is with
fewer write-backs in the lane than it has leaves. The worst case is a lane in
which every visit reaches the bound, with a stuck bit or a dropped
write-back in every bank of each leaf. Then W is LEAVES x BANKS and a pass takes
LEAVES x (SLOTS + 2) x 256 cycles, (SLOTS + 2) / 2 times the span the count
holds (5 times at the minimum build), so the count can fill before the
scrubber returns to a word.

Re-cut reads report like lookup reads. A re-cut reads each group of its
tree about twice (once in the check pass and once in the move pass), and
once more on the other lane after an uncorrectable word, so it adds few
reports to a pass.

A double-bit error that lookups keep reading, a single-bit error while
scrubbing is off or slower than the reset interval, and a pass with LEAVES
or more write-backs in one lane can fill a bucket count. The specification
states the first two limits (Memory protection, Error counts), and Known
issues lists the third.

After reset every unit sweeps its own RAMs with zero payload and raises
``init_done`` when finished. The block control ANDs them into
``top_all_init_done``, which is STATUS.init_done.
A unit scrubs its RAMs only while ``scrub_enable`` is set, in cycles the
lookups and writes leave free, and drops a write-back if a write to that word
was queued after the scrub read.

The register block paces every scrubber with ``scrub_tick``, a one-cycle pulse
every SCRUB_INTERVAL cycles from a down-counter that is reloaded on each tick
and on a write to the register. The pulse is registered before it fans out to
the units, and it stays high while the interval is 0 or 1. Each scrubber keeps
one credit flop in its ``cz_scrub_credit``, set by ``scrub_tick`` and cleared
when a scrub read issues. A read issues when ``scrub_enable`` is set, the port
is free, and either the credit or ``scrub_tick`` is set in that cycle. A tick
that arrives in the cycle a read takes the old credit is kept as the new
credit. Ticks that come while a credit is already waiting are dropped, so a
scrubber that was held off for a long time catches up with one read, not a
burst. The write-back of a corrected word needs no credit. The directory
scrubber takes four cycles per word, so an interval below 4 runs it back to
back.

Checkers
--------

Each bound checker in ``dv/checkers`` carries its own ``bind`` statement,
except the epoch controller's and those that carry the formal proofs'
properties, which the testbench binds in
``dv/tb/cz_tb_binds.sv``.

====================================  ==============================================
checker                               what it asserts
====================================  ==============================================
``cz_lookup_checker``                 one result per lookup, exactly 24 cycles later,
                                      the idle cycle in every aligned window
``cz_bucket_match_checker``           no lane RAM write beside a reading lookup, no
                                      push when full, the 10-cycle candidate latency,
                                      one ``inject_taken`` per injection, a re-cut
                                      request held until taken, a re-cut read only on
                                      a lane with no reading lookup and on one lane,
                                      its words 5 cycles later from that lane
``cz_overflow_checker``               the 10-cycle latency, word writes only into free
                                      entries
``cz_result_resolver_checker``        candidate alignment at stage 13, the result
                                      latency, the action queue handshake
``cz_hit_counters_checker``           the host request handshake, no hits during the
                                      sweep, a response within 48 cycles
``cz_ecc_event_merge_checker``        every report of the two lanes sent, waiting or
                                      dropped at a full count, a report sent in every
                                      cycle after one waits, one class per report
``cz_hit_counter_bank_checker``       one RAM group per port and cycle, the sweep
                                      alone on the write port, requests and scrubs
                                      only in cycles without a hit, one value per
                                      request within 40 cycles
``cz_update_checker``                 command and completion handshakes, no state
                                      change while the epoch controller is busy,
                                      ``engine_fatal`` the cycle after
                                      ``epoch_fatal`` and no stage-6 write after it,
                                      every leaf counter read and write against its
                                      shadow word, releases against a mirror, a
                                      ready tree pushed within ``TREES`` grants,
                                      the stage-6 decision and leaf interlock, one
                                      shadow RAM access per tree and cycle, no
                                      command at stage 6 while a commit is
                                      requested, an overflow fill only into a free
                                      entry, a re-cut move at the head of the issue
                                      queue only while ``recut_active`` is set, the
                                      back end's copy of the sequencer's shadow flags
                                      equal to the sequencer's own
``cz_epoch_checker``                  commit only when idle, the drain before any
                                      cleanup write, the epoch stepping by one,
                                      one ``inject_taken`` per injection
``cz_axi_checker``                    AXI4 manager handshakes, bursts inside one 4 KB
                                      page, inside the rings and short of CMD_TAIL,
                                      burst lengths and outstanding limits as the
                                      specification states them
``cz_axil_checker``                   AXI4-Lite response handshakes and quiet reset
``cz_descriptor_reader_checker``      the command handshake, the CMD_HEAD count,
                                      the push and pop of the read burst queue
                                      and the descriptor buffer, one
                                      ``inject_taken`` per injection, in the cycle
                                      after a buffer write
``cz_completion_writer_checker``      the completion handshake, the record order on
                                      W and the push and pop of the record buffer
                                      and the write burst queue
``cz_write_queue_checker``            queue order, nothing lost or duplicated, the
                                      full and empty flags
``cz_update_fifo_checker``            FIFO order, nothing lost or duplicated, the
                                      count and flags
``cz_priority_tree_checker``          the best candidate at exactly ``LATENCY``
``cz_key_intake_checker``             one-cycle latency, key bits outside the
                                      profile cleared
``cz_tree_index_checker``             one-cycle latency, the gathered leaf address
``cz_bucket_drain_checker``           lane writes land within 64 cycles of the last
                                      push, a full queue frees within 32 cycles
``cz_resolver_order_checker``         the best candidate of the trees in service
                                      wins, their errors kept, no candidate from a
                                      tree out of service, miss and fail actions,
                                      one counter request per hit
``cz_tree_service_checker``           one tree out of service per parity, the
                                      active parity's equal to the placement's
                                      spare outside a re-cut, the old parity kept
                                      at a flip, no re-cut completion in a flip cycle
``cz_epoch_commit_checker``           a commit with its writes landed flips within 4
                                      cycles
``cz_leaf_count_checker``             with no command in flight and the cleanup
                                      done, every leaf counter equal to the slots set
                                      in either plane, the directory covering exactly
                                      the slots of the plane being built, and equal
                                      planes outside a batch
``cz_free_list_checker``              an action entry handed out only while on the
                                      list and returned only while off it, and the
                                      list holding as many entries as are listed
``cz_lookup_result_checker``          every result without the error flag equal to
                                      the best rule visible in the lookup's epoch
``cz_overflow_visibility_checker``    an overflow entry's visibility bits changed
                                      only by a write to that entry or its pair
``cz_ring_read_checker``              no more than 32 descriptors requested and not
                                      yet received
``cz_ring_order_checker``             commands in ring order, descriptor reads and
                                      record addresses inside the rings, record
                                      space and CPL_TAIL accounting
``cz_update_lanes_checker``           lane and action writes in push order, each
                                      once, credits and counts, one tree per push
                                      and a ready tree pushed within ``TREES``
                                      grants
``cz_lookup_queue_checker``           no push into the engine's two-entry lookup
                                      queue while both entries are valid, even
                                      beside a pop, no pop of an empty head, entries
                                      filled from the head
``cz_epoch_cleanup_checker``          no cleanup ``start`` while the cleanup is
                                      active, no overflow or underflow of the record
                                      buffer or of any tree's push buffer, a re-cut
                                      walk that takes every leaf of the old tree and
                                      then of the new home once in leaf order before
                                      it ends, ``recut_pending`` held through the
                                      walk and cleared as it ends, and no wait of
                                      ``PHYSICAL_TREES x CLEANUP_PUSH_DEPTH + 4``
                                      cycles between walk steps once the drain is
                                      over and no lane queue is full
``cz_descriptor_buffer_checker``      head queue entries and reads in flight within
                                      the four places of the head queue and, outside
                                      a flush, within the buffer count, no more
                                      reads to discard than reads in flight
``cz_rule_directory_checker``         no engine write while a scrub holds the port,
                                      from its read to its write-back
``cz_placement_checker``              a spare counter clear with no command or
                                      release between its counter read and write, a
                                      spare swap with no decision under way and to
                                      another tree, moves placed only in the spare
                                      and never in the overflow, ordinary commands
                                      never in the spare, never FULL and
                                      NOT_ELIGIBLE together
``cz_update_recut_checker``           the phase sequence, one completion per run,
                                      shadow reads only in a pass and clears of every
                                      spare leaf in order with no move in the
                                      engine, at most ``READ_ENTRIES`` reads in
                                      flight, requests and moves held until taken,
                                      moves in walk order with the pass's check flag,
                                      nothing offered after a refusal or a fatal
                                      stop, no refused move in the move pass, every
                                      move taken answered before the completion, and
                                      no move result without a move taken
====================================  ==============================================
