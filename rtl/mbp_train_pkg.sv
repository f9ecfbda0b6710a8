// Training arbiter definitions

package mbp_train_pkg;

  import mbp_pkg::*;

  // Update queues
  localparam int unsigned TrainQueueDepth = 8;
  localparam int unsigned BimGiveUpLevel = 4;  // bimodal entries at which a carried row is written
  localparam int unsigned BimHistDepth = 32;  // bimodal writes kept for carried rows

  // Bimodal writes possible between a lookup and its block's insertion: the queue at the lookup,
  // and for each older block in the FTQ, the VPC training unit or the generator, its own operation
  // and those of a walk
  localparam int unsigned BimCountMax = TrainQueueDepth + (FtqDepth + 2) * (1 + VpcSlots);
  localparam int unsigned BtbQueueDepth = VpcSlots;  // holds every probe of one walk
  localparam int unsigned WaitWidth = 8;
  localparam int unsigned NumQueues = NumTagged + 2;

  // Row parts: part 0 sits in the banked RAM, part 1 in flops
  localparam int unsigned NumParts = 2;
  localparam int unsigned PartRam = 0;
  localparam int unsigned PartFlop = 1;

  typedef enum logic [1:0] {
    EntryWait  = 2'd0,  // waits for its read or for its predecessor's row
    EntryInput = 2'd1,  // its row reaches the apply stage this cycle
    EntryHeld  = 2'd2   // applied, holds the row until it is written or passed on
  } entry_state_e;

  // Main BTB operation kinds: a record's own update, and the steps of a VPC training walk
  typedef enum logic [2:0] {
    BtbOpRecord  = 3'd0,  // invalidate, place or retarget a real branch
    BtbOpProbe   = 3'd1,  // read a virtual slot for the walk, change nothing
    BtbOpRaise   = 3'd2,  // usefulness +1 for the slot entry that holds the target
    BtbOpReplace = 3'd3,  // write the target into the slot entry, usefulness 1
    BtbOpDecay   = 3'd4   // usefulness -1 for the slot entry
  } btb_op_kind_e;

  // Main BTB operation, one action on the block's exit record or one virtual slot
  typedef struct packed {
    btb_op_kind_e            kind;
    logic [VpcSlotWidth-1:0] slot;        // virtual slot, 0 for a record
    logic [BtbTagWidth-1:0]  tag;
    asid_t                   asid;
    priv_t                   priv;
    logic                    invalidate;  // false hit
    offset_t                 offset;
    br_type_e                btype;
    logic                    rvc;
    pc_t                     target;
  } btb_op_t;

  // Bimodal operation, one counter step per trained halfword
  typedef struct packed {
    logic [RegionHalfwords-1:0] mask;
    logic [RegionHalfwords-1:0] taken;
  } bim_op_t;

  // Provider update in one tagged table
  typedef struct packed {
    logic                       valid;
    logic [TageTagMaxWidth-1:0] tag;
    logic                       taken;
    logic                       useful_up;
    logic                       useful_down;
  } tag_prov_t;

  typedef struct packed {
    tag_prov_t [NumSlots-1:0]   prov;
    logic                       alloc;
    logic [TageWays-1:0]        alloc_way;    // one-hot
    logic [TageTagMaxWidth-1:0] alloc_tag;
    logic                       alloc_taken;
  } tag_op_t;

  // Summary of one virtual slot as its probe read it
  typedef struct packed {
    logic                      hit;     // an entry of the slot exists
    logic                      match;   // and holds the committed target
    logic [BtbUsefulWidth-1:0] useful;  // 0 without an entry
  } vpc_probe_t;

  // Tagged-table row with its usefulness flops
  typedef struct packed {
    tage_row_t        data;
    tage_useful_row_t useful;
  } tag_row_t;

endpackage
