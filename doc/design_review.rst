Design review
=============

The plan was reviewed before design work by reviewers who had no part in it.
They worked concrete cases through it and reported the faults they could
show. A second review of the plan later added five cases (R2). A third
review read the changes that let the VPC prediction walk run behind the first
stage, the new training, merge-point and event rules and the FTQ's registered
repair writes, and added eleven cases (R3). A fourth review read the early
FTQ write of a walked block and the training of two virtual slots in one
cycle, and added seven cases (R4), none of them in the paired training.
Five more cases (IF-1 to IF-5) were found when the interface guide was read
against the RTL or by new tests. A fifth review read the
changes made after the plan and added eleven cases (R5), listed after those
changes below. A seventh review read the prefetch plan and its
specification and added ten cases (R7). An eighth review read the rule that
steps the bimodal counter of every conditional branch and the eight-entry
training queues, and added four cases (R8). A ninth review read three rules
of this release: the wrong-path buffer's start after its branch retired, the
return stack's held entry writes, and the training steps left out by
prediction-time metadata. It added ten cases (R9). A tenth review read the
bimodal step left out by the recorded bimodal counter (R10), and an eleventh
the training queues' choice away from the bank of the next lookup (R11),
and a twelfth the bimodal row that the FTQ records and that a bimodal
operation writes in place of its read under load (R12), and a thirteenth
the row that such an operation now takes from the training unit's last
bimodal writes (R13), all listed at the end. Each row gives
the failing case, its severity, the fix, and the test or run that covers it.
Tests are run by ``make test`` unless the row says otherwise. Every test
named in the last column passed in the last full run, except those that
the row calls a known failure.

.. list-table::
   :header-rows: 1
   :widths: 6 34 6 30 24

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covering test
   * - DR-01
     - A trap, interrupt, fence refetch or ``satp`` write redirects after
       some instructions of a block have retired. The block never sees its
       last instruction retire, so it never commits and prediction hangs, or
       its exit is trained with the trap vector as target.
     - high
     - The FTQ tracks the last retired instruction. A back-end redirect cuts
       that block just after it, commits it with an interrupted exit that
       trains only the retired branches, restores its checkpoint and squashes
       the rest.
     - ``top_dr01_mid_redirect``, ``ftq_unit`` (redirects in mid-block)
   * - DR-02
     - Two resolves mispredict in one FTQ entry in one cycle, slot 1 on lane 0
       and slot 0 on lane 1. Lane order would lose slot 0's repair. A
       wrong-path resolve of slot 1 after slot 0 repaired the entry would
       repair again. A stale resolve of a reused index would repair an
       unrelated block.
     - high
     - Requests are ordered by FTQ age, then offset. A request beyond the
       entry's current end offset, or for an entry that is not live, is
       ignored. The port rule forbids sending squashed work, and the
       testbench asserts it.
     - ``top_dr02_same_cycle``, ``ftq_unit`` and ``ftq_unit_random`` (pairs
       in both lane orders, late resolves beyond the exit), ``top_random_*``
       (out-of-order resolution with the history check)
   * - DR-03
     - A redirect in the first cycle after reset arrives during the
       initialization walk and is lost. Flop tables that start random make
       the first decisions differ from the model.
     - high
     - A redirect during the walk is held and applied when it ends. Reset or
       the walk clears every flop table.
     - ``top_dr03_reset`` (redirect in the first cycle after reset, reset in
       mid-traffic), ``top_dr03_random_start`` (random initial state)
   * - DR-04
     - FENCE.I retires while the commit reader still has older blocks queued.
       Their BTB allocations land after the valid bits were cleared, so
       entries of the old code survive the flush.
     - medium
     - A context flush waits until the commit reader has passed every block
       committed before it and their writes have landed, with prediction
       held, and then clears.
     - ``top_dr04_fence``, ``ctrl_unit`` (flush sequence)
   * - DR-05
     - Two instances of one dispatch branch both mispredict to a new target.
       Both training walks read before either writes, so one slot is
       replaced twice or a target is lost.
     - medium
     - One VPC training walk in flight. Later walks wait and see the earlier
       writes. Only blocks that train no conditional and use none of the
       walk's BTB sets pass it.
     - ``top_vpc_dr05`` and ``top_vpc_dr05_seed2``: two back-to-back
       mispredicts of one dispatch branch to one new target, every virtual
       BTB, usefulness and TAGE write compared with the model, and exactly
       one new target written. Both seeds pass.
   * - DR-06
     - A VPC walk decides after the block was written to the FTQ. The
       history keeps the micro-BTB target's footprint and the FTQ target
       disagrees with the next block.
     - high
     - The block stays in s3 until the walk decides and enters the FTQ with
       its final target. A changed target is an override with history
       restore. Training takes no bank during a walk.
     - ``top_vpc_dr06`` and ``top_vpc_dr06_seed2``: walks that override and
       the repairs after them, with the history compared at every FTQ
       write, commit and restart, and every restart timed by the monitor
       (third cycle, later only while the FTQ is full). Both seeds pass with
       no model mismatch.
   * - DR-07
     - A wrong path that pops twice and then calls overwrites a live
       return-stack entry below the top, which a pointer-and-top checkpoint
       cannot restore.
     - medium
     - The claim of exact repair is withdrawn for FTQ restarts, whose limit
       is specified and modelled. The fetch generator's own restores rewind
       every entry, because entry writes are held for five cycles.
     - ``top_dr07_ras_limit``, ``ras_unit`` (the limit shown and expected
       for restarts, every entry checked after a rewind)
   * - DR-08
     - The no-change filter used prediction-time metadata, so a second
       instance of a branch fetched before the first trained never trains.
       A write-pending operation could be overwritten by a later one on the
       same row.
     - medium
     - The no-change decision of every operation that is created uses the
       row as read. Write-pending operations forward to later operations on
       the same row. A later rule leaves out steps that the prediction-time
       metadata shows to change nothing, which brings back part of this case
       at a measured cost (R9-8).
     - ``top_dr08_two_instances``, ``train_unit`` (two instances one step
       from saturation, same-row merging), ``model_selftest`` (every table
       write compared with the model)
   * - DR-09
     - A merge insert between a hint and the branch's retirement makes the
       update list validate a different prediction than rename received.
     - medium
     - A 3-bit generation per merge-point entry is kept with the FTQ slot. A
       mismatch skips allocation. An insert and a confidence update on one
       entry in one cycle: the insert wins. An insert that leaves the merge
       PC, distance and register vector as they are does not write the entry
       and keeps its generation, because rename's hint still matches it.
     - ``top_mp_dr09_insert_race`` and ``top_mp_dr09_insert_race_seed2``
       (inserts into a way that a sent hint used, candidates dropped for a
       changed generation, an insert and outcomes on one way in one cycle),
       with every table change, insert field and drop reason compared with
       the model. Keeping the generation on an unchanged payload cut the
       test's drops from 1,397 to 109. ``mpt_unit`` and ``mpt_unit_random``
       at unit level.
   * - DR-10
     - The wrong-path stream could start as late as the branch's retirement,
       so capture lagged the probes and most merges were missed.
     - high
     - Port rule: the stream starts with the squash and ends before any
       younger instruction retires. A broken rule abandons the episode and
       is counted. A start beat in the cycle its own branch retires counts
       as a broken rule.
     - ``top_mp_dr10_port_rule`` and ``top_mp_dr10_port_rule_seed2``
       (streams whose last beat comes after younger retirements, each
       abandoned episode compared with the model, merges on hammocks of one
       to four instructions), both passing. ``wpb_unit`` breaks the rule
       three ways at unit level. The back-end model keeps the rule in every
       other top-level test.
   * - DR-11
     - Ending a block after its second known branch split every region with
       two not-taken branches, overflowing the micro-BTB and dropping the
       fetch rate to 0.67 blocks per cycle.
     - medium
     - A block ends only before a third known branch, and s2 builds the
       remainder from the same reads with s1 holding.
     - ``top_dr11_branchy``, ``top_straight``, ``top_loops`` (blocks per
       cycle on warm code), ``fetch_gen_unit`` (remainder)
   * - DR-12
     - The VPC pair evaluation in one cycle needs about 2.8 ns against a
       2.5 ns clock.
     - medium
     - Each pair is evaluated over two cycles: the BTB tag, ASID, privilege
       and type compare in the data cycle, the offset compare, direction and
       first-winner selection in the next.
     - ``fetch_gen_unit`` and ``top_vpc_latency`` (every slot with and
       without a micro-BTB entry against ceil(k/2)+2), ``make synth-mbp_vpc``
       (the unit meets 2.5 ns with 75 ps in synthesis and 10 ps by the
       layout estimate, with the walk start to the read request as its
       worst path). The walk start in the cycle the indirect exit is found
       at s2 lies on the fetch generator's path from BTB data to the lookup
       request, which misses 2.5 ns (README). ``top_vpc_latency`` and
       ``top_vpc_latency_seed2`` pass under the simulator, and
       ``top_vpc_latency`` also under Verilator: a block that can start a
       walk announces it from its s1 cycle, so training takes no bank of
       the pair in a cycle the walk reads. A walk that waits for an older
       walk starts late and is outside the bound.
   * - DR-13
     - VPC replacement with usefulness in the SRAM words costs 16 accesses
       per new target, so training drops exceed 1%.
     - medium
     - BTB usefulness counters are flops, so a walk costs at most eight
       reads and one set write. A walk stops reading once it has found the
       target.
     - Usefulness flops are built (``mbp_btb``). ``top_trace_threaded_interp``
       computes the drop rate on the threaded-code trace with VPC on and every
       model check on (refused operations, counted by ``train_drop``, over trained records), and fails
       at 1% or more. It passes on both seeds (the second is
       ``top_trace_threaded_interp_seed2``) with 0 drops for 5,996 trained
       records (0.000%) and no model mismatch. With VPC off
       (``top_vpc_trace_threaded_interp_off``) it is 0.000% on the first seed
       and 0.017% on the second.
   * - DR-14
     - Two update-list allocations per cycle drop half the candidates in
       branchy code, and entries held to the predicted distance stay too
       long.
     - medium
     - Up to four allocations per cycle in retire order, and an entry is
       freed as soon as its outcome is known.
     - ``top_trace_sort`` and ``top_trace_binary_search`` print the
       update-list drops by reason, and the model compares the drops of every
       cycle and their split into stale, full and insert. Every drop on both
       traces is a stale candidate or outcome or an outcome that met an
       insert, none for a full list or a fifth candidate. They follow inserts
       that change the merge PC or payload of a hard branch's entry.
       ``top_mp_throughput`` and ``top_mp_throughput_loaded`` drop candidates
       for a full list and meet their floors. ``mpt_unit`` at unit level:
       four allocations per cycle and entries freed at their outcome with
       eight retirements in every cycle.
   * - DR-15
     - A dispatch block waits in the FTQ for its walk while blocks of the
       provisional target enter behind it and the prefetch scan offers their
       lines. The walk overrides and removes them, which is neither a squash
       nor a flush, so the request stays and the scan pointer stays past the
       new enqueue pointer.
     - high
     - The prefetch unit bounds its window by the FTQ's enqueue pointer,
       which every removal moves back, and checks the window in every cycle
       a read, the load stage or a request waits. The scan pointer moves back
       to the enqueue pointer.
     - ``top_pf_walk`` and ``top_pf_walk_ready`` (overrides that remove
       entries the scan has read, and a flush that drops a waiting entry,
       with the model checking every request and withdrawal), ``pf_unit``
       (enqueue pointer moved back in every scan stage), ``make formal``
       proof ``pf``
   * - DR-16
     - The JRS, latency and merge-point reads moved to s2 would need slot
       offsets that s2 finds late, so the path crosses two boundaries.
     - high
     - Planned: the reads stay at s3 and the decision and hint are written
       into the FTQ one cycle after their block. Not built in this release.
     - None yet. The change belongs to the registered unit boundaries, which
       this release does not contain.
   * - DR-17
     - With the FTQ nearly empty, fetch takes a block in the cycle the scan
       reads its line, and the request appears after a one-shot withdrawal
       would have fired. After a repair the scan can read a squashed entry
       in the squash cycle.
     - high
     - Withdrawal is a level condition, checked at the load and in every
       cycle a request waits, against the fetch and enqueue pointers of the
       next cycle.
     - ``top_pf_repair`` (squashes 1, 2, 3 and 4 or more cycles after the
       FTQ write, blocks sent in the cycle after their write), ``pf_unit``
       and ``pf_unit_random`` (empty FTQ, repairs in every stage), the
       assertion ``RequestInWindow`` in every test, ``make formal`` proof
       ``pf``
   * - DR-18
     - The hint's valid is qualified by the fetch-target ready in the same
       cycle, and a late hint payload reaches the hint port through the
       FTQ's bypass, both from an input to an output of one unit.
     - medium
     - Planned as listed exceptions with their budgets. Not built in this
       release.
     - None yet, as for DR-16.
   * - DR-19
     - The model was to follow the FTQ as the fetch-target port shows it,
       but requests name entries behind the head that the port has never
       shown.
     - medium
     - The model follows its own FTQ copy (accepted blocks, walk decisions,
       squashes, the fetch pointer) and the prefetch ready input.
     - ``top_pf_refusal`` (fetch refused for 200 to 500 cycles at a time,
       requests 16 and more entries ahead), ``top_pf_fetch_stall`` and
       ``top_pf_fetch_stall_vpc`` (40-cycle I-cache latency, prefetch
       refused in runs of up to 300 cycles)
   * - R2-1
     - A block commits and is freed, then the next instruction faults, so a
       redirect finds the freed, possibly reused entry. It trains the block
       twice, restores a checkpoint without its exit, and leaves wrong-path
       blocks in the queue.
     - high
     - The entry holding the last retired instruction is kept until a
       younger instruction retires. A redirect that finds it committed
       restores its checkpoint with its exit applied, squashes every
       uncommitted entry and neither commits nor trains it again.
     - ``top_after_commit``, ``ftq_unit`` (redirects right after a commit)
   * - R2-2
     - A taken 32-bit branch at offset 30 of a region needs the next
       region's first halfword, which no fetch target requests.
     - medium
     - The fetch target carries ``straddle``, and the I-cache then delivers
       that halfword.
     - ``top_straddle``, ``fetch_gen_unit`` (straddle bit)
   * - R2-3
     - Two known not-taken branches and an unknown third that resolves
       taken give three branches to train in an entry with two slots.
     - medium
     - Each FTQ entry has a third record for a corrected exit outside both
       slots, and training reads it.
     - ``top_three_branches``, ``ftq_unit`` (corrections into record 2)
   * - R2-4
     - With two banks chosen by PC bit 5, a loop whose blocks all have bit 5
       clear reads one bank every cycle, so training either drops updates or
       halves the fetch rate.
     - medium
     - Four banks per table, hashed from six region bits.
     - ``top_loops``, ``top_dr11_branchy`` (fetch rate), ``train_unit``
       (drop rate under a full lookup load)
   * - R2-5
     - A dispatch block that misses in the micro-BTB finds its indirect exit
       only at s2, so the walk starts a cycle late and misses the latency
       bound.
     - medium
     - A lookup also reads virtual slot 1 in the other bank of the pair when
       the micro-BTB missed or gave an indirect exit, so slots 0 and 1 decide
       in cycle 3 whether the micro-BTB hit or not.
     - ``fetch_gen_unit`` (latency of every slot with the micro-BTB off).
   * - R3-1
     - A block has a conditional branch to label L as slot 0 and an indirect
       jump as slot 1, and both can reach L. The bimodal table makes the
       conditional the exit at s2 and TAGE makes the jump the exit at s3,
       and the walk decides on L. A walk that overrides only on a new target
       leaves the younger blocks with the conditional's footprint.
     - high
     - A walk overrides on any difference of the final shape from the s2
       shape, target included.
     - ``fetch_gen_unit`` (an exit that moves to the jump with the same
       target) and the assertion ``WalkOverrideOnShape``
   * - R3-2
     - A block waits in s2 behind an older walk, and the next block is looked
       up in the older walk's decision cycle, so two blocks are in s2 at once.
     - medium
     - s1 issues nothing while s2 keeps its block, and a remainder's repeated
       read goes ahead of s1.
     - ``fetch_gen_unit`` (a walk block held in s2) and the assertion
       ``LookupBehindHeldS2``
   * - R3-3
     - Two dispatch blocks follow each other. The second one's slot 1 is not
       read beside its lookup and its walk starts after the first decides,
       so its slot 1 is decided in cycle 6 against a bound of 4.
     - high
     - s1 holds a block that may start a walk while an older walk starts or
       runs, so its cycle 1 is its own lookup after the older walk.
     - ``top_vpc_latency`` on four seeds. ``top_vpc_queue`` is a known
       failure: its program now queues too few walks for its floor, and one
       block whose micro-BTB entry showed another exit still queued and
       missed the bound.
   * - R3-4
     - A walk that confirms the micro-BTB target costs bubbles: reads issued
       in the decision cycle make a lookup in the pair repeat, and a walk
       that decides after cycle 3 holds the FTQ writes.
     - high
     - The walked block is written into the FTQ in its s3 cycle with the
       target that s2 gave its branch, and the walk finalises the entry
       before the fetch port can send it, overriding only when its target
       differs. Lookup repeats remain.
     - ``top_bubbles_walked`` (every confirmed target within its lookup
       repeats), ``fetch_gen_unit``, ``ftq_unit``, proofs ``ftq_safety``
       and ``ftq_progress``
   * - R3-5
     - The training section and the walk's timing section stated different
       cycles in which training takes no bank.
     - low
     - The training section refers to the one list of the walk's section.
     - No test, a change of text
   * - R3-6
     - A block that trains a conditional passes a training walk after the
       walk's slots are handed over, without the bank or aging test, and its
       usefulness change can steer the walk's victim.
     - medium
     - The bank and aging tests apply in both phases of the walk.
     - ``train_unit`` (a walk that waits after handing over its slot)
   * - R3-7
     - The interface guide still said that a block passing a training walk
       trains no conditional branch.
     - low
     - The interface guide states the bank-pair and aging rule.
     - No test, a change of text
   * - R3-8
     - An operation at the starvation limit whose bank a walk reads takes
       its queue's read choice every cycle and is cancelled each time, so the
       queue reads nothing meanwhile.
     - medium
     - The limit gives priority only while the operation's bank is free or
       announced for it.
     - ``train_unit`` (an operation at the limit under a walk), proofs
       ``train_queue_progress`` and ``train_queue_progress_limit``
   * - R3-9
     - ``train_drop`` reached the counters through a backlog of owed pulses,
       and ``block_commit`` was described as a commit, which can happen up to
       eight times per cycle.
     - medium
     - Training refusals reach the counters as a count. ``block_commit``
       counts the commit reader's blocks, at most one per cycle.
     - ``ctrl_unit`` (counted overload), ``train_unit`` (count equals the
       refusals)
   * - R3-10
     - The interface guide said that a list entry whose way an insert writes
       gives a dropped outcome later, while the microarchitecture guide
       removes it in the next cycle.
     - low
     - The interface guide states the removal.
     - ``mpt_unit`` (a list entry waiting while its way is written)
   * - R3-11
     - At a smaller FTQ depth the place of the squash pointers' wrap bit was
       not stated, and the wrong-path buffer's compare assumes 128 entries.
     - low
     - Only the FTQ's own proof builds a smaller depth, and it holds no other
       unit.
     - ``ftq_safety``, ``ftq_progress`` (FTQ alone at 8 entries)
   * - R4-1
     - The guides counted the latency bound from the walk's start for a walk
       that queued in s2 or whose block did not read slot 1 beside its
       lookup, while the requirements state it per indirect branch.
     - high
     - The bound is counted from the block's lookup for every walk. Walks
       that queued in s2 or missed the slot 1 read still miss it.
     - ``top_vpc_queue`` (known failure), ``top_vpc_latency``
   * - R4-2
     - A younger dispatch block that may walk is held in s1 while an older
       walk runs, so dispatch blocks in threaded code still cost bubbles on a
       micro-BTB hit.
     - high
     - None in the RTL. The guide states the cost, and the deviation no
       longer cites the requirement as met.
     - ``top_dispatch_bubbles_threaded_interp``,
       ``top_dispatch_bubbles_switch_interp`` (known failures)
   * - R4-3
     - A walk that decided in a repair's squash cycle or later could
       restore, redirect or finalise for an entry that the squash removed.
     - high
     - The squash ends the walk in its own cycle and its decision has no
       effect from then on. The FTQ refuses every enqueue from the cycle
       after the request up to the restart, so no wait starts there.
     - Assertions ``DecideInSquash`` and ``WaitBounded``,
       ``top_vpc_repair_wait_slot2``, ``top_vpc_repair_wait_slot4``
   * - R4-4
     - The cycle of a context flush's drop and the drop of a back-end
       redirect with a flush kind were not stated.
     - medium
     - The drop comes in the clear cycle, and only for a walk still
       undecided then. A redirect's squash removes the waiting entry, so its
       flush sends no drop. The flush replay is in the next-PC list.
     - ``top_vpc_flush_wait``, ``top_vpc_walk_flush``
   * - R4-5
     - The copies that a block keeps while it waits in s2 were no longer
       defined.
     - medium
     - The guide states them again as the RTL keeps them.
     - ``fetch_gen_unit`` (a walk block held in s2)
   * - R4-6
     - Clearing ``CTRL.VPC_EN`` while an entry waits could leave it waiting.
     - medium
     - The bit is read at the walk's start, and a started walk always
       decides.
     - Assertion ``WaitBounded``, ``top_vpc_off_wait``
   * - R4-7
     - The interface guide did not say what of a walk reaches the FTQ on a
       restart, and the microarchitecture guide finalised in the request
       cycle.
     - low
     - Both guides state the request and squash cycles as the RTL has them.
     - No test, a change of text
   * - IF-1
     - A context flush requested in the clear cycle of another joined it, so
       a block that committed in the cycle before the clear could train
       after the tables were cleared.
     - medium
     - A request in the clear cycle starts a new drain and clear.
     - ``ctrl_unit`` (a request in the clear cycle with commits pending),
       assertion ``RequestInClearDrains``
   * - IF-2
     - A mispredicted branch that ends its block is resolved in the cycle in
       which it retires. The unit commits the block with its old exit and
       drops the repair, so the branch trains its predicted direction and
       fetch stays on the wrong path until the back end redirects. The
       top-level test failed.
     - high
     - The interface guide now states the unit's outcome: the entry is no
       longer live in the cycle in which its last instruction retires, so
       the request is ignored, and a back end must resolve a mispredicted
       branch before it retires it or redirect. The reference model already
       applied the retirements of a cycle before its requests and so made no
       repair. The failures came from the testbench, whose back end expected
       the repair and never redirected. Its back end now retires nothing
       else in that cycle and redirects in the next, and its committed
       history takes the block's predicted exit.
     - ``top_meet_commit_repair``
   * - IF-3
     - ``CTRL.TAGE_EN`` or ``CTRL.RAS_EN`` is written while a block is in s2
       or s3. The unit reads each bit in the stage that uses it, so the block
       can mix the old and new value, while the reference model reads the
       bit once at the FTQ write and reports TAGE, walk metadata and target
       mismatches.
     - low
     - The reference model reads each bit in the stage that uses it. The
       return targets reported with ``CTRL.RAS_EN`` had the same cause. Each
       came in the first two cycles after the bit was set again, more than
       100 cycles after it was cleared, for a return whose BTB target s2 had
       taken while the bit was still clear. The model also took every cached
       return as following the return stack when it decided a micro-BTB
       write, so with another random stream its micro-BTB lost entries that
       the unit kept. It now compares the target that s1 used, which is the
       cached one while the bit is clear.
     - ``top_meet_enables``
   * - IF-4
     - A resolve or correction names the block of its own transfer cycle.
       The unit repairs nothing, but a resolve still records its latency and
       its mispredict flag. The reference model takes every written entry as
       live and would repair. No decoder or back end that has received the
       block can send such a request.
     - low
     - The reference model takes an entry as live only from the cycle after
       its transfer. In the transfer cycle a resolve records its latency and
       mispredict flag and repairs nothing.
     - ``top_meet_repair_transfer``, which sends such resolves
   * - IF-5
     - A context flush is requested while an entry waits for its walk. The
       walk goes on under the flush's hold and reads a bank of the BTB in
       the clear cycle, before it ends there. The reference model reports a
       training write to that bank in the same cycle, which would break the
       rule that training waits for a walk read of its bank. Training makes
       no write then. The model takes the clear of the BTB valid bits, which
       are flops, for a write to the bank's macro.
     - low
     - None in the unit, which follows the interface guide. The model leaves
       the flush's clear of the valid flops out of its bank check. Assertion
       ``TrainTagWalkBank`` now checks the tagged tables as
       ``TrainBtbWalkBank`` and ``TrainBimWalkBank`` check the BTB and
       bimodal table, so every test checks that no training access meets a
       walk read in one bank.
     - ``top_vpc_flush_wait`` and its seeds 2 and 3, ``top_vpc_wait``,
       ``top_vpc_walk_flush``, ``train_unit``

Changes after the plan
----------------------

The design also changed the plan in ways that no failing case above asked
for, mostly to meet the clock. Each such change of a pipeline stage, an
ordering or a table rule is listed below with the review that read it, if
any, and the tests that cover it. The fifth review worked cases through the
first nineteen changes and found no fault in eight of them, and the sixth
review read AC-20 and AC-21 before their RTL was written. Every test named
here was run with ``make test`` after the change and passed.

.. list-table::
   :header-rows: 1
   :widths: 6 46 18 30

   * - ID
     - Change
     - Review
     - Covering test
   * - AC-1
     - The TAGE provider and alternate are selected at s2 and registered,
       and s3 only applies the tagged directions. The plan selected them at
       s3.
     - Fifth review (R5-9)
     - ``tage_unit``, ``fetch_gen_unit``, ``top_random_1`` (the model
       compares every block's shape and TAGE metadata)
   * - AC-2
     - The JRS, latency and merge-point tables are read at s3 from registered
       slot PCs instead of at s2.
     - Fifth review, no fault
     - ``conf_unit``, ``top_mp_buckets``
   * - AC-3
     - The BTB valid bits and usefulness counters are sampled in the cycle
       of each lookup, walk or training read, so a usefulness change after
       the read never reaches that lookup or the victim chosen from it.
     - Fifth review (R5-1)
     - ``top_vpc_all_useful``, ``top_dr08_two_instances``, and the
       assertions ``SampleAsRead`` and ``TrainReadAsRead`` in every
       top-level test
   * - AC-4
     - The register bus samples its read data in the setup phase, so a read
       returns the register as it stood then.
     - Fifth review (R5-5, with AC-19)
     - ``ctrl_unit``
   * - AC-5
     - Each training queue chooses its read and its write in the cycle
       before, and the lookup of the cycle itself can only cancel them.
     - Fifth review, no fault
     - ``train_unit``
   * - AC-6
     - An operation also counts toward ``TRAIN.STARVE`` the cycles in which
       it is passed over inside its queue, and at the limit it goes first in
       its queue. The limit is compared one cycle ahead, so a new value
       applies from the second cycle after its write.
     - The count and priority by the third review (R3-8), the compare one
       cycle ahead by the fifth review, no fault
     - ``train_unit`` (starvation, starvation bound, held bank at the
       limit)
   * - AC-7
     - A tagged-table allocation is written into the way that already holds
       its tag, if any, so no set holds a tag that training wrote twice.
     - Fifth review (R5-11)
     - ``train_unit`` (tag uniqueness), ``top_random_1``
   * - AC-8
     - A block whose counter updates a tagged table's queue refused
       allocates nothing when the allocation falls to that table, and no
       other table is tried.
     - Fifth review (R5-4)
     - ``train_unit``, ``top_trace_threaded_interp``
   * - AC-9
     - A correct VPC prediction skips, in its TAGE training, the virtual
       slots before the trained slot that were predicted not taken.
     - Fifth review, no fault
     - ``top_vpc_random``, ``top_vpc_all_useful`` (every TAGE write
       compared with the model)
   * - AC-10
     - The merge-point table registers each insert and writes it one cycle
       after it appears on ``mp_insert``. The table-change net is
       registered as well.
     - Fifth review (R5-8)
     - ``mpt_unit``, ``mpt_unit_random``, ``top_mp_dr09_insert_race``
   * - AC-11
     - Update-list candidates are compared with the table one cycle before
       their check, and the check takes an insert written in between from a
       copy of the written way.
     - Fifth review, no fault
     - ``mpt_unit``, ``top_mp_dr09_insert_race``
   * - AC-12
     - The control unit registers every event bit and count before the
       ``events_o`` port and the counters. Merge-point counts reach the
       counters two cycles after the cycle of their occurrences.
     - Training refusals by the third review (R3-9), all of it by the fifth
       review, no fault
     - ``ctrl_unit``, ``top_mp_buckets``
   * - AC-13
     - Two events were added, ``ftq_refuse`` and ``ftq_refuse_train``.
     - Fifth review, no fault
     - ``ftq_unit``, ``top_random_1`` (pulses checked against the
       ``ftq_enq`` net)
   * - AC-14
     - The FTQ registers a repair's entry writes, so they land at the end of
       the cycle after the winner is chosen, and every read of the entry in
       that cycle takes the pending shape.
     - Read by the third review, which recorded no case on it, and by the
       fifth review (R5-2, R5-3)
     - ``ftq_unit``, ``ftq_unit_random``, ``top_random_1``
   * - AC-15
     - The return stack keeps its top entry in a register of its own. A
       restart after a context flush's clear cycle restores its block's
       return-stack pointer and top entry, and the clear overrides a
       restart in or before the clear cycle.
     - Fifth review (R5-7)
     - ``ras_unit``, ``top_vpc_walk_flush``, ``top_mp_context``
   * - AC-16
     - A VPC training walk's usefulness changes are read-modify-writes of
       their sets in the BTB queue, so a walk reads nine sets, or sixteen
       when all eight slots are useful.
     - Fifth review (R5-10)
     - ``top_vpc_all_useful``, ``top_trace_threaded_interp`` (drop rate)
   * - AC-17
     - A VPC walk starts at s2, and it also covers an indirect slot 1 behind
       a conditional slot 0.
     - Fifth review (R5-6)
     - ``fetch_gen_unit``, ``top_vpc_latency``
   * - AC-18
     - The bimodal and tagged-table banks have 128 rows, so the
       initialization walk takes 128 cycles instead of 256.
     - Fifth review, no fault
     - ``tage_unit``, ``top_dr03_reset``
   * - AC-19
     - Control registers reset to working values instead of zero.
     - Fifth review (R5-5, with AC-4)
     - ``ctrl_unit``
   * - AC-20
     - The micro-BTB applies a write in the cycle after its request, with a
       bypass to a lookup of the same start PC, and an entry that the write
       replaces through the pointer still hits in the apply cycle.
     - Sixth review (R6-1, R6-4, R6-10), the replaced-entry hit after it
       (R6-11, not reviewed)
     - ``top_vpc_ubtb_write``, ``top_random_1``
   * - AC-21
     - Each micro-BTB entry has a walk bit, s1 treats a hit with the bit set
       as a block that may walk, and a block whose walk s1 did not expect is
       repeated from s1 instead of waiting in s2.
     - Sixth review (R6-2, R6-3, R6-5 to R6-9)
     - ``top_vpc_queue``, ``top_vpc_cond_exit``, ``top_vpc_stale_bit``,
       ``fetch_gen_unit_random``

Fifth review
------------

The fifth review read the requirements and the two guides and worked cases
through the nineteen changes above. Each case was then read against the RTL,
and against the reference model where it concerns what a table sees. Eight findings
were only a silent or contradictory guide, one was a fault fixed in the RTL,
and two are faults left as known issues.

.. list-table::
   :header-rows: 1
   :widths: 6 34 6 30 24

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covering test
   * - R5-1
     - The guides gave three rules for the cycle from which a BTB usefulness
       write is seen, one of them saying that a lookup and a training read
       that share an access get the same usefulness. A victim chosen from a
       shared access could then differ from the model's.
     - high
     - None in the RTL. The training guide states each reader's rule once.
       A write decided in cycle *d* is seen by a training read from *d* + 1
       and by a lookup or walk read from *d* + 2. A shared access shares only
       the RAM row, so in *d* + 1 the training read has the write and the
       lookup has not.
     - ``top_vpc_all_useful``, assertions ``SampleAsRead`` and
       ``TrainReadAsRead`` (the BTB's own port rule). No test was shown to
       reach a shared access in cycle *d* + 1.
   * - R5-2
     - A resolve with ``mispredict`` clear in the cycle after a repair of the
       same branch was thought to meet the registered repair write at the
       same clock edge.
     - medium
     - None in the RTL. The lane writes follow their request by the same
       two cycles as the repair write, so the later resolve is written one
       cycle after the repair and its latency replaces the repair's. Only
       lanes of the winner's own cycle meet the repair write, and they carry
       its latency. The microarchitecture guide states both.
     - ``ftq_unit`` (back-to-back repairs), ``top_random_1``
   * - R5-3
     - The interface guide said that a repair has taken effect at the start
       of the next request's cycle, and the microarchitecture guide limited
       the bypass to the repair logic.
     - low
     - Both guides say that the request is checked against the pending
       write, and the microarchitecture guide names every read of the entry
       in that cycle, the latency's record match included.
     - ``ftq_unit`` (back-to-back repairs)
   * - R5-4
     - An allocation that falls to a table whose queue refused the block's
       counter updates is lost without a ``train_drop`` of its own, even
       when it belongs to another record of the block. The measured drop
       rate can therefore be lower than the training updates lost.
     - medium
     - None in the RTL, because a second count would change the training
       unit's refusal net, which the model and ``train_unit`` count as one
       per refused operation. Both guides state the rule, and the case is a
       known issue. How often it happens was not measured.
     - No test reaches it on purpose
   * - R5-5
     - A register read set up while ``rst_ni`` was low returned 0, so
       ``STATUS`` read as if the initialization walk had ended.
     - medium
     - The read data are sampled again in the first cycle after reset while
       ``pready`` is low, so the read returns the registers out of reset.
       The interface guide states it.
     - ``ctrl_unit``, ``top_dr03_reset``, ``top_random_1`` and
       ``top_vpc_latency`` on the changed RTL, ``make synth-mbp_ctrl``. No
       test sets up a read in reset.
   * - R5-6
     - An indirect slot 1 behind a conditional slot 0 that the micro-BTB
       caches as taken is walked without the slot 1 read beside the lookup,
       so its odd slots miss the latency bound by a cycle. The deviation for
       the walk's start at s2 said that the bound holds.
     - medium
     - None in the RTL. The deviation and *Reads and timing* state the
       miss, and the case is a known issue with the walks that wait in s2.
       A fix needs a micro-BTB bit for a walked slot 1 behind the cached
       exit.
     - No test builds such a block. ``top_random_1`` prints one late walk
       whose micro-BTB entry gave another exit (slot 8 in cycle 7 against a
       bound of 6) and does not fail on it.
   * - R5-7
     - The guides did not say whether a restore of the return stack also
       writes the stack entry at the restored pointer.
     - medium
     - None in the RTL, which writes both, as does the model. The
       microarchitecture guide states it.
     - ``ras_unit``, assertion ``TopMatchesStack`` in every test that holds
       the return stack
   * - R5-8
     - An insert on ``mp_insert`` in the clear cycle stood in the buffer's
       rule and was dropped in the table's, and ``merge_found`` counted it.
     - medium
     - None in the RTL. The table drops inserts that appear in the cycle
       before the clear cycle or in it, and the buffer still counts them.
       The wrong-path buffer section and event 17 say so.
     - ``mpt_unit`` (random flushes beside inserts, which the testbench's
       table drops by the same rule). Hits of the two cycles were not
       counted.
   * - R5-9
     - The cycle in which s2 selection reads tagged usefulness and the
       use-alternate counter was not given.
     - medium
     - None in the RTL. Both are sampled in the lookup cycle before its
       writes and carried to s2, which the guide now states.
     - ``tage_unit``, ``top_random_1`` (TAGE metadata compared)
   * - R5-10
     - The guide still said that the BTB queue is as deep as the reads of one
       walk, which can be sixteen.
     - low
     - The guide says that the walk's later operations enter as the earlier
       ones write.
     - No test, a change of text
   * - R5-11
     - The tag uniqueness rule did not hold from reset, because every set
       holds the walk's tag 0 in both ways.
     - low
     - The guide limits the rule to tags that training writes.
     - ``train_unit`` (tag uniqueness)

Sixth review
------------

The sixth review read the requirements and the two guides with the
registered micro-BTB write, the micro-BTB walk bit and the repeat of a block
whose walk s1 did not expect, and worked cases through them before the RTL
was written. Each finding was settled in the guides first. One rule changed
after synthesis, and the last row gives it. Every test named in the last
column passed on the RTL of this change, except the two known failures of
R6-7.

.. list-table::
   :header-rows: 1
   :widths: 6 34 6 30 24

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covering test
   * - R6-1
     - A one-block loop that overrides to itself was looked up again before
       its write landed, so every loop instance cost one more s3 override.
     - high
     - The held write is bypassed to a lookup of its start PC in the apply
       cycle, so every lookup from the cycle after the request sees it.
     - ``top_vpc_ubtb_write`` (a one-block loop looked up in the apply
       cycle)
   * - R6-2
     - A ``CTRL.VPC_EN`` change between a repeat and the repeated lookup
       could repeat a block twice or start a walk without the slot-1 read.
     - medium
     - A block that s1 took with the repeat flag is never repeated again. If
       ``CTRL.VPC_EN`` was clear at that lookup, it starts no walk.
     - Assertions ``RepeatTwice`` and ``StartAfterS1Read`` in every test,
       ``fetch_gen_unit_random`` (``CTRL.VPC_EN`` changes with restarts).
       The exact sequence of the case has no directed test.
   * - R6-3
     - The repeat flag had no reset value and no exact clear rule.
     - low
     - The flag resets to 0, is set only by a repeat and is cleared at the
       end of the cycle in which s1 issues its lookup or another next-PC
       source loads s1.
     - ``fetch_gen_unit_random`` (random start state)
   * - R6-4
     - The round-robin pointer was not defined for a write dropped in the
       clear cycle of a context flush.
     - low
     - The pointer advance of the dropped write is kept and the clear does
       not move the pointer, as if the write had landed before the clear.
     - ``top_vpc_ubtb_write`` (flushes whose clear cycle is the apply cycle
       of a held write)
   * - R6-5
     - The end of a walk that s3 ends without a decision was not defined
       for the hold of a younger block in s1.
     - medium
     - None in the RTL. The guides state that such a walk is in progress
       through its s3 cycle, issues and discards that cycle's read, and
       releases the held block in the next cycle.
     - ``top_vpc_cond_exit``
   * - R6-6
     - The latency bound holds for a repeated block only from its repeated
       lookup.
     - medium
     - None. The guide says from which lookup the bound is counted, and the
       known-issues list keeps the walks of repeated blocks, which are late
       counted from their first lookup.
     - ``top_vpc_stale_bit`` (walks of repeated blocks against both
       lookups)
   * - R6-7
     - A block with a set walk bit and a cached conditional exit is held in
       s1 behind an older walk, which costs bubbles outside dispatch blocks.
     - low
     - None in the RTL. The guide names these blocks in its bubble
       statement.
     - ``top_vpc_cond_exit``, ``top_dispatch_bubbles_*`` (bubble figures,
       known failures against the target of no bubble)
   * - R6-8
     - The events of a repeated remainder block were not stated.
     - low
     - The first block counts ``remainder`` and the repeat adds
       ``s2_override``.
     - No directed test, a change of text
   * - R6-9
     - The offset of a slot-1 read beside a lookup was not defined when the
       cached shape has no taken exit.
     - low
     - It is the cached exit offset when the hit gives a taken exit and zero
       otherwise, in the guide and the RTL.
     - Top-level tests that compare ``vpc_lookup`` with the model
   * - R6-10
     - s3 compared with the stale shape of a one-block loop, so the entry
       could keep a target that the last walk had replaced.
     - low
     - Removed by the bypass of R6-1.
     - ``top_vpc_ubtb_write``
   * - R6-11
     - Killing the hit of an entry that the write replaces through the
       pointer in the apply cycle put the write search on the lookup path
       (``make synth-mbp_fetch_gen``).
     - low
     - Such an entry still hits in the apply cycle and misses from the next
       cycle on. The guides say so.
     - ``top_random_1`` (a full micro-BTB)

Seventh review
--------------

The seventh review read the requirements, the plan's section on
FTQ-directed instruction prefetch and the specification's new text for it,
before the prefetch unit was written. Each finding was settled in the guides
first. Every test named in the last column passed on the RTL of this change.

.. list-table::
   :header-rows: 1
   :widths: 6 34 6 30 24

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covering test
   * - R7-1
     - The output register was free in the cycle its request was withdrawn,
       so a new line could replace it while ``pf_valid_o`` stayed high. The
       payload then changed without a handshake.
     - high
     - The register is free only when it is empty or its request is taken.
       A withdrawal leaves at least one idle cycle.
     - Assertions ``PayloadHeld``, ``FallOnlyWhenWithdrawn`` and
       ``IdleAfterWithdrawal`` in every test, the I-cache model's port
       checks, ``pf_unit``, ``top_pf_refusal``
   * - R7-2
     - The scan pointer was corrected only after a read, and "behind the
       fetch pointer" could be read two ways, so a pointer left behind in a
       clear cycle could jump to the enqueue bound and skip the window.
     - medium
     - One update in every cycle, the clear cycle included: behind the fetch
       pointer when the distance exceeds 128, beyond the bound when it
       exceeds the window.
     - ``pf_unit`` and ``pf_unit_random``, assertion ``ScanInWindow``,
       ``make formal`` proof ``pf``, the model's compare in every top-level
       test
   * - R7-3
     - A context flush withdraws at its clear cycle, not at its request as
       the plan said, and this was not listed as a deviation.
     - low
     - Listed among the deviations from the plan, with its reason.
     - ``top_pf_walk_ready`` (cover point ``PfWithdrawnByFlush``)
   * - R7-4
     - Holding back the copy of a block that the walk decision of its accept
       cycle removes would put the walk decision at the FTQ's copy register.
     - low
     - The copy is always written. The removed entry is outside the window
       until a younger block writes it again. No accept cycle removes its
       block.
     - ``ftq_unit``, ``checks_ftq_unit``, ``make formal`` proof
       ``ftq_safety``
   * - R7-5
     - The cycle of a squash was not tied to the cycle of the request on the
       resolve, predecode or redirect port.
     - medium
     - The squash takes place in the cycle after the request, the cycle the
       ``ftq_squash`` net shows it.
     - ``top_pf_repair``
   * - R7-6
     - A line offered in the cycle a request is taken could be compared with
       the filter before or after the taken line's write.
     - low
     - The filter is compared as it stands at the start of the cycle, and
       the taken line is matched through the request that holds it.
     - ``pf_unit`` (cover point ``FilterHitRequest``)
   * - R7-7
     - The earliest request was stated as two cycles after the copy, where
       the rules give three.
     - low
     - The interface guide gives the fourth cycle after the block's FTQ
       write and says that a block taken by the fetch port within three
       cycles of its write gets no request.
     - ``top_pf_repair`` (blocks sent in the cycle after their write)
   * - R7-8
     - The withdrawal table listed a dropped walk beside overriding walks,
       but a walk is dropped only in a flush's clear cycle.
     - low
     - The table lists overriding walks, and the text says the clear
       withdraws the request of a dropped walk.
     - ``top_pf_walk`` (a flush that drops a waiting entry)
   * - R7-9
     - The second line of a block in the last line of the address space and
       a request that fails translation were not defined.
     - low
     - The line wraps to 0, and the I-cache drops a request that fails
       translation.
     - No test reaches the last line, a change of text
   * - R7-10
     - Clearing and setting ``CTRL.PF_EN`` restarts the scan at the fetch
       pointer, which offers lines again, against the rule that a withdrawn
       request is not offered again.
     - low
     - The interface guide states the exception.
     - ``top_pf_registers``, ``pf_unit``
   * - R8-1
     - With one committed block per cycle and a conditional record in almost
       every block, the bimodal queue gets an operation per cycle, while a
       read chosen one cycle ahead is cancelled whenever the next lookup takes
       its bank. The queue fills and refuses about a quarter of its
       operations, whatever its depth.
     - high
     - Each queue chooses its read and write away from the bank that the
       next lookup is expected to read, which the fetch generator sends
       from its s1 registers (microarchitecture guide, *Training*).
     - ``top_full_load_tagged_alt`` (0.000% under the simulator),
       ``train_unit`` (expected bank), ``fetch_gen_unit``
   * - R8-2
     - A loop inside one region whose inner branch alternates keeps a pending
       bimodal write on the row that every lookup reads. The write waits for
       the starvation limit and takes the bank, so the loop pays one lookup
       repeat every ``TRAIN.STARVE`` + 2 cycles or so.
     - medium
     - None in this release. The guide gives no floor for ``TRAIN.STARVE``.
     - No test. A one-region loop with a period-2 inner branch under the
       fetch-rate test was not written.
   * - R8-3
     - The rule that a virtual slot steps only its provider's counter could
       be read as leaving out the branch's own first slot.
     - low
     - The guide names every virtual slot that VPC training trains, the
       first among them.
     - ``top_vpc_random``, whose model checks compare every bimodal write
   * - R8-4
     - The bimodal row of the operations table spoke of a conditional record,
       which includes a false hit that never trains.
     - low
     - The row speaks of a record that trains as a conditional branch.
     - No directed test of a false hit with the bimodal queue full.
   * - R9-1
     - The last-retirement record of the wrong-path buffer can name an older
       use of the same FTQ entry after a single reuse. The entry commits with
       the branch as its last instruction, nothing retires for a long time,
       the FTQ puts a new block with the same PCs into the entry, and that
       block's branch mispredicts. Its start beat matches the record, so the
       buffer probes retirements that are older than the branch.
     - high
     - The record has a valid bit, which the FTQ's registered enqueue report
       clears when it names the record's entry. A start beat more than 127
       allocations late falls to the waiting case, as the guide states.
     - ``wpb_unit`` (enqueue report drops the last retirement)
   * - R9-2
     - Read literally, the waiting rule abandons an episode at its own branch
       lane when that lane carries ``last``, which is the common case of a
       taken branch.
     - medium
     - A lane that carries the branch is the branch lane. Only a ``last`` lane
       with no branch lane at or before it ends a waiting episode.
     - ``wpb_unit``, ``top_mp_late_exit``
   * - R9-3
     - The rule did not say whether the waiting rule covers the lanes of the
       start beat's own cycle, so a block that commits in that cycle left the
       episode waiting for a later instance of the branch.
     - low
     - The waiting rule applies to the start beat's lanes too.
     - ``wpb_unit`` (start in the cycle the block commits)
   * - R9-4
     - A set and a clear of one commit bit in one cycle, and the reset values
       of the records, were not defined.
     - low
     - They cannot meet, because an entry is reused only after its old block
       commits and a new block cannot retire in the cycle after its FTQ
       write. The retirement wins if they did, and the assertions
       ``CommitMeetsEnqueue`` and ``RetireMeetsEnqueue`` check that they never
       meet. Reset clears both records.
     - Every test that runs ``mbp_wpb`` (``wpb_unit``, ``top_mp_*``)
   * - R9-5
     - A restore's own top write that goes straight into the stack loses to an
       older wrong-path write of the same entry that is still held, so an FTQ
       restart would restore less than before.
     - high
     - The restart's top write cancels every older held write of its entry.
     - ``ras_unit`` (random restarts against the unit test's own stack model),
       ``top_dr07_ras_limit``, ``top_redirect_first``
   * - R9-6
     - Held writes age by the clock, so a restore that reaches further back
       than the hold (a stalled s3, a late walk) would find its block's
       writes already in the stack.
     - medium
     - s2 and s3 never stall. A refused FTQ write replays from the block's own
       checkpoint, so s2 and s3 restores reach back one and two cycles. A walk
       decides at most five cycles after its block's s1 cycle unless training
       takes its banks, which it never does during an announced walk. Such a
       late walk restores with the FTQ restart's rule. The assertions
       ``RasAgeWithinHold`` and ``WalkLateOnlyStolen`` check the bound.
     - ``fetch_gen_unit_random`` (steals a walk's banks), ``top_vpc_latency``,
       ``top_vpc_queue``
   * - R9-7
     - The rule did not state its cost in flops and in the pop's read path.
     - low
     - A pop takes its new top from five registers that track the entry below
       the pointer, so the restore path picks one of five registers and reads
       no entry. ``make synth-mbp_ras`` gives the cost.
     - ``make synth-mbp_ras``, ``make pnr-mbp_ras``
   * - R9-8
     - Every instance in flight records the same saturated counter, so its
       strengthening steps are left out while weakening steps apply, and the
       counter drifts. A loop branch with outcomes T, T, T, N and 40 instances
       in flight walks a bimodal counter from 3 to 0.
     - high
     - None. The rule stays, because it is what brings the refusals under
       full load below the target. The guide states the drift, and the trace
       tests print the true-path conditional mispredicts so that its cost is
       measured.
     - ``top_trace_*`` (figures in the README)
   * - R9-9
     - Under a tagged provider the bimodal step is left out when the recorded
       bimodal direction agrees, so a weak bimodal counter that points the
       right way is never strengthened.
     - medium
     - The metadata records the whole bimodal counter, and only a step that
       it shows to change nothing is left out (R10-2).
     - ``train_unit`` (a weak counter on the outcome's side)
   * - R9-10
     - The rule did not say how a record whose operations are all left out
       counts for the aging counter and for the drop figure.
     - low
     - It is still a trained conditional branch. A step left out is not a
       training update that can be dropped, and the drop figures keep the
       trained records as their base.
     - ``train_unit``, ``top_full_load``
   * - R10-1
     - A branch that a tagged table predicts rightly but whose outcome
       changes often keeps its bimodal counter between 1 and 2, so each
       execution needs a bimodal step. Under full load that is one bimodal
       operation per block, which a queue that loses a third of its planned
       reads to the next lookup cannot serve.
     - high
     - The training queues plan their accesses away from the bank that the
       next lookup is expected to read (R11). A stream whose blocks follow
       through consecutive regions and whose operations mostly read without
       writing refuses nothing. Where every operation also writes, as with a
       bimodal counter shared by two branches of opposite outcome, the
       bimodal queue fills to four operations and then writes carried rows
       without reads (R12-1).
     - ``top_load_tagged_alt_1`` to ``_3``, ``top_load_mix_1``,
       ``top_load_mix_2``, ``top_load_bimodal_alt_1``,
       ``top_load_shared_rings_*``
   * - R10-2
     - Leaving out the bimodal step by the recorded direction alone keeps a
       weak counter weak. A branch taken 95% of the time moves its counter
       from 3 to 2 on one not-taken outcome and stays there, so the next
       not-taken outcome turns s2 the wrong way and every block until the
       counter recovers pays an s3 override.
     - medium
     - The metadata records the whole bimodal row that the block's lookup
       read (``meta.bim_row``), and a bimodal step is left out only when the
       record's counter in it is saturated toward the outcome, whichever
       component provided.
     - ``train_unit`` (recorded counters, a weak counter on the outcome's
       side), ``fetch_gen_unit`` (compares ``meta.bim_row``),
       ``top_full_load_skip_exec1``, ``top_full_load_skip_exec4``
   * - R10-3
     - The direction rule left out steps that change the counter, against
       the guide's own statement that only steps that change nothing are
       left out.
     - low
     - With R10-2 the statement holds.
     - ``top_full_load_tagged_alt`` (the reference model follows the rule)
   * - R10-4
     - The rule did not say which state of the bimodal row the recorded
       counter samples, nor what a lookup that repeats records.
     - low
     - The row that the block's lookup read in its read cycle. A write still
       waiting in a training queue is not seen, and a repeated lookup records
       what its own read returned.
     - ``top_dr08_two_instances`` (the model compares ``meta.bim_row`` at
       every FTQ write)
   * - R10-5
     - "Whether or not s2 followed that counter" did not say what else s2
       can follow.
     - low
     - s2 follows the direction of a cached micro-BTB shape. The counter is
       recorded from the bimodal row in that case too.
     - ``fetch_gen_unit``, ``fetch_gen_unit_random``
   * - R10-6
     - A change of ``CTRL.TAGE_EN`` between a block's prediction and its
       training was not covered by the rule.
     - low
     - Training follows the recorded metadata whatever the enables are at
       training, as the interface guide states for every enable bit.
     - ``top_storm_1`` (TAGE enable cleared and set with blocks in flight)
   * - R10-7
     - The 1% figure did not say whether its base is the operations created
       or the branches trained.
     - low
     - The README gives refusals per trained record, so leaving steps out
       never improves the figure by shrinking its base.
     - ``top_full_load``, ``top_full_load_skip_exec1``
   * - R11-1
     - The next lookup is expected in the next region's bank, which is wrong
       at most taken exits to a far region, at a loop's back edge and in a
       loop of one region, where a quarter of the planned accesses still meet
       the next lookup, as they did before. It is also wrong when an s2 or s3
       correction replaces the block in s1, after a squash removes a
       remainder, after a micro-BTB split that falls through into the same
       region and at a remainder that follows a remainder. A queue that must read and write
       once per cycle has no spare access at all, so each access lost to a
       lookup or to the other access of the cycle is an operation refused.
     - high
     - The expected bank is unchanged. The bank of the real next fetch
       address is known only late in the cycle, from the micro-BTB. The
       bimodal queue, whose operations all read and write, no longer
       refuses, because under load it writes carried rows without reads
       (R12-1). The tagged-table and BTB queues still lose such accesses.
     - ``top_load_bimodal_alt_1``, ``top_load_shared_rings_*``
   * - R11-2
     - In a loop within one region a younger access in the lookup's bank is
       chosen and cancelled in every cycle. The oldest operation, waiting in
       the expected bank, counted only accesses that went through, so its
       wait could pass ``TRAIN.STARVE``. An oldest write of the usefulness
       flops alone in the lookup's own bank is cancelled in every cycle by
       the chosen read of that bank, and that read counted only when it went
       out.
     - medium
     - A choice that the lookup or a walk cancels counts as passing over the
       oldest operation, and so does a read chosen in the oldest write's
       bank.
     - ``train_unit`` (two loop cases in one region and the loop flop-only
       write case, each of which fails on the count before its fix). The
       four training-queue proofs assume no lookup, steal or walk, so they
       do not reach a cancelled choice.
   * - R11-3
     - The rule did not say what is expected while s1 holds no block or
       waits, after a steal, or for a lookup held back from a walk's banks,
       nor whether a read may still share the lookup's row.
     - low
     - The guide states each case. The bank that s1's registers give is
       expected in every cycle without a lookup, a lookup repeated after a
       steal is a missed expectation, and a held lookup is not issued. A
       read that would share the next lookup's row is chosen like any other
       in that bank.
     - ``train_unit`` (expected bank), ``top_vpc_queue``,
       ``top_meet_walk_end``
   * - R12-1
     - A carried row written whenever no older operation on the row is
       queued undoes writes made since the block's lookup. A block P and its
       remainder Q in one region record the same row (a=2, b=2, c=1). P
       trains a and b not taken and writes a=1, b=1, and Q, accepted a few
       cycles later, writes its carried a=2, b=2, c=2 back. This repeats on
       every visit, so s2 keeps predicting a taken and TAGE overrides at s3
       each time. No event counts the loss.
     - high
     - A carried-row operation waits for its read like any other, and only
       while the bimodal queue holds four or more operations does the oldest
       one give up its read and write its carried row. Under light load every
       operation reads. The overwrite under load remains and is stated as a
       cost in the guide and the README.
     - ``train_unit`` (the block and remainder case under light load, which
       the deliberate test bug that gives every carried row up at once
       fails), ``top_load_shared_rings_*``
   * - R12-2
     - A VPC training walk's bimodal step on the row of a dispatch block is
       undone by the carried rows of the younger dispatch blocks looked up
       before it, so the guide's statement that every table write follows
       commit order no longer holds for what is written.
     - medium
     - With R12-1 the younger blocks read under light load. Under load the
       overwrite remains, and both statements now name it.
     - ``train_unit`` (a walk's operation and a carried row on one row, in
       both orders)
   * - R12-3
     - Whether an operation arriving in the cycle of an older one's write
       links behind it, whether a carried row forwards and hands over its
       starvation count, and whether a linked operation whose steps change
       nothing writes, were not stated, so a reference model could not be
       exact.
     - medium
     - The guide states that an operation counts as queued until the cycle
       after its write, that a given-up operation holds its row exactly as
       one that has read and applied, and that any operation that reads and
       changes nothing is released without a write. The interface guide
       lists two bimodal steps on one row among the requests that meet, and
       says which result depends on the queue's load. The reference model
       accepts either result for the first operation of a bimodal write.
     - ``top_dr08_two_instances``, ``checks_train_unit``, the training-queue
       proofs
   * - R12-4
     - The guide said that with the bimodal table as provider the recorded
       counter equals ``provider_ctr``, but record 2 and a corrected slot
       train with the bimodal table as provider and zero TAGE metadata.
     - low
     - The statement is limited to slots that were conditional when they
       were predicted, and the recorded counter always comes from
       ``meta.bim_row``.
     - ``train_unit`` (record 2 at counters 3 and 2, a corrected slot at
       counter 1)
   * - R12-5
     - The costs of the recorded row were not all stated: the metadata grows
       by 28 bits and the FTQ by a register-file macro, and the refusal
       figure named no target.
     - low
     - The guide's RAM table and deviation row state both, and the README
       gives the figures of ``make test`` and ``make pnr-mbp_ftq``.
     - ``top_load_shared_rings_*``, ``make pnr-mbp_ftq``
   * - R13-1
     - The history holds the last 32 bimodal writes, about 32 cycles at full
       load. With a back end that takes 40 cycles from fetch to retire, each
       block enters the queue more than 32 writes after its lookup, so every
       operation must read and write, and the queue refuses as it did before
       the carried row.
     - high
     - None in this release. The rule stands, the guide states the limit,
       and the README lists it as a known issue. A copy of the bimodal table
       for training alone, or a last-write count per row, would remove it.
     - No test runs a back end that deep at full load.
       ``top_load_shared_rings_*`` and ``top_load_shared_rings_12_*`` (one to
       four execution cycles) refuse nothing, and ``train_unit`` checks the
       read past the history.
   * - R13-2
     - The interface guide promised both blocks' steps on a shared row, but a
       step that the recorded counter leaves out and a refused operation
       change nothing.
     - medium
     - The interface guide states both exceptions.
     - ``top_dr08_two_instances``, ``top_load_shared_rings_12_exec1``
   * - R13-3
     - The guide's *Update* said the steps apply to the row as it stands at
       insertion, but an operation linked behind an older queued one on the
       same row takes that one's result.
     - low
     - The sentence now says after every older operation on the row.
     - ``train_unit``, ``top_vpc_cond_exit_heavy``
