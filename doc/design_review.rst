Design review
=============

The architecture plan was reviewed before design work began, and the plan was
then fixed. Each reviewer worked concrete cases through the plan and reported
only faults shown with a failing case. A second review of the fixed plan found
six more cases, listed after the first table. The fixes are now part of the
plan and of the interface specification (``interface.rst``).

The last column names the test or run written for each finding. Top-level
tests are runs of ``dv/tests/cases/top.list`` and unit runs are in
``dv/unit/<unit>/runs.list``, all under ``make test``. Whether each run
currently passes is reported by ``make test`` and by the known-issues list,
not by this table.

First review
------------

===  ========  ==============================================  ==============================================  ==========================================
id   severity  failing case                                    fix                                             test or run
===  ========  ==============================================  ==============================================  ==========================================
R1   high      A legal batch of 256 modifies needs three log   One batch-log record per command holding the    ``r1_modify_batch_default_fjord``;
               records each (old leaf, new leaf, old action    location cleared, the location filled and the   ``make model`` (epoch protocol, action
               entry), 768 against a 512-record log. Lost      action entry to free. The log has 256 records,  entries conserved)
               records leave the old copy visible beside the   and the 257th command of a batch returns
               new one after the next commit, and action       BATCH_FULL.
               entries leak.
R2   high      Insert R, commit, commit: the second commit     A commit is accepted only when the epoch        ``r2_commits_default_garnet``;
               sees empty lane queues during the drain and     controller is idle (drain, cleanup, its lane    ``make model`` (epoch protocol)
               flips back to a plane that cleanup has not      writes and the freed action entries all done)
               touched, so R vanishes. The same happens to     and every earlier command has pushed its
               delete A, commit, a rejected delete, commit,    writes.
               where A comes back.
R3   high      Tree-cut of trees 1 to 4 followed at once by    Tree-cut and commit are pipeline barriers. The  ``r3_barriers_default_harbor``
               insert R: R takes its leaf from the old cut     overflow entry, the free-list pop and the live
               set and lands where no lookup looks. Insert R   rule count are allocated in one stage.
               then tree-cut of R's tree passes the empty
               check before R's counter increments.
R4   medium    A modify, or a delete and reinsert of one ID,   Kept as defined behaviour. The modify returns   ``r4_full_modify_default_indigo``,
               needs a second free slot because the old copy   FULL and the old rule stays, and the reinsert   ``delete_reinsert_default_nectar``;
               stays visible until the commit. With the        returns FULL after its delete took effect.      placement cases of ``ref_model_first``
               rule's leaves and the overflow full it fails.   The specification states it.                    (reference model only)
R5   low       "Each leaf counter equals its valid slots and   The counter equals the slots set in either      ``make model`` (leaf counter and
               agrees with the directory" is false inside      plane, and the directory entries of a leaf      directory invariants); the update
               every batch with a delete, because the slot     cover its slots with the being-built bit set.   checker compares each written counter
                                                                                                               with its shadow word in every top-level
                                                                                                               test; SymbiYosys property not built
               stays occupied until cleanup.                   All three agree when no batch or cleanup is
                                                               open.
R6   medium    Batches of one command cost a lane write, the   The drain is derived from the last              ``update_rate_mix_default_delta`` (the
               flip, a 24-cycle drain and cleanup in series,   epoch-dependent read stage. The update-rate     target),
               about 44 to 52 cycles per update.               target uses batch sizes drawn from 1 to 256.    ``r6_single_batches_default_juniper``
                                                                                                               (reported figure)
R7   medium    With deep lane queues, k entries take up to     Lane queues hold at most two entries, and one   ``r7_adversarial_idle_default_kestrel``,
               16k cycles per lane to drain, and two idle      entry writes a whole rule with its visibility   ``update_rate_mix_default_delta``
               cycles can be 31 cycles apart, so a batch is    word. The 64 cycles run from the engine's last
               not visible within 64 cycles.                   push to the epoch change.
R8   medium    Two priority-tree levels per cycle take about   One level per cycle everywhere, with the stage  ``make synth`` timing at the slow corner;
               2.75 ns of the 3.0 ns cycle before wire delay.  plan revised within the 24 cycles.              not yet covered
R9   low       No ASAP7 one-port macro serves the counters'    The counter banks map onto fakeregfile tiles,   ``make synth`` area and timing of the
               read-modify-write every cycle.                  and the tile read mux has its own stage.        counter bank; not yet covered
R10  high      A control-RAM scrub while the engine is idle    A control word is scrubbed only as one read,    ``r10_control_ecc_default_lagoon``
               races cleanup: a stale corrected shadow or      correct and write granted by the RAM's owner,
               free-list word written back after cleanup       and only while the update engine and the epoch
               revives a deleted rule or hands out an action   controller are both idle.
               entry in use.
R11  high      A scrub read of a slot bank while the queue     A lane RAM is scrubbed only when its queue is   ``r11_lane_scrub_ecc_default_meadow``
               holds a later write to that word: the stale     empty, and the write-back is dropped if a
               corrected word is written back over the new     write to the word is queued in between.
               rule.
===  ========  ==============================================  ==============================================  ==========================================

Second review
-------------

===  ========  ==============================================  ==============================================  ==========================================
id   severity  failing case                                    fix                                             test or run
===  ========  ==============================================  ==============================================  ==========================================
S1   high      A cleanup write for a leaf is still in a lane   State changes of the next batch wait until the  ``cleanup_overlap_default_sierra``;
               queue when the next batch writes the same       cleanup has pushed its last write, and both     ``make model`` (epoch protocol)
               leaf's visibility word. The late cleanup word   are built from the shadow visibility word, so
               overwrites it and hides the new rule.           every later word already holds the cleanup's
                                                               change.
S2   high      A reset arrives while descriptor bursts are     The memory fabric must be reset together with   ``reset_mid_fetch_default_tundra``
               outstanding. Read data of the old bursts        the block, and the block issues nothing while
               arrives after the reset and is taken as new     in reset. The specification states both.
               commands.
S3   medium    A counter scrub reads a word, hits or a         A counter scrub is ordered with hits and        ``counter_ecc_scrub_default_umber``
               read-and-clear update it, and the scrub's       clears in the counter pipeline, so no hit and
               write-back restores the old count, undoing the  no clear is lost.
               hits or the clear.
S4   medium    A tree-cut right after a commit whose delete    A tree-cut waits until the epoch controller is  ``cut_after_empty_default_violet``
               emptied the tree succeeds or fails depending    idle before it checks, so the tree is always
               on whether the cleanup has run yet.             empty by then.
S5   medium    Lookups presented in the first cycles after     ``acl_parser_ready`` is low until the block     ``first_cycle_default_willow``
               ``rst_n`` rises, while the internal reset is    accepts lookups, and the first legal lookup is
               still asserted, are dropped without a result.   the first cycle it is high.
S6   low       Each lane bank saturates on its own, so the     A host read returns the sum saturated at        ``hit_counters_sum_saturation`` (unit
               sum of the two banks can exceed the 40-bit      2^40 - 1 packets and 2^48 - 1 bytes.            bench, banks preloaded through the RAM
               packet or 48-bit byte width of the read.                                                        model)
===  ========  ==============================================  ==============================================  ==========================================
