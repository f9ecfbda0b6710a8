// Maracay-BPU shared definitions

package mbp_pkg;

  // Address geometry
  localparam int unsigned PcWidth = 47;  // PC bits 47:1
  localparam int unsigned OffsetWidth = 4;  // halfword within a 32-byte region
  localparam int unsigned RegionWidth = PcWidth - OffsetWidth;
  localparam int unsigned RegionHalfwords = 16;
  localparam int unsigned AsidWidth = 16;
  localparam int unsigned PrivWidth = 2;

  // Queue and port widths
  localparam int unsigned FtqDepth = 128;
  localparam int unsigned FtqIdxWidth = 7;
  localparam int unsigned FtqPtrWidth = FtqIdxWidth + 1;
  localparam int unsigned NumSlots = 2;
  localparam int unsigned NumRecords = 3;  // two predicted slots and one corrected exit
  localparam int unsigned RetireWidth = 8;
  localparam int unsigned ResolveWidth = 2;
  localparam int unsigned WrongPathWidth = 8;
  localparam int unsigned RegIdxWidth = 6;
  localparam int unsigned RegVecWidth = 64;
  localparam int unsigned LatencyWidth = 8;

  // Banking shared by the main BTB, bimodal and tagged tables
  localparam int unsigned NumBanks = 4;
  localparam int unsigned BankWidth = 2;

  // Main BTB
  localparam int unsigned BtbWays = 4;
  localparam int unsigned BtbWayWidth = 2;
  localparam int unsigned BtbSetsPerBank = 256;
  localparam int unsigned BtbSetWidth = 8;
  localparam int unsigned BtbTagWidth = 20;
  localparam int unsigned BtbUsefulWidth = 2;

  // Micro-BTB
  localparam int unsigned UbtbEntries = 64;
  localparam int unsigned UbtbIdxWidth = 6;

  // Bimodal table
  localparam int unsigned BimRowsPerBank = 128;
  localparam int unsigned BimRowWidth = 7;
  localparam int unsigned BimCtrWidth = 2;
  localparam int unsigned BimCountWidth = 12;  // bimodal training writes, counted modulo

  // Tagged tables
  localparam int unsigned NumTagged = 8;
  localparam int unsigned ProviderWidth = 4;  // 0 is the bimodal table, t+1 is tagged table t
  localparam int unsigned TageSetsPerBank = 128;
  localparam int unsigned TageSetWidth = 7;
  localparam int unsigned TageWays = 2;
  localparam int unsigned TageCtrWidth = 3;
  localparam int unsigned TageUsefulWidth = 2;
  localparam int unsigned TageTagMaxWidth = 12;
  localparam int unsigned TageTagRegionLow = 10;  // lowest region bit of a tagged-table tag
  localparam int unsigned UseAltWidth = 4;
  localparam int unsigned AgePeriodWidth = 18;

  // Global and path history
  localparam int unsigned GhistBits = 1024;
  localparam int unsigned GhistPtrWidth = 10;
  localparam int unsigned PathWidth = 16;

  // Return stack
  localparam int unsigned RasDepth = 32;
  localparam int unsigned RasPtrWidth = 5;
  // A walk override restores five cycles after its block's s1 cycle, the latest that the fetch
  // generator restores.
  localparam int unsigned RasHoldCycles = 5;
  localparam int unsigned RasAgeWidth = 3;

  // VPC
  localparam int unsigned VpcSlots = 8;
  localparam int unsigned VpcSlotWidth = 3;

  // Confidence and cost
  localparam int unsigned JrsEntries = 1024;
  localparam int unsigned JrsIdxWidth = 10;
  localparam int unsigned JrsCtrWidth = 4;
  localparam int unsigned BltEntries = 256;
  localparam int unsigned BltIdxWidth = 8;
  localparam int unsigned BltAvgWidth = 12;  // 8.4 fixed point

  // Merge-point structures
  localparam int unsigned MergeWindow = 100;
  localparam int unsigned DistWidth = 7;
  localparam int unsigned WpbSets = 32;
  localparam int unsigned WpbWays = 4;
  localparam int unsigned MptSets = 32;
  localparam int unsigned MptSetWidth = 5;
  localparam int unsigned MptWays = 4;
  localparam int unsigned MptWayWidth = 2;
  localparam int unsigned MptTagWidth = 12;
  localparam int unsigned MptConfWidth = 3;
  localparam int unsigned MptGenWidth = 3;
  localparam int unsigned UpdateListEntries = 8;
  localparam int unsigned UpdateListAllocs = 4;

  // Instruction prefetch
  localparam int unsigned LineWidth = 42;  // line address bits 47:6
  localparam int unsigned PfFilterEntries = 8;
  localparam int unsigned PfDistWidth = 7;

  // Register bus
  localparam int unsigned ApbAddrWidth = 12;
  localparam int unsigned ApbDataWidth = 32;

  // Initialization walk covers every bimodal and tagged-table row of one bank
  localparam int unsigned InitWalkCycles = TageSetsPerBank;

  typedef logic [PcWidth-1:0] pc_t;
  typedef logic [RegionWidth-1:0] region_t;
  typedef logic [OffsetWidth-1:0] offset_t;
  typedef logic [FtqIdxWidth-1:0] ftq_idx_t;
  typedef logic [FtqPtrWidth-1:0] ftq_ptr_t;
  typedef logic [AsidWidth-1:0] asid_t;
  typedef logic [PrivWidth-1:0] priv_t;
  typedef logic [RegIdxWidth-1:0] reg_idx_t;
  typedef logic [RegVecWidth-1:0] reg_vec_t;
  typedef logic [BankWidth-1:0] bank_t;
  typedef logic [LatencyWidth-1:0] latency_t;
  typedef logic [DistWidth-1:0] dist_t;
  typedef logic [LineWidth-1:0] line_t;

  // ---------------------------------------------------------------------------
  // Enumerations
  // ---------------------------------------------------------------------------

  typedef enum logic [2:0] {
    BrCond  = 3'd0,  // conditional branch
    BrJump  = 3'd1,  // direct jump, rd not a link register
    BrCall  = 3'd2,  // direct call, rd x1 or x5
    BrRet   = 3'd3,  // jalr with rs1 a link register, rd not a link register
    BrInd   = 3'd4,  // other jalr without a link destination
    BrICall = 3'd5,  // jalr with rd a link register, rs1 not a different link register
    BrCoret = 3'd6,  // jalr with rd and rs1 different link registers
    BrVirt  = 3'd7   // VPC virtual branch, never a real instruction
  } br_type_e;

  typedef enum logic [1:0] {
    ExitFall   = 2'd0,
    ExitTaken  = 2'd1,
    ExitIntr   = 2'd2,  // cut by a back-end redirect
    ExitUnused = 2'd3
  } exit_kind_e;

  // Record that holds a block's exit branch
  typedef enum logic [1:0] {
    RecSlot0 = 2'd0,
    RecSlot1 = 2'd1,
    RecCorr  = 2'd2,
    RecNone  = 2'd3
  } exit_rec_e;

  typedef enum logic [1:0] {
    CorrMissedJump  = 2'd0,
    CorrMissedRet   = 2'd1,
    CorrFalseHit    = 2'd2,
    CorrWrongTarget = 2'd3
  } corr_kind_e;

  typedef enum logic [1:0] {
    FlushNone   = 2'd0,
    FlushSfence = 2'd1,
    FlushFencei = 2'd2,
    FlushBoth   = 2'd3   // held redirects accumulate both kinds
  } flush_kind_e;

  typedef enum logic [1:0] {
    RasNone    = 2'd0,
    RasPush    = 2'd1,
    RasPop     = 2'd2,
    RasPopPush = 2'd3
  } ras_op_e;

  typedef enum logic [1:0] {
    ConfLow  = 2'd0,
    ConfMed  = 2'd1,
    ConfHigh = 2'd2,
    ConfNone = 2'd3   // not a conditional slot
  } conf_e;

  // ---------------------------------------------------------------------------
  // Top-level port payloads
  // ---------------------------------------------------------------------------

  typedef struct packed {
    ftq_idx_t   ftq_idx;
    pc_t        start_pc;
    offset_t    end_offset;   // last halfword of the block in its region
    logic       straddle;     // exit is a 32-bit instruction at offset 15
    exit_kind_e exit_kind;    // ExitTaken or ExitFall
    exit_rec_e  exit_slot;    // RecNone when the block has no exit branch
    offset_t    exit_offset;
    pc_t        target;       // start PC of the next block
    asid_t      asid;
    priv_t      priv;
  } fetch_target_t;

  // Instruction prefetch request
  typedef struct packed {
    line_t    line;
    asid_t    asid;
    priv_t    priv;
    ftq_idx_t ftq_idx;
  } prefetch_t;

  typedef struct packed {
    logic     valid;
    ftq_idx_t ftq_idx;
    offset_t  offset;
    pc_t      merge_pc;
    dist_t    distance;
    reg_vec_t reg_vec;
  } mp_hint_t;

  typedef struct packed {
    logic       valid;
    ftq_idx_t   ftq_idx;
    offset_t    offset;
    corr_kind_e kind;
    br_type_e   br_type;
    logic       rvc;
    pc_t        target;   // decoded target, or the restart PC for a false hit
  } predecode_t;

  typedef struct packed {
    logic     valid;
    ftq_idx_t ftq_idx;
    offset_t  offset;
    br_type_e br_type;
    logic     rvc;
    logic     taken;
    pc_t      target;
    logic     mispredict;
  } resolve_t;

  typedef struct packed {
    logic     valid;
    pc_t      pc;
    ftq_idx_t ftq_idx;
    logic     last;      // last instruction of its fetch block
    logic     rd_valid;
    reg_idx_t rd;        // 0 to 31 for x0 to x31, 32 to 63 for f0 to f31
  } retire_t;

  typedef struct packed {
    logic     valid;
    pc_t      pc;
    logic     rd_valid;
    reg_idx_t rd;
  } wrong_path_insn_t;

  typedef struct packed {
    logic                                  valid;
    logic                                  start;    // start beat: br_pc, ftq_idx, cond
    logic                                  last;
    pc_t                                   br_pc;
    ftq_idx_t                              ftq_idx;
    logic                                  cond;
    wrong_path_insn_t [WrongPathWidth-1:0] insn;     // data beat, in program order
  } mp_stream_t;

  typedef struct packed {
    logic        valid;
    pc_t         pc;
    asid_t       asid;
    priv_t       priv;
    flush_kind_e flush;
  } be_redirect_t;

  typedef struct packed {
    logic                      psel;
    logic                      penable;
    logic                      pwrite;
    logic [ApbAddrWidth-1:0]   paddr;
    logic [ApbDataWidth-1:0]   pwdata;
    logic [ApbDataWidth/8-1:0] pstrb;
    logic [2:0]                pprot;
  } apb_req_t;

  typedef struct packed {
    logic [ApbDataWidth-1:0] prdata;
    logic                    pready;
    logic                    pslverr;
  } apb_rsp_t;

  typedef struct packed {
    logic block_enq;          // block written into the FTQ
    logic fetch_sent;         // fetch-target transfer
    logic ubtb_hit;
    logic s2_override;
    logic s3_override;
    logic remainder;          // remainder block built by s2
    logic lookup_replay;      // lookup replayed for a training access
    logic mispredict;         // repair from a resolve
    logic correction;         // repair from predecode
    logic be_redirect;
    logic context_flush;
    logic block_commit;
    logic train_drop;         // training operation dropped
    logic train_starve;       // training took a bank from the lookup
    logic vpc_walk;
    logic vpc_new_target;
    logic hint_sent;
    logic merge_found;
    logic episode_abandoned;
    logic update_drop;
    logic mp_conf_up;
    logic mp_conf_down;
    logic ftq_refuse;         // s3 block ready and the FTQ not ready
    logic ftq_refuse_train;   // the same with a committed block waiting for the commit reader
    logic ftq_full_train;     // the same with the queue full
    logic pf_taken;           // prefetch request taken by the I-cache
    logic pf_filtered;        // prefetch line dropped by the filter
    logic pf_withdrawn;       // prefetch request withdrawn without ready
    logic pf_waiting;         // prefetch request offered and not taken
  } events_t;

  localparam int unsigned NumEvents = $bits(events_t);

  // Units that send events to the control unit
  localparam int unsigned UnitEventSources = 6;

  // ---------------------------------------------------------------------------
  // Configuration from the control unit
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic                    ubtb_en;
    logic                    tage_en;
    logic                    vpc_en;
    logic                    ras_en;
    logic                    mpp_en;
    logic                    update_max;
    logic [BltAvgWidth-1:0]  lat_threshold;
    logic [3:0]              lat_weight;
    logic [MptConfWidth-1:0] hint_conf;
    logic [7:0]              starve_limit;
    logic                    pf_en;
    logic [PfDistWidth-1:0]  pf_dist;
  } cfg_t;

  // ---------------------------------------------------------------------------
  // History and return-stack state
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic [GhistPtrWidth-1:0]                  ptr;
    logic [PathWidth-1:0]                      path;
    logic [NumTagged-1:0][TageSetWidth-1:0]    fold_idx;
    logic [NumTagged-1:0][TageTagMaxWidth-1:0] fold_tag0;
    logic [NumTagged-1:0][TageTagMaxWidth-2:0] fold_tag1;
  } hist_ckpt_t;

  typedef struct packed {
    logic taken;   // a not-taken exit leaves the history unchanged
    pc_t  br_pc;
    pc_t  target;
  } hist_exit_t;

  typedef struct packed {
    logic       valid;
    hist_exit_t exit;
  } hist_upd_t;

  typedef struct packed {
    logic       valid;
    hist_ckpt_t ckpt;
    hist_exit_t exit;
  } hist_restore_t;

  typedef struct packed {
    logic [RasPtrWidth-1:0] tos;
    pc_t                    top;
  } ras_ckpt_t;

  typedef struct packed {
    ras_op_e op;
    pc_t     push_addr;
  } ras_action_t;

  typedef struct packed {
    logic        valid;
    ras_action_t act;
  } ras_upd_t;

  typedef logic [RasAgeWidth-1:0] ras_age_t;

  typedef struct packed {
    logic        valid;
    ras_age_t    age;    // cycles since the checkpoint, 0 for an FTQ restart
    ras_ckpt_t   ckpt;
    ras_action_t act;
  } ras_restore_t;

  typedef struct packed {
    hist_ckpt_t hist;
    ras_ckpt_t  ras;
  } ckpt_t;

  // ---------------------------------------------------------------------------
  // Block shape and lookup
  // ---------------------------------------------------------------------------

  typedef struct packed {
    offset_t    end_offset;
    logic       straddle;
    exit_kind_e exit_kind;    // ExitTaken or ExitFall
    logic       exit_branch;  // the block ends at a known branch
    offset_t    exit_offset;
    br_type_e   exit_type;
    logic       exit_rvc;
    pc_t        target;       // start PC of the next block
  } blk_shape_t;

  typedef struct packed {
    logic       valid;
    region_t    region;
    offset_t    start_offset;
    bank_t      bank;
    hist_ckpt_t hist;
    asid_t      asid;
    priv_t      priv;
  } lookup_req_t;

  // Bank that training takes from the lookup in this cycle
  typedef struct packed {
    logic  valid;
    bank_t bank;
  } bank_steal_t;

  // Slots formed at s2, for the tag compare of the tagged tables
  typedef struct packed {
    logic [NumSlots-1:0]    valid;
    offset_t [NumSlots-1:0] offset;
  } tage_slots_t;

  typedef struct packed {
    logic valid;
    logic inc;
  } use_alt_upd_t;

  // ---------------------------------------------------------------------------
  // Main BTB
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic [BtbTagWidth-1:0] tag;
    asid_t                  asid;
    priv_t                  priv;
    offset_t                offset;
    br_type_e               btype;
    logic                   rvc;
    pc_t                    target;
  } btb_entry_t;

  typedef struct packed {
    btb_entry_t [BtbWays-1:0]               way;
    logic [BtbWays-1:0]                     valid;
    logic [BtbWays-1:0][BtbUsefulWidth-1:0] useful;
  } btb_set_t;

  typedef struct packed {
    logic                   valid;
    bank_t                  bank;
    logic [BtbSetWidth-1:0] set;
  } btb_addr_t;

  typedef struct packed {
    logic                     valid;
    bank_t                    bank;
    logic [BtbSetWidth-1:0]   set;
    btb_entry_t [BtbWays-1:0] way;
    logic [BtbWays-1:0]       way_valid;
  } btb_wr_t;

  typedef struct packed {
    logic                                   valid;
    bank_t                                  bank;
    logic [BtbSetWidth-1:0]                 set;
    logic [BtbWays-1:0]                     mask;
    logic                                   inc;     // saturating increment instead of a write
    logic [BtbWays-1:0][BtbUsefulWidth-1:0] useful;
  } btb_useful_wr_t;

  // ---------------------------------------------------------------------------
  // Bimodal and tagged tables
  // ---------------------------------------------------------------------------

  typedef logic [RegionHalfwords-1:0][BimCtrWidth-1:0] bim_row_t;
  typedef logic [BimCountWidth-1:0] bim_count_t;

  typedef struct packed {
    logic                   valid;
    bank_t                  bank;
    logic [BimRowWidth-1:0] row;
  } bim_addr_t;

  typedef struct packed {
    logic                   valid;
    bank_t                  bank;
    logic [BimRowWidth-1:0] row;
    bim_row_t               data;
  } bim_wr_t;

  typedef struct packed {
    logic [TageTagMaxWidth-1:0] tag;
    logic [TageCtrWidth-1:0]    ctr;
  } tage_entry_t;

  typedef tage_entry_t [TageWays-1:0] tage_row_t;

  typedef struct packed {
    logic                    valid;
    bank_t                   bank;
    logic [TageSetWidth-1:0] set;
  } tage_addr_t;

  typedef struct packed {
    logic                    valid;
    bank_t                   bank;
    logic [TageSetWidth-1:0] set;
    tage_row_t               data;
  } tage_wr_t;

  typedef logic [TageWays-1:0][TageUsefulWidth-1:0] tage_useful_row_t;

  typedef struct packed {
    logic                    valid;
    bank_t                   bank;
    logic [TageSetWidth-1:0] set;
    logic [TageWays-1:0]     mask;
    tage_useful_row_t        useful;
  } tage_useful_wr_t;

  typedef struct packed {
    logic                     taken;           // direction used by the block
    logic [ProviderWidth-1:0] provider;        // 0 is the bimodal table
    logic [ProviderWidth-1:0] alt;
    logic                     provider_taken;
    logic                     alt_taken;
    logic [TageCtrWidth-1:0]  provider_ctr;    // bimodal counter zero-extended
    logic                     weak_new;        // provider weak with usefulness 0
    logic                     used_alt;
  } tage_pred_t;

  // ---------------------------------------------------------------------------
  // VPC, confidence and merge-point metadata
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic                                   valid;           // block exit predicted by a VPC walk
    logic [VpcSlotWidth-1:0]                win_slot;        // 0 is virtual slot 1
    logic                                   win;             // a slot was predicted taken
    logic [VpcSlots-1:0][ProviderWidth-1:0] provider;
    logic [VpcSlots-1:0]                    provider_taken;
    logic [VpcSlots-1:0]                    btb_hit;
  } vpc_meta_t;

  typedef struct packed {
    logic                   used;  // decision was merge-point prediction and the entry hit
    logic [MptSetWidth-1:0] set;
    logic [MptWayWidth-1:0] way;
    logic [MptGenWidth-1:0] gen;
  } mp_meta_t;

  // ---------------------------------------------------------------------------
  // FTQ contents
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic                   valid;
    offset_t                offset;
    br_type_e               btype;
    logic                   rvc;
    logic                   pred_taken;
    logic                   btb_hit;
    logic [BtbWayWidth-1:0] btb_way;
    logic                   false_hit;   // predecode found no such branch
  } ftq_rec_t;

  typedef struct packed {
    pc_t                       start_pc;
    offset_t                   end_offset;
    logic                      straddle;
    exit_kind_e                exit_kind;
    exit_rec_e                 exit_rec;
    pc_t                       target;
    asid_t                     asid;
    priv_t                     priv;
    ftq_rec_t [NumRecords-1:0] rec;
  } ftq_block_t;

  typedef struct packed {
    bim_row_t                  bim_row;    // bimodal row as the block's lookup read it
    bim_count_t                bim_count;  // bimodal training writes before that read
    tage_pred_t [NumSlots-1:0] tage;
    conf_e [NumSlots-1:0]      conf;
    mp_meta_t [NumSlots-1:0]   mp;
    vpc_meta_t                 vpc;
  } ftq_meta_t;

  typedef struct packed {
    logic     resolved;
    logic     mispredict;
    latency_t latency;     // cycles from enqueue to resolve, saturated
  } ftq_resolve_info_t;

  typedef struct packed {
    logic                    valid;
    ftq_block_t              block;
    ftq_meta_t               meta;
    ckpt_t                   ckpt;
    mp_hint_t [NumSlots-1:0] hint;   // ftq_idx is filled in by the FTQ
  } ftq_enq_t;

  // Entries squashed in one cycle, from the first up to but excluding the old enqueue pointer
  typedef struct packed {
    logic     valid;
    ftq_ptr_t first;
    ftq_ptr_t last;
  } ftq_squash_t;

  // Block accepted by the FTQ in the cycle before, for the prefetch unit's copy
  typedef struct packed {
    logic     valid;
    ftq_ptr_t ptr;
    pc_t      start_pc;
    logic     straddle;
    asid_t    asid;
    priv_t    priv;
  } ftq_pf_enq_t;

  typedef struct packed {
    ftq_idx_t                           idx;
    ftq_block_t                         block;
    ftq_meta_t                          meta;
    ckpt_t                              ckpt;
    ftq_resolve_info_t [NumRecords-1:0] resolve;
  } ftq_commit_t;

  // Prediction restart after a repair or a back-end redirect
  typedef struct packed {
    logic        valid;
    pc_t         pc;
    asid_t       asid;
    priv_t       priv;
    hist_ckpt_t  hist;
    hist_exit_t  hist_exit;
    ras_ckpt_t   ras;
    ras_action_t ras_act;
  } restart_t;

  // Virtual-branch read of a VPC walk. Lane 0 reads an even virtual slot in the block's bank and
  // lane 1 an odd one in the other bank of the pair, so the two lanes never share a bank.
  typedef struct packed {
    logic [1:0]                   valid;
    logic [1:0][VpcSlotWidth-1:0] slot;
    region_t                      region;  // region of the real branch
    offset_t                      offset;  // offset of the real branch
    bank_t                        bank;    // bank of the real branch
    hist_ckpt_t                   hist;
    asid_t                        asid;
    priv_t                        priv;
  } vpc_lookup_t;

  // Training outcome of each record of a committed block
  typedef struct packed {
    logic [NumRecords-1:0] trained;  // valid, not a false hit, and inside the retired part
    logic [NumRecords-1:0] cond;     // trained conditional
    logic [NumRecords-1:0] taken;    // the record is the taken exit
  } rec_train_t;

  // Training operations refused by full queues, for the reference model
  typedef struct packed {
    logic [NumTagged+1:0] valid;    // per queue: 0 BTB, 1 bimodal, 2 + t tagged table t
    ftq_idx_t             ftq_idx;  // block whose operations were refused
  } train_drop_t;

  // ---------------------------------------------------------------------------
  // Merge-point structures
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic     valid;
    pc_t      br_pc;
    pc_t      merge_pc;
    dist_t    distance;
    reg_vec_t reg_vec;
  } mp_insert_t;

  typedef struct packed {
    logic                    hit;
    logic [MptWayWidth-1:0]  way;
    pc_t                     merge_pc;
    dist_t                   distance;
    reg_vec_t                reg_vec;
    logic [MptConfWidth-1:0] conf;
    logic [MptGenWidth-1:0]  gen;
  } mp_lookup_t;

  // ---------------------------------------------------------------------------
  // VPC indirect unit
  // ---------------------------------------------------------------------------

  // Walk request from s2 for a block whose indirect jump or call can be its exit
  typedef struct packed {
    logic       valid;
    region_t    region;
    offset_t    offset;      // offset of the indirect branch
    bank_t      bank;
    hist_ckpt_t hist;
    asid_t      asid;
    priv_t      priv;
    logic       slot;        // block slot that holds the branch
    pc_t        btb_target;  // target of the branch's own BTB entry, virtual slot 0
    pc_t        s2_target;   // target s2 gave the branch, which an override is judged against
  } vpc_start_t;

  // Walk decision
  typedef struct packed {
    logic      valid;
    pc_t       target;
    logic      differs;  // target differs from the one s2 gave the branch
    vpc_meta_t meta;
  } vpc_result_t;

  // Finalise write of the FTQ entry that waits for its walk
  typedef struct packed {
    logic      valid;     // write target and meta.vpc, and end the wait
    logic      redirect;  // with valid: remove the entries behind it
    logic      drop;      // remove the waiting entry and those behind it
    pc_t       target;
    vpc_meta_t vpc;
  } ftq_fin_t;

  // ---------------------------------------------------------------------------
  // Confidence and cost
  // ---------------------------------------------------------------------------

  typedef logic [JrsIdxWidth-1:0] jrs_idx_t;
  typedef logic [JrsCtrWidth-1:0] jrs_ctr_t;
  typedef logic [BltIdxWidth-1:0] blt_idx_t;
  typedef logic [BltAvgWidth-1:0] blt_avg_t;

  // Block in s3, as the decision reads it
  typedef struct packed {
    logic                      valid;
    pc_t                       start_pc;
    hist_ckpt_t                hist;
    logic [NumSlots-1:0]       cond;      // slot holds a conditional branch
    offset_t [NumSlots-1:0]    offset;
    tage_pred_t [NumSlots-1:0] tage;      // as s3 writes it into the metadata
  } conf_s3_t;

  // Decision for one slot
  typedef struct packed {
    conf_e    conf;
    mp_meta_t mp;
    mp_hint_t hint;  // ftq_idx is left zero
  } conf_slot_t;

  // JRS and latency-table writes of one committed block, one lane per record
  typedef struct packed {
    ftq_idx_t                  ftq_idx;
    logic [NumRecords-1:0]     jrs_valid;
    jrs_idx_t [NumRecords-1:0] jrs_idx;
    jrs_ctr_t [NumRecords-1:0] jrs_ctr;    // value written
    logic [NumRecords-1:0]     blt_valid;
    blt_idx_t [NumRecords-1:0] blt_idx;
    blt_avg_t [NumRecords-1:0] blt_avg;    // value written
  } conf_upd_t;

  // ---------------------------------------------------------------------------
  // Wrong-path buffer
  // ---------------------------------------------------------------------------

  localparam int unsigned WpbSetWidth = 5;
  localparam int unsigned WpbWayWidth = 2;
  localparam int unsigned WpbTagWidth = PcWidth - WpbSetWidth;  // PC bits 47:6

  typedef logic [WpbSetWidth-1:0] wpb_set_t;
  typedef logic [WpbSets-1:0] wpb_sel_t;  // set decoded to one bit

  typedef struct packed {
    logic [WpbTagWidth-1:0] tag;
    dist_t                  num;  // wrong-path number, 1 to MergeWindow
  } wpb_entry_t;

  // Merge found by a retire probe, on its way to the table insert
  typedef struct packed {
    logic     valid;
    pc_t      br_pc;
    pc_t      merge_pc;
    dist_t    wrong_num;     // w
    dist_t    step;          // c
    reg_vec_t correct_regs;  // destinations of correct-path steps 1 to c - 1
  } wpb_merge_t;

  // Register-vector bit of one destination. x0 is never recorded.
  function automatic reg_vec_t dest_vec_of(input logic rd_valid, input reg_idx_t rd);
    return (rd_valid && rd != '0) ? reg_vec_t'(1) << rd : '0;
  endfunction

  // ---------------------------------------------------------------------------
  // Merge-point table and update list
  // ---------------------------------------------------------------------------

  localparam int unsigned MptListIdxWidth = 3;
  localparam int unsigned MptLaneWidth = 3;
  localparam int unsigned MptDropWidth = 5;  // per cycle, list candidates and confidence updates
  localparam int unsigned MptCountWidth = 4;  // per cycle, confidence rises or falls

  typedef logic [MptSetWidth-1:0] mpt_set_t;
  typedef logic [MptWayWidth-1:0] mpt_way_t;
  typedef logic [MptTagWidth-1:0] mpt_tag_t;
  typedef logic [MptConfWidth-1:0] mpt_conf_t;
  typedef logic [MptGenWidth-1:0] mpt_gen_t;

  typedef struct packed {
    logic      valid;
    mpt_tag_t  tag;
    pc_t       merge_pc;
    dist_t     distance;
    reg_vec_t  reg_vec;
    mpt_conf_t conf;
    mpt_gen_t  gen;
  } mpt_entry_t;

  // Slot of an FTQ entry as recorded at its enqueue
  typedef struct packed {
    offset_t  offset;
    mp_meta_t mp;
  } mpt_rec_t;

  // Update-list allocation request, in lane order
  typedef struct packed {
    logic                    valid;
    logic [MptLaneWidth-1:0] lane;
    mpt_set_t                set;
    mpt_way_t                way;
    mpt_gen_t                gen;
    pc_t                     merge_pc;
    dist_t                   distance;
    reg_vec_t                reg_vec;
  } mpt_alloc_t;

  // Outcome of one update-list entry
  typedef struct packed {
    logic     valid;
    logic     right;
    mpt_set_t set;
    mpt_way_t way;
    mpt_gen_t gen;
  } mpt_outcome_t;

  typedef struct packed {
    logic      valid;
    mpt_set_t  set;
    mpt_way_t  way;
    mpt_conf_t conf;
  } mpt_conf_wr_t;

  // Retire lane as the update list counts it
  typedef struct packed {
    logic     valid;
    pc_t      pc;
    logic     rd_valid;
    reg_idx_t rd;
  } mpt_lane_t;

  // Live update-list entry. It skips the lanes up to its own branch in its first group.
  typedef struct packed {
    pc_t                    merge_pc;
    dist_t                  left;      // distance minus the retirements counted so far
    reg_vec_t               reg_vec;
    logic [RetireWidth-1:0] skip;
    logic [MptLaneWidth:0]  skipped;   // valid lanes among them
    mpt_set_t               set;
    mpt_way_t               way;
    mpt_gen_t               gen;
  } mpt_ulist_entry_t;

  // Table changes and event counts of one cycle, for the reference model
  typedef struct packed {
    logic                                 flush;
    logic                                 insert;
    mpt_set_t                             insert_set;
    mpt_way_t                             insert_way;
    mpt_entry_t                           insert_entry;
    mpt_conf_wr_t [UpdateListEntries-1:0] conf_wr;
    logic [MptDropWidth-1:0]              drops;
    logic [MptCountWidth-1:0]             ups;
    logic [MptCountWidth-1:0]             downs;
    logic [MptDropWidth-1:0]              drops_stale;   // way written since the lookup
    logic [MptDropWidth-1:0]              drops_full;    // no free entry, or past the fourth
    logic [MptDropWidth-1:0]              drops_insert;  // outcome met an insert on its way
  } mpt_change_t;

  // Refused training operations in one cycle, at most one per queue
  localparam int unsigned TrainDropWidth = $clog2(NumTagged + 3);

  // Occurrences of the events that can occur several times in one cycle
  typedef struct packed {
    logic [TrainDropWidth-1:0] train_drop;
    logic [MptDropWidth-1:0]   update_drop;
    logic [MptCountWidth-1:0]  mp_conf_up;
    logic [MptCountWidth-1:0]  mp_conf_down;
  } event_counts_t;

  // ---------------------------------------------------------------------------
  // Hash and geometry functions
  // ---------------------------------------------------------------------------

  function automatic int unsigned tage_hist_len(input int unsigned t);
    case (t)
      0: return 5;
      1: return 10;
      2: return 20;
      3: return 40;
      4: return 80;
      5: return 160;
      6: return 320;
      default: return 640;
    endcase
  endfunction

  function automatic int unsigned tage_tag_width(input int unsigned t);
    case (t)
      0: return 8;
      1, 2: return 9;
      3, 4: return 10;
      5, 6: return 11;
      default: return 12;
    endcase
  endfunction

  function automatic region_t region_of(input pc_t pc);
    return pc[PcWidth-1:OffsetWidth];
  endfunction

  function automatic offset_t offset_of(input pc_t pc);
    return pc[OffsetWidth-1:0];
  endfunction

  function automatic pc_t region_base(input region_t region);
    return {region, {OffsetWidth{1'b0}}};
  endfunction

  // Bank of a region, with the VPC virtual-slot parity folded into bit 0
  function automatic bank_t bank_of(input region_t region, input logic vparity);
    return region[1:0] ^ region[3:2] ^ region[5:4] ^ {1'b0, vparity};
  endfunction

  function automatic logic [BtbSetWidth-1:0] btb_set_of(input region_t region);
    return region[9:2];
  endfunction

  function automatic logic [BtbTagWidth-1:0] btb_tag_of(input region_t region);
    return region[29:10] ^ {7'd0, region[42:30]};
  endfunction

  function automatic logic [BimRowWidth-1:0] bim_row_of(input region_t region);
    return region[8:2];
  endfunction

  // Taken-branch footprint, two bits per taken exit
  function automatic logic [1:0] footprint(input pc_t br_pc, input pc_t target);
    return br_pc[1:0] ^ br_pc[3:2] ^ br_pc[5:4] ^ target[2:1] ^ target[4:3];
  endfunction

  function automatic logic path_bit(input pc_t br_pc);
    return br_pc[1];
  endfunction

  // Fold the newest len path bits onto TageSetWidth bits, bit i at i mod 7
  function automatic logic [TageSetWidth-1:0] path_fold(input logic [PathWidth-1:0] path,
                                                        input int unsigned t);
    logic [TageSetWidth-1:0] folded;
    int unsigned len;
    folded = '0;
    len = (tage_hist_len(t) < PathWidth) ? tage_hist_len(t) : PathWidth;
    for (int unsigned i = 0; i < PathWidth; i++) begin
      if (i < len) folded[i%TageSetWidth] ^= path[i];
    end
    return folded;
  endfunction

  function automatic logic [TageSetWidth-1:0] tage_set_of(
      input region_t region, input hist_ckpt_t hist, input int unsigned t);
    return region[8:2] ^ region[15:9] ^ region[22:16] ^ hist.fold_idx[t] ^ path_fold(hist.path, t);
  endfunction

  function automatic logic [TageTagMaxWidth-1:0] tage_tag_of(
      input region_t region, input hist_ckpt_t hist, input offset_t offset, input int unsigned t);
    logic [TageTagMaxWidth-1:0] tag;
    logic [TageTagMaxWidth-1:0] mask;
    mask = TageTagMaxWidth'((1 << tage_tag_width(t)) - 1);
    tag  = region[TageTagRegionLow+:TageTagMaxWidth] ^ hist.fold_tag0[t] ^ {hist.fold_tag1[t], 1'b0} ^ {8'd0, offset};
    return tag & mask;
  endfunction

  // Return address of a call at pc
  function automatic pc_t link_addr(input pc_t pc, input logic rvc);
    return pc + (rvc ? pc_t'(1) : pc_t'(2));
  endfunction

  function automatic ras_op_e ras_op_of(input br_type_e btype);
    case (btype)
      BrCall, BrICall: return RasPush;
      BrRet: return RasPop;
      BrCoret: return RasPopPush;
      default: return RasNone;
    endcase
  endfunction

  // VPC virtual region for virtual slot k (0 is the branch itself)
  localparam logic [RegionWidth-7:0] VpcSalt = 37'h0_9e37_79b9;

  function automatic region_t vpc_region(input region_t region, input logic [VpcSlotWidth-1:0] k);
    logic [RegionWidth-7:0] salt;
    salt = (RegionWidth - 6)'(k) * VpcSalt;
    return region ^ {salt, 6'd0};
  endfunction

  function automatic logic [JrsIdxWidth-1:0] jrs_idx_of(input pc_t br_pc, input hist_ckpt_t hist);
    return br_pc[9:0] ^ br_pc[19:10] ^ {3'd0, hist.fold_idx[3]};
  endfunction

  function automatic logic [BltIdxWidth-1:0] blt_idx_of(input pc_t br_pc);
    return br_pc[7:0] ^ br_pc[15:8];
  endfunction

  function automatic logic [MptSetWidth-1:0] mpt_set_of(input pc_t br_pc);
    return br_pc[4:0] ^ br_pc[9:5];
  endfunction

  function automatic logic [MptTagWidth-1:0] mpt_tag_of(input pc_t br_pc);
    return br_pc[21:10] ^ br_pc[33:22];
  endfunction

  // Records of a committed block that train, and their outcomes
  function automatic rec_train_t rec_train_of(input ftq_block_t block);
    rec_train_t result;
    logic       has_exit;
    logic       interrupted;
    offset_t    exit_offset;
    has_exit    = block.exit_rec != RecNone;
    interrupted = block.exit_kind == ExitIntr;
    case (block.exit_rec)
      RecSlot1: exit_offset = block.rec[1].offset;
      RecCorr:  exit_offset = block.rec[2].offset;
      default:  exit_offset = block.rec[0].offset;
    endcase
    for (int unsigned r = 0; r < NumRecords; r++) begin
      logic in_block;
      if (interrupted) in_block = block.rec[r].offset <= block.end_offset;
      else if (has_exit) in_block = block.rec[r].offset <= exit_offset;
      else in_block = 1'b1;
      result.trained[r] = block.rec[r].valid && !block.rec[r].false_hit && in_block;
      result.cond[r] = result.trained[r] && (block.rec[r].btype == BrCond);
      result.taken[r]   = !interrupted && has_exit && (block.exit_rec == exit_rec_e'(r))
          && (block.exit_kind == ExitTaken);
    end
    return result;
  endfunction

  function automatic logic [4:0] wpb_set_of(input pc_t pc);
    return pc[4:0] ^ pc[9:5];
  endfunction

endpackage
