// Training read-modify-write queue

`include "mbp_assert.svh"

module mbp_train_queue
  import mbp_pkg::*;
  import mbp_train_pkg::*;
#(
    parameter type op_t = logic,
    parameter type row_t = logic,
    parameter int unsigned RowAddrWidth = 7,
    parameter logic [NumParts-1:0] BankedParts = '1,
    parameter int unsigned Depth = TrainQueueDepth,
    parameter int unsigned GiveUpLevel = 0,  // occupancy at which a carried row replaces the read
    localparam int unsigned IdxWidth = $clog2(Depth)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic enable_i,

    // New operation
    input  logic                     ins_valid_i,
    input  bank_t                    ins_bank_i,
    input  logic  [RowAddrWidth-1:0] ins_row_i,
    input  op_t                      ins_op_i,
    input  logic                     ins_pair_i = 1'b0,     // take the pair's bank and row instead
    input  bank_t                    ins_pair_bank_i = '0,
    input  logic  [RowAddrWidth-1:0] ins_pair_row_i = '0,
    input  logic                     ins_known_i = 1'b0,    // carries a row to use under load
    input  row_t                     ins_data_i = '0,
    output logic                     ins_drop_o,
    output logic                     full_o,
    output logic                     room_o,                // two or more entries free
    output logic                     empty_o,

    // Whether any operation holds a row
    input  bank_t                    probe_bank_i,
    input  logic  [RowAddrWidth-1:0] probe_row_i,
    output logic                     probe_hit_o,

    // Lookup of this cycle and the bank taken from it
    input  logic                           lookup_valid_i,
    input  bank_t                          lookup_bank_i,
    input  logic        [RowAddrWidth-1:0] lookup_row_i,
    input  logic        [    NumBanks-1:0] next_banks_i,    // expected for the next lookup
    input  bank_steal_t                    steal_i,
    input  bank_steal_t                    steal_next_i,    // bank taken in the next cycle
    input  logic        [    NumBanks-1:0] walk_banks_i,    // read by a VPC walk, never stolen
    input  logic        [             7:0] starve_limit_i,
    output bank_steal_t                    starve_o,

    // RAM read, data the cycle after
    output logic                     rd_valid_o,
    output logic                     rd_try_o,    // a read was chosen, even if it is cancelled
    output bank_t                    rd_bank_o,
    output logic  [RowAddrWidth-1:0] rd_row_o,
    input  row_t                     rd_data_i,

    // RAM and flop write
    output logic                     wr_valid_o,
    output bank_t                    wr_bank_o,
    output logic  [RowAddrWidth-1:0] wr_row_o,
    output row_t                     wr_data_o,
    output logic  [    NumParts-1:0] wr_parts_o,
    output logic                     wr_granted_o, // a write was chosen, even if a walk holds it

    // Update function of the table
    output logic                apply_valid_o,
    output op_t                 apply_op_o,
    output row_t                apply_row_o,
    input  row_t                apply_row_i,
    input  logic [NumParts-1:0] apply_changed_i
);

  // Entries
  logic         [       Depth-1:0]            valid_q;
  logic         [       Depth-1:0]            valid_d;
  entry_state_e                               state_q      [Depth];
  entry_state_e                               state_d      [Depth];
  bank_t                                      bank_q       [Depth];
  bank_t                                      bank_d       [Depth];
  logic         [RowAddrWidth-1:0]            addr_q       [Depth];
  logic         [RowAddrWidth-1:0]            addr_d       [Depth];
  op_t                                        op_q         [Depth];
  op_t                                        op_d         [Depth];
  row_t                                       data_q       [Depth];
  row_t                                       data_d       [Depth];
  logic         [    NumParts-1:0]            dirty_q      [Depth];
  logic         [    NumParts-1:0]            dirty_d      [Depth];
  logic         [       Depth-1:0]            carried_q;
  logic         [       Depth-1:0]            carried_d;
  logic         [       Depth-1:0]            chained_q;
  logic         [       Depth-1:0]            chained_d;
  logic         [    IdxWidth-1:0]            pred_q       [Depth];
  logic         [    IdxWidth-1:0]            pred_d       [Depth];
  logic         [       Depth-1:0]            succ_q;
  logic         [       Depth-1:0]            succ_d;
  logic         [   WaitWidth-1:0]            wait_q       [Depth];
  logic         [   WaitWidth-1:0]            wait_d       [Depth];
  // older_q[j][i] is set when entry j is older than entry i
  logic         [       Depth-1:0][Depth-1:0] older_q;
  logic         [       Depth-1:0][Depth-1:0] older_d;

  // Apply stage input
  logic                                       ain_valid_q;
  logic                                       ain_valid_d;
  logic         [    IdxWidth-1:0]            ain_idx_q;
  logic         [    IdxWidth-1:0]            ain_idx_d;
  logic                                       ain_ram_q;
  logic                                       ain_ram_d;
  row_t                                       ain_data_q;
  row_t                                       ain_data_d;
  logic         [    NumParts-1:0]            ain_dirty_q;
  logic         [    NumParts-1:0]            ain_dirty_d;

  logic         [    NumParts-1:0]            result_dirty;

  function automatic logic [Depth-1:0] pick_oldest(input logic [Depth-1:0] cand,
                                                   input logic [Depth-1:0][Depth-1:0] older);
    logic [Depth-1:0] grant;
    grant = '0;
    for (int unsigned i = 0; i < Depth; i++) begin
      logic beaten;
      beaten = 1'b0;
      for (int unsigned j = 0; j < Depth; j++) begin
        if (j != i && cand[j] && older[j][i]) beaten = 1'b1;
      end
      grant[i] = cand[i] && !beaten;
    end
    return grant;
  endfunction

  function automatic logic [IdxWidth-1:0] encode(input logic [Depth-1:0] onehot);
    logic [IdxWidth-1:0] idx;
    idx = '0;
    for (int unsigned i = 0; i < Depth; i++) begin
      if (onehot[i]) idx = IdxWidth'(i);
    end
    return idx;
  endfunction

  // Apply the entry whose row arrived
  assign apply_valid_o = ain_valid_q;
  assign apply_op_o = op_q[ain_idx_q];
  assign apply_row_o = ain_ram_q ? rd_data_i : ain_data_q;
  assign result_dirty = ain_dirty_q | apply_changed_i;

  // Compare every entry with both bank and row sources and choose the result after the
  // compare. The pair select reaches every entry, so choosing the address first put its fan-out
  // ahead of the compares.
  bank_t                    ins_bank;
  logic  [RowAddrWidth-1:0] ins_row;
  logic  [       Depth-1:0] ins_same_bank;
  logic  [       Depth-1:0] ins_same_row;

  assign ins_bank = ins_pair_i ? ins_pair_bank_i : ins_bank_i;
  assign ins_row  = ins_pair_i ? ins_pair_row_i : ins_row_i;

  always_comb begin
    for (int unsigned i = 0; i < Depth; i++) begin
      logic main_bank;
      logic pair_bank;
      main_bank = bank_q[i] == ins_bank_i;
      pair_bank = bank_q[i] == ins_pair_bank_i;
      ins_same_bank[i] = ins_pair_i ? pair_bank : main_bank;
      ins_same_row[i] = ins_pair_i ? pair_bank && addr_q[i] == ins_pair_row_i :
          main_bank && addr_q[i] == ins_row_i;
    end
  end

  // The new operation links behind the tail of its row, which then skips its write
  logic [Depth-1:0] ins_link;

  always_comb begin
    for (int unsigned i = 0; i < Depth; i++) begin
      ins_link[i] = ins_valid_i && !(&valid_q) && valid_q[i] && !succ_q[i] && ins_same_row[i];
    end
  end

  // Read and write chosen in the cycle before. The read is kept as a one-hot entry vector and
  // its bank and row are read from the entry, so the choice ends at a register without an
  // encoder or a row multiplexer behind it.
  logic                     plan_valid_q;
  logic  [       Depth-1:0] plan_sel_q;
  logic  [    IdxWidth-1:0] plan_idx;
  bank_t                    plan_bank;
  logic  [RowAddrWidth-1:0] plan_row;
  logic                     wplan_valid_q;
  logic  [    IdxWidth-1:0] wplan_idx_q;

  logic  [       Depth-1:0] wr_held;
  logic  [       Depth-1:0] waiting;
  logic  [       Depth-1:0] at_limit_q;

  assign plan_idx  = encode(plan_sel_q);
  assign plan_bank = bank_q[plan_idx];
  assign plan_row  = addr_q[plan_idx];

  always_comb begin
    for (int unsigned i = 0; i < Depth; i++) begin
      wr_held[i] = valid_q[i] && state_q[i] == EntryHeld && !succ_q[i] && (|dirty_q[i]);
      waiting[i] = valid_q[i] && state_q[i] == EntryWait && !chained_q[i];
    end
  end

  // The oldest operation that waits for a read or a write, and has none chosen for this cycle
  // that the queue itself would cancel, goes first once it has been passed over for TRAIN.STARVE
  // cycles. Only that one is counted and hurried, so the wait of every operation is bounded by
  // the limit and the entries ahead of it.
  logic [Depth-1:0] unplanned;
  logic [Depth-1:0] oldest;
  logic [Depth-1:0] hurry_read;
  logic [Depth-1:0] hurry_write;
  logic [Depth-1:0] hurry_write_near;
  logic             hurry_write_new;

  always_comb begin
    for (int unsigned i = 0; i < Depth; i++) begin
      unplanned[i] = (waiting[i] && !(plan_valid_q && plan_sel_q[i])) ||
          (wr_held[i] && !(wplan_valid_q && wplan_idx_q == IdxWidth'(i) &&
          !(plan_valid_q && plan_bank == bank_q[i])));
    end
  end

  // Hurry only into a bank that no walk reads or that is announced for the operation. A walk
  // holds its banks without a steal, so a hurried access there would be cancelled every cycle and
  // stall the queue. The lookup is left out to keep its row compare off this path, because a
  // steal frees a bank that the lookup holds.
  logic [Depth-1:0] hurry_bank;

  always_comb begin
    for (int unsigned i = 0; i < Depth; i++) begin
      logic announced;
      announced = steal_next_i.valid && steal_next_i.bank == bank_q[i];
      hurry_bank[i] = announced || !walk_banks_i[bank_q[i]] ||
          (wr_held[i] && !(|(dirty_q[i] & BankedParts)));
    end
  end

  // Hurry a read at the limit that the lookup or a walk cancels now as well. It no longer counts as
  // unplanned, and a waiting forward would otherwise keep it from being chosen for the cycle that
  // its steal takes, so the read and the steal would miss each other in every second cycle.
  logic [Depth-1:0] read_planned;

  always_comb begin
    for (int unsigned i = 0; i < Depth; i++) read_planned[i] = plan_valid_q && plan_sel_q[i];
  end

  assign oldest = pick_oldest(unplanned, older_q);
  assign hurry_write = enable_i ? oldest & wr_held & at_limit_q & hurry_bank : '0;

  // Mark the operations in the bank of the hurried write. The bank compares come from the
  // registers and the one-hot hurried write only selects them, to keep an encoder and a bank
  // multiplexer off the paths from the walk banks to the read choice.
  always_comb begin
    hurry_write_new = 1'b0;
    for (int unsigned i = 0; i < Depth; i++) begin
      hurry_write_near[i] = 1'b0;
      for (int unsigned j = 0; j < Depth; j++) begin
        if (hurry_write[j] && bank_q[j] == bank_q[i]) hurry_write_near[i] = 1'b1;
      end
      if (hurry_write[i] && ins_same_bank[i]) hurry_write_new = 1'b1;
    end
  end

  // A read hurried again after a cancel gives way to a hurried write in its bank, because the
  // write is the oldest and a read in its bank would cancel it.
  assign hurry_read = enable_i ?
      (oldest | (read_planned & ~hurry_write_near)) & waiting & at_limit_q & hurry_bank : '0;

  // Send the write chosen in the cycle before. It is cancelled when the read chosen for this
  // cycle uses its bank, when the lookup or a walk takes its bank for a RAM part, or when the
  // new operation links behind it and so takes over the write.
  logic wr_banked;
  logic wr_lookup;
  logic wr_kill;
  logic rd_kill;

  assign wr_bank_o = bank_q[wplan_idx_q];
  assign wr_row_o = addr_q[wplan_idx_q];
  assign wr_parts_o = dirty_q[wplan_idx_q];
  assign wr_data_o = data_q[wplan_idx_q];
  assign wr_banked = |(wr_parts_o & BankedParts);
  assign wr_lookup    = lookup_valid_i && lookup_bank_i == wr_bank_o &&
      !(steal_i.valid && steal_i.bank == wr_bank_o);
  assign wr_kill      = !enable_i || ins_link[wplan_idx_q] ||
      (plan_valid_q && plan_bank == wr_bank_o) ||
      (wr_banked && (walk_banks_i[wr_bank_o] || wr_lookup));
  assign wr_valid_o = wr_granted_o && !wr_kill;
  assign wr_granted_o = wplan_valid_q && wr_held[wplan_idx_q];

  // Find the tail of the new operation's row
  logic                full;
  logic                ins_fire;
  logic [   Depth-1:0] free_vec;
  logic [   Depth-1:0] ins_onehot;
  logic [IdxWidth-1:0] ins_idx;
  logic [   Depth-1:0] ins_tail;
  logic                ins_chained;
  logic [IdxWidth-1:0] ins_pred;
  logic                ins_pred_ready;

  assign full       = &valid_q;
  assign ins_fire   = ins_valid_i && !full;
  assign ins_drop_o = ins_valid_i && full;
  assign free_vec   = ~valid_q;
  assign ins_onehot = free_vec & ~(free_vec - Depth'(1));
  assign ins_idx    = encode(ins_onehot);

  always_comb begin
    for (int unsigned i = 0; i < Depth; i++) begin
      ins_tail[i] = valid_q[i] && !succ_q[i] && ins_same_row[i];
    end
  end

  // Read the tail's state through the one-hot tail vector, to keep an encoder and a multiplexer
  // behind the row compare. A row has at most one tail.
  logic [Depth-1:0] ain_at;
  logic [Depth-1:0] pred_held;

  always_comb begin
    for (int unsigned i = 0; i < Depth; i++) begin
      ain_at[i]    = ain_idx_q == IdxWidth'(i);
      pred_held[i] = state_q[i] == EntryHeld || (ain_valid_q && ain_at[i]);
    end
  end

  assign ins_chained = |ins_tail;
  assign ins_pred = encode(ins_tail);
  assign ins_pred_ready = |(ins_tail & pred_held);

  // Send the read chosen in the cycle before. It is cancelled when the lookup reads another row
  // of its bank or a walk reads the bank, and the operation waits to be chosen again. The lookup
  // never reads a stolen bank, so the steal needs no term here.
  logic plan_lookup;

  assign plan_lookup = lookup_valid_i && lookup_bank_i == plan_bank && lookup_row_i != plan_row;
  assign rd_kill = !enable_i || walk_banks_i[plan_bank] || plan_lookup;
  assign rd_try_o = plan_valid_q;
  assign rd_valid_o = plan_valid_q && !rd_kill;
  assign rd_bank_o = plan_bank;
  assign rd_row_o = plan_row;

  // Forward only in cycles without a chosen read, because the read takes the apply stage next
  logic [    Depth-1:0] fw_cand;
  logic [    Depth-1:0] fw_grant;
  logic                 fw_new;
  logic                 fw_held;
  logic                 sel_entry;
  logic                 sel_new;
  logic [ IdxWidth-1:0] sel_idx;
  logic                 sel_fw;
  logic [ IdxWidth-1:0] entry_pred;
  logic [ IdxWidth-1:0] sel_pred;
  logic                 fw_from_apply;
  row_t                 fw_data;
  logic [ NumParts-1:0] fw_dirty;
  logic [WaitWidth-1:0] entry_wait;
  logic [WaitWidth-1:0] new_wait;
  logic [    Depth-1:0] superseded;

  always_comb begin
    for (int unsigned i = 0; i < Depth; i++) begin
      logic pred_ready;
      pred_ready = state_q[pred_q[i]] == EntryHeld || (ain_valid_q && ain_idx_q == pred_q[i]);
      fw_cand[i] = enable_i && valid_q[i] && state_q[i] == EntryWait && chained_q[i] && pred_ready;
    end
  end

  assign fw_grant = pick_oldest(fw_cand, older_q);
  assign fw_new = ins_fire && enable_i && ins_chained && ins_pred_ready;
  assign fw_held = plan_valid_q && ((|fw_cand) || fw_new);
  assign sel_entry = !plan_valid_q && (|fw_cand);
  assign sel_new = !plan_valid_q && !(|fw_cand) && fw_new;
  assign sel_fw = sel_entry || sel_new;
  assign sel_idx = sel_entry ? encode(fw_grant) : ins_idx;
  assign entry_pred = pred_q[encode(fw_grant)];
  assign sel_pred = sel_entry ? entry_pred : ins_pred;

  // Forward the predecessor's row, straight from the apply stage when it is applied now
  assign fw_from_apply = ain_valid_q && ain_idx_q == sel_pred;
  assign fw_data = fw_from_apply ? apply_row_i : data_q[sel_pred];
  assign fw_dirty = fw_from_apply ? result_dirty : dirty_q[sel_pred];

  // Take the wait of a forward's predecessor, for the new operation from the one-hot tail
  assign entry_wait = wait_q[entry_pred];

  always_comb begin
    new_wait = '0;
    for (int unsigned i = 0; i < Depth; i++) begin
      new_wait |= ins_tail[i] ? wait_q[i] : '0;
      superseded[i] = sel_entry ? entry_pred == IdxWidth'(i) : sel_new && ins_tail[i];
    end
  end

  // Release a clean result that nobody follows
  logic apply_free;
  logic apply_gets_succ;

  assign apply_gets_succ = ins_fire && (|(ins_tail & ain_at));
  assign apply_free = ain_valid_q && result_dirty == '0 && !succ_q[ain_idx_q] && !apply_gets_succ;

  // Count cycles an entry loses its bank to the lookup. The waits are compared with the limit a
  // cycle ahead, because the starving bank steers the next cycle's choices in every queue, so a
  // new TRAIN.STARVE value takes effect a cycle later.
  logic [Depth-1:0] needs_bank;
  logic [Depth-1:0] blocked;
  logic [Depth-1:0] starving;
  logic [Depth-1:0] starve_grant;
  logic [Depth-1:0] at_limit_d;
  logic [Depth-1:0] passed;

  always_comb begin
    for (int unsigned i = 0; i < Depth; i++) begin
      logic stolen;
      logic same_row;
      stolen = steal_i.valid && steal_i.bank == bank_q[i];
      same_row = lookup_row_i == addr_q[i] && state_q[i] == EntryWait;
      needs_bank[i] = valid_q[i] && ((state_q[i] == EntryWait && !chained_q[i]) ||
          (state_q[i] == EntryHeld && !succ_q[i] && (|(dirty_q[i] & BankedParts))));
      blocked[i] = needs_bank[i] && enable_i && (walk_banks_i[bank_q[i]] ||
          (lookup_valid_i && lookup_bank_i == bank_q[i] && !stolen && !same_row));
      starving[i] = needs_bank[i] && enable_i && at_limit_q[i] && !stolen;
    end
  end

  // Count cycles the oldest operation is passed over inside the queue: another read is chosen or a
  // forward takes the apply stage, or another write is chosen or a read is chosen in its bank. A
  // choice counts even when the lookup or a walk cancels it, because in a loop within one region
  // the lookup cancels a younger read in its own bank in every cycle, and that read still cancels
  // the oldest write. The oldest operation holds an entry, so a forward of the new operation
  // never goes to it.
  always_comb begin
    for (int unsigned i = 0; i < Depth; i++) begin
      logic other_apply;
      logic other_write;
      other_apply = (ain_valid_d && !(sel_entry && fw_grant[i]) && !(rd_valid_o && plan_sel_q[i])) ||
          (plan_valid_q && !plan_sel_q[i]);
      other_write = (wr_granted_o && wplan_idx_q != IdxWidth'(i)) ||
          (plan_valid_q && plan_bank == bank_q[i]);
      passed[i] = enable_i && oldest[i] && (waiting[i] ? other_apply : other_write);
    end
  end

  assign starve_grant   = pick_oldest(starving, older_q);
  assign starve_o.valid = |starving;
  assign starve_o.bank  = bank_q[encode(starve_grant)];

  // Mark the banks free for a write: no walk reads them and the next lookup is not expected there
  logic [NumBanks-1:0] write_free_banks;

  assign write_free_banks = ~(walk_banks_i | next_banks_i);

  // Choose the next cycle's write, oldest first within each preference: the bank taken in the
  // next cycle, then a bank that no walk uses now and the next lookup is not expected in, then
  // any bank. A write of the usefulness flops alone needs no bank. The row in the apply stage is
  // chosen before its result is known, to keep the update function off this path, and a clean
  // result cancels it.
  logic [   Depth-1:0] wplan_cand;
  logic [   Depth-1:0] wplan_next_stolen;
  logic [   Depth-1:0] wplan_free;
  logic [   Depth-1:0] wplan_grant_stolen;
  logic [   Depth-1:0] wplan_grant_free;
  logic [   Depth-1:0] wplan_grant_any;
  logic                wplan_valid_d;
  logic [IdxWidth-1:0] wplan_idx_d;

  always_comb begin
    for (int unsigned i = 0; i < Depth; i++) begin
      logic applying;
      logic banked;
      applying = ain_valid_q && ain_idx_q == IdxWidth'(i) && !succ_q[i];
      banked = applying || (|(dirty_q[i] & BankedParts));
      wplan_cand[i] = enable_i && (wr_held[i] || applying) && !ins_link[i] &&
          !(wr_granted_o && wplan_idx_q == IdxWidth'(i) && !wr_kill);
      wplan_next_stolen[i] = banked && steal_next_i.valid && steal_next_i.bank == bank_q[i];
      wplan_free[i] = !banked || write_free_banks[bank_q[i]];
    end
  end

  assign wplan_grant_stolen = pick_oldest(wplan_cand & wplan_next_stolen, older_q);
  assign wplan_grant_free = pick_oldest(wplan_cand & wplan_free, older_q);
  assign wplan_grant_any = pick_oldest(wplan_cand, older_q);

  // Choose the preference from the candidate sets, so the oldest-first searches run beside the
  // choice. The age order over the entries is total, so the search finds an operation in every
  // set that holds one.
  always_comb begin
    wplan_valid_d = 1'b1;
    if (|(wplan_cand & hurry_write)) wplan_idx_d = encode(hurry_write);
    else if (|(wplan_cand & wplan_next_stolen)) wplan_idx_d = encode(wplan_grant_stolen);
    else if (|(wplan_cand & wplan_free)) wplan_idx_d = encode(wplan_grant_free);
    else begin
      wplan_idx_d   = encode(wplan_grant_any);
      wplan_valid_d = |wplan_cand;
    end
  end

  // Mark the banks of the held writes
  logic [NumBanks-1:0] write_banks;

  always_comb begin
    write_banks = '0;
    for (int unsigned i = 0; i < Depth; i++) begin
      if (wr_held[i]) write_banks[bank_q[i]] = 1'b1;
    end
  end

  // A read also keeps out of the banks of held writes
  logic [NumBanks-1:0] read_free_banks;

  assign read_free_banks = write_free_banks & ~write_banks;

  // Under load an operation that carries a row takes it instead of its read, because each read
  // also costs a write in another bank of the same cycle. It is decided from registers alone, so
  // an operation whose read was chosen for this cycle waits even when the lookup cancels that
  // read, and a new operation gives up in the cycle after it enters.
  logic [Depth-1:0] give_up;
  logic             loaded;

  always_comb begin
    int unsigned occupancy;
    occupancy = 0;
    for (int unsigned i = 0; i < Depth; i++) occupancy += int'(valid_q[i]);
    loaded = GiveUpLevel != 0 && occupancy >= GiveUpLevel;
  end

  always_comb begin
    for (int unsigned i = 0; i < Depth; i++) begin
      give_up[i] = loaded && enable_i && waiting[i] && carried_q[i] &&
          !(plan_valid_q && plan_sel_q[i]);
    end
  end

  // Choose the next cycle's read in the same way, but away from the banks of held writes, which
  // lose to the read when both are chosen in one bank. No read is chosen while a forward is held
  // back, so the forward goes next.
  logic [Depth-1:0] plan_cand;
  logic [Depth-1:0] plan_next_stolen;
  logic [Depth-1:0] plan_free;
  logic [Depth-1:0] plan_grant_stolen;
  logic [Depth-1:0] plan_grant_free;
  logic [Depth-1:0] plan_grant_any;
  logic [Depth-1:0] hurry_plan;
  logic             new_cand;
  logic             new_next_stolen;
  logic             new_free;
  logic             plan_valid_d;
  logic             plan_new;
  logic [Depth-1:0] plan_sel_d;

  always_comb begin
    for (int unsigned i = 0; i < Depth; i++) begin
      plan_cand[i] = enable_i && !fw_held && waiting[i] && !(loaded && carried_q[i]) &&
          !(plan_valid_q && plan_sel_q[i] && !rd_kill) &&
          !hurry_write_near[i];
      plan_next_stolen[i] = steal_next_i.valid && steal_next_i.bank == bank_q[i] &&
          !write_banks[bank_q[i]];
      plan_free[i] = read_free_banks[bank_q[i]];
    end
  end

  assign new_cand = ins_fire && enable_i && !fw_held && !ins_chained && !hurry_write_new &&
      !(loaded && ins_known_i);

  // Rate the bank of each row source and choose after, as for the entry compares
  logic main_next_stolen;
  logic main_free;
  logic pair_next_stolen;
  logic pair_free;

  assign main_next_stolen = steal_next_i.valid && steal_next_i.bank == ins_bank_i &&
      !write_banks[ins_bank_i];
  assign main_free = read_free_banks[ins_bank_i];
  assign pair_next_stolen = steal_next_i.valid && steal_next_i.bank == ins_pair_bank_i &&
      !write_banks[ins_pair_bank_i];
  assign pair_free = read_free_banks[ins_pair_bank_i];
  assign new_next_stolen = ins_pair_i ? pair_next_stolen : main_next_stolen;
  assign new_free = ins_pair_i ? pair_free : main_free;

  // Choose the hurried read even while a forward waits, which then goes a cycle later
  logic [Depth-1:0] hurry_grant;

  always_comb begin
    for (int unsigned i = 0; i < Depth; i++) begin
      hurry_plan[i] = hurry_read[i] && !(loaded && carried_q[i]) && !(read_planned[i] && !rd_kill);
    end
  end

  assign hurry_grant = pick_oldest(hurry_plan, older_q);

  assign plan_grant_stolen = pick_oldest(plan_cand & plan_next_stolen, older_q);
  assign plan_grant_free = pick_oldest(plan_cand & plan_free, older_q);
  assign plan_grant_any = pick_oldest(plan_cand, older_q);

  // Choose the preference from the candidate sets, as for the write
  always_comb begin
    plan_valid_d = 1'b1;
    plan_new     = 1'b0;
    plan_sel_d   = '0;
    if (|hurry_plan) begin
      plan_sel_d = hurry_grant;
    end else if (|(plan_cand & plan_next_stolen)) begin
      plan_sel_d = plan_grant_stolen;
    end else if (new_cand && new_next_stolen) begin
      plan_new = 1'b1;
    end else if (|(plan_cand & plan_free)) begin
      plan_sel_d = plan_grant_free;
    end else if (new_cand && new_free) begin
      plan_new = 1'b1;
    end else if (|plan_cand) begin
      plan_sel_d = plan_grant_any;
    end else begin
      plan_new     = new_cand;
      plan_valid_d = new_cand;
    end
    if (plan_new) plan_sel_d = ins_onehot;
  end

  // Compare every value that a wait can take next with the limit from the registers, so the
  // next-state logic below only picks the result
  logic [Depth-1:0] limit_now;
  logic [Depth-1:0] limit_count;
  logic             limit_zero;
  logic             entry_limit;
  logic             new_limit;

  always_comb begin
    for (int unsigned i = 0; i < Depth; i++) begin
      limit_now[i]   = wait_q[i] >= starve_limit_i;
      limit_count[i] = (WaitWidth + 1)'(wait_q[i]) + 1'b1 >= (WaitWidth + 1)'(starve_limit_i);
    end
  end

  assign limit_zero  = starve_limit_i == '0;
  assign entry_limit = limit_now[entry_pred];
  assign new_limit   = |(ins_tail & limit_now);

  // Next state of every entry
  always_comb begin
    valid_d   = valid_q;
    carried_d = carried_q;
    chained_d = chained_q;
    succ_d    = succ_q;
    older_d   = older_q;
    for (int unsigned i = 0; i < Depth; i++) begin
      state_d[i] = state_q[i];
      bank_d[i]  = bank_q[i];
      addr_d[i]  = addr_q[i];
      op_d[i]    = op_q[i];
      data_d[i]  = data_q[i];
      dirty_d[i] = dirty_q[i];
      pred_d[i]  = pred_q[i];
      wait_d[i]  = wait_q[i];
      at_limit_d[i] = limit_now[i];

      // Count starvation
      if ((blocked[i] || passed[i]) && wait_q[i] != '1) begin
        wait_d[i] = wait_q[i] + WaitWidth'(1);
        at_limit_d[i] = limit_count[i];
      end

      // Take the applied row
      if (ain_valid_q && ain_idx_q == IdxWidth'(i)) begin
        state_d[i] = EntryHeld;
        data_d[i]  = apply_row_i;
        dirty_d[i] = result_dirty;
      end

      // Hold the carried row in place of the read
      if (give_up[i]) begin
        state_d[i]          = EntryHeld;
        dirty_d[i]          = '0;
        dirty_d[i][PartRam] = 1'b1;
      end

      // Start the forward, or the read chosen in the cycle before
      if (sel_entry && fw_grant[i]) begin
        state_d[i]    = EntryInput;
        chained_d[i]  = 1'b0;
        wait_d[i]     = entry_wait;
        at_limit_d[i] = entry_limit;
      end
      if (rd_valid_o && plan_sel_q[i]) begin
        state_d[i]    = EntryInput;
        wait_d[i]     = '0;
        at_limit_d[i] = limit_zero;
      end

      // Leave after the write, the forward or a clean apply
      if ((wr_valid_o && wplan_idx_q == IdxWidth'(i)) || superseded[i] ||
          (apply_free && ain_idx_q == IdxWidth'(i))) begin
        valid_d[i] = 1'b0;
        succ_d[i]  = 1'b0;
      end

      // Link the new operation behind its row's tail
      if (ins_fire && ins_tail[i]) succ_d[i] = 1'b1;
    end

    // Insert the new operation, with the row it carries in the data it has not read yet
    if (ins_fire) begin
      valid_d[ins_idx]    = 1'b1;
      state_d[ins_idx]    = sel_new ? EntryInput : EntryWait;
      bank_d[ins_idx]     = ins_bank;
      addr_d[ins_idx]     = ins_row;
      op_d[ins_idx]       = ins_op_i;
      data_d[ins_idx]     = ins_data_i;
      carried_d[ins_idx]  = ins_known_i;
      dirty_d[ins_idx]    = '0;
      chained_d[ins_idx]  = ins_chained && !sel_new;
      pred_d[ins_idx]     = ins_pred;
      succ_d[ins_idx]     = 1'b0;
      wait_d[ins_idx]     = sel_new ? new_wait : '0;
      at_limit_d[ins_idx] = sel_new ? new_limit : limit_zero;
      for (int unsigned j = 0; j < Depth; j++) begin
        older_d[j][ins_idx] = IdxWidth'(j) != ins_idx;
        older_d[ins_idx][j] = 1'b0;
      end
    end
  end

  // Next apply input
  always_comb begin
    ain_valid_d = sel_fw || rd_valid_o;
    ain_idx_d   = sel_fw ? sel_idx : plan_idx;
    ain_ram_d   = !sel_fw;
    ain_data_d  = ain_data_q;
    ain_dirty_d = '0;
    if (sel_fw) begin
      ain_data_d  = fw_data;
      ain_dirty_d = fw_dirty;
    end
  end

  // Control state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q       <= '0;
      carried_q     <= '0;
      chained_q     <= '0;
      succ_q        <= '0;
      older_q       <= '0;
      ain_valid_q   <= 1'b0;
      ain_idx_q     <= '0;
      ain_ram_q     <= 1'b0;
      ain_dirty_q   <= '0;
      plan_valid_q  <= 1'b0;
      plan_sel_q    <= '0;
      wplan_valid_q <= 1'b0;
      wplan_idx_q   <= '0;
      at_limit_q    <= '0;
      for (int unsigned i = 0; i < Depth; i++) begin
        state_q[i] <= EntryWait;
        dirty_q[i] <= '0;
        pred_q[i]  <= '0;
        wait_q[i]  <= '0;
      end
    end else begin
      valid_q       <= valid_d;
      carried_q     <= carried_d;
      chained_q     <= chained_d;
      succ_q        <= succ_d;
      older_q       <= older_d;
      ain_valid_q   <= ain_valid_d;
      ain_idx_q     <= ain_idx_d;
      ain_ram_q     <= ain_ram_d;
      ain_dirty_q   <= ain_dirty_d;
      plan_valid_q  <= plan_valid_d;
      plan_sel_q    <= plan_sel_d;
      wplan_valid_q <= wplan_valid_d;
      wplan_idx_q   <= wplan_idx_d;
      at_limit_q    <= at_limit_d;
      for (int unsigned i = 0; i < Depth; i++) begin
        state_q[i] <= state_d[i];
        dirty_q[i] <= dirty_d[i];
        pred_q[i]  <= pred_d[i];
        wait_q[i]  <= wait_d[i];
      end
    end
  end

  // Addresses, operations and rows
  always_ff @(posedge clk_i) begin
    ain_data_q <= ain_data_d;
    for (int unsigned i = 0; i < Depth; i++) begin
      bank_q[i] <= bank_d[i];
      addr_q[i] <= addr_d[i];
      op_q[i]   <= op_d[i];
      data_q[i] <= data_d[i];
    end
  end

  assign empty_o = ~|valid_q;
  assign full_o  = &valid_q;

  // Count free entries up to two
  always_comb begin
    logic [1:0] free_count;
    free_count = '0;
    for (int unsigned i = 0; i < Depth; i++) begin
      if (!valid_q[i] && free_count != 2'd2) free_count = free_count + 2'd1;
    end
    room_o = free_count == 2'd2;
  end

  always_comb begin
    probe_hit_o = 1'b0;
    for (int unsigned i = 0; i < Depth; i++) begin
      if (valid_q[i] && bank_q[i] == probe_bank_i && addr_q[i] == probe_row_i) probe_hit_o = 1'b1;
    end
  end

  // Checks
  `MBP_ASSERT_INIT(QueueDepthPow2, Depth == (1 << IdxWidth))
`ifndef SYNTHESIS
  logic [Depth-1:0] limit_check;

  always_comb begin
    for (int unsigned i = 0; i < Depth; i++) limit_check[i] = wait_d[i] >= starve_limit_i;
  end

  `MBP_ASSERT(QueueLimitAhead, at_limit_d == limit_check, clk_i, rst_ni)
`endif
  `MBP_ASSERT(QueueOneForward, $onehot0(fw_grant), clk_i, rst_ni)
  `MBP_ASSERT(QueueOneOldest, $onehot0(oldest), clk_i, rst_ni)
  `MBP_ASSERT(QueueOneRead, $onehot0(plan_sel_d) && (plan_valid_d == (|plan_sel_d)), clk_i, rst_ni)
  `MBP_ASSERT_NEVER(
      QueueReadPlan,
      plan_valid_q && !(valid_q[plan_idx] && state_q[plan_idx] == EntryWait && !chained_q[plan_idx]),
      clk_i, rst_ni)
  `MBP_ASSERT_NEVER(QueueForwardWithRead, sel_fw && plan_valid_q, clk_i, rst_ni)
  `MBP_ASSERT_NEVER(QueueReadWriteSameBank, rd_valid_o && wr_valid_o && rd_bank_o == wr_bank_o,
                    clk_i, rst_ni)
  `MBP_ASSERT_NEVER(
      QueueReadLookupBank,
      rd_valid_o && lookup_valid_i && rd_bank_o == lookup_bank_i && rd_row_o != lookup_row_i && !(steal_i.valid && steal_i.bank == rd_bank_o),
      clk_i, rst_ni)
  `MBP_ASSERT_NEVER(
      QueueWriteLookupBank,
      wr_valid_o && (|(wr_parts_o & BankedParts)) && lookup_valid_i && wr_bank_o == lookup_bank_i && !(steal_i.valid && steal_i.bank == wr_bank_o),
      clk_i, rst_ni)
  `MBP_ASSERT_NEVER(QueueReadWalkBank, rd_valid_o && walk_banks_i[rd_bank_o], clk_i, rst_ni)
  `MBP_ASSERT_NEVER(QueueWriteWalkBank,
                    wr_valid_o && (|(wr_parts_o & BankedParts)) && walk_banks_i[wr_bank_o], clk_i,
                    rst_ni)
  `MBP_ASSERT_NEVER(QueueDropNotFull, ins_drop_o && !(&valid_q), clk_i, rst_ni)
  `MBP_ASSERT_NEVER(QueueGiveUpUnloaded, (|give_up) && !loaded, clk_i, rst_ni)
  `MBP_ASSERT_NEVER(QueueGiveUpPlanned, (|(give_up & plan_sel_d)) && plan_valid_d, clk_i, rst_ni)
  `MBP_ASSERT_NEVER(QueueInsertOverValid, ins_fire && valid_q[ins_idx], clk_i, rst_ni)
  `MBP_ASSERT_NEVER(QueueApplyState,
                    ain_valid_q && !(valid_q[ain_idx_q] && state_q[ain_idx_q] == EntryInput),
                    clk_i, rst_ni)
  `MBP_ASSERT_NEVER(QueueAccessWhileDisabled, !enable_i && (rd_valid_o || wr_valid_o), clk_i,
                    rst_ni)
  `MBP_ASSERT_KNOWN(QueueKnownOutputs, {rd_valid_o, wr_valid_o, ins_drop_o, empty_o, starve_o.valid
                    }, clk_i, rst_ni)

  for (genvar i = 0; i < Depth; i++) begin : g_entry_checks
    // A carried row given up for the read waits only for its write
    `MBP_ASSERT(QueueGiveUpHeld,
                give_up[i] |=> state_q[i] == EntryHeld && dirty_q[i] == NumParts'(1 << PartRam),
                clk_i, rst_ni)
    // Every entry is applied exactly once and leaves only after that
    `MBP_ASSERT_NEVER(QueueFreeBeforeApply, valid_q[i] && !valid_d[i] && state_q[i] == EntryWait,
                      clk_i, rst_ni)
    `MBP_ASSERT_NEVER(QueueHeldIdle,
                      valid_q[i] && state_q[i] == EntryHeld && dirty_q[i] == '0 && !succ_q[i],
                      clk_i, rst_ni)
    `MBP_ASSERT_NEVER(QueueBrokenChain,
                      valid_q[i] && state_q[i] == EntryWait && chained_q[i] &&
                      !(valid_q[pred_q[i]] && succ_q[pred_q[i]] &&
                        bank_q[pred_q[i]] == bank_q[i] && addr_q[pred_q[i]] == addr_q[i]),
                      clk_i, rst_ni)
    for (genvar j = i + 1; j < Depth; j++) begin : g_pair
      `MBP_ASSERT_NEVER(QueueTwoTails,
                        valid_q[i] && valid_q[j] && !succ_q[i] && !succ_q[j] &&
                        bank_q[i] == bank_q[j] && addr_q[i] == addr_q[j],
                        clk_i, rst_ni)
    end
  end

endmodule
