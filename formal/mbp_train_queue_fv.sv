// Training queue proof harness

module mbp_train_queue_fv
  import mbp_pkg::*;
  import mbp_train_pkg::*;
#(
    parameter int unsigned Depth = TrainQueueDepth,
    parameter int unsigned RowAddrWidth = 2,
    parameter bit Fair = 1'b0,
    parameter bit Quiet = 1'b0,
    parameter int unsigned StarveLimit = 256,
    parameter int unsigned GiveUpLevel = 4,
    parameter bit Kept = 1'b0,
    parameter int unsigned ApplyBound = 8,
    parameter int unsigned WriteBound = 8
) (
    input logic clk_i,

    input logic                     enable_i,
    input logic                     ins_valid_i,
    input bank_t                    ins_bank_i,
    input logic  [RowAddrWidth-1:0] ins_row_i,
    input logic                     ins_mark_i,
    input logic                     ins_part_i,
    input logic                     ins_known_i,
    input logic  [    NumParts-1:0] ins_any_row_i,

    input bank_t                    probe_bank_i,
    input logic  [RowAddrWidth-1:0] probe_row_i,

    input logic                           lookup_valid_i,
    input bank_t                          lookup_bank_i,
    input logic        [RowAddrWidth-1:0] lookup_row_i,
    input logic        [    NumBanks-1:0] next_banks_i,
    input bank_steal_t                    steal_next_i,
    input logic        [    NumBanks-1:0] walk_banks_i,
    input logic        [             7:0] starve_limit_i,

    input logic [NumParts-1:0] rd_data_i,
    input logic [NumParts-1:0] changed_i
);

  localparam int unsigned AgeWidth = 8;
  localparam int unsigned IdxWidth = $clog2(Depth);

  // The row holds one marker bit per part, and above them one bit per part
  // that shows the watched change once its write has reached the RAM. Only
  // the watched operation sets its marker, and every other operation leaves
  // the row as it found it. A carried row is the row as it stands with the
  // operation's change, so after the watched write it holds the landed bit.
  // An operation without a carried row drives any row, which the queue must
  // never use.
  typedef struct packed {
    logic mark;
    logic part;
  } fv_op_t;

  typedef logic [2*NumParts-1:0] fv_row_t;

  function automatic logic [NumParts-1:0] marks(input fv_row_t row);
    return row[NumParts-1:0];
  endfunction

  typedef enum logic [2:0] {
    WatchIdle,
    WatchQueued,
    WatchApplied,
    WatchDone,
    WatchDropped
  } watch_e;

  // Reset in the first cycle only
  logic init_q = 1'b1;
  logic rst_ni;

  always_ff @(posedge clk_i) init_q <= 1'b0;
  assign rst_ni = !init_q;

  // Announce each bank steal a cycle ahead, as the arbiter does
  bank_steal_t steal_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) steal_q <= '0;
    else steal_q <= steal_next_i;
  end

  // Queue under proof
  fv_op_t                         ins_op;
  fv_row_t                        ins_data;
  logic                           ins_drop;
  logic                           full;
  logic                           room;
  logic                           empty;
  logic                           probe_hit;
  bank_steal_t                    starve;
  logic                           rd_valid;
  logic                           rd_try;
  bank_t                          rd_bank;
  logic        [RowAddrWidth-1:0] rd_row;
  logic                           wr_valid;
  bank_t                          wr_bank;
  logic        [RowAddrWidth-1:0] wr_row;
  fv_row_t                        wr_data;
  logic        [    NumParts-1:0] wr_parts;
  logic                           wr_granted;
  logic                           apply_valid;
  fv_op_t                         apply_op;
  fv_row_t                        apply_row_in;
  fv_row_t                        apply_row_out;
  logic        [    NumParts-1:0] apply_changed;

  assign ins_op = '{mark: ins_mark_i, part: ins_part_i};
  logic    landed_q;
  logic    rd_landed_q;
  fv_row_t landed_row;
  fv_row_t rd_data;

  mbp_train_queue #(
      .op_t        (fv_op_t),
      .row_t       (fv_row_t),
      .RowAddrWidth(RowAddrWidth),
      .BankedParts (NumParts'(1 << PartRam)),
      .Depth       (Depth),
      .GiveUpLevel (GiveUpLevel)
  ) u_queue (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .enable_i       (enable_i),
      .ins_valid_i    (ins_valid_i),
      .ins_bank_i     (ins_bank_i),
      .ins_row_i      (ins_row_i),
      .ins_op_i       (ins_op),
      .ins_known_i    (ins_known_i),
      .ins_data_i     (ins_data),
      .ins_drop_o     (ins_drop),
      .full_o         (full),
      .room_o         (room),
      .empty_o        (empty),
      .probe_bank_i   (probe_bank_i),
      .probe_row_i    (probe_row_i),
      .probe_hit_o    (probe_hit),
      .lookup_valid_i (lookup_valid_i),
      .lookup_bank_i  (lookup_bank_i),
      .lookup_row_i   (lookup_row_i),
      .next_banks_i   (next_banks_i),
      .steal_i        (steal_q),
      .steal_next_i   (steal_next_i),
      .walk_banks_i   (walk_banks_i),
      .starve_limit_i (starve_limit_i),
      .starve_o       (starve),
      .rd_valid_o     (rd_valid),
      .rd_try_o       (rd_try),
      .rd_bank_o      (rd_bank),
      .rd_row_o       (rd_row),
      .rd_data_i      (rd_data),
      .wr_valid_o     (wr_valid),
      .wr_bank_o      (wr_bank),
      .wr_row_o       (wr_row),
      .wr_data_o      (wr_data),
      .wr_parts_o     (wr_parts),
      .wr_granted_o   (wr_granted),
      .apply_valid_o  (apply_valid),
      .apply_op_o     (apply_op),
      .apply_row_o    (apply_row_in),
      .apply_row_i    (apply_row_out),
      .apply_changed_i(apply_changed)
  );

  // Apply the marker, and report every part whose bits differ as changed.
  // Any other part may be reported as changed too.
  always_comb begin
    apply_row_out = apply_row_in;
    if (apply_op.mark) apply_row_out[apply_op.part] = 1'b1;
    apply_changed = changed_i | marks(apply_row_out ^ apply_row_in);
  end

  // Follow the watched operation
  watch_e                    watch_q;
  bank_t                     watch_bank_q;
  logic   [RowAddrWidth-1:0] watch_row_q;
  logic                      watch_part_q;
  logic                      watch_gave_up_q;
  logic   [    AgeWidth-1:0] age_q;
  logic                      watch_ins;
  logic                      watch_apply;
  logic                      watch_give_up;
  logic   [       Depth-1:0] marked;
  logic                      watch_row_write;
  logic                      marker_write;
  logic                      row_insert;

  assign watch_ins = ins_valid_i && ins_mark_i;
  assign watch_apply = apply_valid && apply_op.mark;
  assign watch_give_up = |(u_queue.give_up & marked);
  assign watch_row_write = wr_valid && wr_bank == watch_bank_q && wr_row == watch_row_q;
  assign marker_write = wr_valid && (|(wr_parts & marks(wr_data)));
  assign row_insert = ins_valid_i && ins_bank_i == watch_bank_q && ins_row_i == watch_row_q;

  // Give a carried row of the watched row the change once it has landed, and
  // return the change with every later RAM read of that row
  assign landed_row = fv_row_t'(1) << (NumParts + 32'(watch_part_q));
  assign ins_data = ins_known_i ? (fv_row_t'(ins_mark_i) << ins_part_i) |
      (landed_q && row_insert ? landed_row : '0) : {ins_any_row_i, ins_any_row_i};
  assign rd_data = {rd_landed_q ? landed_row[2*NumParts-1:NumParts] : NumParts'(0), rd_data_i};

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      landed_q    <= 1'b0;
      rd_landed_q <= 1'b0;
    end else begin
      if (marker_write) landed_q <= 1'b1;
      rd_landed_q <= landed_q && rd_valid && rd_bank == watch_bank_q && rd_row == watch_row_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      watch_q         <= WatchIdle;
      watch_bank_q    <= '0;
      watch_row_q     <= '0;
      watch_part_q    <= 1'b0;
      watch_gave_up_q <= 1'b0;
      age_q           <= '0;
    end else begin
      if (age_q != '1) age_q <= age_q + AgeWidth'(1);
      case (watch_q)
        WatchIdle: begin
          if (watch_ins) begin
            watch_q      <= ins_drop ? WatchDropped : WatchQueued;
            watch_bank_q <= ins_bank_i;
            watch_row_q  <= ins_row_i;
            watch_part_q <= ins_part_i;
            age_q        <= '0;
          end
        end
        // A given-up read holds the carried row, which stands for the apply
        WatchQueued: begin
          if (watch_apply || watch_give_up) begin
            watch_q         <= WatchApplied;
            watch_gave_up_q <= watch_give_up;
            age_q           <= '0;
          end
        end
        WatchApplied: begin
          if (marker_write) watch_q <= WatchDone;
          // Count the write delay from the last operation merged into the row
          if (row_insert) age_q <= '0;
        end
        default: ;
      endcase
    end
  end

  // Mark exactly one operation, and let the RAM never hold a marker. A carried
  // row changes the RAM part alone, as the bimodal row does, because a give-up
  // marks only that part dirty.
  always_comb begin
    if (rst_ni) begin
      OneMarked_M : assume (!(watch_ins && watch_q != WatchIdle));
      RamUnmarked_M : assume (rd_data_i == '0);
      CarriedRam_M : assume (!(ins_valid_i && ins_known_i) || ins_part_i == 1'(PartRam));
    end
  end

  // Let the lookup and the prediction walk leave every bank free
  if (Fair) begin : g_fair
    always_comb begin
      if (rst_ni) begin
        FairEnable_M : assume (enable_i);
        FairLookup_M : assume (!lookup_valid_i && !steal_next_i.valid);
        FairWalk_M : assume (walk_banks_i == '0);
      end
    end
  end

  // Fix TRAIN.STARVE when the bounds depend on it
  if (Fair && StarveLimit < 256) begin : g_limit
    always_comb begin
      if (rst_ni) begin
        FairLimit_M : assume (starve_limit_i == 8'(StarveLimit));
      end
    end
  end

  // Send nothing after the watched operation
  if (Quiet) begin : g_quiet
    always_comb begin
      if (rst_ni) QuietInsert_M : assume (watch_q == WatchIdle || !ins_valid_i);
    end
  end

  // Apply or give up the read exactly once, never after a drop
  ApplyOnce_A :
  assert property (@(posedge clk_i) !rst_ni || !(watch_apply || watch_give_up) ||
      (watch_q == WatchQueued && !(watch_apply && watch_give_up)));

  // Drop only when full
  DropOnlyFull_A :
  assert property (@(posedge clk_i) !rst_ni || !ins_drop || full);

  // Write the change once, to its own row and part
  MarkerWriteOnce_A :
  assert property (@(posedge clk_i) !rst_ni || !marker_write ||
      (watch_q == WatchApplied && watch_row_write && wr_parts[watch_part_q] &&
       wr_data[watch_part_q] && !(wr_parts[!watch_part_q] && wr_data[!watch_part_q])));

  // Never write the watched row without the change while it is pending
  NoLostChange_A :
  assert property (@(posedge clk_i) !rst_ni || !(watch_q == WatchApplied && watch_row_write) ||
      marker_write);

  // Never write the watched row without the change once it has landed
  KeptChange_A :
  assert property (@(posedge clk_i) !rst_ni || !(landed_q && watch_row_write &&
      wr_parts[watch_part_q]) || wr_data[NumParts+32'(watch_part_q)]);

  // Keep the marker in the apply stage only for the watched operation
  ApplyInputUnmarked_A :
  assert property (@(posedge clk_i) !rst_ni || !apply_valid || !(|marks(
      apply_row_in
  )) || watch_q == WatchApplied);

  // Check the queue's entry rules and where the watched change can be
  logic [Depth-1:0] on_row;
  logic [Depth-1:0] carrier;
  logic             fw_marked;

  assign fw_marked = u_queue.ain_valid_q && !u_queue.ain_ram_q &&
      u_queue.ain_data_q[watch_part_q] && u_queue.ain_dirty_q[watch_part_q];

  for (genvar i = 0; i < Depth; i++) begin : g_entry
    logic held;
    logic waits;

    assign held = u_queue.state_q[i] == EntryHeld;
    assign waits = u_queue.state_q[i] == EntryWait;
    assign marked[i] = u_queue.valid_q[i] && u_queue.op_q[i].mark;
    assign on_row[i] = u_queue.valid_q[i] && u_queue.bank_q[i] == watch_bank_q &&
        u_queue.addr_q[i] == watch_row_q;
    assign carrier[i] = on_row[i] && !waits;

    HeldIdle_A :
    assert property (@(posedge clk_i) !rst_ni || !(u_queue.valid_q[i] && held &&
        u_queue.dirty_q[i] == '0 && !u_queue.succ_q[i]));
    BrokenChain_A :
    assert property (@(posedge clk_i) !rst_ni || !(u_queue.valid_q[i] &&
        waits && u_queue.chained_q[i]) || (u_queue.valid_q[u_queue.pred_q[i]] &&
        u_queue.succ_q[u_queue.pred_q[i]] &&
        u_queue.bank_q[u_queue.pred_q[i]] == u_queue.bank_q[i] &&
        u_queue.addr_q[u_queue.pred_q[i]] == u_queue.addr_q[i]));
    logic [Depth-1:0] follows;

    for (genvar j = 0; j < Depth; j++) begin : g_follower
      assign follows[j] = u_queue.valid_q[j] && u_queue.state_q[j] == EntryWait &&
          u_queue.chained_q[j] && u_queue.pred_q[j] == IdxWidth'(i);
    end

    ChainToOlder_A :
    assert property (@(posedge clk_i) !rst_ni || !(u_queue.valid_q[i] && waits &&
                     u_queue.chained_q[i]) || u_queue.older_q[u_queue.pred_q[i]][i]);
    NotOlderThanItself_A :
    assert property (@(posedge clk_i) !rst_ni || !u_queue.older_q[i][i]);
    SuccFollowed_A :
    assert property (@(posedge clk_i) !rst_ni || !(u_queue.valid_q[i] && u_queue.succ_q[i]) ||
                     (|follows));
    MarkedQueued_A :
    assert property (@(posedge clk_i) !rst_ni || !marked[i] ||
        (on_row[i] && ((watch_q == WatchQueued && !held) || (watch_q == WatchApplied && held))));
    HeldMarker_A :
    assert property (@(posedge clk_i) !rst_ni || !(u_queue.valid_q[i] && held && (|marks(
        u_queue.data_q[i]
    ))) || (on_row[i] && watch_q == WatchApplied && u_queue.data_q[i][watch_part_q] &&
            !u_queue.data_q[i][!watch_part_q] && u_queue.dirty_q[i][watch_part_q]));
    RowCarried_A :
    assert property (@(posedge clk_i) !rst_ni || watch_q != WatchApplied ||
        !on_row[i] || (waits ? u_queue.chained_q[i] : held ? (u_queue.data_q[i][watch_part_q] &&
        u_queue.dirty_q[i][watch_part_q]) : (u_queue.ain_idx_q == IdxWidth'(i) && fw_marked)));
    for (genvar j = i + 1; j < Depth; j++) begin : g_pair
      TwoTails_A :
      assert property (@(posedge clk_i) !rst_ni || !(u_queue.valid_q[i] &&
          u_queue.valid_q[j] && !u_queue.succ_q[i] && !u_queue.succ_q[j] &&
          u_queue.bank_q[i] == u_queue.bank_q[j] && u_queue.addr_q[i] == u_queue.addr_q[j]));
      OneMarked_A :
      assert property (@(posedge clk_i) !rst_ni || !(marked[i] && marked[j]));
    end
  end

  // Order any two live entries, and keep the younger of one row behind the older
  for (genvar i = 0; i < Depth; i++) begin : g_order
    for (genvar j = 0; j < Depth; j++) begin : g_other
      if (i != j) begin : g_pair
        logic both;
        logic same_row;

        assign both = u_queue.valid_q[i] && u_queue.valid_q[j];
        assign same_row = u_queue.bank_q[i] == u_queue.bank_q[j] &&
            u_queue.addr_q[i] == u_queue.addr_q[j];

        AgeOrder_A :
        assert property (@(posedge clk_i) !rst_ni || !both ||
            (u_queue.older_q[i][j] != u_queue.older_q[j][i]));
        RowOrder_A :
        assert property (@(posedge clk_i) !rst_ni ||
            !(both && same_row && u_queue.older_q[j][i]) ||
            (u_queue.state_q[i] == EntryWait && u_queue.chained_q[i]));
      end
    end
  end

  ApplyStage_A :
  assert property (@(posedge clk_i) !rst_ni || !u_queue.ain_valid_q ||
      (u_queue.valid_q[u_queue.ain_idx_q] && u_queue.state_q[u_queue.ain_idx_q] == EntryInput));
  ForwardMarker_A :
  assert property (@(posedge clk_i) !rst_ni || !u_queue.ain_valid_q ||
      u_queue.ain_ram_q || !(|marks(
      u_queue.ain_data_q
  )) || (watch_q == WatchApplied && on_row[u_queue.ain_idx_q] && fw_marked &&
         !u_queue.ain_data_q[!watch_part_q]));
  QueuedOwner_A :
  assert property (@(posedge clk_i) !rst_ni || watch_q != WatchQueued || (|marked));
  AppliedCarrier_A :
  assert property (@(posedge clk_i) !rst_ni || watch_q != WatchApplied || (|carrier));

  // Check the give-up against its rule: under load, every waiting and unchained
  // operation that carries a row and has no read chosen, and no read chosen for
  // such an operation
  logic        [Depth-1:0] give_up_cand;
  logic        [Depth-1:0] gave_up_q;
  int unsigned             occupancy;

  always_comb begin
    occupancy = 0;
    for (int unsigned i = 0; i < Depth; i++) occupancy += int'(u_queue.valid_q[i]);
  end

  for (genvar i = 0; i < Depth; i++) begin : g_give_up
    assign give_up_cand[i] = enable_i && occupancy >= GiveUpLevel && u_queue.valid_q[i] &&
        u_queue.state_q[i] == EntryWait && !u_queue.chained_q[i] && u_queue.carried_q[i] &&
        !(u_queue.plan_valid_q && u_queue.plan_sel_q[i]);

    always_ff @(posedge clk_i) gave_up_q[i] <= rst_ni && u_queue.give_up[i];

    GiveUpRule_A :
    assert property (@(posedge clk_i) !rst_ni || u_queue.give_up[i] == give_up_cand[i]);
    NoCarriedReadLoaded_A :
    assert property (@(posedge clk_i) !rst_ni || !(occupancy >= GiveUpLevel &&
        u_queue.carried_q[i] && u_queue.plan_valid_d && u_queue.plan_sel_d[i] &&
        !u_queue.plan_new));
    GiveUpHeld_A :
    assert property (@(posedge clk_i) !rst_ni || !gave_up_q[i] || (u_queue.valid_q[i] &&
        u_queue.state_q[i] == EntryHeld && u_queue.dirty_q[i] == NumParts'(1 << PartRam)));
  end

  NoNewCarriedReadLoaded_A :
  assert property (@(posedge clk_i) !rst_ni || !(occupancy >= GiveUpLevel && ins_valid_i &&
      ins_known_i && u_queue.plan_valid_d && u_queue.plan_new));

  // Reach the give-up in every task, for the watched operation up to its write
  if (!Kept) begin : g_give_up_reach
    GiveUp_C :
    cover property (@(posedge clk_i) rst_ni && (|u_queue.give_up));
    WatchGiveUp_C :
    cover property (@(posedge clk_i) rst_ni && watch_give_up);
    GiveUpWritten_C :
    cover property (@(posedge clk_i) rst_ni && watch_q == WatchApplied && watch_gave_up_q &&
        marker_write);

    if (!Quiet) begin : g_give_up_link
      GiveUpLinked_C :
      cover property (@(posedge clk_i) rst_ni && watch_q == WatchApplied && watch_gave_up_q &&
          row_insert && !full);
    end
  end

  // Reach a write of the watched row after its change landed, also by a give-up
  if (Kept) begin : g_kept_reach
    logic kept_give_up_q;

    always_ff @(posedge clk_i) begin
      if (!rst_ni) kept_give_up_q <= 1'b0;
      else if (landed_q && (|(u_queue.give_up & on_row))) kept_give_up_q <= 1'b1;
    end

    KeptWrite_C :
    cover property (@(posedge clk_i) rst_ni && landed_q && watch_row_write);
    KeptGiveUpWrite_C :
    cover property (@(posedge clk_i) rst_ni && kept_give_up_q && watch_row_write);
  end

  // Bound the wait for the apply and for the write
  if (Fair) begin : g_progress
    ApplyInBound_A :
    assert property (@(posedge clk_i) !rst_ni || watch_q != WatchQueued ||
        age_q < AgeWidth'(ApplyBound));
    WriteInBound_A :
    assert property (@(posedge clk_i) !rst_ni || watch_q != WatchApplied ||
        age_q < AgeWidth'(WriteBound));
  end

endmodule
