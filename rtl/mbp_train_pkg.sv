// Training arbiter definitions

package mbp_train_pkg;

  import mbp_pkg::*;

  // Update queues
  localparam int unsigned TrainQueueDepth = 4;
  localparam int unsigned WaitWidth = 8;
  localparam int unsigned NumQueues = NumTagged + 2;
  localparam int unsigned DropCountWidth = 8;

  // Row parts: part 0 sits in the banked RAM, part 1 in flops
  localparam int unsigned NumParts = 2;
  localparam int unsigned PartRam = 0;
  localparam int unsigned PartFlop = 1;

  typedef enum logic [1:0] {
    EntryWait  = 2'd0,  // waits for its read or for its predecessor's row
    EntryInput = 2'd1,  // its row reaches the apply stage this cycle
    EntryHeld  = 2'd2   // applied, holds the row until it is written or passed on
  } entry_state_e;

  // Main BTB operation, one action on the block's exit record
  typedef struct packed {
    logic [BtbTagWidth-1:0] tag;
    asid_t                  asid;
    priv_t                  priv;
    logic                   invalidate;  // false hit
    offset_t                offset;
    br_type_e               btype;
    logic                   rvc;
    pc_t                    target;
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

  // Tagged-table row with its usefulness flops
  typedef struct packed {
    tage_row_t        data;
    tage_useful_row_t useful;
  } tag_row_t;

endpackage
