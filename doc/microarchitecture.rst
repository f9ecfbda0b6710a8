Maracay-BPU microarchitecture
=============================

This guide gives the rules inside the unit exactly enough to build a
reference model from them. The ports, registers and the outcome of requests
that meet are in the interface guide. Every width, hash and constant named
here is defined once in ``rtl/mbp_pkg.sv``, and the formulas below are the
definitions that the package implements.

Units
-----

.. list-table::
   :header-rows: 1

   * - Unit
     - Modules
     - Contents
   * - Fetch target generator
     - ``mbp_fetch_gen``, ``mbp_ubtb``
     - Three-stage pipeline, next-PC select, 64-entry micro-BTB, overrides
   * - FTQ
     - ``mbp_ftq``
     - 128 entries, pointers, repair, commit, commit reader
   * - Main BTB
     - ``mbp_btb``
     - 4,096 entries in macros, valid and usefulness flops
   * - TAGE
     - ``mbp_tage``
     - Bimodal and eight tagged tables, provider selection, init walk
   * - History manager
     - ``mbp_hist``
     - Global history ring, path history, folded registers
   * - Return stack
     - ``mbp_ras``
     - 32 entries, held writes, rewind and pointer-and-top repair
   * - VPC indirect unit
     - ``mbp_vpc``
     - Virtual-branch walk and training walk
   * - Confidence and cost
     - ``mbp_conf``
     - JRS table, branch latency table, six-bucket decision
   * - Wrong-path buffer
     - ``mbp_wpb``
     - Episode capture and merge detection
   * - Merge-point table and update list
     - ``mbp_mpt``
     - 128-entry table, 8-entry update list, hints
   * - Training arbiter
     - ``mbp_train``
     - Per-RAM read-modify-write queues and bank arbitration
   * - Control and events
     - ``mbp_ctrl``
     - Registers, context flush, counters
   * - Instruction prefetch
     - ``mbp_pf``
     - Copy of the FTQ's lines, scan ahead of fetch, line filter

``mbp_top`` instantiates the units and holds no logic.

Fetch blocks
------------

A fetch block starts at any halfword of a 32-byte region and ends at the
first of these:

1. its first predicted-taken branch,
2. the halfword before a third branch that the BTB knows in the region, after
   two not-taken known branches,
3. the last halfword of the region.

The first two known branches at or after the start offset are slot 0 and
slot 1. A region with two or fewer known branches is never split. A 32-bit
branch at offset 15 that is taken sets ``straddle``, and its block still ends
at offset 15.

When a block ends before a third known branch (rule 2), the rest of the
region is a remainder block that starts at the third branch. If s1 already
holds that block, nothing special happens. When s1 used a not-taken shape for
the block (a micro-BTB miss or a cached fall-through), s2 repeats the block's
own lookup in the same cycle and builds the remainder from the repeated read
in the next cycle, while s1 holds its block and issues one cycle later, so the
FTQ still receives one block per cycle. The repeated lookup carries the
history that s1 sees, which equals the block's own because a not-taken shape
changes nothing. The repeated lookup itself updates neither the history nor
the return stack. When s1 used a taken shape, when training takes the bank or
when prediction is held, the split is an ordinary s2 override to the third
branch instead, and the remainder costs one bubble. Not-taken branches do not
change the history, so the remainder's rows are the same as the first
block's.

Prediction pipeline
-------------------

Next-PC select feeds the first stage (s1). Its priority, highest first:

1. initialization walk (nothing is issued),
2. restart from the FTQ (repair or back-end redirect),
3. context flush replay, which restarts at the oldest block in flight, and at
   the block of a waiting FTQ entry when the flush drops that entry,
4. override by a VPC walk whose block has already been written into the FTQ,
5. s3 replay of a block that meets a full FTQ or ``hold``,
6. s3 override, which includes a walk that decides in its block's s3 cycle,
7. s2 override, which includes the repeat of a block whose walk s1 did not
   announce (see *VPC indirect unit*),
8. s1 micro-BTB prediction,
9. sequential, the base of the next region.

**s1** holds the block's start PC. The micro-BTB returns the block's cached
shape. A return or coroutine exit takes the return-stack top as its target
instead of the cached one. History and return stack are updated at the end of
s1 from this shape, so the next block's s1 already sees them. The lookup is
issued in s1: ``lookup_o`` carries the region, start offset, bank, the history
checkpoint before the block, ASID and privilege, and every table registers
its RAM address at the end of s1. If training has announced that it takes the
block's bank in this cycle, or a VPC walk reads that bank in this cycle, the
lookup is not issued and s1 repeats in the next cycle (``lookup_replay``).

Every table returns its state as of the lookup cycle: a training write,
usefulness change, aging pulse or use-alternate update in that cycle is not
seen by the lookup.

**s2** receives the four BTB ways and the bimodal row. A way hits when it is
valid, its tag equals ``btb_tag_of(region)``, its ASID and privilege equal the
block's, its type is not ``BrVirt`` and its offset is at or after the start
offset. Hits are ordered by offset (ways with the same offset: lowest way),
and the first two become slots 0 and 1. When s1 used a micro-BTB shape, a
conditional slot is taken exactly when that shape's exit is taken at the
slot's offset, because the cached shape already holds the final TAGE outcome
and the bimodal counter would only undo it. When the micro-BTB missed, a
conditional slot is taken when bit 1 of its bimodal counter is set. Every
other type is always taken. The
exit is the first taken slot. Targets are the BTB target for direct types,
the return-stack top for ``BrRet`` and ``BrCoret`` when ``CTRL.RAS_EN`` is
set, and the BTB target for indirect types, except for an indirect exit
that the micro-BTB cached while ``CTRL.VPC_EN`` is set (see *VPC indirect
unit*). If the s2 shape differs from the
one s1 used, s2 overrides: the s1 block is squashed, history and return stack
are restored from the s2 block's checkpoint with the s2 exit applied, and the
next PC comes from s2.

**s3** receives the TAGE prediction for each conditional slot and forms the
final shape with the same exit rule. If it differs from the s2 shape, s3
overrides s2 and s1 in the same way. s3 writes the block, its metadata and
its checkpoint into the FTQ, and requests a micro-BTB write by the rules of
*Micro-BTB*. A block that s3 writes into the FTQ in the cycle of a repair
request also requests its micro-BTB write, even though the repair squashes
its entry in the next cycle. From that cycle up to the restart the
FTQ takes no block. While the FTQ is full, s1 issues no lookup. A
block that reaches s3 while the FTQ is full is squashed and predicted again
from its own start PC and checkpoint, because the TAGE result at s3 is valid
for one cycle only.

A taken branch therefore costs no bubble on a micro-BTB hit, one on a main-BTB
hit and two on a TAGE override. A VPC walk runs behind prediction: s1 goes on
with the target that the micro-BTB or the BTB gave the indirect exit, the
walked block is written into the FTQ with that target, and the walk
overrides only when its own target differs from it, as described under *VPC
indirect unit*. ``hold`` from the control unit and the initialization
walk stop s1 from issuing.

Two shapes are equal when end offset, straddle, exit kind, exit branch,
exit offset, exit type, exit RVC bit and target are all equal.

Micro-BTB
---------

The micro-BTB holds 64 entries in flops, fully associative, tagged by the full
start PC. An entry holds a block shape and a walk bit. The walk bit is set when
the block's first two BTB slots, as s2 found them, start a VPC walk: slot 0 is
a ``BrInd`` or ``BrICall``, or slot 0 is a ``BrCond`` and slot 1 a ``BrInd``
or ``BrICall``. It is written from the slots alone, whatever ``CTRL.VPC_EN``
holds. An s1 lookup returns the shape and the walk bit of the hitting entry.

s3 requests a write for a block when it writes the block into the FTQ and
one of these holds:

- s1 missed in the micro-BTB, which includes a remainder block built by s2,
  because it was never looked up,
- the final shape differs from the one s1 used,
- the walk bit of the final block differs from the one s1 read.

An overriding VPC walk requests a write in its decision cycle, with the walked
block's shape, the walk target and a set walk bit (see *VPC indirect unit*).
A block squashed at s3 because the FTQ is full requests nothing.
``CTRL.UBTB_EN`` is read in the request cycle, and with the bit clear nothing
is requested and s1 predicts a sequential block.

A request is held in a write register (valid, start PC, shape and walk bit)
and applied in the next cycle, the apply cycle. In the apply cycle the
micro-BTB compares the held start PC with every valid tag: a hitting entry is
overwritten in place, otherwise the lowest invalid entry is taken, otherwise
the entry named by a 6-bit round-robin pointer, which then advances. The
entry holds the new contents from the cycle after the apply cycle. An s1
lookup in the apply cycle whose start PC equals the held one takes the held
shape and walk bit. Every other lookup in the apply cycle sees the table
before the write, so a lookup of the start PC whose entry the write replaces
through the pointer still hits that entry in the apply cycle, and misses from
the next cycle on. A write requested in cycle *w* is therefore seen by every
s1 lookup of its start PC from cycle *w* + 1 on, and a lookup in cycle *w*
sees the micro-BTB as it was before.

At most one write is requested per cycle, because an overriding walk squashes
the block in s3 in its decision cycle, so one register is enough. The search
is made in the apply cycle, after the write of the cycle before has landed,
so two requests in consecutive cycles for one start PC find the same entry
and never take two. The table that a search sees holds every request made
before the request cycle, so entry choice and pointer are those of a search
made in the request cycle.

A context flush clears every valid bit in its clear cycle. No write is
requested in the clear cycle, because it squashes s3 and ends every walk. A
write whose apply cycle is the clear cycle is dropped, but a pointer advance
that its search makes is kept. The clear does not move the pointer, so the
pointer after a flush is the one that applying every request made before the
clear cycle gives.

Main BTB
--------

The BTB holds 4,096 entries as four banks of 256 sets of four ways. For a
region *r* (``region_t``):

.. list-table::
   :header-rows: 1

   * - Item
     - Definition
   * - Bank
     - ``r[1:0] ^ r[3:2] ^ r[5:4] ^ {1'b0, vparity}``, where ``vparity`` is 0
       for ordinary lookups and the virtual-slot parity for VPC
   * - Set
     - ``r[9:2]``
   * - Tag (20 bits)
     - ``r[29:10] ^ {7'b0, r[42:30]}``

An entry holds tag, ASID (16 bits), privilege (2 bits), offset, type, RVC bit
and target (47 bits), 93 bits in all. Valid bits and 2-bit usefulness
counters are flops, so a context flush clears the valid bits in one cycle.
These flops take every write and flush one cycle late. A lookup or walk read
samples them in two steps, because a walk's set is known only late in the
read cycle. The read cycle registers the 16 rows that the low four set bits
select, together with the write or flush still held in the delay registers,
and the cycle after picks one of them by the high four set bits. A training
read, whose address also comes late, reads them through a registered address
in the cycle after the read, when they hold every change of the read cycle.
Every reader therefore sees the state of its read cycle, as the macro does.
The sampled bits of a lookup or walk response hold until the next lookup or
walk read of the bank, and those of a training read are valid in the cycle
after the read only.

The BTB takes the raw macro words from its RAM wrappers and keeps the last
word read from each bank itself. Each reader (the lookup, the two walk lanes
and training) chooses among the four macro words and the four held words in
one AND-OR level, with one-hot selects that are registered a cycle ahead. The
lookup's selects are copied for every 32-bit slice of the word and those of
training for every two slices. The lookup's valid and usefulness bits are
picked in the same way, with the bank folded into the selects.
The macros have no write mask, so every write is a read-modify-write of the
whole set.

The same bank function serves the bimodal and tagged tables, so one lookup
uses one bank of every table. Sequential blocks walk through all four banks,
and a loop whose blocks all have PC bit 5 clear still spreads over them.

History
-------

The global history records taken branches only. A taken exit with branch PC
*b* and target *t* (both ``pc_t``) appends a 2-bit footprint::

  fp = b[1:0] ^ b[3:2] ^ b[5:4] ^ t[2:1] ^ t[4:3]

``fp[1]`` is appended first and ``fp[0]`` second, so after the exit the newest
history bit ``h[0]`` is ``fp[0]`` and ``h[1]`` is ``fp[1]``. The 16-bit path
history shifts left by one and takes ``b[1]`` at bit 0. A not-taken exit
changes neither.

The history is kept in a 1,024-bit ring with a write pointer. An appended bit
is written at the pointer, which then advances. At most 131 taken exits are
speculative, so at most 902 bits are live and the oldest 640 are never
overwritten while needed.

Each tagged table *t* has a history length *L* (5, 10, 20, 40, 80, 160, 320,
640) and a tag width *T* (8, 9, 9, 10, 10, 11, 11, 12). It keeps three folded
registers, of widths 7, *T* and *T* - 1. A folded register of length *L* and
width *W* is defined as::

  F = XOR over i < L of  h[i] << (i mod W)

When a bit *x* is appended, the register changes to
``rotl(F, 1) ^ x ^ (h[L-1] << (L mod W))``, where ``h[L-1]`` is taken before
the append and leaves the window.

A history checkpoint (``hist_ckpt_t``) holds the ring pointer, path history
and the 24 folded registers. Unused upper bits of the packed tag folds are
zero. A restore loads a checkpoint and applies the given exit in the same
cycle. Because the ring bits behind the pointer are never overwritten by
younger blocks before the pointer returns, the restored history equals the
committed path's.

After every repair, the history equals the footprint sequence of the taken
branches on the committed path up to and including the repaired branch.

TAGE
----

Bimodal table
~~~~~~~~~~~~~

8,192 2-bit counters as four banks of 128 rows of 16 counters, one counter per
halfword of a region. Row ``r[8:2]`` in the region's bank. A counter predicts
taken when bit 1 is set.

Tagged tables
~~~~~~~~~~~~~

Eight tables of 1,024 entries as four banks of 128 sets of two ways. An entry
holds a tag of *T* bits and a 3-bit counter, which predicts taken at 4 or
above. Each entry has a 2-bit usefulness counter in flops. For table *t*,
region *r*, history checkpoint *H* and branch offset *o*::

  set = r[8:2] ^ r[15:9] ^ r[22:16] ^ H.fold_idx[t] ^ P(t)
  tag = (r[21:10] ^ H.fold_tag0[t] ^ (H.fold_tag1[t] << 1) ^ o) mod 2^T

``P(t)`` folds the newest ``min(L, 16)`` path bits onto seven bits, bit *i* at
position *i* mod 7. The bank is the region's bank. The set does not depend on
the offset, so one set read serves both slots.

Prediction
~~~~~~~~~~

For each conditional slot, the provider is the longest-history table with a
tag hit in either way (way 0 first), and the alternate is the next longest
hit, or the bimodal table. The provider prediction is weak and new
(``weak_new``) when the provider is tagged, its counter is 3 or 4 and its
usefulness is 0. The final direction is the alternate's when ``weak_new`` is
set and the 4-bit use-alternate counter is 8 or more, and the provider's
otherwise. With ``CTRL.TAGE_EN`` clear, the bimodal table is the provider for
every slot. The selection is made at s2 from the tag compares and registered,
so the s3 decision starts from flops. The usefulness of the set's two ways and
bit 3 of the use-alternate counter are sampled in the lookup cycle, before the
writes of that cycle, and carried to s2 with the RAM read. A usefulness
change, aging pulse or use-alternate update in the lookup cycle therefore
reaches the next lookup only.

The usefulness flops take every write and aging pulse one cycle late, from
registers that hold the change. A lookup samples them with the held change
applied, and so does the training read port in the cycle after its read, so
both see the values that they would see if the flops took the change at once.
A walk read registers its set and samples the flops in its data cycle, when
they hold the row as of its read cycle (*VPC indirect unit*, *Reads and
timing*).

Update
~~~~~~

Every conditional branch of a committed block trains once, with the outcome
*T* and the provider, alternate and predictions recorded in the FTQ
metadata:

1. A tagged provider's counter moves one step toward *T* (saturating at 0 and
   7). The branch's bimodal counter also moves one step toward *T*
   (saturating at 0 and 3), whichever component provided the prediction.
   s2 predicts from the bimodal counter, so a branch that a tagged table
   predicts the same way every time must also leave its bimodal counter on
   that side to avoid an s3 override on every main-BTB hit. Every virtual
   slot that VPC training trains, the branch's own first slot among them,
   steps only its provider's counter, because no conditional branch retired
   for it.
2. If the provider was ``weak_new`` and the provider and alternate
   predictions differ, the use-alternate counter moves one step toward the
   alternate being right (+1 when the alternate prediction equals *T*, -1
   otherwise, saturating at 0 and 15). It resets to 8.
3. If the provider and alternate predictions differ, the provider's
   usefulness rises by one when the provider was right and falls by one when
   it was wrong (saturating at 0 and 3).
4. If the final direction was wrong and the provider is below table 8, one
   entry is allocated in the shortest table above the provider whose indexed
   set has a way with usefulness 0 (the lowest such way). The new entry gets
   the branch's tag, counter 4 when *T* is taken and 3 otherwise, and
   usefulness 0. When a way of that set already holds the branch's tag in
   the row as training reads it, the entry is written into that way (the
   lowest one) with the same values instead, and no victim is replaced. If no
   such table exists, the usefulness of both ways of the indexed set in every
   table above the provider falls by one.
5. An 18-bit counter counts trained conditional branches. Each time it wraps,
   one usefulness bit plane of every table is cleared, the high plane first
   and the low plane the next time.

The tag check of step 4 keeps every tag that training writes in at most one
way of a set, also when two in-flight instances of one branch both mispredict
and allocate in one set. Tagged entries have no valid bit, so the zero tag
that the initialization walk leaves in both ways counts as held. Until one of
the ways is replaced, a set holds tag 0 twice, and an allocation of tag 0
goes to way 0 and leaves way 1 holding it too. A check of tag uniqueness must
therefore exclude tag 0 in sets that still hold the walk's value.

A bimodal provider has the bimodal table as its alternate too, with the same
prediction. Record 2 of an FTQ entry has no TAGE metadata, because no lookup
predicted it. It trains as a branch whose provider and alternate are the
bimodal table and whose final prediction was not taken, so a taken record 2
allocates from tagged table 1 upward. A slot that was not conditional when
it was predicted also has zero TAGE metadata. If a correction makes it
conditional, it trains with the bimodal table as provider and alternate, and
its final prediction is the direction that the block used.

The set and tag used in training come from the block's region and the history
checkpoint stored with the block, so training never reads the live history.
A counter update looks for the entry by tag in the row as read at training
time. If the entry was replaced since the prediction, the update is skipped.

Steps that the prediction already shows to change nothing are left out. With
*T* the outcome:

- s3 records in ``meta.bim_row`` the whole bimodal row that the block's lookup
  read in its read cycle, for every block, whether or not s2 followed its
  counters. The recorded counter of a record is the counter at its offset in
  that row. Every conditional record of a committed block takes its bimodal
  step only when its recorded counter is not saturated toward *T* (not 3
  when *T* is taken, not 0 when it is not), whichever component provided.
  This includes record 2 and a slot that a correction made conditional,
  whose TAGE metadata is zero. For a slot that was conditional when it was
  predicted with the bimodal table as provider, the recorded counter equals
  ``provider_ctr``.
- The provider's step in tagged table *t* is left out when ``provider_ctr`` is
  saturated toward *T* (7 taken, 0 not taken), ``provider_taken`` equals
  ``alt_taken`` (no usefulness change) and the final direction was right (no
  allocation). This applies only to a slot that was conditional when it was
  predicted, because only such a slot carries real TAGE metadata (its
  confidence is not ``ConfNone``).

Every virtual slot of VPC training takes every step as described above.
Allocations, the use-alternate counter and the aging count of step 5 are not
affected, and step 5 still counts every trained conditional branch. This has
a cost. An instance whose prediction saw a saturated counter does not train,
even when another instance has changed the counter since. A created tagged
step still decides its write from the row as read. A committed block's
bimodal steps are applied to its row as it stands after every older
operation on that row (*Training*).

Return stack
------------

The return stack has 32 entries in flops and a 5-bit top pointer. A copy of
the top entry is kept in its own register beside the pointer, so the
checkpoint leaves the unit from flops and not through a read of the stack.

.. list-table::
   :header-rows: 1

   * - Exit type
     - Action
   * - ``BrCall``, ``BrICall``
     - Push: the pointer advances and the entry at the new pointer gets the
       link address (branch PC plus 2 or 4 bytes, by the RVC bit).
   * - ``BrRet``
     - Pop: the target is the top entry and the pointer moves back.
   * - ``BrCoret``
     - Pop then push: the target is the top entry, which is then overwritten
       with the link address. The pointer is unchanged.

A block has at most one return-stack action, its taken exit. A checkpoint is
the top pointer and the top entry before the block, taken in the block's s1
cycle. Overflow wraps and overwrites the oldest entry.

Held writes
~~~~~~~~~~~

Entry writes (a push, and the overwrite of the top by a pop then push) are
held for ``RasHoldCycles`` (5) cycles before they reach the 32 entries. The
held writes sit in a shift register of five slots, newest first, and the
oldest slot is written into the stack as it leaves. A read of an entry sees
the newest held write of that entry, else the entry. The only read is the
entry below the top, which a pop makes the new top, and the top register
always equals the entry at the pointer as seen through the held writes
(assertion ``TopMatchesStack``).

The unit also keeps, for each of the last five cycles, the entry below the
top as it was seen at the start of that cycle. A restore that pops takes the
new top from there instead of reading the stack through the held writes, so
the late restore only picks one of five registers. An FTQ restart that pops
still reads the stack through the held writes.

Repair
~~~~~~

Every restore carries its checkpoint, the restoring block's action and an
age field (``ras_restore_t.age``). A restore that the fetch generator makes
itself is a rewind. Its age *k* counts the cycles from the block's s1 cycle
to the restore cycle.

.. list-table::
   :header-rows: 1

   * - Source
     - Age
   * - s2 override, s2 repeat
     - 1
   * - s3 override, s3 replay
     - 2
   * - Walk override
     - 3 to 5, counted by the fetch generator while the block waits
   * - FTQ restart (``restart_i``, a back-end or FTQ repair)
     - 0

A rewind drops every held write made in its last *k* cycles and then applies
the block's action from its checkpoint. Because those writes never reached
the stack, all 32 entries, the pointer and the top return to their values at
the start of the block's s1 cycle. A push that the unit overrides therefore
costs no live entry, also when it wrote the slot of the oldest of 32 live
entries. A remainder block keeps the checkpoint of its first block, and its
age is counted from the remainder's own lookup, which is correct because
the first block's not-taken shape changed nothing (assertion
``RemainderSameCheckpoint``).

The hold covers the latest rewind. A walk reads its last pair of virtual
slots in the fourth cycle of its block (the s1 cycle is the first) and
decides two cycles later, five cycles after the s1 cycle. Training steals no
bank while a walk is announced, so nothing delays these reads. Should a steal
reach the walk's bank pair anyway, the walk decides later, and the fetch
generator then sends age 0, so the restore falls back to the FTQ restart's
rule below (cover point ``WalkRestoreLate``, assertion
``WalkLateOnlyStolen``). The fetch generator asserts that no restore is older
than ``RasHoldCycles`` (``RasAgeWithinHold``), and the return stack asserts
that every rewind names the checkpoint of its age
(``RewindNamesCheckpoint``). If you add a restore source to the fetch
generator, give it the age of its checkpoint, or 0 when that age can exceed
``RasHoldCycles``.

A restore squashes every block younger than the restoring block, so two
rewinds are either disjoint, or the later one comes from an older block and
its window holds the whole window of the earlier one. The held writes rely on
this. A rewind whose window only partly covers an earlier rewind would find
writes already dropped.

An FTQ restart drops nothing. It restores the pointer and the top, writes the
top entry straight into the stack entry at the restored pointer and cancels
every held write of that entry, and then applies the block's action. A call
and a return on the restarted path therefore predict the restored top again,
also after a context flush has cleared the stack. A context flush clears the
entries, the pointer, the top, the held writes and the history of the entry
below the top.

An FTQ restart does not restore an entry below the top that a wrong path
overwrote after popping down to it. For example, with entries A, B, C
(C on top), a wrong path that returns twice and then calls overwrites B.
After the restart the top is C again, but the next return after C predicts
the wrong-path link address instead of B. This limit is deliberate and holds
for FTQ restarts only, because the back end resolves a branch long after the
wrong path's writes have reached the stack. A rewind repairs B.

FTQ
---

The FTQ has 128 entries and four pointers: enqueue (s3 writes), fetch (the
fetch-target port reads), commit (retirement) and train (the commit reader).
Each pointer carries a wrap bit. The block fields (``ftq_block_t``) and the
per-record resolve information are flops. The metadata (``ftq_meta_t``) and
checkpoints (``ckpt_t``) are in 1R1W RAMs. The metadata holds the bimodal
row that the block's lookup read and the training unit's bimodal write count
of that cycle, each slot's TAGE prediction, confidence and
merge-point decision, and the block's walk metadata (``meta.vpc``).

The depth is the parameter ``Depth`` of ``mbp_ftq``, which defaults to
``FtqDepth``, and every pointer and index width follows from it. At a smaller
depth the FTQ index fields of the ports carry the entry in their low bits with
zeros above, which only the proof build uses. That build holds the FTQ
alone, so no unit that compares squash pointers (the wrong-path buffer, for
one) ever sees a depth other than ``FtqDepth``. The entry at the enqueue pointer
is written whenever s3 offers a block and the queue is not full, whether or
not the block is accepted. The entry is free at that point, and an accepted
block writes it again.

An entry holds three branch records. Records 0 and 1 are the predicted slots
up to the exit. Record 2 holds an exit that a repair added outside both
slots. A record carries offset, type, RVC bit, predicted direction, whether
it hit the BTB and in which way, and a false-hit flag. A false-hit record
stays valid so that training can remove its BTB entry, but it is not a
branch: requests at its offset are treated as requests at an offset without
a record. Each record also has a resolved flag, a mispredict flag and the
resolve latency. A resolve sets the resolved flag and latency, and a
mispredicting resolve also sets the mispredict flag, which later resolves
never clear. A correction sets the mispredict flag and clears the resolved
flag and latency.

A block whose VPC walk has not decided when it leaves s3 is written with a
provisional target and a zero ``meta.vpc``, and its entry waits for the walk.
At most one entry waits at any time. The fetch port does not send the
waiting entry, so the entries behind it wait too. In the walk's decision
cycle the finalise write (``ftq_fin_t``) ends the wait. It writes the walk
target into the entry's block flops and ``meta.vpc`` into a second 1R1W RAM
of ``Depth`` entries, and sets the entry's finalised flop, which every
enqueue into the entry clears. The entry can be sent from the next cycle.
The commit reader takes ``meta.vpc`` from the second RAM when the entry's
finalised flop was set at its read, and from the metadata RAM otherwise.
Only the finalise write writes the second RAM, so it never competes with an
enqueue.

The finalise write has three kinds:

.. list-table::
   :header-rows: 1

   * - Kind
     - When
     - Effect beside ending the wait
   * - Confirm
     - The walk target equals the provisional target.
     - The target and ``meta.vpc`` are written.
   * - Override
     - The walk target differs.
     - The target and ``meta.vpc`` are written, and every entry behind the
       waiting one is removed (the enqueue pointer moves to the entry after
       it).
   * - Drop
     - A context flush arrives during the walk.
     - The waiting entry and every entry behind it are removed, and nothing
       is written.

Every repair squash also removes the waiting entry, because a repair names
an entry that was sent and the waiting entry was not. The wait state is
cleared by every repair squash, finalise write and drop. The FTQ refuses
every enqueue after a repair's request cycle up to and including its restart
cycle, so a block that reaches s3 in the squash cycle is never written and
never starts a wait. A finalise write that arrives while no entry waits, or
in the cycle of a repair squash, is ignored. The fetch generator sends none
in that cycle. The squash output names repair squashes only. The entries that a
finalise write removes were never sent, so no unit that follows the squash
output can hold one of them.

A block commits when a retiring instruction with ``last`` set names it. The
commit reader then reads the block's metadata and checkpoint, one block per
cycle, and hands the committed block to training. The entry is freed when the
training arbiter accepts it, except that the entry holding the last retired
instruction is kept until a younger instruction retires.

The FTQ refuses a block from s3 while it is full, while a repair is open
(after the request cycle up to and including the restart cycle) and during
the initialization walk. Three events count the refused cycles:
``ftq_refuse`` counts all of them, ``ftq_refuse_train`` those in which a
committed block has not yet been accepted by training, and ``ftq_full_train``
those of the second kind in which the queue is also full. Only the last
measures how often training holds prediction back. A block refused during a
repair is younger than the repaired branch and is removed by its restart, so
a faster commit path would not have saved it. Under ``make test`` the switch
interpreter counts 1,062 ``ftq_refuse_train`` and 344 ``ftq_full_train``
cycles of 57,205 (``top_trace_switch_interp``), and the threaded-code
interpreter 120 and 0 of 27,285 (``top_trace_threaded_interp``). With VPC
off, neither trace has an ``ftq_full_train`` cycle (``top_vpc_trace_*_off``).

Repair in detail
~~~~~~~~~~~~~~~~

The winning request of a cycle is registered, its checkpoint is read in the
next cycle, and the restart reaches s1 in the cycle after that. The new shape
of the entry is decided with the winner and written into the entry at the end
of the checkpoint read, together with the resolve information of the lanes
that arrived with the winner. Where the repair and a lane of that cycle write
the same record, the repair's write is kept. It holds the winner's own
latency, and a lane that names the same branch in that cycle carries the
same latency.

A request that arrives in the cycle after the winning request is checked
while that write is pending. Every read of the entry in that cycle takes the
pending write through a bypass: the liveness, end offset and record checks of
the request, the record match that places its latency, and the entry that a
back-end redirect cuts. Its own resolve information is written one cycle
after the repair's write, so a later resolve of the same branch replaces the
latency and keeps the mispredict flag that the repair set. Fetch and the
commit reader are held in the checkpoint read cycle by the restart, and the
commit reader takes a lane's resolve information from the bypass as well.
None of this changes the restart latency. The new shape is:

.. list-table::
   :header-rows: 1

   * - Request
     - Exit
     - End offset
     - Next PC
   * - Resolve, taken
     - ``ExitTaken`` at *o*
     - *o*, or *o* + 1 for a 32-bit branch (offset 15: 15 and ``straddle``)
     - resolved target
   * - Resolve, not taken
     - ``ExitFall`` at *o*
     - as above
     - branch PC plus its length
   * - Missed jump
     - ``ExitTaken`` at *o*
     - as above
     - decoded target
   * - Missed return
     - ``ExitTaken`` at *o*
     - as above
     - top of the block's return-stack checkpoint
   * - False hit
     - ``ExitFall``, no exit branch
     - the halfword before the restart PC (15 when it is in the next region)
     - restart PC
   * - Wrong direct target
     - unchanged
     - unchanged
     - decoded target
   * - Back-end redirect, block not committed
     - ``ExitIntr``
     - offset of the last retired instruction
     - redirect PC

The exit branch's record is the slot with offset *o* when one exists, and
record 2 otherwise. Every repair at an offset with a record writes the
request's type and RVC bit into it, except a false hit, which keeps the
record's type and RVC bit for training to find the BTB entry. A wrong-direct-target correction keeps
the record's BTB hit flag and way, and leaves the end offset and
``straddle`` as they were. Records beyond *o* are invalidated. The history is
restored from the block's checkpoint with the new exit applied (a
fall-through or interrupted exit applies nothing), and the return stack from
its checkpoint with the new exit's action.

Training
--------

The training arbiter accepts one committed block per cycle and turns it into
operations on each RAM. Every valid record that is not a false hit trains
once. A conditional record trains taken when it is the exit record and the
exit kind is ``ExitTaken``, and not taken otherwise.

.. list-table::
   :header-rows: 1

   * - RAM
     - Operations per committed block
   * - Bimodal
     - One write of the block's row when a record of the block trains as a
       conditional branch and its bimodal step is not left out (*TAGE*,
       *Update*). The operation carries its row as it stands, with the
       block's steps applied, which it writes without a read when it gives
       up its read under load.
   * - Tagged table *t*
     - One read-modify-write of the block's set per record whose provider is
       *t* and whose provider step is not left out, or which allocates in *t*.
       Two records on one set merge.
   * - BTB
     - One read-modify-write of the block's set per record that is a false
       hit (invalidate), that did not hit the BTB (allocate), or that is a
       repaired taken exit of a type other than ``BrRet`` and ``BrCoret``
       (update the target).
   * - Usefulness flops
     - Direct writes: tagged usefulness, and +1 for the BTB way of a taken
       exit that hit the BTB and whose mispredict flag is clear.
   * - BTB, bimodal and tagged tables for a VPC exit
     - The operations of VPC training in place of the exit record's BTB
       operation and usefulness increment.

A BTB operation looks for an entry with the same tag, ASID, privilege and
offset in the row as read. If it finds one whose type, RVC bit and target
already match, nothing is written. Otherwise the entry is updated in place,
or a new entry is placed in the lowest invalid way, or else in the way with
the lowest usefulness (lowest way on ties) with usefulness 0. Valid bits and
usefulness are sampled with the set read, so a usefulness change made after
the read never affects the victim. Training registers a BTB usefulness write
and presents it to the BTB in the cycle after it decides it, and the BTB
writes its flops a cycle later still (*Main BTB*). Each reader sees the write
from a cycle of its own:

- A training read sees it from the cycle in which it is presented, because
  training applies the presented write to the usefulness that its read of the
  same set returns.
- A lookup or walk read sees it from the cycle after that, when the BTB
  samples the flops together with the write held in its delay registers.

A usefulness write decided in cycle *d* is therefore seen by a training read
in cycle *d* + 1 and by a lookup in cycle *d* + 2. A training read that shares
the lookup's access shares only the RAM row. The valid bits and usefulness of
each come from its own sample, so in cycle *d* + 1 the training read has the
write and the lookup has not.

Every RAM has an eight-entry training queue.
Operations on the same row merge into one read-modify-write. An operation that has read its row and waits to write
forwards its data to later operations on that row.

A training read of the row
that the lookup reads in the same cycle shares the lookup's access. Otherwise
training reads and writes only in banks the lookup does not use, one read and
one write per table per cycle in different banks. An operation that has
waited ``TRAIN.STARVE`` cycles takes its bank for one cycle, announced one
cycle ahead, and a lookup of that bank in that cycle repeats. Each operation's place against the limit
is decided one cycle ahead, so a new ``TRAIN.STARVE`` value applies from the
second cycle after its access phase, to the counts that the waiting
operations already have.

An operation waits in two ways, and both count toward ``TRAIN.STARVE``. Every
operation counts the cycles in which the lookup or a walk holds its bank. The
oldest operation of a queue that waits for its read or its write, and has
none chosen for the cycle, also counts every cycle in which it is passed
over inside its queue: for a read, when another read is chosen for the cycle
or a forward takes the apply stage, and for a write, when another
operation's write is chosen for the cycle or a read is chosen in its bank. A
choice counts even when the lookup, a walk or the chosen read of the same bank
cancels it. Once the count reaches the limit, that operation goes
ahead of every other choice of its queue while its bank is announced for it
or no walk reads the bank (a write without a RAM part needs no bank). Its
read is chosen for the next cycle even while a forward waits, and a write at
the limit is chosen for the next cycle while no read is chosen in its bank.
While a walk holds its bank, the queue chooses as if no operation were at the
limit, so operations in other banks are not held up by it. No bank is
announced during a walk, so an operation held by a walk waits for the walk
to leave its bank. The lookup does not take the priority away, because a
steal frees a bank that the lookup holds. A read at the limit that the lookup
or a walk cancels is chosen again for the next cycle with the same priority,
so it meets the steal that it announced in the cancelled cycle, unless an
older write at the limit waits in its bank, which then goes first. When
such a read and the oldest waiting operation are both at the limit, the older
of the two reads is chosen and the other waits. A read clears the count, and
a forward hands it to the operation that takes the row over.

Each queue chooses the read and the write of a cycle in the cycle before, so
that the lookup of the cycle itself can only cancel them. Both choices take
the oldest operation in the bank announced for the next cycle, then the oldest
in a bank that no walk uses in the choosing cycle and that the next lookup is
not expected to read, then the oldest of all. For a read, a bank with a write
waiting counts neither as announced nor as free. The next lookup is expected
in ``next_bank``, which the fetch generator forms from its s1 registers and
s2's remainder decision: the bank of the region after the block in s1, or the
bank of that block itself while a remainder lookup holds it. The remainder
decision reads the main BTB's response, so ``next_bank`` is a late signal. In a
choosing cycle without a lookup, the bank on the lookup port is expected
instead. That is the bank of the block in s1 while s1 waits, but after a
squash it can be the bank of the removed block, so the expectation can miss
the next lookup. A miss costs an access, never a wrong result, because
accesses are cancelled by the real lookup. While each block follows in the region after the one
before, which straight-line code and branches to the next region give, a
planned access meets the next lookup only when every operation that can be
chosen waits in that lookup's bank, so a queue with operations in other banks
can read for one in every cycle. An operation that reads and then writes
needs a second bank in the same cycle, so a stream in which every operation
reads and writes is served at less than one per cycle. A lookup that repeats one region, as a
loop inside one region does, is expected in the next region's bank. A read of
another row in the repeated region's bank, or a write there with a RAM part,
can then be chosen and cancelled in every cycle. Each such choice passes over
the oldest operation of its queue when that one waits elsewhere, so it
reaches ``TRAIN.STARVE`` and goes first. A lookup that repeats after a
steal was expected in the next region's bank, so a planned access can meet
it once. A lookup held back from a walk's banks is not issued, and its own
bank is expected. A cycle whose s1 holds no block (after a
flush or a redirect) expects the bank that s1's registers give, as in any
other cycle without a lookup. A read is cancelled when the lookup of its cycle reads another row of
the bank or a walk reads the bank. A write is cancelled when the lookup or a
walk uses its bank and the write has a RAM part, when the read chosen for the
cycle is in the same bank, or when a new operation on the row arrives and
takes the write over. A cancelled operation can be chosen again at once, for
the next cycle. An operation is therefore read at the earliest in the cycle
after it enters its queue. The row in the apply stage can be chosen for the
next cycle's write before its result is known, and the write is cancelled when
the result changes nothing. A forward goes only in a cycle without a chosen
read, and no read is chosen while a forward waits, so the forward goes in the
next cycle, unless an operation at the limit takes it.

The training unit counts the bimodal RAM writes that it issues in a 12-bit
register (the write count) and keeps its last 32 bimodal writes in flops,
each with its bank, row and written row. Both take a write at the end of the
cycle that issues it. The fetch generator samples the count in every cycle,
and the value of its lookup cycle travels with the block's bimodal row
through s2 and s3 into the FTQ metadata (``meta.bim_count``). A lookup reads
the row before any write of its own cycle, and no training write reaches the
lookup's bank in that cycle anyway, so ``meta.bim_row`` holds exactly the
writes numbered below ``meta.bim_count``. s2 and s3 never hold a block, a
repeated block records its repeated lookup and a remainder its own lookup.

A committed block's bimodal operation carries a row of its own, decided in
the cycle in which the generator inserts it. The number of bimodal writes
since the block's lookup is *k* = count - ``meta.bim_count`` (modulo 4,096).
When *k* is 32 or less, the row as it stands is the written row of the
newest of the *k* newest history entries on the operation's bank and row,
or ``meta.bim_row`` when none of them matches. The operation carries that row
with its kept steps applied (*TAGE*, *Update*). When *k* is above 32, the
operation carries no row and always reads, as the bimodal operations of VPC
training do. At most 1,178 bimodal writes can come between a lookup and its
block's insertion: the eight operations queued at the lookup, and one
operation of the block's own and eight of a VPC training walk for each of the
130 older blocks that the FTQ, the VPC training unit and the generator can
hold. The count therefore never wraps in that time. The assertion
``BimCountBound`` checks *k* against that bound at every insertion. The
generator marks the history entries that will hold writes since the lookup
in the cycle in which it accepts the block, from the count and the write of
that cycle, which shifts the history once more. The search in the insertion
cycle then starts from registers.

The operation enters the queue like any other. When an older operation on
its row is in the queue, it links behind it and applies its steps to the row
that it takes over. An operation counts as in the queue until the cycle after
its write, so one whose write goes out in the insertion cycle is taken over
and its write is cancelled. Otherwise the new operation waits for its read,
and its steps are applied to the row as read. Such an operation meets no
write of its row until its own write, because every older operation on the
row wrote before the insertion cycle and every younger one links behind it.
Its carried row therefore stays the row as it stands while it waits.

While the bimodal queue holds four or more operations, no read is chosen for
an operation that carries a row, and each one that waits for its read, links
behind no other and has no read chosen for the cycle gives up its read at
the end of the cycle. A read chosen for the cycle keeps the operation waiting
even when the lookup cancels it, and a new operation gives up in the cycle
after it enters at the earliest. An operation that has given up holds its
carried row and waits for its write, exactly as an operation that has read
and applied, so it forwards to later operations on its row, counts toward
``TRAIN.STARVE`` and always writes. Under full load, where each operation
that reads and writes would need two banks in a cycle, the queue therefore
fills to four entries and then serves most operations with a write alone,
one per cycle while the lookup follows the expected bank. Under light load
every operation reads. Either way every bimodal write holds the row as it
stands with the operation's steps, so the result does not depend on the
queue's load. Only an operation whose block was looked up more than 32
bimodal writes before its insertion still needs a read under load, and it is
refused when the queue is full.

The banks that a VPC prediction walk
reads in a cycle (``vpc_lookup``, lane 0 in its bank and lane 1 in that bank
with bit 0 inverted) take no training read or RAM write in that cycle, even
when the bank was announced as taken. No bank is announced in a cycle in
which ``vpc_active`` is set. *VPC indirect unit* (*Reads and timing*) lists
those cycles. An operation held back by a
walk counts those cycles toward ``TRAIN.STARVE``. A full queue drops the new operation and
counts ``train_drop``. A dropped tagged-table operation drops its usefulness
change too. The counter updates and the allocation of one block in one tagged
table are a single operation, even though the allocation enters the queue
later. The allocation's table and way are chosen from the usefulness sample,
and the apply stage then looks for the tag in the row as read. A way that
already holds the tag takes the allocation in place of the chosen way. When a table's queue refuses the block's counter updates and the
allocation falls to that table, the block allocates nothing, and no other
table is tried. That allocation can belong to another record of the block
than the refused counter update, and it is lost without a ``train_drop`` of
its own, so the count can be lower than the number of training updates that
are lost. An allocation itself is never refused, because it waits for
empty queues. Each refused operation counts one ``train_drop``, and the
refusals of one cycle reach the event counter as one count. The
``mbp_top`` net ``train_drop`` (``train_drop_t``) shows each refusal in the
cycle it happens, with one valid bit per queue (0 the BTB, 1 the bimodal
table, 2 + *t* tagged table *t*) and the FTQ index of the block whose
operation was refused. A block's own records give at most one operation per
queue that can be refused (an allocation goes into an empty queue), and the
operations of a VPC training walk are never refused, so each refusal names
exactly one operation. The net drives nothing and serves the reference model. The prediction-time
metadata decides whether an operation is created (*TAGE*, *Update*). Whether
a created tagged-table or BTB operation writes is decided from the row as
read, so two instances of one branch in flight that both create an operation
both train. A bimodal operation that has given up its read always writes.
The generator registers the metadata with the block and leaves the steps out
when it inserts the block's operations, one cycle after it accepts the
block.

Tagged-table usefulness is read through a registered address. The value
arrives in the cycle after the read, beside the RAM row, and includes every
usefulness write up to and including the read cycle. You can rely on
training never writing or aging a set in the cycle it reads that set, so the
value equals the one at the time of the read. The allocation sample keeps its
address on the port from the block's issue on, which lets it use the value in
the cycle it samples. The sample is taken once the queues of every table above
the provider are empty, so it includes every usefulness change of older blocks
and of the block itself that was not refused. The next block is accepted only
after the allocation is decided, so a younger block's usefulness change never
steers the victim.
Training accepts its first committed block one cycle after the initialization
walk ends.

VPC indirect unit
-----------------

An indirect jump or indirect call (``BrInd``, ``BrICall``) is predicted as up
to eight virtual branches, virtual slots 0 to 7 (slots 1 to 8 in the plan's
numbering). Slot 0 is the branch itself, with its own BTB entry and the TAGE
prediction of the block's lookup at its offset. Slot *k* from 1 on uses the
virtual region ``vpc_region(r, k) = r ^ {k * 37'h0_9e37_79b9, 6'b0}``,
truncated to the region width, at the branch's own offset. The salt leaves
``r[5:0]`` alone, so slot *k* lies in bank ``bank_of(r, k[0])``: even slots
in the block's bank and odd slots in the other bank of the pair (bank ^ 1).
Returns and coroutine exits are never walked. With ``CTRL.VPC_EN`` clear no
walk starts and an indirect exit takes its BTB target. The bit is sampled in
the cycle in which a walk starts. A started walk goes on and decides when the
bit is cleared later, so a waiting entry is always finalised, dropped or
squashed.

Slot decision
~~~~~~~~~~~~~

For slot *k* from 1 on, with virtual region *v*:

- It hits in the BTB when a way of set ``btb_set_of(v)`` in its bank is valid,
  has type ``BrVirt``, tag ``btb_tag_of(v)``, the block's ASID and privilege,
  and the branch's offset. The lowest such way gives the target.
- Its direction is the TAGE prediction of a conditional slot at the branch's
  offset, with region *v*, the block's history checkpoint, the bimodal row
  ``bim_row_of(v)`` and the tagged sets of *v*, all in the slot's bank. The
  direction used is the final one (``taken``), including the alternate.

Slot 0 always hits. The walk's target is that of the first slot, in slot
order, that is predicted taken and hits. When no slot does, the target is
slot 0's BTB target. Later slots never matter, even if they are read.

A walk starts at s2, with ``CTRL.VPC_EN`` set, for a block whose slot 0 is an
indirect jump or call, or whose slot 0 is a conditional branch and slot 1 an
indirect jump or call, when s1 treated the block as one that may walk (see
*Reads and timing*). Such a block that s1 did not treat so starts no walk, and
it is repeated from s1 unless s1 took it as a repeat (see *Pipeline*). The
walk is used only when the final exit at s3 is that indirect branch. When TAGE
makes the conditional slot the exit, the walk is dropped in the block's first
s3 cycle and the block leaves s3 as usual. The target of an indirect exit
therefore depends only on the tables and the history, never on the micro-BTB
or the bimodal direction that s2 used.

When the micro-BTB gave the block a taken indirect exit at the same offset, s2
keeps the target that s1 used instead of the BTB target, because the cached
shape holds the last walk result. Otherwise s2 uses the BTB target.

Reads and timing
~~~~~~~~~~~~~~~~

A walk reads the BTB, bimodal and tagged tables on two lanes, lane 0 for an
even slot in the block's bank and lane 1 for an odd slot in the other bank of
the pair. Counting the cycle in which the block's lookup is issued as cycle 1,
the reads are:

.. list-table::
   :header-rows: 1

   * - Cycle
     - Read
   * - 1
     - Slot 1 on lane 1 beside the block's lookup. Every block that starts a
       walk has made this read.
   * - 2 (walk start at s2)
     - Slots 2 and 3.
   * - 3 and later
     - The next two slots, until slot 7 has been read or the walk ends.

A lane returns the BTB set in the cycle after its read and the TAGE direction
in the cycle after that, as for the lookup, and every table answers with its
state as of the read cycle. The slots read in cycle *c* are decided in cycle
*c* + 2, and slot 0 in the first cycle after the start. The walk decides in
the first cycle whose slots hold a winner, or in the cycle slot 7 is decided. A read issued in or
after that cycle is discarded.

The fields of a read (region, bank, history and slots) come from the walk's
registers while a walk is in progress, from the s2 block when a walk starts,
and from the s1 lookup otherwise. The slot-1 request depends on the
micro-BTB hit and arrives late in the cycle, so it sets only the valid bit of
lane 1. The tagged tables and the bimodal table take the fields in every cycle
and use them only behind the valid bit. A tagged table hashes the set in the
read cycle and registers it with the slot numbers, the region bits of the tag
and the folded history part of the tag. In the data cycle it completes the tag
hash and samples the usefulness row from the registered set, beside the RAM
read. The branch offset of the tag compare arrives late in the data cycle, so
the TAGE unit selects provider and alternate there for each of the 16 offsets
of the region, and the offset chooses the prediction that is registered. The
TAGE direction therefore leaves a register. The offset of a slot-1 read is the
exit offset of the cached shape when the micro-BTB hit gives a taken exit,
and zero otherwise. No table uses it, because the compare takes the offset of
the indirect branch found at s2.

.. list-table::
   :header-rows: 1

   * - Virtual slot
     - Read in cycle
     - Decided in cycle
   * - 0
     - 1 (the lookup)
     - 3
   * - 1
     - 1
     - 3
   * - 2, 3
     - 2
     - 4
   * - 4, 5
     - 3
     - 5
   * - 6, 7
     - 4
     - 6

Slot *k* is therefore decided in cycle ``ceil((k+1)/2) + 2``, which is the
latency bound ceil(k/2)+2 of the requirements with their slots numbered
from 1, counted from the block's lookup as cycle 1. Every walk meets it,
counted from the lookup whose prediction the block uses. For a block repeated
from s1 (see *Pipeline*) that is the repeated lookup. Counted from its first
lookup, the walk of a repeated block decides two cycles past the bound, and
later when the repeated lookup waits in s1 behind a walk or for a steal.

A block in s1 may walk when ``CTRL.VPC_EN`` is set and one of these holds:

- its micro-BTB lookup missed,
- the micro-BTB gave a taken ``BrInd`` or ``BrICall`` exit,
- the micro-BTB hit with the walk bit set, whatever exit the shape gives,
- the block is a repeat for an unannounced walk (see *Pipeline*).

Such a block issues no lookup while the block in s2 starts a walk, or while
a walk is in progress. A walk is in progress from the cycle after its start
up to and including the cycle in which it decides or ends without a
decision. Its lookup is therefore
issued after the older walk's last read, it reads slot 1 beside the lookup,
and its own walk starts in cycle 2. Two such blocks in a row are looked up
with at least the older walk's length between them. A block that may walk
but whose slots start no walk at s2 costs only this hold and the read.

The walk's reads never wait for training. ``vpc_active`` is set in these
cycles, and training takes no bank in the cycle after one of them:

- s1 holds a valid block that may walk, whether or not its lookup is
  issued,
- s2 holds a block that starts a walk,
- a walk is in progress and has slots left to read.

A steal that was announced before the block reached s1 can still take bank
^ 1 in the block's s1 cycle. A lookup that would read slot 1 beside it is
then not issued, and it repeats in the next cycle (``lookup_replay``), which
no steal can take. The cycle of the repeated lookup is the block's cycle 1.
A walk that starts in cycle 2 therefore meets the bound under any training
load.

Pipeline
~~~~~~~~

The walk runs behind prediction. s1 goes on issuing lookups while the walk
reads, except for a block that may start a walk of its own (see *Reads and
timing*), and the blocks behind the walked block follow the target of the s2
shape, which is the micro-BTB's cached target when the micro-BTB gave the
same indirect exit and the BTB target otherwise. A lookup whose bank the walk
reads in the same cycle is not issued and repeats in the next cycle
(``lookup_replay``). A remainder's repeated read in such a bank is not issued
either, and the split becomes an s2 override. The walk never waits for a
lookup.

The walked block reaches s3 in cycle 3 and leaves it in that cycle like any
other block. When the walk decides in cycle 3, the block's shape takes the
walk target. Otherwise it takes the provisional target, which is the target
that s2 gave the walk's branch: the micro-BTB's cached target when the
micro-BTB gave the same indirect exit, and the BTB target otherwise. The
shape is compared with the s2 shape and overrides by the s3 rule, and the
block is written into the FTQ with its metadata, hints and checkpoint. It
requests a micro-BTB write by the usual rule. A block whose walk has not
decided is written as a waiting entry (see *FTQ*), which the fetch port does
not send. The walk goes on alone, and the blocks behind the walked block move
through s2 and s3 into the FTQ behind the waiting entry.

In the decision cycle the walk finalises the waiting entry with its target
and ``meta.vpc``. When the walk target equals the provisional target,
nothing else happens. When it differs, the walk overrides:

- the FTQ entries behind the waiting one are removed, and the blocks in s1,
  s2 and s3 are squashed,
- the history and return stack are restored from the walked block's
  checkpoint with its exit and the walk target applied,
- s1 restarts at the walk target in the next cycle,
- a micro-BTB write is requested with the walked block's shape, the walk
  target and a set walk bit, and lands as every write does (see
  *Micro-BTB*). That shape always differs from the one s1 used, because a
  cached shape with the same exit would have given the provisional target.

The override counts as ``s3_override``. The fetch generator keeps the walked
block's start PC, context, shape and checkpoint from its s3 cycle for it. The
conditional directions, ``meta.tage``, confidence decisions and hints of the
walked block are those of its s3 cycle.

The override rule covers every case in which the exit changes at s3. A
block whose s2 exit was the conditional slot 0 while TAGE makes the indirect
slot 1 the exit at s3 is an s3 override to the provisional target, which is
slot 1's BTB target, and the walk overrides again at its decision when its
target differs. A walk in which no slot wins overrides when slot 0's BTB
target differs from the provisional target.

A walk that confirms the provisional target adds no bubble of its own,
whatever its decision cycle. It still costs the lookup repeats in its pair of
banks, and a younger block that may walk is held in s1 until the walk has
decided, which is cycle 3 to 7 of the older walk. On the interpreter traces
the lookup repeats are most of the cost, and the hold in s1 the rest
(``top_dispatch_bubbles_threaded_interp``,
``top_dispatch_bubbles_switch_interp``). A
block whose conditional slot 0 comes before an indirect slot 1 is held in s1
in the same way when the micro-BTB caches it with the walk bit set, also when
the cached exit is the conditional slot, and its own walk is then ended at s3
when the conditional exit is taken. Such a block is looked up in the cycle
after the older walk's last cycle and reaches s3 two cycles later. The
requirement of no bubble on a micro-BTB hit is therefore not met for any
block that may walk, dispatch blocks and blocks with a conditional branch
before an indirect jump or call alike. An override loses the
blocks looked up behind the walked block, and s1 restarts in the cycle after
the decision.

One walk is in progress at a time, and at most one entry waits. The other
cases are handled as follows.

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - A block whose slots start a walk reaches s2 with ``CTRL.VPC_EN``
       set, s1 did not treat it as a block that may walk, and s1 did not
       take it with the repeat flag (a walk bit written before the BTB
       learned the indirect branch, a remainder block, or ``CTRL.VPC_EN``
       set after the block's s1 cycle)
     - The block is repeated. It starts no walk and does not move to s3, the
       block in s1 is squashed, the history and return stack are restored
       from the block's checkpoint with no exit applied, and s1 takes the
       block's start PC and context in the next cycle with the repeat flag
       set. The repeat is an s2 override in next-PC select and counts as
       ``s2_override``. It also happens while a walk is in progress, and
       it takes the place of the block's s2 override. A block whose slots
       start a walk never splits, so it has no remainder of its own. A
       remainder block that is repeated adds ``s2_override`` to the
       ``remainder`` that its first block counted.

       s1 treats a block with the repeat flag as a block that may walk, so
       with ``CTRL.VPC_EN`` set it waits behind a walk in progress, reads
       slot 1 beside its lookup and starts its walk in cycle 2, counted from
       that lookup. s3 then writes its micro-BTB entry with the walk bit
       set, because the bit differs from the one s1 read. A block that s1
       took with the flag is never repeated again. If ``CTRL.VPC_EN`` was
       clear in that s1 cycle, it starts no walk, and its indirect exit
       keeps the target that s2 gives it. A repeat costs the block two
       cycles.

       The flag is reset to 0. It is set only by a repeat, and it is cleared
       at the end of the cycle in which s1 issues its lookup or any other
       next-PC source loads s1, including a walk override to the block's own
       start PC.

       Every other block whose slots start a walk was held in s1 while a
       walk was in progress, so no block waits in s2 for an older walk, and
       every walk starts in the cycle after its block's lookup.
   * - Repair or back-end redirect in any cycle of a walk
     - The walk ends in the repair's squash cycle, one cycle before the
       restart reaches s1. A decision in
       that cycle sends no finalise write, writes no micro-BTB entry,
       restores nothing and is not counted as ``s3_override``. Its target
       can still reach the s1 PC, and the restart replaces it before any
       lookup. The squash removes the waiting entry. This also holds when a
       second repair is requested in the squash cycle of a first. A walk that decides in
       the cycle of the repair request, before the squash, finalises its
       entry, and an override then restores, redirects and writes the
       micro-BTB, as a block that s3 writes in the request cycle does. The restart replaces
       its next PC in the next cycle. A back-end redirect with a flush kind
       ends the walk in the same way and sends no drop, because its squash
       has already removed the waiting entry.
   * - Context flush while a walk is in progress at the clear cycle
     - The walk ends in the clear cycle with no decision. While its block
       is in s2 or s3, the flush replays the oldest block in flight as for
       any flush. Once the block has left s3, the flush sends a drop in the
       clear cycle, which removes the waiting entry and every entry behind
       it, and prediction restarts at the walked block's start PC with its
       history checkpoint and no exit. The return stack is reset by the
       flush. Nothing of the walk reaches the FTQ or the micro-BTB.
   * - Context flush requested while an entry waits
     - ``hold`` covers the request and the drain, and the walk goes on as
       under ``hold``. A walk that decides during the drain finalises its
       entry, and the flush then has no waiting entry to drop. A flush
       requested in the clear cycle of another starts a second drain and
       clear, and no walk can start between them.
   * - ``hold`` in a cycle in which the walked block is in s2 or s3
     - The walk is aborted. The walked block and every block behind it are
       squashed, and the walked block is predicted again from its start PC
       and checkpoint once prediction resumes.
   * - ``hold`` after the walked block has left s3
     - The walk goes on and finalises its entry. An override sets the s1
       PC, which issues once prediction resumes.
   * - FTQ full in the walked block's s3 cycle
     - The walked block is squashed with every block behind it and
       predicted again from its start PC and checkpoint, as any block that
       reaches s3 while the FTQ is full, and its walk ends. A full FTQ in
       the decision cycle does not matter, because the finalise write takes
       no entry.
   * - The walk's branch is not the final exit at s3
     - The walk ends in the block's s3 cycle, and the block is written as
       usual. The walk is in progress through that cycle. Its read of that
       cycle is issued, takes its pair of banks and is discarded,
       ``vpc_active`` is set by the usual rule, and a block held in s1
       behind the walk issues its lookup in the next cycle at the
       earliest. This is the common end of a walk for a block whose cached
       exit is the conditional slot 0.

The FTQ entry records the walk in ``meta.vpc``:

.. list-table::
   :header-rows: 1

   * - Field
     - Value
   * - ``valid``
     - The exit is the walk's branch.
   * - ``win``
     - A slot was predicted taken and hit.
   * - ``win_slot``
     - The winning slot, 0 when none won.
   * - ``provider[k]``, ``provider_taken[k]``
     - TAGE provider of slot *k* and its direction.
   * - ``btb_hit[k]``
     - Slot *k* hit in the BTB. Slot 0 always hits.

Slots after the winner are zero, and so is the whole field for a block whose
exit is not a walk.

VPC training
~~~~~~~~~~~~

A committed block trains through its virtual slots when ``CTRL.VPC_EN`` is
set at training time, ``meta.vpc.valid`` is set, and its exit record is a
``BrInd`` or ``BrICall`` that trains as the taken exit (``rec_train_of``).
Every other block trains as described under Training. So does an indirect
exit that no prediction walk predicted, for example one that the BTB did not
know: a BTB miss places the real branch and a mispredicted target rewrites
it, exactly as with VPC off. The block's other records train as usual, and
the walk's updates follow them.

For a branch in region *r* at offset *o*, slot *k* uses the virtual region
``vpc_region(r, k)``, the bank ``bank_of(r, k[0])``, the BTB set and tag of
the virtual region, and the offset *o*. The entry of slot 0 is the real
branch's own entry, found by tag, ASID, privilege and offset among entries
whose type is not ``BrVirt``. The entry of slot *k* from 1 to 7 is found the
same way among ``BrVirt`` entries. A slot without an entry has usefulness 0.

The trained slot *w* is chosen as follows:

1. If the exit record's mispredict flag is clear, *w* is ``meta.vpc.win_slot``
   when ``meta.vpc.win`` is set, and 0 otherwise, because slot 0's target
   was then used.
2. If the flag is set, a training walk reads the sets of slots 0 to 7 in
   that order. *w* is the lowest slot whose entry holds the committed
   target (the block's ``target``). The walk decides as soon as that slot
   and every slot before it have been read, and reads of later slots that
   are already queued are not used.
3. If no slot holds it, the target is new, and *w* is the slot with the
   lowest usefulness, ties going to the highest slot. ``vpc_new_target`` is
   counted.

The walk then changes these BTB entries, each as one read-modify-write of its
set in the BTB queue:

.. list-table::
   :header-rows: 1

   * - Case
     - Slot
     - Change
   * - Target known (steps 1 and 2)
     - *w*
     - Usefulness rises by one, saturating at 3, if the entry still holds
       the target. Otherwise nothing changes.
   * - New target
     - *w*
     - The entry gets the target, the branch's RVC bit, its exit type for
       slot 0 or ``BrVirt`` otherwise, and usefulness 1. Without an entry, a
       new one is placed in the lowest invalid way, or else in the way with
       the lowest usefulness (lowest way on ties).
   * - New target, every slot had usefulness 1 or more
     - every slot but *w*
     - Usefulness falls by one if the slot has an entry.

The changes are queued for slot *w* first and then for the other slots in
increasing order. Each finds its entry again in the set as it reads it, so an
entry that has gone since the walk read it is left alone. This holds for a
correct prediction too: when an earlier walk has given slot *w* another
target since the prediction, its usefulness does not rise.

Slots 0 to *w* then train TAGE, in increasing order, one slot at a time,
except that a correct prediction (step 1) skips every slot before *w* whose
``meta.vpc.provider_taken[k]`` is clear. Such a slot was predicted not taken
and was right, so a correct prediction usually trains one slot. A mispredict
trains every slot from 0 to *w*, because moving the slots it passed toward
not taken keeps a branch that changes targets from flipping them. Slot
*k* trains as a conditional branch at offset *o* of the region
``vpc_region(r, k)`` in bank ``bank_of(r, k[0])``, with the block's history
checkpoint. Its outcome is taken for *w* and not taken for every other slot.
Its provider is ``meta.vpc.provider[k]`` (a value above 8 stands for the
bimodal table), and its provider and final predictions are
``meta.vpc.provider_taken[k]``. The FTQ holds no alternate for a virtual
slot, so the alternate is taken to be the provider with the same prediction.
Update steps 1, 4 and 5 therefore apply, and steps 2 and 3 change nothing:
the counter moves toward the outcome, an entry is allocated above a tagged or
bimodal provider whose prediction was wrong, and each slot counts as one
trained conditional for aging. Slots after *w*, and the slots that a correct
prediction skips, are not trained and do not count for aging.

Two slots are handed over in one cycle when the second one, the next slot to
train in increasing order, meets all of these conditions:

- its number differs from the first slot's in the lowest bit, so it lies in
  the other bank of the walk's pair,
- it allocates nothing, because its provider was right or is table 8,
- its provider queue differs from the first slot's and has two free entries,
- the aging count has the room that a passing block needs.

The first slot goes through the operation generator. The counter operation of
the second slot is written into its own queue in the cycle in which the
generator issues the first slot, and both slots count for aging in that
cycle. The two slots share no row, and an allocation of the first slot uses
rows of its own bank only, so every row is still written in the order given
above. The room test keeps the aging count from wrapping between the two.

One block that trains through its virtual slots is trained at a time. Its
reads see every write of earlier blocks and walks, and a later walk waits
until its last operation is queued, so it sees all of its writes. A correct
prediction reads only the set of slot *w*, for its read-modify-write. While a
walk is in progress, the commit reader accepts a later block only when all of
these hold:

- its exit is not walked,
- its BTB set differs from the set of every slot whose set the walk reads or
  writes (all eight slots for a mispredict, slot *w* for a correct
  prediction), or lies in another bank,
- the walk is not handing its slots to the operation generator,
- it has no record that trains as a conditional branch, or its bank is not
  in the walk's pair (``bank_of(r', 0) ^ bank_of(r, 0)`` is 2 or 3 for the
  block's region *r'*) and the aging count is at least 16 short of its wrap
  with no aging pulse waiting.

The bank and aging tests apply in both phases in which a block can pass, also
after the walk has handed all of its slots to the operation generator,
because the slots' operations can still wait in their queues then. Such a
block trains at once, ahead of the walk's remaining operations. It shares no
row with the walk, because every TAGE row lies in the bank of its region and
the walk's slots use only the two banks of its pair. A block that trains
conditionals before the slots are counted cannot move the wrap of the aging
count across the slots, because the margin of 16 holds the block in the
generator, the passing block and the eight slots. So every row is still
written in commit order and aging falls where it would fall without it.
Every other block waits until the walk's last operation is queued.

A walk's operations are never refused. Each waits until its queue has two
free entries, which leaves one for a block that passes the walk. A walk
reads nine BTB sets, or sixteen when all eight slots are useful, so its BTB
operations do not fit in the eight-entry BTB queue at once, and the later
ones enter as the earlier ones write.

A branch that moves to a new target keeps mispredicting until slot 0, which
held the old target and was predicted taken, trains below the taken
threshold and the new target's slot trains above it. Each of these walks
trains slot 0 not taken and slot *w* taken, so the count follows the
counters' distance from the threshold and the blocks already in flight.
Slot 0 is not reset when a new target is placed, because a branch that
returns to its old target would then lose the slot that predicts it.

Confidence and cost
-------------------

The confidence-cost unit decides for each conditional slot of the block in
s3 whether the branch is left to the direction predictor or handed to
merge-point prediction. It reads two flop tables and the merge-point table
with the slot's branch PC ``pc = {region of the start PC, slot offset}``, and
the TAGE prediction that s3 writes into the slot's metadata. The indexes
come from s3 registers, and only the TAGE prediction arrives late in the
cycle.

.. list-table::
   :header-rows: 1

   * - Table
     - Entries
     - Index
     - Entry
   * - JRS
     - 1,024
     - ``pc[9:0] ^ pc[19:10] ^ {3'b0, H.fold_idx[3]}``, with *H* the block's
       history checkpoint
     - 4-bit resetting counter
   * - Branch latency
     - 256
     - ``pc[7:0] ^ pc[15:8]``
     - 12-bit average resolve latency in cycles, 8.4 fixed point

Reset clears both tables. A context flush leaves them as they are.

Decision
~~~~~~~~

Confidence is low when the provider counter (``provider_ctr``) is weak, that
is 3 or 4 for a tagged provider and 1 or 2 for the bimodal table (provider
0). Otherwise it is high when the JRS counter is 15, and medium below that.
Latency is high when the average is at or above ``LATENCY.THRESHOLD``.
Merge-point prediction is chosen for low confidence, and for medium
confidence with high latency.

.. list-table::
   :header-rows: 1

   * - Confidence
     - Latency low
     - Latency high
   * - Low
     - merge point
     - merge point
   * - Medium
     - branch
     - merge point
   * - High
     - branch
     - branch

The slot's metadata records the confidence in ``meta.conf``. A slot whose
decision is merge point and whose merge-point entry hits sets ``meta.mp.used``
with the entry's set, way and generation. If the entry's confidence is also
at or above ``HINT.CONF`` and ``CTRL.MPP_EN`` is set, the slot's hint carries
the entry's merge PC, distance and register vector. A slot that is not
conditional, and every slot after the block's exit, carries ``ConfNone``,
zero merge-point metadata and no hint. The registers are read in the cycle
the block is written into the FTQ.

Training
~~~~~~~~

The unit follows the commit handshake between the FTQ and training. Every
record of the committed block that trains as a conditional branch (valid,
not a false hit, inside the retired part of the block, type ``BrCond``)
trains the JRS table, record 2 included. The direction the block used is the
record's ``pred_taken``, which is 0 for record 2, and the outcome is taken
exactly when the record is the block's taken exit. A right direction raises
the counter by one (saturating at 15) and a wrong one clears it.

Of those records, each whose resolved flag is set also trains the latency
table with its recorded latency *s*, the cycles from enqueue to its last
resolve, saturated at 255::

  avg = avg + (((s << 4) - avg) >>> LATENCY.WEIGHT)

The difference is a 13-bit two's-complement value and ``>>>`` rounds toward
minus infinity. The result always lies between the old average and
``s << 4``, so it needs no saturation. Note that an average below the sample
can stop short of it by less than 2^WEIGHT sixteenths of a cycle, while one
above the sample always reaches it.

The handshake is registered, and both tables are read and written in the
next cycle. ``LATENCY.WEIGHT`` is read in that cycle. A decision in that
cycle sees the values before the write, and a decision one cycle later sees
them after it. The records of one block lie at different offsets of one
region, so both indexes differ in their low four bits and the writes of one
block never meet on an entry. Each write is shown on the ``conf_upd`` net
described in the interface guide.

Merge-point structures
----------------------

The mechanism follows *Dynamic Merge Point Prediction* (Pruett et al., 2020),
sections 1 to 3.

Wrong-path buffer
~~~~~~~~~~~~~~~~~

The buffer (``mbp_wpb``) follows one episode at a time. An episode belongs to
one mispredicted conditional branch, named by its PC and FTQ index. It
collects the branch's wrong-path instructions from the mispredict stream and
then compares every correct-path instruction that retires after the branch
with them. The first match is the merge point, which the buffer sends to the
merge-point table.

.. list-table::
   :header-rows: 1

   * - State
     - Size
     - Contents
   * - Tag
     - 47 + 7 bits
     - Branch PC and FTQ index, from the start beat
   * - Stream open
     - 1 bit
     - Set by the start beat unless it has ``last`` set, cleared by the last
       beat
   * - Branch retired
     - 1 bit
     - The branch has retired and probing has begun
   * - Wrong-path count *n*
     - 7 bits
     - Instructions captured, 0 to 100
   * - Step count
     - 7 bits
     - Correct-path steps probed, 0 to 100
   * - Correct-path set
     - 64 bits
     - Destinations of the steps probed so far
   * - Tag array
     - 32 sets x 4 ways, flops
     - PC and wrong-path number of each inserted instruction
   * - Union by number
     - 99 x 64 bits, flops
     - Entry *k* holds the destinations of wrong-path instructions 1 to *k*
   * - Last retirement
     - 1 + 47 + 7 bits
     - Valid bit, PC and FTQ index of the youngest valid retire lane of the
       most recent cycle that retired anything, until the FTQ reports the
       entry enqueued again
   * - Commit bits
     - 128 bits
     - One per FTQ entry, set while the entry's block has committed and the
       FTQ has not reported it enqueued again

A register set is a 64-bit vector in which destination ``rd`` sets bit
``rd``, so x1 to x31 are bits 1 to 31 and f0 to f31 are bits 32 to 63. An
instruction with ``rd_valid`` clear, or with x0 as its destination, sets no
bit.

**Retirement records.** The buffer keeps two records of retirement in every
cycle, whatever the episode state and including the cycle of a context flush.
Reset clears both. The FTQ's enqueue report (``ftq_pf_enq``, ``valid`` and the
index bits of ``ptr``) names the entry that took a new block in the cycle
before, and it clears what the records hold for that entry.

- The last retirement is updated in every cycle with a valid retire lane, to
  the PC and FTQ index of the youngest valid lane. In a cycle with no valid
  lane it is dropped when the enqueue report names its FTQ index.
- The commit bit of an entry is set by a valid retire lane with ``last`` set
  that names the entry, and cleared when the enqueue report names the entry.

A retire lane and an enqueue report never name the same entry in one cycle.
The FTQ gives an entry a new block only after the old block has committed,
and the new block cannot retire in the cycle after it was accepted. The
buffer asserts that the two never meet. If they did, the retirement would win
in both records: the commit bit stays set, and the last retirement takes the
lane. This order treats the retirement as the later event, which it would
be, because the report describes an acceptance one cycle earlier.

**Start.** Every start beat ends the live episode. A start beat with
``cond`` set starts a new episode when ``CTRL.MPP_EN`` is set in its cycle.
The new episode takes the beat's ``br_pc`` (*b*) and ``ftq_idx`` (*i*) as its
tag and begins with an empty tag array, zero counts and an empty correct-path
set. Its stream is open unless the start beat has ``last`` set. Clearing
``CTRL.MPP_EN`` stops new episodes but does not end a live one.

The start beat can arrive after its branch has retired, so the new episode
is classified by the retirement records as they stood before the start
beat's cycle. The first case that applies is taken:

1. The last retirement is (*b*, *i*), so the branch has retired and nothing
   younger has. Every valid retire lane of the start beat's cycle is a
   correct-path step, numbered from 1.
2. The commit bit of *i* is set. The branch's block has committed and a
   younger instruction has retired. The episode is abandoned at once and
   ``episode_abandoned`` is counted.
3. A valid retire lane of the start beat's cycle carries (*b*, *i*). That
   lane is the branch, lanes before it have no effect, and every valid lane
   after it is a correct-path step, numbered from 1.
4. Otherwise the episode waits for its branch (see *Probing*). The retire
   lanes of the start beat's cycle are already checked with the waiting
   rule, so a lane with ``last`` set that names *i* ends the episode there.

In cases 1 and 3 the steps of the start beat's cycle follow the probing
rules below. While the stream is open the first of them abandons the episode.
With ``last`` set on the start beat the tag array is empty, so a step can
only end the episode by carrying the branch PC, or else joins the
correct-path set.

**Capture.** A data beat is read only while the stream is open. Its valid
instructions are numbered in lane order from *n* + 1 on, and instructions
that would be numbered above 100 are ignored. The instruction numbered *k*
sets union entry *k* to entry *k* - 1 plus its own destination. Every
captured instruction counts, including a repeated PC. A beat with ``last``
set is captured and then closes the stream.

A captured instruction is inserted into the tag array unless its PC is
already in the array at the start of the cycle or equals the PC of an earlier
captured instruction of the same beat. A PC therefore keeps the number of its
first capture. The set is ``wpb_set_of(pc)``, which is
``pc[4:0] ^ pc[9:5]`` of the 47-bit PC field. Each set fills as a ring of
four in insert order, so an insert into a full set replaces the oldest
insert. The inserts of one beat go in lane order. When more than four of
them fall into one set, the last four remain, and a PC that was in the array
at the start of the cycle is not inserted again even when an earlier lane of
the same beat has replaced it.

**Probing.** While the episode waits, the branch retires when a valid
retire lane carries (*b*, *i*). Lanes before it are older and have no effect,
except a valid lane with ``last`` set that names *i*. Such a lane, coming
before any lane carrying (*b*, *i*) in lane order, commits the block of *i*
without the branch and ends the episode. Its PC tells why:

- Above *b*, the lane is a younger instruction of the branch's block. The
  branch retired before the start beat, which breaks port rule 2 (interface
  guide, *Port rules*), and ``episode_abandoned`` is counted.
- Below *b*, a back-end redirect cut the block before the branch, which then
  never retires. The episode ends without a count, as at a squash.

A lane that carries (*b*, *i*) with ``last`` set is the branch itself and
does not end the wait. Every valid lane after the branch, in lane order and
then in the following cycles, is correct-path step *c* = 1, 2, and so on. For
each step the first rule that applies is taken:

1. The stream is open. The episode is abandoned and ``episode_abandoned`` is
   counted.
2. The PC equals the branch PC, whatever the FTQ index. The episode ends.
3. *c* is 101. The episode ends.
4. The PC is in the tag array with number *w*. The instruction is the merge
   point, the buffer sends an insert and the episode ends.
5. Otherwise the step's destination joins the correct-path set.

Lanes after the one that ends an episode are not probed. The insert carries
these fields:

.. list-table::
   :header-rows: 1

   * - Field
     - Value
   * - ``br_pc``
     - The episode's branch PC
   * - ``merge_pc``
     - PC of the merging step
   * - ``distance``
     - ``max(w, c)``, from 1 to 100
   * - ``reg_vec``
     - Union entry *w* - 1 (empty for *w* = 1) OR the correct-path set of
       steps 1 to *c* - 1

**End.** An episode ends at a start beat, at a context flush, at a squash
that covers its FTQ index before the branch has retired, when it is abandoned
at its start, when its block commits while it waits, and at probing rules 1
to 4. A squash with 8-bit pointers ``first`` and ``last`` covers index *i*
when ``(i - first) mod 128`` is less than ``(last - first) mod 256``. Once
the branch has retired its entry commits and the index can be reused, so
squashes are ignored from the cycle after the branch retires.

**Order within a cycle.** The buffer applies the inputs of one cycle in this
order, and each step sees the result of the one before:

1. Context flush. The episode ends and the rest of the cycle is ignored,
   including a start beat.
2. Squash, compared with the episode as the cycle begins.
3. Retire lanes, in lane order.
4. Start beat.
5. Data beat.

The order settles the cases where two of these meet in one cycle.

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - Last beat and a retirement younger than the branch
     - The stream is still open when the retirement is applied, so the
       episode is abandoned and counted.
   * - Start beat and a probe hit
     - The hit merges for the old episode, then the start beat ends it and
       starts the new one.
   * - Squash of the entry and the branch's retirement
     - The squash ends the episode first and nothing in the cycle is probed.
       A squash never removes a merge once the branch has retired in an
       earlier cycle.
   * - Start beat and the retirement of its own branch (a lane with the
       beat's ``br_pc`` and ``ftq_idx``)
     - Start case 3. The old episode probes the lanes first, then the new
       episode starts with its branch retired in that lane.
   * - An abandoned episode and a new episode abandoned at its start
     - One ``episode_abandoned`` pulse.
   * - Context flush and a start beat
     - The start beat is ignored.

**Timing.** The inputs are registered at the unit's boundary, and all rules
of an input cycle take effect together in the following cycle, so capture and
probing each sustain eight instructions per cycle. A merge found by a
retirement presented in cycle *t* appears on ``insert_o`` in cycle *t* + 3,
and ``merge_found`` is counted in that cycle. An ``episode_abandoned`` caused
in cycle *t* is counted in cycle *t* + 2. A context flush with clear cycle
*f* cancels every insert that would appear on ``insert_o`` after cycle *f*.
The table writes an insert in the cycle after it appears and drops the ones
that appear in cycle *f* - 1 or *f* (*Update list*). Those two still count
``merge_found``, because the buffer counts an insert when it sends it.

The start cases have one limit. A start beat that arrives more than 127
allocations after its branch's block was allocated finds entry *i* holding a
later block, and the enqueue report of that block has cleared both records of
the entry. The beat then falls to start case 4 (or case 3, if the later
block's instance of the branch retires in the start beat's cycle), and the
episode can take a later instance of the branch as its own.

Merge-point table
~~~~~~~~~~~~~~~~~

The table has 128 entries in 32 sets of four ways, in flops. The set is
``pc[4:0] ^ pc[9:5]`` and the 12-bit tag is ``pc[21:10] ^ pc[33:22]`` of the
branch PC (``mpt_set_of`` and ``mpt_tag_of``). An entry holds a valid bit,
the tag, the merge PC, a 7-bit distance, the 64-bit register vector, a 3-bit
confidence and a 3-bit generation. Reset clears the valid bits, confidences
and generations. A context flush clears only the valid bits.

Each slot's lookup is combinational and sees the table as it stands at the
start of the cycle. It hits on the valid way of the set that has the same
tag, and returns that way's number, payload, confidence and generation. A
miss, or a slot whose lookup valid bit is clear, returns zero in every field.

An insert from the wrong-path buffer takes effect at the end of the cycle
after the one in which it is presented, and is decided from the table as it
stands at the start of that cycle and from ``CTRL.UPDATE_MAX`` in that cycle.
It hits or misses like a lookup. An insert looks for its tag before it
chooses a victim, so a tag is held by at most one valid way of a set. Inserts
are applied one per cycle, and each one sees the write of the insert before
it, so two inserts of one branch PC in consecutive cycles write the same way.

.. list-table::
   :header-rows: 1

   * - Field
     - Insert that hits
     - Insert that misses
   * - Way
     - The hitting way
     - The lowest invalid way, or else the way with the lowest confidence
       (lowest way on ties)
   * - Merge PC, register vector
     - New
     - New
   * - Distance
     - New, or with ``CTRL.UPDATE_MAX`` set the larger of the stored and new
       distances, also when the merge PC changes
     - New
   * - Confidence
     - Kept if the merge PC is unchanged, else 0
     - 0
   * - Generation
     - The stored generation plus 1, modulo 8
     - The way's stored generation plus 1, modulo 8

An insert that hits and would write the merge PC, distance and register
vector that the way already holds leaves the way as it is. Its generation and
confidence stay, and outcomes on the way in the same cycle are applied as if
there were no insert. A hard branch mispredicts again and again, and each new
episode finds the same merge. If each of them advanced the generation, the
candidates of every hinted instance in flight would be dropped, although the
payload that rename received is still the one in the table. The distance is
compared after ``CTRL.UPDATE_MAX`` has been applied, so with the policy set a
shorter merge at the same merge PC and register vector leaves the way alone.
Such an insert still counts as ``merge_found``.

The generation belongs to the way. It survives a replacement and a flush, so
an update-list entry made for the branch that the way held before sees the
change. The 3-bit generation repeats after eight writes, so it is never
compared over a longer span than two cycles. The recorded slots and the list
entries are marked or removed in the cycle after each write to their way, as
the update list describes. A candidate or an outcome therefore acts on a way
only when the way has taken no writing insert since the lookup that made its
record, however many writes come in between.

The table is read at s3 with each slot's PC. A conditional slot whose
decision is merge point and whose entry hits records ``used``, the set, way
and generation in the FTQ metadata. If its confidence is at or above
``HINT.CONF`` and ``CTRL.MPP_EN`` is set, a hint is sent with the block.

Update list
~~~~~~~~~~~

The update list has eight fully associative entries in flops. It takes each
retire group through four steps, one cycle apart, where cycle *t* is the
cycle in which the group is on the retire port. A step sees the table and the
list as they stand at the start of its cycle, and so never sees a change made
in the same cycle.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Step
   * - *t*
     - Find the candidates of the group.
   * - *t* + 1
     - Check the candidates and allocate entries.
   * - *t* + 2
     - Count the group in every live entry and find the outcomes.
   * - *t* + 3
     - Apply the outcomes to the table's confidences.

At every enqueue into the FTQ (``enq_i.valid`` and ``enq_ready_i``) the unit
records, for the index ``enq_idx_i``, each slot's offset
(``block.rec[s].offset``) and its ``meta.mp[s]``. A record stays until the
next enqueue into the same index. Neither a squash nor a flush clears it.
Each recorded slot also carries a written mark, cleared at the enqueue. An
insert that writes a way at the end of cycle *c* sets, in cycle *c* + 1, the
mark of every recorded slot that names the same set and way, except the slots
of a record written in cycle *c* + 1, which were looked up after the write. A
valid retire lane is a candidate when its ``ftq_idx`` names a record with a
slot whose ``used`` bit is set and whose offset equals ``pc[3:0]``, slot 0
first. The candidate carries that slot's set, way, generation and mark. Reset
clears every record's ``used`` bits and empties the list.

A candidate passes the check when its table way is valid and has taken no
writing insert since the lookup that made its record. The unit tests this in
three parts. In cycle *t* it reads the mark, which covers the writes up to the
end of cycle *t* - 2, and requires the way to be valid with the recorded
generation at the start of cycle *t*, which covers the write at the end of
cycle *t* - 1. In cycle *t* + 1 it fails the candidate if an insert wrote the
way at the end of cycle *t*. The retire lanes do not read the table. Each
recorded slot keeps a match bit, set in the cycle after the enqueue when its
way is valid with the recorded generation and cleared by a flush, and the
write at the end of cycle *t* - 1 is compared with the candidate in cycle
*t* + 1. The result is the same as a read of the table at the start of cycle
*t*. The passing
candidates take free entries in lane order, lowest free entry first, up to
four and up to the number of entries free at the start of the cycle. An entry
that is decided in the same cycle is not yet free. The new entry copies the
merge PC, distance and register vector from the table. A candidate that fails
the check, a fifth passing candidate and a candidate that finds no free entry
are dropped.

In every cycle the list compares each live entry with its table way as the
way stands at the start of the cycle. An entry whose way has taken a writing
insert since the entry's lookup (the way is invalid or holds another
generation) is removed in that cycle. It counts no lanes, gives no outcome and
counts one dropped update. It is free from the next cycle on, like a decided
entry. Because a way takes at most one write per cycle, no write is missed,
including one in the cycle that allocates the entry.

Every entry that is live at the start of cycle *t* + 2 and is not removed in
it, including those allocated from the group in *t* + 1, counts the group's
valid lanes in lane order. An entry allocated from the group counts only the
lanes after its branch's lane. Retirement *n* is the *n*-th retirement that
the entry has counted, and the first of the following conditions that it
meets decides the entry.

.. list-table::
   :header-rows: 1

   * - Condition on retirement *n*
     - Outcome
   * - Its PC is the merge PC and *n* is at most the distance
     - Right
   * - It writes a register outside the vector (``rd_valid`` set, ``rd``
       not 0, bit ``rd`` of the vector clear)
     - Wrong
   * - *n* is at least the distance
     - Wrong

The merge instruction's own destination does not count, and a write to x0 is
not a register write. An entry with distance 0 is wrong at its first
retirement. The first lane that decides gives the outcome, and the entry is
free from the next cycle on. An entry that is not decided counts the next
group.

An outcome is applied unless an insert wrote its way at the end of the cycle
that decided it, or writes its way in the applying cycle. The applied
outcomes on one way are summed. The new confidence is the old one plus the
right outcomes minus the wrong ones, held between 0 and 7. An outcome that is
not applied is dropped.

.. list-table::
   :header-rows: 1

   * - Case in one cycle
     - Outcome
   * - Two or more outcomes on one way
     - Summed into one write
   * - An insert and outcomes on one way
     - The insert is written with its own confidence rule, and every outcome
       on that way is dropped
   * - An insert that leaves the payload as it is, and outcomes on its way
     - The outcomes are applied, and the generation does not change
   * - An insert that writes the way of a candidate that is being checked
     - The check uses the table before the insert, so the candidate passes
       and takes an entry. The entry is removed in the next cycle and counts
       one drop.
   * - An insert that writes the way of a live entry
     - The entry is removed in the next cycle and counts one drop. An entry
       decided in the cycle of the write is not removed, and its outcome is
       dropped at the apply.
   * - Allocation and outcomes
     - Independent, because allocation uses the entries free at the start of
       the cycle
   * - Context flush
     - The valid bits and the list are cleared at the end of the cycle. The
       steps and the insert due in that cycle take no effect and count
       nothing, and the retire group and insert presented in that cycle are
       ignored.

``update_drop`` counts every dropped candidate, every removed entry and
every dropped outcome. The table-change net of the interface guide splits
these drops by cause: a way that was written before the check, during the
entry's life or before the apply (stale), a passing candidate with no free
entry or after the fourth (full), and an outcome that meets an insert on its
way in the applying cycle (insert). ``mp_conf_up`` counts every applied right
outcome and ``mp_conf_down`` every applied wrong outcome, also at the limits
of the counter. The unit sends the number of occurrences of each of the three
events in cycle *c* to the event counters in cycle *c* + 1, and the counters
add the whole number, so none is lost at any rate.

Instruction prefetch
--------------------

``mbp_pf`` keeps a copy of each FTQ entry's line, context and straddle flag,
scans the entries ahead of the fetch pointer and offers their lines on the
prefetch port. Every register named below is in ``mbp_pf`` unless stated,
and every pointer is an FTQ pointer with its wrap bit, so arithmetic on
pointers is modulo 256.

Copy
~~~~

In the cycle after the FTQ accepts a block, it presents the block's pointer,
start PC, ``straddle``, ASID and privilege on the ``ftq_pf_enq`` net from a
register. The copy is written even when a walk decision in the accept cycle
removes the block, because the entry is then outside the window until a
younger block writes it again. The prefetch unit writes the entry of its copy
(``fakeregfile_128x64`` behind ``mbp_ram_1r1w``) in that cycle with:

- ``line``: start PC bits 47:6.
- ``second``: ``straddle`` and start PC bit 5 both set, so the block's last
  instruction ends in the next line.
- ``asid`` and ``priv``.

A block's start PC and straddle flag never change while it is ahead of the
fetch pointer, because a repair only names live entries and a walk decision
changes only the target, so the copy needs no later write.

Window
~~~~~~

In every cycle the unit forms two pointers from its inputs:

- *F*, the fetch pointer of the next cycle: the first squashed pointer when
  the FTQ squashes in this cycle, or else the FTQ's fetch pointer, plus one
  when the fetch-target port transfers a block in this cycle.
- *E*, the enqueue bound: the first squashed pointer when the FTQ squashes
  in this cycle, or else the FTQ's enqueue pointer.

An entry *x* is live when ``CTRL.PF_EN`` is set, the cycle is not the clear
cycle of a context flush, and (*x* - *F*) is less than (*E* - *F*). A walk
decision moves the FTQ's enqueue pointer back in the next cycle, so its
removal reaches *E* one cycle later than a squash. The enqueue bound must
fall to or below a removed entry for at least one cycle before that entry can
be written again, which makes the range check enough to find a removed and
rewritten entry.

Scan
~~~~

The scan pointer *P* names the next entry to read. In a cycle, the entry at
*P* is read from the copy when all of these hold:

- *P* is live,
- the copy of *P* is not being written in this cycle (``ftq_pf_enq`` names
  *P*),
- (*P* - *F*) is less than ``PF.DIST``, or less than 1 when the field is 0,
- the load stage is empty in the next cycle (it is empty now, or it becomes
  empty in this cycle as given below).

In every cycle, the clear cycle of a context flush included, the next
scan pointer is found in three steps. *P'* is *P*, plus one when an entry
is read. If (*P'* - *F*) is greater than 128, *P'* lies behind the fetch
pointer and the next *P* is *F*. Otherwise, if (*P'* - *F*) is greater than
(*E* - *F*), *P'* lies beyond the enqueue bound and the next *P* is *E*.
Otherwise the next *P* is *P'*. While ``CTRL.PF_EN`` is clear, the next *P*
is *F*. Because the pointer is corrected in every cycle and *F* advances by
at most one, *P* is never more than one entry behind the fetch pointer.

Load
~~~~

The load stage holds the entry read in the cycle before, with a flag that
says whether its first or its second line is next. In each cycle with the
stage full:

- If its entry is not live, the stage empties.
- Otherwise, if the output register is free in the next cycle (it is empty,
  or its request is taken in this cycle), the stage offers its line: the entry's line, or that line plus one
  for the second line. The line is dropped and counts ``pf_filtered`` when a
  valid filter entry or a valid output register holds the same line, ASID
  and privilege. The filter is compared as it stands at the start of the
  cycle. The line plus one wraps modulo 2\ :sup:`42`. Otherwise it is loaded into the output register with the
  entry's pointer as ``ftq_idx``. The stage then empties, unless the entry's
  ``second`` flag is set and the line just offered was the first, in which
  case it keeps the entry with the flag set for the second line.
- Otherwise the stage holds.

Output register and filter
~~~~~~~~~~~~~~~~~~~~~~~~~~

The output register drives the port. Its request stays valid in the next
cycle when it is not taken and its entry is live, and is replaced only when
it is empty or taken. A request that is neither taken nor live is
withdrawn and counts ``pf_withdrawn``, and the register is empty in the next
cycle, so the port shows no new request in the cycle after a withdrawal. A taken request counts ``pf_taken``
and is written into the oldest of the eight filter entries, which are
replaced in order. The filter's valid bits and its replacement pointer are
cleared in the clear cycle of a context flush and in every cycle in which
``CTRL.PF_EN`` is clear, and a clear wins over a write in the same cycle.
``pf_waiting`` counts every cycle with the request valid and
``pf_ready_i`` low.

The unit therefore offers each line of a scanned entry at most once, and a
line leaves the port only while its entry lies between the fetch and enqueue
pointers of the FTQ.

Context flush and reset
-----------------------

A context flush holds prediction from the cycle after the request until, in
some cycle, no committed block waits for the FTQ's commit reader and training
is idle (every queue empty, no block or VPC walk in the operation generator
and no BTB usefulness write in flight). It then clears, in one cycle, the valid bits of the
BTB, micro-BTB and merge-point table, resets the return stack, ends the
episode and clears the update list, and releases prediction in the next
cycle. A request that arrives during the drain joins the flush. A request in
the clear cycle keeps prediction held and starts a new drain, because a block
that committed in the cycle before the clear may not have reached training
when the drain ended.

A repair requested before or during the hold is not cancelled by the clear.
Its restart restores the pointer and top entry from the block's checkpoint
and applies the block's final exit, whatever the block's age. The later of the
clear and the restart decides the return stack: a restart in the release cycle
or later leaves the block's state, and one in an earlier cycle, or in the
clear cycle itself, is reset by the clear.

Reset is described in the interface guide. The initialization walk writes row
*i* of every bank of the bimodal and tagged tables in cycle *i*, for *i* from
0 to 127.

RAMs
----

.. list-table::
   :header-rows: 1

   * - Array
     - Size
     - Kind
   * - BTB ways
     - 4 banks x 256 sets x 372 bits
     - 1RW macros (two ``fakeram7_256x256`` per bank)
   * - Bimodal
     - 4 banks x 128 rows x 32 bits
     - 1RW macros (one ``fakeram7_128x64`` per bank)
   * - Tagged tables
     - 8 x 4 banks x 128 sets x 2 ways x 11 to 15 bits
     - 1RW macros (one ``fakeram7_128x64`` per bank)
   * - FTQ metadata (155 bits, three macros), checkpoints and finalised
       walk metadata
     - 128 entries
     - 1R1W register-file macros (``fakeregfile_128x64``)
   * - Prefetch copy of line, second-line flag, ASID and privilege
     - 128 x 61 bits
     - 1R1W register-file macro (``fakeregfile_128x64``)
   * - BTB valid bits and usefulness, tagged-table usefulness, micro-BTB, JRS,
       latency table, return stack, merge-point structures
     - various
     - flops

Each instance of ``mbp_ram_1rw`` and ``mbp_ram_1r1w`` states with its
``Macro`` parameter whether its array is a macro. An array that is read by
index through one port and written a whole word at a time goes in a macro
whenever one of its depth exists, because the macro costs a fraction of the
area of flops and their read multiplexer (a ``fakeram7_128x64`` takes
344 square microns, the flops alone of a 3,840-bit bank about 1,120). An array
that is written in parts of a word (the usefulness counters), cleared in one
cycle or read by more than one port stays in flops, because the single-port
macros have no write mask, no macro can be cleared in one cycle and each has
one read port. A bank narrower than its macro leaves the upper bits unused.
The wrappers hold only the macros that the design uses: ``fakeram7_128x64``
for 128 rows and ``fakeram7_256x256`` for 256 rows behind ``mbp_ram_1rw``,
and ``fakeregfile_128x64`` for 128 entries behind ``mbp_ram_1r1w``, each
tiled across the word. Another depth with ``Macro`` set fails the wrapper's
``MacroExists`` check.

Read data appears in the cycle after the read and holds until the next read.
A macro output is undefined after a write or an idle cycle, so the wrapper
keeps the last word read in a register and selects it in every cycle that
follows no read. The read flag that selects it is copied for every 32-bit
slice of the word. A wrapper with ``Hold`` cleared passes the raw macro word
instead, and its caller must keep the word itself, as the main BTB does (see
*Main BTB*). A 1R1W read of an address written in the same cycle returns
the old word.

Timing budgets
--------------

Every unit is synthesized and laid out alone against the constraints of the
top level (``syn/mbp_top.sdc``), with a 2.5 ns clock. Setup keeps 50 ps of
clock uncertainty for jitter and extraction error. Hold keeps 10 ps, because
jitter does not act on a check that launches and captures on one edge and the
skew is timed once the clock tree is built.

A path from a register in one unit to a register in another is cut where it
crosses a boundary, at the boundary time *b* of the bit that it crosses: the
time after the launching clock edge by which the data must be at the port.
The receiving unit takes *b* as its input delay and the driving unit takes
the rest of the period, less the setup uncertainty, as its output delay. The
two budgets of a crossing add up to the period less the uncertainty.

The boundary times are placed along whole paths. A path holds one segment in
every unit on its way: in the driver from its register to its output, in
each unit that it runs through from an input to an output, and in the
receiver from its input to its register. Every unit is timed alone from its
own netlist (``make synth-<unit>``) for its segments: the worst delay from
its registers to each output bit, from each input bit to its registers, and
from each input bit to each output bit whose fan-in holds it. The delay of
such a pair is taken as the lesser of the worst delay from the input's port
to the output bit and from the input bit to the output's port. The wiring of
the top then joins the segments into paths.

Each segment of delay *w* gets its floor *F* plus *s* *w*, where the scale *s*
is that of the worst path through the bit: the largest scale at which every
path through the bit still fits between the registers, or the ports of the
top, at its ends. For a bit that only a driver and a receiver share, with
logic *u* and *d* on the two sides, this gives

   *b* = *F* + (*P* - 2 *F*) *u* / (*u* + *d*)

where *P* is the period less the setup uncertainty. A segment that two bits
bound keeps at least its floor plus its delay times the lesser of their two
scales, so the times of a path never cross. A path through a unit thus gets
its own share of the period, and a path that misses the clock in the top
misses it in every unit on its way in the same proportion. When both units of
every crossing meet their budgets, every path meets the clock in the top.

.. list-table::
   :header-rows: 1

   * - Segment
     - Floor *F*
   * - From a register to an output, or through a unit
     - 150 ps
   * - From an input to registers
     - 150 ps
   * - From an input to a macro pin or to 64 registers or more
     - 300 ps

The floor is there because layout adds buffers at the ports that synthesis
does not see. It buffers a unit's input paths for hold, which added about
50 ps to an input of ``mbp_ctrl``, and it puts a buffer at each port, so the
path from ``start_i`` to ``walk_read_o`` of ``mbp_vpc``, with 50 ps of logic,
took about 100 ps in layout. An input that fans out to a macro or a wide
register array is spread over a buffer tree and long wires. The training
write into the macros of ``mbp_btb`` and the FTQ entry into the record array
of ``mbp_mpt`` took 76 ps and 24 ps more in layout than their budgets of
283 ps and 370 ps, which held the 150 ps floor, so those receivers keep
300 ps.

Every bit has its own boundary time, because the bits of one port can arrive
at very different times. The hint fields of an FTQ entry, for example, leave
``mbp_fetch_gen`` late in the cycle behind the confidence unit, while other
fields of the same entry leave a register. Runs of neighbouring bits with the
same time share one row of the table.

The wiring of the top comes from a synthesis of the top with every unit as a
black box, because the top also holds a little logic of its own (the
assembly of the event counts).

The ports of the top leave 40% of the period to the logic outside (1,000 ps
before an input and after an output). A bit on no path between registers
carries a constant (``unit_events_i`` of ``mbp_ctrl`` for an event source
that counts nothing) or is not read on the other side (``upd_o`` of
``mbp_conf``, or a field of the FTQ entry that ``mbp_mpt`` ignores). Its
receiver has the data at the clock edge. Its driver keeps the whole period
less the uncertainty and the floor, or more where a path through the driver
reaches the bit later with its own floor and logic. For hold, every bit is
cut at 30 ps, the shortest clock-to-output of a register at the fast corner.

The boundary times count from a register behind its clock tree, so the
constraints add the clock tree latency *L* of the unit to them. Each unit is
timed as if its neighbours' registers sat behind a tree like its own, which
is what the clock tree of the chip does when it balances the units. The
latency of a unit is the middle of its own tree, between its earliest and its
latest register, at the slow corner for the maximum delays and at the fast
corner for the minimum delays, as ``make pnr-<unit>`` measured it. These
figures stand in ``syn/clock_trees.tsv``, which also says where a figure is
an estimate because the unit has not been laid out yet. A layout whose tree
middle lies more than 20 ps from its row at either corner fails sign-off,
because its ports were timed against another tree. The top is
synthesized only, with an ideal latency of 100 ps at the slow corner and
60 ps at the fast corner.

.. list-table::
   :header-rows: 1

   * - Delay
     - Maximum
     - Minimum
   * - Input
     - *b* + *L*
     - 30 ps + *L*\ :sub:`fast`
   * - Output
     - 2,500 ps - 50 ps - *b* - *L*
     - 10 ps - 30 ps - *L*\ :sub:`fast`

``syn/budgets.tsv`` holds *b* for every bit of every unit port, in runs of
bits that share it, and for every port of the top. The constraints refuse a
port bit that has no row. ``make lint`` also checks the table against the
port connections of ``mbp_top`` (``syn/budgets.py check``). Every top port
and every connected unit port must have a row, and on every net between
units each receiver bit must repeat the maximum and minimum times of its
driver, so that the two budgets add up to the period less the setup
uncertainty. A bit on no path passes with the receiver at 0 ps and the
driver at 2,300 ps. The check reads the connections from the RTL, so it
maps whole nets and elements of a packed array (``unit_events[5]``) but
not a member select (``ftq_squash.valid`` at ``mbp_fetch_gen``), which it
lists as not checked. The event bits that the top assembles itself are not
compared either. ``make budgets`` synthesizes the wiring of the
top, times the segments of every unit from the netlist that ``make
synth-<unit>`` left for it and writes the table again (``syn/budgets.py``).
The unit netlists are synthesized against the table that they then help to
derive, so after a change of the table the units are synthesized again and
the table derived once more. ``make budgets`` prints, for every unit, the
scale of its worst path and the segments of that path. A scale below 1 means
that the logic of the path, with its floors, does not fit the period, and a
segment with more logic than its floor divided by 1 - *s* gets less than its
logic. ``make synth-mbp_top`` is the check of the budgets: a path that fails
in the top while every unit on it meets its budgets is an error of the
table. The reset vector is static while the block is out of reset and is not
timed, and the reset input is timed from placement on.

Deviations from the plan
------------------------

.. list-table::
   :header-rows: 1

   * - Change
     - Reason
   * - Four banks per table instead of two, with the bank hashed from six
       region bits
     - With two banks selected by PC bit 5, a loop whose blocks all have bit
       5 clear reads one bank in every cycle, so training finds no free
       cycle and either drops updates or halves the fetch rate.
   * - Bimodal and tagged-table banks of 128 rows, each in a 128 x 64 macro
     - Four banks halve the rows of every bank, and the only single-port
       macro of 128 rows is 64 bits wide. A bimodal bank uses 32 of its bits
       and a tagged-table bank 22 to 30, so the 36 macros take twice the area
       of the 18 ``fakeram7_256x32`` that the planned 256-row banks would
       use.
   * - While the bimodal queue holds four or more operations, a committed
       block's bimodal operation writes its row as it stands, with the
       block's steps applied, without a read. The row comes from the
       training unit's last 32 bimodal writes or from the row that the
       block's lookup read
     - The plan decides every write from the row as read at training. Under
       full load every block with a bimodal step then needs a read and a
       write in two banks that the lookup does not take in the same cycle,
       which the single-port banks cannot give at one block per cycle, and
       3% to 16% of the trained records were refused (the customer's two
       shared-counter rings, ``top_load_shared_rings_*`` on the previous
       RTL). An operation that gives up its read under load takes one access.
       The metadata grows by 28 bits of row and 12 bits of write count to
       155, which adds a third register-file macro to the FTQ's metadata RAM.
       The row travels from the s2 read through an s3 register into the FTQ,
       and the count from the training unit through an s2 and an s3
       register. The history takes 1,312 flops in the training unit.
   * - A third branch record per FTQ entry
     - A repair can make an unknown branch the exit of a block that already
       holds two not-taken slots, and all three must train once.
   * - ``straddle`` on the fetch-target port
     - A taken 32-bit branch at offset 15 needs the next region's first
       halfword, which no fetch target would otherwise request.
   * - The entry holding the last retired instruction is kept
     - A back-end redirect right after a block commits must restore that
       block's history and must not commit or train it again.
   * - VPC reads virtual slot 1 beside a lookup only for a block that may
       walk (a micro-BTB miss, a cached indirect exit, a set walk bit or a
       repeat)
     - Reading it with every lookup takes a second bank of every table in
       every cycle and halves the banks left for training. Without the read,
       a walk finds its indirect exit only at s2 and misses the latency bound
       by one cycle.
   * - A VPC walk starts at s2 and also covers an indirect slot 1 behind a
       conditional slot 0
     - Starting at s1 from the micro-BTB shape would make the target of an
       indirect exit depend on the micro-BTB and the bimodal direction at s2.
   * - Each micro-BTB entry has a walk bit, and a block whose walk s1 did
       not expect is repeated from s1
     - Without the bit, a block whose cached exit is a conditional slot 0
       before an indirect slot 1 was walked without the slot-1 read, and
       could reach s2 while an older walk ran and start its own walk late.
       Both missed the latency bound. A bit can be stale when the BTB learns
       the indirect branch after the entry was written, and the repeat
       covers that case at the cost of two cycles for the block.
   * - The micro-BTB applies a write in the cycle after its request, and a
       lookup in that cycle takes the held write
     - Searching for a hitting entry in the decision cycle of an overriding
       walk missed the 2.5 ns clock in synthesis (``make synth-mbp_top``).
       The bypass gives every lookup of the written start PC what a write in
       the request cycle gave. An entry that the write replaces through the
       pointer hits for one cycle longer, because killing that hit would put
       the search back on the lookup path.
   * - s1 goes on during a VPC prediction walk, and the walk overrides at
       its decision only when its target differs from the one the younger
       blocks followed
     - Holding s1 for the walk cost every dispatch branch at least two
       bubbles, even when the micro-BTB already held the right target, and
       the dispatch branches of bytecode interpreters are most of the
       buyer's indirect branches. A lookup that meets a walk's read in one
       bank repeats instead. A block that may start a walk of its own still
       waits in s1, because its walk would otherwise start late and miss the
       latency bound.
   * - A walked block is written into the FTQ in its s3 cycle with a
       provisional target, and its entry is finalised when the walk decides
     - The plan keeps the block in s3 until the walk decides. That held the
       blocks behind it in s2 and s1 and cost one to three bubbles for a
       confirmed target in virtual slots 2, 3, 5 and 7. The early write
       removes that cost, but lookup repeats and the hold of a younger
       dispatch block in s1 remain, so dispatch blocks still miss the
       requirement of no bubble on a micro-BTB hit. The fetch port still
       sends the entry only with its final target.
   * - Every block that cannot pass a training walk by the rules of *VPC
       training* waits behind it, not only later walks
     - The walk's reads then see exactly the writes of earlier blocks, and
       its writes land before those of later blocks, so every table write
       follows commit order.
   * - A walk's usefulness changes are read-modify-writes of their sets in
       the BTB queue, so a walk reads nine sets, or sixteen when all eight
       slots are useful
     - Each change applies to its set as read at that time. A change decided
       from the walk's earlier read could land on an entry that another
       operation had placed since.
   * - JRS, latency and merge-point tables read at s3 instead of s2
     - The slot PCs come from the BTB read late in s2, so a table read there
       would lengthen the slowest path of the pipeline. At s3 every index
       comes from registers, and only the TAGE provider counter arrives late.
   * - The prefetch unit learns of a VPC walk's removal from the FTQ's
       enqueue pointer, one cycle after the decision, so such a request is
       withdrawn in the second cycle after it
     - The walk decision is formed late in its cycle from the walk's
       responses and reaches the FTQ through the fetch generator. Taking it
       into the prefetch unit in the same cycle would make a path cross three
       units. A squash comes from the FTQ's own registers and is seen in its
       cycle.
   * - A context flush withdraws the prefetch request in its clear cycle, not
       when it is requested
     - A back-end redirect that requests a flush already squashes every
       entry, and a software flush leaves the FTQ's blocks valid, so the
       clear cycle is the one point at which every flush reaches the filter.
   * - The prefetch copy is written in the cycle after the block's FTQ write,
       from a register in the FTQ
     - The FTQ's accept decision depends on the block that the third stage
       offers, so the copy's write port would otherwise cross two units.
   * - Control registers reset to working defaults instead of zero
     - A zero starvation limit, weight or threshold would make the unit
       misbehave before software programs it.
