// Synthetic programs for the top-level tests

package mbp_tb_prog_pkg;
  import mbp_pkg::*;
  import mbp_tb_pkg::*;

  // Direction of each conditional branch on the true path, by branch address
  string cond_prefix[addr_t];
  string cond_pattern[addr_t];
  int cond_visits[addr_t];
  int cond_taken_percent = 50;

  // Targets of indirect jumps that are not returns, chosen at random unless an order is given:
  // the prefix once, then the order over and over, as indexes into the target list
  addr_t indirect_targets[addr_t][$];
  int indirect_prefix[addr_t][$];
  int indirect_order[addr_t][$];
  int indirect_visits[addr_t];
  int indirect_percent = 4;

  // Branches taken in turn, one per pass through a loop. The pass count advances at the
  // first branch, which every pass visits.
  addr_t rotation[$];
  int rotation_pass = -1;

  // Labels that tests look up after building
  addr_t label[string];

  // Where the last walk stopped, and a second image that replaces the first one
  addr_t walk_next;
  logic [15:0] image_patched[];

  // ---------------------------------------------------------------------------
  // Encoders
  // ---------------------------------------------------------------------------

  function automatic logic [31:0] enc_addi(input int rd, input int rs1, input int imm);
    logic [11:0] i;
    i = 12'(imm);
    return {i, 5'(rs1), 3'b000, 5'(rd), 7'h13};
  endfunction

  function automatic logic [31:0] enc_c_addi(input int rd, input int imm);
    logic [5:0] i;
    i = 6'(imm);
    return {16'd0, 3'b000, i[5], 5'(rd), i[4:0], 2'b01};
  endfunction

  function automatic logic [31:0] enc_branch(input int funct3, input int rs1, input int rs2,
                                             input addr_t pc, input addr_t target);
    logic [12:0] o;
    o = 13'(target - pc);
    return {o[12], o[10:5], 5'(rs2), 5'(rs1), 3'(funct3), o[4:1], o[11], 7'h63};
  endfunction

  function automatic logic [31:0] enc_jal(input int rd, input addr_t pc, input addr_t target);
    logic [20:0] o;
    o = 21'(target - pc);
    return {o[20], o[10:1], o[11], o[19:12], 5'(rd), 7'h6f};
  endfunction

  function automatic logic [31:0] enc_jalr(input int rd, input int rs1);
    return {12'd0, 5'(rs1), 3'b000, 5'(rd), 7'h67};
  endfunction

  function automatic logic [31:0] enc_c_j(input addr_t pc, input addr_t target);
    logic [11:0] o;
    o = 12'(target - pc);
    return {16'd0, 3'b101, o[11], o[4], o[9:8], o[10], o[6], o[7], o[3:1], o[5], 2'b01};
  endfunction

  function automatic logic [31:0] enc_c_beqz(input int rs1, input addr_t pc, input addr_t target);
    logic [8:0] o;
    o = 9'(target - pc);
    return {16'd0, 3'b110, o[8], o[4:3], 3'(rs1 - 8), o[7:6], o[2:1], o[5], 2'b01};
  endfunction

  function automatic logic [31:0] enc_c_jr(input int rs1);
    return {16'd0, 4'b1000, 5'(rs1), 5'd0, 2'b10};
  endfunction

  function automatic logic [31:0] enc_c_jalr(input int rs1);
    return {16'd0, 4'b1001, 5'(rs1), 5'd0, 2'b10};
  endfunction

  localparam logic [31:0] FenceI = 32'h0000_100f;

  // ---------------------------------------------------------------------------
  // Writers that advance a cursor
  // ---------------------------------------------------------------------------

  addr_t cursor;

  function automatic void put32(input logic [31:0] word);
    image_put(cursor, word, 4);
    cursor += 4;
  endfunction

  function automatic void put16(input logic [31:0] word);
    image_put(cursor, word, 2);
    cursor += 2;
  endfunction

  function automatic void put_addi(input int rd);
    put32(enc_addi(rd, rd, 1));
  endfunction

  function automatic void fill_addi_to(input addr_t stop, input int rd);
    while (cursor + 4 <= stop) put_addi(rd);
    if (cursor < stop) put16(enc_c_addi(rd, 1));
  endfunction

  function automatic void program_begin(input addr_t base, input int unsigned bytes);
    image_clear(base, bytes);
    path_clear();
    cond_prefix.delete();
    cond_pattern.delete();
    cond_visits.delete();
    indirect_targets.delete();
    indirect_prefix.delete();
    indirect_order.delete();
    indirect_visits.delete();
    label.delete();
    rotation.delete();
    cond_taken_percent = 50;
    cursor = base;
  endfunction

  // ---------------------------------------------------------------------------
  // True-path walk
  // ---------------------------------------------------------------------------

  function automatic logic cond_outcome(input addr_t pc);
    int visit;
    string prefix;
    string pattern;
    visit = cond_visits.exists(pc) ? cond_visits[pc] : 0;
    cond_visits[pc] = visit + 1;
    if (rotation.size() != 0 && pc == rotation[0]) rotation_pass++;
    foreach (rotation[k]) if (pc == rotation[k]) return k == rotation_pass % rotation.size();
    prefix = cond_prefix.exists(pc) ? cond_prefix[pc] : "";
    if (visit < prefix.len()) return prefix[visit] == "T";
    if (cond_pattern.exists(pc)) begin
      pattern = cond_pattern[pc];
      return pattern[(visit-prefix.len())%pattern.len()] == "T";
    end
    return $urandom_range(99) < cond_taken_percent;
  endfunction

  function automatic addr_t indirect_next(input addr_t pc);
    int visit;
    int pick;
    visit = indirect_visits.exists(pc) ? indirect_visits[pc] : 0;
    indirect_visits[pc] = visit + 1;
    pick = $urandom_range(indirect_targets[pc].size() - 1);
    if (indirect_prefix.exists(pc) && visit < indirect_prefix[pc].size())
      pick = indirect_prefix[pc][visit];
    else if (indirect_order.exists(pc)) begin
      visit -= indirect_prefix.exists(pc) ? indirect_prefix[pc].size() : 0;
      pick = indirect_order[pc][visit%indirect_order[pc].size()];
    end
    return indirect_targets[pc][pick];
  endfunction

  // Walk the image from entry and record count instructions of the true path
  function automatic void program_walk(input addr_t entry, input int count);
    addr_t pc;
    addr_t next;
    addr_t calls[$];
    logic [31:0] insn;
    int len;
    decoded_t d;
    pc = entry;
    for (int n = 0; n < count; n++) begin
      len = insn_length(image_hw(pc));
      insn = (len == 4) ? image_word(pc) : {16'd0, image_hw(pc)};
      d = decode(pc, insn);
      next = pc + addr_t'(len);
      if (d.branch) begin
        case (d.btype)
          BrCond: if (cond_outcome(pc)) next = d.target;
          BrJump: next = d.target;
          BrCall: begin
            calls.push_back(pc + addr_t'(len));
            next = d.target;
          end
          BrRet: begin
            if (calls.size() == 0) $fatal(1, "program walk: return at %h with no call", pc);
            next = calls.pop_back();
          end
          BrCoret: begin
            next = calls.pop_back();
            calls.push_back(pc + addr_t'(len));
          end
          default: begin
            if (!indirect_targets.exists(pc)) $fatal(1, "program walk: no targets at %h", pc);
            next = indirect_next(pc);
            if (d.btype == BrICall) calls.push_back(pc + addr_t'(len));
          end
        endcase
      end
      path_pc.push_back(pc);
      path_insn.push_back(insn);
      path_len.push_back(byte'(len));
      path_rd.push_back(d.rd_valid ? int'(d.rd) : -1);
      pc = next;
    end
    walk_next = pc;
    path_finish();
  endfunction

  // ---------------------------------------------------------------------------
  // Programs
  // ---------------------------------------------------------------------------

  function automatic addr_t region(input int k);
    return ProgramBase + addr_t'(32 * k);
  endfunction

  // Straight-line code of 4-byte instructions closed by one jump back
  function automatic void build_straight(input int regions, input int count);
    program_begin(ProgramBase, 64 * 1024);
    fill_addi_to(region(regions) - 4, 10);
    put32(enc_jal(0, cursor, ProgramBase));
    program_walk(ProgramBase, count);
  endfunction

  // Loops of one to four regions, each closed by a backward conditional
  function automatic void build_loops(input int count);
    addr_t start;
    program_begin(ProgramBase, 64 * 1024);
    for (int l = 0; l < 8; l++) begin
      start  = region(8 * l);
      cursor = start;
      fill_addi_to(region(8 * l + (l % 4)) + 24, 11);
      cond_pattern[cursor] = {{31{"T"}}, "N"};
      put32(enc_branch(1, 11, 0, cursor, start));
      put32(enc_jal(0, cursor, region(8 * ((l + 1) % 8))));
    end
    program_walk(ProgramBase, count);
  endfunction

  // Regions with two and with three conditionals that were taken once and are never again
  function automatic void build_branchy(input int regions, input int count);
    addr_t branch;
    program_begin(ProgramBase, 64 * 1024);
    for (int k = 0; k < regions; k++) begin
      cursor = region(k);
      for (int b = 0; b < 2 + (k % 2); b++) begin
        branch = cursor;
        cond_prefix[branch] = "TT";
        cond_pattern[branch] = "N";
        put32(enc_branch(0, 12, 0, branch, branch + 8));
        put_addi(12);
      end
      fill_addi_to(region(k + 1) - ((k == regions - 1) ? 4 : 0), 12);
    end
    put32(enc_jal(0, cursor, ProgramBase));
    program_walk(ProgramBase, count);
  endfunction

  // A ring of regions that each hold only a jump to the next one
  function automatic void build_jump_ring(input int regions, input int count);
    program_begin(ProgramBase, 64 * 1024);
    for (int k = 0; k < regions; k++) begin
      cursor = region(k);
      put32(enc_jal(0, cursor, region((k + 1) % regions)));
    end
    program_walk(ProgramBase, count);
  endfunction

  // A ring of regions that each end in an always-taken conditional at halfword 11
  function automatic void build_cond_ring(input int regions, input int count);
    program_begin(ProgramBase, 64 * 1024);
    for (int k = 0; k < regions; k++) begin
      cursor = region(k);
      fill_addi_to(region(k) + 22, 15);
      cond_pattern[cursor] = "T";
      put32(enc_branch(0, 15, 0, cursor, region((k + 1) % regions)));
    end
    program_walk(ProgramBase, count);
  endfunction

  // The ring of build_cond_ring with a filled fall-through, where branch k is not taken once, on
  // visit 4 + k % 16. Branches that skip in one pass lie 16 regions apart, so the skip and the
  // visit after it mispredict from the history that the ring keeps afterwards. Each misprediction
  // allocates above the entry that provided, which leaves most branches with a tagged provider
  // and a tagged alternate.
  function automatic void build_cond_ring_skip(input int regions, input int count);
    program_begin(ProgramBase, 64 * 1024);
    for (int k = 0; k < regions; k++) begin
      string prefix;
      cursor = region(k);
      fill_addi_to(region(k) + 22, 15);
      prefix = "";
      repeat (4 + k % 16) prefix = {prefix, "T"};
      cond_prefix[cursor]  = {prefix, "N"};
      cond_pattern[cursor] = "T";
      put32(enc_branch(0, 15, 0, cursor, region((k + 1) % regions)));
      fill_addi_to(region(k + 1), 15);
    end
    cursor = region(regions);
    put32(enc_jal(0, cursor, ProgramBase));
    program_walk(ProgramBase, count);
  endfunction

  // A ring of regions from 0x400000 with a 16-bit conditional at halfword 11 to the next region,
  // closed by a region of a 16-bit plain instruction and a 16-bit jump back. Branch k is not taken
  // on its visit 4 + k % 16, counted from 0, and taken on every other visit.
  function automatic void build_rvc_ring_skip(input int regions, input int count);
    addr_t base;
    base = 64'h40_0000;
    program_begin(base, 64 * 1024);
    for (int k = 0; k < regions; k++) begin
      string prefix;
      cursor = base + addr_t'(32 * k);
      fill_addi_to(cursor + 22, 15);
      prefix = "";
      repeat (4 + k % 16) prefix = {prefix, "T"};
      cond_prefix[cursor]  = {prefix, "N"};
      cond_pattern[cursor] = "T";
      put16(enc_c_beqz(15, cursor, base + addr_t'(32 * (k + 1))));
      fill_addi_to(base + addr_t'(32 * (k + 1)), 15);
    end
    cursor = base + addr_t'(32 * regions);
    put16(enc_c_addi(15, 1));
    put16(enc_c_j(cursor, base));
    program_walk(base, count);
  endfunction

  // Two rings of as many conditional regions as regions gives, at PC 0x400000 and 512 regions
  // on at PC 0x402000, so that branch k of one ring shares its bimodal counter with branch k of the
  // other. Region k holds six 32-bit instructions, a 32-bit conditional at halfword 12 to region
  // k + 1 and a 32-bit instruction at halfword 14. The region after the last holds a 32-bit
  // instruction and a jump to the other ring. The first ring's conditionals are always taken,
  // the second's are taken twice and never again.
  function automatic void build_shared_rings(input int count, input int regions = 30);
    addr_t base[2];
    base[0] = byte_address(pc_t'(47'h40_0000));
    base[1] = byte_address(pc_t'(47'h40_2000));
    program_begin(base[0], 32 * 1024);

    // Write both rings
    for (int r = 0; r < 2; r++) begin
      for (int k = 0; k < regions; k++) begin
        cursor = base[r] + addr_t'(32 * k);
        fill_addi_to(cursor + 24, 8);
        cond_prefix[cursor]  = (r == 0) ? "" : "TT";
        cond_pattern[cursor] = (r == 0) ? "T" : "N";
        put32(enc_branch(0, 8, 0, cursor, base[r] + addr_t'(32 * (k + 1))));
        put_addi(8);
      end
      cursor = base[r] + addr_t'(32 * regions);
      put_addi(8);
      put32(enc_jal(0, cursor, base[1-r]));
    end
    program_walk(base[0], count);
  endfunction

  // Footprint of a taken exit as the global history appends it, with the path history bit
  function automatic logic [2:0] exit_footprint(input addr_t branch, input addr_t target);
    pc_t b;
    pc_t t;
    b = pc_of(branch);
    t = pc_of(target);
    return {b[1], b[1:0] ^ b[3:2] ^ b[5:4] ^ t[2:1] ^ t[4:3]};
  endfunction

  // A loop of one region: a held conditional at halfword 0 that is never taken, and the loop
  // branch at halfword 2, taken in taken_percent of its visits. The not-taken path jumps back
  // from the next region at a halfword whose footprint and path bit equal the loop branch's, so
  // the history is the same on both paths and every instance of the loop branch reads the same
  // tagged entries.
  function automatic void build_saturating_loop(input int taken_percent, input int count);
    addr_t jump;
    program_begin(ProgramBase, 64 * 1024);
    cond_taken_percent = taken_percent;
    cursor = region(0);
    label["hold"] = cursor;
    cond_pattern[cursor] = "N";
    put32(enc_branch(0, 17, 0, cursor, region(0) + 12));
    label["loop"] = cursor;
    put32(enc_branch(1, 17, 0, cursor, region(0)));

    // Find the halfword of the jump back
    jump = '1;
    for (int h = 14; h >= 0; h--) begin
      if (exit_footprint(
              region(1) + addr_t'(2 * h), region(0)
          ) == exit_footprint(
              label["loop"], region(0)
          ))
        jump = region(1) + addr_t'(2 * h);
    end
    if (jump == '1) $fatal(1, "saturating loop: no halfword of region 1 matches the footprint");

    fill_addi_to(jump, 17);
    put32(enc_jal(0, cursor, region(0)));
    program_walk(ProgramBase, count);
  endfunction

  // Regions with three known not-taken conditionals at halfwords 2, 5 and 8, closed by a jump
  function automatic void build_not_taken_three(input int regions, input int count);
    addr_t branch;
    program_begin(ProgramBase, 64 * 1024);
    for (int k = 0; k < regions; k++) begin
      cursor = region(k);
      put_addi(16);
      for (int b = 0; b < 3; b++) begin
        branch = cursor;
        cond_prefix[branch] = "TT";
        cond_pattern[branch] = "N";
        put32(enc_branch(1, 16, 0, branch, branch + ((b == 2) ? 8 : 6)));
        if (b != 2) put16(enc_c_addi(16, 1));
      end
      fill_addi_to(region(k + 1) - ((k == regions - 1) ? 4 : 0), 16);
    end
    put32(enc_jal(0, cursor, ProgramBase));
    program_walk(ProgramBase, count);
  endfunction

  // Slot 0 not taken, instructions after it, a jump at the region end
  function automatic void build_dr01(input int count);
    program_begin(ProgramBase, 64 * 1024);
    cursor = region(0);
    fill_addi_to(region(1), 13);
    cursor = region(1);
    label["slot0"] = cursor;
    cond_prefix[cursor] = "TT";
    cond_pattern[cursor] = "N";
    put32(enc_branch(0, 13, 0, cursor, cursor + 8));
    label["after"] = cursor;
    put_addi(13);
    fill_addi_to(region(2) - 4, 13);
    put32(enc_jal(0, cursor, region(3)));
    cursor = region(3);
    fill_addi_to(region(4) - 4, 13);
    put32(enc_jal(0, cursor, region(0)));
    program_walk(ProgramBase, count);
  endfunction

  // Slot 0 mostly not taken and slot 1 mostly taken in one region
  function automatic void build_dr02(input int count);
    program_begin(ProgramBase, 64 * 1024);
    cursor = region(0);
    fill_addi_to(region(1), 14);
    cursor = region(1);
    label["slot0"] = cursor;
    cond_prefix[cursor] = "TTNNNNNN";
    cond_pattern[cursor] = "NNNNNNNT";
    put32(enc_branch(0, 14, 0, cursor, region(4)));
    put_addi(14);
    label["slot1"] = cursor;
    cond_pattern[cursor] = "T";
    put32(enc_branch(1, 14, 0, cursor, region(2)));
    fill_addi_to(region(2), 14);
    cursor = region(2);
    fill_addi_to(region(3) - 4, 14);
    put32(enc_jal(0, cursor, region(0)));
    cursor = region(4);
    fill_addi_to(region(5) - 4, 14);
    put32(enc_jal(0, cursor, region(2)));
    program_walk(ProgramBase, count);
  endfunction

  // A chain of single-jump regions, then FENCE.I, then the chain again
  function automatic void build_dr04(input int chain, input int count);
    program_begin(ProgramBase, 64 * 1024);
    for (int k = 0; k < chain; k++) begin
      cursor = region(2 * k);
      put_addi(15);
      put32(enc_jal(0, cursor, region(2 * k + 2)));
    end
    cursor = region(2 * chain);
    label["fence"] = cursor;
    put32(FenceI);
    fill_addi_to(region(2 * chain) + 28, 15);
    put32(enc_jal(0, cursor, region(0)));
    program_walk(ProgramBase, count);
  endfunction

  // Nested calls where a wrong path pops twice and calls again
  function automatic void build_dr07(input int count);
    addr_t main_loop;
    addr_t func_a;
    addr_t func_b;
    addr_t func_c;
    program_begin(ProgramBase, 64 * 1024);
    main_loop = region(0);
    func_a = region(2);
    func_b = region(4);
    func_c = region(6);

    cursor = main_loop;
    put32(enc_jal(1, cursor, func_a));
    label["call_c"] = cursor;
    put32(enc_jal(1, cursor, func_c));
    label["after_c"] = cursor;
    put32(enc_jal(0, cursor, main_loop));

    cursor = func_a;
    put32(enc_jal(1, cursor, func_b));
    label["ret_a"] = cursor;
    put32(enc_jalr(0, 1));

    cursor = func_b;
    label["branch"] = cursor;
    cond_prefix[cursor] = {{20{"T"}}, "N"};
    cond_pattern[cursor] = {{9{"T"}}, "N"};
    put32(enc_branch(0, 16, 0, cursor, func_b + 16));
    put_addi(16);
    put_addi(16);
    put32(enc_jalr(0, 1));
    label["ret_b"] = cursor;
    put32(enc_jalr(0, 1));

    // Keep the wrong path inside the callee until the branch resolves
    cursor = func_c;
    label["callee"] = func_c;
    label["callee_end"] = func_c + 32 * 24;
    fill_addi_to(func_c + 32 * 24 - 4, 17);
    put32(enc_jalr(0, 1));
    label["main"] = main_loop;
    program_walk(ProgramBase, count);
  endfunction

  // A conditional one step from saturation with back-to-back instances
  function automatic void build_dr08(input int count);
    program_begin(ProgramBase, 64 * 1024);
    cursor = region(0);
    label["branch"] = cursor;
    cond_pattern[cursor] = "TTTTTTTTNTTTTTTTTNNTTTTTTTTTTTTNTNTTTTTT";
    put32(enc_branch(0, 18, 0, cursor, cursor + 8));
    put_addi(18);
    put32(enc_jal(0, cursor, region(0)));
    program_walk(ProgramBase, count);
  endfunction

  // Two conditionals in one region, the first one mostly not taken, so that a block that leaves
  // out the first one's bimodal step follows one that stepped it into the same write
  function automatic void build_linked_left_out(input int count);
    program_begin(ProgramBase, 64 * 1024);
    cursor = region(0);
    label["first"] = cursor;
    cond_pattern[cursor] = "NNNNNNNT";
    put32(enc_branch(0, 18, 0, cursor, cursor + 8));
    put_addi(18);
    label["second"] = cursor;
    cond_pattern[cursor] = "TN";
    put32(enc_branch(0, 18, 0, cursor, region(0)));
    put32(enc_jal(0, cursor, region(0)));
    program_walk(ProgramBase, count);
  endfunction

  // A taken 32-bit jump at halfword 15 and a 32-bit instruction across a region edge
  function automatic void build_straddle(input int count);
    program_begin(ProgramBase, 64 * 1024);
    cursor = region(0);
    for (int i = 0; i < 15; i++) put16(enc_c_addi(19, 1));
    label["jump"] = cursor;
    put32(enc_jal(0, cursor, region(2)));
    cursor = region(2);
    for (int i = 0; i < 15; i++) put16(enc_c_addi(19, 1));
    label["cross"] = cursor;
    put_addi(19);
    fill_addi_to(region(3) + 30, 19);
    label["cond"] = cursor;
    cond_pattern[cursor] = "TTTN";
    put32(enc_branch(1, 19, 0, cursor, region(0)));
    fill_addi_to(region(5) - 4, 19);
    put32(enc_jal(0, cursor, region(0)));
    program_walk(ProgramBase, count);
  endfunction

  // Two known not-taken slots and a third conditional that is taken late
  function automatic void build_three(input int count);
    addr_t branch;
    program_begin(ProgramBase, 64 * 1024);
    cursor = region(0);
    fill_addi_to(region(1), 20);
    cursor = region(1);
    for (int b = 0; b < 2; b++) begin
      branch = cursor;
      cond_prefix[branch] = "TT";
      cond_pattern[branch] = "N";
      put32(enc_branch(0, 20, 0, branch, branch + 8));
      put_addi(20);
    end
    label["third"] = cursor;
    cond_prefix[cursor] = {{12{"N"}}, "T"};
    cond_pattern[cursor] = {{7{"N"}}, "T"};
    put32(enc_branch(1, 20, 0, cursor, region(3)));
    fill_addi_to(region(2), 20);
    cursor = region(2);
    fill_addi_to(region(3) - 4, 20);
    put32(enc_jal(0, cursor, region(0)));
    cursor = region(3);
    fill_addi_to(region(4) - 4, 20);
    put32(enc_jal(0, cursor, region(0)));
    program_walk(ProgramBase, count);
  endfunction

  // Instruction placed by the random generator
  typedef struct {
    addr_t pc;
    int    kind;
    int    len;
  } slot_t;

  // Two routines that hand control back and forth through coroutine jumps
  function automatic void build_coroutine(input int count);
    addr_t routine;
    program_begin(ProgramBase, 64 * 1024);
    routine = region(4);
    cursor  = region(0);
    put_addi(23);
    put32(enc_jal(5, cursor, routine));
    label["resume"] = cursor;
    put32(enc_jalr(5, 1));
    put_addi(23);
    put16(enc_c_addi(23, 1));
    put32(enc_jal(0, cursor, region(0)));

    cursor = routine;
    put32(enc_jalr(1, 5));
    put_addi(24);
    put16(enc_c_jr(5));
    program_walk(ProgramBase, count);
  endfunction

  // A chain of calls through three functions in rotation, depth calls deep. Each function
  // tests the depth, calls the next one while the depth is below the limit, and returns
  // through a jump and a return. At the limit it returns at once.
  function automatic void build_call_chain(input int depth, input int count);
    addr_t entry[3];
    addr_t call_block[3];
    addr_t ret_block[3];
    program_begin(ProgramBase, 64 * 1024);
    for (int k = 0; k < 3; k++) begin
      entry[k]      = region(4 + 8 * k);
      call_block[k] = region(6 + 8 * k);
      ret_block[k]  = region(8 + 8 * k);
    end

    // Write main, which calls f0 and loops
    cursor = region(0);
    label["main"] = cursor;
    put_addi(19);
    put32(enc_jal(1, cursor, entry[0]));
    label["main_link"] = cursor;
    put32(enc_jal(0, cursor, region(0)));

    // Write the three functions
    for (int k = 0; k < 3; k++) begin
      string pattern;
      cursor = entry[k];
      label[$sformatf("f%0d", k)] = cursor;
      put32(enc_branch(0, 20, 0, cursor, call_block[k]));
      label[$sformatf("ret_deep_%0d", k)] = cursor;
      put32(enc_jalr(0, 1));

      cursor = call_block[k];
      put32(enc_jal(1, cursor, entry[(k+1)%3]));
      put32(enc_jal(0, cursor, ret_block[k]));

      cursor = ret_block[k];
      put_addi(21);
      label[$sformatf("ret_%0d", k)] = cursor;
      put32(enc_jalr(0, 1));

      // Take the branch at every depth of this function but the last
      pattern = "";
      for (int d = k + 1; d <= depth; d += 3) pattern = {pattern, (d < depth) ? "T" : "N"};
      cond_pattern[entry[k]] = pattern;
    end
    program_walk(ProgramBase, count);
  endfunction

  // Repeat a direction pattern
  function automatic string repeat_text(input string text, input int times);
    string result;
    result = "";
    for (int i = 0; i < times; i++) result = {result, text};
    return result;
  endfunction

  // Six jumps in one region and so in one BTB set, chosen by a dispatcher in three phases. The
  // first raises four entries, a FENCE.I clears the valid bits but not the usefulness, the
  // second places three entries again and raises them, and the third sends two new jumps in
  // back-to-back blocks behind a slow not-taken branch, so both commit in one cycle and the
  // second must evict the way that the first just took.
  function automatic void build_btb_merge(input int warm, input int refill, input int count);
    addr_t set_region;
    addr_t dispatch;
    addr_t fence;
    program_begin(ProgramBase, 64 * 1024);
    set_region = region(0);
    dispatch = region(2);
    fence = region(4);

    // Jumps of the shared set at halfwords 0, 3, 6, 7, 10 and 13
    cursor = set_region;
    for (int i = 0; i < 16; i++) put16(enc_c_addi(26, 1));
    cursor = set_region;
    put16(enc_c_j(cursor, set_region + 6));
    cursor = set_region + 6;
    put16(enc_c_j(cursor, set_region + 12));
    cursor = set_region + 12;
    put16(enc_c_j(cursor, dispatch));
    label["fourth"] = cursor;
    put16(enc_c_j(cursor, dispatch));
    label["slow"] = cursor;
    cond_pattern[cursor] = "N";
    put32(enc_branch(0, 26, 0, cursor, dispatch));
    label["first_new"] = cursor;
    put16(enc_c_j(cursor, set_region + 26));
    cursor = set_region + 26;
    label["second_new"] = cursor;
    put16(enc_c_j(cursor, dispatch));

    // Dispatcher: the fence once, the fourth jump in the first phase, the new pair later
    cursor = dispatch;
    cond_prefix[cursor] = {repeat_text("N", warm), "T"};
    cond_pattern[cursor] = "N";
    put32(enc_branch(0, 26, 0, cursor, fence));
    cond_prefix[cursor]  = repeat_text("TN", warm / 2);
    cond_pattern[cursor] = "N";
    put32(enc_branch(0, 26, 0, cursor, label["fourth"]));
    cond_prefix[cursor]  = {repeat_text("N", warm / 2 + refill), "T"};
    cond_pattern[cursor] = "NNNNNNNT";
    put32(enc_branch(1, 26, 0, cursor, label["slow"]));
    put32(enc_jal(0, cursor, set_region));

    cursor = fence;
    put32(FenceI);
    put32(enc_jal(0, cursor, dispatch));
    program_walk(dispatch, count);
  endfunction

  // A ring of jumps that is rewritten in place after the predictor learned it, so that stale
  // entries give false hits and wrong direct targets
  function automatic void build_patch(input int first, input int count);
    logic [15:0] original[];
    program_begin(ProgramBase, 64 * 1024);
    for (int k = 0; k < 8; k++) begin
      cursor = region(k);
      put_addi(25);
      label[$sformatf("jump%0d", k)] = cursor;
      put32(enc_jal(0, cursor, region((k + 1) % 8)));
      if (k == 3) begin
        label["cond"] = cursor;
        cond_pattern[cursor] = "T";
        put32(enc_branch(0, 25, 0, cursor, region(4)));
      end
    end
    program_walk(ProgramBase, first);
    original = image;

    // Turn one jump into a plain instruction, retarget another and move a branch target
    image_put(label["jump2"], enc_addi(25, 25, 1), 4);
    image_put(label["jump5"], enc_jal(0, label["jump5"], region(7)), 4);
    image_put(label["jump3"], enc_branch(0, 25, 0, label["jump3"], region(6)), 4);
    program_walk(walk_next, count - first);
    image_patched = image;
    image = original;
    label["patch_record"] = first;
  endfunction

  // Random code: mixed lengths, forward conditionals, calls, returns and indirect jumps
  function automatic void build_random(input int regions, input int count);
    slot_t slots[$];
    addr_t starts[$];
    addr_t functions[4];
    addr_t stop;
    int pick;
    int kind;
    int len;
    addr_t target;

    program_begin(ProgramBase, 128 * 1024);

    // Lay out instruction kinds: 0 plain, 1 cond, 2 c.beqz, 3 jal, 4 c.j, 5 call, 6 indirect
    stop = region(regions) - 4;
    while (cursor < stop) begin
      pick = $urandom_range(99);
      if (indirect_percent > 4 && $urandom_range(99) < indirect_percent) pick = 99;
      if (pick < 60) kind = 0;
      else if (pick < 75) kind = 1;
      else if (pick < 82) kind = 2;
      else if (pick < 86) kind = 3;
      else if (pick < 89) kind = 4;
      else if (pick < 96) kind = 5;
      else kind = 6;
      len = (kind inside {2, 4, 6} || (kind == 0 && $urandom_range(1))) ? 2 : 4;
      if (cursor + addr_t'(len) > stop) break;
      starts.push_back(cursor);
      slots.push_back('{cursor, kind, len});
      cursor += addr_t'(len);
    end
    while (cursor < stop) begin
      starts.push_back(cursor);
      slots.push_back('{cursor, 0, 2});
      cursor += 2;
    end
    starts.push_back(cursor);
    put32(enc_jal(0, cursor, ProgramBase));

    // Place the callees after the main loop
    for (int f = 0; f < 4; f++) begin
      functions[f] = region(regions + 2 + 2 * f);
      cursor = functions[f];
      for (int i = 0; i < 1 + f; i++) put_addi(21);
      if (f % 2) put16(enc_c_jr(1));
      else put32(enc_jalr(0, 1));
    end

    // Encode with forward targets
    foreach (slots[i]) begin
      cursor = slots[i].pc;
      case (slots[i].kind)
        0:
        if (slots[i].len == 4) put_addi(22);
        else put16(enc_c_addi(22, 1));
        1, 2, 3, 4: begin
          pick = i + 1 + $urandom_range(slots[i].kind == 2 ? 6 : 12);
          if (pick >= starts.size()) pick = starts.size() - 1;
          target = starts[pick];
          if (slots[i].kind == 2 && target - slots[i].pc > 250) target = starts[i+1];
          if (slots[i].kind == 1) begin
            if ($urandom_range(1)) cond_pattern[cursor] = "TTTN";
            put32(enc_branch($urandom_range(1), 8, 9, cursor, target));
          end else if (slots[i].kind == 2) put16(enc_c_beqz(8, cursor, target));
          else if (slots[i].kind == 3) put32(enc_jal(0, cursor, target));
          else put16(enc_c_j(cursor, target));
        end
        5: put32(enc_jal(1, cursor, functions[$urandom_range(3)]));
        6: begin
          int targets;
          targets = 3;
          if (indirect_percent > 4) targets += $urandom_range(5);
          if (indirect_percent > 4 && $urandom_range(3) == 0) put16(enc_c_jalr(6));
          else put16(enc_c_jr(6));
          for (int t = 0; t < targets; t++) begin
            pick = i + 1 + $urandom_range(20);
            if (pick >= starts.size()) pick = starts.size() - 1;
            indirect_targets[slots[i].pc].push_back(starts[pick]);
          end
        end
        default: ;
      endcase
    end
    cond_taken_percent = 40;
    program_walk(ProgramBase, count);
  endfunction

  // An interpreter loop: one indirect jump dispatches to handlers that jump back. Each
  // handler's jump has its own footprint, so the history tells the handlers apart.
  // With branches set, each handler begins with a conditional that skips one instruction in
  // a tenth of its visits, at random, which adds training and repairs. With length set, the
  // handlers return through a chain of that many regions of one jump each, which they share.
  function automatic void build_dispatch(input int handlers, input logic branches = 1'b0,
                                         input int length = 0);
    addr_t dispatch;
    program_begin(ProgramBase, 64 * 1024);
    cursor = region(0);
    put_addi(6);
    put_addi(7);
    dispatch = cursor;
    label["dispatch"] = dispatch;
    put32(enc_jalr(0, 6));
    for (int h = 0; h < handlers; h++) begin
      cursor = region(4 + 3 * h) + 2 * addr_t'(h % 8);
      indirect_targets[dispatch].push_back(cursor);
      label[$sformatf("handler%0d", h)] = cursor;
      if (branches) begin
        put32(enc_branch(0, 9, 0, cursor, cursor + 8));
        put_addi(9);
      end
      for (int i = 0; i <= h % 3; i++) put_addi(8);
      put32(enc_jal(0, cursor, region((length == 0) ? 0 : 4 + 3 * handlers)));
    end
    for (int i = 0; i < length; i++) begin
      cursor = region(4 + 3 * handlers + i);
      put32(enc_jal(0, cursor, region((i == length - 1) ? 0 : 4 + 3 * handlers + i + 1)));
    end
    if (branches) cond_taken_percent = 10;
  endfunction

  // Queued walks: the dispatch branch always jumps to one handler block, a conditional and an
  // indirect jump to one of several targets in a fixed cycle, each of which jumps back. The
  // conditional goes its two ways in turn. After a taken visit the micro-BTB gives the block
  // the conditional's exit with the walk bit set, so the next visit is held in s1 behind the
  // dispatch walk. The handler lies in the other bank pair, so its lookup never meets the
  // dispatch walk's reads.
  function automatic void build_queued_walks(input int targets, input int count);
    addr_t dispatch;
    addr_t jump;
    int    k;
    program_begin(ProgramBase, 64 * 1024);
    cursor = region(0);
    put_addi(6);
    dispatch = cursor;
    label["dispatch"] = dispatch;
    put32(enc_jalr(0, 6));

    // Handler block in the other bank pair
    k = 4;
    while (bank_of(
        region_t'(region(k) >> 5), 1'b0
    ) >> 1 == bank_of(
        region_t'(dispatch >> 5), 1'b0
    ) >> 1)
    k++;
    cursor = region(k);
    label["handler"] = cursor;
    indirect_targets[dispatch].push_back(cursor);
    cond_pattern[cursor] = "TN";
    put32(enc_branch(0, 9, 0, cursor, region(k + 2)));
    jump = cursor;
    label["return"] = jump;
    put32(enc_jalr(0, 7));

    // The conditional's target and the indirect targets jump back
    cursor = region(k + 2);
    put32(enc_jal(0, cursor, region(0)));
    for (int t = 0; t < targets; t++) begin
      cursor = region(k + 4 + 3 * t) + 2 * addr_t'(t % 8);
      indirect_targets[jump].push_back(cursor);
      indirect_order[jump].push_back(t);
      put32(enc_jal(0, cursor, region(0)));
    end
    program_walk(ProgramBase, count);
  endfunction

  // An indirect jump behind a conditional in one block that a direct jump leads to, so no
  // older walk holds it. The conditional goes its two ways in turn, so the micro-BTB holds
  // the conditional as the exit before every visit that takes the indirect jump. The jump's
  // targets come in a fixed cycle. With branches set, each target begins with a conditional
  // that skips one instruction in a tenth of its visits, which adds training.
  function automatic void build_cond_exit(input int targets, input logic branches, input int count);
    addr_t block;
    addr_t jump;
    program_begin(ProgramBase, 64 * 1024);
    cursor = region(0);
    put_addi(6);
    block = region(4);
    put32(enc_jal(0, cursor, block));

    cursor = block;
    label["dispatch"] = block;
    cond_pattern[cursor] = "TN";
    put32(enc_branch(0, 9, 0, cursor, region(6)));
    jump = cursor;
    label["jump"] = jump;
    put32(enc_jalr(0, 7));

    cursor = region(6);
    put32(enc_jal(0, cursor, region(0)));
    for (int t = 0; t < targets; t++) begin
      cursor = region(8 + 3 * t) + 2 * addr_t'(t % 8);
      indirect_targets[jump].push_back(cursor);
      indirect_order[jump].push_back(t);
      if (branches) begin
        put32(enc_branch(0, 9, 0, cursor, cursor + 8));
        put_addi(9);
      end
      put32(enc_jal(0, cursor, region(0)));
    end
    if (branches) cond_taken_percent = 10;
    program_walk(ProgramBase, count);
  endfunction

  // A one-block loop closed by a conditional back to its own start, left after a fixed
  // number of passes, and an interpreter loop of eight handlers in a fixed cycle whose
  // first handler runs the one-block loop. The loop's exit changes at its first and last
  // pass, so the block overrides itself, and the dispatch walks override often.
  function automatic void build_self_loop(input int passes, input int count);
    addr_t dispatch;
    addr_t loop;
    program_begin(ProgramBase, 64 * 1024);
    cursor = region(0);
    put_addi(6);
    put_addi(7);
    dispatch = cursor;
    label["dispatch"] = dispatch;
    put32(enc_jalr(0, 6));

    // One-block loop: an addition and the branch back to the block's start
    loop = region(40);
    label["loop"] = loop;
    cursor = loop;
    put_addi(10);
    cond_pattern[cursor] = {repeat_text("T", passes - 1), "N"};
    put32(enc_branch(0, 10, 0, cursor, loop));
    put32(enc_jal(0, cursor, region(0)));

    for (int h = 0; h < 8; h++) begin
      cursor = region(4 + 3 * h) + 2 * addr_t'(h % 8);
      indirect_targets[dispatch].push_back(cursor);
      indirect_order[dispatch].push_back(h);
      for (int i = 0; i <= h % 3; i++) put_addi(8);
      put32(enc_jal(0, cursor, (h == 0) ? loop : region(0)));
    end
    program_walk(ProgramBase, count);
  endfunction

  // A block of a conditional and an indirect jump behind it. A selector in the loop head
  // sends one pass in forty straight to the indirect jump, which teaches the BTB the jump
  // after the micro-BTB cached the block with the conditional as its exit, and the next
  // visit of the block falls through the conditional to the jump. A context flush clears
  // both tables, so every flush can make the walk bit stale once.
  function automatic void build_stale_walk_bit(input int count);
    addr_t block;
    addr_t jump;
    program_begin(ProgramBase, 64 * 1024);
    block  = region(4);
    jump   = block + 4;
    cursor = region(0);
    put_addi(6);
    label["select"] = cursor;
    cond_pattern[cursor] = {repeat_text("N", 20), "T", repeat_text("N", 19)};
    put32(enc_branch(0, 11, 0, cursor, region(2)));
    put32(enc_jal(0, cursor, block));

    cursor = region(2);
    put32(enc_jal(0, cursor, jump));

    cursor = block;
    label["dispatch"] = block;
    cond_pattern[cursor] = {repeat_text("T", 20), "N", repeat_text("T", 18)};
    put32(enc_branch(0, 9, 0, cursor, region(6)));
    label["jump"] = jump;
    put32(enc_jalr(0, 7));

    cursor = region(6);
    put32(enc_jal(0, cursor, region(0)));
    cursor = region(8);
    indirect_targets[jump].push_back(cursor);
    put32(enc_jal(0, cursor, region(0)));
    program_walk(ProgramBase, count);
  endfunction

  // Dispatch sites 1,024 regions apart, so that slot k of every site's walk lies in one BTB
  // set. Each site jumps at random to one of its handlers, which go on to the next site.
  function automatic void build_shared_sets(input int sites, input int targets, input int count);
    addr_t dispatch[$];
    program_begin(ProgramBase, sites * 32 * 1024);
    for (int s = 0; s < sites; s++) begin
      cursor = region(1024 * s);
      dispatch.push_back(cursor);
      label[$sformatf("dispatch%0d", s)] = cursor;
      put32(enc_jalr(0, 6));
    end

    // Place the handlers beside their site
    for (int s = 0; s < sites; s++) begin
      for (int t = 0; t < targets; t++) begin
        cursor = region(1024 * s + 4 + 3 * t);
        indirect_targets[dispatch[s]].push_back(cursor);
        put_addi(8);
        put32(enc_jal(0, cursor, dispatch[(s+1)%sites]));
      end
    end
    program_walk(ProgramBase, count);
  endfunction

  // Handlers 0 to prefix-1 in a cycle repeated some times, then handlers first to last in a
  // cycle for good
  function automatic void dispatch_cycle(input int prefix, input int repeats, input int first,
                                         input int last, input int count);
    addr_t dispatch;
    dispatch = label["dispatch"];
    for (int r = 0; r < repeats; r++)
    for (int h = 0; h < prefix; h++) indirect_prefix[dispatch].push_back(h);
    for (int h = first; h <= last; h++) indirect_order[dispatch].push_back(h);
    program_walk(ProgramBase, count);
  endfunction

  // Hammocks in one loop. Hammock h branches over a then-arm of then_len[h] instructions,
  // and with else_len[h] above zero the then-arm jumps over an else-arm to the merge.
  // An empty pattern gives random directions.
  function automatic void build_hammocks(input int then_len[$], input int else_len[$],
                                         input string patterns[$], input int count);
    addr_t branch;
    addr_t skip;
    addr_t merge;
    program_begin(ProgramBase, 128 * 1024);
    cursor = region(0);
    foreach (then_len[h]) begin
      branch = cursor;
      skip = branch + 4 + 4 * addr_t'(then_len[h]) + ((else_len[h] > 0) ? 4 : 0);
      merge = skip + 4 * addr_t'(else_len[h]);
      label[$sformatf("branch%0d", h)] = branch;
      label[$sformatf("merge%0d", h)] = merge;
      if (patterns[h] != "") cond_pattern[branch] = patterns[h];
      put32(enc_branch(1, 8, 9, branch, (else_len[h] > 0) ? skip : merge));
      for (int i = 0; i < then_len[h]; i++) put_addi(10 + (h + i) % 6);
      if (else_len[h] > 0) begin
        put32(enc_jal(0, cursor, merge));
        for (int i = 0; i < else_len[h]; i++) put_addi(16 + (h + i) % 6);
      end
      put_addi(5);
    end
    put32(enc_jal(0, cursor, ProgramBase));
    program_walk(ProgramBase, count);
  endfunction

  // Overlapping forward branches: branch k sits spacing instructions after branch k-1 and
  // jumps reach instructions ahead, so each merge lies past several younger branches. With
  // compressed set every instruction is 16 bits, so a block holds up to 16. With period set,
  // each branch is taken once per period instead of at random.
  function automatic void build_overlap(input int branches, input int spacing, input int reach,
                                        input int taken_percent, input int count,
                                        input logic compressed = 1'b0, input int period = 0);
    addr_t branch[$];
    int    first[$];
    addr_t starts[$];
    program_begin(ProgramBase, 128 * 1024);
    cursor = region(0);
    for (int k = 0; k < branches; k++) begin
      branch.push_back(cursor);
      first.push_back(starts.size());
      starts.push_back(cursor);
      label[$sformatf("branch%0d", k)] = cursor;
      if (compressed) put16(0);
      else put32(0);
      for (int i = 1; i < spacing; i++) begin
        starts.push_back(cursor);
        if (compressed) put16(enc_c_addi(10 + (k + i) % 12, 1));
        else put_addi(10 + (k + i) % 12);
      end
    end
    for (int i = 0; i < reach; i++) begin
      starts.push_back(cursor);
      if (compressed) put16(enc_c_addi(22 + i % 6, 1));
      else put_addi(22 + i % 6);
    end
    starts.push_back(cursor);
    put32(enc_jal(0, cursor, ProgramBase));

    // Point each branch at the instruction reach places ahead, or at the closing jump
    foreach (branch[k]) begin
      int target;
      target = first[k] + reach;
      if (target >= starts.size()) target = starts.size() - 1;
      cursor = branch[k];
      if (compressed) put16(enc_c_beqz(8, branch[k], starts[target]));
      else put32(enc_branch(0, 8, 9, branch[k], starts[target]));

      // Taken once per period, each branch in its own phase
      if (period > 0) begin
        cond_pattern[branch[k]] = "";
        for (int v = 0; v < period; v++)
        cond_pattern[branch[k]] = {cond_pattern[branch[k]], (v == k % period) ? "T" : "N"};
      end
    end
    cond_taken_percent = taken_percent;
    program_walk(ProgramBase, count);
  endfunction

  // History footprint of a taken branch, as the microarchitecture guide defines it
  function automatic logic [1:0] footprint(input addr_t branch, input addr_t target);
    pc_t b;
    pc_t t;
    b = pc_of(branch);
    t = pc_of(target);
    return b[1:0] ^ b[3:2] ^ b[5:4] ^ t[2:1] ^ t[4:3];
  endfunction

  // Forward branches in compressed code, each spacing instructions after the last and
  // reaching about reach instructions ahead, closed by a tail with filler instructions more and
  // a jump back. Every pass
  // takes exactly one branch, the next one in turn, so a taken branch skips the branches it
  // jumps over. Each taken branch has footprint 0 and path bit 0, so the history is the same
  // at every branch and each branch keeps one JRS entry. Every instruction writes one of the
  // same twelve registers, so a merge's register vector covers any path.
  function automatic void build_rotation(input int branches, input int spacing, input int reach,
                                         input int count, input int filler = 0);
    addr_t starts[$];
    int    first[$];
    pc_t   jump;
    program_begin(ProgramBase, 128 * 1024);
    cursor = region(0);
    for (int k = 0; k < branches; k++) begin
      first.push_back(starts.size());
      starts.push_back(cursor);
      rotation.push_back(cursor);
      label[$sformatf("branch%0d", k)] = cursor;
      put16(0);
      for (int i = 1; i < spacing; i++) begin
        starts.push_back(cursor);
        put16(enc_c_addi(10 + (k + i) % 12, 1));
      end
    end

    // Tail, long enough for every target and filler more, then the closing jump at a place of
    // footprint 0
    for (int i = 0; i < reach + 16 + filler; i++) begin
      starts.push_back(cursor);
      put16(enc_c_addi(10 + i % 12, 1));
    end
    jump = pc_of(cursor);
    while (footprint(
        cursor, ProgramBase
    ) != 0 || jump[1]) begin
      starts.push_back(cursor);
      put16(enc_c_addi(10, 1));
      jump = pc_of(cursor);
    end
    label["closing_jump"] = cursor;
    put32(enc_jal(0, cursor, ProgramBase));

    // Point each branch at the first instruction from reach places ahead with footprint 0
    foreach (rotation[k]) begin
      int  target;
      pc_t branch;
      branch = pc_of(rotation[k]);
      if (branch[1]) $fatal(1, "rotation: branch %0d at %h has path bit 1", k, rotation[k]);
      target = first[k] + reach;
      while (footprint(rotation[k], starts[target]) != 0) target++;
      cursor = rotation[k];
      put16(enc_c_beqz(8, rotation[k], starts[target]));
    end
    rotation_pass = -1;
    program_walk(ProgramBase, count);
  endfunction

  // Overload rings. Each block holds two compressed conditional branches: A at halfword 0, not
  // taken once the ring is warm, and B at halfword 1, taken to the next block. Halfwords 2 and
  // 3 are c.nop and halfword 4 jumps to the next block, so B falls through to the place it
  // jumps to. Blocks lie in regions 3 mod 4, where every taken exit of the warm ring has
  // footprint 0 and path bit 0, so the history stays zero and each branch keeps one JRS
  // entry. A segment holds 16 blocks, one every four regions, and segment s starts at region
  // 128s, so that no two branches of any ring share a JRS entry. A link block after each
  // segment jumps to the next one. The last link loops back to the first block or, in the
  // last pass, leaves through a FENCE.I to the next ring.
  localparam int OverloadSegment = 16;
  localparam int OverloadTailRegion = 1536;

  // Record at which each ring starts and ends its sustained passes, and the end of the program
  int overload_sustain_record[$];
  int overload_leave_record[$];
  int overload_end_record;

  // Block k, and the link after the segment of block k, of the ring whose first segment is first
  function automatic addr_t overload_block(input int first, input int k);
    return region(128 * (first + k / OverloadSegment) + 3 + 4 * (k % OverloadSegment));
  endfunction

  function automatic addr_t overload_link(input int first, input int k);
    return region(128 * (first + k / OverloadSegment) + 67);
  endfunction

  // Pad with c.nop until a jump at the cursor to target has footprint 0 and path bit 0
  function automatic void pad_for_jump(input addr_t target);
    pc_t at;
    at = pc_of(cursor);
    while (footprint(
        cursor, target
    ) != 0 || at[1]) begin
      put16(enc_c_addi(0, 0));
      at = pc_of(cursor);
    end
  endfunction

  // Ring kinds. Kind 0 takes A to a tail that rejoins the block at halfword 2, so A's merge
  // lies off the warm path at a distance of about 90. Kind 1 takes A straight to halfword 2,
  // which the warm path does not reach within the distance of 2. A of both kinds is taken in
  // the first pass, while B is not yet in the BTB and the wrong path falls through B. In kind
  // 1 the fall-through of B also detours through a branch two regions down whose PC differs
  // from B's in bits 0 and 5, so it has B's set and tag in the merge-point table. B is not
  // taken once, in the sixth pass, and the twin branch mispredicts and writes a merge that
  // the warm path never reaches into B's entry. Kind 2 takes A to halfword 2 in the third
  // pass for even blocks and the fourth for odd ones, once B predicts taken, so A's merge is
  // the next block's A and every outcome is right. B of kinds 0 and 2 merges at the next
  // block's A.
  function automatic void build_overload(input int kinds[$], input int blocks, input int tail,
                                         input int sustained, input int count);
    int passes[$];
    int segments;
    addr_t final_loop;
    program_begin(ProgramBase, 128 * 1024);
    segments = (blocks + OverloadSegment - 1) / OverloadSegment;
    foreach (kinds[r])
    passes.push_back(((kinds[r] == 1) ? 6 : (kinds[r] == 2) ? 4 : 3) + sustained);

    foreach (kinds[r]) begin
      int first;
      first = segments * r;
      for (int k = 0; k < blocks; k++) begin
        addr_t base;
        addr_t next;
        addr_t after_b;
        base = overload_block(first, k);
        next = (k == blocks - 1 || k % OverloadSegment == OverloadSegment - 1) ?
            overload_link(first, k) : overload_block(first, k + 1);
        after_b = base + 4;
        label[$sformatf("a%0d_%0d", r, k)] = base;
        label[$sformatf("b%0d_%0d", r, k)] = base + 2;

        // B and the fall-through path
        cursor = base + 2;
        put16(enc_c_beqz(8, cursor, next));
        cond_pattern[base+2] = "T";
        cursor = base + 8;
        if (kinds[r] != 1) put16(enc_c_j(cursor, next));
        else begin
          addr_t twin;

          // Detour through a branch that shares B's table entry, two regions down
          twin = base - 64;
          put16(enc_c_j(cursor, twin));
          label[$sformatf("c%0d_%0d", r, k)] = twin;
          cursor = twin;
          put16(enc_c_beqz(8, cursor, twin + 12));
          cond_pattern[twin] = "T";
          cursor = twin + 24;
          put16(enc_c_j(cursor, next));
          cond_prefix[base+2] = "TTTTN";
        end

        // A
        case (kinds[r])
          0: begin
            addr_t tail_start;
            addr_t jump_start;
            addr_t trampoline;
            int length;
            int steps;
            cursor = base + 32;
            while (footprint(base, cursor) != 0) put16(enc_c_addi(0, 0));
            image_put(base, enc_c_beqz(8, base, cursor), 2);
            jump_start = cursor;
            tail_start = region(OverloadTailRegion + 8 * (r * blocks + k));
            pad_for_jump(tail_start);
            trampoline = cursor;
            put32(enc_jal(0, cursor, tail_start));

            // Trim the tail so that the merge is found within the buffer's window
            length = tail + 1;
            do begin
              length--;
              cursor = tail_start;
              for (int i = 0; i < length; i++) put16(enc_c_addi(10, 1));
              pad_for_jump(after_b);
              steps = int'((cursor - tail_start) / 2) + int'((trampoline - jump_start) / 2) + 3;
            end while (steps > MergeWindow);
            put32(enc_jal(0, cursor, after_b));
            cond_prefix[base] = "T";
          end
          1: begin
            image_put(base, enc_c_beqz(8, base, after_b), 2);
            cond_prefix[base] = "T";
          end
          default: begin
            image_put(base, enc_c_beqz(8, base, after_b), 2);
            cond_prefix[base] = (k % 2 == 0) ? "NNT" : "NNNT";
          end
        endcase
        cond_pattern[base] = "N";
      end

      // Links between segments
      for (int k = OverloadSegment - 1; k < blocks - 1; k += OverloadSegment) begin
        cursor = overload_link(first, k) + 8;
        put32(enc_jal(0, cursor, overload_block(first, k + 1)));
      end

      // Last link: loop back, or leave in the last pass
      begin
        addr_t link;
        addr_t leave;
        link = overload_link(first, blocks - 1);
        leave = link + 32;
        cursor = link + 2;
        label[$sformatf("loop%0d", r)] = cursor;
        put16(enc_c_beqz(8, cursor, leave));
        cond_prefix[link+2] = "";
        for (int p = 1; p < passes[r]; p++) cond_prefix[link+2] = {cond_prefix[link+2], "N"};
        cond_pattern[link+2] = "T";
        cursor = link + 8;
        put32(enc_jal(0, cursor, overload_block(first, 0)));
        cursor = leave;
        put32(FenceI);
        if (r + 1 < kinds.size()) begin
          pad_for_jump(overload_block(first + segments, 0));
          put32(enc_jal(0, cursor, overload_block(first + segments, 0)));
        end else begin
          final_loop = cursor;
          put32(enc_jal(0, cursor, cursor));
        end
      end
    end
    cursor = ProgramBase;
    put32(enc_jal(0, cursor, overload_block(0, 0)));
    program_walk(ProgramBase, count);

    // Find where each ring's sustained passes start and end, and where the program ends
    overload_sustain_record.delete();
    overload_leave_record.delete();
    overload_end_record = path_pc.size();
    foreach (kinds[r]) begin
      int seen;
      seen = 0;
      for (int i = 0; i < path_pc.size(); i++) begin
        if (path_pc[i] == overload_block(segments * r, 0)) seen++;
        if (seen == passes[r] - sustained + 1) begin
          overload_sustain_record.push_back(i);
          break;
        end
      end
      seen = 0;
      for (int i = 0; i < path_pc.size(); i++) begin
        if (path_pc[i] == overload_link(segments * r, blocks - 1) + 2) seen++;
        if (seen == passes[r]) begin
          overload_leave_record.push_back(i);
          break;
        end
      end
    end
    for (int i = 0; i < path_pc.size(); i++) begin
      if (path_pc[i] == final_loop) begin
        overload_end_record = i;
        break;
      end
    end
    if (overload_leave_record.size() != kinds.size() || overload_end_record == path_pc.size())
      $fatal(1, "overload: the walk of %0d records ends before the last ring", count);
  endfunction

endpackage
