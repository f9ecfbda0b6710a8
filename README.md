# Maracay-BPU

Maracay-BPU is a decoupled branch prediction unit for an eight-wide RV64GC
server core. It predicts one 32-byte fetch block per cycle into a 128-entry
fetch target queue (FTQ), runs on one clock at 400 MHz on ASAP7, and trains
its tables only from retired blocks.

```
        reset_pc_i              APB4 (apb_i/apb_o)          events_o
            |                          |                        ^
  +---------v--------------------------v------------------------+---------+
  |                                                                        |
  |   mbp_fetch_gen  s1 ---> s2 ---> s3 -----------> mbp_ftq --------------+--> fetch_o
  |    mbp_ubtb       |  lookup  ^      ^   enqueue   (128 entries)        |    (I-cache)
  |      |            v          |      |              ^   ^   ^  |        |
  |      +--> mbp_hist   mbp_btb mbp_tage             |   |   |  | restart |<-- predecode_i
  |      +--> mbp_ras    (4 banks, macros)            |   |   |  +-------> |<-- resolve_i [2]
  |                          ^          ^              |   |   |           |<-- retire_i [8]
  |                          |  read-modify-write      |   |   |           |<-- be_redirect_i
  |                      mbp_train <------------ commit reader             |
  |                                                                        |
  |   mbp_vpc: virtual-slot reads of the BTB and TAGE, walk decision at s3 |
  |   mbp_ctrl: registers, context flush, event counters                   |
  +------------------------------------------------------------------------+
```

## Features

| Feature | State |
|---|---|
| Three-stage overriding pipeline, 64-entry micro-BTB, remainder blocks | built |
| 128-entry FTQ with repair ordering, three branch records, commit and commit reader | built |
| 4,096-entry main BTB in four banks of ASAP7 SRAM macros, tagged with ASID and privilege | built |
| 8K-counter bimodal table and eight tagged TAGE tables (histories 5 to 640) in banks of ASAP7 SRAM macros, with usefulness aging | built |
| Taken-branch global history (1,024-bit ring), path history, folded registers, exact repair | built |
| 32-entry return stack with pointer-and-top repair | built |
| Training arbiter: per-RAM queues, merging, forwarding, lookup sharing, starvation limit, counted drops | built |
| APB4 control registers, context flush on SFENCE.VMA and FENCE.I, 22 event counters | built |
| VPC prediction walk: eight virtual slots, two per cycle through the BTB and TAGE, override at s3 | built |
| VPC indirect prediction: training walk, least-useful replacement, bank rules in the training arbiter | built |
| Confidence and cost unit (JRS table, latency table) | not built |
| Wrong-path buffer, merge-point table, update list, merge-point hints | not built |
| Confidence and cost unit (JRS table, latency table), hints sent from the FTQ | built |
| Merge-point table (128 entries) and update list (8 entries, four allocations per cycle) in `mbp_mpt` | built, in `mbp_top`, not yet followed by the reference model |
| Wrong-path buffer | built, in `mbp_top`, not yet followed by the reference model |

## Documents

- `doc/interface.rst`: ports, registers, port rules, reset and the outcome of
  requests that meet.
- `doc/microarchitecture.rst`: block formation, pipeline, hashes, table
  rules, training, RAMs and the deviations from the plan.
- `doc/verification.rst`: the reference model and its checks.
- `doc/design_review.rst`: review findings and the tests that cover them.
- `doc/trace_format.rst`: the RISC-V programs and their traces.
- `sw/mbp_regs.h`: the register map for software.
- `tools/README.rst`: which tool runs each step, and their versions.

## Running

`make lint elab test` is the test command. `.ci/run` installs what it needs,
builds the traces, and runs lint, elaboration, the mutants, coverage and the
tests.

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the top build and every unit build |
| `make elab` | Synthesis reads the whole design and refuses latches, combinational loops, undriven and multiply driven nets |
| `make test` | Every registered test under the simulator, ending with `N passed, N failed` |
| `make test-verilator` | The same tests under Verilator, one build for each testbench |
| `make coverage` | Every test under Verilator with line, branch and cover-point coverage, reported per module against the 90% target |
| `make traces` | Builds the RISC-V programs and their Spike traces into `build/traces` |
| `make mutants` | Runs the mutant table `dv/mutants/mutants.tsv` against its tests |
| `make formal` | Every registered proof of `formal/proofs.mk`, ending with `formal: N proved, N failed`. Run a subset with `make formal FORMAL_SELECT="ras wpb"` |
| `make synth`, `make synth-<unit>` | Synthesis at the slow corner, with slack, area and worst paths |
| `make pnr`, `make pnr-<unit>` | Place and route unit by unit, because the whole design is past 40,000 cells |

Spike comes from the PyPI package `spike` (0.0.5.dev20), which needs `dtc`
from Debian's `device-tree-compiler`. The cross compiler is Debian's
`gcc-riscv64-unknown-elf`. `make traces-deps` installs all three.

## Measured results

| Figure | Target | Result | Measured by |
|---|---|---|---|
| Fetch blocks per cycle, warm straight-line code | at least 0.95 | 0.996 | `make test SELECT=top_straight` |
| Fetch blocks per cycle, warm loops | at least 0.95 | 0.952 | `make test SELECT=top_loops` |
| Fetch blocks per cycle, regions with two and three branches | at least 0.95 | 0.990 | `make test SELECT=top_dr11_branchy` |
| Bubbles per taken branch, micro-BTB hit | 0 | 0.000 | `make test SELECT=top_bubbles` |
| Bubbles per taken branch, main-BTB hit | 1 | 1.000 | `make test SELECT=top_bubbles` |
| Training updates dropped, full lookup load | below 1% | 0.037% | `make test SELECT=train_unit` |
| Training updates dropped, full lookup load with a virtual slot 1 read every cycle and a quarter of the blocks trained through VPC (unit testbench) | below 1% | 0.474% | `make test SELECT=train_unit` |
| Training updates dropped, interpreter traces, VPC on | below 1% | 0.033% (switch), 0.334% (threaded), from runs that fail on the model's VPC gap | `make test SELECT="top_trace_switch_interp top_trace_threaded_interp"` |
| Training updates dropped, sort, hash probe, binary search traces | below 1% | 0.542%, 0.063%, 0.724% | `make test SELECT="top_trace_sort top_trace_hash_probe top_trace_binary_search"` |
| Training updates dropped, full lookup load | below 1% | 0.000% | `make test SELECT=train_unit` |
| Training updates dropped, full lookup load with a virtual slot 1 read every cycle and a quarter of the blocks trained through VPC (unit testbench) | below 1% | 0.371% | `make test SELECT=train_unit` |
| Training updates dropped, interpreter traces, VPC on | below 1% | 0.008% (switch, 1 drop for 12,227 trained records), 0.067% (threaded, 4 for 5,990) | `make test SELECT="top_trace_switch_interp top_trace_threaded_interp"` |
| Training updates dropped, interpreter traces, VPC on | below 1% | 0.000% switch and threaded, on both seeds, every refusal matched by the reference model | `make test SELECT="top_trace_switch_interp top_trace_threaded_interp top_trace_switch_interp_seed2 top_trace_threaded_interp_seed2"` |
| Training updates dropped, sort, hash probe, binary search traces | below 1% | 0.218%, 0.016%, 0.502% | `make test SELECT="top_trace_sort top_trace_hash_probe top_trace_binary_search"` |
| Eight retirements per cycle through the wrong-path buffer | no backpressure | 8.00 per cycle through the buffer alone, every probe checked; not measured with the update list or at the top level | `make test SELECT=wpb_unit` |
| Eight retirements per cycle through the update list, unit alone | no backpressure | 8.00 per cycle, list full in 24% of cycles with long hammocks | `make test SELECT=mpt_unit` |
| Eight retirements per cycle with an episode probing and the update list full, top level | no backpressure | Not met. In a 240,000-instruction phase of compressed code, 95% of the cycles retired eight, in runs of up to 1,003 cycles, but only 240 of them had an episode probing and the list full (5,000 required). Every probe and list outcome matched the model. | `make test SELECT=top_mp_throughput` |
| Merges found, hints sent, hinted merge points that were right, sort, hash probe, binary search traces | none (figures) | 1,067, 754, 3,139 merges; 4,622, 2,049, 2,528 hints; 80.2%, 86.5%, 98.2% right | `make test SELECT="top_trace_sort top_trace_hash_probe top_trace_binary_search"` |
| Update-list drops, sort and binary search traces | none (figures) | 388 and 992 drops for 3,039 and 2,626 allocations. Of them 246 and 739 candidates and 129 and 216 outcomes found the generation changed, 13 and 37 outcomes met an insert, and none found the list full. | `make test SELECT="top_trace_sort top_trace_binary_search"` |
| Eight retirements per cycle through the update list, unit alone | no backpressure | 8.00 per cycle, list full in 20.9% of cycles with long hammocks | `make test SELECT=mpt_unit` |
| Eight retirements per cycle with an episode probing and the update list full, top level | no backpressure | 59 of the 967 cycles with an episode probing and the list full retired eight, with every insert and list outcome compared with the model and no mismatch | `make test SELECT=top_mp_throughput` |
| Merges found, hints sent, hinted merge points that were right, sort, hash probe, binary search traces | none (figures) | 1,067, 754, 3,139 merges; 4,229, 2,039, 2,035 hints; 79.6%, 86.4%, 97.9% right | `make test SELECT="top_trace_sort top_trace_hash_probe top_trace_binary_search"` |
| Update-list drops, sort and binary search traces | none (figures) | 677 and 1,563 drops for 2,762 and 2,046 allocations | `make test SELECT="top_trace_sort top_trace_binary_search"` |
| Indirect target in virtual slot k | within ceil(k/2)+2 cycles | not measured, unit not built | |
| Clock at the slow corner, whole design | 2.5 ns | -11 ps by the layout estimate, -381 ps in synthesis | `make synth-mbp_top` |
| Indirect target in virtual slot k | within ceil(k/2)+2 cycles | exactly ceil(k/2)+2 for k = 1 to 8, with and without a micro-BTB entry, in the fetch generator's unit testbench. Not yet measured at the top level. | `make test SELECT=fetch_gen_unit` |
| Training updates dropped, interpreter traces, VPC on | below 1% | 0.033% switch, 0.334% threaded | `make test SELECT="top_trace_switch_interp top_trace_threaded_interp"` |
| Training updates dropped, interpreter traces, VPC off | below 1% | 0.000% (switch and threaded) | `make test SELECT="top_vpc_trace_switch_interp_off top_vpc_trace_threaded_interp_off"` |
| Indirect mispredicts per thousand instructions, VPC on and off | none | switch 9.50 and 38.06, threaded 2.98 and 18.79 | the four interpreter runs above |
| Eight retirements per cycle through the wrong-path buffer | no backpressure | not measured, unit not built | |
| Indirect target in virtual slot k | within ceil(k/2)+2 cycles | slots 1 to 8 in 3, 3, 4, 4, 5, 5, 6, 6 cycles, with and without a micro-BTB entry | `make test SELECT=top_vpc_latency` |
| Clock at the slow corner, whole design | 2.5 ns | +23 ps by the layout estimate, -168 ps in synthesis | `make synth-mbp_top` |
| Indirect target in virtual slot k | within ceil(k/2)+2 cycles | exactly ceil(k/2)+2 for k = 1 to 8, with and without a micro-BTB entry, in the fetch generator's unit testbench. Not yet measured at the top level. | `make test SELECT=fetch_gen_unit` |
| Training updates dropped, interpreter traces, VPC off | below 1% | 0.000% switch, 0.000% threaded (0.017% on the second seed) | `make test SELECT="top_vpc_trace_switch_interp_off top_vpc_trace_threaded_interp_off"` and their `_seed2` runs |
| Indirect mispredicts per thousand instructions, VPC on and off | none | switch 19.11 and 38.06, threaded 2.32 and 18.79 (first seed) | the four interpreter runs above |
| Eight retirements per cycle through the wrong-path buffer | no backpressure | not measured, unit not built | |
| Indirect target in virtual slot k | within ceil(k/2)+2 cycles | missed: slots 1 to 8 in 3, 3, 4, 4, 5, 5, 7, 7 cycles with a micro-BTB entry and 3, 3, 4, 4, 5, 5, 6, 6 without, on both seeds. Two walks per seed were late after a training steal on the walk's pair. | `make test SELECT="top_vpc_latency top_vpc_latency_seed2"` |
| Clock at the slow corner, whole design | 2.5 ns | -185 ps by the layout estimate, -340 ps in synthesis | `make synth-mbp_top` |
| Clock at the slow corner, whole design | 2.5 ns | -63 ps by the layout estimate, -269 ps in synthesis | `make synth-mbp_top` |

The figures from tests were read from the logs of the named tests in the
last full `make test` run, with the reference model's checks on. Every test
passed except the four listed in `dv/known_issues.mk`.

Unit timing at 2.5 ns from `make synth-<unit>` and `make synth-mbp_top` at
the slow corner. The constraints put 40% of the period on every input and
output delay, so a path from an input to an output of a unit has about
0.45 ns. The synthesis slack times the netlist before any repair, and the
layout estimate adds a clock tree, placed wires and port buffers. Place and
route was not rerun on this design.

| Unit | Synthesis, layout estimate | Place and route |
|---|---|---|
| `mbp_ras` | +214 ps | passes (WC setup +713 ps, BC hold +0.4 ps, 0 router DRC) |
| `mbp_hist` | +9 ps | passes (WC setup +610 ps) |
| `mbp_ctrl` | 0 ps | passes (WC setup +46 ps) |
| `mbp_btb` | +65 ps | passes (WC setup +317 ps, BC hold +6.4 ps, 0 router DRC) |
| `mbp_ftq` | +23 ps | not run |
| `mbp_tage` | +72 ps | passes (WC setup +30 ps, WC hold +19.5 ps, BC hold +7.9 ps, 0 router DRC, 0 unrouted nets) |
| `mbp_btb` | +54 ps | passes (WC setup +294 ps, before the walk lanes) |
| `mbp_ftq` | +35 ps | not run |
| `mbp_tage` | +1 ps | not run (576,000 cells, most of them table flops) |
| `mbp_train` | +2 ps (-126 ps before the layout estimate) | not run |
| `mbp_fetch_gen` | -236 ps | fails setup at WC (-720 ps, before the last two timing changes and the VPC walk) |
| `mbp_vpc` | +2 ps | not run |
| `mbp_btb` | +72 ps | passes (WC setup +294 ps) |
| `mbp_ftq` | +31 ps | not run |
| `mbp_conf` | -378 ps | not run |
| `mbp_tage` | +83 ps | not run (550,000 cells, most of them table flops) |
| `mbp_fetch_gen` | -185 ps | fails setup at WC (-720 ps, before the last two timing changes) |
| `mbp_mpt` | -651 ps, all on the combinational lookup from `lookup_pc_i` to `lookup_o` | not run |
| `mbp_wpb` | +3 ps (+147 ps before the layout estimate) | not run |
| Build | Cells | Slack in synthesis | Slack by the layout estimate | Worst path in synthesis | Measured by |
|---|---|---|---|---|---|
| `mbp_top` | 810,525 | -381 ps | -11 ps | FTQ repair correction register to the resolve records (`u_ftq.u_repair.corr_q` to `u_ftq.info_q`) | `make synth-mbp_top` |
| `mbp_fetch_gen` | 42,001 | -308 ps | -253 ps | `cfg_i` to `hist_restore_o`, and BTB data to `lookup_o` at -244 ps | `make synth-mbp_fetch_gen` |
| `mbp_btb` | 60,210 | +341 ps | +2 ps | registered flop read address to `lookup_rsp_o` | `make synth-mbp_btb` |
| `mbp_tage` | 129,362 | -88 ps | +46 ps | `vpc_lookup_i` to the usefulness sample of a walk read | `make synth-mbp_tage` |
| `mbp_vpc` | 3,874 | +57 ps | +2 ps | `s1_read_i` to `vpc_lookup_o` | `make synth-mbp_vpc` |
| `mbp_ftq` | 147,048 | -524 ps | +35 ps | `init_busy_i` to the resolve records | `make synth-mbp_ftq` |
| `mbp_conf` | 51,485 | -448 ps | -378 ps | `s3_i` to `s3_o` | `make synth-mbp_conf` |
| `mbp_mpt` | 181,183 | -835 ps | -651 ps | `lookup_pc_i` to `lookup_o` | `make synth-mbp_mpt` |
| `mbp_wpb` | 106,645 | +147 ps | +3 ps | stream register to the union flops | `make synth-mbp_wpb` |
| `mbp_hist` | 7,949 | +23 ps | +9 ps | `restore_i` to the folded history | `make synth-mbp_hist` |
| `mbp_ras` | 5,686 | +70 ps | +214 ps | `restore_i` to the stack entries | `make synth-mbp_ras` |
| `mbp_ctrl` | 3,060 | +68 ps | +4 ps | `apb_i` to `apb_o` | `make synth-mbp_ctrl` |
| `mbp_train` | 58,807 | -279 ps | -220 ps | `btb_rd_data_i` to the apply data of the BTB queue | `make synth-mbp_train` |

## Known issues

Each line is a missed target, a failing test or a feature not yet built.

| Issue | Reason |
|---|---|
| VPC, confidence and cost, wrong-path buffer, merge-point table and update list are not built | Later work. `hint_o` is driven to zero and `mp_stream_i` is not read. The FTQ metadata carries `ConfNone` and zero merge-point and VPC fields. |
| The whole design misses 2.5 ns, -11 ps by the layout estimate and -381 ps in synthesis (`make synth-mbp_top`) | By the layout estimate only the register reads from `apb_i` to `apb_o` in `mbp_ctrl` miss (-11 ps to -4 ps), because the constraints leave 0.45 ns from an input to an output. Of the paths between registers that the estimate lists, the worst has +53 ps. In synthesis, before buffering, the worst path runs inside the FTQ from the repair correction register through the resolve update to the resolve records. Selecting the TAGE provider at s2, reading the BTB valid and usefulness flops a cycle after the lookup and registering the FTQ full flag took the design from -539 ps in synthesis and -17 ps by the estimate. Before the full flag was registered the same flow gave -346 ps in synthesis, on a path from the FTQ enqueue pointer through the enqueue ready and the history restore to the folded history. |
| `mbp_fetch_gen`, `mbp_conf` and `mbp_mpt` miss 2.5 ns in unit synthesis (-253 ps, -378 ps and -651 ps by the layout estimate) | Their worst paths run from an input to an output, which the unit constraints give 0.45 ns: the control configuration and the BTB data to the restore outputs and the lookup request, the s3 block to the decision, and the slot PCs to the merge-point lookup result. In `mbp_top` they start at registers, and none of them is among the paths that the layout estimate of `make synth-mbp_top` lists. |
| `mbp_ftq` and `mbp_tage` miss 2.5 ns in unit synthesis (-524 ps and -88 ps) and meet the layout estimate (+35 ps and +46 ps) | Both worst paths start at an input with a wide fan-out, `init_busy_i` to the resolve records of every entry and `vpc_lookup_i` to the usefulness sample of a walk read, and synthesis times them before buffering. |
| `mbp_train` misses 2.5 ns in unit synthesis (-279 ps, -220 ps by the layout estimate) | The worst path runs from the BTB read data to the apply data of the BTB queue. |
| Place and route of `mbp_tage` inserts about 48,000 hold buffers (`make pnr-mbp_tage`) | The constraints apply the 50 ps clock uncertainty to hold as well, so at the fast corner a flop whose output returns to its input through one gate, as every usefulness flop's does, misses hold without a delay cell. |
| VPC is not built | Later work. The FTQ metadata carries zero VPC fields. |
| The reference model may credit a tagged-table write to the wrong blocks | The model can take an allocation's victim from usefulness written after the allocation was decided, which the microarchitecture guide rules out. In a set that holds one tag in both ways, the wrong victim looks like a counter step. Leaving out the usefulness written in the cycle of the row write removed such a mismatch in a run of `top_mp_context`. No test in the suite shows it at present. |
| `top_mp_context` and `top_mp_context_seed2` fail on training writes that the reference model does not expect | The model takes a tagged-table allocation's victim from usefulness written after the allocation was decided, and credits the writes that follow to the wrong blocks. On seed 2 one restart also reaches s1 two cycles late. The merge-point checks of both runs find no mismatch. Both are listed in `dv/known_issues.mk`. |
| The top-level throughput tests do not hold eight retirements per cycle with an episode probing and the update list full for long (`top_mp_throughput`, `_seed2`, `_loaded`) | After a mispredict the correct path reaches the back end 11 cycles later and arrives at about nine useful instructions per cycle, so eight retirements per cycle last only with a mispredict every few hundred instructions. A full list needs a candidate about every 12 instructions, and a branch is a candidate only with a weak provider or fewer than 15 right predictions since its last mispredict. Every probe and list outcome matches the model. |
| `top_mp_dr09_insert_race` and `top_mp_context` fail on training writes that the reference model does not expect | A tagged-table allocation in the first, a tagged-table counter write and an allocation never written in the second. Both tests give the same mismatches without the merge-point units, and their merge-point checks find none. The fault is not placed yet. Both are listed in `dv/known_issues.mk`. |
| `mbp_conf` misses 2.5 ns in unit synthesis (-378 ps) | The decision is combinational from the s3 registers to the FTQ write, and unit synthesis leaves 0.45 ns from an input to an output. The path from the slot PC through the JRS read to the merge-point metadata is the one reported. |
| The merge-point lookup misses 2.5 ns in unit synthesis of `mbp_mpt` (-651 ps by the layout estimate) | The lookup is combinational from `lookup_pc_i` to `lookup_o` and takes about 1.3 ns, against the 0.45 ns that the unit constraints leave between an input and an output. The ten worst paths that `make synth-mbp_mpt` reports are all lookup paths. In `mbp_top` the lookup is read at s3 from registers and feeds the FTQ write. |
| Merge-point event pulses can be lost under sustained overload | `update_drop`, `mp_conf_up` and `mp_conf_down` owe at most 255 pulses each, one paid per cycle, and occurrences beyond that are not counted. The `mpt_change` net still shows every occurrence. |
| The merge-point generation repeats after eight inserts into one way | An update-list entry made before the eighth insert then matches the new payload and can change its confidence. |
| The whole design misses 2.5 ns, -63 ps by the layout estimate of `make synth-mbp_top` and -269 ps in synthesis | Three rounds of restructuring (parallel s2 exit candidates, late bank selection in training, registered usefulness reads and writes) brought it from -1,047 ps. The worst path in synthesis runs from the BTB's registered bank select through the s2 remainder decision to the tagged-table RAM. The layout estimate's worst path is the register read from `apb_i` to `apb_o`, which the constraints give 0.45 ns. |
| `mbp_fetch_gen` misses 2.5 ns in unit synthesis (-185 ps) | Paths from BTB read data to the restore outputs and the lookup request. |
| `top_mp_dr09_insert_race` and `top_mp_context` fail on training writes that the reference model does not expect | A tagged-table allocation in the first, a tagged-table counter write and an allocation never written in the second. Both tests give the same mismatches without the merge-point units, and their merge-point checks find none. The fault is not placed yet. Both are listed in `dv/known_issues.mk`. |
| Merge-point event pulses can be lost under sustained overload | `update_drop`, `mp_conf_up` and `mp_conf_down` owe at most 255 pulses each, one paid per cycle, and occurrences beyond that are not counted. The `mpt_change` net still shows every occurrence. |
| The merge-point generation repeats after eight inserts into one way | An update-list entry made before the eighth insert then matches the new payload and can change its confidence. |
| The "never steal a bank during a VPC walk" rule is not implemented | VPC is not built, so training has no walk input yet. |
| Confidence and cost, wrong-path buffer, merge-point table and update list are not built | Later work. `hint_o` is driven to zero and `mp_stream_i` is not read. The FTQ metadata carries `ConfNone` and zero merge-point fields. |
| `top_dr03_random_start`, `top_random_1` to `top_random_3`, `top_trace_switch_interp` and `top_trace_threaded_interp` fail while the reference model has no VPC rules | With `CTRL.VPC_EN` set from reset, the model still expects the BTB target of every indirect exit and knows no VPC training, so its `enq`, `ubtb`, `btb`, `bim`, `tag` and `drop` groups report walk blocks and virtual-slot training. The checks stay on. |
| A repair of the youngest entry of a full FTQ reaches s1 only when an entry commits | Nothing younger is squashed, and s1 issues no lookup while the FTQ is full, so the three-cycle restart of the interface guide is missed. Better indirect prediction keeps the FTQ full more often, and `top_trace_switch_interp` reports it. |
| `mbp_fetch_gen` and `mbp_train` miss 2.5 ns in unit synthesis (-185 ps and -147 ps) | Paths from BTB read data to the restore outputs and the lookup request, and from the lookup request to the training read addresses. |
| Confidence and cost, wrong-path buffer, merge-point table and update list are not built | Later work. `hint_o` is driven to zero and `mp_stream_i` is not read. The FTQ metadata carries `ConfNone` and zero merge-point fields. |
| `mbp_fetch_gen` got 40 ps slower with the VPC walk (-236 ps against -196 ps from the same flow on the design before it) | A block that can start a walk holds s1 in the cycle its indirect exit is found at s2, which puts the walk condition on the path from BTB data to the lookup request. |
| The whole design misses 2.5 ns, -185 ps by the layout estimate of `make synth-mbp_top` | Three rounds of restructuring (parallel s2 exit candidates, late bank selection in training, registered usefulness reads and writes) brought it from -1,047 ps. The worst path now runs from the BTB's registered bank select through the s2 remainder decision to the tagged-table RAM address. |
| `mbp_fetch_gen` misses 2.5 ns in unit synthesis (-236 ps) | Paths from BTB read data to the restore outputs and the lookup request. |
| `mbp_train` meets 2.5 ns by the layout estimate of `make synth-mbp_train` (+2 ps) but misses it in synthesis (-126 ps) | The synthesis path runs from the lookup request through the cancel of this cycle's read to the BTB queue's choice of the next read. The layout estimate's worst path runs from the lookup request to a tagged-table read valid. |
| `top_dr02_same_cycle` sends one late resolve beyond the exit where it asks for two | The model finds no mismatch. The count depends on when training updates the tables. Listed in `dv/known_issues.mk`. |
| A block trained through its virtual slots holds the commit reader for 28 cycles on average in `train_unit` under full lookup load, where most walked blocks mispredict | The walk reads eight sets and trains up to eight TAGE slots, and later blocks wait so that the walk's reads and writes keep commit order. The effect on fetch throughput is not measured yet. |
| `mbp_fetch_gen` and `mbp_train` miss 2.5 ns in unit synthesis (-236 ps and -147 ps) | Paths from BTB read data to the restore outputs and the lookup request, and from the lookup request to the training read addresses. |
| A VPC training walk still holds every later block that trains a conditional or meets one of its BTB sets | The walk stops reading once it has found the target, and blocks without a conditional pass it, but a mispredict walk still reads up to eight sets through the BTB queue's one read port, often in banks that prediction walks hold. A later walk always waits. |
| Commit throughput of training falls to about 0.85 blocks per cycle under heavy misprediction | Allocation, a second use-alternate update and aging hold the commit reader. |
| A burst of 48 new jumps drops 10 BTB operations | The BTB queue has four entries. Drops are counted. |
| `make test-verilator` has not been run on the whole suite with its optimized build | Every registered test ran under Verilator in the coverage build (`make coverage`): all pass except nine known failures, and five known failures pass there because Verilator's random stimulus differs. `train_unit` needed a declaration moved to build under Verilator. Stimulus that assigns one variable twice in a time step with non-blocking assignments inside a loop hits a Verilator scheduling fault, so testbenches drive ports with blocking assignments after the clock edge. |
| The cover point `FlushDuringWalk` is missed by `make coverage` | Only `top_vpc_context` reaches it, and that known failure stops on `$fatal` before its data is written. Lines (99.8%) and branches (99.9%) meet the 90% target. |
| `mbp_ftq` lines 61 to 64 show no count in `make coverage` | The function `exit_offset_of` drives `fetch_o.exit_offset` in every cycle, so the count appears lost in Verilator's optimization. Not traced further. |
| The training unit testbench never fills the bimodal queue and does not detect a missing usefulness replay | The top-level reference model catches the missing replay. |
| Unit testbenches were written by the designers of their units | Only the top-level testbench and the reference model were written without reading the RTL. |
| Coverage, equivalence checking and gate-level simulation are not set up | They join once every unit runs at the top level. |
| A read in a training queue can wait without limit while operations that merge on another row arrive every cycle | Each such operation forwards in the cycle it arrives and takes the single read and forward slot, and the starvation counter counts only cycles lost to the lookup and the walk. `make formal` reports `train_queue_progress` as a known failure. |
| The training queue's safety properties are proved only for eight cycles after reset | k-induction with the queue's entry rules has not closed. The return stack, wrong-path buffer and update list proofs are unbounded. |
| The FTQ pointer order has no formal proof | `mbp_ftq` takes its depth from the package constant `FtqDepth`, and at 128 entries it is too large for the proof tools. A depth parameter would allow a proof at 8 entries. |
| Formal proofs, equivalence checking and gate-level simulation are not set up | They join once every unit runs at the top level. |
| A restart reaches the first stage up to nine cycles late while the FTQ is full of committed blocks | A VPC training walk holds the commit reader, so committed entries are not freed and the first stage issues nothing. The interface guide wants the third cycle and has no exception for a full FTQ. Seen by the monitor's restart check in `top_vpc_dr06`, `top_vpc_all_useful`, `top_vpc_same_cycle`, `top_vpc_context` and the interpreter traces. |
| VPC training drops 14.6% of the updates on the threaded-code trace (DR-13) | `top_trace_threaded_interp` fails its 1% target. With VPC off the drop rate is 0.000%. |
| Some VPC training-walk updates are never written and never refused, and the drop net cannot say which of a walk's operations a refusal took | The reference model reports them in the random tests and the traces. A lost usefulness raise before an all-eight-useful walk starts 1,832 mismatches in `top_trace_switch_interp`. |
| A new virtual entry was written with the block's mispredicted target in `top_vpc_context` | Seen once at cycle 8,817 of the model (bank 1, set 240, way 3). |
| Coverage, formal proofs, equivalence checking and gate-level simulation are not set up | They join once every unit runs at the top level. |
| A restart reaches the first stage one or two cycles late while the FTQ is full of committed blocks | Training walks that hold the commit reader still let committed entries pile up when a mispredicted dispatch branch comes every two or three blocks. The interface guide wants the third cycle and has no exception for a full FTQ. The monitor's restart check reports 3 such restarts in `top_vpc_dr06` and 3 in `top_vpc_same_cycle` (1,648 and 1,845 before the walks were shortened). |
| `top_vpc_context` reports one restart two cycles late | Seen at cycle 75,251. An earlier build failed the same check once just after two context flushes five cycles apart. Whether a full FTQ or the flush sequence delays it is not yet placed. |
| The reference model raises the usefulness of a correct prediction's winning slot even when an earlier walk has given that slot another target | The microarchitecture guide (*VPC training*) raises it only while the entry still holds the target, and the unit does so. The model then expects a raise that never comes, which is the usefulness mismatch that starts 2,078 mismatches in `top_trace_switch_interp`. With the model changed to check the target, the test passes. |
| `top_vpc_random` reports two BTB mismatches at cycle 38,637 | A placed entry and a usefulness raise on bank 2, set 11. Main shows the same two, and a model that checks the raise's target still reports them. The fault is not placed yet. |
| A new virtual entry was written with the block's mispredicted target in `top_vpc_context` | Seen once at cycle 8,817 of an earlier model build (bank 1, set 240, way 3), and not seen since. |
| Coverage, formal proofs, equivalence checking and gate-level simulation are not set up | They join once every unit runs at the top level. |
| A VPC walk can be decided one cycle past ceil(k/2)+2 | Training can take a bank of the walk's pair before `vpc_active` is set, and a micro-BTB entry with another exit delays the slot-1 read. The microarchitecture guide allows both and the requirement allows neither. `top_vpc_latency` and `top_vpc_latency_seed2` fail on slots 7 and 8 (two walks each, both after a steal) and are listed in `dv/known_issues.mk`. The other VPC tests print such walks by cause. |
| Indirect mispredicts on the switch-dispatch trace with VPC on rose with the shorter training walks, from 9.82 to 19.11 per thousand instructions (9.91 to 18.01 on the second seed) | The training walk changes are the only difference between the two runs. Which of them costs the accuracy is not measured. The figure has no target. |
| `fetch_gen_unit`, `fetch_gen_unit_random`, `tage_unit` and `train_unit` fail since the VPC ports were added | The units' own assertions fire on the new VPC inputs (unknown values, a virtual read during the initialization walk, a lookup during a walk), and the fetch-generator testbench then sees no block. |
