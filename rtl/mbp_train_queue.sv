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
    output logic                     ins_drop_o,
    output logic                     full_o,
    output logic                     room_o,       // two or more entries free
    output logic                     empty_o,

    // Whether any operation holds a row
    input  bank_t                    probe_bank_i,
    input  logic  [RowAddrWidth-1:0] probe_row_i,
    output logic                     probe_hit_o,

    // Lookup of this cycle and the bank taken from it
    input  logic                           lookup_valid_i,
    input  bank_t                          lookup_bank_i,
    input  logic        [RowAddrWidth-1:0] lookup_row_i,
    input  bank_steal_t                    steal_i,
    input  logic        [    NumBanks-1:0] walk_banks_i,    // read by a VPC walk, never stolen
    input  logic        [             7:0] starve_limit_i,
    output bank_steal_t                    starve_o,

    // RAM read, data the cycle after
    output logic                     rd_valid_o,
    output logic                     rd_try_o,    // a read was chosen, even if a walk holds it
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

  // The new operation links behind the tail of its row, which then skips its write
  logic [Depth-1:0] ins_link;

  always_comb begin
    for (int unsigned i = 0; i < Depth; i++) begin
      ins_link[i] = ins_valid_i && !(&valid_q) && valid_q[i] && !succ_q[i] &&
          bank_q[i] == ins_bank_i && addr_q[i] == ins_row_i;
    end
  end

  // Lookup cases, one per bank the lookup can use and one without a lookup
  localparam int unsigned NumCases = NumBanks + 1;
  localparam int unsigned NoLookup = NumBanks;

  logic [NumCases-1:0] lookup_case;

  always_comb begin
    for (int unsigned c = 0; c < NumBanks; c++) begin
      lookup_case[c] = lookup_valid_i && lookup_bank_i == bank_t'(c);
    end
    lookup_case[NoLookup] = !lookup_valid_i;
  end

  // Rank writes and reads for every case from registered state, so the late lookup only
  // selects among them. A read in the lookup's bank still needs the lookup's own row, which
  // enters last through row_hit.
  logic  [   Depth-1:0]                   wr_ready;
  logic  [   Depth-1:0]                   waiting;
  logic  [NumCases-1:0][       Depth-1:0] case_wr_grant;
  logic  [NumCases-1:0][       Depth-1:0] case_rd_open;
  logic  [NumCases-1:0][       Depth-1:0] case_rd_share;
  logic  [NumCases-1:0][       Depth-1:0] case_share_first;
  logic  [NumCases-1:0]                   case_open_any;
  bank_t [NumCases-1:0]                   case_open_bank;
  logic  [NumCases-1:0]                   case_open_walk;
  logic  [NumCases-1:0][RowAddrWidth-1:0] case_open_row;
  logic  [NumCases-1:0]                   case_ins_open;
  logic  [NumCases-1:0]                   case_ins_share;

  always_comb begin
    for (int unsigned i = 0; i < Depth; i++) begin
      wr_ready[i] = enable_i && valid_q[i] && state_q[i] == EntryHeld && !succ_q[i] &&
          !ins_link[i] && (|dirty_q[i]);
      waiting[i] = valid_q[i] && state_q[i] == EntryWait && !chained_q[i];
    end
  end

  for (genvar c = 0; c < NumCases; c++) begin : g_case
    logic  [NumBanks-1:0] bank_open;
    logic  [   Depth-1:0] wr_cand;
    logic                 wr_any;
    bank_t                wr_bank;
    logic  [NumBanks-1:0] read_bank_ok;
    logic                 share_ok;
    logic  [   Depth-1:0] open_grant;
    logic  [IdxWidth-1:0] open_idx;

    // Open the banks the lookup leaves free or that were stolen from it
    always_comb begin
      for (int unsigned b = 0; b < NumBanks; b++) begin
        bank_open[b] = c == NoLookup || c != b || (steal_i.valid && steal_i.bank == bank_t'(b));
      end
    end

    // Take the oldest write
    always_comb begin
      for (int unsigned i = 0; i < Depth; i++) begin
        wr_cand[i] = wr_ready[i] && (((dirty_q[i] & BankedParts) == '0) || bank_open[bank_q[i]]);
      end
    end

    assign case_wr_grant[c] = pick_oldest(wr_cand, older_q);
    assign wr_any           = |wr_cand;
    assign wr_bank          = bank_q[encode(case_wr_grant[c])];

    // Read in open banks the write leaves alone, or share the lookup's row
    always_comb begin
      for (int unsigned b = 0; b < NumBanks; b++) begin
        read_bank_ok[b] = enable_i && bank_open[b] && !(wr_any && wr_bank == bank_t'(b));
      end
    end

    assign share_ok = enable_i && c != NoLookup && !(wr_any && wr_bank == bank_t'(c));

    always_comb begin
      for (int unsigned i = 0; i < Depth; i++) begin
        case_rd_open[c][i]  = waiting[i] && read_bank_ok[bank_q[i]];
        case_rd_share[c][i] = waiting[i] && share_ok && bank_q[i] == bank_t'(c);
      end
    end

    assign case_ins_open[c]  = read_bank_ok[ins_bank_i];
    assign case_ins_share[c] = share_ok && ins_bank_i == bank_t'(c);

    // Find the oldest open read, and the shared reads that would beat it
    assign open_grant        = pick_oldest(case_rd_open[c], older_q);
    assign open_idx          = encode(open_grant);
    assign case_open_any[c]  = |case_rd_open[c];
    assign case_open_bank[c] = case_open_any[c] ? bank_q[open_idx] : ins_bank_i;
    assign case_open_row[c]  = case_open_any[c] ? addr_q[open_idx] : ins_row_i;
    assign case_open_walk[c] = walk_banks_i[case_open_bank[c]];

    always_comb begin
      for (int unsigned i = 0; i < Depth; i++) begin
        logic beaten;
        beaten = 1'b0;
        for (int unsigned j = 0; j < Depth; j++) begin
          if (j != i && case_rd_open[c][j] && older_q[j][i]) beaten = 1'b1;
        end
        case_share_first[c][i] = case_rd_share[c][i] && !beaten;
      end
    end
  end

  // Select the lookup's case
  logic  [       Depth-1:0] wr_grant;
  logic  [       Depth-1:0] rd_open;
  logic  [       Depth-1:0] rd_share;
  logic  [       Depth-1:0] share_first;
  logic                     open_any;
  bank_t                    open_bank;
  logic                     open_walk;
  logic  [RowAddrWidth-1:0] open_row;
  logic                     ins_open;
  logic                     ins_share;

  always_comb begin
    wr_grant    = '0;
    rd_open     = '0;
    rd_share    = '0;
    share_first = '0;
    open_any    = 1'b0;
    open_bank   = '0;
    open_walk   = 1'b0;
    open_row    = '0;
    ins_open    = 1'b0;
    ins_share   = 1'b0;
    for (int unsigned c = 0; c < NumCases; c++) begin
      wr_grant |= case_wr_grant[c] & {Depth{lookup_case[c]}};
      rd_open |= case_rd_open[c] & {Depth{lookup_case[c]}};
      rd_share |= case_rd_share[c] & {Depth{lookup_case[c]}};
      share_first |= case_share_first[c] & {Depth{lookup_case[c]}};
      open_any |= case_open_any[c] && lookup_case[c];
      open_bank |= case_open_bank[c] & {BankWidth{lookup_case[c]}};
      open_walk |= case_open_walk[c] && lookup_case[c];
      open_row |= case_open_row[c] & {RowAddrWidth{lookup_case[c]}};
      ins_open |= case_ins_open[c] && lookup_case[c];
      ins_share |= case_ins_share[c] && lookup_case[c];
    end
  end

  // Drive the write from the granted entry
  logic [$bits(row_t)-1:0] wr_bits;

  always_comb begin
    wr_bank_o  = '0;
    wr_row_o   = '0;
    wr_parts_o = '0;
    wr_bits    = '0;
    for (int unsigned i = 0; i < Depth; i++) begin
      wr_bank_o |= bank_q[i] & {BankWidth{wr_grant[i]}};
      wr_row_o |= addr_q[i] & {RowAddrWidth{wr_grant[i]}};
      wr_parts_o |= dirty_q[i] & {NumParts{wr_grant[i]}};
      wr_bits |= data_q[i] & {$bits(row_t) {wr_grant[i]}};
    end
  end

  // Hold a RAM write or a read that lands in a bank a prediction walk reads. The check follows
  // the choice because the walk's banks arrive late, and the held operation tries again.
  logic wr_kill;
  logic rd_kill;
  logic sel_go;

  assign wr_kill    = (|wr_grant) && (|(wr_parts_o & BankedParts)) && walk_banks_i[wr_bank_o];
  assign wr_valid_o   = (|wr_grant) && !wr_kill;
  assign wr_granted_o = |wr_grant;
  assign wr_data_o  = row_t'(wr_bits);

  // Match the lookup's row, the latest input of the read choice
  logic [Depth-1:0] row_hit;
  logic             ins_row_hit;

  always_comb begin
    for (int unsigned i = 0; i < Depth; i++) row_hit[i] = lookup_row_i == addr_q[i];
  end

  assign ins_row_hit = lookup_row_i == ins_row_i;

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
  logic                ins_cand;

  assign full       = &valid_q;
  assign ins_fire   = ins_valid_i && !full;
  assign ins_drop_o = ins_valid_i && full;
  assign free_vec   = ~valid_q;
  assign ins_onehot = free_vec & ~(free_vec - Depth'(1));
  assign ins_idx    = encode(ins_onehot);

  always_comb begin
    for (int unsigned i = 0; i < Depth; i++) begin
      ins_tail[i] = valid_q[i] && !succ_q[i] && bank_q[i] == ins_bank_i && addr_q[i] == ins_row_i;
    end
  end

  assign ins_chained = |ins_tail;
  assign ins_pred = encode(ins_tail);
  assign ins_pred_ready = state_q[ins_pred] == EntryHeld || (ain_valid_q && ain_idx_q == ins_pred);
  assign ins_cand = ins_fire && enable_i &&
      (ins_chained ? ins_pred_ready : (ins_open || (ins_share && ins_row_hit)));

  // Forwards go first and never depend on the lookup, reads take the slot otherwise
  logic [    Depth-1:0] fw_cand;
  logic [    Depth-1:0] rd_cand;
  logic [    Depth-1:0] fw_grant;
  logic [    Depth-1:0] rd_grant;
  logic                 fw_new;
  logic                 rd_new;
  logic                 sel_entry;
  logic                 sel_new;
  logic                 sel_any;
  logic [ IdxWidth-1:0] sel_idx;
  logic                 sel_fw;
  logic [ IdxWidth-1:0] sel_pred;
  logic                 fw_from_apply;
  row_t                 fw_data;
  logic [ NumParts-1:0] fw_dirty;
  logic [WaitWidth-1:0] fw_wait;
  logic [    Depth-1:0] superseded;

  always_comb begin
    for (int unsigned i = 0; i < Depth; i++) begin
      logic pred_ready;
      pred_ready = state_q[pred_q[i]] == EntryHeld || (ain_valid_q && ain_idx_q == pred_q[i]);
      fw_cand[i] = enable_i && valid_q[i] && state_q[i] == EntryWait && chained_q[i] && pred_ready;
      rd_cand[i] = rd_open[i] || (rd_share[i] && row_hit[i]);
    end
  end

  assign fw_grant = pick_oldest(fw_cand, older_q);
  assign rd_grant = pick_oldest(rd_cand, older_q);
  assign fw_new = ins_fire && enable_i && ins_chained && ins_pred_ready;
  assign rd_new = ins_cand && !ins_chained;
  assign sel_fw = (|fw_cand) || fw_new;
  assign sel_entry = (|fw_cand) || (!fw_new && (|rd_cand));
  assign sel_new = !sel_entry && (fw_new || rd_new);
  assign sel_any = sel_entry || sel_new;
  assign sel_idx = (|fw_cand) ? encode(
      fw_grant
  ) : (fw_new ? ins_idx : ((|rd_cand) ? encode(
      rd_grant
  ) : ins_idx));
  assign sel_pred = (|fw_cand) ? pred_q[encode(fw_grant)] : ins_pred;

  // Address the read from the case's oldest open read unless a shared read beats it. Every
  // shared read that matches is on the lookup's row, so the row hit only switches to it.
  logic share_hit;

  assign share_hit = |(share_first & row_hit);
  assign rd_try_o   = !sel_fw && ((|rd_cand) || rd_new);
  assign rd_kill    = rd_try_o && (share_hit ? walk_banks_i[lookup_bank_i] : open_walk);
  assign rd_valid_o = rd_try_o && !rd_kill;
  assign sel_go = !rd_kill;
  assign rd_bank_o = share_hit ? lookup_bank_i : open_bank;
  assign rd_row_o = share_hit ? lookup_row_i : open_row;

  // Forward the predecessor's row, straight from the apply stage when it is applied now
  assign fw_from_apply = ain_valid_q && ain_idx_q == sel_pred;
  assign fw_data = fw_from_apply ? apply_row_i : data_q[sel_pred];
  assign fw_dirty = fw_from_apply ? result_dirty : dirty_q[sel_pred];
  assign fw_wait = wait_q[sel_pred];

  always_comb begin
    for (int unsigned i = 0; i < Depth; i++) begin
      superseded[i] = sel_fw && sel_pred == IdxWidth'(i);
    end
  end

  // Release a clean result that nobody follows
  logic apply_free;
  logic apply_gets_succ;

  assign apply_gets_succ = ins_fire && ins_chained && ins_pred == ain_idx_q;
  assign apply_free = ain_valid_q && result_dirty == '0 && !succ_q[ain_idx_q] && !apply_gets_succ;

  // Count cycles an entry loses its bank to the lookup
  logic [Depth-1:0] needs_bank;
  logic [Depth-1:0] blocked;
  logic [Depth-1:0] starving;
  logic [Depth-1:0] starve_grant;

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
      starving[i] = needs_bank[i] && enable_i && wait_q[i] >= starve_limit_i && !stolen;
    end
  end

  assign starve_grant   = pick_oldest(starving, older_q);
  assign starve_o.valid = |starving;
  assign starve_o.bank  = bank_q[encode(starve_grant)];

  // Next state of every entry
  always_comb begin
    valid_d   = valid_q;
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

      // Count starvation
      if (blocked[i] && wait_q[i] != '1) wait_d[i] = wait_q[i] + WaitWidth'(1);

      // Take the applied row
      if (ain_valid_q && ain_idx_q == IdxWidth'(i)) begin
        state_d[i] = EntryHeld;
        data_d[i]  = apply_row_i;
        dirty_d[i] = result_dirty;
      end

      // Start the read or the forward
      if (sel_entry && sel_go && sel_idx == IdxWidth'(i)) begin
        state_d[i]   = EntryInput;
        chained_d[i] = 1'b0;
        wait_d[i]    = sel_fw ? fw_wait : '0;
      end

      // Leave after the write, the forward or a clean apply
      if ((wr_grant[i] && !wr_kill) || superseded[i] ||
          (apply_free && ain_idx_q == IdxWidth'(i))) begin
        valid_d[i] = 1'b0;
        succ_d[i]  = 1'b0;
      end

      // Link the new operation behind its row's tail
      if (ins_fire && ins_chained && ins_pred == IdxWidth'(i)) succ_d[i] = 1'b1;
    end

    // Insert the new operation
    if (ins_fire) begin
      valid_d[ins_idx]   = 1'b1;
      state_d[ins_idx]   = (sel_new && sel_go) ? EntryInput : EntryWait;
      bank_d[ins_idx]    = ins_bank_i;
      addr_d[ins_idx]    = ins_row_i;
      op_d[ins_idx]      = ins_op_i;
      dirty_d[ins_idx]   = '0;
      chained_d[ins_idx] = ins_chained && !(sel_new && sel_go);
      pred_d[ins_idx]    = ins_pred;
      succ_d[ins_idx]    = 1'b0;
      wait_d[ins_idx]    = (sel_new && sel_fw) ? fw_wait : '0;
      for (int unsigned j = 0; j < Depth; j++) begin
        older_d[j][ins_idx] = IdxWidth'(j) != ins_idx;
        older_d[ins_idx][j] = 1'b0;
      end
    end
  end

  // Next apply input
  always_comb begin
    ain_valid_d = sel_any && sel_go;
    ain_idx_d   = sel_idx;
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
      valid_q     <= '0;
      chained_q   <= '0;
      succ_q      <= '0;
      older_q     <= '0;
      ain_valid_q <= 1'b0;
      ain_idx_q   <= '0;
      ain_ram_q   <= 1'b0;
      ain_dirty_q <= '0;
      for (int unsigned i = 0; i < Depth; i++) begin
        state_q[i] <= EntryWait;
        dirty_q[i] <= '0;
        pred_q[i]  <= '0;
        wait_q[i]  <= '0;
      end
    end else begin
      valid_q     <= valid_d;
      chained_q   <= chained_d;
      succ_q      <= succ_d;
      older_q     <= older_d;
      ain_valid_q <= ain_valid_d;
      ain_idx_q   <= ain_idx_d;
      ain_ram_q   <= ain_ram_d;
      ain_dirty_q <= ain_dirty_d;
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
  `MBP_ASSERT(QueueOneWrite, $onehot0(wr_grant), clk_i, rst_ni)
  `MBP_ASSERT(QueueOneRead, $onehot0(rd_grant) && $onehot0(fw_grant), clk_i, rst_ni)
  `MBP_ASSERT_NEVER(
      QueueReadAddress,
      rd_valid_o && sel_entry && (rd_bank_o != bank_q[sel_idx] || rd_row_o != addr_q[sel_idx]),
      clk_i, rst_ni)
  `MBP_ASSERT_NEVER(QueueReadNewAddress,
                    rd_valid_o && sel_new && (rd_bank_o != ins_bank_i || rd_row_o != ins_row_i),
                    clk_i, rst_ni)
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
  `MBP_ASSERT_NEVER(QueueInsertOverValid, ins_fire && valid_q[ins_idx], clk_i, rst_ni)
  `MBP_ASSERT_NEVER(QueueApplyState,
                    ain_valid_q && !(valid_q[ain_idx_q] && state_q[ain_idx_q] == EntryInput),
                    clk_i, rst_ni)
  `MBP_ASSERT_NEVER(QueueAccessWhileDisabled, !enable_i && (rd_valid_o || wr_valid_o), clk_i,
                    rst_ni)
  `MBP_ASSERT_KNOWN(QueueKnownOutputs, {rd_valid_o, wr_valid_o, ins_drop_o, empty_o, starve_o.valid
                    }, clk_i, rst_ni)

  for (genvar i = 0; i < Depth; i++) begin : g_entry_checks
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
