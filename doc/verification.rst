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

A lookup is taken as the repeated lookup of a remainder when it follows the
lookup of the block before it by one cycle with the same region, history and
context, that block's first-stage shape was not taken and did not lead to the
remainder, and the second-stage shape of that block (bimodal directions, or
the micro-BTB exit on a hit) ends before a third branch at the new start
offset. The repeated lookup must not update the history or the return stack,
the remainder is formed from its snapshot, and it always writes the
micro-BTB. Without a repeated lookup, a remainder is formed from the snapshot
of the block before it.

Snapshots are kept across repairs, because a block that reaches the FTQ in
the cycle of a repair request is still written and still writes the
micro-BTB. The model writes its micro-BTB only with an FTQ write, so a block
squashed at s3 by a full FTQ writes nothing. A remainder block is always
written.

The return stack has one entry array and two pointers. The front pointer
follows the first stage: every issued lookup applies the action of the
model's own micro-BTB shape, and every ``ras_restore`` of the unit (override,
restart) reloads the pointer and top entry it carries. Blocks that are later
squashed in the pipeline therefore overwrite entries as they do in the unit,
which is the checkpoint limit of the microarchitecture guide. The tail
pointer follows the FTQ writes and the model's own repairs. The checkpoint of
each FTQ write is the tail pointer with the top entry as the block's lookup
saw it, and the model reports a lookup whose front pointer differs from the
tail pointer. The restore values are taken from the unit, and they are
checked later through the checkpoints of the blocks that follow.

At each table write the model finds the committed block that caused it and
applies its own update to its copy of the row. Operations on one row are
kept in commit order. A write must equal the model's row after some prefix
of the pending operations, because the arbiter can merge several operations
into one read-modify-write and can skip an operation that changes nothing.
Operations that the arbiter merged into a write that changed nothing stay on
the model's list. At a context flush, and at the end of the test, the
operations still listed for a row must together leave it unchanged.

A provider's usefulness change belongs to the read-modify-write of its set.
When the model retires the counter update, it takes the way from the row as
that update read it. If the tag is no longer in that row, the usefulness
change is removed from the list and changes nothing, and it never counts in a
later allocation decision. A usefulness write that arrives before the row
write is checked against the model's current row, which is the row as read.

The BTB victim and the way of a tagged-table allocation depend on the
usefulness sampled with the set read, and that cycle is not visible at the
ports. The model keeps the last 32 usefulness values of every set, and
accepts a write when the rule gives it for the value the set held at the
hand-over of the oldest listed operation or at any later usefulness write,
or for the value with the listed usefulness changes of older blocks applied.
The last case covers an arbiter that merges an older block's usefulness
change with the allocation into one write and chooses the victim after that
change, as commit order requires.
The table that an allocation uses is still chosen at hand-over from the
usefulness with the listed operations applied, and aging pulses are not
logged, so neither is covered by that tolerance.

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

The test fails when the reasons do not add up to the unit's ``update_drop``
pulses. The same lines give how the entries were decided (right, wrong on a
register, wrong at the distance) with the retirements each took, the cycles
with the list full, and the inserts split into new entries, new merge PCs,
the same merge PC with a new payload, and the same payload, which writes
nothing.

The events ``hint_sent``, ``merge_found``, ``episode_abandoned``,
``update_drop``, ``mp_conf_up`` and ``mp_conf_down`` are counted where the
model finds their occurrences. Each pulse must pay one occurrence that is
owed, and every occurrence must have its pulse by the end of the test. The
pulse latency is not checked.

The invariant that merge-point state is tagged by one live misprediction is
checked twice. The model reports a start beat that names an FTQ entry that is
not live or holds no mispredicted branch at the beat's offset. The bound
checker holds the assertion ``a_insert_one_episode``: every insert names the
branch of the episode that was live in the cycle of its merge, three cycles
earlier, and one episode inserts at most once.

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

Each valid bit counts one refused operation. Every ``train_drop`` event pulse
must match a refusal in the same or an earlier cycle, oldest first, and the
pulses for the refusals of one cycle must come in consecutive cycles. The
specification fixes no pulse latency, so that is not checked. At the end of
the test every refusal must have had its pulse. The ``drop`` group reports a
refusal that names no recent block or a queue in which the block has no
listed operation, a pulse with nothing refused, a gap in the pulses of one
cycle and refusals left without a pulse.

A refusal can be shown in a cycle after the hand-over of its block, and the
model chooses an allocation table at hand-over. A block handed over between
the two has then chosen its table with the refused usefulness change still counted.
The model does not redo that choice, so a refusal followed by an allocation
on the same set can be reported as an allocation mismatch that is not a
fault of the unit.

Checks
~~~~~~

Each group can be switched off with ``+model_off_<name>`` and on with
``+model_on_<name>``. The checker prints the enabled and disabled groups at
the start of every run. It counts every mismatch and prints the first 50
with ``$display``, and it never stops the simulation, so the run always
reaches the testbench's ``PASS`` or ``FAIL`` line under both simulators.

.. list-table::
   :header-rows: 1

   * - Group
     - Compares
   * - ``enq``
     - Every FTQ write: start PC, context, end offset, straddle, exit, target,
       the three records and the TAGE metadata of each conditional slot,
       and the return-stack checkpoint.
   * - ``hist``
     - The history checkpoint of every FTQ write against the model's queue,
       and the checkpoint of every committed block against the footprints of
       the committed path. After a restart this is the committed path plus
       the corrected exit.
   * - ``fetch``
     - Every fetch-target transfer against the model's FTQ entry, in FTQ
       order. A transfer up to two cycles after a repair of the same entry
       may still carry the old shape.
   * - ``ubtb``
     - The history and return-stack update at lookup issue against the
       model's micro-BTB prediction, with the link address of a push.
   * - ``restart``
     - Every restart (PC, context, checkpoint, exit, return-stack action)
       against the model's repair of the winning request, within three
       cycles of the request.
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
       operations, and the ``train_drop`` event pulses against the refusals.
   * - ``vpc``
     - The walk's metadata of every FTQ write and committed block, the
       ``vpc_walk`` pulses against the walks that reached the FTQ and the
       ``vpc_new_target`` pulses against the new targets. The walk's target
       and the training walk's writes are compared by ``enq``, ``hist``,
       ``btb``, ``bim`` and ``tag``. Also no training write in a bank that
       a walk reads in the same cycle.
   * - ``conf``, ``merge``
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
     - Start beats that name no live mispredicted branch, and the
       ``a_insert_one_episode`` assertion.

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
one walk in flight that later walks wait behind. The decision is written as
ordinary operations on the virtual rows, so the table-write groups compare
every BTB, usefulness, bimodal and tagged write bit for bit.

.. list-table::
   :header-rows: 1

   * - Case
     - Operations
   * - Correct prediction from slot *k* (slot 0 when no slot won)
     - +1 on the usefulness of slot *k*'s BTB way if that entry still holds
       the target, then direction training of slots 0 to *k*
   * - Mispredict, target in slot *j*
     - The same for slot *j* (lowest slot when several hold the target)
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
trained conditional for aging, after the block's own conditionals.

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

The latency and same-cycle figures of the VPC tests come from this model:
the decision cycle of a walk is the cycle of its FTQ write counted from its
lookup cycle as 1, kept per winning slot and for a micro-BTB hit and miss.
The summary also counts the slot reads that came later than the guide's
schedule (slots 0 and 1 with the lookup, slot *k* *k*/2 cycles later).

Prediction goes on behind a walk, and the model needs nothing extra for it,
because it takes each FTQ write from the lookup that matches its own next
PC and history. The blocks looked up behind a walk that overrides never
match and are dropped with the older lookups. The model checks the decision
cycle of every walk that wins against the guide's schedule from the walk's
own start, which is the cycle of its first pair read after the lookup
cycle. Slot *k* must be decided ceil((*k*\ +1)/2) cycles after the start
when slot 1 was read beside the lookup in the cycle before it, and
1 + ceil(*k*/2) cycles after it otherwise, which includes a walk that waited
for an older walk and read slot 1 again. A later decision is a ``vpc``
mismatch. Walks past ceil(*k*/2)+2 from their lookup are counted by cause: a
wait for an older walk, an older walk's read in the lookup cycle, a training
steal on the pair, a micro-BTB entry with another exit, or none of these.

Self-test
~~~~~~~~~

``tb_model`` drives ``mbp_top`` through its ports with a small program of
32-bit instructions: reset, a few sequential blocks, a loop of two direct
jumps that the unit learns from predecode corrections, a conditional that
mispredicts on the last trip, and a back-end redirect in mid-block. It ends
with ``PASS`` when the model reports no error and the last trips of the loop
needed no repair other than the exit. Run it with ``make test
SELECT=model_selftest``.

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
       halfword when ``straddle`` is set.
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
first clear, the monitor gives it the window of the next clear, provided no
other request arrived before that clear. The monitor takes the cycle of a
clear from the ``context_flush`` pulse and the cycle of a displaced lookup
from the ``lookup_replay`` pulse. Both outputs are registered, so each event
is dated one cycle before its pulse. The test summary prints how many
restarts waited for a free FTQ entry, the longest wait, and how many came
after a second clear.

The unit testbenches in ``dv/unit`` were written by the designers of their
units from the same specification. They are not independent of the RTL, and
the top-level tests and the reference model are the sign-off checks.

Test plan
---------

Tests are registered in ``dv/tests.mk`` and ``dv/tb/tests.mk`` and run with
fixed seeds by ``make test``. Every ``top_vpc_*`` test and the two
interpreter traces also run on a second fixed seed, registered with the
suffix ``_seed2``.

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
       that the walk forces, or an override more than its decision cycle
       minus one plus repeats, and prints how many walks also exceed the
       guide, which adds the cycles a confirming walk decides after cycle 3.
   * - ``top_dr01_mid_redirect``
     - Redirect in mid-block after a retired not-taken slot 0
   * - ``top_dr02_same_cycle``
     - Same-cycle mispredicts in one entry in both lane orders, late resolves
       beyond the exit
   * - ``top_dr03_reset``, ``top_dr03_random_start``
     - Reset alone, reset in mid-traffic, a request on every port in the
       first cycle after reset, random initial state
   * - ``top_dr04_fence``
     - FENCE.I with training in flight, no hit for any block of the old code
   * - ``top_dr07_ras_limit``, ``top_coroutine``
     - The pointer-and-top limit of the return stack, coroutine returns
   * - ``top_dr08_two_instances``
     - Two in-flight instances of one branch one step from saturation
   * - ``top_after_commit``
     - Redirect right after a block committed
   * - ``top_straddle``, ``top_three_branches``
     - Taken 32-bit branch at offset 30, three branches to train in one block
   * - ``top_patch``
     - Code rewritten after the BTB learned it (false hits and wrong targets)
   * - ``top_random_1`` to ``top_random_3``
     - Random programs with backpressure, redirects, flushes, context changes
       and resets under traffic
   * - ``top_trace_*``
     - The five RISC-V programs, with the training drop rate (below 1% needed
       on the threaded-code interpreter, DR-13)
   * - ``top_vpc_latency``
     - Eight handlers behind one dispatch branch in a fixed cycle, first with
       the micro-BTB on and then off. The test prints the worst decision
       cycle of each winning slot with and without a micro-BTB entry and
       fails above ceil(*k*/2)+2 or when a slot never won. It runs on seeds
       1 to 4 (``_seed2`` to ``_seed4``) with heavy training: a conditional
       that goes its rare way at random in every handler, and
       ``TRAIN.STARVE`` at 1. Every VPC test also prints the walks decided
       past that bound, by the causes that the model names.
   * - ``top_vpc_walk_flush``
     - A table clear, a back-end restart, a restart with a flush and a
       ``CTRL.FLUSH`` hold placed in every cycle of a dispatch walk, counted
       from the walk's lookup as cycle 1, by sweeping the delay from the
       lookup of the block before it. For the clear, retirement stops until
       training is idle and a redirect empties the FTQ, so the flush clears
       at once while walks go on. The dispatch branch alternates between the
       targets in slots 7 and 6, so every walk reads all its pairs. The test
       checks that no block of an aborted walk reaches the FTQ before its
       block is looked up again, prints the events by walk cycle, and fails
       when a cycle before the walk's decision was not reached by each event
       or no table clear came while ``vpc_active`` was set. A hold in the
       lookup cycle stops the lookup, so holds are required from cycle 2 and
       clears, which follow their hold, from cycle 3.
   * - ``top_vpc_queue``
     - Threaded code, whose handlers each return through an indirect jump,
       so a second indirect exit reaches s2 during a walk. A queued walk
       must start in the cycle after the older walk decides, read slots 1
       and 2 first and decide slot *k* 1 + ceil(*k*/2) cycles after its
       start, and no lookup may be issued behind it before the older walk
       decides. Retirement then pauses now and then, and a walk that decides
       while the FTQ is full must be looked up again before its block is
       written. The test prints the queued walks that miss ceil(*k*/2)+2
       counted from their own lookup.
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
   * - ``top_vpc_random``
     - Random programs with a quarter of the instructions indirect jumps and
       calls of three to eight targets, backpressure, redirects, flushes,
       context changes and resets
   * - ``top_vpc_trace_*``
     - The switch-dispatch and threaded-code interpreters with the ``vpc``
       group on, with VPC on and off (``_off``), printing fetch blocks and
       instructions per cycle, indirect mispredicts per thousand
       instructions and, where the design has them, the ``ftq_refuse`` and
       ``ftq_refuse_train`` counts, which are held to the pulses seen. The
       model keeps no FTQ event counts. The threaded-code run with VPC on
       also needs training drops below 1%.
     - The five RISC-V programs, with the training drop rate, merges found,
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
     - The same on the overlapping branches of the earlier stimulus, one
       every eight instructions, each taken once in 14 visits, which loads
       the update list at the cost of more retire gaps
   * - ``top_mp_*_seed2``
     - The seven merge-point tests above on seed 2
   * - ``top_vpc_trace_*_off``
     - The switch-dispatch and threaded-code interpreters with VPC off. With
       ``top_trace_switch_interp`` and ``top_trace_threaded_interp`` (VPC on)
       they give indirect mispredicts per thousand instructions, which every
       trace run prints.
   * - ``model_selftest``
     - The reference model through a short directed sequence
   * - ``*_unit``
     - Unit testbenches of the FTQ, fetch generator, history, return stack,
       TAGE, training arbiter, control unit and merge-point table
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
       cycle (two seeds)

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

Each merge-point test requires a least count of its case, taken from the
model or the back end, and prints it. The counts are coverage floors, not
targets. Every merge-point test also runs on seed 2 (``*_seed2``).

``top_mp_throughput`` first fills the merge-point table from long wrong paths.
It then runs 240,000 instructions of a loop of 36 forward branches in
compressed code, one every four instructions, each reaching 84 to 99
instructions ahead, followed by 130 plain instructions. Every pass through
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
because a block holds at most two branches. The margins are thin: 120 filler
instructions cut the longest run below 1,000 and 150 cut the cycles with
both below 5,000.

With ``rotation=0`` the test runs the earlier stimulus of overlapping
branches instead, and the ``spacing``, ``taken_percent``, ``period``,
``rob_limit``, ``resolve_window``, ``reach``, ``filler`` and
``branch_latency`` plusargs change the program and the back end of the
sustained phase.

Formal proofs
-------------

``make formal`` proves properties of four units with SymbiYosys. Each proof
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
jobs shared, so they vary from run to run.

.. list-table::
   :header-rows: 1

   * - Proof
     - Unit, size
     - Kind
     - Result
     - Time
   * - ``ras``
     - ``mbp_ras``, full size (32 entries)
     - k-induction, depth 4
     - proved
     - 43 s
   * - ``wpb``
     - ``mbp_wpb``, full size, tag array cut
     - k-induction, depth 4
     - proved
     - 2 s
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
     - ``mbp_train_queue``, 4 entries, 4 banks of 4 rows
     - bounded, 8 cycles
     - no counterexample
     - 8 s
   * - ``train_queue_progress_quiet``
     - ``mbp_train_queue``, 4 entries, 4 banks of 4 rows
     - bounded, 12 cycles
     - no counterexample
     - 11 s
   * - ``train_queue_progress``
     - ``mbp_train_queue``, 4 entries, 4 banks of 4 rows
     - bounded, 10 cycles
     - fails (known issue)
     - 11 s

Return stack
~~~~~~~~~~~~

The harness works out each cycle's action from the ports, restore first,
and follows one pushed address, chosen by a free input, until its entry is
written again.

.. list-table::
   :header-rows: 1

   * - Property
     - Statement
   * - ``PointerStep_A``
     - The top pointer moves by the action from the restored or current
       pointer, modulo 32: up one on a push, down one on a pop.
   * - ``TopEntry_A``
     - After a push or a pop-then-push the top entry is the pushed address,
       after a restore without an action it is the restored top, and with no
       action it is unchanged.
   * - ``FlushClears_A``
     - A context flush clears the pointer and the top entry.
   * - ``LastInFirstOut_A``
     - Whenever the pointer is back at the entry of the followed push, the
       top entry is the pushed address, unless the entry was written since.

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
   * - ``InsertPerMerge_A``
     - The insert is valid exactly two cycles after a merge that no flush
       dropped in either cycle, so no merge is lost or sent twice.

Update list
~~~~~~~~~~~

The harness assumes the producer's port rules (valid ports from port 0 on,
lanes rising, distance at most 100), and that the valid ports of one cycle
name different table places (set, way and generation). The list never reads
the place, and the assumption only lets each new entry name its port. The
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
     - An entry leaves only with its outcome or with a flush, so it is freed
       exactly once.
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
(four entries) with two row address bits. The row is one marker bit per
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
     - The watched operation is applied at most once, and never after it was
       dropped.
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

The queue's own entry rules (``QueueTwoTails``, ``QueueBrokenChain``,
``QueueHeldIdle``, the apply-stage state) are repeated in the harness, with
rules on chains, entry ages and the watched row, and are checked with the
rest. k-induction at a depth of six still stops on the watched-row rules, so
the safety proof is bounded at eight cycles.

``train_queue_progress_quiet`` adds that no operation arrives after the
watched one, and holds both bounds at six cycles. ``train_queue_progress``
lets operations arrive and fails with a bound of four cycles: a new operation
that follows the tail of another row forwards in the cycle it arrives and
takes the single read and forward slot, ahead of the oldest waiting read.
Each forward frees the operation it follows, so the pattern can repeat in
every cycle and the read can wait without limit. A run by hand with a bound
of eight cycles and a depth of 14 cycles failed the same way. That last step is reasoned
from the counterexample and is not itself proved. The starvation counter
does not count these cycles, because it counts only cycles lost to the
lookup and the prediction walk.

Each proof was also run by hand against one deliberate test bug, applied to
a copy of ``rtl/``, to see that it can fail:

.. list-table::
   :header-rows: 1

   * - Proof
     - Deliberate bug
     - Outcome
   * - ``ras``
     - A pop leaves the pointer where it was
     - counterexample in 3 cycles (``PointerStep_A``)
   * - ``wpb``
     - The capture limit compares with ``<=`` instead of ``<``
     - undecided (``CountInWindow_A``), which fails the target
   * - ``ulist_safety``
     - Entry 0 is never freed after its outcome
     - undecided (``OutcomeFreesLive_A``), which fails the target
   * - ``train_queue_safety``
     - A clean apply frees the entry even when the result is dirty
     - counterexample in 4 cycles (``AppliedCarrier_A``)

Simulation counterparts
~~~~~~~~~~~~~~~~~~~~~~~

The same properties are written as concurrent assertions with ``|=>`` and
``$past`` in ``dv/checks``, one checker module per unit, and bound into the
units. The return stack checker keeps a copy of all 32 entries instead of
following one push, and the training queue checker compares the number of
accepted operations less the number applied with the entries waiting for
their apply, because the marker rows exist only in the proof. The tests
``checks_ras_unit``, ``checks_wpb_unit_random``, ``checks_mpt_unit_random``,
``checks_train_unit``, ``checks_top_mp_throughput`` and
``checks_top_trace_sort`` run the existing testbenches with the checkers
bound. The checks of a top-level test cover every instance of the four
units in ``mbp_top``.

Not proved
~~~~~~~~~~

The FTQ pointer order (train, commit, fetch and enqueue pointers in order,
modulo 256, no entry freed twice, no squash past the commit pointer) has no
proof. The depth of ``mbp_ftq`` is the package constant ``FtqDepth``, and at
128 entries the block fields are too large for the proof tools. The FTQ's
own ``PointerOrder_A`` and ``Occupancy_A`` assertions still run in every
simulation.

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

   make -j8 coverage                  # the whole suite, as CI runs it
   make -j3 BUILD_JOBS=1 coverage     # on a machine shared with other work
   make coverage-report               # the report again from the last data

The tests of one testbench share one Verilator build, and ``BUILD_JOBS``
sets the compile jobs of each build (3 by default). The coverage build is
compiled without C++ optimization, because the instrumented top level then
compiles several times faster and its tests are short. With ``SELECT`` the
figures cover only the selected tests, so quote figures from a run of the
whole suite.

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

Three cases of the test plan have no top-level cover point, because the
ports and nets of ``mbp_top`` do not show the set that a lookup or a walk
reads: a training write to the set that the lookup reads in the same cycle,
a usefulness write to a set that a walk reads, and a new target that finds
all eight virtual slots useful. ``MispredictDuringStream`` does not tell an
older mispredict from a younger one.

Results
~~~~~~~

``make -j8 coverage`` on the whole suite gave these totals, with every test
except the nine below leaving data:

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

The run took 15 minutes (876 s) on eight cores of a machine that other jobs
loaded to between 8 and 30 runnable processes.

Mutants
-------

``dv/mutants/mutants.tsv`` holds one-line faults, each a deliberate test bug
applied to a copy of ``rtl/`` and run against the named test (``make
mutants``). A unit's share joins the table when its own tests first pass.
Survivors get a new test, or are proved equal to the original with
``python3 dv/mutants/mutate.py equiv ID`` and listed in
``dv/mutants/equivalent.tsv``.
