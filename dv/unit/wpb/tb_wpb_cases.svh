// Wrong-path buffer test cases

localparam pc_t MergePc = 47'h0000_4000_0000;
localparam pc_t OlderPc = 47'h0000_5000_0000;

// Registers 1 to n of a destination pattern r(i) = i % 64
function automatic reg_vec_t regs_upto(input int unsigned first, input int unsigned last);
  reg_vec_t v;
  v = '0;
  for (int unsigned i = first; i <= last; i++) v |= dest(1'b1, reg_idx_t'(i % 64));
  return v;
endfunction

// PC number k of set 0: bits 9:5 and 4:0 are equal
function automatic pc_t set0_pc(input int unsigned k);
  return WrongBase + pc_t'((k << 5) | k);
endfunction

// Retire the branch in lane 0, then n correct-path steps eight per cycle
// with rd = step % 64, and the PC hit as step n + 1.
task automatic correct_path(input pc_t br_pc, input ftq_idx_t idx, input int unsigned n,
                            input pc_t hit);
  int unsigned lane;
  retire_lane(0, br_pc, idx);
  lane = 1;
  for (int unsigned c = 1; c <= n + 1; c++) begin
    if (lane == RetireWidth) begin
      step();
      lane = 0;
    end
    if (c <= n) retire_lane(lane, CorrectBase + pc_t'(2 * c), '0, int'(c % 64));
    else retire_lane(lane, hit, '0, 1);
    lane++;
  end
  step();
endtask

task automatic case_hammock();
  begin_case();
  start_beat(BranchPc, 7'd5);
  step();
  data_lane(0, WrongBase, 10);
  data_lane(1, WrongBase + 2, 11);
  data_lane(2, MergePc, 12);
  data_lane(3, MergePc + 2, 13);
  stream.last = 1'b1;
  step();
  retire_lane(0, OlderPc, 7'd4, 9);
  retire_lane(1, BranchPc, 7'd5);
  retire_lane(2, CorrectBase, 7'd5, 20);
  retire_lane(4, CorrectBase + 2, 7'd5, 21);
  retire_lane(5, MergePc, 7'd6, 12);
  retire_lane(6, WrongBase, 7'd6, 30);
  step();
  end_case("short hammock");
  expect_merge("short hammock", BranchPc, MergePc, 3, dest(1, 10) | dest(1, 11) | dest(1, 20
               ) | dest(1, 21));
endtask

task automatic case_window();
  // Merge at step 100
  begin_case();
  start_beat(BranchPc, 7'd9);
  step();
  data_lane(0, WrongBase, 1);
  data_lane(1, WrongBase + 2, 2);
  data_lane(2, WrongBase + 4, 3);
  data_lane(3, WrongBase + 6, 4);
  data_lane(4, MergePc, 5);
  stream.last = 1'b1;
  step();
  correct_path(BranchPc, 7'd9, 99, MergePc);
  end_case("merge at step 100");
  expect_merge("merge at step 100", BranchPc, MergePc, 100, regs_upto(1, 4) | regs_upto(1, 99));

  // The 101st step ends the episode without a merge
  begin_case();
  start_beat(BranchPc, 7'd9);
  step();
  data_lane(0, MergePc, 5);
  stream.last = 1'b1;
  step();
  correct_path(BranchPc, 7'd9, 100, MergePc);
  retire_lane(0, MergePc);
  step();
  end_case("no merge at step 101");
  expect_inserts("no merge at step 101", 0);

  // Wrong-path number 100 merges, number 101 is not captured
  begin_case();
  start_beat(BranchPc, 7'd11);
  step();
  wrong_path(WrongBase, 104);
  retire_lane(0, BranchPc, 7'd11);
  retire_lane(1, WrongBase + pc_t'(2 * 100));
  retire_lane(2, WrongBase + pc_t'(2 * 99), '0, 40);
  step();
  end_case("wrong-path number 100");
  expect_merge("wrong-path number 100", BranchPc, WrongBase + pc_t'(2 * 99), 100, regs_upto(0, 98));
endtask

task automatic case_older_mispredict();
  begin_case();
  // The younger branch's stream is still filling
  start_beat(BranchPc + 47'h40, 7'd10);
  step();
  for (int l = 0; l < 8; l++) data_lane(l, WrongBase + pc_t'(2 * l), l);
  step();
  // The older branch mispredicts and its repair squashes the younger entry
  start_beat(BranchPc, 7'd8);
  squash.valid = 1'b1;
  squash.first = 8'd9;
  squash.last  = 8'd20;
  step();
  data_lane(0, MergePc, 3);
  data_lane(1, MergePc + 2, 4);
  stream.last = 1'b1;
  step();
  // The younger stream's PCs were cleared
  retire_lane(0, BranchPc, 7'd8);
  retire_lane(1, WrongBase, 7'd8, 7);
  retire_lane(2, WrongBase + 2, 7'd8, 8);
  retire_lane(3, MergePc + 2, 7'd8);
  step();
  end_case("older mispredict while filling");
  expect_merge("older mispredict while filling", BranchPc, MergePc + 2, 3, dest(1, 3) | dest(1, 7
               ) | dest(1, 8));
endtask

task automatic case_port_rule();
  // Younger retirement while the stream is open
  begin_case();
  start_beat(BranchPc, 7'd3);
  step();
  data_lane(0, MergePc, 1);
  retire_lane(0, BranchPc, 7'd3);
  retire_lane(1, CorrectBase, 7'd3);
  step();
  data_lane(0, MergePc + 2, 2);
  stream.last = 1'b1;
  step();
  retire_lane(0, MergePc);
  step();
  end_case("younger retirement before the last beat");
  expect_inserts("younger retirement before the last beat", 0);
  expect_abandons("younger retirement before the last beat", 1);

  // Last beat and a younger retirement in one cycle
  begin_case();
  start_beat(BranchPc, 7'd3);
  step();
  data_lane(0, MergePc, 1);
  retire_lane(0, BranchPc, 7'd3);
  step();
  data_lane(0, MergePc + 2, 2);
  stream.last = 1'b1;
  retire_lane(0, MergePc);
  step();
  retire_lane(0, MergePc);
  step();
  end_case("last beat and younger retirement in one cycle");
  expect_inserts("last beat and younger retirement in one cycle", 0);
  expect_abandons("last beat and younger retirement in one cycle", 1);

  // The branch alone may retire before the last beat
  begin_case();
  start_beat(BranchPc, 7'd3);
  step();
  data_lane(0, MergePc, 1);
  retire_lane(0, BranchPc, 7'd3);
  step();
  data_lane(0, MergePc + 2, 2);
  stream.last = 1'b1;
  step();
  retire_lane(0, MergePc + 2);
  step();
  end_case("branch retires before the last beat");
  expect_merge("branch retires before the last beat", BranchPc, MergePc + 2, 2, dest(1, 1));
  expect_abandons("branch retires before the last beat", 0);

  // A start beat in the cycle its own branch retires as the youngest lane
  begin_case();
  start_beat(BranchPc, 7'd3);
  retire_lane(2, BranchPc, 7'd3);
  step();
  data_lane(0, MergePc, 1);
  stream.last = 1'b1;
  step();
  retire_lane(0, MergePc);
  step();
  end_case("start beat in the branch's retire cycle");
  expect_merge("start beat in the branch's retire cycle", BranchPc, MergePc, 1, '0);
  expect_abandons("start beat in the branch's retire cycle", 0);
endtask

task automatic case_squash();
  // Squash of the branch's entry
  begin_case();
  start_beat(BranchPc, 7'd20);
  step();
  data_lane(0, MergePc, 1);
  stream.last = 1'b1;
  step();
  squash.valid = 1'b1;
  squash.first = 8'd18;
  squash.last  = 8'd30;
  step();
  retire_lane(0, BranchPc, 7'd20);
  retire_lane(1, MergePc);
  step();
  end_case("squash of the entry");
  expect_inserts("squash of the entry", 0);

  // A wrapped range, in the cycle the branch retires
  begin_case();
  start_beat(BranchPc, 7'd2);
  step();
  data_lane(0, MergePc, 1);
  stream.last = 1'b1;
  step();
  squash.valid = 1'b1;
  squash.first = 8'd250;
  squash.last  = 8'd3;
  retire_lane(0, BranchPc, 7'd2);
  retire_lane(1, MergePc);
  step();
  end_case("squash and merge in one cycle");
  expect_inserts("squash and merge in one cycle", 0);

  // After the branch retired a squash of its reused index is ignored
  begin_case();
  start_beat(BranchPc, 7'd20);
  step();
  data_lane(0, MergePc, 1);
  stream.last = 1'b1;
  step();
  retire_lane(0, BranchPc, 7'd20);
  step();
  squash.valid = 1'b1;
  squash.first = 8'd148;
  squash.last  = 8'd150;
  retire_lane(0, MergePc);
  step();
  end_case("squash after the branch retired");
  expect_merge("squash after the branch retired", BranchPc, MergePc, 1, '0);

  // A range that misses the entry
  begin_case();
  start_beat(BranchPc, 7'd20);
  step();
  data_lane(0, MergePc, 1);
  stream.last  = 1'b1;
  squash.valid = 1'b1;
  squash.first = 8'd21;
  squash.last  = 8'd148;
  step();
  retire_lane(0, BranchPc, 7'd20);
  retire_lane(1, MergePc);
  step();
  end_case("squash of younger entries");
  expect_merge("squash of younger entries", BranchPc, MergePc, 1, '0);
endtask

task automatic case_flush();
  // Flush of a live episode
  begin_case();
  start_beat(BranchPc, 7'd1);
  step();
  data_lane(0, MergePc, 1);
  stream.last = 1'b1;
  step();
  flush = 1'b1;
  start_beat(BranchPc + 47'h40, 7'd2);
  step();
  retire_lane(0, BranchPc, 7'd1);
  retire_lane(1, MergePc);
  step();
  end_case("context flush");
  expect_inserts("context flush", 0);

  // Flush two cycles after the merge cancels its insert
  begin_case();
  start_beat(BranchPc, 7'd1);
  step();
  data_lane(0, MergePc, 1);
  stream.last = 1'b1;
  step();
  retire_lane(0, BranchPc, 7'd1);
  retire_lane(1, MergePc);
  step();
  step();
  flush = 1'b1;
  step();
  end_case("flush cancels a pending insert");
  expect_inserts("flush cancels a pending insert", 0);

  // Flush in the cycle the insert appears does not cancel it
  begin_case();
  start_beat(BranchPc, 7'd1);
  step();
  data_lane(0, MergePc, 1);
  stream.last = 1'b1;
  step();
  retire_lane(0, BranchPc, 7'd1);
  retire_lane(1, MergePc);
  step();
  steps(2);
  flush = 1'b1;
  step();
  end_case("flush with the insert on the port");
  expect_merge("flush with the insert on the port", BranchPc, MergePc, 1, '0);
endtask

task automatic case_duplicates();
  begin_case();
  start_beat(BranchPc, 7'd4);
  step();
  data_lane(0, WrongBase + 6, 1);
  data_lane(2, MergePc, 2);
  data_lane(3, MergePc, 3);
  data_lane(7, WrongBase + 8, 4);
  step();
  data_lane(0, MergePc, 5);
  stream.last = 1'b1;
  step();
  retire_lane(0, BranchPc, 7'd4);
  retire_lane(1, CorrectBase, '0, 6);
  retire_lane(2, CorrectBase + 2, '0, 7);
  retire_lane(3, CorrectBase + 4, '0, 0);
  retire_lane(4, MergePc);
  step();
  end_case("duplicate PCs keep their first number");
  expect_merge("duplicate PCs keep their first number", BranchPc, MergePc, 4, dest(1, 1) | dest(1, 6
               ) | dest(1, 7));
endtask

task automatic case_full_set();
  // Five inserts into one set evict the oldest
  begin_case();
  start_beat(BranchPc, 7'd6);
  step();
  for (int k = 0; k < 5; k++) data_lane(k, set0_pc(k), k + 1);
  stream.last = 1'b1;
  step();
  retire_lane(0, BranchPc, 7'd6);
  retire_lane(1, set0_pc(0), '0, 20);
  retire_lane(2, set0_pc(1));
  step();
  end_case("full set evicts its oldest insert");
  expect_merge("full set evicts its oldest insert", BranchPc, set0_pc(1), 2, dest(1, 1) | dest(1, 20
               ));

  // Six in one beat keep the last four. A PC present when the beat starts
  // is not inserted again, even once the beat has evicted it.
  begin_case();
  start_beat(BranchPc, 7'd6);
  step();
  data_lane(0, set0_pc(9), 9);
  step();
  for (int k = 0; k < 6; k++) data_lane(k, set0_pc(k), k + 1);
  data_lane(6, set0_pc(9), 50);
  stream.last = 1'b1;
  step();
  retire_lane(0, BranchPc, 7'd6);
  retire_lane(1, set0_pc(9));
  retire_lane(2, set0_pc(0));
  retire_lane(3, set0_pc(1), '0, 33);
  retire_lane(4, set0_pc(2));
  step();
  end_case("six inserts into one set in one beat");
  expect_merge("six inserts into one set in one beat", BranchPc, set0_pc(2), 4, dest(1, 9) | dest(
               1, 1) | dest(1, 2) | dest(1, 33));
endtask

task automatic case_start_and_probe();
  // A start beat in the cycle of a probe hit
  begin_case();
  start_beat(BranchPc, 7'd12);
  step();
  data_lane(0, MergePc, 1);
  stream.last = 1'b1;
  step();
  retire_lane(0, BranchPc, 7'd12);
  step();
  retire_lane(0, CorrectBase, '0, 4);
  retire_lane(1, MergePc);
  start_beat(BranchPc + 47'h40, 7'd13);
  step();
  data_lane(0, MergePc + 2, 1);
  stream.last = 1'b1;
  step();
  retire_lane(0, BranchPc + 47'h40, 7'd13);
  retire_lane(1, MergePc);
  retire_lane(2, MergePc + 2);
  step();
  end_case("start beat and probe hit in one cycle");
  expect_inserts("start beat and probe hit in one cycle", 2);
  expect_next_merge("first of two episodes", BranchPc, MergePc, 2, dest(1, 4));
  expect_next_merge("second of two episodes", BranchPc + 47'h40, MergePc + 2, 2, '0);

  // Branch PC retiring again, a start beat without cond, and MPP_EN clear
  begin_case();
  start_beat(BranchPc, 7'd12);
  step();
  data_lane(0, MergePc, 1);
  stream.last = 1'b1;
  step();
  retire_lane(0, BranchPc, 7'd12);
  retire_lane(1, CorrectBase);
  retire_lane(2, BranchPc, 7'd13);
  retire_lane(3, MergePc);
  step();
  start_beat(BranchPc, 7'd14);
  step();
  data_lane(0, MergePc, 1);
  stream.last = 1'b1;
  step();
  start_beat(BranchPc + 47'h40, 7'd15, 1'b0);
  step();
  retire_lane(0, BranchPc, 7'd14);
  retire_lane(1, MergePc);
  step();
  cfg.mpp_en = 1'b0;
  start_beat(BranchPc, 7'd16);
  step();
  data_lane(0, MergePc, 1);
  stream.last = 1'b1;
  step();
  retire_lane(0, BranchPc, 7'd16);
  retire_lane(1, MergePc);
  step();
  cfg.mpp_en = 1'b1;
  end_case("episodes that end without a merge");
  expect_inserts("episodes that end without a merge", 0);
endtask

// Back-to-back episodes of 100 wrong-path and 100 correct-path steps with
// eight retirements in every probing cycle
task automatic case_sustained(input int unsigned episodes);
  int unsigned cycles;
  int unsigned retired;
  begin_case();
  cycles  = 0;
  retired = 0;
  for (int unsigned e = 0; e < episodes; e++) begin
    pc_t br_pc;
    br_pc = BranchPc + pc_t'(64 * e);
    start_beat(br_pc, ftq_idx_t'(e));
    step();
    wrong_path(WrongBase + pc_t'(256 * e), 100);
    retire_lane(0, br_pc, ftq_idx_t'(e));
    for (int unsigned c = 1; c < 13 * RetireWidth; c++) begin
      pc_t pc;
      pc = (c == 100) ? WrongBase + pc_t'(256 * e + 2 * 99) : CorrectBase + pc_t'(2 * c);
      retire_lane(c % RetireWidth, pc, '0, int'(c % 64));
      if (c % RetireWidth == RetireWidth - 1) begin
        step();
        cycles++;
        retired += RetireWidth;
      end
    end
  end
  end_case("sustained probing");
  expect_inserts("sustained probing", episodes);
  $display("tb_wpb: %0d retirements in %0d probing cycles, %0.2f per cycle", retired, cycles,
           real'(retired) / real'(cycles));
endtask

// Loop of 0x300000 (writes x31), 0x300002 to 0x30003e, the conditional
// branch 0x300040 taken back to 0x300002 and the jump 0x300042 to 0x300000.
// The branch mispredicts not taken and retires with nothing younger before
// the start beat, which comes delay cycles later.
localparam pc_t LoopPc = 47'h30_0000;
localparam pc_t LoopBranchPc = 47'h30_0040;

task automatic loop_after_retire(input int unsigned delay);
  string name;
  ftq_idx_t idx;
  name = $sformatf("loop branch retired %0d cycles before its start beat", delay);
  idx  = 7'd40;
  begin_case();
  enq_report(idx);
  step();
  retire_lane(0, LoopBranchPc - 4, idx);
  retire_lane(1, LoopBranchPc - 2, idx);
  retire_lane(2, LoopBranchPc, idx);
  if (delay > 0) begin
    step();
    steps(delay - 1);
  end
  start_beat(LoopBranchPc, idx);
  step();
  for (int unsigned l = 0; l < WrongPathWidth; l++) data_lane(l, LoopPc + pc_t'(2 * (l + 1)));
  stream.last = 1'b1;
  step();
  retire_lane(0, LoopBranchPc + 2, idx, -1, 1'b1);
  retire_lane(1, LoopPc, idx + 1'b1, 31);
  retire_lane(2, LoopPc + 2, idx + 1'b1);
  step();
  end_case(name);
  expect_merge(name, LoopBranchPc, LoopPc + 2, 3, dest(1, 31));
  expect_abandons(name, 0);
endtask

// Start beats after the branch retired, one per start case
task automatic case_late_start();
  string    name;
  ftq_idx_t idx;
  int unsigned delay;
  idx = 7'd50;

  // The brief's loop, with the start beat in the retire cycle, one cycle
  // later, and a random later cycle
  loop_after_retire(0);
  loop_after_retire(1);
  loop_after_retire($urandom_range(2, 6));

  // Something younger retired and the block committed before the start beat
  for (int unsigned same = 0; same < 2; same++) begin
    name  = same ? "block committed in the branch's cycle" : "block committed after the branch";
    delay = $urandom_range(1, 4);
    begin_case();
    enq_report(idx);
    step();
    retire_lane(0, BranchPc, idx);
    if (!same) step();
    retire_lane(1, CorrectBase, idx, 5, 1'b1);
    step();
    steps(delay - 1);
    start_beat(BranchPc, idx);
    step();
    data_lane(0, MergePc, 1);
    stream.last = 1'b1;
    step();
    retire_lane(0, MergePc, idx + 1'b1);
    step();
    end_case(name);
    expect_inserts(name, 0);
    expect_abandons(name, 1);
  end

  // The last retirement names the entry's earlier block, which committed with
  // the branch as its last lane. The FTQ then gives the entry a new block with
  // the same PCs, so the new branch's start beat waits, and the lanes of the
  // older entry behind it are not steps.
  name  = "enqueue report drops the last retirement";
  delay = $urandom_range(1, 30);
  begin_case();
  enq_report(idx);
  step();
  retire_lane(0, OlderPc, idx, 2);
  retire_lane(1, BranchPc, idx, -1, 1'b1);
  step();
  steps($urandom_range(0, 3));
  enq_report(idx);
  step();
  steps(delay - 1);
  start_beat(BranchPc, idx);
  step();
  data_lane(0, CorrectBase, 1);
  data_lane(1, MergePc, 2);
  stream.last = 1'b1;
  step();
  retire_lane(0, CorrectBase, idx + 1'b1, 3);
  retire_lane(1, CorrectBase + 2, idx + 1'b1, 4, 1'b1);
  step();
  retire_lane(0, OlderPc, idx, 2);
  retire_lane(1, BranchPc, idx);
  retire_lane(2, MergePc, idx);
  step();
  end_case(name);
  expect_merge(name, BranchPc, MergePc, 2, dest(1, 1));
  expect_abandons(name, 0);

  // An enqueue report clears the bit, so the next episode waits as usual
  name = "enqueue report clears the commit bit";
  begin_case();
  retire_lane(0, OlderPc, idx, -1, 1'b1);
  step();
  enq_report(idx);
  step();
  steps($urandom_range(0, 3));
  start_beat(BranchPc, idx);
  step();
  data_lane(0, MergePc, 1);
  stream.last = 1'b1;
  step();
  retire_lane(0, BranchPc, idx);
  retire_lane(1, MergePc, idx);
  step();
  end_case(name);
  expect_merge(name, BranchPc, MergePc, 1, '0);
  expect_abandons(name, 0);

  // Retired branch and a younger lane in the start cycle of an open stream
  name = "younger lane in the start cycle after the branch retired";
  begin_case();
  enq_report(idx);
  step();
  retire_lane(3, BranchPc, idx);
  step();
  steps($urandom_range(0, 3));
  start_beat(BranchPc, idx);
  retire_lane(5, CorrectBase, idx, 3);
  step();
  data_lane(0, CorrectBase, 1);
  stream.last = 1'b1;
  step();
  retire_lane(0, CorrectBase, idx);
  step();
  end_case(name);
  expect_inserts(name, 0);
  expect_abandons(name, 1);

  // Retired branch, closed stream: the start cycle's lanes are steps 1 and 2
  name = "closed stream probes the start cycle's lanes";
  begin_case();
  enq_report(idx);
  step();
  retire_lane(0, BranchPc, idx);
  step();
  steps($urandom_range(0, 3));
  start_beat(BranchPc, idx, 1'b1, 1'b1);
  retire_lane(1, CorrectBase, idx, 3);
  retire_lane(4, CorrectBase + 2, idx, 4);
  step();
  retire_lane(0, BranchPc, idx);
  step();
  end_case(name);
  expect_inserts(name, 0);
  expect_abandons(name, 0);

  // Branch in the start cycle with a younger lane behind it, stream open
  name = "younger lane behind the branch in the start cycle";
  begin_case();
  enq_report(idx);
  step();
  start_beat(BranchPc, idx);
  retire_lane(0, OlderPc, idx - 1'b1, 2, 1'b1);
  retire_lane(1, BranchPc, idx);
  retire_lane(2, CorrectBase, idx, 3);
  step();
  data_lane(0, CorrectBase, 1);
  stream.last = 1'b1;
  step();
  retire_lane(0, CorrectBase, idx);
  step();
  end_case(name);
  expect_inserts(name, 0);
  expect_abandons(name, 1);

  // The branch and a younger lane retired, and the block's last lane retires
  // while the episode waits, in a later cycle or in the start cycle
  for (int unsigned at_start = 0; at_start < 2; at_start++) begin
    name = at_start ? "block commits in the start cycle of a waiting episode"
        : "block commits while the episode waits";
    delay = $urandom_range(1, 4);
    begin_case();
    enq_report(idx);
    step();
    retire_lane(0, BranchPc, idx);
    retire_lane(1, CorrectBase, idx, 3);
    step();
    steps(delay - 1);
    start_beat(BranchPc, idx);
    if (at_start) retire_lane(0, CorrectBase + 2, idx, 4, 1'b1);
    step();
    data_lane(0, MergePc, 1);
    stream.last = 1'b1;
    step();
    if (!at_start) retire_lane(0, CorrectBase + 2, idx, 4, 1'b1);
    retire_lane(1, MergePc, idx + 1'b1);
    step();
    end_case(name);
    expect_inserts(name, 0);
    expect_abandons(name, 1);
  end

  // A waiting episode whose branch is its block's last instruction probes
  name = "branch as the last lane of its block";
  begin_case();
  enq_report(idx);
  step();
  start_beat(BranchPc, idx);
  step();
  data_lane(0, MergePc, 1);
  stream.last = 1'b1;
  step();
  retire_lane(0, CorrectBase, idx, 3);
  retire_lane(1, BranchPc, idx, -1, 1'b1);
  retire_lane(2, MergePc, idx + 1'b1);
  step();
  end_case(name);
  expect_merge(name, BranchPc, MergePc, 1, '0);
  expect_abandons(name, 0);

  // The block's last lane ahead of the branch lane ends a waiting episode
  name = "block's last lane ahead of the branch lane";
  begin_case();
  enq_report(idx);
  step();
  start_beat(BranchPc, idx);
  step();
  data_lane(0, MergePc, 1);
  stream.last = 1'b1;
  step();
  retire_lane(0, CorrectBase, idx, 3, 1'b1);
  retire_lane(1, BranchPc, idx);
  retire_lane(2, MergePc, idx);
  step();
  end_case(name);
  expect_inserts(name, 0);
  expect_abandons(name, 1);

  // A last lane of the entry just below or just above the branch ends a
  // waiting episode, in a later cycle or in the start cycle. Below, a redirect
  // cut the block before the branch and nothing is counted. Above, the branch
  // retired before the start beat and the end is counted.
  for (int unsigned at_start = 0; at_start < 2; at_start++) begin
    for (int unsigned above = 0; above < 2; above++) begin
      pc_t last_pc;
      last_pc = above ? BranchPc + 2 : BranchPc - 2;
      name = $sformatf(
          "last lane %s the branch %s",
          above ? "above" : "below",
          at_start ? "in the start cycle" : "while the episode waits"
      );
      begin_case();
      enq_report(idx);
      step();
      retire_lane(0, BranchPc - 4, idx, 2);
      step();
      steps($urandom_range(0, 3));
      start_beat(BranchPc, idx);
      if (at_start) retire_lane(0, last_pc, idx, 4, 1'b1);
      step();
      data_lane(0, MergePc, 1);
      stream.last = 1'b1;
      step();
      if (!at_start) retire_lane(0, last_pc, idx, 4, 1'b1);
      retire_lane(1, MergePc, idx + 1'b1);
      step();
      retire_lane(0, BranchPc, idx);
      retire_lane(1, MergePc, idx + 1'b1);
      step();
      end_case(name);
      expect_inserts(name, 0);
      expect_abandons(name, above);
    end
  end
endtask

// Random traffic with legal and rule-breaking streams
task automatic random_run(input int unsigned n);
  typedef enum int {
    Idle,
    Streaming,
    Retiring
  } phase_e;
  phase_e      phase;
  pc_t         br_pc;
  ftq_idx_t    idx;
  bit          br_retired;
  int unsigned pool;
  int unsigned hit_pct;
  pc_t         wrong_base;
  pc_t         next_br_pc;
  ftq_idx_t    next_idx;
  int          early;
  bit          quiet;
  phase = Idle;
  br_retired = 0;
  next_br_pc = BranchPc;
  next_idx = '0;
  early = -1;
  quiet = 0;
  pool = 16;
  hit_pct = 5;
  wrong_base = WrongBase;
  br_pc = BranchPc;
  idx = '0;
  begin_case();
  for (int unsigned i = 0; i < n; i++) begin
    bit     force_start;
    bit     new_start;
    phase_e retire_phase;
    force_start = 0;

    // Reset in mid-traffic, then traffic in the first cycle after it
    if (i == n / 3 || i == 2 * n / 3) begin
      reset_unit();
      phase = Idle;
      force_start = 1;
      early = -1;
    end

    // Enqueue reports, mostly for the block of the next episode's branch
    if ($urandom_range(0, 99) < 2) enq_report(ftq_idx_t'($urandom_range(0, FtqDepth - 1)));

    // Enqueue reports for the entry of the last retirement
    if (m_last_valid && $urandom_range(0, 99) < 1) enq_report(m_last_idx);

    // Squash, flush and MPP_EN
    if ($urandom_range(0, 99) < 3) begin
      squash.valid = 1'b1;
      squash.first = ftq_ptr_t'($urandom_range(0, 255));
      if ($urandom_range(0, 1)) squash.first = {1'b0, idx} - ftq_ptr_t'($urandom_range(0, 2));
      squash.last = squash.first + ftq_ptr_t'($urandom_range(0, 128));
    end
    if ($urandom_range(0, 999) < 3) flush = 1'b1;
    if ($urandom_range(0, 999) < 2) cfg.mpp_en = 1'b0;
    else if (!cfg.mpp_en && $urandom_range(0, 9) == 0) cfg.mpp_en = 1'b1;

    // Stream. Retirements follow the phase at the start of the cycle.
    retire_phase = phase;
    if (phase == Idle || !m_live) new_start = $urandom_range(0, 3) == 0;
    else new_start = $urandom_range(0, 99) < 2;

    // Retire the next branch up to four cycles before its start beat, mostly
    // with nothing younger behind it
    if (early < 0 && !force_start && new_start && $urandom_range(0, 99) < 25) begin
      early = $urandom_range(1, 4);
      new_start = 0;
      retire_lane($urandom_range(0, 7), next_br_pc, next_idx);
    end else if (early > 0) begin
      early--;
      new_start = early == 0;
      if ($urandom_range(0, 99) < 10) begin
        for (int l = RetireWidth - 1; l >= 0; l--) begin
          if (retire[l].valid) break;
          if ($urandom_range(0, 1))
            retire_lane(l, CorrectBase + pc_t'(2 * $urandom_range(0, 4095)), next_idx, 7,
                        $urandom_range(0, 1));
        end
      end
    end

    if (early <= 0 && (force_start || new_start)) begin
      bit retired_early;
      retired_early = early == 0;
      early = -1;
      br_pc = next_br_pc;
      idx = next_idx;
      next_br_pc = BranchPc + pc_t'(2 * $urandom_range(0, 15));
      next_idx = ftq_idx_t'($urandom_range(0, FtqDepth - 1));
      if ($urandom_range(0, 99) < 90) enq_report(next_idx);
      pool = 8 << $urandom_range(0, 6);
      hit_pct = $urandom_range(0, 25);
      wrong_base = WrongBase + pc_t'(2 * $urandom_range(0, 1023));
      start_beat(br_pc, idx, $urandom_range(0, 99) < 85, $urandom_range(0, 99) < 5);
      phase = stream.last ? Retiring : Streaming;
      br_retired = retired_early;
      quiet = retired_early && $urandom_range(0, 99) < 80;
      retire_phase = Idle;
      if (retired_early) begin
        if ($urandom_range(0, 99) < (stream.last ? 40 : 5)) begin
          retire_lane($urandom_range(0, 7), CorrectBase + pc_t'(2 * $urandom_range(0, 4095)), idx,
                      9);
        end
      end else if ($urandom_range(0, 99) < 2) begin
        retire_lane($urandom_range(0, 7), br_pc, idx, -1, $urandom_range(0, 1));
      end
    end else if (phase == Streaming && $urandom_range(0, 99) < 75) begin
      for (int l = 0; l < WrongPathWidth; l++) begin
        if ($urandom_range(0, 9) < 7) begin
          data_lane(l, wrong_base + pc_t'(2 * $urandom_range(0, pool - 1)), $urandom_range(0, 4
                    ) == 0 ? -1 : int'($urandom_range(0, 63)));
        end
      end
      if ($urandom_range(0, 99) < 12) begin
        stream.last = 1'b1;
        phase = Retiring;
      end
    end

    // Retirements. A quiet episode retires nothing while its stream is open,
    // and no lane retires while the next branch waits for its start beat.
    for (int l = 0; l < RetireWidth; l++) begin
      int   rd;
      logic last;
      rd   = $urandom_range(0, 4) == 0 ? -1 : int'($urandom_range(0, 63));
      last = $urandom_range(0, 99) < 5;
      if (retire[l].valid || early >= 0 || (quiet && phase == Streaming)) continue;
      if (!br_retired && retire_phase != Idle) begin
        if ((retire_phase == Retiring && $urandom_range(
                0, 99
            ) < 30) || $urandom_range(
                0, 999
            ) < 2) begin
          retire_lane(l, br_pc, idx, -1, last);
          br_retired = 1;
        end else if ($urandom_range(0, 999) < 3) begin
          retire_lane(l, CorrectBase + pc_t'(2 * $urandom_range(0, 4095)), idx, rd, 1'b1);
        end else if ($urandom_range(0, 999) < 3) begin
          retire_lane(l, br_pc - pc_t'(2 * $urandom_range(1, 15)), idx, rd, 1'b1);
        end else if ($urandom_range(0, 1)) begin
          retire_lane(l, OlderPc + pc_t'(2 * $urandom_range(0, 63)), idx - 1'b1, rd, last);
        end
      end else if ($urandom_range(0, 99) < 85) begin
        if ($urandom_range(0, 999) < 3) retire_lane(l, br_pc, idx + 1'b1, rd);
        else if ($urandom_range(0, 99) < hit_pct)
          retire_lane(l, wrong_base + pc_t'(2 * $urandom_range(0, pool - 1)), idx, rd, last);
        else retire_lane(l, CorrectBase + pc_t'(2 * $urandom_range(0, 4095)), idx, rd, last);
      end
    end

    // Drop an enqueue report for an entry that retires in the same cycle,
    // which the FTQ cannot produce
    for (int l = 0; l < RetireWidth; l++) begin
      if (retire[l].valid && retire[l].ftq_idx == enq.ptr[FtqIdxWidth-1:0]) enq.valid = 1'b0;
    end
    step();
  end
  end_case("random traffic");
endtask

initial begin
  cyc = 0;
  checks = 0;
  if (!$value$plusargs("cycles=%d", random_cycles)) random_cycles = 20000;
  watchdog_cycles = random_cycles + 20000;
  cfg = '0;
  cfg.mpp_en = 1'b1;
  idle();
  model_reset();
  m_union[0] = '0;

  // Reset from the random start state
  rst_n = 1'b0;
  repeat (2) @(negedge clk);
  rst_n = 1'b1;
  $display("tb_wpb: reset done");

  // A start beat in the first cycle after reset
  start_beat(BranchPc, 7'd0);
  step();
  data_lane(0, MergePc, 1);
  stream.last = 1'b1;
  step();
  retire_lane(0, BranchPc, 7'd0);
  retire_lane(1, MergePc);
  step();
  end_case("access in the first cycle after reset");
  expect_merge("access in the first cycle after reset", BranchPc, MergePc, 1, '0);

  case_hammock();
  case_window();
  case_older_mispredict();
  case_port_rule();
  case_squash();
  case_flush();
  case_duplicates();
  case_full_set();
  case_start_and_probe();
  case_late_start();
  case_sustained(20);
  random_run(random_cycles);

  $display("tb_wpb: %0d starts, %0d merges, %0d abandoned", n_starts, n_merges, n_abandons);
  $display(
      "tb_wpb: starts after the branch retired %0d, after its block committed %0d, in its retire cycle %0d, waiting %0d",
      n_start_retired, n_start_committed, n_start_branch, n_start_waiting);
  $display("tb_wpb: %0d waiting episodes ended by their block's commit, %0d by a cut block",
           n_wait_ends, n_cut_ends);
  $display("tb_wpb: %0d last retirements dropped by an enqueue report", n_record_drops);
  $display("tb_wpb: ends by squash %0d, flush %0d, branch PC again %0d, window %0d", n_squash_ends,
           n_flush_ends, n_again_ends, n_window_ends);
  $display("tb_wpb: %0d evictions, %0d cancelled inserts, largest distance %0d", n_evictions,
           n_cancelled, max_distance);
  $display("tb_wpb: merges at step 100: %0d, at wrong-path number 100: %0d", n_merge_at_window,
           n_wrong_at_window);
  $display("tb_wpb: %0d probe steps in %0d cycles, %0d cycles with eight", n_steps, n_step_cycles,
           n_full_step_cycles);
  if (n_merges < 100 || n_abandons < 10 || n_start_retired < 10 || n_start_committed < 10
      || n_start_branch < 10 || n_start_waiting < 10 || n_wait_ends < 10 || n_cut_ends < 10 || n_record_drops < 10 || n_squash_ends == 0
      || n_flush_ends == 0 || n_again_ends == 0 || n_window_ends == 0 || n_evictions == 0
      || n_cancelled == 0 || n_merge_at_window == 0 || n_wrong_at_window == 0) begin
    $display("FAIL: a rule was not exercised");
    $fatal(1);
  end
  $display("tb_wpb: %0d output checks", checks);
  $display("PASS");
  $finish;
end
