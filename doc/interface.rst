Maracay-BPU interface
=====================

Maracay-BPU predicts one fetch block per cycle and places it in a 128-entry
fetch target queue (FTQ). The I-cache takes blocks from the FTQ through the
fetch-target port. The decoder corrects blocks through the predecode port, and
the back end reports branch outcomes, retirements, wrong-path instructions and
redirects. The unit trains its tables only from retired blocks.

This document gives everything that is seen at the ports and registers. The
rules inside the unit (block formation, hashes, table updates) are in the
microarchitecture guide. Port payloads are packed structs of ``mbp_pkg``, and
field names below are the struct members.

Conventions
-----------

A PC is carried as ``pc_t``, which holds Sv48 virtual address bits 47:1, so
``pc_t`` bit *i* is address bit *i+1*. A region is a 32-byte aligned block of
addresses. ``region_t`` is ``pc[46:4]`` and ``offset_t`` is ``pc[3:0]``, the
halfword inside the region. A register index is 0 to 31 for x0 to x31 and 32
to 63 for f0 to f31. An FTQ index is 7 bits.

An FTQ entry is live from the cycle after its block's fetch-target transfer
up to the cycle before the one in which its block's last instruction retires.
The decoder and back end can only name live entries, and a repair is taken
only for an entry that is live in the cycle of the request.

The enumerations of the port payloads have these encodings.

.. list-table::
   :header-rows: 1

   * - Type
     - Value
     - Name
     - Meaning
   * - ``br_type_e``
     - 0
     - ``BrCond``
     - Conditional branch
   * - ``br_type_e``
     - 1
     - ``BrJump``
     - Direct jump whose rd is not a link register
   * - ``br_type_e``
     - 2
     - ``BrCall``
     - Direct call (rd x1 or x5)
   * - ``br_type_e``
     - 3
     - ``BrRet``
     - ``jalr`` with a link register as rs1 and none as rd
   * - ``br_type_e``
     - 4
     - ``BrInd``
     - Any other ``jalr`` without a link register as rd
   * - ``br_type_e``
     - 5
     - ``BrICall``
     - ``jalr`` with a link register as rd, rs1 not a different link
       register
   * - ``br_type_e``
     - 6
     - ``BrCoret``
     - ``jalr`` with different link registers as rd and rs1
   * - ``br_type_e``
     - 7
     - ``BrVirt``
     - Used inside the BTB only, never on a port
   * - ``exit_kind_e``
     - 0, 1, 2
     - ``ExitFall``, ``ExitTaken``, ``ExitIntr``
     - Fall-through exit, taken exit, block cut by a back-end redirect
       (never sent)
   * - ``exit_rec_e``
     - 0, 1, 2, 3
     - ``RecSlot0``, ``RecSlot1``, ``RecCorr``, ``RecNone``
     - Record of the exit branch
   * - ``corr_kind_e``
     - 0, 1, 2, 3
     - ``CorrMissedJump``, ``CorrMissedRet``, ``CorrFalseHit``,
       ``CorrWrongTarget``
     - Predecode correction kind
   * - ``flush_kind_e``
     - 0, 1, 2, 3
     - ``FlushNone``, ``FlushSfence``, ``FlushFencei``, ``FlushBoth``
     - Flush kind of a back-end redirect. Every value other than 0 requests
       the same context flush.

Every transfer is sampled on the rising edge of ``clk_i``. Valid-only ports
carry a transfer in every cycle whose valid bit is set. Only the fetch-target
port has flow control. The register bus adds a wait state only in the first
cycle after reset.

Clock and reset
---------------

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Description
   * - ``clk_i``
     - in
     - 1
     - The only clock, 400 MHz.
   * - ``rst_ni``
     - in
     - 1
     - Active-low asynchronous reset, released synchronously by the
       integrator.
   * - ``reset_pc_i``
     - in
     - 47
     - Static reset vector. Prediction starts here after the initialization
       walk.

While ``rst_ni`` is low no port accepts a transfer, and ``fetch_valid_o``
and ``pf_valid_o`` are low. Reset clears every control register to its reset value and every valid
bit, usefulness counter, confidence counter, latency average and return-stack
entry. The initialization walk then writes zero to every row of the bimodal
and tagged-table RAMs, one row per cycle in every bank at once.
``STATUS.INIT`` reads 1 and ``fetch_valid_o`` stays low until the walk ends.
The first block starts at ``reset_pc_i`` with ASID 0 in machine mode
(privilege 3).

The table below counts cycles from the first rising edge of ``clk_i`` at
which ``rst_ni`` is high, which starts cycle 1. The walk writes its 128 rows
from the release of ``rst_ni`` to the end of cycle 127. The later cycles hold
when no redirect is held and no context flush is requested during the walk.

.. list-table::
   :header-rows: 1

   * - Cycle
     - At the ports
   * - 127
     - Last cycle in which a read can be set up that returns ``STATUS.INIT``
       1. Its data are on ``prdata`` in cycle 128. A read set up in cycle 128
       or later returns 0.
   * - 129
     - The first block is looked up.
   * - 131
     - The first block is written into the FTQ.
   * - 132
     - First cycle in which ``fetch_valid_o`` can be high.

Inputs that arrive during the walk are handled as follows.

.. list-table::
   :header-rows: 1

   * - Port
     - During the walk
   * - Back-end redirect
     - Held. The latest PC, ASID and privilege win and flush kinds accumulate.
       The held redirect is applied in the cycle the walk ends, so prediction
       starts at its PC instead of the reset vector.
   * - Register bus
     - Accepted normally. Only the first cycle after reset adds a wait state.
   * - Resolve, retire, predecode, mispredict stream
     - Ignored. The FTQ is empty, so a legal back end sends none.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Type
     - Flow control
   * - ``fetch_valid_o``, ``fetch_ready_i``, ``fetch_o``
     - out, in, out
     - ``fetch_target_t``
     - valid/ready
   * - ``hint_o``
     - out
     - ``mp_hint_t [2]``
     - valid only, in the cycle of the block's fetch-target transfer
   * - ``pf_valid_o``, ``pf_ready_i``, ``pf_o``
     - out, in, out
     - ``prefetch_t``
     - valid/ready, withdrawn as given under *Instruction prefetch*
   * - ``predecode_i``
     - in
     - ``predecode_t``
     - valid only, one per cycle
   * - ``resolve_i``
     - in
     - ``resolve_t [2]``
     - valid only, two lanes
   * - ``retire_i``
     - in
     - ``retire_t [8]``
     - valid only, never back-pressured
   * - ``mp_stream_i``
     - in
     - ``mp_stream_t``
     - valid only
   * - ``be_redirect_i``
     - in
     - ``be_redirect_t``
     - valid only
   * - ``apb_i``, ``apb_o``
     - in, out
     - ``apb_req_t``, ``apb_rsp_t``
     - APB4, zero wait states
   * - ``events_o``
     - out
     - ``events_t``
     - one-cycle pulses

Fetch target
~~~~~~~~~~~~

A block is transferred when ``fetch_valid_o`` and ``fetch_ready_i`` are both
high. Blocks leave in FTQ order, and each block is sent exactly once. A
block that a repair truncates after it was sent is not sent again, because
its instructions up to the new exit were already requested. ``fetch_valid_o``
never depends combinationally on ``fetch_ready_i``. A block whose VPC walk has
not decided is not offered: ``fetch_valid_o`` stays low at its entry until
the cycle after the walk's decision, whatever ``fetch_ready_i`` does, so every
block leaves with its final target.

``fetch_valid_o`` can fall without a transfer. It is low in the cycle after a
back-end redirect, or after a mispredicting resolve or a correction that names
a live entry within its end offset, and in the cycle after that when a repair
follows. The block offered when it rises again can differ from the one
offered before.

.. list-table::
   :header-rows: 1

   * - Field
     - Width
     - Meaning
   * - ``ftq_idx``
     - 7
     - FTQ entry of the block. The decoder and back end quote it.
   * - ``start_pc``
     - 47
     - First halfword of the block. A block can start at any halfword.
   * - ``end_offset``
     - 4
     - Last halfword of the block in its region.
   * - ``straddle``
     - 1
     - The block's last instruction is a 32-bit instruction at offset 15
       (a predicted-taken exit, or a branch that a repair made the block's
       end). The I-cache must also deliver the first halfword of the next
       region.
   * - ``exit_kind``
     - 2
     - ``ExitTaken`` or ``ExitFall``.
   * - ``exit_slot``
     - 2
     - Record of the exit branch: ``RecSlot0`` or ``RecSlot1``, ``RecCorr``
       for an exit that a repair added before the block was sent, or
       ``RecNone`` when the block ends without a branch.
   * - ``exit_offset``
     - 4
     - Offset of the exit branch, or ``end_offset`` when there is none.
   * - ``target``
     - 47
     - Start PC of the next block: the predicted target of a taken exit, or
       the fall-through address.
   * - ``asid``, ``priv``
     - 16, 2
     - Translation context of the block.

A block ends at the first of these: its first predicted-taken branch, the
halfword before a third branch that the BTB knows in the region, or the end of
its 32-byte region. It therefore holds at most two predicted branches. A
32-bit instruction that crosses a region boundary belongs to the block that
holds its first halfword, and retires with that block's FTQ index.

Merge-point hint
~~~~~~~~~~~~~~~~

``hint_o[s]`` describes slot *s* of the block that is transferred on the
fetch-target port in the same cycle, and is valid only in that cycle. A hint
is decided when the block is written into the FTQ, for a conditional slot
whose confidence-cost decision selects merge-point prediction, whose
merge-point table entry hits, and whose confidence is at or above
``HINT.CONF``, while ``CTRL.MPP_EN`` is set. It is sent with the block's
transfer if ``CTRL.MPP_EN`` is still set and the slot's record is still valid
and not a false hit, so a repair that removes the slot before the transfer
drops its hint. A hint is sent at most once, like its block. Because
``valid`` is qualified by ``fetch_ready_i`` in the same cycle, a consumer
must not feed it back into ``fetch_ready_i``.

.. list-table::
   :header-rows: 1

   * - Field
     - Width
     - Meaning
   * - ``valid``
     - 1
     - The slot carries a hint.
   * - ``ftq_idx``
     - 7
     - FTQ entry, equal to ``fetch_o.ftq_idx``.
   * - ``offset``
     - 4
     - Offset of the branch in its region.
   * - ``merge_pc``
     - 47
     - Predicted merge point.
   * - ``distance``
     - 7
     - Predicted merge distance in instructions, 1 to 100.
   * - ``reg_vec``
     - 64
     - Registers that may be written before the merge point (bit *r* is
       register index *r*).

Instruction prefetch
~~~~~~~~~~~~~~~~~~~~

The prefetch port names the 64-byte lines that the blocks waiting in the FTQ
will need, so that the I-cache can fetch them before their fetch targets
arrive. The unit scans the FTQ from the fetch pointer towards the enqueue
pointer, one entry per cycle and at most ``PF.DIST`` entries ahead of the
fetch pointer, and offers at most one line per cycle. A block needs the line
of its start PC. A block with ``straddle`` set whose region is the upper half
of its line also needs the next line, which is offered after the first.

A request is transferred when ``pf_valid_o`` and ``pf_ready_i`` are both high.
``pf_valid_o`` is driven from a register and never depends on ``pf_ready_i``
in the same cycle. While ``pf_valid_o`` stays high, ``pf_o`` holds. The
I-cache may refuse any request for as long as it likes, and nothing else in
the unit waits for it. A request for a line that the I-cache already holds or
is already fetching should be taken and ignored.

A request that has not been taken is withdrawn: ``pf_valid_o`` falls without
``pf_ready_i``. This happens only for the following reasons, each in the cycle
given.

.. list-table::
   :header-rows: 1

   * - Cause in cycle *c*
     - ``pf_valid_o`` low from
   * - The fetch-target port transfers the request's block
     - *c* + 1
   * - A repair or back-end redirect squashes the request's entry. The
       squash takes place in the cycle after the request on the resolve,
       predecode or redirect port, the cycle in which the ``ftq_squash`` net
       of ``mbp_top`` shows it.
     - *c* + 1
   * - An overriding VPC walk decision removes the request's entry, which
       lies behind the waiting entry
     - *c* + 2
   * - The clear cycle of a context flush
     - *c* + 1
   * - ``CTRL.PF_EN`` reads 0 (the cycle after the access phase that clears it)
     - *c* + 1

The scan never returns to an entry it has passed, so a withdrawn request is
not offered again, except after ``CTRL.PF_EN`` is cleared and set again, which
restarts the scan at the fetch pointer. ``pf_valid_o`` is low for at least one
cycle after a withdrawal. An entry that is removed and then written
again by a younger block is scanned as a new entry. A walk that a context
flush drops removes its entry in the clear cycle, so the clear withdraws the
request.

The I-cache should treat a request as a hint. A request is made only for a
block that waits in the FTQ, and it reaches the port in the fourth cycle
after the block's FTQ write at the earliest, so a block that the fetch-target
port takes within three cycles of its write gets none. The second line of a
block in the last line of the address space wraps to line 0, and the I-cache
drops a request that fails translation.

.. list-table::
   :header-rows: 1

   * - Field
     - Width
     - Meaning
   * - ``line``
     - 42
     - Line address, bits 47:6 of the virtual address.
   * - ``asid``, ``priv``
     - 16, 2
     - Translation context of the block that needs the line.
   * - ``ftq_idx``
     - 7
     - FTQ entry of that block. For the second line of a straddling block it
       names the same entry.

The unit keeps the last eight lines that the I-cache took, with their ASID
and privilege, and drops a line equal to one of them or to the request
waiting on the port. The comparison uses the filter as it stands at the
start of the cycle, so a line taken in the same cycle is compared through
the request that holds it. A line dropped this way counts ``pf_filtered``. The
filter is emptied by the clear cycle of a context flush and while
``CTRL.PF_EN`` reads 0.

Predecode correction
~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Field
     - Width
     - Meaning
   * - ``valid``
     - 1
     - A correction is presented.
   * - ``ftq_idx``, ``offset``
     - 7, 4
     - Block and halfword of the instruction concerned.
   * - ``kind``
     - 2
     - ``CorrMissedJump``, ``CorrMissedRet``, ``CorrFalseHit`` or
       ``CorrWrongTarget``.
   * - ``br_type``
     - 3
     - Decoded branch type (``br_type_e``).
   * - ``rvc``
     - 1
     - The instruction is 16 bits long.
   * - ``target``
     - 47
     - Decoded target. For a false hit, the restart PC: the first
       instruction boundary after the falsely predicted instruction.

The kinds have these effects on the block.

.. list-table::
   :header-rows: 1

   * - Kind
     - Effect
   * - Missed jump
     - A direct jump or call at ``offset`` that the block did not predict
       becomes its taken exit with ``target``.
   * - Missed return
     - A return at ``offset`` becomes the taken exit. Its target is the
       return-stack top saved with the block.
   * - False hit
     - The predicted branch at ``offset`` is removed, and the block ends with
       a fall-through exit just before ``target``. Prediction restarts at
       ``target``. A restart PC at offset 1 of the next region sets
       ``straddle``.
   * - Wrong direct target
     - Applies only when the branch at ``offset`` is the block's taken exit.
       Its target, type and RVC bit are replaced by the decoded ones, so
       training rewrites the whole BTB entry. Otherwise the correction is
       ignored.

Resolve
~~~~~~~

Two lanes, each with the fields below. A branch can be resolved more than
once and in any order, including branches on the wrong path.

.. list-table::
   :header-rows: 1

   * - Field
     - Width
     - Meaning
   * - ``valid``
     - 1
     - A branch is resolved.
   * - ``ftq_idx``, ``offset``
     - 7, 4
     - Block and halfword of the branch.
   * - ``br_type``, ``rvc``
     - 3, 1
     - Branch type and length.
   * - ``taken``, ``target``
     - 1, 47
     - Outcome. ``target`` is meaningful when ``taken`` is set.
   * - ``mispredict``
     - 1
     - The block's shape was wrong at this branch (direction, or target of a
       taken exit, or a taken branch that the block did not predict).

A resolve of a live block, or of a block in the cycle of its transfer,
records the branch's resolve latency, the cycles from the block's enqueue to
the resolve, saturated at 255. The latency is kept only for a branch that the
block holds in a record (one of its two slots, or an exit that a repair
added), and a resolve that wins a repair keeps it in the
new exit's record. A later resolve of the same branch replaces the value, and
a predecode correction that repairs at the branch clears it. A resolve with
``mispredict`` set repairs the block as described under *Repair*.

Retire
~~~~~~

Eight lanes in program order, lane 0 oldest. Lanes need not be contiguous.

.. list-table::
   :header-rows: 1

   * - Field
     - Width
     - Meaning
   * - ``valid``
     - 1
     - An instruction retires.
   * - ``pc``
     - 47
     - Its PC.
   * - ``ftq_idx``
     - 7
     - Its block.
   * - ``last``
     - 1
     - It is the last instruction of its block, so the block commits.
   * - ``rd_valid``, ``rd``
     - 1, 6
     - Destination register written, if any.

Up to eight blocks commit per cycle. Retirement is never back-pressured.

Retirements name blocks in FTQ order. The first valid lane names the oldest
uncommitted block. Each later valid lane names the same block as the valid
lane before it, or the next block when that lane has ``last`` set. Only a
lane with ``last`` set moves the FTQ on to its next block.

A block can hold no instruction start (a prediction into the second halfword
of a 32-bit instruction), so no retirement can name it. The back end must
redirect to the next instruction once that block is the oldest uncommitted
block, which removes it with every younger block (see *Repair*).

Mispredict stream
~~~~~~~~~~~~~~~~~

After a mispredicted conditional branch the back end streams the squashed
wrong-path instructions, oldest first. The start beat can arrive in the cycle
of the mispredicting resolve or later, and always before the first data beat
of its stream.

.. list-table::
   :header-rows: 1

   * - Field
     - Width
     - Meaning
   * - ``valid``
     - 1
     - A beat is presented.
   * - ``start``
     - 1
     - Start beat. Only ``br_pc``, ``ftq_idx``, ``cond`` and ``last`` are
       read.
   * - ``last``
     - 1
     - Last beat of the stream. A start beat with ``last`` set has no
       instructions.
   * - ``br_pc``, ``ftq_idx``, ``cond``
     - 47, 7, 1
     - Mispredicted branch, its block, and whether it is conditional.
   * - ``insn[i]``
     - 8 x 55
     - Data beat: ``valid``, ``pc``, ``rd_valid``, ``rd`` of up to eight
       wrong-path instructions in program order.

A beat is either a start beat or a data beat. The valid instructions of a
data beat can sit in any lanes, lower lanes holding older instructions. Every
start beat ends the stream before it, and a data beat that arrives while no
stream is open is ignored. The back end sends a start beat for every
mispredict, and only those with ``cond`` set start a merge-point episode.

Back-end redirect
~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Field
     - Width
     - Meaning
   * - ``valid``
     - 1
     - A trap, interrupt, fence refetch or ``satp`` write redirects fetch.
   * - ``pc``
     - 47
     - Restart PC.
   * - ``asid``, ``priv``
     - 16, 2
     - Context from the restart on.
   * - ``flush``
     - 2
     - ``FlushNone``, ``FlushSfence`` (SFENCE.VMA of any form) or
       ``FlushFencei``.

Port rules
----------

The I-cache, decoder and back end must obey three rules. The testbench
asserts each of them.

1. No port carries an instruction or branch that a mispredict, correction or
   redirect presented in an earlier cycle has squashed.
2. The wrong-path stream of a mispredict starts with the squash, and its last
   beat arrives before any instruction younger than the branch retires. If
   the rule is broken, the unit abandons the merge-point episode and counts
   ``episode_abandoned``.
3. A back-end redirect takes effect after every retirement presented up to
   and including its own cycle. It carries no FTQ position, because the FTQ
   knows the last retired instruction.

Repair
------

A repair is started by a resolve with ``mispredict`` set, by a predecode
correction or by a back-end redirect. It squashes every younger FTQ entry and
the pipeline, restores the history and return stack from the block's
checkpoint, corrects the block and restarts prediction. The corrected next
block reaches the first stage in the third cycle after the request. While the
FTQ is full, its lookup waits in the first stage until an entry is free.

A resolve or correction at offset *o* truncates its block at *o*:

- Taken: the branch becomes the taken exit with the resolved or decoded
  target.
- Not taken: the block ends just after the branch with a fall-through exit,
  and the next block starts at the branch's PC plus its length.

Predicted branches after *o* are removed from the block. A branch that was
not one of the two predicted slots is kept in a third record of the entry, so
every branch of the block still trains once.

A back-end redirect cuts the block that holds the last retired instruction
*L* just after *L*. That block commits with an interrupted exit, and only its
branches up to *L* train. The history and return stack return to the state
before the block. If *L* was the last instruction of its block, that block
has already committed. It is neither committed nor trained again, and the
history and return stack return to the state after its exit. In both cases
every uncommitted block younger than the cut is removed and prediction
restarts at the redirect PC. The FTQ keeps the block that holds the last
retired instruction until a younger instruction retires, so the state of that
block is always available. A redirect that arrives before any instruction has
retired since reset removes every block, and the history and return stack
return to their reset state (empty history, return-stack pointer and top
zero).

Requests that meet
------------------

Where requests can meet on one FTQ entry, table row, register or episode, the
outcome is fixed as follows.

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - Back-end redirect and any resolve or correction in one cycle
     - The redirect wins. The others are dropped.
   * - Two resolves and a correction that all mispredict in one cycle
     - The oldest by FTQ age wins, then the lowest offset. When two requests
       name the same branch, lane 0 wins over lane 1 and a resolve over the
       correction. The others are dropped, and the back end resolves them
       again if they are still live.
   * - A repair for a younger branch, then one for an older branch
     - The older one repairs again and squashes the younger repair's work.
   * - A request naming an entry that is not live
     - Ignored.
   * - A request whose offset lies beyond the entry's current end offset
     - Ignored.
   * - A resolve or correction in the cycle its block is transferred
     - No repair, because the entry is live only from the next cycle. A
       resolve of a branch that the block holds in a record still records
       its latency, and with ``mispredict`` set it also marks the record as
       mispredicted for training. A decoder or back end that has not yet
       received the block cannot send such a request.
   * - Two resolves of one branch in one cycle
     - Both record the same latency. Only a lane with ``mispredict`` set can
       repair, and lane 0 wins when both have it.
   * - Two resolves of one entry in different cycles
     - The later one is checked against the entry as the earlier one left
       it. A resolve at an offset that an earlier repair placed beyond the
       end records no latency and repairs nothing.
   * - Resolve with ``mispredict`` clear
     - Records latency only. The shape is unchanged.
   * - Commit of a block and a repair of a younger block in one cycle
     - Both take effect.
   * - A resolve or correction in the cycle in which its block's last
       instruction retires
     - No repair, because the entry is no longer live in that cycle. The
       block commits and trains with its predicted exit. A back end must
       resolve a mispredicted branch in a cycle before the branch retires,
       or else redirect with ``be_redirect``.
   * - Retirements and a repair in one cycle, every retiring instruction
       older than the repaired branch
     - Both take effect. The retirements commit their blocks, and the
       repair squashes only the entries younger than its own.
   * - Training write and lookup of the same table row in one cycle
     - The lookup sees the value before the write.
   * - Two committed blocks' bimodal steps on one bimodal row
     - The row ends with both blocks' kept steps, applied in commit order,
       and keeps every other write made to it in between, a VPC training
       walk's included. A step that the recorded counter leaves out
       (microarchitecture guide, *TAGE*, *Update*) and an operation that is
       refused (``train_drop``) change nothing. The younger operation takes the row from the older one
       when that one is still queued as it enters. Otherwise it reads the
       row, or, while the bimodal queue holds four or more operations, takes
       it from the training unit's last 32 bimodal writes. An operation whose
       block was looked up more than 32 bimodal writes before it entered
       always reads (microarchitecture guide, *Training*).
   * - Micro-BTB write and lookup of the same start PC
     - A write requested in cycle *w* (at s3, or in the decision cycle of an
       overriding walk) is not seen by a lookup in cycle *w* and is seen by
       every lookup from cycle *w* + 1 on. It is applied in cycle *w* + 1,
       search for a hitting entry included. A lookup of another start PC in
       that cycle sees the table before the write, so an entry that the
       write replaces through the round-robin pointer still hits in cycle
       *w* + 1 (microarchitecture guide, *Micro-BTB*).
   * - Two micro-BTB writes for one start PC in consecutive cycles
     - The second finds the entry that the first took and overwrites it.
   * - Micro-BTB write and context flush
     - None is requested in the clear cycle. A write requested in the cycle
       before it is dropped by the clear, and the round-robin pointer moves
       as if the write had landed. The clear does not move the pointer.
   * - Usefulness aging pulse and a usefulness write to one tagged-table row
       in one cycle
     - The write lands, and the pulse clears its bit plane in the written
       value too, so the plane is clear in every way of the row. A lookup
       in that cycle sees the row before both.
   * - Training read and lookup of the same row in one cycle
     - Both get the same RAM row from one access. Valid bits and usefulness
       come from separate samples, and a BTB usefulness write decided in the
       cycle before is seen by the training read only (microarchitecture
       guide, *Training*).
   * - Lookup and VPC walk read in one bank in one cycle
     - The walk reads. The lookup is not issued and repeats one cycle later
       (``lookup_replay``).
   * - Training steal of the bank in which a lookup would read virtual slot
       1 beside it
     - The lookup repeats one cycle later (``lookup_replay``). Training
       takes no bank in a cycle after one in which ``vpc_active`` is set, so
       a walk's later reads never wait.
   * - A walk decides after its block has left the third stage, on the
       target that the younger blocks followed
     - The block's entry is finalised with the target and ``meta.vpc``, and
       nothing is restarted. The fetch port can send the entry from the
       next cycle.
   * - A walk decides after its block has left the third stage, on another
       target (also when no slot wins and slot 0's BTB target differs)
     - The entry is finalised with the walk target. Every FTQ entry behind
       it and every block in the pipeline are removed, the history and
       return stack are restored from the block's checkpoint with its exit
       and the walk target applied, and prediction restarts at the walk
       target in the next cycle.
   * - A walk decides in its block's third-stage cycle, or the third-stage
       exit is another branch than the second-stage exit
     - The third stage overrides by its usual rule, with the walk target
       when the walk has decided and the target that the second stage gave
       the branch otherwise.
   * - The fetch port is ready while the next entry waits for its walk
     - Nothing is sent until the cycle after the walk's decision.
   * - A resolve, correction or redirect while an entry waits for its walk
     - Such a request can only name a sent entry, which is older than the
       waiting one. Its squash removes the waiting entry and ends the walk
       in that cycle. A walk that decides in the request cycle, before the
       squash, finalises its entry, and an override then also restores,
       restarts and writes the micro-BTB. A decision from the squash cycle
       on has no effect, and nothing of the walk reaches the FTQ or the
       micro-BTB. No block is written into the FTQ after the request cycle
       up to and including the restart cycle, so no new entry waits in that
       time. A redirect with a flush kind removes the waiting entry by its
       squash, and its flush sends no drop.
   * - A block that may walk (micro-BTB miss, cached indirect exit, set
       walk bit or repeat) reaches the first stage during a walk
     - Its lookup is not issued until the cycle after the one in which the
       walk decides or ends without a decision (microarchitecture guide,
       *VPC indirect unit*).
   * - A block whose slots start a walk reaches the second stage, and the
       first stage did not treat it as a block that may walk (also during a
       walk)
     - The block is repeated from the first stage as a block that may walk
       and starts its walk after the repeated lookup
       (microarchitecture guide, *VPC indirect unit*). No block waits in
       the second stage for an older walk.
   * - Restart or context flush during a VPC walk
     - The walk is aborted and nothing of it reaches the FTQ. A walk that
       has not decided by the clear cycle of a context flush ends there. If
       its block has been written, the clear removes its entry and every
       entry behind it, and the block is predicted again from its start PC
       once prediction resumes. A walk that decides while the flush holds
       prediction finalises its entry as under ``hold``.
   * - ``CTRL.VPC_EN`` cleared during a VPC walk
     - The bit is read when a walk starts. A started walk goes on and
       finalises its entry.
   * - ``CTRL.UBTB_EN`` written during a VPC walk
     - The micro-BTB write of an overriding walk reads the bit in the
       decision cycle, which is its request cycle.
   * - ``CTRL.TAGE_EN`` written during a VPC walk
     - Each virtual slot takes the bit as it stands in the cycle after the
       slot's read, so slots read before and after the write can differ.
   * - ``CTRL.MPP_EN``, ``HINT.CONF`` or ``LATENCY.THRESHOLD`` written while
       an entry waits for its walk
     - The decision and hint made at the entry's FTQ write stand, because
       the finalise write does not decide again. The hint is sent only if
       ``CTRL.MPP_EN`` is set in the cycle of the transfer.
   * - ``CTRL.RAS_EN``, ``CTRL.UPDATE_MAX``, ``LATENCY.WEIGHT`` or
       ``TRAIN.STARVE`` written during a VPC walk
     - The walk does not read them. An operation that the walk holds back
       counts toward the limit as usual.
   * - ``hold`` during a VPC walk
     - While the block is in the second or third stage, the walk is aborted
       and the block is predicted again once prediction resumes. Once the
       block has been written, the walk goes on and finalises its entry.
   * - FTQ full when the walked block reaches the third stage
     - The walked block is predicted again from its start PC, walk
       included.
   * - FTQ full when a VPC walk decides
     - The entry is finalised, because the finalise write takes no entry.
   * - Training and lookup need the same bank
     - The lookup wins until a training operation has waited
       ``TRAIN.STARVE`` cycles. That operation then takes the bank for one
       cycle and the lookup repeats one cycle later (``lookup_replay``,
       ``train_starve``).
   * - ``TRAIN.STARVE`` written while operations wait
     - Waiting operations keep their counts. The new limit is compared with
       every count from the second cycle after the access phase, so an
       operation whose count already reaches a lowered limit takes priority
       in that cycle, and one below a raised limit loses it.
   * - Two committed instances of one branch before either trains
     - Both train. Each update is computed from the row as it is read at
       training time.
   * - A training queue is full
     - The new operation is dropped and ``train_drop`` is counted.
   * - A training read or write and a VPC prediction walk's read in one bank
       in one cycle, including a training write to the set the walk reads
     - Training waits. The walk reads the value before the write, and the
       write lands in a later cycle.
   * - A VPC training operation and a full queue
     - The operation waits and is not counted as a drop. Training of later
       blocks waits with it.
   * - Two committed instances of one indirect branch that mispredict to one
       new target
     - The first places the target in a slot. The second finds it there and
       raises that slot's usefulness.
   * - JRS or latency-table write and an s3 decision that reads the same
       entry in one cycle
     - The decision sees the value before the write.
   * - A repair that removes a slot with a hint before its block is sent
     - The hint is dropped. The block is sent without it.
   * - Merge insert, confidence update and update-list check on one
       merge-point entry in one cycle
     - The insert is written. Every confidence update on the entry is
       dropped and counted as ``update_drop``. The check sees the entry as it
       was before the insert, so the retiring branch still takes a list entry.
       That list entry is removed in the next cycle, counts one
       ``update_drop`` and is free from the cycle after.
   * - Merge insert with the merge PC, distance and register vector that the
       entry already holds, and a confidence update on that entry
     - The entry is not written and keeps its generation. The confidence
       update is applied.
   * - Two update-list outcomes on one merge-point entry in one cycle
     - Both apply as one write of their sum.
   * - A start beat while an episode is live
     - The old episode ends. The new branch starts a new one if ``cond`` and
       ``CTRL.MPP_EN`` are set.
   * - A start beat in the cycle its own branch retires, or after it
     - The episode starts with the branch retired, and later retirements
       are its correct-path steps. If an instruction younger than the branch
       retired before the start beat's cycle, the episode is abandoned and
       ``episode_abandoned`` is counted, at the start beat or when the
       branch's block commits (microarchitecture guide, *Wrong-path
       buffer*).
   * - A back-end redirect that removes a mispredicted branch whose episode
       still waits for it
     - The episode ends in the cycle the cut block commits (its last
       retirement, with ``last`` set, lies below the branch PC), and
       ``episode_abandoned`` is not counted.
   * - ``CTRL.MPP_EN`` cleared while an episode is live
     - The episode goes on and can insert its merge. From the cycle after
       the access phase a start beat starts no episode, although it still
       ends the live one, and no hint is sent, also for blocks already in the
       FTQ. The update list goes on, so slots recorded with a merge-point
       entry still become candidates and their outcomes still change
       confidence.
   * - A context flush while a merge insert is on its way to the table
     - The insert is written only if its write cycle, the cycle after it
       appears on ``mp_insert``, comes before the clear cycle. A merge
       found by the retirements of the clear cycle or of the two cycles
       before it does not appear on ``mp_insert`` at all.
   * - A context flush while a merge-point episode is live
     - The episode ends in the clear cycle, and ``episode_abandoned`` is not
       counted. The retirements of the clear cycle are not probed.
   * - A start beat in the clear cycle of a context flush
     - The beat is dropped. It starts no episode, counts no
       ``episode_abandoned``, and the data beats of its stream are ignored.
   * - Update-list work at a context flush
     - In the clear cycle the list entries, the candidates of the
       retirements of that cycle and the cycle before, and the outcomes not
       yet applied are discarded. None of them counts ``update_drop``,
       ``mp_conf_up`` or ``mp_conf_down``. A slot recorded before the clear
       whose branch retires later counts one ``update_drop``, because its
       way is no longer valid.
   * - Context flush requested while training is in flight
     - Prediction is held until every block committed before the flush has
       trained and its writes have landed, then the tables are cleared.
   * - A repair or redirect while a context flush holds prediction
     - It takes effect, and its block reaches the first stage in the cycle
       after the flush releases prediction.
   * - A context flush clear and the restart of a repair
     - The later one wins. A restart in any cycle after the clear cycle
       restores its block's return-stack pointer and top entry, even for a
       block written before the flush. A restart before the clear or in the
       clear cycle is overridden, and the clear resets the return stack.
   * - A request in the cycle after a repair of the same entry
     - It is checked against the entry as that repair leaves it, although
       the repair's entry write lands only later. A resolve of the same
       branch with ``mispredict`` clear records its latency after the
       repair's write, so its value replaces the one that the repair kept.
   * - Software flush and a back-end flush together, or a second request
       before the clear cycle
     - Merged into one flush.
   * - A flush request in the clear cycle of another
     - It starts a flush of its own, which drains and clears again, because
       blocks committed just before it may not have trained.
   * - A write to ``CTRL.UBTB_EN``, ``CTRL.TAGE_EN`` or ``CTRL.RAS_EN``
       while blocks are in flight
     - A block looked up in the cycle after the access phase or later is
       predicted with the new value throughout. A block already in s2 or s3
       reads each bit in the stage that uses it, so it can follow the old
       value in one stage and the new value in a later one. ``UBTB_EN`` is
       read at s1 for the hit and in the request cycle of each micro-BTB
       write.
       ``RAS_EN`` is read at s1 for a cached return and at s2 for a return
       found in the BTB. ``TAGE_EN`` is read at s2, where it selects the
       provider that the metadata keeps, and at s3, where it applies the
       tagged directions. Training reads none of the three, so every block
       trains its tables from its metadata whatever the bits are.
   * - A write to ``CTRL.VPC_EN`` while blocks are in flight
     - The bit is read at s1 (whether the block may walk and virtual slot 1
       is read beside the lookup), at s2 (whether an indirect exit uses the
       micro-BTB target, is compared by the tagged tables, and starts a walk
       or, when s1 did not treat the block as one that may walk, is
       repeated), and by training
       in the cycle the commit reader takes a block. A block with a walked
       indirect exit trains through its virtual slots only if the bit is set
       in that cycle.
   * - Register write and a counter increment in one cycle
     - Counters are read-only. A write to them is refused with ``pslverr``.
   * - The fetch-target port transfers a block in the cycle its prefetch
       request is taken
     - Both transfers take place and ``pf_taken`` counts.
   * - The fetch-target port transfers a block whose prefetch request waits
       without ``pf_ready_i``
     - The request is withdrawn from the next cycle and ``pf_withdrawn``
       counts. A straddling block's second line, not yet offered, is not
       offered.
   * - A repair or back-end redirect while the prefetch scan reads, holds or
       offers a squashed entry
     - A read made for the entry in the squash cycle or before it is dropped
       without a request, and a waiting request is withdrawn from the next
       cycle. The scan restarts at the squash point, so the next request
       names a block written into the FTQ after the repair.
   * - A VPC walk's decision removes entries that the prefetch scan has read
       or offered
     - The FTQ's enqueue pointer moves back in the next cycle, and the
       prefetch unit sees the removal then. A read for a removed entry is
       dropped and a waiting request is withdrawn from the second cycle after
       the decision. The scan pointer moves back to the enqueue pointer.
   * - The clear cycle of a context flush while a prefetch request waits
     - The request is withdrawn from the next cycle, a read in flight is
       dropped and the filter is emptied. The scan pointer stays, so entries
       that the scan has passed are not offered again.
   * - A write that clears ``CTRL.PF_EN`` while a prefetch request waits
     - The request is withdrawn from the second cycle after the access phase,
       a read in flight is dropped and the filter is emptied. While the bit
       is clear the scan pointer follows the fetch pointer, so a scan that the
       bit restarts begins at the fetch pointer.
   * - A write that lowers ``PF.DIST`` while a prefetch request waits
     - Nothing is withdrawn. The scan reads no entry at or beyond the new
       distance.
   * - The FTQ is empty or full
     - An empty FTQ gives the scan nothing to read. A block's copy reaches
       the prefetch unit in the cycle after the block is written into the
       FTQ, and ``pf_valid_o`` rises for its line three cycles after that at
       the earliest. With
       the FTQ empty and ``fetch_ready_i`` high, the block leaves by the
       fetch-target port first and no request is made for it. A full FTQ is
       scanned up to ``PF.DIST`` entries ahead of the fetch pointer.
   * - The scan passes FTQ entry 127
     - Pointers carry a wrap bit, and the scan goes on at entry 0.
   * - A straddling block whose region is the upper half of its line
     - Two requests with the same ``ftq_idx``, the block's line first and the
       next line in a later cycle. Each is filtered and withdrawn on its own.
   * - An ASID or privilege change in mid-stream
     - Each request carries the ASID and privilege of its own block. A filter
       entry matches only a line with the same ASID and privilege, so the
       same line is offered again under the new context.
   * - A prefetch request taken in the cycle of the filter's clear
     - ``pf_taken`` counts and the filter is empty in the next cycle.

Context flush
-------------

A back-end redirect with a flush kind other than ``FlushNone``, or a write of
1 to ``CTRL.FLUSH``, requests a context flush. Prediction is held, the unit
waits until every block committed before the request has trained and its
writes have landed, and then in one cycle it clears every valid bit of the
main BTB, micro-BTB and merge-point table, resets the return stack, ends the
merge-point episode and clears the update list. ``STATUS.FLUSH`` reads 1
while the flush is in progress. An ASID-selective SFENCE.VMA flushes
everything, because the ASID tags already separate contexts.

A write of ``CTRL.FLUSH`` requests the flush in its access phase, and a
back-end redirect two cycles after it arrives. Prediction is held from the
cycle after the request. The clear cycle follows the first cycle in which no
committed block waits for the commit reader and training is idle, so it
comes two cycles after the request at the earliest. Prediction resumes in the
cycle after the clear cycle. ``STATUS.FLUSH`` reads 1 from the cycle after
the request up to and including the clear cycle.

The clear does not cancel a repair. Every repair restores the return stack
from its block's checkpoint with the block's final exit applied, whatever the
block's age, so a restart after the clear cycle leaves the return stack as
that block left it. A restart that comes while the flush still holds
prediction, or in the clear cycle, is overridden by the clear.

Registers
---------

The register bus is APB4 with 32-bit data and a 12-bit byte address. Every
access completes in its access phase with ``pready`` high. ``pready`` is low
only while ``rst_ni`` is low and in the first cycle after it rises. A
misaligned address counts as unmapped, and ``pprot`` is ignored. ``pstrb`` selects the
bytes written. An access to an unmapped address, or a write to a read-only
register, returns ``pslverr`` and changes nothing. A read returns the
register as it stood in the setup phase of the transfer, because the read
data are registered there. A read set up while ``rst_ni`` is low waits in its
access phase until ``pready`` rises and returns the register as it stood in
the first cycle after reset, which is its reset value (``STATUS`` reads 0x1
while the initialization walk runs). ``sw/mbp_regs.h`` gives the same map for software.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Fields (reset value)
   * - 0x000
     - ``CTRL``
     - RW
     - [0] ``UBTB_EN`` (1), [1] ``TAGE_EN`` (1), [2] ``VPC_EN`` (1),
       [3] ``RAS_EN`` (1), [4] ``MPP_EN`` (1), [5] ``UPDATE_MAX`` (0),
       [6] ``PF_EN`` (1), [8] ``FLUSH`` (write 1 to request a context flush, reads 0)
   * - 0x004
     - ``LATENCY``
     - RW
     - [11:0] ``THRESHOLD`` (0x280, 40.0 cycles in 8.4 fixed point),
       [19:16] ``WEIGHT`` (3)
   * - 0x008
     - ``HINT``
     - RW
     - [2:0] ``CONF`` (4), the lowest merge-point confidence that sends a
       hint
   * - 0x00C
     - ``TRAIN``
     - RW
     - [7:0] ``STARVE`` (16), cycles a training operation waits, held back
       by the lookup, a walk or other operations of its queue, before it
       takes its bank from the lookup and goes first in its queue
   * - 0x010
     - ``STATUS``
     - RO
     - [0] ``INIT`` (1) initialization walk in progress, [1] ``FLUSH`` (0)
       context flush in progress
   * - 0x014
     - ``PF``
     - RW
     - [6:0] ``DIST`` (32), how far ahead of the fetch pointer the prefetch
       scan may read. An entry is scanned only while it is fewer than
       ``DIST`` entries from the fetch pointer, the entry at the fetch pointer
       being at distance 0. A value of 0 acts as 1.
   * - 0x100 + 4 *i*
     - ``EVENT[i]``
     - RO
     - 32-bit count of event *i* (0 to 28), wrapping. Reset 0.

The merge-point fields act at these points. ``LATENCY.THRESHOLD``,
``HINT.CONF`` and ``CTRL.MPP_EN`` are read by the decision in the cycle a
block is written into the FTQ. ``CTRL.MPP_EN`` is read again in the cycle of
the block's transfer, and in the cycle a start beat arrives, which starts an
episode only while it is set. ``LATENCY.WEIGHT`` is read in the cycle a
latency average is written, one cycle after the commit handshake of the block
that trains it. ``CTRL.UPDATE_MAX`` is read in the cycle after an insert
appears on the ``mp_insert`` net, when the table compares the insert with the
entry it hits. A write takes effect in the cycle after its access phase.

``CTRL.PF_EN`` and ``PF.DIST`` are read by the prefetch unit in every
cycle, so a write acts on the scan and on a waiting request from the cycle
after its access phase. Lowering ``PF.DIST`` stops the scan at the new
distance but withdraws nothing, and a request or a read already made for an
entry beyond it goes on as usual.

Unlisted bits read 0 and ignore writes. A disabled feature falls back as
follows: without the micro-BTB, the first stage predicts sequential blocks;
without TAGE, the bimodal table gives every direction; without the return
stack, returns take the BTB target; without VPC, indirect jumps take the BTB
target; without merge-point prediction, no hint is sent and no episode
starts.

Events
------

Every event reaches the control unit from its unit and is registered there.
In the cycle after it arrives, the bit of ``events_o`` is set and
``EVENT[i]`` adds the event at the end of the cycle. A read set up in the
cycle in which ``events_o`` shows an event returns the count without it. The
*Delay* column of the table gives the cycle in which the bit is set, counted
from the cause of the event (1 is the cycle after the cause). Units that
register an event before they pass it on give it a longer delay.

Every event except 12 and 19 to 21 occurs at most once per cycle and sets its
bit once per occurrence. Events 12 and 19 to 21 can occur several times in
one cycle, and they reach the control unit only as counts. ``EVENT[i]`` adds
the whole count in the cycle in which the bit is set, and the bit is set when
the count is not zero, as one pulse for the cycle. The counters are
therefore exact at any rate, and ``events_o`` shows the cycles with
occurrences, not their number.

Event 0 is the most significant bit of ``events_t``.

.. list-table::
   :header-rows: 1

   * - *i*
     - Field
     - Counted when
     - Delay
   * - 0
     - ``block_enq``
     - A block is written into the FTQ. A finalise write is not counted.
     - 1 after the FTQ write
   * - 1
     - ``fetch_sent``
     - A fetch-target transfer takes place.
     - 2 after the transfer
   * - 2
     - ``ubtb_hit``
     - The micro-BTB hits in the first stage.
     - 1 after the lookup
   * - 3
     - ``s2_override``
     - The second stage overrides the first.
     - 1 after the second-stage cycle
   * - 4
     - ``s3_override``
     - The third stage overrides an earlier stage, or a VPC walk overrides
       after its block has been written.
     - 1 after the FTQ write of the third stage, or after the walk's
       decision
   * - 5
     - ``remainder``
     - The second stage builds a remainder block.
     - 1 after the second-stage cycle
   * - 6
     - ``lookup_replay``
     - A lookup repeats because training took its bank, a VPC walk read it,
       or training took the bank of its virtual slot 1.
     - 1 after the refused lookup
   * - 7
     - ``mispredict``
     - A resolve repairs a block.
     - 4 after the resolve
   * - 8
     - ``correction``
     - A predecode correction repairs a block.
     - 4 after the correction
   * - 9
     - ``be_redirect``
     - A back-end redirect is applied.
     - 4 after the redirect. A redirect held through the initialization
       walk counts from cycle 127 of *Clock and reset*.
   * - 10
     - ``context_flush``
     - A context flush clears the tables.
     - 1 after the clear cycle
   * - 11
     - ``block_commit``
     - The commit reader takes a committed block for training, which happens
       at most once per cycle.
     - 2 after the commit reader takes the block
   * - 12
     - ``train_drop``
     - A training queue refuses an operation. Up to ten operations, one per
       queue, can be refused in one cycle, and the counter adds them all.
     - 1 after the refusal, which the ``train_drop`` net names in its own
       cycle
   * - 13
     - ``train_starve``
     - Training takes a bank for an operation at the starvation limit,
       whether or not the lookup of that cycle reads the bank.
     - 1 after the cycle in which training holds the bank
   * - 14
     - ``vpc_walk``
     - A block starts a VPC walk at the second stage and moves on to the
       third.
     - 1 after the second-stage cycle
   * - 15
     - ``vpc_new_target``
     - A VPC training walk finds a target in none of the eight slots.
     - 2 after the training walk's decision
   * - 16
     - ``hint_sent``
     - A fetch-target transfer carries a hint. A transfer with hints on both
       slots counts once.
     - 2 after the transfer
   * - 17
     - ``merge_found``
     - A merge point is found and its insert appears on ``mp_insert``. An
       insert that a context flush then keeps out of the table still
       counts.
     - 1 after the insert appears on ``mp_insert``, which is 3 after the
       retirement that found the merge
   * - 18
     - ``episode_abandoned``
     - An episode ends because the port rule was broken.
     - 3 after the retirement or start beat that breaks the rule
   * - 19
     - ``update_drop``
     - An update-list candidate, list entry or confidence update is
       dropped. Work that a context flush discards is not counted.
     - 2 after the occurrence, 1 after ``mpt_change`` shows it
   * - 20
     - ``mp_conf_up``
     - A right update-list outcome is applied to the merge-point table.
     - 2 after the occurrence, 1 after ``mpt_change`` shows it
   * - 21
     - ``mp_conf_down``
     - A wrong update-list outcome is applied to the merge-point table.
     - 2 after the occurrence, 1 after ``mpt_change`` shows it
   * - 22
     - ``ftq_refuse``
     - The third stage holds a block that is ready to be written (not
       aborted, not cancelled by a restart, flush or walk override) and the
       FTQ is not ready for it.
     - 2 after the refusal
   * - 23
     - ``ftq_refuse_train``
     - An ``ftq_refuse`` cycle in which at least one committed block waits
       for the commit reader.
     - 2 after the refusal
   * - 24
     - ``ftq_full_train``
     - An ``ftq_refuse_train`` cycle in which the FTQ is full, counted from
       the oldest entry that training has not accepted. A refusal that only
       an open repair causes is not counted, because the block refused then
       is on the wrong path.
     - 2 after the refusal
   * - 25
     - ``pf_taken``
     - A prefetch request is transferred.
     - 2 after the transfer
   * - 26
     - ``pf_filtered``
     - The prefetch filter drops a line.
     - 2 after the drop
   * - 27
     - ``pf_withdrawn``
     - A prefetch request is withdrawn: ``pf_valid_o`` was high without
       ``pf_ready_i`` and falls in the next cycle.
     - 2 after the last cycle in which ``pf_valid_o`` is high
   * - 28
     - ``pf_waiting``
     - ``pf_valid_o`` is high and ``pf_ready_i`` low.
     - 2 after that cycle

Reference model synchronization
-------------------------------

A transaction-level model can follow the unit at two points. The first is the
cycle in which each block's lookup is issued (the block leaves the first
stage). At that point the model's history and return stack must equal the
unit's, and the model computes the block's shape, metadata and hints from its
own tables. The history checkpoint that the lookup carries (the ``lookup``
net of ``mbp_top``, field ``hist``) is the place where a testbench observes
the speculative history. The second is each table write as it reaches its RAM or flops.
The model applies its own update for the same committed block to its copy of
the row and compares the written value bit for bit. Lookups that read a row
in the cycle of a write see the value before the write, and the model must
order its copy the same way.

Training writes every row in commit order. A block that passes a VPC training
walk (microarchitecture guide, *VPC training*) shares no row with the walk.
It trains a conditional branch only from the other bank pair and while the
aging count has room, so the walk's slots keep their place in the aging
count. A model can therefore apply each committed block, a walk included, in
the cycle of its commit handshake. Each refusal on the
``train_drop`` net takes exactly one operation: the named block's own
operation in that queue, never one of a training walk's. When the block's
allocation then falls to that table, the allocation is lost with the refused
operation and adds no refusal, even when it belongs to another record of the
block.

The wrong-path buffer has no table that a lookup reads. A model follows it
from the ports alone, applying the rules of the microarchitecture guide
(*Wrong-path buffer*) to the mispredict stream, the retire lanes, the FTQ
squash range, the FTQ's enqueue report and the context flush of each cycle.

Prediction goes on while a VPC walk reads. The blocks looked up after a
walked block and before its decision are predicted from the history and
return stack that the s2 target of the walked exit left, and a model follows
them at their lookups as usual. A walked block whose walk has not decided
in its s3 cycle is written into the FTQ in that cycle with the target that
s2 gave its branch, a zero ``meta.vpc`` and ``ftq_enq_wait`` set. Its s3
override and micro-BTB write follow from that shape. The blocks behind it
are written as usual. In the decision cycle ``ftq_fin`` carries the
walk target and ``meta.vpc`` for that entry, which the model writes into its
copy of the entry. When ``ftq_fin.redirect`` is set, the model also removes
every entry behind it, drops its predictions of every block looked up after
the walked block, restores its history and return stack from the walked
block's checkpoint with its exit and the walk target applied, requests a
micro-BTB write of the walked block's shape with the walk target and a set
walk bit, and takes the next lookup, which starts at the walk target. A walk
that decides in its block's s3 cycle is part of that block's s3 shape, as
before, and sends no ``ftq_fin``. A lookup that repeats because a walk read
its bank is followed in the cycle in which it is issued. A block repeated at
s2 because s1 did not treat it as a block that may walk is predicted from its
repeated lookup, and the model drops what it predicted from the first lookup
and the lookup behind it.

A VPC walk reads its virtual slots in later cycles than the block's lookup,
so a model that follows it needs the cycle of each read. These ``mbp_top``
nets drive no port, or carry state that the ports show only later, and are
named for the model.

.. list-table::
   :header-rows: 1

   * - Net
     - Type
     - Valid in
     - Meaning
   * - ``vpc_lookup``
     - ``vpc_lookup_t``
     - the read cycle
     - ``valid[l]`` and ``slot[l]`` give the virtual slot read on lane *l*
       (lane 0 even slots in ``bank``, lane 1 odd slots in ``bank ^ 1``).
       ``region``, ``bank``, ``hist``, ``asid`` and ``priv`` are those of the
       block. Every table answers with its state as of this cycle.
       ``offset`` is the branch offset as known at the read. For a slot-1
       read beside a lookup it is the exit offset of the micro-BTB shape
       when the hit gives a taken exit, and zero otherwise. The
       compare always uses the offset of the indirect branch found at s2.
   * - ``vpc_active``
     - ``logic``
     - every cycle
     - Training announces no bank steal in this cycle, so none takes effect
       in the next cycle. The microarchitecture guide (*VPC indirect unit*,
       *Reads and timing*) lists the cycles in which it is set.
   * - ``vpc_result``
     - ``vpc_result_t``
     - the decision cycle
     - ``valid`` marks the cycle the walk decides, with its target and the
       ``vpc_meta_t`` that the FTQ write or the finalise write carries when
       the walk's branch is the exit. ``differs`` is set when the walk
       target differs from the target that s2 gave the walk's branch. A
       decision in a cycle after the walk was aborted is not valid.
   * - ``ftq_enq``
     - ``ftq_enq_t``
     - The cycle of the FTQ write (``valid`` and ``ftq_enq_ready``)
     - The block with its metadata. ``meta.conf``, ``meta.mp`` and ``hint``
       hold the confidence-cost decision of each slot, with
       ``hint[s].ftq_idx`` left zero.
   * - ``ftq_enq_idx``
     - ``ftq_idx_t``
     - The cycle of the FTQ write
     - The FTQ index the block takes.
   * - ``ftq_enq_wait``
     - ``logic``
     - The cycle of the FTQ write
     - The entry waits for its VPC walk. Its target is provisional and its
       ``meta.vpc`` is zero until the finalise write.
   * - ``ftq_fin``
     - ``ftq_fin_t``
     - The decision cycle of a walk whose entry waits, or the cycle of a
       context flush during the wait
     - ``valid`` with ``target`` and ``vpc`` finalises the waiting entry.
       ``redirect`` is set with ``valid`` when the walk overrides, and the
       entries behind the waiting one are removed. ``drop`` removes the
       waiting entry and those behind it. The FTQ ignores the net while no
       entry waits and in the cycle of a repair squash.
   * - ``ftq_pf_enq``
     - ``ftq_pf_enq_t``
     - The cycle after the FTQ accepts a block, which is the cycle the
       buffer clears the entry's commit bit and drops a last retirement
       that names the entry
     - The FTQ's enqueue report, from a register. ``valid`` and ``ptr`` name
       the entry that took the block. The prefetch unit also reads
       ``start_pc``, ``straddle``, ``asid`` and ``priv``, and the wrong-path
       buffer reads only ``valid`` and the index bits of ``ptr``.
   * - ``ftq_squash``
     - ``ftq_squash_t``
     - The cycle the FTQ squashes the entries, which is the cycle the buffer
       compares the range with its episode
     - Squashed entries, from ``first`` up to but excluding ``last`` (the
       enqueue pointer before the squash), pointers with wrap bits. The range
       is empty when ``first`` equals ``last``. Entries removed by a
       ``ftq_fin`` override or drop do not appear here, and a model takes
       them from ``ftq_fin``.
   * - ``mp_insert``
     - ``mp_insert_t``
     - The third cycle after the retirement that found the merge
     - The merge insert from the wrong-path buffer. The merge-point table
       registers it and writes it at the end of the next cycle, unless a
       context flush falls in either cycle, and ``mpt_change`` shows the
       write one cycle later.
   * - ``mpt_change``
     - ``mpt_change_t``
     - The cycle after the changes, as described below
     - Every merge-point table change of the previous cycle.
   * - ``conf_upd``
     - ``conf_upd_t``
     - The cycle after the commit handshake of the block that trains
     - One lane per record: ``jrs_valid``, ``jrs_idx`` and the counter
       written, ``blt_valid``, ``blt_idx`` and the average written, and the
       block's FTQ index. The write lands at the end of that cycle.

The merge-point table shows its changes on the ``mpt_change`` net of
``mbp_top`` (``mpt_change_t``). In cycle *c* + 1 the net shows the changes
made at the end of cycle *c*, which is the first cycle in which a lookup sees
them. It drives nothing and serves the reference model.

.. list-table::
   :header-rows: 1

   * - Field
     - Meaning
   * - ``flush``
     - A context flush cleared the valid bits.
   * - ``insert``, ``insert_set``, ``insert_way``, ``insert_entry``
     - An insert was written, with its set, way and the whole entry as
       written. An insert that leaves the payload as it is writes nothing and
       is not shown. The fields are zero without an insert.
   * - ``conf_wr[i]``
     - ``valid``, ``set``, ``way``, ``conf``: the new confidence of a way that
       had at least one applied outcome, also when the value is unchanged.
       Each way appears once, in any of the eight places, and the way of an
       insert never appears.
   * - ``drops``, ``ups``, ``downs``
     - The occurrences of ``update_drop``, ``mp_conf_up`` and
       ``mp_conf_down`` in cycle *c*.
   * - ``drops_stale``, ``drops_full``, ``drops_insert``
     - ``drops`` by cause. Stale drops are candidates whose way was
       written since their lookup, list entries removed for the same reason
       and outcomes whose way was written at the end of their deciding
       cycle. Full drops are passing candidates with no free entry or after
       the fourth. Insert drops are outcomes on the way of an insert in the
       applying cycle. The three add up to ``drops``.

The prefetch unit has no table that a lookup reads, and a model follows it
from its own copy of the FTQ. These nets of ``mbp_top`` give the FTQ's side:
``ftq_enq`` with ``ftq_enq_ready`` (a block is accepted when both are set,
at the pointer that ``ftq_enq_idx`` names, and ``ftq_enq_wait`` marks it as
the entry that waits for its walk), ``ftq_fin`` (a walk decision with
``redirect`` removes the entries behind the waiting entry, and ``drop``
removes the waiting entry too, when no squash comes in the same cycle),
``ftq_squash`` (the first squashed pointer) and ``context_flush`` (the clear
cycle). With the fetch-target transfers, ``pf_ready_i`` and the registers,
they fix the FTQ's fetch and enqueue pointers and every entry's start PC,
``straddle`` flag, ASID and privilege in every cycle, and the rules of the
microarchitecture guide (*Instruction prefetch*) then give the prefetch port
cycle by cycle.
