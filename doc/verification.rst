Maracay-BPU verification
========================

Reference model
---------------

The transaction-level reference model (``dv/model/mbp_model_pkg.sv``) is
written from the interface and microarchitecture guides alone. It keeps its
own copy of every table of the built units: micro-BTB, main BTB with valid
bits and usefulness, bimodal table, the eight tagged tables with usefulness,
the use-alternate counter and the aging counter. The speculative history is a
2,048-bit vector, newest bit at bit 0, with the path history beside it. Every
folded register is computed from its definition, the XOR of ``h[i] << (i mod
W)`` over the table's history length, taken one *W*-bit chunk at a time, and
never updated incrementally. The
model also keeps the return stack, a copy of the FTQ with the repair rules,
and the training rules for each committed block. The merge-point part
(``dv/model/mbp_model_mpp.svh``) keeps the JRS and latency tables, the
merge-point table, the slot records of every FTQ index, the wrong-path buffer's
episode and the update list with its four steps.

The checker module ``mbp_model_check`` is bound into ``mbp_top`` by
``dv/model/mbp_model_bind.sv``. Its ports carry the names of the top-level
ports and internal nets, so any testbench that instantiates ``mbp_top`` and
compiles the bind file gets the checks. The testbench calls
``u_model_check.finish()`` at the end of a test. It runs the end-of-test check
and returns the number of errors.

Synchronization
~~~~~~~~~~~~~~~

The model follows the unit at the two points given in the interface guide
(*Reference model synchronization*).

At each lookup issue (``lookup.valid`` with no bank steal) the model reads
its own BTB set, bimodal row, the eight tagged rows at the sets given by the
lookup's history, their usefulness, the use-alternate counter and its
micro-BTB. The snapshot is taken before the writes of the same cycle. When
the block is written into the FTQ (``ftq_enq``), the model forms its final
shape from the newest snapshot with the block's start PC and history that is
at least two cycles old, and compares it with the written block.

The enable bits are read where the interface guide (*Requests that meet*)
places them, so the model logs the configuration of every cycle. The micro-BTB
hit takes ``CTRL.UBTB_EN`` of the lookup cycle and each micro-BTB write
request that of its request cycle, which is the cycle of the FTQ write or of
an overriding walk's decision. The TAGE metadata of a slot takes
``CTRL.TAGE_EN`` as it stood in s2, the direction of a conditional slot takes
it as it stands in s3 (the cycle of the FTQ write), and the target of a return
found in the BTB takes ``CTRL.RAS_EN`` as it stood in s2. A finalise write
uses the values of its entry's FTQ write. Each virtual slot of a walk takes
``CTRL.TAGE_EN`` as it stands in the cycle after the slot's read, and slot 0
as its block's s2 took it.

The model's micro-BTB entry holds a shape and a walk bit. The bit is set when
the first two BTB slots of the snapshot from the block's start offset start a
walk, whatever ``CTRL.VPC_EN`` holds. A write is requested when s1 missed,
when the final shape differs from the shape that s1 used, target included, or
when the walk bit differs from the one s1 read. A cached return in that shape
takes the return-stack top while ``CTRL.RAS_EN`` is set in the lookup cycle,
and its cached target otherwise. An overriding walk requests a write of the
walked block's shape with the walk target and a set walk bit. The model holds
each request for one cycle, as the unit does, and applies it, search for a
hitting entry and pointer advance included, before the lookup two cycles after
the request. A lookup in the cycle after the request takes the held shape and
walk bit when its start PC is the held one, and sees the table as it was
otherwise, so an entry that the write replaces through the pointer still hits
then. A lookup in the request cycle sees the table as it was. A context flush
drops a write requested in the cycle before its clear cycle, and the pointer
advances when that write's search, made on the table before the clear, would
have taken the pointer's entry. A request in the clear cycle, and a second
request in one cycle, are ``ubtb`` mismatches. The summary counts the
requests, those for the walk bit alone, the writes that a clear dropped, and
the lookups of the same start PC one cycle after a request (of which those of
a block that loops to itself) and two cycles after it.

No net shows the cycle in which a block was in s2. The model therefore first
forms the block with the values of the cycle after its lookup. When a bit
changed between the lookup and the FTQ write, it also tries each value that
the bits held in those cycles (for ``RAS_EN`` from the lookup cycle on) and
keeps the first that gives the written block and TAGE metadata, so a unit
that read a bit in the wrong one of those cycles is not caught. The summary
line counts the blocks that needed a value other than the first, and the
blocks with a conditional slot whose ``TAGE_EN`` differed between s2 and s3.

A lookup is taken as the repeated lookup of a remainder when it follows the
lookup of the block before it by one cycle with the same region, history and
context, that block's first-stage shape was not taken and did not lead to the
remainder, and the second-stage shape of that block (bimodal directions, or
the micro-BTB exit on a hit) ends before a third branch at the new start
offset. The repeated lookup must not update the history or the return stack,
the remainder is formed from its snapshot, and it always writes the
micro-BTB. Without a repeated lookup, a remainder is formed from the snapshot
of the block before it.

Snapshots are kept across repairs, because a block that reaches the FTQ in the
cycle of a repair request is still written and still requests its micro-BTB
write. The model requests micro-BTB writes only with an FTQ write or an
overriding walk, so a block squashed at s3 by a full FTQ writes nothing. A
remainder block is always written.

The return stack has one entry array and two pointers. The front pointer
follows the first stage: every issued lookup applies the action of the
model's own micro-BTB shape. Before it does, the model keeps the whole stack
as the lookup saw it (32 entries and the pointer) with the lookup's history
checkpoint, for the last 32 lookups. Blocks that are later squashed in the
pipeline write entries as they do in the unit, until a restore takes them
back. Each ``ras_restore`` of the unit is applied by its source:

.. list-table::
   :header-rows: 1

   * - Restore
     - Model
   * - FTQ restart (a ``restart`` in the same cycle)
     - Reloads the pointer and the top entry that the restore carries and
       applies the block's action. Entries below the top stay as the
       squashed blocks left them, which is the limit of the
       microarchitecture guide (*Return stack*, *Repair*).
   * - Any other restore (override, repeat, replay, walk override)
     - Takes the newest kept lookup with the restore's history checkpoint,
       pointer and top entry, reloads every entry and the pointer from it,
       and applies the block's action.

The history checkpoint tells apart two lookups at one pointer and top, such
as those before and after a call to a function that returns at once. The
replay of a block that meets the FTQ's refusal in a repair's squash cycle,
one cycle before the restart, is a restore of the second kind. A restore of
the second kind that matches none of the kept lookups is an ``enq``
mismatch, and the model then applies it as a restart. The model does not
read the restore's age field. The age is checked by the unit's assertion
``RewindNamesCheckpoint`` and by the return-stack checker (see *Simulation
counterparts*).

The tail pointer follows the FTQ writes and the model's own repairs. The
checkpoint of each FTQ write is the tail pointer with the top entry as the
block's lookup saw it, and the model reports a lookup whose front pointer
differs from the tail pointer. The restore values are taken from the unit,
and they are checked later through the checkpoints of the blocks that
follow. The summary line counts the restores of each kind, the restores of
the second kind that gave back an entry other than the one at the restored
pointer, and the most cycles between such a restore and the lookup it
returned to.

A context flush resets both pointers in its clear cycle. The model sets the
tail pointer again from the block's checkpoint and final exit when the
restart of a repair requested before the clear comes in a later cycle,
because the later event wins. The summary counts these restarts, and the
clears that followed a restart before any block was written.

At each table write the model finds the committed block that caused it and
applies its own update to its copy of the row. Operations on one row are
kept in commit order. A write must equal the model's row after some prefix
of the pending operations, because the arbiter can merge several operations
into one read-modify-write and can skip an operation that changes nothing.
A BTB operation at the head of its row's list that finds its entry as it
would write it, or finds no entry to invalidate, completes at once and
leaves the list, because the unit reads it after every older operation on
the row and cancels its write. It stays with its block for a refusal, and
its hand-over cycle still opens the window of usefulness values for the
victim of the row's next write. Operations on the other RAMs that the
arbiter merged into a write that changed nothing stay on the model's list.
At a context flush, and at the end of the test, the operations still listed
for a row must together leave it unchanged.

A committed block's bimodal operation is checked like the operations on the
other RAMs. Its steps apply to the model's row as it stands when the write
reaches the RAM, and every later operation of the write steps the value
before it, because it linked behind the first. The model has exactly one
result for each bimodal write, so a write that brings back counters from the
block's lookup over a change made since is a ``bim`` mismatch. The summary
line counts the bimodal writes checked with those on a row that changed after
the lookup of their first block, and the operations of committed blocks that
linked behind an older operation (with those that had a left-out step which
the row they took over would still take).

An operation enters its queue in the cycle after its hand-over, and one that
enters in the cycle of a write takes that write over, so a bimodal write
must cover every operation of a committed block that was handed over two or
more cycles before it. The model tries such prefixes first and reports a
write that leaves one out. The operations of a VPC training walk enter their
queue later than their block's hand-over and are not counted.

A provider's usefulness change belongs to the read-modify-write of its set.
When the model retires the counter update, it takes the way from the row as
that update read it. If the tag is no longer in that row, the usefulness
change is removed from the list and changes nothing, and it never counts in a
later allocation decision. A usefulness write that arrives before the row
write is checked against the model's current row, which is the row as read.

The BTB victim depends on the usefulness sampled with the set read, and that
cycle is not visible at the ports. The model keeps the last 32 usefulness
values of every set, each with the youngest block whose change it wrote, and
accepts a BTB write when the rule gives it for the value the set held at the
hand-over of the oldest listed operation or at any later usefulness write,
or for the value with the listed usefulness changes of older blocks applied.
The last case covers an arbiter that merges an older block's usefulness
change with the allocation into one write and chooses the victim after that
change, as commit order requires.
When one write covers several operations, an entry that an earlier operation
placed counts with usefulness 0 in the victim choice of a later one, so the
later allocation can evict it. An entry that a training walk placed or
rewrote for a new target counts with usefulness 1. This follows from the
placement rules of the microarchitecture guide (*Training*, *VPC training*)
applied in commit order.

The way of a tagged-table allocation follows the sample of the training
guide, which holds every usefulness change of older blocks and of the
allocating block and none of a younger block. The model therefore tries only
the values that the set held from the last change written for the block or
an older one (or from the hand-over, if none came later) up to the first
change written for a younger block, each with the still listed changes of
the block and older blocks applied. Aging pulses are logged too, so a value
before and after each pulse in that window is tried. The table that an
allocation uses is still chosen at hand-over from the usefulness with the
listed operations applied, so a later refusal or aging pulse is not covered
there.

An allocation first looks for its tag in the set with the listed operations
applied, which is the set that training reads in commit order. When a way
already holds the tag, the model writes the new entry into that way (the
lower one when both hold it), sets its usefulness to 0 as for any new entry
and chooses no victim, so no usefulness sample can move it. This is the tag
rule of step 4 in the microarchitecture guide (*TAGE*, *Update*), and it
keeps a tag in at most one way of a set. Tagged entries have no valid bit, so
a way that still holds the zero tag of the initialization walk holds tag 0.
The same rule applies to the allocations of a VPC training walk. The summary
line gives the number of allocations that found their tag.

For every block the model records the whole bimodal row of the block's
snapshot. The ``enq`` group compares it with ``meta.bim_row`` at the FTQ
write, and the ``commit`` group compares it again when the block trains. The
recorded counter of a record is the counter at its offset in that row, so
with a bimodal provider it equals ``provider_ctr``.

The model creates a block's operations by the metadata rule of the
microarchitecture guide (*TAGE*, *Update*). It leaves out the bimodal step of
every conditional record whose recorded counter is saturated toward the
outcome (3 taken, 0 not taken), whichever component provided. This includes
record 2 and a slot that a correction made conditional. It leaves out a
tagged provider's update when the recorded counter is saturated toward the
outcome, the provider and alternate directions agreed and the final
direction was right, but only for a slot that was conditional when it was
predicted. The virtual slots of a VPC training walk take every step. The
summary lines give the bimodal steps and tagged updates left out, and how
many of them would still have changed the row as training will read it (the
model's row with the listed operations applied), by provider kind for the
bimodal steps and by table for the tagged updates. They also count the
bimodal steps left out of record 2 and corrected slots, and the trained
records whose provider and alternate were both tagged tables with the
bimodal steps of those records that were left out, and the bimodal steps
under a tagged provider with those whose recorded counter already pointed
toward the outcome.

An FTQ entry is live from the cycle after its transfer up to the cycle before
the one in which its last instruction retires, as the interface guide defines
it. The model applies the retirements of a cycle before its requests, so a
resolve or correction in the cycle in which its block commits repairs nothing,
and the block commits and trains with its predicted exit. A request that
names an entry in its transfer cycle repairs nothing either, but a resolve at
a record still records its latency and, with ``mispredict`` set, the record's
mispredict flag, which the ``commit`` group compares when the block trains. A
request that names an entry not yet sent is ignored. The summary line counts
requests in their block's transfer cycle, the flags they recorded and the
requests that named an unsent entry.

Every repair at an offset with a record writes the request's type and RVC bit
into that record, except a false hit, whose record keeps the type and RVC bit
that the BTB gave it. A false hit whose restart PC lies at offset 1 of the
next region sets ``straddle``. A wrong-direct-target correction replaces the
type and RVC bit of the exit record with the decoded ones, keeps its BTB hit
flag and way, and leaves the end offset and ``straddle`` as they were.

A slot that was not conditional when it was predicted has zero TAGE
metadata, and the model compares that at the FTQ write and at commit. If a
correction makes such a slot conditional, it trains with the bimodal table as
provider and alternate, and its final prediction is the direction that the
block used for it (taken, because a slot of another type is always the taken
exit).

After a
back-end redirect cuts a block, the last retired instruction is the last of
that block, so a second redirect before the next retirement restores the
state after the cut block without committing it again.

Merge-point structures
~~~~~~~~~~~~~~~~~~~~~~

The model reads its JRS, latency and merge-point tables as they stand at the
start of the cycle of each FTQ write, and from them decides each slot's
confidence, merge-point metadata and hint. It compares all three with the
write, and it compares ``hint_o`` at each transfer with the hint the FTQ
stored, dropped when ``CTRL.MPP_EN`` is clear or a repair has removed the
slot. A transfer up to two cycles after a repair may still follow the shape
before it, as for the fetch group.

At each commit handshake the model trains the JRS and latency tables of every
conditional record. In the next cycle it compares the values it writes with
the ``conf_upd`` net and lands them at the end of that cycle. The direction
the block used is the committed record's ``pred_taken`` and the sample is the
latency the unit recorded, because the guides fix neither value after a
repair.

The wrong-path buffer is followed from the ports alone. The model numbers the
stream's instructions, fills a 32-set tag array with the guide's insertion
and replacement rules, and probes every retire lane after the episode's
branch. A merge found by the retire group of cycle *t* must appear on the
``mp_insert`` net in cycle *t* + 3, bit for bit, and no other insert may
appear. The squash that ends an episode is the model's own repair of the
branch's entry, taken in the cycle of the request.

The model keeps the buffer's two retirement records in every cycle: the
last retirement (PC and FTQ index of the youngest valid lane of the latest
cycle that retired anything) and a commit bit per FTQ entry, set by a lane
with ``last``. It takes the FTQ's enqueue report from each FTQ write it
records and applies it in the next cycle, before that cycle's retire lanes,
so a retirement of the same entry wins. A start beat is classified by the
records as they stood at the start of its cycle, in the order of the
microarchitecture guide (*Wrong-path buffer*, *Start*):

.. list-table::
   :header-rows: 1

   * - Case
     - Model
   * - The last retirement is the beat's branch PC and FTQ index
     - Every valid lane of the cycle is a correct-path step
   * - The commit bit of the beat's entry is set
     - The episode is abandoned at once
   * - A lane of the cycle carries the branch
     - The lanes after it are correct-path steps
   * - None of these
     - The episode waits, and the lanes of the cycle are checked with the
       waiting rule

A waiting episode starts probing at the lane that carries its branch. A lane
with ``last`` set that names the episode's entry before that ends the
episode. The model counts ``episode_abandoned`` for it only when the lane's
PC is above the branch PC. A lane below the branch PC means that a back-end
redirect cut the block before the branch, and the episode ends without a
count, as the guide states. The summary line counts the start beats of each
case, the merges of episodes whose branch retired before or in the cycle
of their start beat, and the waiting episodes that were abandoned or ended without a count.

The update list is modelled in its four steps: candidates from the slot
records of the retiring lanes, the check and allocation one cycle later,
counting two cycles later, and the confidence write three cycles later, where
an insert into the same way drops the outcomes. The changes that land at the
end of each cycle are compared with the ``mpt_change`` net in the next cycle:
the flush, the insert with its set, way and entry (zero in every cycle
without an insert), the confidence of every written way, the counts of drops,
right and wrong outcomes, and the drops split into stale, full and insert.
After a mismatch the model takes the unit's entries, so one fault is reported
once.

The model keeps a written mark beside every recorded slot. It sets the mark
of every slot that names a way when an insert writes that way, in the cycle
of the write, and clears it when the FTQ index is written again. A slot
recorded in the cycle of the write was looked up before it and is marked, and
a later record starts clear. A candidate passes when its way is valid, holds
the recorded generation and its slot is unmarked, so it acts on a way only
when the way has taken no writing insert since the lookup. The unit reads the
mark earlier and covers the last two writes with the generation, which gives
the same result because a way takes at most one write per cycle. In every
cycle, before it counts the group, the model removes each live entry whose
way is invalid or holds another generation, and counts one stale drop for
it.

An insert that hits and would leave the merge PC, distance (after the
``CTRL.UPDATE_MAX`` rule) and register vector as they are writes nothing. The
way keeps its generation and confidence, the outcomes on it in that cycle
still apply, and the net shows no insert. The guides do not say whether an
outcome whose way has both changed generation and takes an insert in the
same cycle is a stale drop or an insert drop. The model counts it as stale,
as the unit does in ``top_mp_buckets``.

The candidates of a retire group are taken in lane order, lowest lane first,
so when fewer entries are free than candidates pass, the older lanes get
them. A group holds two candidates only when two branches with table entries
retire together, which the compressed code of ``top_mp_throughput`` gives.

The model counts every update-list drop by its reason, and every figure line
of a merge-point or trace test prints them:

.. list-table::
   :header-rows: 1

   * - Reason
     - Counted when
   * - Candidate, way invalid
     - The candidate's way is invalid at the check
   * - Candidate, generation changed
     - The way holds another generation at the check
   * - Candidate, fifth in its group
     - Four candidates of the group already took entries
   * - Candidate, no free entry
     - Every entry free at the start of the cycle is taken
   * - Outcome, way invalid or generation changed
     - The way changed after the entry was allocated, also when an insert
       writes the way in the cycle the outcome is applied
   * - Outcome, insert on its way
     - An insert writes the way in the cycle the outcome is applied
   * - List entry, way written
     - The entry's way was written since the entry's lookup, and the entry is
       removed

The test fails when the reasons do not add up to the unit's ``update_drop``
counts. The same lines give how the entries were decided (right, wrong on a
register, wrong at the distance) with the retirements each took, the cycles
with the list full, and the inserts split into new entries, new merge PCs,
the same merge PC with a new payload, and the same payload, which writes
nothing.

The events ``hint_sent``, ``merge_found`` and ``episode_abandoned`` are
counted where the model finds their occurrences. Each pulse must pay one
occurrence that is owed, and every occurrence must have its pulse by the end
of the test. The pulse latency is not checked.

The model counts ``update_drop``, ``mp_conf_up`` and ``mp_conf_down`` from
its own table changes of each cycle. The bit of each of the three in
``events_o`` must be set in cycle *c* + 2 exactly when the model's count of
cycle *c* is not zero. At the end of the test the testbench reads
``EVENT[19]`` to ``EVENT[21]`` over the register bus and requires each to
equal the model's total since the last reset. The figure lines also give,
for each of the three, the cycles with more than one occurrence, the most
occurrences in one cycle, the longest stretch of cycles in which the
occurrences outnumber the cycles, and what a debt of 255 pulses per event,
paid one per cycle, would have reached and lost. ``top_mp_overload``
requires that such a debt would have lost occurrences of all three.

``ftq_refuse`` depends on whether s3 holds a block that is ready to be
written, which no net shows, so the model checks only what the nets allow.
An ``ftq_refuse`` bit in cycle *c* requires ``ftq_enq_ready`` to have been
clear in cycle *c* - 2, an ``ftq_refuse_train`` bit requires an
``ftq_refuse`` bit in the same cycle, and an ``ftq_full_train`` bit requires
an ``ftq_refuse_train`` bit. ``EVENT[22]`` to ``EVENT[24]`` are compared with
the pulses that the monitor counts, and the model prints the pulses beside
the cycles in which the ``ftq_enq`` net offers a block that the FTQ does not
take. The model does not check that the FTQ was full in an
``ftq_full_train`` cycle, and ``ftq_unit`` checks that cycle by cycle against
its own count of the entries.

The invariant that merge-point state is tagged by one live misprediction is
checked twice. The model reports a start beat that names an FTQ entry that is
neither live nor the newest block of its index to commit, or that holds no
mispredicted branch at the beat's offset. The bound
checker holds the assertion ``a_insert_one_episode``: every insert names the
branch of the episode that was live in the cycle of its merge, three cycles
earlier, and one episode inserts at most once. The merge-point table checker
numbers every write to a table way without bound, so a payload is named by
the insert that wrote it and not by the 3-bit generation. Its three
assertions require that a candidate that passes its check
(``CandidateOfCurrentPayload_A``), a list entry that counts
(``EntryOfCurrentPayload_A``) and an applied outcome
(``OutcomeOfCurrentPayload_A``) act only on the payload that the lookup of
their record saw. The unit's own assertion ``TagInTwoWays`` requires that no
tag is held by two valid ways of a set.

The counted events are ``train_drop``, ``update_drop``, ``mp_conf_up`` and
``mp_conf_down``. The monitor adds their counts on the ``event_counts`` net,
compares ``EVENT[12]`` and ``EVENT[19]`` to ``EVENT[21]`` with those sums at
the end of the test, and requires the bit of ``events_o`` in the cycle after
each count to be set exactly when the count is not zero.

A net that ``mbp_top`` lacks (``ftq_enq_idx``, ``mp_insert``, ``conf_upd``,
``mpt_change``) reaches the checker as unknown, and the group that reads it
reports once that its check cannot run.

Training drops
~~~~~~~~~~~~~~

The model follows refused operations through the ``train_drop`` net of
``mbp_top``, which the bind connects to the checker by name. In each cycle
the net shows one valid bit per training queue and the FTQ index of the
block whose operations were refused. The model looks the index up among the
last 16 blocks handed to training and takes the newest match.

For every valid bit the model removes that block's operations for the queue
from its row list, so later writes are compared without them:

.. list-table::
   :header-rows: 1

   * - Queue
     - Operations removed
   * - 0 (BTB)
     - Every invalidate, allocate and target update of the block
   * - 1 (bimodal)
     - The block's one read-modify-write of its row
   * - 2 + *t* (tagged table *t*)
     - Every counter update and allocation of the block in table *t*, with
       the usefulness change of each counter update

A block's own records give at most one operation in the bimodal queue and
in each tagged queue, because every record of a block addresses the same row
and two records on one set merge. The operations of a VPC training walk are
never refused (see the VPC section below). The BTB queue is the one case
where a block can
have several operations, one per record that needs a write. They address one
set and reach the queue in the cycle the block is accepted, so the model
takes one valid bit to refuse all of them as one queue operation. The net
cannot show a refusal of only part of them. If the unit ever refuses part of
a block's BTB operations, the later BTB writes will not match, and the net
will need a mask of refused records to be followed. Usefulness decrements
after a failed allocation and the BTB usefulness increment are direct flop
writes, so no refusal removes them.

Each valid bit counts one refused operation. The ``train_drop`` field of
the ``event_counts`` net must equal the number of valid bits in the same
cycle, and the ``train_drop`` bit of ``events_o`` must be set in cycle
*c* + 1 exactly when cycle *c* had a refusal. At the end of the test the
testbench reads ``EVENT[12]`` over the register bus and requires it to equal
the model's number of refusals since the last reset. The ``drop`` group
reports a refusal that names no recent block or a queue in which the block
has no listed operation, a refusal whose only operation of the block in
that queue is an allocation (an allocation waits for an empty queue), a
count that differs from the refusals on the net and an event bit that does
not follow the refusals of the cycle before.

A refusal can be shown in a cycle after the hand-over of its block, and the
model chooses an allocation table at hand-over. A block handed over between
the two has then chosen its table with the refused usefulness change still counted.
The model does not redo that choice, so a refusal followed by an allocation
on the same set can be reported as an allocation mismatch that is not a
fault of the unit.

Instruction prefetch
~~~~~~~~~~~~~~~~~~~~

The prefetch unit has no table that a lookup reads, so the model follows it
from its own copy of the FTQ, built from the nets that the interface guide
names for this (*Reference model synchronization*):

.. list-table::
   :header-rows: 1

   * - State
     - Taken from
   * - Fetch pointer
     - Every fetch-target transfer, and the first squashed pointer of
       ``ftq_squash``
   * - Enqueue pointer
     - Every block accepted on ``ftq_enq`` with ``ftq_enq_ready``, the first
       squashed pointer of ``ftq_squash``, and a ``ftq_fin`` decision with
       ``redirect`` (back to the entry after the waiting one) or ``drop``
       (back to the waiting entry) in a cycle without a squash
   * - Waiting entry
     - The block accepted with ``ftq_enq_wait`` set, until a squash or a
       finalise write
   * - Line, ``second`` flag, ASID and privilege of each entry
     - The block as the model predicted it and the FTQ accepted it, written
       in the next cycle
   * - ``CTRL.PF_EN`` and ``PF.DIST``
     - Writes on the register bus (``apb_i`` in its access phase with
       ``pready``), in effect from the next cycle
   * - Clear cycle
     - ``context_flush``

From this copy the model plays the window, scan, load stage, output register
and filter of the microarchitecture guide (*Instruction prefetch*) cycle by
cycle, with the prefetch ready input of the port. In every cycle it compares
``pf_valid_o``, and ``pf_o`` bit for bit while it is high. A mismatch prints
the expected and the seen request, and the model then takes the unit's
output register, so one fault is reported once. The model does not read the
pointers that the FTQ passes to the prefetch unit, and it reports a fetch
transfer or an accepted block whose FTQ index differs from its own pointer.

The model counts ``pf_taken``, ``pf_filtered``, ``pf_withdrawn`` and
``pf_waiting``, and requires each bit of ``events_o`` in cycle *c* + 2 to
equal the occurrence in cycle *c*. At the end of a test the drain clears
``CTRL.PF_EN``, waits eight cycles so that no request waits, reads
``EVENT[25]`` to ``EVENT[28]`` and requires each to equal the model's count
since the last reset, and then writes ``CTRL`` back. The summary line gives
the counts, the copy reads, the second lines offered, the reads that
``PF.DIST`` or a copy write held back, the scan wraps, and the withdrawals by
cause.

None of the top-level tests withdraws a request by a walk removal or by a
context flush (the summary lines of ``top_pf_fetch_stall_vpc`` and
``top_pf_refuse_random`` show none). The model follows those two cases at the
top level only where they happen to occur, and ``model_pf_selftest`` covers
them directly.

Checks
~~~~~~

Each group except ``pf`` can be switched off with ``+model_off_<name>``, and
every group can be switched on with ``+model_on_<name>``. The checker ignores
``+model_off_pf`` and says so. It prints the enabled and disabled groups at
the start of every run. It counts every mismatch and prints the first 50
with ``$display``, and it never stops the simulation, so the run always
reaches the testbench's ``PASS`` or ``FAIL`` line under both simulators.

.. list-table::
   :header-rows: 1

   * - Group
     - Compares
   * - ``enq``
     - Every FTQ write: start PC, context, end offset, straddle, exit, target,
       the three records, the TAGE metadata of each conditional slot, the
       recorded bimodal row, and the return-stack checkpoint.
   * - ``hist``
     - The history checkpoint of every FTQ write against the model's queue,
       and the checkpoint of every committed block against the footprints of
       the committed path. After a restart this is the committed path plus
       the corrected exit.
   * - ``fetch``
     - Every fetch-target transfer against the model's FTQ entry, in FTQ
       order. A transfer up to two cycles after a repair of the same entry
       may still carry the old shape. No entry that waits for its walk is
       offered or sent.
   * - ``ubtb``
     - The history and return-stack update at lookup issue against the
       model's micro-BTB prediction, with the link address of a push.
   * - ``restart``
     - Every restart (PC, context, checkpoint, exit, return-stack action)
       against the model's repair of the winning request, within three
       cycles of the request. A redirect held through the initialization
       walk counts as a request in the first cycle after the walk, ahead of
       any redirect of that cycle.
   * - ``commit``
     - The block, metadata, checkpoint and mispredict flags handed to
       training, and commit order.
   * - ``btb``, ``bim``, ``tag``, ``tag_useful``
     - Every write to the BTB set, BTB usefulness, bimodal row, tagged row
       and tagged usefulness, bit for bit. Invalid BTB ways are not
       compared.
   * - ``use_alt``, ``age``
     - Each use-alternate update and aging pulse against the expected
       sequence.
   * - ``end``
     - Pending training, use-alternate updates and aging pulses at the end
       of the test.
   * - ``drop``
     - Every refusal on the ``train_drop`` net against the model's listed
       operations, and the ``train_drop`` count and event bit against the
       refusals.
   * - ``vpc``
     - The walk's metadata of every FTQ write, finalise write and committed
       block, ``ftq_enq_wait`` and the finalise kind, the
       ``vpc_walk`` pulses against the walks that reached the FTQ and the
       ``vpc_new_target`` pulses against the new targets. The walk's target
       and the training walk's writes are compared by ``enq``, ``hist``,
       ``btb``, ``bim`` and ``tag``. Also no training write in a bank that
       a walk reads in the same cycle.
   * - ``conf``
     - The confidence of each slot at every FTQ write, and the JRS and
       latency-table writes on the ``conf_upd`` net.
   * - ``merge``
     - The merge-point metadata and hint of each slot at every FTQ write,
       and ``hint_o`` at every transfer.
   * - ``wpb``
     - Every merge insert on the ``mp_insert`` net, and merges that never
       arrived.
   * - ``ulist``
     - The table changes on the ``mpt_change`` net, and the pulses of
       ``update_drop``, ``mp_conf_up`` and ``mp_conf_down``.
   * - ``mp_events``
     - The pulses of ``hint_sent``, ``merge_found`` and
       ``episode_abandoned``.
   * - ``mp_tag``
     - Start beats that name no mispredicted branch of a live or just
       committed block, and the ``a_insert_one_episode`` assertion.
   * - ``pf``
     - ``pf_valid_o`` in every cycle and ``pf_o`` while it is high, the
       prefetch bits of ``events_o``, and the FTQ index of every fetch
       transfer and accepted block against the model's own pointers.

The model does not compare the predicted-direction bit of a record after a
repair, the resolve latency or the resolved flag, because the specification
does not fix their value after a repair or the exact cycle count.

VPC indirect unit
~~~~~~~~~~~~~~~~~

The VPC rules are in ``dv/model/mbp_model_vpc_pkg.sv``, a class derived from
the model that fills in its VPC hooks. The checker always builds this class.
The rules take effect while the ``vpc`` group is enabled, which it is by
default, and ``CTRL.VPC_EN`` is set. With either of them off, an indirect
exit takes the BTB target. If you turn the group off with
``+model_off_vpc`` on a unit that walks, the ``enq`` group reports every
walked target.

The model keeps the last 16 values of every table row, usefulness row and
the use-alternate counter with the cycle of each change, so it can read any
row as it stood at the start of a recent cycle. It also keeps the last 64
lanes of the ``vpc_lookup`` net of ``mbp_top``, which shows each virtual
slot that a walk reads in the cycle of the read.

When the final shape of a block ends at a taken ``BrInd`` or ``BrICall``
exit, the model walks virtual slots 0 to 7 in order. Slot 0 is the exit's own
BTB entry, as ``vpc_start_t`` in ``mbp_pkg`` defines it, with the TAGE rows of
the block's own lookup. Slot *k* from 1 on hits on a valid ``BrVirt`` entry
with the virtual region's tag, the block's ASID and privilege and the
branch's offset, in the BTB set of the virtual region in the bank of the
slot's parity. The model reads the slot's BTB set, bimodal row, tagged rows,
their usefulness and the use-alternate counter as they stood in the cycle in
which ``vpc_lookup`` showed the slot for the block's region, history and
context. The direction is the full TAGE prediction for the virtual region,
the block's history and the branch's offset. The first slot that hits and is
predicted taken gives the target, and with no such slot the target is slot
0's. The model then expects ``meta.vpc`` with ``valid`` set, ``win`` and the
winning slot, and the provider, provider direction and BTB hit of every slot
up to the winner, at the FTQ write and at commit. Slots after the winner are
not compared, and the model keeps the unit's values for them. A block whose
exit is not an indirect jump or call must have ``valid`` clear. A slot that
the walk needed but ``vpc_lookup`` never showed is reported, and the model
then reads it in the cycle of the guide's schedule.

A walked exit's own BTB entry is slot 0 of its walk, so the ordinary BTB
rules (target update, allocation and usefulness) leave that record alone,
and the training walk trains it. Training follows each committed block whose
exit is a taken indirect jump or call with ``meta.vpc.valid`` set. The model
decides the training walk when the block is handed to training, from its
rows with every operation of older blocks applied, which gives the effect of
one walk in flight that later walks wait behind. The usefulness changes of
older blocks that are still listed count in the victim of a new target too,
because the unit reads the set after they are written. The way whose
usefulness the walk sets is therefore the way that the unit places the
target in, and the summary line counts the new targets whose victim such a
change moved. The decision is written as ordinary operations on the virtual
rows, so the table-write groups compare every BTB, usefulness, bimodal and
tagged write bit for bit.

.. list-table::
   :header-rows: 1

   * - Case
     - Operations
   * - Correct prediction from slot *k* (slot 0 when no slot won)
     - +1 on the usefulness of slot *k*'s BTB way if that entry still holds
       the target, then direction training of slot *k* and of every slot
       before it whose ``meta.vpc.provider_taken`` bit is set
   * - Mispredict, target in slot *j*
     - +1 on the usefulness of slot *j*'s BTB way if that entry still holds
       the target (lowest slot when several hold it), then direction
       training of slots 0 to *j*
   * - Mispredict, new target
     - The target written into the least useful slot (a slot without an
       entry counts 0, ties go to the highest slot) under the ordinary BTB
       placement rule, with its usefulness set to 0 and raised by one. Then
       -1 on every other slot that has an entry when all eight had
       usefulness 1 or more, and direction training of slots 0 to the new
       slot.

Direction training moves slot *k* toward taken and the slots before it
toward not taken. Each slot trains the provider recorded in ``meta.vpc``, a
tagged counter or the bimodal counter of the virtual row, and allocates
above the provider when the provider's direction was wrong. A provider of 0
or above 8 is the bimodal table, so a slot that the walk did not read (zero
metadata) trains its bimodal counter. Every trained slot counts as one
trained conditional for aging, after the block's own conditionals. The slots
that a correct prediction leaves out were predicted not taken and were
right, as the microarchitecture guide (*VPC training*) gives it, so they
neither train nor count for aging.

A block that passes a walk in progress is trained by the model in commit
order, behind the whole walk. The guide lets such a block pass only when it
shares no row with the walk, and a block that trains conditionals passes
only when its count cannot move the wrap of the aging count across the
walk's slots. Its rows and the position of every aging pulse are then the
same in both orders, so the model needs no rule of its own for the pass.

The model expects one ``vpc_new_target`` pulse for each training walk that
finds a new target, and it decides that at hand-over. A reset ends a walk in
flight, and the unit then gives no pulse if the walk had not yet decided.
When reset is asserted, the model takes back every new target whose pulse
has not arrived and whose placement is still unwritten. A new target whose
placement was written before the reset had decided, so its missing pulse is
still reported at the end of the test. The summary line gives the number of
new targets taken back.

These are the assumptions where the guide leaves the rule open. A
difference on any of them shows as a mismatch, and the guide's rule then
decides which side changes.

- Virtual training changes no tagged usefulness and no use-alternate
  counter, because the metadata holds no alternate prediction.
- An ordinary BTB operation never matches a ``BrVirt`` entry, and a virtual
  operation matches only one.
- A remainder block with an indirect exit is walked from the lookup that
  read its rows.

The operations of a training walk are never refused, so a refusal on the
``train_drop`` net takes only the named block's own operations in that
queue. A refusal that finds only walk operations of the block listed is
reported.

The model also checks the bank rule of a walk: no BTB, bimodal or tagged-
table write may land in a bank that ``vpc_lookup`` shows in the same cycle.
It counts the usefulness writes to a set that a walk reads in the same
cycle, which the walk sees only from the next read on.

The latency and same-cycle figures of the VPC tests come from this model.
The decision cycle of a walk is the cycle of its FTQ write, or of its
finalise write for an entry that waited, counted from its block's lookup
as cycle 1, as the requirements' bound counts it. For a repeated block this
is the repeated lookup. It is kept per winning slot and for a micro-BTB hit
and miss, and apart for walks whose micro-BTB entry gave another exit with
the walk bit set. The summary also counts the slot reads that came later
than the guide's schedule (slots 0 and 1 with the lookup, slot *k* *k*/2
cycles later).

Prediction goes on behind a walk, and the model takes each FTQ write from
the lookup that matches its own next PC and history. Every walk that wins
must have read slot 1 beside its lookup and, from slot 2 on, read slot 2 in
the next cycle, and slot *k* must be decided by cycle ceil((*k*\ +1)/2)+2
from the lookup. Anything else is a ``vpc`` mismatch. Walks past
ceil(*k*/2)+2 from their lookup are still counted by cause (a start later
than the cycle after the lookup, an older walk's read in the lookup cycle, a
training steal on the pair, a micro-BTB entry with another exit, or none of
these), so that a failing run names its cause.

Walk bit and repeat
~~~~~~~~~~~~~~~~~~~

A lookup may walk when ``CTRL.VPC_EN`` is set in its cycle and the model's
micro-BTB missed, gave a taken ``BrInd`` or ``BrICall`` exit, or hit with the
walk bit set. A lookup also may walk as the repeat of an unannounced walk.
The repeat has the start PC, history and context of a lookup that could not
walk and whose slots start a walk with ``CTRL.VPC_EN`` set in the cycle after
it. It is the next lookup after that one and the one behind it, two or more
cycles later, because s1 holds the repeat behind a walk in progress, and no
restart comes between. No net shows the repeat flag, so the model infers it
this way. A repeat is never repeated again, and one that s1 took with
``CTRL.VPC_EN`` clear starts no walk and keeps the target of s2. The repeated
remainder read of a block never may walk.

A lookup that may walk must show slot 1 on lane 1 of ``vpc_lookup`` in its own
cycle with its region, history and context, and ``vpc_active`` must be set in
that cycle. The read's offset must be the exit offset of the micro-BTB shape
when the hit gives a taken exit, and zero otherwise. A slot-1 read beside a
lookup that may not walk, or without a lookup of its block, is a ``vpc``
mismatch. A lookup that a bank steal keeps from issuing is not checked.
``vpc_active`` is checked only in these lookup cycles, not in the cycles in
which s1 holds such a block.

A block whose slots start a walk must have been looked up as a block that
may walk. When its lookup could not walk, or the block is a remainder, the
unit repeats it from s1, so an FTQ write of it from that lookup is a ``vpc``
mismatch. The summary counts the lookups that may walk, those on a set walk
bit with another exit, the repeats, the walks decided from a repeat and
those past the bound, and the blocks written without a repeat.

Early FTQ write
~~~~~~~~~~~~~~~

At the FTQ write of a walked block the model decides from the ``vpc_lookup``
reads whether the walk has decided. A slot is decided two cycles after its
newest read, and slot 0 by the block's s3 cycle. When every slot up to the
winner, or all eight without a winner, is decided, the write must carry the
walk target and ``meta.vpc`` with ``ftq_enq_wait`` clear, as above.
Otherwise the model expects ``ftq_enq_wait`` set, a zero ``meta.vpc`` and
the provisional target: the micro-BTB's target when the lookup hit an entry
whose exit is a taken ``BrInd`` or ``BrICall`` at the branch's offset, and
the BTB target otherwise (always for a remainder). The block's shape with
that target is compared as for any block, and it writes the model's
micro-BTB. A second waiting entry while one waits is a ``vpc`` mismatch.

At ``ftq_fin`` with ``valid`` set the model walks the slots again from the
kept lookup and compares the target (``enq``), ``meta.vpc`` and
``redirect``, which must be set exactly when the walk target differs from
the provisional one. It then writes the target and metadata into its entry
and times the decision. On a redirect it removes every entry behind the
waiting one, drops its kept lookups, restores its history and return stack
from the entry's checkpoint with the exit and the walk target applied, takes
the walk target as its next PC, and writes the block's shape with the walk
target into its micro-BTB. A ``drop`` must come in the cycle of a context
flush. The model then removes the waiting entry and every entry behind it,
restores the history from the entry's checkpoint without an exit, expects
the next block at the entry's start PC, and accepts one restart at that PC.
A finalise write while no entry waits is ignored while a repair is on its
way, because the repair's squash has removed the entry, and is a ``vpc``
mismatch otherwise. An ignored one with ``redirect`` set in the cycle of the
repair request still writes the block's shape with the walk target into the
micro-BTB, as a block that s3 writes in that cycle does, and one in a later
cycle writes nothing.

The ``fetch`` group reports a transfer of a waiting entry, and an offer of
one (``fetch_valid_o`` with its index while ``fetch_ready_i`` is low), up to
and including the decision cycle. The summary counts the cycles in which the
fetch port was ready while the next entry waited.

Without the ``ftq_enq_wait`` and ``ftq_fin`` nets, the checker ports stay
unknown under the simulator and the flag cannot be checked. The model then
reports once a block that it expects to wait, which never happens with a
unit that keeps the block in s3 until the decision. Verilator cannot build
the bind without the nets.

Self-test
~~~~~~~~~

``tb_model`` drives ``mbp_top`` through its ports with a small program of
32-bit instructions: reset, a few sequential blocks, a loop of two direct
jumps that the unit learns from predecode corrections, a conditional that
mispredicts on the last trip, and a back-end redirect in mid-block. It ends
with ``PASS`` when the model reports no error and the last trips of the loop
needed no repair other than the exit. Run it with ``make test
SELECT=model_selftest``.

The self-test drives ``pf_ready_i`` low in three cycles of every seven and
holds fetch for 300 cycles after reset, so that the FTQ fills and the prefetch
unit offers, filters and withdraws requests.

``tb_model_pf`` drives the prefetch part of the model alone, without the
RTL, and gives it in every cycle the port and the event bits that the guides
lead to. Its sequences are an empty FTQ, one line, a straddling block in each
half of its line, a filter hit against the filter and against a waiting
request, the same line under another ASID, withdrawal by a fetch transfer,
by a squash, by a walk removal two cycles after the decision, by clearing
``CTRL.PF_EN`` and by a context flush, the scan passing entry 127 and the
pointer wrap, ``PF.DIST`` of 2, and a line that waits in the load stage
while the request ahead of it is withdrawn, which must not reach the port in
the next cycle. It requires no model error, the event
totals of the sequences, and one error each for a wrong event bit and an
unexpected request. The expected values and the model were written from the
same reading of the guides, so the test shows that the model does what that
reading says, not that the reading is right. Run it with ``make test
SELECT=model_pf_selftest``.

Testbench
---------

The top-level testbench (``dv/tb``) is module-based SystemVerilog. It
instantiates ``mbp_top`` with the reference model bound in, and drives it with
three bus-functional models:

.. list-table::
   :header-rows: 1

   * - Model
     - What it does
   * - I-cache (``mbp_tb_icache``)
     - Takes fetch targets with random backpressure and latency and reads the
       block's halfwords from the program image, plus the next region's first
       halfword when ``straddle`` is set. It takes prefetch requests, and
       with its tags on it also misses (see *I-cache tags and prefetch*).
   * - Decoder (``mbp_tb_decoder``)
     - Predecodes RV64GC, compressed instructions and region-crossing 32-bit
       instructions, classifies branches by the link-register hints and sends
       all four correction kinds.
   * - Back end (``mbp_tb_backend``)
     - Follows the true path from a trace or a synthetic program, walks wrong
       paths through the image with the unit's own predictions, keeps a
       512-entry ROB, resolves two branches per cycle out of order with random
       latency, streams wrong paths, retires up to eight per cycle, and sends
       traps, fence refetches with both flush kinds and context changes. Three
       settings serve the merge-point tests: a gap between data beats, a
       share of streams that break the second port rule (their beats spread
       out, younger instructions retiring before the last one), and traps
       that may come while a stream is still being sent.

The I-cache model takes every prefetch request, because it holds every line.
With ``+pf_refuse=N`` the testbench refuses the prefetch port in runs of 1 to
``+pf_refuse_run`` cycles that start in *N* percent of the cycles, drawn from
a generator of its own so that the rest of the test is unchanged. Such a test
fails when no request waited or none was withdrawn since the last reset.
``+icache_latency`` sets the I-cache latency of the random program.

A monitor checks the history after every repair and redirect against the
footprints of the committed path, the restart latency, the
training of each committed block (every retired branch trains exactly once),
commit order and the event counters. It also measures the figures that the
README reports. For each hint the testbench follows the branch's
retirement and counts the merge point as right when the merge PC retires
within the hinted distance. Each test ends with a ``PASS`` or ``FAIL: reason`` line, and a
cycle watchdog ends a hung test as a failure.

A restart must reach s1 in the third cycle after its request, one cycle later
for each lookup that training displaced in that window and for each cycle from
the third on in which the FTQ is full (``ftq_enq_ready`` of ``mbp_top`` low),
because the lookup then waits in s1 for a free entry. A restart that comes
later is an error. A new request that arrives by the cycle in which the
restart is due supersedes it.

While a context flush holds prediction, the restart of every repair or
redirect, including the redirect that requested the flush, must reach s1 in
the cycle after the flush clears the tables, and not earlier, with the same
allowance for displaced lookups and a full FTQ after that cycle. A flush
requested while an earlier one still holds prediction may be served by the
clear in progress or wait for a clear of its own, because the guides give no
latency from a request to its clear. If the restart has not come after the
first clear, the monitor gives it the window of the next clear, provided
that clear comes after the request and no other request arrived before it.
A flush requested after a repair but before the cycle in which its restart is
due holds s1 from the cycle after the flush request, so a restart that has
not come by its due cycle then gets the window after that flush's clear.
The monitor takes the cycle of a clear from the ``context_flush`` pulse and the cycle of a displaced lookup
from the ``lookup_replay`` pulse. Both outputs are registered, so each event
is dated one cycle before its pulse. The test summary prints how many
restarts waited for a free FTQ entry, the longest wait, and how many came
after a second clear.

After every reset the testbench holds the ports to the cycles of the
interface guide (*Clock and reset* and *Events*), counted from cycle 1 as the
guide counts them. Every ``STATUS`` read must return ``INIT`` as the reset
table gives it for the read's setup cycle. ``fetch_valid_o`` must not rise
before the table's cycle. After a reset with no redirect on the port and no
context flush requested before the first fetch target, the first
``block_enq`` pulse and the first cycle of ``fetch_valid_o`` must fall exactly
in the table's cycles. When every redirect came during the walk, the first
``be_redirect`` pulse must come in the cycle that *Events* gives for a
redirect held through the walk. Each reset prints the cycles it measured.

The unit testbenches in ``dv/unit`` were written by the designers of their
units from the same specification. They are not independent of the RTL, and
the top-level tests and the reference model are the sign-off checks.

I-cache tags and prefetch
~~~~~~~~~~~~~~~~~~~~~~~~~

By default the I-cache model holds every line. Fetch then waits only for the
model's random backpressure and latency, and every prefetch request is taken
and ignored. With ``+ic_tags`` the model keeps the tags of a 32 KiB, 8-way
cache of 64-byte lines with LRU replacement, and miss registers that fetch
and prefetch share. A tag holds the line address alone, because every context
runs from the same program image.

A fetch target needs the line of its start PC, and a block with ``straddle``
set in the upper half of its line also needs the next line. While the head
block's lines are missing or in flight, ``fetch_ready_i`` is low. The model
starts a fill for each missing line of the head block as soon as a miss
register is free, and the fill places the line over the least recently used
way of its set after the miss latency. The head block has first claim on the
free miss registers. A prefetch of a line that is present or in flight is
taken and does nothing. A prefetch of a missing line is taken and starts a
fill when a miss register is free, and is refused while none is. The model
decides both ready inputs in the middle of the cycle from that cycle's
payload, so ``fetch_ready_i`` depends on ``fetch_o`` and ``pf_ready_i`` on
``pf_o``, but neither depends on a hint.

.. list-table::
   :header-rows: 1

   * - Plusarg
     - Default
     - Effect
   * - ``ic_tags``
     - off
     - Turns the tags and miss registers on.
   * - ``ic_miss_latency=N``
     - 20
     - Cycles from the start of a fill to the placing of its line.
   * - ``ic_mshrs=N``
     - 4
     - Miss registers.
   * - ``pf_ready_percent=N``
     - 100
     - ``pf_ready_i`` is high in at most *N* percent of the cycles, drawn at
       random.
   * - ``pf_off``
     -
     - Writes ``CTRL.PF_EN`` = 0 after every reset, before the first fetch.
   * - ``pf_dist=N``
     -
     - Writes ``PF.DIST`` = *N* after every reset, before the first fetch.

Every top-level test prints one line that starts with ``icache:``. A trace
test gives the figures of the window over which it measures fetch blocks per
cycle, from the start of the program to its last record, and every other test
those of its whole run.

.. list-table::
   :header-rows: 1

   * - Figure
     - What is counted
   * - Demand misses
     - Fills started for a line of the block on the fetch port
   * - Stall cycles
     - Cycles with ``fetch_valid_o`` high and a line of the head block
       missing or in flight
   * - Fetch blocks and instructions per cycle
     - Fetch-target transfers and retired instructions per cycle
   * - Prefetches taken
     - Prefetch transfers
   * - Started a fill
     - Prefetches taken for a line that was neither present nor in flight
   * - Prefetched lines used
     - Lines placed by a prefetch fill that a fetch target then took, once
       per fill
   * - Evicted unused
     - Lines placed by a prefetch fill and replaced before a fetch target
       took them

Prefetch port checks
~~~~~~~~~~~~~~~~~~~~

The I-cache model holds the prefetch port to the interface guide in every
top-level test:

- ``pf_valid_o`` is low while ``rst_ni`` is low.
- A request that waits without ``pf_ready_i`` is offered again with the same
  payload in the next cycle, or withdrawn. A withdrawn request is not
  replaced in the next cycle, so ``pf_valid_o`` falls.
- A request is withdrawn only when a cause of the guide's table met it in its
  last cycle, and every such cause withdraws it. The causes are a
  fetch-target transfer of its entry, a squash on ``ftq_squash`` that covers
  its entry, an overriding decision on ``ftq_fin`` in the cycle before that
  removes its entry, the clear cycle of a context flush, and ``CTRL.PF_EN``
  reading 0.
- A new request names an entry written into the FTQ at least four cycles
  before.

The I-cache model follows the FTQ through the ``ftq_enq``, ``ftq_enq_ready``,
``ftq_enq_idx``, ``ftq_enq_wait``, ``ftq_fin``, ``ftq_squash`` and
``context_flush`` nets of ``mbp_top``, read hierarchically. An overriding
decision removes the entries written after the waiting entry and counts
only while an entry waits and no squash comes in its cycle.
``CTRL.PF_EN`` is followed from the writes on the register bus. These
checks do not predict which line is offered or when. The reference model
does that. Each test's summary prints the requests taken and the
withdrawals by cause.

Test plan
---------

Tests are registered in ``dv/tests.mk`` and ``dv/tb/tests.mk`` and run with
fixed seeds by ``make test``. Every test whose stimulus is drawn at random
runs on at least three fixed seeds under both simulators. ``top_random``
has its three seeds in ``top_random_1`` to ``top_random_3``. Every
``top_vpc_*`` test, the seven merge-point tests below, the two interpreter
traces and ``top_dr03_random_start`` are registered again with the suffixes
``_seed2`` and ``_seed3``, except ``top_vpc_wait``, whose further seeds are
``_seed2`` to ``_seed5``. The ``top_meet_*`` and ``top_pf_*`` tests run on
seed 1 only, and the two storm tests run on seeds 1 to 3 (``top_storm_1`` to
``top_storm_3`` and ``top_storm_dispatch_1`` to ``top_storm_dispatch_3``).
The run times given for the prefetch tests are the range over the runs of
``make test`` made with two tests at a time, which varies with the load of
the machine.

.. list-table::
   :header-rows: 1

   * - Test
     - What it covers
   * - ``top_straight``, ``top_loops``, ``top_dr11_branchy``
     - Blocks per cycle on warm straight-line code, loops, and regions with
       two and three branches (target at least 0.95)
   * - ``top_bubbles``, ``top_bubbles_walked``
     - Bubbles per taken branch on micro-BTB and main-BTB hits. The
       ``_walked`` run then measures bubbles per walked indirect exit. Eight
       handlers behind one dispatch branch come twice in a row each, so the
       first visit overrides the micro-BTB's cached target and the second
       confirms it, for every winning slot, and the handlers return through
       a shared chain of 12 jumps. A walk's bubbles are the cycles up to the
       lookup of the second block behind it that stays, beyond one per
       block, without the cycles in which the FTQ was full. The test fails
       when a confirmed micro-BTB target costs more than the lookup repeats
       that the walk forces, whatever its decision cycle, or an override
       more than its decision cycle minus one plus repeats. A walked block
       that meets a full FTQ at s3 is left out.
   * - ``top_bubbles_cond``, ``top_bubbles_cond_ubtb``
     - Bubbles per taken conditional on main-BTB hits. Each region ends in an
       always-taken conditional at halfword 11 to the next region. The first
       runs 24 regions with ``CTRL.UBTB_EN`` clear, and the second 70 regions
       (more than the micro-BTB holds) with every enable set. After warm-up,
       400 cycles and the 2,000-cycle window must be free of repairs, and the
       test fails above 1.05 bubbles.
   * - ``top_full_load``, ``top_full_load_not_taken``
     - Training refusals under full prediction load. The first runs a ring of
       40 regions with one always-taken conditional at halfword 11, and the
       second 24 regions with three known not-taken conditionals at
       halfwords 2, 5 and 8. Every enable is set, fetch is always ready,
       eight instructions can retire per cycle and 30% of the rightly
       predicted branches are resolved. Over 3,000 cycles after warm-up the
       test requires at least 0.99 fetched and committed blocks per cycle.
       It counts every valid bit of the ``train_drop`` net (one refused
       operation each) and divides by the records trained in the window, and
       it fails at 1% or more. Neither is listed as a known failure.
   * - ``top_full_load_tagged_alt``
     - The same rules on a ring of 48 regions with one conditional at
       halfword 11, which branch *k* takes on every visit except visit
       4 + (*k* mod 16). Each of these mispredicts allocates above the
       provider, so most records are predicted by a tagged provider with a
       tagged alternate. The test also fails when fewer than 50% of the
       records trained in the window had both a tagged provider and a tagged
       alternate.
   * - ``top_full_load_skip_exec1``, ``top_full_load_skip_exec4``
     - Training refusals under full load on a ring of 48 regions from 0x400000.
       Region *k* holds a 16-bit conditional at halfword 11 whose target is the
       first instruction of region *k* + 1, and 32-bit plain instructions
       elsewhere, with a 16-bit one at halfword 10. Region 48 holds a 16-bit
       plain instruction and a 16-bit jump back to region 0. Branch *k* is not
       taken on its execution 4 + (*k* mod 16), counted from 0, and taken on
       every other. ``CTRL`` keeps its reset value, which the test reads back
       before the window. Fetch is ready in every cycle, the decoder takes each
       block in the cycle after its transfer, every instruction executes in
       exactly one cycle (``_exec1``) or four (``_exec4``), and up to eight
       retire per cycle. The back end resolves 30% of the rightly predicted
       branches of the true path, every mispredicted one and every branch of a
       wrong path. It sends no trap or redirect, and a mispredict stream only
       after a mispredict. The warm-up ends once no repair has come for 400
       cycles. The test then reads ``EVENT[12]`` and ``EVENT[11]`` at both ends
       of a 3,000-cycle window and counts the branches retired in it, each of
       which trains once. It fails when the refusals reach 1% of those
       branches, when the window has a repair, when fewer than 0.99 blocks per
       cycle are fetched or committed, or when fetch was not ready or a block
       was decoded late in any cycle after reset.
   * - ``top_load_shared_rings_exec1`` to ``_exec4``,
       ``top_load_shared_rings_exec_random``,
       ``top_load_shared_rings_12_exec1``, ``_12_exec2``,
       ``top_load_shared_rings_12_exec_random``
     - The load and refusal rules of ``top_full_load_skip_exec1`` on two
       rings of 32-bit code at 0x400000 and 0x402000 (PC), 512 regions
       apart, so that conditional *k* of one ring shares its bimodal counter
       with conditional *k* of the other (halfword 12 of the same row and
       bank). Each ring has 30 regions, or 12 in the ``_12`` tests, with the
       conditional at halfword 12 to the next region, and ends in a region
       that jumps to the other ring. The first ring's conditionals are always
       taken, and the second's are taken on their first two visits and never
       again. Every instruction executes in one to four cycles
       (``_exec1`` to ``_exec4``) or one or two at random
       (``_exec_random``). The test also fails when the window does not
       train one branch per cycle within 1%, holds no bimodal write, or has
       a bimodal write that differs from the model. With 12 regions a
       branch's partner trains between the branch's lookup and its bimodal
       write, so the write must keep the partner's step. The ``_12`` tests
       also fail when no bimodal write of the window meets a row that changed
       after its block's lookup.
   * - ``top_load_tagged_alt_1`` to ``_3``
     - Training refusals under full load for one TAGE provider and
       alternate class, with one, two and three conditionals per region.
       This row gives the method that the four ``top_load_*`` groups share.
       Every taken exit of these programs appends footprint 0 with path bit
       1, so the global history stays zero and the path history all ones,
       and each branch reads the same tagged entries on every visit. The
       tables are warmed with the I-cache refusing 60% of the cycles, a
       back-end redirect then empties the FTQ and the ring runs 500 cycles
       at full load (fetch always ready, eight retirements per cycle, 30% of
       the rightly predicted branches resolved) before a 3,000-cycle window.
       Each record trained in the window is classed from the TAGE metadata
       on the commit port, which the reference model checks. The test fails
       when the class is not reached, below 0.99 fetched or committed
       blocks per cycle, when a repair starts in the window, and at 1% or
       more of the trained records refused. It counts each valid bit of the
       ``train_drop`` net and prints the refusals by queue and by the region
       of the refused block. In this group a ring of 40 regions holds
       conditionals that are taken on their first two visits and never
       again, so table 2 provides a not-taken prediction and table 1, which
       is no longer trained, a taken one. The class is a tagged provider
       with a tagged alternate that disagrees, in more than 50% of the
       trained records.
   * - ``top_load_bimodal_alt_1`` to ``_3``
     - The class is a tagged provider with the bimodal table as alternate
       whose direction is not the outcome, in more than 50% of the trained
       records. Each bimodal counter is shared by an always-taken branch and
       a not-taken one in regions a multiple of 512 apart, each with a
       table 1 entry, so each finds the counter where the other left it,
       on the wrong side. With two and three conditionals per region, the
       partners of the further counters lie in runs of their own, and the
       64 entries of the micro-BTB keep some partners closer than a block
       takes from lookup to training.
   * - ``top_load_bimodal_1`` to ``_3``
     - The class is the bimodal table as provider with a counter short of
       the outcome's end, in more than 50% of the trained records. The test
       clears ``CTRL.TAGE_EN``, and each branch is not taken twice and then
       taken, so the counter steps on two visits in three. The taken visits
       mispredict, because a bimodal provider's counter leaves its end of
       the range only on an outcome that it mispredicts, so these tests
       cannot reach full load.
   * - ``top_load_mix_1`` to ``_3``
     - The branch pairs of ``top_load_bimodal_alt_1`` in alternate regions
       of two runs and the conditionals of ``top_load_tagged_alt_*`` in the
       other regions of the first run, one to three per region. The test
       requires at least 20% of the trained records in each of the two
       classes. The ``top_load_tagged_alt_*`` tests and ``top_load_mix_1``
       and ``_2`` pass, and the others are known failures.
   * - ``top_filter_in_flight``
     - A loop of one region: a conditional at halfword 0 that is never
       taken and resolves 24 cycles after dispatch, which holds each block
       back from commit, and the loop branch at halfword 2, taken at random
       in 90% of its visits. The not-taken path jumps back from a halfword
       whose footprint and path bit equal the loop branch's, so every
       instance reads the same tagged entries. Younger instances are
       predicted from a saturated counter while an older one that
       mispredicted still waits to train. After 12,000 instructions with
       every table the test fails when the model counts no left-out tagged
       update that would have changed the row as read. It then clears
       ``CTRL.TAGE_EN`` for 12,000 more and fails when the model counts no
       such bimodal step. The model checks every table write throughout.
   * - ``top_dr01_mid_redirect``
     - Redirect in mid-block after a retired not-taken slot 0
   * - ``top_dr02_same_cycle``
     - Same-cycle mispredicts in one entry in both lane orders, late resolves
       beyond the exit
   * - ``top_dr03_reset``, ``top_dr03_random_start``
     - Reset alone, reset in mid-traffic, a request on every port in the
       first cycle after reset, random initial state. ``top_dr03_reset`` also
       sets up ``STATUS`` reads in every cycle from 125 to 133 over its three
       later resets, and keeps fetch ready through the walk of the one
       without a redirect. It fails unless reads were set up in the last
       cycle that returns ``INIT`` 1 and in the cycle after it, and unless
       one reset had no redirect and one held a redirect through the walk.
   * - ``top_dr04_fence``
     - FENCE.I with training in flight, no hit for any block of the old code
   * - ``top_dr07_ras_limit``, ``top_coroutine``
     - The pointer-and-top limit of the return stack after a back-end
       repair, coroutine returns
   * - ``top_ras_chain_32``, ``top_ras_chain_31``
     - A main loop calls the first of three functions that call each other
       in rotation down to 32 (31) live return addresses. Each function
       tests the depth with a conditional and returns at once at the limit.
       The true path must reach exactly that depth. After 20,000 warm-up
       instructions the test runs to 55,000 and fails when it measured
       fewer than 100 returns per level, when any return mispredicts or is
       corrected by predecode as a missed return, or when any other branch
       mispredicts or is corrected.
   * - ``top_dr08_two_instances``
     - Two in-flight instances of one branch one step from saturation. The
       testbench follows the watched counter through the bimodal operations
       of the blocks on its row. Each write must equal the counter as it
       stands, stepped by the operations handed over two or more cycles
       before it. The test fails on a write off that value and on an
       operation never written.
   * - ``top_linked_left_out``
     - Two conditionals in one region, the first one mostly not taken. A
       block that leaves out the first one's step links behind an older
       block that stepped it, and the counter must keep the older block's
       value. The model checks every write, and the test fails when no
       such case is reached.
   * - ``top_after_commit``
     - Redirect right after a block committed
   * - ``top_redirect_first``
     - Redirect after reset once predecode corrections have added taken
       exits and return-stack moves, before any instruction retires
   * - ``top_btb_merge``
     - Two new jumps in back-to-back blocks that commit together into a BTB
       set whose one invalid way kept its usefulness through a FENCE.I, so
       the second allocation evicts the first one in the same write
   * - ``top_straddle``, ``top_three_branches``
     - Taken 32-bit branch at offset 30, three branches to train in one block
   * - ``top_patch``
     - Code rewritten after the BTB learned it (false hits and wrong targets)
   * - ``top_random_1`` to ``top_random_3``
     - Random programs with backpressure, redirects, flushes, context changes
       and resets under traffic
   * - ``top_pf_refuse_threaded_interp``, ``top_pf_refuse_random``
     - The threaded-code trace and the random program with the prefetch port
       refused from 20% of the cycles, in runs of up to 8 and 16 cycles
   * - ``top_pf_fetch_stall``, ``top_pf_fetch_stall_vpc``
     - The random program with a 40-cycle I-cache latency, so that the FTQ
       fills behind the fetch-target port, and the prefetch port refused in
       rare runs of up to 300 cycles. The second test makes a quarter of the
       exits indirect.
   * - ``top_meet_commit_repair``
     - A mispredicted branch that ends its block as fetched resolves in the
       cycle it retires, so the resolve meets the commit of its own block.
       The back end's ``head_resolve_percent`` setting does this, and slow
       resolves (12 to 24 cycles) bring the branches to the head unresolved.
       The block must commit and train with its predicted exit and no restart
       may follow. The back end retires nothing else in that cycle and
       redirects to the true path in the next, and the testbench's committed
       history takes the predicted exit of the block instead of the true one.
       It needs 100 such commits, 20 of them at conditional branches and 5 at
       other branches, and it stops at its first testbench error, because the
       back end cannot follow the true path after a restart goes astray.
   * - ``top_meet_repair_transfer``
     - Random programs with an I-cache that takes a block in every cycle,
       resolves after 1 to 6 cycles, and traps and fences that keep
       corrections coming. It counts mispredicting resolves, corrections and
       redirects in a cycle in which the fetch port transfers a block, which
       always lies behind the entry that they name, and needs 100, 20 and 5
       of them. The waiting-entry checks of ``top_vpc_repair_wait_slot2`` are
       on, and nothing may be offered in the cycle after a redirect. In 5% of
       the transfers whose block has an exit branch, and that meet no other
       repair request, resolve lane 1 names that exit in the transfer cycle
       with the opposite direction and ``mispredict`` set. No restart may
       follow, the model must record a mispredict flag for each, and the test
       needs 50 of them.
   * - ``top_meet_enables``
     - ``CTRL.UBTB_EN``, ``TAGE_EN`` and ``RAS_EN`` each cleared and set again
       50 times at random points of a random program, one bit per phase, so
       that a mismatch names its bit. Each bit needs 15 clears and 15 sets in
       a cycle in which the back end holds unretired blocks, and 3 changes in
       a cycle in which a lookup is also issued. Each phase prints its
       testbench errors and model mismatches.
   * - ``top_meet_starve``
     - ``TRAIN.STARVE`` rewritten 360 times with 0, 1, 2, 5, 16 and 255 under
       a random program. It needs 200 writes that take effect while training
       is busy (``train_idle`` of ``mbp_top`` low) and a training steal.
   * - ``top_meet_mpp_clear``
     - ``CTRL.MPP_EN`` cleared while the model holds a live merge-point
       episode and set again 20 to 150 cycles later, on the hammocks of
       ``top_mp_context``. It needs 30 clears with an episode live, and
       prints the merges found while the bit was clear.
   * - ``top_meet_flush_clear``
     - A flush requested in the clear cycle of another. With training idle
       and the FTQ empty, a ``CTRL.FLUSH`` write is followed by a redirect of
       kind ``FlushSfence``, and a redirect of kind ``FlushFencei`` by a
       ``CTRL.FLUSH`` write, over ten delays. Every request that arrives in a
       clear cycle must be followed by a clear of its own within 20,000
       cycles. It needs three requests of each kind in a clear cycle.
   * - ``top_meet_flush_episode``
     - ``CTRL.FLUSH`` written while the model holds a live episode, on the
       hammocks of ``top_mp_context``. It needs 15 clears that end a live
       episode.
   * - ``top_meet_vpc_write``
     - ``CTRL`` (the other enables and ``UPDATE_MAX``, with ``VPC_EN`` kept
       set), ``LATENCY``, ``HINT`` and ``TRAIN`` written at swept delays
       after the dispatch walk's lookup, on the program of ``top_vpc_wait``
       with the waiting-entry checks on. It needs a write of each register
       in walk cycles 1 to 5.
   * - ``top_meet_walk_end``
     - A reset with a request on every port in the first cycle, then a
       redirect into another context before anything retires, swept over
       cycles 126 to 131 after the reset in two passes. A redirect up to
       cycle 127 is held in place of the first, so one restart must follow,
       with the later context. From cycle 128 on, the held redirect restarts
       first with its own context and the later redirect restarts after it.
       Every restart must carry the reset history and return stack, and the
       unit must count one ``be_redirect`` pulse per restart.
   * - ``top_storm_1`` to ``top_storm_3``,
       ``top_storm_dispatch_1`` to ``top_storm_dispatch_3``
     - Features that meet under load, on the random code of
       ``top_vpc_random`` (40,000 instructions, a quarter of them indirect
       jumps) or, with the ``dispatch`` plusarg, on a dispatch branch that
       jumps to eight handlers at random, each with a conditional that goes
       its rare way in a tenth of its visits. The dispatch runs also have
       the waiting-entry checks of ``top_vpc_repair_wait_slot2``. The back
       end sends every kind of request at once: traps with flushes and
       context changes, stale resolves under redirects, late resolves of
       squashed branches, head branches resolved in their retirement cycle
       (10%), streams that break the second port rule (10%), traps during
       streams, stale corrections and resolves in their own block's transfer
       cycle (3%). Three threads add to it. ``CTRL``,
       ``LATENCY``, ``HINT`` and ``TRAIN`` are written every 2 to 40 cycles,
       half of the writes 0 to 5 cycles after a walk starts, with each enable
       set in 85% of the ``CTRL`` writes and ``FLUSH`` in 1%. One walk in
       eight meets a back-end redirect 0 to 6 cycles after it starts, one
       redirect in 40 with a flush kind. Every 200 to 1,500 cycles
       retirement stops, resolves are held to the oldest branch and the
       I-cache model takes nothing, so the FTQ fills, and then one
       instruction retires per cycle for 50 to 300 cycles, so the FTQ stays
       near full. Ten resets come during the run, two aimed at each of a
       walk, a live episode, a pending flush, a full FTQ and busy training.
       A reset aimed at a walk or an episode first writes ``CTRL`` with
       every enable set, because a walk needs ``VPC_EN`` and a new episode
       ``MPP_EN``, and one aimed at a pending flush writes ``FLUSH`` as well.
       Reset asserts once the state has held for one to three cycles, or at
       once for a pending flush, which can clear two cycles after its
       request. On every other reset a ``HINT`` write starts so that
       reset asserts before its setup phase, between its setup and access
       phases or during its access phase. The write must complete after
       reset, and ``HINT`` must then read its value. The write's cycles come
       after the aim, so such a reset can miss its state. For each state the
       test prints the resets that met it, the aimed resets that met it and
       the share of the storm's cycles in which it held. It prints the
       combinations of *Storm combinations* and fails when one was not
       reached.
       Each run keeps its 40,000 instructions, because the rarest
       combinations need them. A redirect with a flush kind in walk cycle 3
       came only once in ``top_storm_1`` under the simulator.
       ``top_storm_1`` with 10,000 instructions in the coverage build missed
       it and a walk decision and a finalise write with the FTQ one from
       full. With 30,000 instructions ``top_storm_1`` and ``top_storm_3``
       passed under the simulator, but a walk decision with the FTQ full
       came only once in ``top_storm_3``. Under the simulator
       ``top_storm_1`` took 91 s (176 s CPU) and ``top_storm_3`` 133 s. In
       the coverage build every storm test passed, ``top_storm_1`` in 294 s
       (187 s CPU), the other two in 152 s and 153 s and the dispatch runs in
       69 s to 84 s, where they took up to 1,228 s in the coverage run of
       Release 1.1. These runs were single, on a machine loaded to between
       10 and 35 runnable processes.
       Walks past ceil(*k*/2)+2 are printed and not checked, because a
       ``CTRL`` write can set ``VPC_EN`` between a block's lookup and its s2
       cycle, so that the walk reads slot 1 with its first pair. The model
       names none of its causes for such a walk.
       The ``records``, ``resets`` and ``indirect_percent`` plusargs change
       the run, ``no_writer``, ``no_redirector`` and ``no_pauser`` stop a
       thread, and ``print_from`` and ``print_to`` print the models'
       traffic in a window of cycles.
   * - ``top_trace_*``
     - The six RISC-V programs, with the training drop rate. Every program
       trace run (VPC off and prefetch off and on included, the two
       dispatch-bubble runs excepted) fails at 1% or more. The figure is the
       ``train_drop`` event count over the trained records, so a refused
       operation that held several records of its block counts once.
   * - ``top_trace_large_interp``
     - The interpreter whose 256 handlers take five times the I-cache
       (142,767 instructions). Every line hits, as in the other trace tests.
       It takes about 30 s under the simulator, build included, and about
       100 s with a second test running beside it.
   * - ``top_trace_large_interp_pf_off``, ``top_trace_large_interp_pf_on``
     - The same trace with the I-cache tag model (``+ic_tags``), with
       ``CTRL.PF_EN`` cleared before traffic and with prefetch on. Both print
       the ``icache:`` figures and fail only on a testbench error, a port
       rule or a model mismatch. Each takes about 140 s, and 30 to 40 s when
       it runs alone.
   * - ``top_pf_gain_large_interp``
     - The first 60,000 records of the large interpreter with the tag model,
       run twice in one simulation. The first run has ``CTRL.PF_EN`` clear.
       The testbench then empties the I-cache model, whose tags outlive a
       reset, resets the unit and every model, rewinds the back end to the
       first record and runs the same records with prefetch on. The test
       prints the ``icache:`` figures of each run and the demand-miss stall
       cycles of both with the saving in percent. It fails unless prefetch
       started at least one fill in the second run and its stall cycles are
       below those of the first. Note that no margin is required. With
       ``+pf_ready_percent=0`` added, so that the model refuses every
       prefetch, the test fails on the fill check, and its two runs differ
       by 17 of 40,573 stall cycles. A gain of that size is noise. The test
       takes about 125 s, and 30 s when it runs alone.
   * - ``top_vpc_latency``
     - Eight handlers behind one dispatch branch in a fixed cycle, first with
       the micro-BTB on and then off. The test prints the worst decision
       cycle of each winning slot with and without a micro-BTB entry and
       fails above ceil(*k*/2)+2 or when a slot never won. It runs on seeds
       1 to 4 (``_seed2`` to ``_seed4``) with heavy training: a conditional
       that goes its rare way at random in every handler, and
       ``TRAIN.STARVE`` at 1. Every VPC test also prints the walks decided
       past that bound, by the causes that the model names.
       The test also counts every decision from its block's lookup as
       cycle 1, as the requirement states the bound, prints the worst count
       from the lookup and from the walk's start per slot, and fails on any
       walk past the bound from the lookup. Walks without a winner are
       printed apart and are held to no bound.
   * - ``top_vpc_walk_flush``
     - A table clear, a back-end restart, a restart with a flush and a
       ``CTRL.FLUSH`` hold placed in every cycle of a dispatch walk, counted
       from the walk's lookup as cycle 1, by sweeping the delay from the
       lookup of the block before it. For the clear, retirement stops until
       training is idle and a redirect empties the FTQ, so the flush clears
       at once while walks go on. The dispatch branch alternates between the
       targets in slots 7 and 6, so every walk reads all its pairs. A walk
       stays open until its decision, also after its block was written as a
       waiting entry. The test checks that no block of an aborted walk
       reaches the FTQ before its block is looked up again, prints the
       events by walk cycle, and fails when a cycle before the walk's
       decision was not reached by each event or no table clear came while
       ``vpc_active`` was set. A hold in the lookup cycle stops the lookup,
       so holds are required from cycle 2 and clears, which follow their
       hold, from cycle 3. A hold after the block was written does not abort
       the walk.
   * - ``top_vpc_queue``
     - The dispatch branch jumps to one handler block, a conditional and an
       indirect jump to eight targets in a fixed cycle. The conditional goes
       its two ways in turn, so on every other visit the micro-BTB gives the
       block the conditional's exit with the walk bit set while the dispatch
       walk runs. Every walk must start in the cycle after its block's
       lookup and read slots 2 and 3 first. After the first 2,000
       retirements no handler lookup may be issued while a walk is in
       progress, which includes the cycle in which it decides or ends at s3,
       and the test needs 100 handler lookups in the cycle after an older
       walk's last cycle. Retirement then pauses now and then, and a
       dispatch block must meet a full FTQ at s3 and be looked up again
       before it is written. The latency from the lookup is printed and
       checked as in ``top_vpc_latency``.
   * - ``top_vpc_cond_exit``, ``top_vpc_cond_exit_heavy``
     - A direct jump leads to a block of a conditional and an indirect jump
       to eight targets in a fixed cycle, so no older walk holds it. The
       conditional goes its two ways in turn, so the micro-BTB holds the
       conditional as the exit, with the walk bit set, before every visit
       that takes the indirect jump. The test prints, per winning slot, the
       walks that started from such an entry and their worst decision cycle
       from the lookup, and fails when a slot has none or one is past
       ceil(*k*/2)+2. The latency of every walk is checked as in
       ``top_vpc_latency``. The ``_heavy`` run adds a conditional that goes
       its rare way at random in every target and sets ``TRAIN.STARVE`` to
       1.
   * - ``top_vpc_ubtb_write``
     - A one-block loop of six passes, closed by a conditional back to its
       own start, runs behind the first of eight handlers of a dispatch
       branch. Its exit changes at its first and last pass, so the block
       overrides to itself and is looked up in the apply cycle of its write,
       which the bypass must give it. The test needs 20 lookups of a start
       PC in the cycle after its write request, 20 of them of a block that
       loops to itself, and 20 two cycles after the request. It then sweeps
       ``CTRL.FLUSH`` with training idle over the dispatch walks, as
       ``top_vpc_walk_flush`` does, until three clears have fallen in the
       apply cycle of a write (at most twelve sweeps), and fails when none
       did. The model compares every s1 prediction and FTQ write on the way,
       so a write that survives the clear shows as a mismatch when its start
       PC is looked up. The program uses fewer than 64 entries, so the
       pointer advance of a dropped write is not exercised.
   * - ``top_vpc_stale_bit``
     - A block of a conditional and an indirect jump behind it. A selector
       sends one pass in forty straight to the indirect jump, which teaches
       the BTB the jump after the micro-BTB cached the block without it, and
       the next visit falls through the conditional to the jump. Sixteen
       rounds of 700 retirements each end in a ``CTRL.FLUSH``, which clears
       both tables, so the bit can go stale again. Retirement stops until
       training is idle and a redirect restarts prediction before each flush,
       so the flush clears at once and meets no restart. The model checks each
       repeat (no FTQ write from the first lookup, slot 1 read beside the
       repeated lookup). The test needs four repeats and two walks decided
       from a repeated lookup, fails on one past ceil(*k*/2)+2 from it, and
       checks the latency of every walk as in ``top_vpc_latency``.
   * - ``top_vpc_wait``
     - The dispatch branch of ``top_vpc_walk_flush`` with each of its two
       targets twice in a row, so walks decide late and half of them
       override a waiting entry. The I-cache model adds no stalls of its
       own, so the fetch port is ready at waiting entries. The test sweeps
       back-end redirects, ``CTRL.FLUSH`` holds with training busy and table
       clears with training idle over the first cycles of the walk, and pauses
       retirement so the FTQ fills. It needs 1,000 waiting entries, an
       override, 100 cycles with the fetch port ready at a waiting entry, a
       redirect while an entry waits, a finalise write with the FTQ full and
       one during a hold, a drop, and a dispatch block refused by a full FTQ
       at s3. It prints the mispredicting resolves and corrections that met
       a waiting entry.
   * - ``top_vpc_repair_wait_slot2``, ``top_vpc_repair_wait_slot4``
     - The dispatch branch of ``top_vpc_wait`` always takes the target in
       slot 2 (or 4), and a conditional in every handler goes its rare way at
       random, under the back end's default resolve latency of 2 to 12
       cycles. Mispredicting resolves and corrections then land in every
       cycle of the walk, including the walked block's s2 cycle, so that the
       block reaches s3 in the squash cycle and its walk would decide in the
       restart cycle (slot 2) or later (slot 4). The test fails when a
       removed FTQ entry is sent before it is written again, when a
       finalise write comes from the cycle in which the restart reaches s1
       on, when a waiting entry has no finalise write, drop or repair squash
       within 8 cycles, or when the fetch port stays idle for 64 cycles
       without a hold while an entry waits. It needs a repair in each of
       walk cycles 1 to 5 (counted from the lookup), 20 of them in cycle 2,
       and one with the entry waiting in each cycle up to the decision
       (cycle 4 for slot 2, cycles 4 and 5 for slot 4).
   * - ``top_vpc_flush_wait``
     - The program of ``top_vpc_wait``, with ``CTRL.FLUSH`` written with
       training idle and busy, and a back-end redirect of kind
       ``FlushSfence``, each swept over the walk. It has the checks of
       ``top_vpc_repair_wait_slot2``, prints how each waiting entry that
       an event met ended (confirmed, overridden, dropped or squashed), and
       needs each event in walk cycles 2 to 5 and with an entry waiting in
       walk cycles 4 and 5. The sweep times each event from the lookup of
       another block, which places it in the walk only loosely, so each of
       these twelve combinations is then aimed at and tried again until it
       is met, within 200,000 cycles. A ``CTRL.FLUSH`` write started in the
       dispatch block's lookup cycle takes effect in walk cycle 4, and a
       redirect in walk cycle 2, so later cycles follow from a delay. Walk
       cycles 2 and 3 of a ``CTRL.FLUSH`` write are aimed from the decision
       of a walk that decided in walk cycle 5 or later, because the next
       dispatch block is then most often looked up two cycles after it.
       Tries miss when the walk decides early, so that no entry waits, or
       when training is busy at a write meant for training idle. The test
       prints every try and the tries and cycles that each combination
       took, and fails when one is not met within its budget.
   * - ``top_vpc_off_wait``
     - The same program with ``CTRL.VPC_EN`` cleared over the walk and set
       again 40 cycles later, with the same checks. It needs a clear in
       walk cycles 1 to 5 and with an entry waiting in walk cycles 4 and
       5.
   * - ``top_dispatch_bubbles_switch_interp``,
       ``top_dispatch_bubbles_threaded_interp``
     - The interpreter traces, measuring the bubbles between the lookup of
       a block that hit in the micro-BTB and the next lookup, for blocks
       that then walked. Samples with a repair, restart, hold or full FTQ in
       between are left out. The bubbles are split into the wait in s2
       before the block's walk started, lookup repeats, and the hold of the
       next block in s1 behind the walk. The test fails above 0.05 bubbles
       per walked micro-BTB hit (the requirement is none) or with fewer
       than 100 samples.
   * - ``top_vpc_dr05``
     - A dispatch branch that takes one target 400 times and then a new one
       with a one-cycle resolve, so that two instances mispredict back to
       back. It needs two such mispredicts and exactly one new target (the
       first target is the branch's own BTB entry, slot 0).
   * - ``top_vpc_dr06``
     - Six handlers in random order, so walks override the first stage and
       repairs follow. The history is checked at every FTQ write, commit and
       restart.
   * - ``top_vpc_all_useful``
     - Eight handlers in a cycle until every slot is useful, then nine. It
       needs a new target that finds all eight slots useful.
   * - ``top_vpc_context``
     - Four handlers in random order with traps that change the ASID and
       flush. It needs an ASID change after a virtual entry was written and
       a context flush that reaches the unit while ``vpc_active`` shows a
       walk in progress.
   * - ``top_vpc_same_cycle``
     - Eight handlers in random order. It needs a usefulness write to a set
       in the cycle a walk reads that set, and the model reports any RAM
       write in a bank that a walk reads.
   * - ``top_vpc_shared_set``
     - Five dispatch sites of twelve handlers each, 1,024 regions apart, so
       that slot *k* of every site's walk lies in one BTB set and new
       targets meet full sets. It needs a new target whose victim a listed
       usefulness change of an older walk moved.
   * - ``top_vpc_random``
     - Random programs with a quarter of the instructions indirect jumps and
       calls of three to eight targets, backpressure, redirects, flushes,
       context changes and resets
   * - ``top_vpc_trace_*``
     - The switch-dispatch and threaded-code interpreters with the ``vpc``
       group on, with VPC on and off (``_off``), printing fetch blocks and
       instructions per cycle, indirect mispredicts per thousand
       instructions and, where the design has them, the ``ftq_refuse``,
       ``ftq_refuse_train`` and ``ftq_full_train`` counts, which are held to
       the pulses seen. The
       model keeps no FTQ event counts. The threaded-code run with VPC on
       also needs training drops below 1%.
   * - ``top_trace_*``
     - The six RISC-V programs, with conditional mispredicts on the true
       path per thousand instructions, the training drop rate, merges found,
       hints sent, the share of hinted merge points that were right and the
       update-list drops
   * - ``top_mp_dr09_insert_race``
     - Inserts into a way that a sent hint used, candidates dropped for a
       changed generation, an insert and outcomes on one way in one cycle
   * - ``top_mp_dr10_port_rule``
     - Streams that break the second port rule, abandoned episodes, merges on
       short hammocks
   * - ``top_mp_older_mispredict``
     - An older branch mispredicts while the buffer still fills for a
       younger one
   * - ``top_mp_window``
     - Merges at a distance of exactly 100, and hammocks one instruction
       longer whose episodes end at the window
   * - ``top_mp_context``
     - ASID changes and FENCE.I while a stream is sent, an episode probes and
       the update list holds entries
   * - ``top_mp_buckets``
     - All six decision buckets under two threshold and weight settings,
       each with ``CTRL.UPDATE_MAX`` clear and set
   * - ``top_mp_throughput``
     - A sustained phase that retires eight instructions per cycle with
       episodes probing and the update list loaded, with the longest run of
       eight-wide cycles and the cycles with an episode probing and the list
       full
   * - ``top_mp_throughput_loaded``
     - The same with TAGE on, so that every visit is predicted and trained
       through the tagged tables as well
   * - ``top_mp_overload``, ``top_mp_overload_seed2``
     - Three rings of blocks that each hold two used slots on the bimodal
       table, one ring for each counted update-list event, run one after
       the other on seeds 1 and 2 (see *Counted events above one per
       cycle*). The figure lines give each event per cycle in the sustained
       passes of each ring and what a debt of 255 pulses per event would
       have lost, and the test requires a loss for each event named by its
       ``events`` plusarg (all three unless it is given). The ``blocks``,
       ``tail``, ``sustained``, ``a_latency``, ``b_latency`` and ``rings``
       plusargs change the program and the back end.
   * - ``top_mp_late_exit``
     - A loop of 32 instructions, the first of which writes x31, closed by
       a conditional branch back to the second and a jump to the head. The
       branch falls through once in 200 visits and resolves two cycles
       after dispatch. The back end's ``start_after_retire`` setting retires
       the branch alone, once the three instructions behind it could retire,
       and sends the start beat in the next cycle. For every exit the test
       requires that order, one data beat with ``last`` set in the cycle
       after the start beat, the jump, the loop head and the merge PC (the
       second instruction) as the first three correct-path steps from the
       cycle after that, three cycles later the insert of that merge at
       distance 3 with only bit 31 set in the vector, and the ``merge_found``
       pulse on ``events_o`` in the cycle after the insert. An insert at distance
       1 with an empty vector, as a later instance of the branch would give,
       is an error. It needs 5 exits and no ``episode_abandoned`` pulse.
   * - ``top_mp_late_start``, ``top_mp_late_start_broken``
     - Hammocks with resolves after 6 to 16 cycles and every start beat held
       up to 12 cycles after its resolve (the back end's
       ``start_delay_max``). The testbench sorts the start beats by when they
       came (before the branch retired, in its retire cycle, after it, after
       a younger retirement), gives each insert, and each abandon pulse two
       or three cycles after a start, to that start, and requires one merge after a start that followed the
       branch's retirement and one start in the branch's retire cycle, and
       ``merge_found`` pulses equal to the inserts. In this test and in
       ``top_mp_late_exit``, ``merge_found`` must pulse in the cycle after
       each insert on ``mp_insert`` and in no other cycle. The ``_broken`` run
       (``+break_rule``) breaks the port rule in 30% of the streams and
       holds their start beats longer, and requires a start after a younger
       retirement and an abandon at such a start. Without it, no start may
       follow a younger retirement.
   * - ``top_mp_*_seed2``, ``top_mp_*_seed3``
     - The seven merge-point tests above on seeds 2 and 3
   * - ``top_vpc_trace_*_off``
     - The switch-dispatch and threaded-code interpreters with VPC off. With
       ``top_trace_switch_interp`` and ``top_trace_threaded_interp`` (VPC on)
       they give indirect mispredicts per thousand instructions, which every
       trace run prints.
   * - ``top_pf_walk``, ``top_pf_walk_ready``
     - The dispatch program of ``top_vpc_wait``, with the handlers returning
       through a chain of 16 jumps so that a pass touches more lines than
       the prefetch filter holds, and fetch refused in 30% of the cycles.
       After warm-up, table clears with training idle are swept over the
       walk until one drops a waiting entry (``CTRL.PF_EN`` stays set).
       Retirement then pauses eight times for 500 cycles so that the FTQ
       fills behind waiting entries, and 20,000 more instructions retire.
       Overrides are counted by the age of the oldest entry they remove. The
       test needs an override, a drop, and 10 overrides that remove an entry
       written two or more cycles before the decision, which the scan can
       read in the decision cycle (DR-15). It also prints the requests taken
       for entries behind a waiting entry and the withdrawals by a walk
       removal. The ``_ready`` run refuses half the prefetches. Each run
       takes 55 to 77 s.
   * - ``top_pf_repair``
     - Random code of 96 regions with an I-cache latency of one cycle,
       resolves after 1 to 8 cycles and stale corrections, so that the FTQ
       is mostly empty and repairs follow the FTQ writes closely. A quarter of
       the prefetches are refused. Squashes are counted by the age of the
       entries they remove, 1, 2, 3, and 4 or more cycles after the FTQ write
       (the copy write, the scan read, the load stage and the output register
       of a block that met an idle scan). The test needs 20 of each, 1,000
       blocks sent in the cycle after their FTQ write and 5 requests
       withdrawn by a squash (DR-17). It takes 70 to 75 s.
   * - ``top_pf_refusal``
     - Random code of 512 regions (16 KiB) with the I-cache tags on, two miss
       registers and ``PF.DIST`` at 127. The I-cache refuses fetch for 200 to
       500 cycles at a time and takes it for 50 to 300 in between. The test
       needs 100 requests taken 16 or more entries ahead of a refused fetch
       port, one taken ``PF.DIST`` minus one entries ahead, a prefetch that
       started a fill and a prefetched line that a fetch target used
       (DR-19). It takes 52 to 105 s.
   * - ``top_pf_registers``
     - Random code of 2,048 regions (64 KiB) with the I-cache tags on, one
       miss register, 20% fetch backpressure and half the prefetches
       refused, so that requests often wait. Every 2 to 40 cycles a thread
       writes ``CTRL`` with every other enable set and ``PF_EN`` set in 60%
       of the writes, or ``PF.DIST`` with 0, 1, 127 or a random value. Half
       the writes start once a request waits on the port. The test needs 50
       clears of ``PF_EN``, 5 of them with a request waiting, 3 requests
       withdrawn by a clear, and 50 ``PF.DIST`` writes that include 0 and 1,
       5 of which lower it with a request waiting. It takes 30 to 80 s.
   * - ``top_trace_switch_interp_pf_off``, ``_pf_on``,
       ``top_trace_threaded_interp_pf_off``, ``_pf_on``
     - The interpreter traces with the I-cache tags on, prefetch off and on,
       printing the ``icache:`` line. Both programs hold less than 4 KiB of
       code, so every line hits once it has been fetched. The
       switch-dispatch runs take 60 to 115 s and the threaded-code runs
       42 to 80 s.
   * - ``top_trace_switch_interp_pf_ready``
     - The switch-dispatch interpreter with the tags on and half the
       prefetches refused. It takes 39 to 95 s.
   * - ``model_selftest``
     - The reference model through a short directed sequence
   * - ``model_pf_selftest``
     - The prefetch part of the reference model alone, through directed
       sequences
   * - ``*_unit``
     - Unit testbenches of the FTQ, fetch generator, history, return stack,
       TAGE, training arbiter, control unit and merge-point table
   * - ``fetch_gen_unit_random``, ``ftq_unit_random``,
       ``mpt_unit_random``
     - The fetch generator, FTQ and merge-point table testbenches on another
       seed, each unit starting from random register values
   * - ``mpt_unit``
     - Besides its model of the table and list rules: inserts of one branch
       in back-to-back cycles and around a flush, which must find the way
       written the cycle before, a list entry that waits while its way is
       written eight times (the generation back at its own) and then meets
       its merge point, a record that waits in the FTQ through eight writes,
       and 1,000 cycles of eight dropped candidates each, where every drop
       must be counted
   * - ``ctrl_unit``
     - Besides the registers and flush sequences: 4,000 cycles in which the
       update-list counts stay above one per cycle on every one of the three
       counted events, after which every counter must read the total that the
       testbench added up. ``CTRL.PF_EN`` and ``PF.DIST`` are written with
       byte strobes and at both ends of the field, and the four prefetch
       events are driven from the sixth event source alone and read at
       0x164 to 0x170
   * - ``ftq_unit``, ``ftq_unit_random``
     - Besides the queue model: ``pf_enq_o``, ``enq_ptr_o`` and
       ``fetch_ptr_o`` are compared in every cycle with the testbench's own
       pointers and the block accepted in the cycle before, in reset too, and
       the run must show straddling copies, copies shown in a squash cycle
       and walk removals that move the enqueue pointer back
   * - ``ram_unit``
     - Both RAM wrappers in macros and in flops, against a reference array:
       read data in the next cycle and held through writes and idle cycles,
       and the old word on a same-cycle 1R1W read and write
   * - ``conf_unit``
     - The confidence-cost unit against tables of its own in the testbench:
       latency averages worked by hand, JRS saturation and clearing, a
       lookup in the cycle of a write, and random commits and s3 blocks in
       four register settings, each reaching all six decision buckets
   * - ``wpb_unit``, ``wpb_unit_random``
     - The wrong-path buffer against a cycle model of its guide section in
       the testbench: every end rule and same-cycle case, merges at step 100
       and at wrong-path number 100, none at step 101, an older mispredict
       while the buffer fills, duplicate PCs, full sets, a flush cancelling
       an insert, and random traffic with resets and eight retirements per
       cycle (two seeds). Start beats after the branch retired are sent in
       every start case: the loop of the guide with the start beat 0, 1 and
       2 to 6 cycles after the branch, a block that committed in or after
       the branch's cycle, an enqueue report that drops the last retirement
       or clears a commit bit, younger lanes in the start cycle with the
       stream open or closed, and a block that commits while its episode
       waits. The random traffic adds enqueue reports and retires the next
       branch up to four cycles before its start beat.
   * - ``ras_unit``
     - Besides the directed pushes, pops, restarts and flushes: a push into
       the oldest of 32 live entries taken back by a rewind after 1, 2 and
       5 cycles, after which 32 pops must return every entry, a rewind that
       applies a pop, and a rewind that repairs an entry below the top that
       a wrong path overwrote. Then 12,000 random cycles of updates,
       rewinds, restarts and flushes are compared with a small model of the
       whole stack. A rewind there reaches at most 5 cycles back and no
       further than the last restart or flush, and its window either stays
       after an earlier rewind or holds that rewind's whole window, as the
       pipeline guarantees.
   * - ``train_unit``, ``train_unit_loops``
     - Besides the generator and queue model: one conditional in slot 0 is
       sent with recorded metadata, and the operations created are counted.
       A bimodal provider at 3 (taken) or 0 (not taken) creates none, and
       at 2 the bimodal step. A slot that was not conditional at prediction
       creates its step. A provider in table 3 at 7 with a bimodal
       alternate and a recorded bimodal counter of 3 creates none, at 6 only
       the tagged update, with a counter of 2 only the bimodal step, and
       with a bimodal alternate that disagrees both. With a tagged alternate
       that agrees, a provider at 7 (taken) creates none with a counter of 3
       and only the bimodal step with 2 or 1, and a provider at 0 (not
       taken) creates none with a counter of 0 and only the bimodal step
       with 2. The full-load and loop runs print
       the operations left out. Every bimodal write must hold the row as
       it stands with the operation's steps. Each block records the
       bimodal write count of its lookup. A fifth of the blocks of the
       random runs record the row and count of a lookup 2 to 48 writes
       back, taken from a log of the write port, and a block whose
       recorded row no lookup could have read records a count from before
       the history, so that it reads. Two directed cases train a block
       under load on a row that an older block wrote after the younger
       block's lookup. Within the history it must not read the row and
       must take the older write from the history, and past the history
       it must read. Both must leave both steps in the row. A loop program whose
       run creates no operation counts as 0% refused, so the drop check of
       that run cannot fail. The testbench sends ``next_bank`` as the bank
       of the region after each lookup, as the fetch generator does. The
       expected-bank run looks up one region after the other while 48 jumps
       train the BTB, and fails when a chosen BTB read meets the lookup on
       another row while an operation waited in another bank without a held
       write, when no chosen read meets the lookup at all, or when fewer
       than 24 reads go. The passed-over read holds a region whose next
       region hashes to its own bank, so that the held bank is also the one
       expected. The two loop cases look up one region in every cycle while
       younger jumps in its bank go ahead of the oldest jump, which waits to
       read in one case and to write in the other in the bank expected for
       the next lookup, and fail unless that jump is served between
       ``TRAIN.STARVE`` and ``TRAIN.STARVE`` + 2 cycles after its earliest
       cycle. The loop flop-only write case runs the same loop with
       ``TRAIN.STARVE`` at 8, 16 and 32 while the oldest operation of table
       8's queue holds a write of its usefulness flops alone and younger
       reads of other sets in the loop's bank are chosen and cancelled in
       every cycle, and fails when that write touches the RAM row, when no
       younger read is cancelled, or when it goes out earlier than
       ``TRAIN.STARVE`` or later than ``TRAIN.STARVE`` + 2 cycles after its
       earliest cycle. Before the VPC passes that must not set off an aging step,
       conditionals in the other bank pair carry the aging count past its
       wrap when it has no room.
   * - ``fetch_gen_unit``, ``fetch_gen_unit_random``
     - Besides the checks of every block written: a lookup that reads the
       region after the lookup of the cycle before must be in the bank that
       ``next_bank_o`` gave in that cycle, after an s1 lookup and after a
       remainder lookup alike. The test fails when it checks no such lookup
       after a remainder.
   * - ``pf_unit``, ``pf_unit_random``
     - The prefetch unit against a cycle model of its guide section, with
       the FTQ side driven as the FTQ drives it. Directed cases check the
       request three cycles after the copy write, both lines of a
       straddling block, the filter against a new context, each of the five
       withdrawals, a block fetched at once, ``PF.DIST`` of 0 and a full
       queue. Then 20,000 random cycles follow with a reset halfway. Every
       request must name its entry's line, and a line of a block may be
       offered again only after ``CTRL.PF_EN`` was cleared. The test fails
       when the run misses any withdrawal reason, either kind of filter hit,
       a second line, a scan stopped by ``PF.DIST``, a read of entry 127 or a
       full or empty queue. The second seed starts the unit from random
       register values.

The corner cases of the requirements map to tests as follows. An older
branch mispredicting while a younger repair is under way is reached by
``top_dr02_same_cycle`` and the random tests. A training write to the set
that the lookup reads in the same cycle is reached by ``train_unit`` and
checked at the top by the model's table-write group. A training write to
a row that a walk reads in the same cycle is ``top_vpc_same_cycle``. An ASID change in
mid-stream is sent by the back end in the random tests, and with live virtual
entries in ``top_vpc_context``. A new target that finds all eight virtual
slots useful is reached by ``train_unit``, whose own model checks every BTB
and TAGE write of the walk, and by ``top_vpc_all_useful``. Training takes no
bank that a walk reads, so only usefulness writes can meet a walk's read, and
the model checks the bank rule in every test. An ASID change with a live
merge-point episode is sent in ``top_mp_context``. A merge distance that
saturates at 100 is reached by ``top_mp_window``, and an older mispredict
while the wrong-path buffer fills by ``top_mp_older_mispredict``.
``wpb_unit`` reaches both in the buffer alone.

The ``top_meet_*`` tests reach these rows of the interface guide's
*Requests that meet*: repair requests in a cycle in which the fetch port
transfers a younger block (``top_meet_repair_transfer``), enable writes with blocks in flight
(``top_meet_enables``), ``TRAIN.STARVE`` written while training waits
(``top_meet_starve``), ``CTRL.MPP_EN`` cleared with a live episode
(``top_meet_mpp_clear``), a flush request in the clear cycle of another
(``top_meet_flush_clear``), a flush with a live episode
(``top_meet_flush_episode``) and register writes during a VPC walk
(``top_meet_vpc_write``). ``top_meet_commit_repair`` sends a commit and a
repair of one block in one cycle, and ``top_meet_repair_transfer`` also sends
resolves that name the block of their own transfer cycle.
``top_mp_context`` requires three context flushes with a live episode and
three with live update-list entries, in random traffic. ``top_storm_*``
can send a start beat in the clear cycle of a context flush and prints how
many it sent. No test is known to send an aging pulse with a usefulness write
to the same row.

Each merge-point test requires a least count of its case, taken from the
model or the back end, and prints it. The counts are coverage floors, not
targets. Every merge-point test also runs on seeds 2 and 3.

``top_mp_throughput`` first fills the merge-point table from long wrong paths.
It then runs 400,000 instructions of a loop of 36 forward branches in
compressed code, one every four instructions, each reaching 84 to 99
instructions ahead, followed by 150 plain instructions. Every pass through
the loop takes exactly one branch, the next one in turn, so each branch
mispredicts once in about 14 visits and its JRS counter stays below 15, which
makes every visit a merge-point candidate. Every taken branch has footprint 0
and path bit 0, so the history, and with it each branch's JRS entry, is the
same on every visit. ``CTRL.TAGE_EN`` is clear, so the bimodal table
mispredicts each taken visit exactly once. Every instruction writes one of
the same twelve registers, so a merge's register vector covers any path and
a list entry lives until its merge PC or its distance. The back end holds at
most 200 instructions, resolves a branch only among its oldest 120, about 15
cycles before it retires, and resolves the loop's branches one cycle after
they are dispatched.

The test prints the retire rate of that phase, the longest run of cycles that
each retired eight, and how many of the cycles that retired eight had an
episode probing, the list full, and both. It also prints why the cycles short
of eight retired fewer (back end empty, an unexecuted instruction, an
unresolved branch or an open stream at the head) and how many cycles after
each true-path mispredict its correct path reached the back end. It requires
a run of 1,000 such cycles and 5,000 cycles with all three.

Only one episode is live at a time and a start beat ends it, so an episode
can probe only until the next mispredicted branch resolves. That branch must
resolve several cycles before it retires, for its correct path to be
refetched without a retire gap. A list entry lives at most 100 retirements,
and a branch gives at most 15 medium-confidence visits per mispredict, so a
list that stays full needs a mispredict about every 190 instructions, the
same spacing that a probe of 100 steps needs. The two therefore meet only
where the candidates of a pass cluster, which the branch every four
instructions provides, while the filler keeps fetch ahead of retirement,
because a block holds at most two branches. More filler lengthens the runs
of eight-wide cycles and leaves fewer candidates per pass, so 150 filler
instructions are paired with a sustained phase long enough for the count of
cycles with both.

``top_mp_throughput_loaded`` runs the same program with ``CTRL.TAGE_EN`` set
in both phases. The history is the same at every visit, so the tagged tables
cannot tell the passes apart and each taken visit still mispredicts, while
training now also allocates and updates tagged entries, their usefulness and
the use-alternate counter. The ``tage_on`` plusarg selects this,
and ``filler`` and ``sustained`` set the filler and the instructions of the
sustained phase.

With ``rotation=0`` the test runs the earlier stimulus of overlapping
branches instead, and the ``spacing``, ``taken_percent``, ``period``,
``rob_limit``, ``resolve_window``, ``reach``, ``filler`` and
``branch_latency`` plusargs change the program and the back end of the
sustained phase.

Storm combinations
~~~~~~~~~~~~~~~~~~

``top_storm_*`` counts the following combinations, and needs at least one of
each. A walk cycle is counted from the first cycle in which ``vpc_active`` is
set, as 1, up to the cycle of the walk's decision. The FTQ level comes from
the model's count of blocks from its write pointer to training. In the
cycles in which the FTQ refuses blocks for want of an entry, that count is
127 or 128, so it can differ from the FTQ's own by one. The FTQ is
taken as full at 127 or more blocks with ``ftq_enq_ready`` clear, as one from
full at 126 or more with ``ftq_enq_ready`` set, and as empty at none.
``ftq_enq_ready`` alone is no measure, because it is also clear from a
repair request to its restart.

.. list-table::
   :header-rows: 1

   * - Group
     - Combinations
   * - Events in walk cycles 1 to 3
     - A redirect, a redirect with a flush kind, a mispredicting resolve, a
       correction, ``hold``, an enable bit that changes and an FTQ refusal,
       each in every one of the three cycles, and a flush clear in one of
       them. Clears are few, and only a walk that waited in s2 can start in
       a clear cycle.
   * - FTQ empty, one from full and full
     - A walk cycle and a repair request at each level, and a walk decision
       and a finalise write with the FTQ one from full and full.
   * - Requests in one cycle
     - A redirect with a mispredicting resolve, a redirect with a
       correction, two mispredicting resolves, a mispredicting resolve with
       a correction, a mispredict with the commit of its own block and with
       the retirement of an older block, a resolve in its own block's
       transfer cycle and a redirect while an entry waits for its walk. The
       dispatch runs also need a finalise write that overrides in the cycle
       of a repair request, which the random code gives too rarely. A start
       beat in the clear cycle of a context flush and a usefulness write in
       the cycle of an aging pulse are printed but not required. The first
       comes once or twice in some runs, and no run has reached the second.
   * - Merge-point episodes
     - A live episode during a walk, an enable change and a ``CTRL.MPP_EN``
       clear during an episode, and a flush clear with an episode live.
   * - Training
     - An enable change while training is busy.
   * - Reset
     - A reset while a walk runs, an episode is live, a flush is pending,
       the FTQ is full and training is busy, each read in the cycle in which
       ``rst_ni`` falls, and a register write whose access phase waits in
       reset.

Counted events above one per cycle
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every occurrence of ``update_drop``, ``mp_conf_up`` and ``mp_conf_down``
belongs to exactly one candidate. A candidate that fails its check or finds
no entry counts one drop. An entry that it allocates is removed (one drop),
or is decided and its outcome is applied (one rise or one fall) or dropped
(one drop), or is cleared by a context flush (nothing). A candidate is the
retirement at the offset of a recorded slot with ``used`` set, and a block
lies in one region, so each slot gives at most one candidate. A block has
two slots and the FTQ takes at most one block per cycle, so the three events
together average at most two per cycle over a long stretch, and a burst of
retirements adds no more than the 256 slots that the FTQ's 128 entries hold.
One event stays above one per cycle only when more than half of the cycles
write a block whose two slots are both used and both end in that event.

A slot is used when its table entry hits and its confidence is low, or medium
with high latency. Medium confidence needs a JRS counter below 15, which rises
on every right direction at its index and is cleared by a wrong one. Each JRS
entry therefore gives at most 15 medium visits per clear, but the entries are
independent, and they start at 0 after reset. A program whose branches have
entries of their own can clear or leave them low during a warm-up and then
visit every branch 12 to 15 times without a mispredict. Branches that keep one
entry each need a history that does not change, which every taken exit with
footprint 0 and path bit 0 gives. With 48 blocks of two such branches, 12
passes hold both slots used for about 600 cycles, more than the 255 cycles
that a debt at two per cycle needs before it loses occurrences. Charging a
stretch one mispredict per 15 medium visits, which gives 0.77 per cycle,
counts only the clears inside the stretch and is not a bound.

``top_mp_overload`` builds three rings on the bimodal table
(``CTRL.TAGE_EN`` clear, ``LATENCY.THRESHOLD`` of one cycle). Each block
holds a conditional branch A at halfword 0, not taken once the ring is warm,
and a conditional branch B at halfword 1, taken to the next block. B falls
through to two c.nop and a jump to the next block. The blocks lie in regions
3 mod 4, where every taken exit has footprint 0 and path bit 0, and in
segments of 16 that are placed so that no two branches of the program share
a JRS entry. A link block after each segment jumps to the next one, and the
last loops back or, after the last pass, leaves through a FENCE.I, whose
context flush clears the merge-point table for the next ring. Each ring has
48 blocks, a warm-up of three to six passes in which A and B mispredict and
their episodes find the merges below, and 12 sustained passes. In the
warm-up A resolves 40 cycles after dispatch and B 60, so that no younger
mispredict ends an episode before its merge. In the sustained passes both
resolve after 40 cycles, so that each retire group starts with an A. The
second branch of ring 1, described below, resolves after 8 cycles.

An outcome is wrong only when the path after the branch misses the merge
within the distance or writes a register outside the vector. The vector
holds the destinations of both paths of the episode up to the merge, and the
distance is the larger of the two positions, so an entry is wrong only when
the warm path differs from both paths of the episode that wrote it. A's
episode in the first pass has that property, because B is not yet in the
BTB and the wrong path falls through B to the c.nop after it. B's own
episodes merge at the next block's A, which the warm path reaches at once.
Ring 1 therefore lets B's fall-through detour through a second branch two
regions down, whose PC differs from B's in bits 0 and 5 and so has B's set
and tag in the merge-point table. In the sixth pass B is not taken once, the
second branch mispredicts, and its merge, which the warm path never reaches,
replaces the payload of B's entry.

.. list-table::
   :header-rows: 1

   * - Ring
     - A's merge
     - B's merge
     - Outcome in the sustained passes
   * - 0
     - Taken in the first pass to a tail of up to 88 instructions that
       rejoins the block after B, trimmed so that the merge lies within the
       window. The merge is the c.nop after B, at a distance of about 90.
     - The next block's A, distance 4
     - A's entries live about 45 cycles before they are wrong at the
       distance, so the list stays full and most candidates are dropped.
   * - 1
     - Taken in the first pass to the c.nop after B, at distance 2
     - Written by the second branch: a c.nop in its region, at distance 6
     - A is wrong at its second retirement and B at its sixth.
   * - 2
     - Taken in the third or fourth pass, once B predicts taken, so the
       merge is the next block's A at distance 4.
     - The next block's A, distance 4
     - Every outcome is right.

The figure lines of ``make test SELECT="top_mp_overload
top_mp_overload_seed2"`` give these events per cycle in the sustained passes
on seeds 1 and 2:

.. list-table::
   :header-rows: 1

   * - Ring
     - ``update_drop``
     - ``mp_conf_up``
     - ``mp_conf_down``
   * - 0
     - 1.58 and 1.56
     - 0.02 and 0.05
     - 0.17 and 0.17
   * - 1
     - 0.06 and 0.04
     - 0 and 0.02
     - 1.65 and 1.48
   * - 2
     - 0.03 and 0.04
     - 1.68 and 1.67
     - 0

A debt of 255 pulses would have lost 146 and 128 occurrences of
``update_drop``, 206 and 200 of ``mp_conf_up`` and 192 and 167 of
``mp_conf_down``, and the event counters read back at the end equal the
model's totals. Ring 1 has one mispredict in its sustained passes on seed 2,
and none on seed 1. Under Verilator (``make test-verilator``, same tests)
the losses are 154 and 120, 197 and 208, and 185 and 179.

Formal proofs
-------------

``make formal`` proves properties of six units with SymbiYosys. Each proof
file in ``formal/`` reads the unchanged RTL of one unit with a harness that
instantiates it, holds reset in the first cycle only and leaves every input
free except for the assumptions listed below. The harness asserts each
property as one expression under a clock, because the proof flow takes no
temporal operators. The RTL is read with ``SYNTHESIS`` defined, so the
units' own concurrent assertions are not part of the proofs. The proofs
are registered in ``formal/proofs.mk``. A proof passes only when every
assertion of its task is proved. A counterexample, an undecided induction,
a time-out or a tool error fails ``make formal``, except for the proofs
listed in ``FORMAL_KNOWN_FAIL`` with a reason, which are reported and do not
fail the target. The tool commands are in ``tools/formal.mk``.

An unbounded proof uses k-induction (``smtbmc`` with Yices), and the table
gives the induction depth. A bounded proof holds only for the given number
of cycles after reset, and says nothing about later cycles. The times come
from one ``make -j3 formal`` run of 54 s on an eight-core machine that other
jobs shared, so they vary from run to run. The two FTQ proofs were timed
in one ``make formal FORMAL_SELECT="ftq_safety ftq_progress"`` run on the
same shared machine, and the ``pf`` proof alone in one
``make formal FORMAL_SELECT=pf`` run.

.. list-table::
   :header-rows: 1

   * - Proof
     - Unit, size
     - Kind
     - Result
     - Time
   * - ``ras``
     - ``mbp_ras``, full size (32 entries), one followed data bit
     - k-induction with Bitwuzla, depth 2
     - proved
     - 11 s (``make formal FORMAL_SELECT=ras``, alone)
   * - ``wpb``
     - ``mbp_wpb``, full size, tag array cut
     - k-induction, depth 4
     - proved
     - 8 s (``make formal FORMAL_SELECT=wpb``, alone)
   * - ``ulist_safety``
     - ``mbp_mpt_ulist``, full size (8 entries, 4 ports)
     - k-induction, depth 4
     - proved
     - 7 s
   * - ``ulist_progress``
     - ``mbp_mpt_ulist``, full size
     - k-induction, depth 20
     - proved
     - 48 s
   * - ``train_queue_safety``
     - ``mbp_train_queue``, 8 entries, 4 banks of 4 rows
     - bounded, 8 cycles, Bitwuzla
     - no counterexample
     - 14 s
   * - ``train_queue_progress_quiet``
     - ``mbp_train_queue``, 8 entries, 4 banks of 4 rows
     - bounded, 12 cycles, Bitwuzla
     - no counterexample
     - 71 s
   * - ``train_queue_progress``
     - ``mbp_train_queue``, 8 entries, 4 banks of 4 rows
     - bounded, 10 cycles, Bitwuzla
     - no counterexample
     - 25 s
   * - ``train_queue_progress_limit``
     - ``mbp_train_queue``, 8 entries, 4 banks of 4 rows
     - bounded, 11 cycles, Bitwuzla
     - no counterexample
     - 38 s
   * - ``train_queue_safety_reach``
     - as ``train_queue_safety``
     - cover, same depth, Bitwuzla
     - every cover point reached
     - 15 s
   * - ``train_queue_progress_reach``
     - as ``train_queue_progress``
     - cover, same depth, Bitwuzla
     - every cover point reached
     - 42 s
   * - ``train_queue_progress_limit_reach``
     - as ``train_queue_progress_limit``
     - cover, same depth, Bitwuzla
     - every cover point reached
     - 65 s
   * - ``train_queue_progress_quiet_reach``
     - as ``train_queue_progress_quiet``
     - cover, same depth, Bitwuzla
     - every cover point reached
     - 31 s
   * - ``train_queue_kept``
     - ``mbp_train_queue``, 8 entries, 4 banks of 4 rows, give-up level 1
     - bounded, 10 cycles, Bitwuzla
     - no counterexample
     - 33 s
   * - ``train_queue_kept_reach``
     - as ``train_queue_kept``
     - cover, same depth, Bitwuzla
     - every cover point reached
     - 21 s
   * - ``ftq_safety``
     - ``mbp_ftq``, 8 entries, RAMs cut
     - k-induction, depth 10
     - proved
     - 60 s
   * - ``ftq_progress``
     - ``mbp_ftq``, 8 entries, RAMs cut
     - k-induction, depth 10
     - proved
     - 9 s
   * - ``pf``
     - ``mbp_pf``, full size (128 entries), macro cut
     - k-induction, depth 2, Bitwuzla
     - proved
     - 29 s

Return stack
~~~~~~~~~~~~

The harness works out each cycle's action from the ports, restore first,
and follows one entry and one data bit, each chosen by a free input that
stays fixed for the run. Every data bit of the stack moves on its own, so a
free bit stands for all of them. The harness keeps the expected pointer and
the followed bit of that entry, and their values at the start of each of the
last five cycles. It reads the unit's entry array, held writes and kept
entries below the top by hierarchical reference. Induction at depth 1 fails,
so depth 2 is the least that closes. With Yices the induction step did not
finish in 600 s, and ``abc pdr`` did not finish in 300 s.

.. list-table::
   :header-rows: 1

   * - Assumption
     - Statement
   * - ``WatchStable_M``
     - The followed entry does not change after reset.
   * - ``RewindReach_M``
     - A rewind reaches at most five cycles back, no restart or flush lies
       in its window, and every earlier rewind in its window has its own
       window inside it.
   * - ``RewindCheckpoint_M``
     - A rewind of age *k* carries the pointer and top of the start of the
       cycle *k* cycles back.

.. list-table::
   :header-rows: 1

   * - Property
     - Statement
   * - ``PointerStep_A``
     - The top pointer moves by the action, modulo 32, from the current
       pointer, the pointer of a restart, or for a rewind the pointer at the
       start of the cycle it reaches.
   * - ``TopEntry_A``
     - Whenever the pointer is at the followed entry, the top equals that
       entry's expected value.
   * - ``SeenEntry_A``
     - The followed entry, read through the held writes, equals its
       expected value.
   * - ``ReachEntry_A``
     - For each age *k* from 1 to 5 that a rewind could take now, the
       followed entry read through the held writes older than *k* cycles
       equals its value at the start of the cycle *k* cycles back.
   * - ``BelowEntry_A``
     - For each *k* from 1 to 5, the kept entry below the top of the cycle
       *k* cycles back equals the followed entry's value then, when the
       followed entry was the one directly below the top.
   * - ``PastTop_A``
     - For each *k* from 1 to 5, the top of the cycle *k* cycles back
       equals the followed entry's value then, when the pointer was at it.
   * - ``PopRead_A``, ``RestartPopRead_A``
     - The entry below the pointer that a pop would make the new top, read
       for an update and, in a cycle with an FTQ restart, below the
       restart's pointer, equals the followed entry's expected value when
       the followed entry is the one read.
   * - ``FlushClears_A``
     - In the cycle after a context flush the pointer and the top are zero.

Wrong-path buffer
~~~~~~~~~~~~~~~~~

The proof replaces ``mbp_wpb_tags`` with a cut whose hit and number outputs
are free in every cycle, so it covers any search result and says nothing
about the tag array itself.

.. list-table::
   :header-rows: 1

   * - Property
     - Statement
   * - ``OneEpisode_A``
     - An open stream or a probing state exists only with a live episode.
   * - ``CountInWindow_A``
     - The captured wrong-path count never exceeds 100, live or not.
   * - ``StepsInWindow_A``
     - The correct-path step count of a live episode never exceeds 100.
   * - ``MergeFromEpisode_A``
     - A merge comes only from a live episode whose stream has closed.
   * - ``OneMergePerEpisode_A``
     - An episode merges at most once, so it sends at most one insert.
   * - ``MergeEndsEpisode_A``
     - No episode is live after its merge until a new one starts. The
       induction needs it.
   * - ``WaitingNotRetired_A``, ``WaitingNotCommitted_A``
     - An episode that waits for its branch never has that branch as the
       last retirement, and its block's commit bit is clear.
   * - ``RoomTracksCount_A``
     - The register of the room left in the window equals 100 less the
       captured count.
   * - ``AboveTracksBranch_A``, ``StartAboveTracksBeat_A``
     - For every lane, the registered compare of the lane's PC with the
       branch PC equals the compare of the registered lane with the live
       episode's branch PC, and with the start beat's branch PC. The
       induction closes on them.
   * - ``WaitEndCountsAbove_A``, ``StartWaitEndCountsAbove_A``
     - A waiting episode that ends at a committing lane, in a later cycle
       or in its start cycle, is counted as broken exactly when that lane's
       PC is above the branch PC.
   * - ``InsertPerMerge_A``
     - The insert is valid exactly two cycles after a merge that no flush
       dropped in either cycle, so no merge is lost or sent twice.

Update list
~~~~~~~~~~~

The harness assumes the producer's port rules (valid ports from port 0 on,
lanes rising, distance at most 100), and that the valid ports of one cycle
name different table places (set, way and generation). The list never reads
the place, and the assumption only lets each new entry name its port. The
way check of each entry is a free input, so an entry can be removed in any
cycle. The
occupancy cannot exceed eight, because there are eight valid bits, so it is
not a property.

.. list-table::
   :header-rows: 1

   * - Property
     - Statement
   * - ``OutcomeFreesLive_A``
     - An outcome is given only for an entry that was in use in the cycle
       before, and that entry is free in the cycle of its outcome.
   * - ``KeptUntilOutcome_A``
     - An entry whose way is unwritten leaves only with its outcome or with a
       flush, so it is freed exactly once.
   * - ``RemovedWithoutOutcome_A``
     - An entry whose way was written leaves in that cycle and gives no
       outcome.
   * - ``TakenValid_A``, ``TakenInOrder_A``
     - Only valid ports are taken, in port order.
   * - ``TakeAllRoom_A``
     - The number of ports taken is the smaller of the valid ports and the
       free entries.
   * - ``NewEntriesTaken_A``
     - The number of new entries equals the number of ports taken.
   * - ``OnePortOneEntry_A``
     - Each taken port fills exactly one entry, with its own place, so one
       branch retirement never has two entries.
   * - ``FlushEmpties_A``
     - A flush frees every entry and gives no outcome.
   * - ``DecideInBound_A``
     - With a full group of eight lanes retiring in every cycle and no flush,
       every entry has its outcome within 16 cycles of its allocation.

Training queue
~~~~~~~~~~~~~~

The proof uses one queue of the depth of the bimodal and tagged-table queues
(eight entries) with two row address bits. The row is one marker bit per
part. Exactly one operation, chosen by a free input, sets the marker of one
part, and the harness reports every part whose bits it changed as changed
(any other part may be reported too). The RAM returns rows without the marker, so
a marker that reaches a write can only have come through the queue. The
harness follows that operation from its insert to its apply and its write.

.. list-table::
   :header-rows: 1

   * - Property
     - Statement
   * - ``ApplyOnce_A``
     - The watched operation is applied or gives up its read at most once,
       never both, and never after it was dropped.
   * - ``DropOnlyFull_A``
     - An operation is dropped only when the queue is full.
   * - ``MarkerWriteOnce_A``
     - The watched change is written once, to its own bank and row and in
       its own part.
   * - ``NoLostChange_A``
     - Between the watched apply and the write of its change, no write to
       that row leaves the change out. With ``ApplyOnce_A`` this means every
       accepted operation is applied once and written once, merged into a
       later operation of its row, or counted as dropped.
   * - ``ApplyInBound_A``, ``WriteInBound_A``
     - With the lookup and the prediction walk leaving every bank free and
       the queue enabled, the watched operation is applied within the bound
       of its insert, and its change is written within the bound of its apply
       or of the last operation merged into its row.

An operation can also carry a row, chosen by a free input in every task. The
carried row is the row as it stands with the operation's change, so the
watched operation carries its marker and every other operation carries a row
without one. Once the watched change has been written, the row holds it in a
second bit per part (the landed bit), which every later read of the row
returns and every later carried row of the row holds. An operation that carries no row drives any row on the data
input, so a queue that used it would show. Only operations whose change
lies in the RAM part carry a row,
as in the bimodal queue, because a give-up marks only that part dirty. When
the watched operation gives up its read, the harness takes the give-up for
its apply, and every property after the apply holds for it in the same way.
``train_queue_safety`` sets the give-up level (``GiveUpLevel``) to two
operations, so a give-up is reached at step 4 and its write and a later
operation on the row fit into the eight cycles. The progress tasks use the
bimodal queue's level of four, because with the banks left free no give-up
came earlier than step 6 (step 8 at a ``TRAIN.STARVE`` of 2) in runs at
lower levels either. ``train_queue_progress_limit`` is bounded at eleven
cycles, so the write of a given-up row fits. Note that the write bound after
a give-up is therefore checked only over the cycles left after step 6 or 8.
A given-up row written later than ``WriteBound`` cycles would show only
beyond the depth of every progress task, so that bound is not proved for the
give-up. The tasks run with Bitwuzla, because with
Yices ``train_queue_progress_quiet`` took 311 s once rows were carried (at a
give-up level of two), against 83 s with Bitwuzla, and at a level of four
Yices had not finished after eight minutes. The times in the proof table come from one run of the
eight training queue tasks with ``make -j4 formal``, four at a time, and those
of the two ``train_queue_kept`` tasks from a run of all ten with ``make -j3
formal``.

.. list-table::
   :header-rows: 1

   * - Property
     - Statement
   * - ``GiveUpRule_A``, ``NoCarriedReadLoaded_A``,
       ``NoNewCarriedReadLoaded_A``
     - While the queue holds at least ``GiveUpLevel`` operations and is
       enabled, exactly the operations that wait, link behind no other, carry
       a row and have no read chosen give up their reads, and no read is
       chosen for an operation that carries a row, a new one included.
   * - ``GiveUpHeld_A``
     - An operation that gave up its read holds its row in the next cycle with
       the RAM part dirty.
   * - ``KeptChange_A``
     - Once the watched change has been written, no later write of its row
       leaves it out. A harness whose carried rows leave the landed bit out,
       as the rule of the previous release did, fails it at step 9.

Each task has a cover task of the same depth and assumptions
(``train_queue_safety_reach`` and so on), which passes only when every cover
point is reached: a give-up (``GiveUp_C``), a give-up of the watched
operation (``WatchGiveUp_C``), the write of its carried row
(``GiveUpWritten_C``) and, except in the quiet task, a later operation on its
row that links behind it before that write (``GiveUpLinked_C``).
``train_queue_kept`` sets the give-up level to one, so that every operation
that carries a row gives it up, and runs to ten cycles, where a second
operation on the watched row can enter after the watched write, give up its
read and write. Its cover task reaches a write of the row after the change
landed (``KeptWrite_C``) and one by an operation that gave up its read
(``KeptGiveUpWrite_C``), both at step 9, in place of the four cover points
above.

The queue's own entry rules (``QueueTwoTails``, ``QueueBrokenChain``,
``QueueHeldIdle``, the apply-stage state) are repeated in the harness, with
rules on chains, entry ages and the watched row, and are checked with the
rest. k-induction at a depth of six still stops on the watched-row rules, so
the safety proof is bounded at eight cycles.

The harness drives the bank announced for the next cycle and registers it
as the bank taken in the cycle, as the arbiter does, and the progress tasks
hold it clear. The banks in which the next lookup is expected are a free
input in every task, so no bound rests on them. ``train_queue_progress_quiet`` adds that no operation arrives
after the watched one, and holds both bounds at six cycles with any
``TRAIN.STARVE``. ``train_queue_progress`` lets operations arrive in every
cycle and holds both bounds at four cycles with ``TRAIN.STARVE`` at 0, and
``train_queue_progress_limit`` holds them at six cycles with ``TRAIN.STARVE``
at 2, so the count of passed-over cycles itself is proved to act. Runs by
hand at a limit of 1 with bounds of five cycles found no counterexample
either. With any larger limit the bounds grow past the proof depth. Before
passed-over cycles counted toward the limit, ``train_queue_progress`` failed
at step 9: reads of its own bank cancelled an older write in two cycles in a
row, and the watched write, chosen only after it, was written five cycles
after the last operation on its row.

FTQ
~~~

The proof builds ``mbp_ftq`` with ``Depth`` set to 8, so its pointers are 4
bits wide, and replaces ``mbp_ram_1r1w`` with a cut whose read data is free in
every cycle. The metadata, checkpoints and hint payloads are therefore not
part of the proof. The harness follows the queue from its transfers alone:
the enqueue and fetch handshakes, the block ends on the retire lanes, the
commit handshake and the range on ``squash_o``. The one internal event it
reads is the cut of a back-end redirect, which no port shows.

The block payloads, requests and redirects are free, and a request may name
any entry and offset. The back end keeps the rules of the interface guide
that the FTQ relies on. Retire lanes name fetched, uncommitted blocks in
queue order. From the cycle of a mispredict or correction on a fetched block
on, no younger block retires, and after a back-end redirect no block that was
uncommitted at the redirect retires. This holds even when the FTQ ignores the
request, for example because it lies beyond the exit, so the proof does not
cover younger blocks that retire after an ignored mispredict. The unit
testbench keeps retiring blocks in queue order after a request that the FTQ
ignored, and ``checks_ftq_unit`` runs the properties there in simulation.

.. list-table::
   :header-rows: 1

   * - Property
     - Statement
   * - ``PointerOrder_A``
     - The train, commit, fetch and enqueue pointers stay in that order,
       modulo 16, and at most eight entries are owned, counting the entry kept
       for the last retired instruction.
   * - ``PointersMatch_A``
     - The four pointers of the queue equal the followed ones, so they move
       exactly by the transfers and the squash.
   * - ``EnqueueFree_A``
     - A block is accepted only at the followed enqueue pointer and only into
       a free entry, never into an owned entry or the kept one.
   * - ``FetchOnce_A``
     - Every fetch-target transfer names the oldest unfetched block.
   * - ``TrainOnce_A``
     - Every commit handshake names the oldest committed block that has not
       trained.
   * - ``CutLive_A``, ``LastBlockLive_A``
     - A redirect cuts only a fetched, uncommitted block, and while the last
       retired instruction is not the last of its block, that block is
       fetched and uncommitted.
   * - ``SquashRange_A``
     - A squash runs from a fetched block to the enqueue pointer and never
       removes a committed block, including one committed in the same cycle.
   * - ``WriteOwned_A``
     - A repair writes only an owned entry, and never in a cycle with a fetch
       transfer or a commit read.
   * - ``FullMatch_A``, ``LastMatch_A``, ``CommitMatch_A``
     - The full flag, the state of the last retirement and the commit output
       agree with the followed state.
   * - ``PfPointersMatch_A``, ``PfCopyMatch_A``, ``PfCopyUnsent_A``
     - The enqueue and fetch pointers on the prefetch outputs equal the
       followed ones. ``pf_enq_o`` is valid exactly in the cycle after a
       block is accepted in a cycle that removes nothing, with that block's
       pointer, start PC, straddle flag, ASID and privilege, and it names an
       unsent entry.

Together these say that every accepted block is fetched at most once, then
committed at most once, by its last retirement or by a cut, and trained at
most once, each in queue order, and that it leaves the queue only after its
training or in a squash, which never reaches a committed block. Repairs,
corrections and redirects change the queue only through the squash and the
cut, so nothing is lost or duplicated across them. The prefetch outputs
follow the same pointers, so the prefetch unit sees every removal, either as
a squash in its cycle or as the enqueue pointer moving back in the next
cycle. The harness also asserts
three rules of its own that the induction needs: a registered mispredict or
correction on a fetched block has every younger fetched block marked as
wrong-path (``RequestDooms_A``), a waiting redirect has every fetched block
marked (``RedirectDooms_A``), and a pending entry write comes with a restart
(``WriteHolds_A``).

``ftq_progress`` adds a quiet back end: fetch and commit always ready, no
initialization walk and no redirect, correction or mispredict, while blocks
still arrive, retire and resolve. It proves that the oldest unfetched block
is fetched within four cycles (``FetchInBound_A``) and that the oldest
committed block is handed to training within four cycles
(``TrainInBound_A``). When blocks retire is up to the back end, so the proof
says nothing about commit progress.

Instruction prefetch
~~~~~~~~~~~~~~~~~~~~

The proof reads ``mbp_pf`` at full size with the real ``mbp_ram_1r1w``
wrapper, and ``formal/fakeregfile_128x64_cut.sv`` gives the macro an empty
body, which the proof script turns into a cut point. The macro's read data is
then one free value in every cycle, and the wrapper still holds the last word
read, so the copy's contents are not part of the proof. The cut of the other
proofs does not serve here, because the frontend turns its undriven read data
into a separate free value at every place that reads it, and the filter
compares and the loaded line would then see different lines. The proof runs
with Bitwuzla, because Yices had not finished the induction step after eight
minutes. Depth 1 leaves the induction undecided.

The harness keeps the FTQ's enqueue and fetch pointers and the copy write
itself, and leaves the rest free within the FTQ's rules. A fetch transfer
sends only a written entry. A squash restarts at or behind the fetch pointer
and at most 128 entries behind the enqueue pointer. A walk removal moves the
enqueue pointer back to an entry at or after the fetch pointer, never past
the entry that a transfer of the same cycle sends, and never in two cycles in
a row. A block is accepted only in a cycle without a squash or a walk removal
and while fewer than 128 entries lie between the two pointers, and its copy
write follows one cycle later with its pointer. The harness follows the
entry of every read to the port through the unit's read and load strobes. It
marks the entry removed when a squash covers it, or one cycle after a walk
removal covers it, which is when the unit sees that removal.

.. list-table::
   :header-rows: 1

   * - Property
     - Statement
   * - ``RequestLive_A``
     - A valid request names the followed entry, which no squash or walk
       removal has removed since its read, and which lies at or after the
       fetch pointer and before the enqueue pointer. In the cycle after a
       walk removal the enqueue pointer from before the removal bounds it.
   * - ``FilteredLineNotOffered_A``
     - A taken line, chosen by a free input, is not on the port while the
       filter holds it, that is until a flush, a cleared ``CTRL.PF_EN`` or
       the eighth transfer after it.
   * - ``ScanInWindow_A``
     - The scan pointer lies between the fetch and enqueue pointers, both
       included, with the same bound after a walk removal.

The harness also asserts rules of its own that the induction needs: the
followed load stage and output register match the unit's pointers
(``LoadFollowed_A``, ``OutFollowed_A``), a full load stage holds a live,
unremoved entry (``LoadLive_A``), no valid filter entry equals the request
on the port (``OutNotInFilter_A``), the followed line sits in its filter
entry (``WatchInFilter_A``), and the pointers and the copy write keep the
FTQ's order (``Occupancy_A``, ``CopyBeforeEnqueue_A``, ``WalkBound_A``).

Each proof was also run by hand against a deliberate test bug, applied to a
copy of ``rtl/``, to see that it can fail (two bugs for ``ftq_safety``):

.. list-table::
   :header-rows: 1

   * - Proof
     - Deliberate bug
     - Outcome
   * - ``ras``
     - A rewind drops one held write too few, and an FTQ restart keeps the
       older held writes of its top entry (``formal/mbp_ras_bugs.tsv``, run
       by ``python3 formal/mbp_ras_bugs.py``)
     - undecided at depth 2 for both, which fails the target, and a
       depth-8 bounded search finds each (``SeenEntry_A``, and ``PopRead_A``
       with ``SeenEntry_A``)
   * - ``wpb``
     - The capture limit compares with ``<=`` instead of ``<``
     - undecided (``CountInWindow_A``), which fails the target
   * - ``ulist_safety``
     - Entry 0 is never freed after its outcome
     - undecided (``OutcomeFreesLive_A``), which fails the target
   * - ``train_queue_safety``
     - A clean apply frees the entry even when the result is dirty
     - counterexample in 4 cycles (``AppliedCarrier_A``)
   * - ``train_queue_safety``
     - A give-up leaves its entry with no part dirty
     - counterexample at step 5 (``GiveUpHeld_A``)
   * - ``train_queue_safety``
     - An operation linked behind another can give up its read, run with
       ``GiveUpRule_A`` left out of the harness
     - counterexample at step 5 (``GiveUpHeld_A``)
   * - ``train_queue_safety``
     - An operation that carries no row can give up its read, run with
       ``GiveUpRule_A`` left out of the harness
     - counterexample at step 5 (``HeldMarker_A``)
   * - ``ftq_safety``
     - A redirect that cuts a block squashes from the commit pointer before
       the cut
     - counterexample at step 6 (``SquashRange_A``)
   * - ``ftq_safety``
     - The copy on ``pf_enq_o`` takes the enqueue pointer of the next cycle
     - counterexample at step 4 (``PfCopyMatch_A``, ``PfCopyUnsent_A``)
   * - ``ftq_progress``
     - The fetch-target port is never valid for the youngest block
     - counterexample at step 8 (``FetchInBound_A``)
   * - ``pf``
     - The load stage ignores the window, so its entry stays live while
       ``CTRL.PF_EN`` is set and no flush or squash arrives
     - undecided (``LoadLive_A``), which fails the target

Simulation counterparts
~~~~~~~~~~~~~~~~~~~~~~~

The same properties are written as concurrent assertions with ``|=>`` and
``$past`` in ``dv/checks``, one checker module per unit, and bound into the
units. The FTQ checker follows the pointers from the transfers as the harness
does, and binds at any depth. The harness rules on the back end and its three
induction rules are not repeated, because the testbenches check the back-end
rules themselves. The return stack checker keeps a copy of the whole stack
and of its state at the start of each of the last five cycles instead of
following one entry. It adds ``RewindNests_A``, which requires a rewind's
window to stay after the last restore or, when that restore was a rewind,
to hold its whole window, and ``RewindCheckpoint_A``, which requires a
rewind to reach at most five cycles back and to carry the pointer and top
of the cycle it reaches.
The training queue checker compares the number of
accepted operations less the number applied with the entries waiting for
their apply, because the marker rows exist only in the proof. It also checks
the step that gives the progress bound: an operation at the starvation limit
is chosen for the next cycle, unless an older read at the limit is chosen
instead, and no read is chosen in the bank of such a write. The tests
``checks_ras_unit``, ``checks_wpb_unit_random``, ``checks_mpt_unit_random``,
``checks_train_unit``, ``checks_ftq_unit``, ``checks_ftq_unit_random``,
``checks_top_mp_throughput``, ``checks_top_trace_sort``,
``checks_top_random_1``, ``checks_top_dr02_same_cycle`` and
``checks_top_after_commit`` run the existing testbenches with the checkers
bound. The checks of a top-level test cover every instance of the six
checked units in ``mbp_top``. The merge-point table checker has no proof
counterpart.

Not proved
~~~~~~~~~~

The FTQ is proved at 8 entries only. At 128 entries the block fields are
too large for the proof tools, and the simulation checker covers the full
depth instead. The FTQ proofs leave out the metadata, checkpoint and hint
RAMs, which are cut, and they do not check the new shape of a repaired entry,
the restart or the hints, which the reference model compares in every
top-level test.

No cycle both accepts a block and removes entries, because the FTQ refuses
blocks while a repair is open and the harness assumes that the fetch
generator never writes in the cycle of a walk removal. The rule that keeps
``pf_enq_o`` low for a block removed in its own accept cycle is therefore
never exercised, by the proofs or by the tests.

Coverage
--------

``make coverage`` measures the line and branch coverage of the RTL under the
whole registered test suite and counts the test plan's cover points. Every
test runs again under Verilator in a build with line, branch and cover-point
instrumentation, and the data of all tests is merged. The target prints one
row per design file under ``rtl/`` and the total, then every cover point with
its count, the waivers with the number of points each removed, and the
verdict. The full report, with every point never reached, is written to
``build/coverage/report.txt``, and ``build/coverage/annotated`` holds the
sources with the count of every point.

.. code-block:: sh

   make -j8 coverage                  # the whole suite
   make -j3 BUILD_JOBS=1 coverage     # on a machine shared with other work
   make coverage-report               # the report again from the last data

The tests of one testbench share one Verilator build, and ``BUILD_JOBS``
sets the compile jobs of each build (3 by default). The coverage build
compiles the C++ that runs every cycle with ``-O1`` and the code that runs
once with ``-O0``. The one generated file of the top-level testbench that
holds its initial block (26 MB) is compiled with ``-O0`` too, because an
optimized build of it did not finish in 25 minutes. This build of
``tb_top`` takes about half again the CPU time of an unoptimized one. The two
tests that were compared ran five and seven times faster in it and printed
the same logs (``tools/README.rst`` gives the figures). Each test has
``COVERAGE_TEST_TIMEOUT`` seconds (1,800 by default) instead of the 600 of
``TEST_TIMEOUT``. With ``SELECT`` the figures cover only the selected tests,
so quote figures from a run of the whole suite.

What is counted
~~~~~~~~~~~~~~~

Verilator instruments procedural code only. A line is a source line of a
statement block in an ``always`` block, function or task, and it is covered
when any instance of its module runs it in any test. A branch is one arm of
an ``if`` or ``case`` statement, counted once per source position and
covered when any instance takes it. Continuous assignments and the ``?:``
operator carry no point, so a file made only of them, such as ``mbp_top``,
is listed without figures. Instances in the unit testbenches count as well
as those in ``mbp_top``.

The data of every test that runs to its end is merged, including the known
failures of ``dv/known_issues.mk``, because their stimulus reaches the lines
whatever their checks find. A test that is not a known failure and does not
pass, or that leaves no data, fails the target.

The target is 90% of lines and 90% of branches, and every cover point
reached at least once. A miss prints the figure and fails the target, unless
``dv/known_issues.mk`` lists it with ``COVERAGE_MISS_KNOWN := 1``. A waiver
whose source line is gone, or that removes no point, always fails.

Exclusions
~~~~~~~~~~

Exclusions are kept in ``dv/coverage_waivers.tsv``, one a line with a file
pattern, the text of a source line and the reason. A waiver is tied to the
text of its line rather than to a line number, so a waiver whose line is
edited away fails instead of excluding other code. A line that opens a
``begin`` block or a conditional region takes the whole block or region.

.. list-table::
   :header-rows: 1

   * - Excluded
     - Reason
   * - ``rtl/macros/*.sv``, every line
     - Behavioural models of the ASAP7 macros. Synthesis keeps the macros as
       black boxes, so none of these lines is taped out.
   * - Every ```ifndef SYNTHESIS`` region of ``rtl/*.sv``
     - Assertion-only logic, which synthesis leaves out. Its checks run in
       every test.
   * - ``slot_salts`` in ``mbp_train_vpc``
     - Called only to set the ``SlotSalt`` parameter, so it runs at
       elaboration and never in simulation.
   * - The ``default`` arm of the register-write decoder in ``mbp_ctrl``
     - ``write_en`` admits only the four writable registers, which the other
       arms decode.

Cover points
~~~~~~~~~~~~

The top-level cover points are in ``dv/tb/mbp_tb_cover.sv``, which is bound
into ``mbp_top`` and reads its ports and nets. The RTL adds its own with
``MBP_COVER``, and the report lists both.

.. list-table::
   :header-rows: 1

   * - Cover point
     - Case
     - Tests meant to reach it
   * - ``FetchBackpressure``
     - A fetch-target transfer held by the I-cache
     - The random tests
   * - ``StraddleSent``
     - A block sent with ``straddle`` set
     - ``top_straddle``
   * - ``FtqFull``
     - The FTQ refuses a write
     - Most top-level tests
   * - ``TwoMispredictsOneEntry``
     - Two mispredicts in one FTQ entry in one cycle
     - ``top_dr02_same_cycle``
   * - ``MispredictAfterMispredict``
     - A mispredict on another entry in the cycle after a mispredict, which
       includes an older branch mispredicting while a younger repair is
       under way
     - ``top_dr02_same_cycle``, the random tests
   * - ``RequestsAfterReset``
     - Predecode, resolve, wrong-path stream and redirect in the first cycle
       after reset
     - ``top_dr03_reset``
   * - ``FenceWithTrainingBusy``
     - FENCE.I while training is not idle
     - ``top_dr04_fence``
   * - ``AsidChangeInStream``
     - An ASID change while a wrong-path stream is open
     - ``top_mp_context``, the random tests
   * - ``FlushDuringWalk``
     - A context flush while ``vpc_active`` shows a walk
     - ``top_vpc_walk_flush``
   * - ``TrainingDrop``
     - A refused training operation on ``train_drop``
     - The random and trace tests
   * - ``VpcNewTarget``
     - A new VPC target
     - ``top_vpc_dr05`` and the other VPC tests
   * - ``EightRetired``
     - Eight retirements in one cycle
     - ``top_mp_throughput``
   * - ``MispredictDuringStream``
     - A mispredict while a wrong-path stream is open
     - ``top_mp_older_mispredict``
   * - ``MergeAtWindow``
     - A merge-point insert at distance 100
     - ``top_mp_window``
   * - ``HintSent``, ``EpisodeAbandoned``
     - A hint sent, an episode abandoned
     - The merge-point tests, ``top_mp_dr10_port_rule``
   * - ``PfWithdrawnByFetch``
     - A waiting prefetch request withdrawn after a fetch-target transfer of
       its entry
     - ``top_pf_walk_ready``, ``top_pf_registers``
   * - ``PfWithdrawnBySquash``
     - A waiting request withdrawn after a squash that covers its entry
     - ``top_pf_repair``, ``top_pf_walk_ready``
   * - ``PfWithdrawnByPfEn``
     - A waiting request withdrawn while ``CTRL.PF_EN`` reads 0
     - ``top_pf_registers``
   * - ``PfFiltered``
     - A line dropped by the prefetch filter (``pf_filtered``)
     - Every test with prefetch on
   * - ``PfSecondLine``
     - A new request for the same entry as the one before, for the next
       line
     - ``top_pf_refusal``
   * - ``PfDistanceLimit``
     - A new request for the entry ``PF.DIST`` minus one entries ahead of the
       block on the fetch port, with ``PF.DIST`` above 1
     - ``top_pf_refusal``, ``top_pf_walk_ready``
   * - ``PfPointerWrap``
     - A new request for entry 0 after one for entry 127
     - ``top_pf_refusal``
   * - ``PfFillStarted``, ``PfLineUsed``
     - A prefetch that started a fill, a prefetched line that a fetch target
       then took, both in the I-cache model
     - ``top_pf_refusal``

Three cases of the test plan have no top-level cover point, because the
ports and nets of ``mbp_top`` do not show the set that a lookup or a walk
reads: a training write to the set that the lookup reads in the same cycle,
a usefulness write to a set that a walk reads, and a new target that finds
all eight virtual slots useful. ``MispredictDuringStream`` does not tell an
older mispredict from a younger one.

The top level has no cover point for a request withdrawn by a walk's
removal, because no top-level test reaches it. A request reaches the port in
the fourth cycle after its entry's FTQ write at the earliest, and a walk that
decides within ceil(*k*/2)+2 cycles of its lookup removes entries at most two
cycles old, so no request is made for an entry that an override removes. A
walk that decides later, behind an older walk, could reach it. The port
checks and the reference model hold every withdrawal to its cycle when it
happens, and the unit's own cover point ``WithdrawnByWalk`` is reached by
``pf_unit``, whose FTQ moves the enqueue pointer back under any request.
A request withdrawn in the clear cycle of a context flush has no top-level
cover point either. ``top_pf_walk_ready`` reached it once under the
simulator and never in the coverage build, whose random stream differs, so
the top-level point failed the coverage target and was taken out. The unit's
cover point ``WithdrawnByFlush`` is reached in the coverage run, and the port
checks and the model hold such a withdrawal to its cycle.

Results
~~~~~~~

The last ``make coverage`` on the whole suite ran on this release from a
fresh clone. 160 of its tests passed, and data came from 161 tests. The two
dispatch-bubble tests (known failures) and ``top_mp_overload_seed2``, which
missed its floor for ``mp_conf_down`` in the Verilator build and is now
listed in ``VERILATOR_KNOWN_FAIL``, left no data. It reached 99.7% of lines
(2,138 of 2,145) and 99.4% of branches (897 of 902), and every cover point.
The twelve points it missed are listed, with the waived ones and their
reasons, in ``build/coverage/report.txt`` of that run. The report of the
same data passes with the known-failure list of this release.

An earlier ``make -j8 coverage``, before the first stage ran during a VPC
walk, gave these totals, with every test except the nine below leaving
data:

.. list-table::
   :header-rows: 1

   * - Measure
     - Covered
     - Figure
     - Target
   * - Lines
     - 1,857 of 1,861
     - 99.8%
     - 90%
   * - Branches
     - 796 of 800
     - 99.5%
     - 90%
   * - Cover points
     - 27 of 28
     - ``FlushDuringWalk`` missed
     - all

The points never reached are these:

- ``mbp_conf``, ``weak_of``: the arm for a bimodal provider is never taken.
- ``mbp_ftq``, ``exit_offset_of``: the four arms of the case show no count,
  although the function drives ``fetch_o.exit_offset`` in every cycle. This
  looks like a loss of the count in Verilator's optimization of that block,
  and it has not been traced further.
- ``mbp_mpt``, one arm of a conditional expression in the change net, and
  ``mbp_train``, both arms of one ``if`` in the VPC bank rules, are never
  taken.

A test that fails under Verilator stops on ``$fatal`` before its data is
written, so the tests that failed in this run left no data: the four
throughput runs of ``dv/known_issues.mk`` and the five tests of
``VERILATOR_KNOWN_FAIL`` (``top_random_1``, ``top_random_3``,
``top_mp_context``, ``top_vpc_random`` and ``top_vpc_latency``). These five
pass under the simulator on the same seed. Verilator's random stream gives
them other stimulus, and the reference model then reports mismatches that
are not placed in the unit or the model yet, so they are listed as known
failures of the Verilator build only. Every other test passed. No test then
flushed during a walk, so ``FlushDuringWalk`` was missed. ``top_vpc_walk_flush``
was added after this run and clears the tables while ``vpc_active`` is set
on the design whose first stage runs during a walk. With the first stage
held for the walk, a hold aborted the walk before its clear, and no clear
met ``vpc_active``. A later coverage run of ``top_vpc_walk_flush``,
``top_vpc_latency`` and ``top_vpc_queue`` alone on that design reached
``FlushDuringWalk`` 23 times, and ``top_vpc_latency`` passed under Verilator,
so it left ``VERILATOR_KNOWN_FAIL``. That run covers too few tests for the
other figures, and the whole coverage run has not been repeated.

Since that run, the mismatches of ``top_random_1``, ``top_random_3`` and
``top_mp_context`` have been placed in the reference model, which restored
no history on a redirect before any retirement and chose the victim of a
merged BTB write without the zero usefulness of an entry placed earlier in
that write. The three tests pass under ``make test-verilator`` and are no
longer known failures. The coverage run has not been repeated, so the
figures above do not include their data.

The random tests on their three seeds (``top_random_1`` to ``top_random_3``,
and ``top_dr03_random_start`` and ``top_vpc_random`` with their ``_seed2``
and ``_seed3`` runs), ``top_vpc_walk_flush``, ``top_mp_context_seed3`` and
``top_vpc_latency_seed3`` were later run with ``make test-verilator`` and
passed, 12 of 12, with ``TEST_TIMEOUT=1800`` and the C++ compiled without
optimization (``OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0`` on the make
command line), because the optimized build did not finish in half an hour on
the loaded machine. Before that run the model was given the return-stack rule
of a restart after a context flush's clear cycle and the early completion of a
BTB operation that leaves its row unchanged (see *Reference model*). Every
test left ``VERILATOR_KNOWN_FAIL``, and ``COVERAGE_MISS_KNOWN`` was removed,
because ``top_vpc_walk_flush`` cleared the tables 53 times while
``vpc_active`` was set. The coverage run has not been repeated since.

The run took 15 minutes (876 s) on eight cores of a machine that other jobs
loaded to between 8 and 30 runnable processes.

Gate-level tests and equivalence
--------------------------------

``make gate`` runs three tests on the synthesized netlists. The top holds only
wiring, so its gate-level model is ``mbp_top.sv`` with every unit replaced
by its netlist from ``make synth-<unit>``, the behavioural macro models and
the ASAP7 cell models. The reference model binds to the top's nets as in the
RTL tests, and the unit checkers and the testbench's training backlog probe,
which read unit internals, are left out.

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
   * - ``gate_reset``
     - Every register starts unknown. Reset is held for 8 cycles, and for
       400 cycles after it the fetch-target valid, both hint valid bits,
       ``pready``, ``pslverr`` and the event outputs must be known, as must
       the fetch target whenever it is valid and the read data whenever
       ``pready`` is set. At least one fetch target and one status read must
       complete.
   * - ``gate_trace_sort``
     - The first ``GATE_TRACE_RECORDS`` records of the sort trace (28,000 by
       default) with every reference-model check on.
   * - ``gate_trace_threaded_interp``
     - The first 3,000 records of the threaded interpreter with every
       reference-model check on.

The gate-level simulation of the sort trace takes about 7 ms of processor
time per record, compilation included. The wall time depends on the load.
On a machine loaded with 40 to 55 runnable processes, 30,000 records took
10 minutes and 28,000 took 5. In ``make gate`` with 70 to 78 runnable
processes, where the simulator got less than a fifth of a core, 30,000
records took 25 minutes and 28,000 took 27 minutes, of which about 20 were
simulation and the rest compilation. With 130 to 170 runnable processes
the three tests took 215 s, 1,273 s and 278 s. The sort program fills its
array for about the first 25,000 records, which fetch predicts with only 4
mispredicts, and starts sorting after that. The default of 28,000 records
is therefore the shortest run that repairs after a few hundred mispredicts.
The sort program has no indirect jump, so it never starts a VPC walk, and
the threaded interpreter covers the walks. A gate-level test may run for up
to ``GATE_TEST_TIMEOUT`` seconds (2,400 by default) instead of the 600 s of
an RTL test.

The table gives the event counts of the two trace tests of ``make gate`` on
the design with the early FTQ write of walked blocks, both before and after
the register-path fixes of the fetch generator, VPC, TAGE, confidence and
merge-point units, which left the counts unchanged. Every counter, summary
and model line of both tests is exactly that of the RTL testbench run on the
same records with the same seed.

.. list-table::
   :header-rows: 1

   * - Test
     - Records
     - Cycles
     - Trained records
     - Mispredicts (repairs)
     - VPC walks
   * - ``gate_trace_sort``
     - 28,000
     - 10,414
     - 4,116
     - 288
     - 0
   * - ``gate_trace_threaded_interp``
     - 3,000
     - 2,900
     - 280
     - 54
     - 352

``make equivalence-<unit>`` proves a unit's routed netlist equal to its RTL
with free registers, and fails on any difference or undecided point. With
``EQUIVALENCE_OF=synthesized`` it checks the unit's synthesized netlist
instead, which you can run before the unit is laid out. A copy
of the routed netlist of ``mbp_ras`` with one AND cell changed to an OR cell
was refused, and a testbench copy that never asserts reset fails
``gate_reset`` on unknown outputs.

The check stops with no answer when it reaches ``EQUIVALENCE_RSS_GB`` of
memory (6 GB by default) or ``EQUIVALENCE_WALL_S`` seconds (3,600). Set both
on the make command line for a large unit, and start it only when the machine
has that much memory free. A check that the machine ends for lack of memory
starts again without the synthesis stages as hints, and a large unit then
takes far longer or gets no answer. The table gives the last run of each unit, on the RTL of this
release or, for a unit whose RTL this release did not change, of an earlier
one. The run of ``mbp_ftq`` set a 10 GB memory budget.

.. list-table::
   :header-rows: 1

   * - Unit
     - Netlist
     - RTL
     - Result
     - Wall time
     - Peak memory
   * - ``mbp_btb``
     - synthesized
     - earlier
     - proved
     - 483 s
     - 1,598 MB
   * - ``mbp_btb``
     - routed
     - earlier
     - proved
     - 59 s
     - 1,743 MB
   * - ``mbp_conf``
     - routed
     - this release
     - proved
     - 89 s
     - 2,380 MB
   * - ``mbp_ctrl``
     - synthesized
     - earlier
     - proved
     - 19 s
     - 299 MB
   * - ``mbp_ctrl``
     - routed
     - earlier
     - proved
     - 28 s
     - 271 MB
   * - ``mbp_fetch_gen``
     - routed
     - this release
     - proved
     - 20 s
     - 1,187 MB
   * - ``mbp_ftq``
     - routed
     - this release
     - proved, after a restart without the synthesis stages as hints
     - 2,011 s
     - 8,798 MB
   * - ``mbp_hist``
     - routed
     - earlier
     - proved
     - 184 s
     - 691 MB
   * - ``mbp_mpt``
     - routed
     - this release
     - proved
     - 525 s
     - 5,232 MB
   * - ``mbp_ras``
     - synthesized
     - earlier
     - proved
     - 52 s
     - 528 MB
   * - ``mbp_ras``
     - routed
     - earlier
     - proved
     - 103 s
     - 539 MB
   * - ``mbp_tage``
     - routed
     - this release
     - proved
     - 29 s
     - 3,094 MB
   * - ``mbp_train``
     - routed
     - this release
     - proved
     - 28 s
     - 2,180 MB
   * - ``mbp_vpc``
     - synthesized
     - earlier
     - proved
     - 6 s
     - 300 MB
   * - ``mbp_vpc``
     - routed
     - earlier
     - proved
     - 15 s
     - 289 MB
   * - ``mbp_wpb``
     - routed
     - earlier
     - no answer, the stages left out at 3,200 s of 5,400 s and the run stopped at 4,270 s
     - 4,270 s
     - 2.9 GB (sampled)

Mutants
-------

``dv/mutants/mutants.tsv`` holds one-line faults, each a deliberate test bug
applied to a copy of ``rtl/`` and run against the named test (``make
mutants``). A unit's share joins the table when its own tests first pass.
Survivors get a new test, or are proved equal to the original with
``python3 dv/mutants/mutate.py equiv ID`` and listed in
``dv/mutants/equivalent.tsv``.

The rows ``m066`` to ``m070`` are deliberate test bugs in logic that the
micro-BTB walk bit, the BTB sample address, the one-hot merge-point lookup
and ``ftq_full_train`` added: the repeat flag dropped while its block waits
in s1 (killed by ``top_vpc_queue``), the micro-BTB write bypass removed
(``top_vpc_ubtb_write``), the BTB sample address chosen by bank alone
(``top_vpc_random_seed2``, through the assertion ``SampleAtReadAddr``), the
merge-point hit taken without the set (``mpt_unit``) and ``ftq_full_train``
counted without a full FTQ (``ftq_unit``). Each was run alone with ``mutate.py
run`` before it joined the table, and each was killed.

The rows ``m072`` to ``m075`` were drawn by the script on ``mbp_pf`` when its
tests first passed: a filter entry written in every cycle without a clear,
the load stage kept for a second line after every offer, a loaded request
dropped, and the load stage emptied in every cycle. Each was run alone before it joined the
table and killed by ``pf_unit``. The first row drawn for the unit (``m071``)
did not build, because the condition operator matched too much of a line
that ends in a cast, and it left the table as the table's rule allows.

Planted faults in the waiting-entry logic
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The checks of the waiting-entry tests were tried against the deliberate test
bugs below. Each bug was applied to a copy of the RTL, never to ``rtl/``
itself, and the five tests ``top_vpc_wait``, ``top_vpc_repair_wait_slot2``,
``top_vpc_repair_wait_slot4``, ``top_vpc_flush_wait`` and
``top_vpc_off_wait`` ran against each copy under the simulator with seed 1.
A copy without a bug passed all five. A test that reached its wall-clock
limit (600 s, and 1,800 s for the last two bugs) counts as no kill, even
where its log already held errors. A bug that some test killed joins the
mutant table with the fastest of those tests.

.. list-table::
   :header-rows: 1

   * - Bug
     - Result
     - Mutant
   * - The fetch generator finalises the waiting entry with the target that
       the block had before its walk
     - Killed by ``top_vpc_wait``, both ``top_vpc_repair_wait`` tests and
       ``top_vpc_off_wait``. The model reports the finalise write
       (``expected finalised target``), and the testbench then fails on the
       fetch order. ``top_vpc_flush_wait`` reached its time limit after the
       same errors.
     - ``m061``
   * - The FTQ sends a waiting entry to fetch before its walk decides
     - Killed by both ``top_vpc_repair_wait`` tests. The model reports the
       early transfer (``sent before its VPC walk decided``), and the FTQ
       assertions ``FetchWaiting_A`` and ``WaitUnsent_A`` fire in the same
       cycle. The other three tests logged the same errors and reached their
       time limit.
     - ``m062``
   * - The FTQ takes a finalise write in a repair's squash cycle
     - Survived ``top_vpc_wait``, both ``top_vpc_repair_wait`` tests and
       ``top_vpc_off_wait``, and ``top_vpc_flush_wait`` reached its time
       limit. ``ftq_unit`` and ``checks_ftq_unit`` passed as well. The fetch
       generator never sends a finalise write in a squash cycle (assertion
       ``DecideInSquash``), so the FTQ's own squash term cannot be reached
       from the top level. Neither unit test killed it.
     - none
   * - The fetch generator skips the history and return-stack restore of a
       walk override
     - Killed by ``top_vpc_wait``, both ``top_vpc_repair_wait`` tests and
       ``top_vpc_off_wait``. The model reports the history of the next block
       (``model hist``). ``top_vpc_flush_wait`` reached its time limit after
       the same errors.
     - ``m063``
   * - The FTQ keeps a waiting entry that a context flush drops
     - Killed by ``top_vpc_wait`` and ``top_vpc_flush_wait``. The model
       reports a transfer of a block that its FTQ no longer holds (``holds
       no unsent block``), and the testbench fails on the fetch order in
       ``top_vpc_wait`` and on a removed entry sent before it was written
       again in ``top_vpc_flush_wait``. A drop follows a context flush.
       Both ``top_vpc_repair_wait`` tests and ``top_vpc_off_wait`` passed.
     - ``m065``
   * - The fetch generator keeps its waiting mark through a repair squash
     - Killed by ``top_vpc_repair_wait_slot2`` through the assertion
       ``WaitingWalkRuns`` alone. The model and the testbench found no
       difference in that run. ``top_vpc_wait`` reached its time limit after
       the same assertion fired, and the other three runs were stopped
       before a verdict.
     - ``m064``

Continuous integration
----------------------

``.ci/run`` installs the system packages and the trace tools, builds the
traces, prints the tool versions and then runs ``make -j N ci``, with N the
machine's core count. The ``ci`` target starts six steps at once. Each step
is a make of its own under the job server of the ``ci`` make, so all of them
share its N job slots.

.. list-table::
   :header-rows: 1

   * - Step
     - Target
     - Job slots it takes
   * - lint
     - ``make lint``
     - One for each Verilator or slang run
   * - elab
     - ``make elab``
     - One
   * - mutants
     - ``make mutants``
     - One for each mutant or baseline test that runs
   * - formal
     - ``make formal``
     - One for each proof
   * - coverage
     - ``make coverage``
     - One for each Verilator build or test
   * - test
     - ``make test``
     - One for each test

Every line that a step prints starts with the step's name in brackets, as in
``[coverage] test: top_storm_1 pass after N s``. A failed step does not
stop the others. When a step ends, ``ci`` prints its result and wall time
(``ci: coverage passed after N s``). When all have ended, it prints the
time of every step and the ten longest tests of each simulator (``make
test-times``, from the ``seconds`` file that each test writes beside its
status), and fails if any step failed. ``.ci/run`` then closes the log with
the summary line of ``make test`` and exits with the result of ``ci``.

Order of the work
~~~~~~~~~~~~~~~~~

Both test runs start the tests that ``LONG_TESTS`` in ``dv/tests.mk`` names,
longest first, and then the others in the order of registration. The
coverage run starts its Verilator builds in the order of their first tests,
so the top-level testbench is built first. The mutant script takes a job
slot from the same job server for each test beyond its own, and runs the
baseline of each named test ahead of the rows, with the rows of top-level
tests first. It needs the named-pipe job server of GNU make 4.4 or later,
and under an older make it runs as many tests at once as the machine has
cores. The order of ``LONG_TESTS`` follows the wall times of a ``make -j8
test`` run on a loaded machine. Update it from the ten longest tests that CI
prints.

Note that the job slots count processes, not cores. A Verilator build takes
one slot but compiles with ``BUILD_JOBS`` jobs, and a simulator run keeps
about two cores busy, so the load can exceed N while builds run. Each of the
24 coverage builds keeps only its binary once it is built (18 MB for the
top-level testbench), so the object files of a build never stay on the disk.

Every check that CI ran before the steps ran side by side is still run,
and no test was shortened. The storm tests keep their length for the reason
given in their row of the test plan.

Times
~~~~~

.. list-table::
   :header-rows: 1

   * - Run
     - Machine
     - Wall time
   * - ``.ci/run`` from a fresh clone of Release 1.1, steps one after
       another
     - Eight otherwise idle cores
     - 121 minutes: about 20 for the set-up, the mutants and the formal
       proofs, 65 for ``make coverage`` (whose last minutes ran one test on
       one core) and 35 for ``make test``
   * - ``.ci/run`` rehearsal of Release 1.1, steps one after another
     - Six cores
     - 2 hours 15 minutes

The side-by-side run was timed from a fresh clone with an empty ``HOME``, on
the eight cores of the developer machine while a few other jobs ran (load
about 10). It took 52 minutes 17 seconds of wall time and 369 minutes of CPU.
The steps overlap, so their times add up to more than the run.

.. list-table::
   :header-rows: 1

   * - Step
     - Wall time
   * - set-up (packages, ``build/venv``, traces)
     - about 2 minutes
   * - ``coverage``
     - 3,088 s (the ``tb_top`` builds took 776 to 816 s, three side by side)
   * - ``test``
     - 2,923 s
   * - ``mutants``
     - 668 s, 57 killed and 2 proved equivalent
   * - ``formal``
     - 400 s, 11 proved
   * - ``lint``
     - 63 s
   * - ``elab``
     - 2 s

The ten longest tests were the storm tests (131 to 160 s under the
simulator, 84 to 161 s in the coverage build), ``top_mp_buckets`` and its
seeds (81 to 99 s), and ``top_pf_fetch_stall_vpc`` (74 s under the simulator,
195 s in the coverage build) with ``top_pf_fetch_stall`` (127 s in the
coverage build). Coverage failed in that run on one top-level cover point
that its build never reached (``PfWithdrawnByFlush``, see *Cover points*),
and every test passed. With that point taken out, a second fresh-clone run
passed every step in 50 minutes 43 seconds (coverage 2,984 s, test 2,799 s,
mutants 583 s, formal 279 s, lint 60 s, elab 2 s), with 183 tests passed and
the two known failures under the simulator, 181 passed and the three known
failures of the coverage build, 99.7% of lines and 99.5% of branches.

