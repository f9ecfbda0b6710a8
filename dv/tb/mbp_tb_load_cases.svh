// Full-load training cases

// Every taken exit of these programs appends footprint 0 with path bit 1, so the global history
// keeps its reset value of zero and the path history turns to all ones. A branch then reads the
// same tagged entries on every visit, whatever the other branches did, and its provider and
// alternate follow from its own outcomes alone.
localparam int LoadRegister = 8;
localparam int LoadChain = 20;
localparam int LoadPreludeRegions = 40;
localparam int LoadPrelude = 3000;
localparam int LoadJumpLimit = 6;
localparam logic [31:0] LoadCtrlNoTage = 32'h0000_001d;

// Trained conditional records by provider and alternate class
typedef struct {
  longint bim_needed;  // bimodal provider, recorded counter not saturated toward the outcome
  longint bim_saturated;
  longint bim_alt_differs;  // tagged provider, bimodal alternate, bimodal direction not the outcome
  longint bim_alt_agrees;
  longint tag_alt_differs;  // tagged provider and alternate with different predictions
  longint tag_alt_agrees;
  longint unrecorded;  // conditional without prediction metadata
  longint other;  // trained records that are not conditional
  longint provider[NumTagged+1];
  longint conditional;
} load_classes_t;

// Refusals by queue: 0 the BTB, 1 the bimodal table, 2 + t tagged table t
localparam int LoadQueues = NumTagged + 2;

// Consecutive regions visited in one pass, with the halfwords and outcomes of their
// conditionals. Region i adds stagger * i not-taken visits to the prefix of a conditional.
// With kinds set, region i holds only the conditionals whose bit is set in kinds[i mod size].
typedef struct {
  int base;
  int count;
  int halfwords[$];
  string prefix[$];
  string pattern[$];
  int stagger[$];
  int kinds[$];
} load_run_t;

load_run_t load_runs[$];
logic load_use_alt_low;
int load_limit[int];

// ---------------------------------------------------------------------------
// Program layout
// ---------------------------------------------------------------------------

// Halfword of a target in region to that gives a branch at branch footprint 0, or -1
function automatic int load_target(input addr_t branch, input int to);
  int limit;
  limit = load_limit.exists(to) ? load_limit[to] : 0;
  for (int h = 0; h <= limit; h += 2) begin
    logic [2:0] footprint;
    footprint = exit_footprint(branch, region(to) + addr_t'(2 * h));
    if (footprint[1:0] == 2'b00) return h;
  end
  return -1;
endfunction

// Region k of a run, each conditional taken to the next region
function automatic void load_region(input int k, input int index, input load_run_t run);
  int target;
  string wait_visits;
  cursor = region(k);
  foreach (run.halfwords[c]) begin
    if (run.kinds.size() != 0 && !run.kinds[index%run.kinds.size()][c]) continue;
    wait_visits = "";
    repeat (run.stagger[c] * index) wait_visits = {wait_visits, "N"};
    fill_addi_to(region(k) + addr_t'(2 * run.halfwords[c]), LoadRegister);
    target = load_target(cursor, k + 1);
    if (target < 0) $fatal(1, "load program: no target for the branch at %h", cursor);
    cond_prefix[cursor]  = {wait_visits, run.prefix[c]};
    cond_pattern[cursor] = run.pattern[c];
    put32(enc_branch(0, LoadRegister, 0, cursor, region(k + 1) + addr_t'(2 * target)));
  end
  fill_addi_to(region(k + 1), LoadRegister);
endfunction

// A jump in region k to region to with footprint 0 and path bit 1
function automatic void load_jump(input int k, input int to);
  int order[3] = '{10, 14, 6};
  foreach (order[i]) begin
    int target;
    target = load_target(region(k) + addr_t'(2 * order[i]), to);
    if (target < 0) continue;
    cursor = region(k);
    fill_addi_to(region(k) + addr_t'(2 * order[i]), LoadRegister);
    put32(enc_jal(0, cursor, region(to) + addr_t'(2 * target)));
    fill_addi_to(region(k + 1), LoadRegister);
    return;
  end
  $fatal(1, "load program: no halfword in region %0d for a jump to region %0d", k, to);
endfunction

// The prelude: a chain of jumps that turns the path history to all ones, and with
// load_use_alt_low straight regions closed by a loop branch taken twice. The loop branch
// allocates, and its second visit meets its new entry while the use-alternate counter holds
// its reset value 8, which takes the alternate and lowers the counter to 7, so that the runs
// start with the provider chosen for every weak new entry whose alternate differs.
function automatic void load_prelude(input int entry);
  int ring;
  int last;
  addr_t loop_branch;
  load_limit[LoadPrelude] = LoadJumpLimit;
  for (int k = 0; k < LoadChain; k++) begin
    load_limit[LoadPrelude+k+1] = LoadJumpLimit;
    load_jump(LoadPrelude + k, LoadPrelude + k + 1);
  end
  ring = LoadPrelude + LoadChain;
  if (load_use_alt_low) begin
    last   = ring + LoadPreludeRegions - 1;
    cursor = region(ring);
    fill_addi_to(region(last) + 20, LoadRegister);
    loop_branch = cursor;
    cond_prefix[loop_branch] = "TT";
    cond_pattern[loop_branch] = "N";
    put32(
        enc_branch(
        0, LoadRegister, 0, loop_branch, region(ring) + addr_t'(2 * load_target(loop_branch, ring))
        ));
    if (load_target(loop_branch, ring) < 0) $fatal(1, "load program: no target for the loop");
    fill_addi_to(region(last + 1), LoadRegister);
    ring = last + 1;
  end
  load_jump(ring, entry);
endfunction

// Write the runs of load_runs as one ring behind the prelude and walk the program
function automatic void load_program(input int count);
  program_begin(ProgramBase, 512 * 1024);
  load_limit.delete();
  foreach (load_runs[r]) begin
    for (int i = 0; i < load_runs[r].count; i++)
    load_limit[load_runs[r].base+i] = load_runs[r].halfwords[0];
    load_limit[load_runs[r].base+load_runs[r].count] = LoadJumpLimit;
  end
  foreach (load_runs[r]) begin
    for (int i = 0; i < load_runs[r].count; i++)
    load_region(load_runs[r].base + i, i, load_runs[r]);
    load_jump(load_runs[r].base + load_runs[r].count, load_runs[(r+1)%load_runs.size()].base);
  end
  load_prelude(load_runs[0].base);
  program_walk(region(LoadPrelude), count);
endfunction

// Base region of the k-th run of regions that share bimodal rows: 512 * m regions on, with m
// 0, 9, 18 and 27. These differ by 8 or more in region bits 15:9, which the tagged set takes,
// so no two runs meet in a tagged set, and they differ in the region bits of the tag.
function automatic int load_base(input int k);
  int steps[4] = '{0, 9, 18, 27};
  return 8 + 512 * steps[k];
endfunction

// A run with one conditional at each of the given halfwords, all with the same outcomes
function automatic load_run_t load_run(input int base, input int count, input int halfwords[$],
                                       input string prefix, input string pattern);
  load_run_t run;
  run.base = base;
  run.count = count;
  run.halfwords = halfwords;
  foreach (halfwords[c]) begin
    run.prefix.push_back(prefix);
    run.pattern.push_back(pattern);
    run.stagger.push_back(0);
  end
  return run;
endfunction

// ---------------------------------------------------------------------------
// Programs by class
// ---------------------------------------------------------------------------

// Halfwords of the conditionals of a region with conds of them, all with path bit 1
function automatic void load_halfwords(input int conds, output int halfwords[$]);
  int choices[3] = '{6, 10, 14};
  halfwords.delete();
  for (int c = 0; c < conds; c++) halfwords.push_back(choices[c]);
endfunction

// Tagged provider and tagged alternate that disagree. Every conditional is taken on its first
// two visits and never again. The first taken visit allocates in table 1 and the second
// strengthens that entry. The first not-taken visit mispredicts from it and allocates in table 2
// with a not-taken counter, and table 1 keeps its taken counter from then on, because only the
// provider's counter is trained. The conditionals of a region share their tagged sets, so each
// starts three visits after the one before it, when the earlier entries have usefulness 1 and
// are no victims.
function automatic load_run_t load_tag_alt_run(input int base, input int regions, input int conds);
  int halfwords[$];
  load_run_t run;
  load_halfwords(conds, halfwords);
  run = load_run(base, regions, halfwords, "TT", "N");
  if (conds > 1) run.prefix[1] = "NNNTT";
  if (conds > 2) run.prefix[2] = "NNNNNNTT";
  return run;
endfunction

function automatic void build_load_tag_alt(input int regions, input int conds, input int count);
  load_runs.delete();
  load_use_alt_low = 1'b1;
  load_runs.push_back(load_tag_alt_run(8, regions, conds));
  load_program(count);
endfunction

// Tagged provider with the bimodal table as alternate, whose bimodal direction is not the
// outcome. Each bimodal counter is shared by an always-taken branch and a not-taken one in
// regions a multiple of 512 apart (load_base), which share the bimodal row and bank but not
// their tagged sets or tags. Their visits lie a run apart, longer than a block takes from
// lookup to training, so each reads the counter that the other left, steps it across and finds
// it on the wrong side again on its next visit.
//
// A branch enters the BTB only when it is taken, and that first visit mispredicts and allocates
// a taken entry in table 1. The not-taken branch is taken on its first visit and not taken from
// then on, while the counter is below 2 and the use-alternate counter at 8 or more: its weak new
// entry yields to the bimodal alternate, which is right, and steps to a not-taken counter. Each
// taken branch starts later, one region a lap, and steps the counter to 2. Its next visit finds
// it back at 1 and its own weak new entry disagreeing with the bimodal table. The first eight of
// these take the alternate, mispredict and allocate a second entry, which brings the
// use-alternate counter back below 8 (the not-taken branches raised it to 15). From then on the
// weak new entry provides, and the taken branch keeps table 1 with the bimodal alternate.
//
// With two conditionals per region, the first is a not-taken branch and the second a taken one,
// with three the first two are not-taken and the third taken. Each counter gets its partner in
// a run of its own with one conditional per region. A later conditional of a region starts only
// after the entry of the one before it has reached usefulness 1, because they share their
// tagged sets. The four runs of three conditionals fill the micro-BTB with 12 regions each, so
// some partners lie only 13 blocks apart.
function automatic void load_taken_member(ref load_run_t run, input int c, input int wait_laps);
  run.prefix[c]  = "T";
  run.pattern[c] = "T";
  repeat (wait_laps) run.prefix[c] = {"N", run.prefix[c]};
  run.stagger[c] = 1;
endfunction

function automatic void load_not_taken_member(ref load_run_t run, input int c, input int wait_laps);
  run.prefix[c]  = "T";
  run.pattern[c] = "N";
  repeat (wait_laps) run.prefix[c] = {"N", run.prefix[c]};
  run.stagger[c] = (wait_laps == 0) ? 0 : 1;
endfunction

function automatic void build_load_bim_alt(input int regions, input int conds, input int count);
  int halfwords[$];
  load_run_t main;
  load_run_t partner;
  load_runs.delete();
  load_use_alt_low = 1'b0;
  load_halfwords(conds, halfwords);
  main = load_run(8, regions, halfwords, "T", "N");
  case (conds)
    1: begin
      load_taken_member(main, 0, 3);
      partner = load_run(load_base(1), regions, '{6}, "T", "N");
      load_runs.push_back(main);
      load_runs.push_back(partner);
    end
    2: begin
      load_not_taken_member(main, 0, 0);
      load_taken_member(main, 1, 4);
      load_runs.push_back(main);
      partner = load_run(load_base(1), regions, '{6}, "T", "T");
      load_taken_member(partner, 0, 3);
      load_runs.push_back(partner);
      load_runs.push_back(load_run(load_base(2), regions, '{10}, "T", "N"));
    end
    default: begin
      load_not_taken_member(main, 0, 0);
      load_not_taken_member(main, 1, 4);
      load_taken_member(main, 2, 8);
      load_runs.push_back(main);
      partner = load_run(load_base(1), regions, '{6}, "T", "T");
      load_taken_member(partner, 0, 3);
      load_runs.push_back(partner);
      partner = load_run(load_base(2), regions, '{10}, "T", "T");
      load_taken_member(partner, 0, 8);
      load_runs.push_back(partner);
      load_runs.push_back(load_run(load_base(3), regions, '{14}, "T", "N"));
    end
  endcase
  load_program(count);
endfunction

// Bimodal provider with counters that step. Every branch trains through the bimodal table as
// provider, because the test clears CTRL.TAGE_EN. Each is taken once to enter the BTB and then
// not taken twice and taken once in turn, so that two visits in three find the counter short of
// the outcome's end: it rises from 0 to 1 on the taken visit and falls back on the next one.
// The taken visits mispredict, and without them no counter of a bimodal provider would move
// (the counter can only leave its end of the range on an outcome that it mispredicts).
function automatic void build_load_bimodal(input int regions, input int conds, input int count);
  int halfwords[$];
  load_runs.delete();
  load_use_alt_low = 1'b0;
  load_halfwords(conds, halfwords);
  load_runs.push_back(load_run(8, regions, halfwords, "T", "NNT"));
  load_program(count);
endfunction

// The pairs of build_load_bim_alt and the conditionals of build_load_tag_alt in one ring.
// Regions alternate between the two kinds: even regions of the first run hold the taken
// branches and those of the second run (load_base(1)) the not-taken ones. Odd regions of the
// first run hold the tagged pairs, with conds conditionals each, and those of the second run
// hold no branch, because they share their bimodal counters with the first run's. The tagged
// pairs start after the eighth taken branch has brought the use-alternate counter below 8.
function automatic void build_load_mix(input int regions, input int conds, input int count);
  int halfwords[$];
  load_run_t runs[2];
  load_runs.delete();
  load_use_alt_low = 1'b0;
  load_halfwords(conds, halfwords);
  halfwords.push_front(6);
  for (int r = 0; r < 2; r++) begin
    runs[r] = load_run(load_base(r), regions, halfwords, "TT", "N");
    runs[r].kinds = '{1, (r == 0) ? ((1 << (conds + 1)) - 2) : 0};
    if (r == 0) load_taken_member(runs[r], 0, 3);
    else load_not_taken_member(runs[r], 0, 0);
    for (int c = 1; c <= conds; c++) begin
      runs[r].prefix[c] = "TT";
      repeat (24 + 3 * (c - 1)) runs[r].prefix[c] = {"N", runs[r].prefix[c]};
    end
    load_runs.push_back(runs[r]);
  end
  load_program(count);
endfunction

// ---------------------------------------------------------------------------
// Measurement
// ---------------------------------------------------------------------------

function automatic void load_classify(input ftq_commit_t c, inout load_classes_t k);
  ftq_block_t b;
  tage_pred_t p;
  logic outcome;
  b = c.block;
  for (int r = 0; r < NumRecords; r++) begin
    if (!b.rec[r].valid || b.rec[r].false_hit) continue;
    if (b.rec[r].btype != BrCond) begin
      k.other++;
      continue;
    end
    k.conditional++;
    if (r >= NumSlots || c.meta.conf[r] == ConfNone) begin
      k.unrecorded++;
      continue;
    end
    p = c.meta.tage[r];
    outcome = b.exit_kind == ExitTaken && b.exit_rec == exit_rec_e'(r);
    k.provider[p.provider]++;
    if (p.provider == 0) begin
      if (p.provider_ctr != (outcome ? 3'd3 : 3'd0)) k.bim_needed++;
      else k.bim_saturated++;
    end else if (p.alt == 0) begin
      if (p.alt_taken != outcome) k.bim_alt_differs++;
      else k.bim_alt_agrees++;
    end else begin
      if (p.provider_taken != p.alt_taken) k.tag_alt_differs++;
      else k.tag_alt_agrees++;
    end
  end
endfunction

function automatic string load_queue_name(input int q);
  if (q == 0) return "BTB";
  if (q == 1) return "bimodal";
  return $sformatf("T%0d", q - 1);
endfunction

function automatic real load_share(input longint part, input longint whole);
  return (whole == 0) ? 0.0 : 100.0 * real'(part) / real'(whole);
endfunction

// Training refusals under full prediction load for one provider and alternate class. The
// figure is refusals on the train_drop net over the records trained in the window. The test
// fails when the class is not reached, when the load falls below 0.99 blocks per cycle, when a
// repair starts in the window, or at 1% refused or more.
task automatic test_load();
  string kind;
  int conds;
  int regions;
  int cycles;
  int warm;
  load_classes_t classes;
  longint refused[LoadQueues];
  longint refused_total;
  longint blocks;
  longint committed;
  longint trained;
  longint repairs;
  longint enq_at[FtqDepth];
  int enq_region[FtqDepth];
  int refused_regions[int];
  string regions_seen;
  longint latency_sum;
  longint latency_worst;
  longint latency_count;
  string watched[5] = '{"lookup_replay", "s2_override", "s3_override", "train_starve", "ubtb_hit"};
  longint seen[5];
  string events_seen;
  real drop;
  real fetched_rate;
  real committed_rate;
  real bimodal_share;
  real bim_alt_share;
  real tag_alt_share;
  string queues;

  if (!$value$plusargs("class=%s", kind)) kind = "tag_alt";
  if (!$value$plusargs("conds=%d", conds) || conds < 1 || conds > 3) conds = 1;
  if (!$value$plusargs("cycles=%d", cycles) || cycles < 3000) cycles = 3000;
  if (!$value$plusargs("warm=%d", warm)) warm = 40000;
  fast_models();
  u_backend.right_resolve_percent = 30;

  // Pick ring sizes that keep every block with a taken exit in the micro-BTB (64 entries) and,
  // where the micro-BTB leaves room, runs longer than a block takes from lookup to training
  case (kind)
    "tag_alt": begin
      if (!$value$plusargs("regions=%d", regions)) regions = 40;
      build_load_tag_alt(regions, conds, 200000);
    end
    "bim_alt": begin
      if (!$value$plusargs("regions=%d", regions))
        regions = (conds == 1) ? 30 : (conds == 2) ? 19 : 12;
      build_load_bim_alt(regions, conds, 200000);
    end
    "bimodal": begin
      if (!$value$plusargs("regions=%d", regions)) regions = 40;
      build_load_bimodal(regions, conds, 200000);
    end
    "mix": begin
      if (!$value$plusargs("regions=%d", regions)) regions = (conds == 3) ? 20 : 30;
      build_load_mix(regions, conds, 200000);
    end
    default: begin
      tb_error($sformatf("load: unknown class %s", kind));
      return;
    end
  endcase
  start_program(1'b0);
  if (kind == "bimodal") apb_write(RegCtrl, ctrl_with_pf(LoadCtrlNoTage));
  $display("load: %s, %0d conditionals per region, %0d regions a run, warming up", kind, conds,
           regions);

  // Warm the tables at a lower load, where few operations are refused, so that every branch
  // ends up with the entries that its outcomes were chosen for
  u_icache.stall_percent = 60;
  run_until(warm, 200000);

  // Empty the FTQ with a back-end redirect and let the ring settle at full load. A full FTQ
  // would leave fetch and not prediction to set the pace, unlike a cold start.
  u_icache.stall_percent = 0;
  u_backend.redirect_wanted = 1'b1;
  repeat (500) @(posedge clk_i);

  // Count refusals by queue, classes of trained records and commit latency over the window
  classes = '{default: 0};
  foreach (classes.provider[i]) classes.provider[i] = 0;
  refused = '{default: 0};
  latency_sum = 0;
  latency_worst = 0;
  latency_count = 0;
  foreach (enq_at[i]) enq_at[i] = -1;
  blocks = u_icache.accepted;
  committed = u_monitor.committed_blocks;
  trained = u_monitor.trained_records;
  repairs = repairs_total();
  foreach (watched[i]) seen[i] = u_monitor.events_of(watched[i]);
  repeat (cycles) begin
    @(posedge clk_i);
    for (int q = 0; q < LoadQueues; q++) if (dut.train_drop.valid[q]) refused[q]++;
    if (dut.train_drop.valid != '0 && enq_at[dut.train_drop.ftq_idx] >= 0) begin
      if (refused_regions.exists(enq_region[dut.train_drop.ftq_idx]))
        refused_regions[enq_region[dut.train_drop.ftq_idx]]++;
      else refused_regions[enq_region[dut.train_drop.ftq_idx]] = 1;
    end
    if (dut.ftq_enq.valid && dut.ftq_enq_ready) begin
      enq_at[dut.ftq_enq_idx] = cycle;
      enq_region[dut.ftq_enq_idx] = int'(dut.ftq_enq.block.start_pc[PcWidth-1:OffsetWidth] -
                                         pc_of(ProgramBase) / (1 << OffsetWidth));
    end
    if (dut.commit_valid && dut.commit_ready) begin
      load_classify(dut.commit, classes);
      if (enq_at[dut.commit.idx] >= 0) begin
        latency_sum += cycle - enq_at[dut.commit.idx];
        if (cycle - enq_at[dut.commit.idx] > latency_worst)
          latency_worst = cycle - enq_at[dut.commit.idx];
        latency_count++;
      end
    end
  end
  blocks = u_icache.accepted - blocks;
  committed = u_monitor.committed_blocks - committed;
  trained = u_monitor.trained_records - trained;
  repairs = repairs_total() - repairs;
  events_seen = "";
  foreach (watched[i])
    events_seen = {
      events_seen, $sformatf(" %s %0d", watched[i], u_monitor.events_of(watched[i]) - seen[i])
    };
  refused_total = 0;
  queues = "";
  for (int q = 0; q < LoadQueues; q++) begin
    refused_total += refused[q];
    if (refused[q] != 0) queues = {queues, $sformatf(" %s %0d", load_queue_name(q), refused[q])};
  end
  fetched_rate = real'(blocks) / real'(cycles);
  committed_rate = real'(committed) / real'(cycles);
  drop = (trained == 0) ? 100.0 : 100.0 * real'(refused_total) / real'(trained);
  bimodal_share = load_share(classes.bim_needed, trained);
  bim_alt_share = load_share(classes.bim_alt_differs, trained);
  tag_alt_share = load_share(classes.tag_alt_differs, trained);

  $display(
      "load: %0d cycles, %0d blocks fetched (%.3f per cycle), %0d committed (%.3f per cycle), %0d repairs started",
      cycles, blocks, fetched_rate, committed, committed_rate, repairs);
  $display("load: blocks commit %.1f cycles after their FTQ write on average, %0d at worst",
           (latency_count == 0) ? 0.0 : real'(latency_sum) / real'(latency_count), latency_worst);
  $display("load: events in the window:%s", events_seen);
  $display(
      "load: %0d trained records, %0d conditional; bimodal provider: %0d stepping (%.1f%%), %0d saturated",
      trained, classes.conditional, classes.bim_needed, bimodal_share, classes.bim_saturated);
  $display("load: tagged provider with bimodal alternate: %0d off the outcome (%.1f%%), %0d on it",
           classes.bim_alt_differs, bim_alt_share, classes.bim_alt_agrees);
  $display(
      "load: tagged provider with tagged alternate: %0d disagreeing (%.1f%%), %0d agreeing; %0d without metadata, %0d not conditional",
      classes.tag_alt_differs, tag_alt_share, classes.tag_alt_agrees, classes.unrecorded,
      classes.other);
  $display("load: providers bimodal %0d T1 %0d T2 %0d T3 %0d T4 %0d T5 %0d T6 %0d T7 %0d T8 %0d",
           classes.provider[0], classes.provider[1], classes.provider[2], classes.provider[3],
           classes.provider[4], classes.provider[5], classes.provider[6], classes.provider[7],
           classes.provider[8]);
  $display("load: %0d refusals for %0d trained records (%.3f%%, target below 1%%), by queue:%s",
           refused_total, trained, drop, (queues == "") ? " none" : queues);

  // List the regions of the refused blocks, counted from the program base
  regions_seen = "";
  foreach (refused_regions[k])
    regions_seen = {regions_seen, $sformatf(" %0d:%0d", k, refused_regions[k])};
  if (regions_seen != "")
    $display("load: refusals by block region (region:refusals):%s", regions_seen);

  // Check the class, the load and the refusals
  case (kind)
    "bimodal":
    if (bimodal_share <= 50.0)
      tb_error($sformatf(
               "%.1f%% of the trained records stepped a bimodal provider, more than 50%% needed",
               bimodal_share
               ));
    "bim_alt":
    if (bim_alt_share <= 50.0)
      tb_error($sformatf(
               "%.1f%% of the trained records had a bimodal alternate off the outcome, more than 50%% needed",
               bim_alt_share
               ));
    "tag_alt":
    if (tag_alt_share <= 50.0)
      tb_error($sformatf(
               "%.1f%% of the trained records had a disagreeing tagged alternate, more than 50%% needed",
               tag_alt_share
               ));
    default:
    if (bim_alt_share < 20.0 || tag_alt_share < 20.0)
      tb_error($sformatf(
               "mix reached %.1f%% bimodal alternates off the outcome and %.1f%% disagreeing tagged alternates, at least 20%% each needed",
               bim_alt_share,
               tag_alt_share
               ));
  endcase
  if (committed_rate < 0.99 || fetched_rate < 0.99)
    tb_error(
        $sformatf(
        "load below one block per cycle: %.3f fetched, %.3f committed", fetched_rate, committed_rate
        ));
  if (repairs != 0) tb_error($sformatf("%0d repairs started in the measured window", repairs));
  if (trained == 0) tb_error("no record trained in the window");
  if (drop >= 1.0)
    tb_error(
        $sformatf(
        "%.3f%% of training updates refused (%0d:%s), target below 1%%", drop, refused_total, queues
        ));
  drain();
endtask
