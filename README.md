# Maracay-BPU

Release 1.0.

Maracay-BPU is a decoupled branch prediction unit for an eight-wide RV64GC
server core. It predicts one 32-byte fetch block per cycle into a 128-entry
fetch target queue (FTQ), is built for one clock at 400 MHz on ASAP7, and
trains its tables only from retired blocks. Indirect branches are predicted through
eight virtual slots (VPC), and hard-to-predict conditional branches get a
merge-point hint for rename.

```
        reset_pc_i              APB4 (apb_i/apb_o)          events_o
            |                          |                        ^
  +---------v--------------------------v------------------------+----------+
  |                                                                         |
  |   mbp_fetch_gen  s1 ---> s2 ---> s3 ------------> mbp_ftq --------------+--> fetch_o, hint_o
  |    mbp_ubtb       |  lookup  ^      ^  ^  enqueue  (128 entries,        |    (I-cache, rename)
  |      |            v          |      |  |           hint store)          |
  |      +--> mbp_hist   mbp_btb mbp_tage  mbp_conf     ^   ^   ^  |        |<-- predecode_i
  |      +--> mbp_ras    (macros) (macros) mbp_mpt      |   |   |  | restart|<-- resolve_i [2]
  |                          ^   ^      ^  (table,      |   |   |  +------->|<-- retire_i [8]
  |          mbp_vpc --------+---+------+  update list) |   |   |           |<-- be_redirect_i
  |          (walk reads)        |            ^         |   |   |           |
  |                      mbp_train <----------+---- commit reader           |
  |                      (queues, VPC          \                            |
  |                       training walk)        mbp_wpb <-------------------+--- mp_stream_i
  |                                                                         |
  |   mbp_ctrl: registers, context flush, event counters                    |
  +-------------------------------------------------------------------------+
```

This release has every feature of the requirements and no known data
corruption or hang. It does not yet meet every figure of the sign-off: the
whole design misses 2.5 ns in synthesis, several units fail setup in layout,
and a few performance figures are missed. Each miss is listed under *Known
issues* with its best figure.

## Features

| Feature | Unit |
|---|---|
| Three-stage overriding pipeline, 64-entry micro-BTB, remainder blocks | `mbp_fetch_gen`, `mbp_ubtb` |
| 128-entry FTQ with repair ordering, three branch records, commit, commit reader and hint store | `mbp_ftq` |
| 4,096-entry main BTB in four banks of ASAP7 SRAM macros, tagged with ASID and privilege | `mbp_btb` |
| 8K-counter bimodal table and eight tagged TAGE tables (histories 5 to 640) in banks of single-port ASAP7 SRAM macros, with usefulness aging | `mbp_tage` |
| Taken-branch global history (1,024-bit ring), path history, folded registers, exact repair | `mbp_hist` |
| 32-entry return stack with pointer-and-top repair | `mbp_ras` |
| VPC prediction walk: eight virtual slots, two per cycle through the BTB and TAGE, running behind the first stage; the walked block is written into the FTQ at once and finalised at the walk's decision, which overrides only when the target changes | `mbp_vpc`, `mbp_fetch_gen`, `mbp_ftq` |
| VPC training walk: least-useful replacement, one walk in flight, blocks that share no row pass it, rightly predicted not-taken slots skipped, two slots of the bank pair handed over in one cycle | `mbp_train` |
| Training arbiter: per-RAM queues, merging, forwarding, lookup sharing, starvation limit, counted drops | `mbp_train` |
| Confidence and cost: 1,024-entry JRS table, 256-entry latency table, six-bucket decision | `mbp_conf` |
| Wrong-path buffer: eight captures and eight retire probes per cycle, one episode | `mbp_wpb` |
| Merge-point table (128 entries, 4-way) and update list (8 entries, four allocations per cycle), UPDATE_MAX mode | `mbp_mpt` |
| APB4 control registers, context flush on SFENCE.VMA and FENCE.I, 24 exact event counters | `mbp_ctrl` |

## Documents

- `doc/interface.rst`: ports, registers, port rules, reset and the outcome of
  requests that meet.
- `doc/microarchitecture.rst`: block formation, pipeline, hashes, table
  rules, VPC, confidence and merge-point rules, training, RAMs and the
  deviations from the plan.
- `doc/verification.rst`: the reference model, its checks, the test plan,
  formal proofs and mutants.
- `doc/design_review.rst`: review findings and the tests that cover them.
- `doc/trace_format.rst`: the RISC-V programs and their traces.
- `sw/mbp_regs.h`: the register map for software.
- `tools/README.rst`: which tool runs each step, and their versions.

## Running

`make lint elab test` is the test command. `.ci/run` installs what it needs,
builds the traces, and runs lint, elaboration, the mutants, the formal proofs,
coverage and the tests.

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the top build and every unit build, Verible's format check of every SystemVerilog file, and a check that every mutant row names its line |
| `make elab` | Synthesis reads the whole design and refuses latches, combinational loops, undriven and multiply driven nets |
| `make test` | Every registered test under the simulator, ending with `N passed, N failed` |
| `make test-verilator` | The same tests under Verilator |
| `make coverage` | Every test under Verilator with line and branch coverage, and the report of the RTL's figures and cover points against the 90% target |
| `make traces` | Builds the RISC-V programs and their Spike traces into `build/traces` |
| `make mutants` | Runs the mutant table `dv/mutants/mutants.tsv` against its tests |
| `make formal` | Every registered proof of `formal/proofs.mk`, ending with `formal: N proved, N failed`. Run a subset with `make formal FORMAL_SELECT="ras wpb"` |
| `make synth`, `make synth-<unit>` | Synthesis at the slow corner, with slack, area and worst paths |
| `make budgets` | Times every net between units in a synthesis of the top with the units kept in place and writes the port budgets `syn/budgets.tsv` |
| `make pnr`, `make pnr-<unit>` | Place and route unit by unit, because the whole design is past 40,000 cells |
| `make equivalence`, `make equivalence-<unit>` | Proves each unit's routed netlist equal to its RTL |
| `make gate` | Synthesizes every unit and runs the gate-level tests: reset from unknown state, and the first 28,000 records of the sort trace and 3,000 of the threaded interpreter with every model check on |

Spike comes from the PyPI package `spike` (0.0.5.dev20), which needs `dtc`
from Debian's `device-tree-compiler`. The cross compiler is Debian's
`gcc-riscv64-unknown-elf`. `make traces-deps` installs all three.

## Measured results

Figures from tests were read from the logs of the named tests in the
coverage run (`make coverage`, every test under Verilator with every
reference-model check on) of this design, except where a row names another
run. `make test SELECT=...` runs the same tests under the simulator, whose
random stream differs, so its figures differ slightly. Tests that fail for a
known reason are listed in `dv/known_issues.mk` and below. The figures marked
"before" come from the coverage run of the design before the early FTQ write
of walked blocks and the paired VPC training.

| Figure | Target | Result | Test |
|---|---|---|---|
| Fetch blocks per cycle, warm straight-line code | at least 0.95 | 0.996 | `top_straight` |
| Fetch blocks per cycle, warm loops | at least 0.95 | 0.952 | `top_loops` |
| Fetch blocks per cycle, regions with two and three branches | at least 0.95 | 0.990 | `top_dr11_branchy` |
| Bubbles per taken branch, micro-BTB hit and main-BTB hit | 0 and 1 | 0.000 and 1.000 | `top_bubbles` |
| Bubbles per walked indirect exit whose target the walk confirms, micro-BTB hit | 0 beyond lookup repeats | 0 beyond lookup repeats for every winning virtual slot (2, 0, 0, 0, 3, 0, 3 and 0 bubbles for slots 0 to 7, equal to the repeats) | `top_bubbles_walked` |
| Bubbles per dispatch branch that hits in the micro-BTB and walks, interpreter traces | 0 | threaded 1.112 (0.078 next block held in s1, 1.033 lookup repeats), switch 1.819 (0.259 held in s1, 1.560 lookup repeats) (missed) | `top_dispatch_bubbles_threaded_interp`, `top_dispatch_bubbles_switch_interp` |
| Indirect target in virtual slot *k*, heavy training, counted from the block's lookup | within ceil(k/2)+2 cycles | 3, 3, 4, 4, 5, 5, 6, 6 cycles for slots 1 to 8, with and without a micro-BTB entry, no walk past the bound on seeds 1 to 4 | `top_vpc_latency` and its `_seed2` to `_seed4` runs |
| The same, for walks that queue behind an older walk | within ceil(k/2)+2 cycles | 5,599 of 5,600 checked walks late, worst one to two cycles past the bound (missed) | `top_vpc_queue` |
| Training updates dropped, full lookup load, unit testbench | below 1% | 0.095%, and 0.081% with a quarter of the blocks trained through VPC (a walked block holds the commit reader 22 cycles on average), from `make test SELECT=train_unit` under the simulator | `train_unit` |
| Training updates dropped, interpreter traces, VPC on | below 1% | switch 0.008%, threaded 0.133% | `top_trace_switch_interp`, `top_trace_threaded_interp` |
| Training updates dropped, sort, hash probe, binary search | below 1% | 0.425%, 0.063%, 0.657% | `top_trace_sort`, `top_trace_hash_probe`, `top_trace_binary_search` |
| Fetch blocks and instructions per cycle, interpreter traces | none (figures) | switch 0.488 and 1.649, threaded 0.421 and 2.081 (before the early FTQ write and paired training: switch 0.478 and 1.600, threaded 0.421 and 2.036) | `top_trace_switch_interp`, `top_trace_threaded_interp` |
| Indirect mispredicts per thousand instructions, VPC on | none (figures) | switch 11.65, threaded 1.36 (before: 12.44 and 1.94) | the same two |
| Cycles in which the FTQ refuses a block (`ftq_refuse`), and those with a committed block waiting for training (`ftq_refuse_train`) | below 1% for the second | switch 1,018 and 908 of 55,899 cycles (1.62%, missed), threaded 260 and 139 of 27,451 (0.51%) (before: switch 1,144 and 1,044 of 56,716, 1.84%, threaded 235 and 116 of 27,151) | the same two |
| Retirements per cycle through the wrong-path buffer, unit alone | eight, no backpressure | 8.00 over 260 probing cycles, every probe checked | `wpb_unit` |
| Retirements per cycle through the update list, unit alone | eight, no backpressure | 8.00 with short and with long hammocks, over 10,000 cycles each | `mpt_unit` |
| Eight retirements per cycle with an episode probing and the update list full, top level | 5,000 such cycles and a run of 1,000 eight-wide cycles | 7,968 and 7,966 such cycles, longest eight-wide runs 1,316 and 1,316, 7.93 retirements per cycle (seeds 1 and 2, TAGE off); with TAGE on 7,828, 1,236 and 7.79 | `top_mp_throughput`, `top_mp_throughput_seed2`, `top_mp_throughput_loaded` |
| Merges found, hints sent, hinted merge points right (sort, hash probe, binary search) | none (figures) | 1,033, 774, 3,127 merges; 4,659, 2,071, 2,952 hints; 78.2%, 85.8%, 98.4% right | the three traces |
| Update-list drops, sort and binary search | none (figures) | 387 and 989 for 2,914 and 2,652 allocations, none for a full list | `top_trace_sort`, `top_trace_binary_search` |
| Line and branch coverage of the RTL | 90% | 99.7% of lines (2,062 of 2,069) and 99.4% of branches (895 of 900), every cover point reached; the run had no data from `fetch_gen_unit` and `top_vpc_context`, which failed there and were fixed after it (a testbench check, and the coverage time limit), nor from the four known failures | `make coverage` |
| Gate-level tests on the unit netlists under the top's wiring | pass | `gate_reset`; `gate_trace_sort` (28,000 records, 288 mispredicts, 4,116 trained records) and `gate_trace_threaded_interp` (3,000 records, 363 VPC walks), event counts equal to the RTL run, on the design before the early FTQ write | `make gate` |
| Clock at the slow corner, whole design | 2.5 ns | -99 ps in synthesis (missed), +4 ps by the layout estimate, measured before the early FTQ write | `make synth-mbp_top` |

Unit timing at 2.5 ns at the slow corner. Each bit of a unit port has its own
input or output delay from the budget table `syn/budgets.tsv`, which `make
budgets` derives from the top assembled from the units' own netlists. Each
side of a crossing keeps at least 150 ps, and the rest of the period is
shared in proportion to the logic on each side. The rule is in
`syn/mbp_top.sdc` and in the microarchitecture guide (*Timing budgets*). The
synthesis slack times the netlist before any repair, and the layout estimate
adds a clock tree, placed wires and buffers. The unit rows were measured by
`make synth-<unit>` on this design under the current table. The `mbp_top`
row was measured by `make synth-mbp_top` before the early FTQ write of
walked blocks and has not been repeated.

| Build | Cells | Slack in synthesis | Layout estimate | Worst path in synthesis |
|---|---|---|---|---|
| `mbp_top` | 819,626 | -99 ps | +4 ps | `retire_i` to the merge-point table's candidate match (`u_mpt.cand_match_q`); worst between registers -47.5 ps, `u_tage.vpc_tage_en_q` to a walk read's usefulness sample |
| `mbp_fetch_gen` | 44,307 | -110 ps | -68 ps | `btb_rsp_i` to `lookup_o`; worst between registers -34 ps, `s2_pc_q` to `s1_pc_q` |
| `mbp_ftq` | 162,171 | -6 ps | -105 ps | `enq_i` to `full_q` |
| `mbp_btb` | 68,822 | -219 ps | -6 ps | `vpc_lookup_i` to the usefulness sample |
| `mbp_tage` | 127,068 | -35 ps | 0 ps | `vpc_lookup_i` to a walk read's usefulness row |
| `mbp_vpc` | 3,978 | -7 ps | -66 ps | `start_i` to `walk_read_o` |
| `mbp_train` | 57,073 | -74 ps | -9 ps | `lookup_i` to the BTB queue's read choice |
| `mbp_conf` | 55,228 | -44 ps | -39 ps | `train_blt_idx_q` to `blt_q` (between registers) |
| `mbp_mpt` | 193,772 | -28 ps | +10 ps | `retire_i` to `cand_match_q` |
| `mbp_hist` | 7,601 | +48 ps | +7 ps | `restore_i` to the folded history |
| `mbp_ras` | 5,876 | +56 ps | +7 ps | `upd_i` to the stack entries |
| `mbp_ctrl` | 3,147 | +79 ps | +18 ps | `apb_i` to `apb_o` |
| `mbp_wpb` | 104,352 | +24 ps | +28 ps | branch PC register to the merge register (between registers) |

The whole design is past 40,000 cells, so it is laid out unit by unit with
`make pnr-<unit>` from one config (`syn/config.mk`) and the same SDC. Every
unit that was laid out routed every net with no router DRC violation. The
rows of `mbp_hist`, `mbp_ras` and `mbp_wpb` ran under the bit table before
the 150 ps floor, and `mbp_ras` before its top register was added.

| Unit | Cells | Macros | Area um2 | WC setup | WC hold | BC setup | BC hold | Hold buffers | Result |
|---|---|---|---|---|---|---|---|---|---|
| `mbp_ctrl` | 4,068 | 0 | 646 | +98.3 ps | +15.1 ps | +172.0 ps | +28.5 ps | 96 | passed |
| `mbp_train` | 67,092 | 0 | 8,430 | +49.7 ps | +32.1 ps | +176.3 ps | +22.4 ps | 1,430 | passed |
| `mbp_hist` (earlier table) | 9,593 | 0 | 1,255 | +22.3 ps | +18.2 ps | +57.1 ps | +27.8 ps | 109 | passed |
| `mbp_ras` (earlier table and RTL) | 7,004 | 0 | 1,055 | +70.7 ps | +46.0 ps | +172.7 ps | +34.9 ps | 80 | passed |
| `mbp_wpb` (earlier table) | 134,901 | 0 | 17,518 | +67.6 ps | +44.1 ps | +141.7 ps | +11.8 ps | 4,988 | passed |
| `mbp_vpc` | 6,911 | 0 | 842 | -49.0 ps | +18.3 ps | -2.3 ps | +26.0 ps | 432 | failed (setup, `start_i` to `walk_read_o`) |
| `mbp_conf` | 65,416 | 0 | 8,731 | -58.9 ps | +12.6 ps | -16.7 ps | +6.1 ps | 632 | failed (setup, `mpt_lookup_i` to `s3_o`) |
| `mbp_fetch_gen` | 56,498 | 0 | 7,128 | -44.0 ps | +25.7 ps | -1.0 ps | +23.7 ps | 2,923 | failed (setup, `conf_s3_i` to `ftq_enq_o`) |
| `mbp_btb` | 90,853 | 8 | 34,663 | -76.0 ps | +26.5 ps | -64.7 ps | +24.6 ps | 1,681 | failed (setup, `train_wr_i` into a macro) |
| `mbp_mpt` | 234,441 | 0 | 29,507 | -24.1 ps | +45.1 ps | +16.3 ps | +7.8 ps | 4,459 | failed (setup, `enq_i` to `rec_q`) |
| `mbp_ftq`, `mbp_tage` | | | | | | | | | not laid out under the current budgets |

Each row was measured by `make pnr-<unit>`. `make equivalence` and `make
gate` are described in `tools/README.rst`.

## Known issues

Each line is a missed target, a failing test or a known weakness.

| Issue | Reason |
|---|---|
| The whole design misses 2.5 ns in synthesis by 99 ps and meets it by 4 ps by the layout estimate, `make synth-mbp_top` | Measured before the early FTQ write of walked blocks and not repeated since. The worst path runs from the `retire_i` port into the merge-point table's candidate match (`u_mpt.cand_match_q`); the worst register-to-register path is -47.5 ps, from `u_tage.vpc_tage_en_q` to a walk read's usefulness sample in TAGE. The BTB path through the training queue's read choice now meets the clock (+57 ps). Slack in unit synthesis moves by up to about 300 ps between runs of nearly the same RTL. |
| Every unit except `mbp_hist`, `mbp_ras`, `mbp_ctrl` and `mbp_wpb` misses its budgets in synthesis (worst `mbp_btb` -219 ps), and `mbp_vpc`, `mbp_conf`, `mbp_fetch_gen`, `mbp_btb` and `mbp_mpt` fail setup in layout (-24 to -76 ps), `make synth-<unit>`, `make pnr-<unit>` | A path that runs through a unit from an input to an output gets only the difference of two boundary times, which the floor does not cover, and layout adds a buffer at each end. The receivers of `train_wr_i` in the BTB and `enq_i` in the merge-point table keep 283 and 370 ps, which the wires to a macro or a wide register array exceed. The table does not settle between derivations for bits with short logic on both sides, because a unit synthesized against a new time rebuilds the logic that the next derivation measures. The top assembled from units kept in place misses by 412 ps on `u_fetch_gen` `s1_pc_q` to a TAGE walk read's usefulness row, an RTL path. `mbp_conf` (-44 ps) and `mbp_fetch_gen` (-34 ps) miss between registers. |
| `mbp_ftq` and `mbp_tage` are not laid out under the current budgets, and `syn/clock_trees.tsv` still holds estimates for several units | Not run for lack of time. The layouts measured clock tree middles of ctrl 81/48, vpc 82/50, conf 198/122, fetch_gen 185/106, train 192/112, btb 262/157 and mpt 339/202 ps (slow/fast), which the table does not hold yet. |
| Walks that queued in s2 behind an older walk miss ceil(k/2)+2 counted from the block's lookup (`top_vpc_queue`, 5,600 late walks, worst 4, 5, 5, 6, 6, 7, 7 and 8 cycles for slots 1 to 8 against 3, 3, 4, 4, 5, 5, 6 and 6) | The block waits for the older walk's decision before its own walk starts. A micro-BTB bit that would hold such blocks in s1, so that they read slot 1 beside their lookup, is not built. Counted from their own start, every walk meets the bound. |
| A dispatch branch that hits in the micro-BTB and walks still costs bubbles: 1.112 bubbles per dispatch on the threaded interpreter and 1.819 on the switch interpreter (`top_dispatch_bubbles_*`), against 0 | Most of it is lookups repeated because the walk reads their bank pair, and the rest is the next dispatch block held in s1 while the walk runs. A walk that confirms the micro-BTB target costs nothing beyond those repeats (`top_bubbles_walked`). |
| Training holds back prediction on the switch interpreter in more than 1% of cycles: the FTQ refuses a block while a committed block waits for training in 908 of 55,899 cycles (1.62%, 1.84% before the paired training and the early FTQ write), `top_trace_switch_interp` | Mispredicted VPC training walks spend 16 to 19 cycles reading slots in the pair's banks, and the next dispatch walk of the same branch waits behind each. Two slots of the pair are handed to the queues in one cycle when they lie in different banks and queues. Reading both slots of a pair in one cycle needs a second training read in the BTB and its queue and is not built. With VPC off, training holds back prediction in 1.57% (switch) and 1.41% (threaded) of cycles, which was not investigated. |
| Other micro-BTB hits on the threaded interpreter cost 0.515 bubbles each (`top_dispatch_bubbles_threaded_interp`) | Lookups repeated behind the walks' reads of their bank pair and the hold of blocks that may walk. `top_bubbles`, without walks, measures 0.000. |
| The commit reader holds an offered block in 22.8% of the cycles of the training unit's full-load run, and 86.2% with a quarter of the blocks walked, `train_unit` | Every cycle offers a block, and allocation waits and walks of about 22 cycles hold the operation generator. Drops stay at 0.095% and 0.081%. |
| A correct VPC prediction no longer strengthens slots that were rightly predicted not taken | The skip saves training operations and lowers the threaded interpreter's indirect mispredicts from 4.23 to 1.37 per thousand instructions. On the switch interpreter it raises them (7.98 to 10.61 before the paired training, 9.22 to 8.89 after it), mostly through earlier slots that drift toward taken and win with their own target. Mispredicts still train every slot up to the winner. |
| An operation at the starvation limit whose bank a walk holds waits for the walk to leave the bank | No bank is announced during a walk. The other operations of its queue go ahead meanwhile. |
| `top_mp_overload` misses its floor | Each counted update-list event belongs to one of at most two used slots per block, and the medium-confidence route costs a mispredict per 15 visits, which holds one event to about 0.77 per cycle. The one route without mispredicts (two branches of opposite directions sharing one weak tagged entry) is capped at 1.33 per cycle and no program reaches it yet. The longest stretch above one per cycle is 38 cycles under the simulator and 42 under Verilator on seed 1. The counters match the model. |
| A context flush drops a waiting FTQ entry in its clear cycle, not at its request | A walk that decides during the drain finalises its entry under `hold`, so the entry keeps the walk's target from before the flush. Nothing hangs, and the unit and the model agree (`top_vpc_flush_wait`). |
| A context flush requested in the clear cycle of another now starts a second drain and clear | Blocks that committed just before it may not have trained when the first drain ended. The reference model follows the unit's clear pulse, and `ctrl_unit` tests the case, but no top-level test requests a flush in a clear cycle on purpose. |
| The bound of the assertion `WaitBounded` (32 cycles for a waiting FTQ entry) was chosen, not derived | A walk decides within 8 cycles of its start; the margin covers holds. |
| `fetch_gen_unit` ties `ftq_squash_i` low | The end of a walk in a repair's squash cycle is covered only by the top-level tests (`top_vpc_repair_wait_slot2`, `_slot4`) and the assertion `DecideInSquash`. |
| `top_vpc_queue`, `top_vpc_walk_flush` and the new waiting-entry tests run on one seed | Further seeds are not registered. |
| The checks of the new waiting-entry tests were not tried against planted faults | `DecideInSquash` was: a copy of the fetch generator without the squash-cycle rule failed `top_vpc_repair_wait_slot2` with 232 firings. |
| The interface guide states no outcome for some requests that meet: a commit and a mispredict of the same block in one cycle, a repair request arriving with its block's transfer, enable bits (`CTRL.UBTB_EN`, `TAGE_EN`, `RAS_EN`) written with blocks in flight, `TRAIN.STARVE` written while operations wait, `CTRL.MPP_EN` cleared with an episode live, a micro-BTB write and a lookup of one entry in one cycle, an aging pulse and a usefulness write to one row in one cycle | Found when the guide was read against the RTL. The RTL's behaviour in each case is fixed but not yet written down. |
| Equivalence with the RTL is proved for the routed netlists of `mbp_ctrl`, `mbp_ras`, `mbp_hist` and `mbp_wpb` only, `make equivalence-<unit>`, and those of `mbp_ctrl` and `mbp_ras` were laid out before their last RTL changes (the flush drain in the clear cycle, the return stack's top register) | The other units had no layout under the current budgets. The synthesized netlists of the other units except `mbp_ftq`, `mbp_mpt` and `mbp_tage` were proved too (`make equivalence-<unit> EQUIVALENCE_OF=synthesized`), on the RTL from before the early FTQ write, the timing changes of the BTB, training queue and return stack, and the paired training, so `mbp_fetch_gen`, `mbp_vpc`, `mbp_btb`, `mbp_ras` and `mbp_train` have changed since. `mbp_ftq` gave no answer (the checker ran out of memory at 7.2 GB after 3,295 s on a loaded machine), and `mbp_mpt` and `mbp_tage` were not run. |
| `gate_trace_sort` starts no VPC walk | The sort program has no indirect jump. `gate_trace_threaded_interp` runs 363 walks in its 3,000 records. |
| The mutant table has 45 rows instead of 30 | Each unit drew its own share when its tests first passed, and the rows are kept. Seven rows left when their lines were rewritten. Every row is killed or proved equivalent. |
| The FTQ is proved at 8 entries, with its metadata, checkpoint and hint RAMs cut | The full depth is too large for the proof tools. A simulation checker covers 128 entries. |
| Unit testbenches were written by the designers of their units | The top-level testbench, the reference model and the formal harnesses were written without reading the RTL bodies. |
