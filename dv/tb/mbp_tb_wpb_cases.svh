// Late start beats of the wrong-path buffer

localparam addr_t LateLoopBase = 64'h0060_0000;
localparam int LateStartKinds = 4;
localparam string LateStartNames[LateStartKinds] = '{
    "before the branch retired",
    "in the branch's retire cycle",
    "after the branch retired",
    "after a younger retirement"
};

// Start beats as the unit saw them, newest last
typedef struct packed {
  longint at;
  int     kind;
  pc_t    br_pc;
  logic   cond;
} late_start_t;

logic late_checks = 1'b0;
late_start_t late_starts[$];
longint late_start_count[LateStartKinds] = '{default: 0};
longint late_merge_count[LateStartKinds] = '{default: 0};
longint late_abandon_count[LateStartKinds] = '{default: 0};
longint late_inserts = 0;

// Loop exits of the directed case, followed from the ports
pc_t late_branch_pc = '0;
pc_t late_merge_pc = '0;
pc_t late_after_pc[3] = '{default: '0};
longint late_branch_at = -1;
ftq_idx_t late_branch_idx = '0;
logic late_branch_alone = 1'b0;
logic late_tracking = 1'b0;
logic late_exit = 1'b0;
logic late_exact = 1'b0;
longint late_exit_start = -1;
longint late_branch_start = -1;
logic late_branch_was_alone = 1'b0;
longint late_first_step = -1;
int late_beats = 0;
int late_after = 0;
longint late_insert_due = -1;
longint late_exits = 0;
longint late_exits_exact = 0;
longint late_exit_merges = 0;
longint late_short_inserts = 0;
longint late_pulse_due = -1;
longint late_exit_pulses = 0;
logic late_insert_before = 1'b0;

// Newest start beat before the cycle of a retirement, whose episode that retirement probed
function automatic int late_owner(input longint cause, output late_start_t owner);
  for (int k = late_starts.size() - 1; k >= 0; k--) begin
    if (late_starts[k].at < cause) begin
      owner = late_starts[k];
      return k;
    end
  end
  return -1;
endfunction

function automatic void late_close_exit();
  if (late_exit && late_insert_due < 0)
    tb_error($sformatf("loop exit started in cycle %0d found no merge", late_exit_start));
  late_tracking = 1'b0;
  late_exit = 1'b0;
  late_insert_due = -1;
endfunction

// Follow the directed loop's exits lane by lane
function automatic void late_exit_retire(input retire_t lane, input int lanes);
  if (lane.pc == late_branch_pc) begin
    late_branch_at = cycle;
    late_branch_idx = lane.ftq_idx;
    late_branch_alone = lanes == 1;
  end
  if (!late_exit || late_beats == 0 || late_after == 3) return;
  if (late_after == 0 && cycle != late_exit_start + 2) late_exact = 1'b0;
  if (lane.pc != late_after_pc[late_after])
    tb_error($sformatf(
             "loop exit of cycle %0d: correct-path step %0d retired %h, expected %h",
             late_exit_start,
             late_after + 1,
             lane.pc,
             late_after_pc[late_after]
             ));
  if (late_after == 0) late_first_step = cycle;
  late_after++;
  if (late_after < 3) return;
  if (!late_exact && late_exits - late_exits_exact < 5)
    $display(
        "%s: loop exit of cycle %0d: branch retired in cycle %0d (alone %0b), %0d data beats, first correct-path step in cycle %0d",
        test_name,
        late_exit_start,
        late_branch_start,
        late_branch_was_alone,
        late_beats,
        late_first_step
    );
  late_insert_due = cycle + 3;
  late_pulse_due  = cycle + 4;
  late_exits++;
  if (late_exact) late_exits_exact++;
endfunction

function automatic void late_exit_insert(input mp_insert_t insert);
  late_start_t owner;
  if (insert.distance == 1 && insert.reg_vec == '0) begin
    late_short_inserts++;
    tb_error($sformatf(
             "insert of %h at %h with distance 1 and an empty vector, as a later instance would give",
             insert.br_pc,
             insert.merge_pc
             ));
  end
  if (late_exit && cycle == late_insert_due) begin
    if (insert.br_pc != late_branch_pc || insert.merge_pc != late_merge_pc ||
        insert.distance != 3 || insert.reg_vec != reg_vec_t'(1) << 31)
      tb_error($sformatf(
               "loop exit of cycle %0d: insert %h at %h distance %0d vector %h, expected %h at %h distance 3 vector %h",
               late_exit_start,
               insert.br_pc,
               insert.merge_pc,
               insert.distance,
               insert.reg_vec,
               late_branch_pc,
               late_merge_pc,
               reg_vec_t'(1) << 31
               ));
    else late_exit_merges++;
    late_close_exit();
    return;
  end
  if (late_owner(cycle - 3, owner) >= 0 && owner.br_pc == late_branch_pc && late_exit)
    tb_error($sformatf(
             "loop exit of cycle %0d: insert in cycle %0d, expected in cycle %0d",
             late_exit_start,
             cycle,
             late_insert_due
             ));
endfunction

// Sample the ports as the unit saw them in the cycle that just ended
function automatic void late_cases_step();
  late_start_t start;
  late_start_t owner;
  int lanes;
  if (!late_checks) return;

  // Check the retire lanes of the directed loop
  lanes = 0;
  for (int l = 0; l < RetireWidth; l++) if (retire[l].valid) lanes++;
  if (late_branch_pc != '0)
    for (int l = 0; l < RetireWidth; l++) if (retire[l].valid) late_exit_retire(retire[l], lanes);

  // Record each start beat with the kind the back end sent it as
  if (mp_stream.valid && mp_stream.start) begin
    if (u_backend.start_log.size() == 0) begin
      tb_error("start beat on the port that the back end did not log");
    end else begin
      start = '{
          at: cycle,
          kind: u_backend.start_log.pop_front(),
          br_pc: mp_stream.br_pc,
          cond: mp_stream.cond
      };
      late_starts.push_back(start);
      if (late_starts.size() > 64) void'(late_starts.pop_front());
      if (start.cond) late_start_count[start.kind]++;
    end
    if (late_branch_pc != '0 && mp_stream.br_pc == late_branch_pc) begin
      if (late_exit && late_insert_due < 0) late_close_exit();
      late_tracking = 1'b1;
      late_exit = 1'b0;
      late_exit_start = cycle;
      late_branch_start = late_branch_at;
      late_branch_was_alone = late_branch_alone;
      late_beats = 0;
      late_after = 0;
      late_insert_due = -1;
      late_exact = late_branch_at == cycle - 1 && late_branch_alone &&
          late_branch_idx == mp_stream.ftq_idx;
    end
  end else if (mp_stream.valid && late_tracking) begin
    // Only an exit streams the taken path from the loop head
    if (late_beats == 0) begin
      late_exit = mp_stream.insn[0].valid && mp_stream.insn[0].pc == late_merge_pc;
      if (!late_exit) late_tracking = 1'b0;
      if (cycle != late_exit_start + 1 || !mp_stream.last) late_exact = 1'b0;
    end else begin
      late_exact = 1'b0;
    end
    late_beats++;
  end

  // Give every insert to the episode that was live when its retirement was presented
  if (dut.mp_insert.valid === 1'b1) begin
    late_inserts++;
    if (late_owner(cycle - 3, owner) >= 0 && owner.cond) late_merge_count[owner.kind]++;
    if (late_branch_pc != '0) late_exit_insert(dut.mp_insert);
  end
  if (late_exit && late_insert_due >= 0 && cycle > late_insert_due) begin
    tb_error($sformatf(
             "loop exit of cycle %0d: no insert in cycle %0d", late_exit_start, late_insert_due));
    late_close_exit();
  end

  // Hold every merge_found pulse to the cycle after its insert
  if (events.merge_found !== late_insert_before)
    tb_error($sformatf(
             "merge_found %b in cycle %0d, insert on mp_insert %b in the cycle before",
             events.merge_found,
             cycle,
             late_insert_before
             ));
  late_insert_before = dut.mp_insert.valid === 1'b1;

  // Time the loop exit's pulse from the retirement that found the merge
  if (late_pulse_due >= 0 && cycle == late_pulse_due) begin
    if (events.merge_found === 1'b1) late_exit_pulses++;
    else
      tb_error(
          $sformatf(
          "no merge_found pulse in cycle %0d, 4 after the loop exit's retirement", late_pulse_due));
    late_pulse_due = -1;
  end

  // Give an abandon pulse two or three cycles after a start beat to that start
  if (events.episode_abandoned && late_starts.size() != 0 &&
      (late_starts[$].at == cycle - 2 || late_starts[$].at == cycle - 3) && late_starts[$].cond)
    late_abandon_count[late_starts[$].kind]++;
endfunction

function automatic void late_figures();
  $display("%s: start beats with cond set, by when they came, and the merges of their episodes:",
           test_name);
  for (int k = 0; k < LateStartKinds; k++)
  $display(
      "%s:   %s: %0d starts, %0d merges, %0d abandoned at the start",
      test_name,
      LateStartNames[k],
      late_start_count[k],
      late_merge_count[k],
      late_abandon_count[k]
  );
  $display("%s: %0d inserts, %0d merge_found, %0d episode_abandoned", test_name, late_inserts,
           u_monitor.events_of("merge_found"), u_monitor.events_of("episode_abandoned"));
  if (u_monitor.events_of("merge_found") != late_inserts)
    tb_error(
        $sformatf(
        "%0d merge_found pulses for %0d inserts", u_monitor.events_of("merge_found"), late_inserts
        ));
endfunction

// A loop whose conditional exit falls through once in 200 runs, with the start beat sent in
// the cycle after the branch retired alone
task automatic test_mp_late_exit();
  addr_t branch;
  program_begin(LateLoopBase, 4096);
  put_addi(31);
  fill_addi_to(LateLoopBase + 128, 10);
  branch = cursor;
  cond_pattern[branch] = {{199{"T"}}, "N"};
  put32(enc_branch(1, 10, 0, branch, LateLoopBase + 4));
  put32(enc_jal(0, cursor, LateLoopBase));
  program_walk(LateLoopBase, 60000);
  late_branch_pc = pc_of(branch);
  late_merge_pc  = pc_of(LateLoopBase + 4);
  late_after_pc  = '{pc_of(branch + 4), pc_of(LateLoopBase), pc_of(LateLoopBase + 4)};
  $display("%s: loop head %h, branch %h, exit jump %h (halfword addresses)", test_name, pc_of(
           LateLoopBase), late_branch_pc, late_after_pc[0]);

  // Resolve the branch two cycles after dispatch, so that the exit's wrong path fits one beat
  fast_models();
  u_backend.resolve_latency_at[branch] = 2;
  u_backend.wrong_flip_percent = 0;
  u_backend.start_after_retire = 1'b1;
  start_program(1'b0);
  apb_write(RegHint, 32'h0000_0000);
  late_checks = 1'b1;
  run_until(59000, 400000);
  drain();
  late_close_exit();
  late_checks = 1'b0;

  late_figures();
  $display(
      "%s: %0d loop exits, %0d with the exact beat order, %0d merges found for them, %0d inserts at distance 1 with an empty vector",
      test_name, late_exits, late_exits_exact, late_exit_merges, late_short_inserts);
  $display("%s: %0d merge_found pulses 4 cycles after the retirement that found the exit's merge",
           test_name, late_exit_pulses);
  mp_require("loop exits", late_exits, 5);
  if (late_exit_pulses != late_exits)
    tb_error($sformatf(
             "%0d of %0d loop exits pulsed merge_found 4 cycles after the retirement",
             late_exit_pulses,
             late_exits
             ));
  if (late_exits_exact != late_exits)
    tb_error($sformatf(
             "%0d of %0d loop exits lost the beat order of the case",
             late_exits - late_exits_exact,
             late_exits
             ));
  if (late_exit_merges != late_exits)
    tb_error($sformatf("%0d of %0d loop exits found their merge", late_exit_merges, late_exits));
  if (u_monitor.events_of("episode_abandoned") != 0)
    tb_error($sformatf(
             "%0d episodes abandoned on a stream that keeps the port rule",
             u_monitor.events_of(
                 "episode_abandoned"
             )
             ));
endtask

// Hammocks with every start beat held a random time after its resolve. With +break_rule some
// streams let younger instructions retire before their last beat, which is the only way a
// start beat can follow a younger retirement.
task automatic test_mp_late_start();
  logic broken;
  broken = $test$plusargs("break_rule");
  build_hammocks('{1, 2, 1, 3, 2, 1, 4, 2}, '{0, 1, 2, 0, 0, 1, 0, 2},
                 '{"", "", "", "", "", "", "", ""}, 30000);
  u_backend.resolve_min = 6;
  u_backend.resolve_max = 16;
  u_backend.start_delay_max = 12;
  if (broken) begin
    u_backend.break_rule_percent = 30;
    u_backend.break_beat_gap = 8;
  end
  start_program(1'b0);
  mp_favour_merge();
  late_checks = 1'b1;
  run_until(25000, 200000);
  drain();
  late_checks = 1'b0;

  late_figures();
  mp_require("late starts (after the branch retired) with a merge", late_merge_count[2], 1);
  mp_require("starts in the branch's retire cycle", late_start_count[1], 1);
  if (broken) begin
    mp_require("starts after a younger retirement", late_start_count[3], 1);
    mp_require("abandons at a start after a younger retirement", late_abandon_count[3], 1);
  end else if (late_start_count[3] != 0) begin
    tb_error(
        $sformatf(
        "%0d start beats after a younger retirement without broken streams", late_start_count[3]));
  end
endtask
