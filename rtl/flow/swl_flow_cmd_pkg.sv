// Records of the flow table's command engine
package swl_flow_cmd_pkg;
  import swl_flow_pkg::*;

  // Write log, newest write first
  localparam int unsigned LogDepth = 16;

  localparam int unsigned QueueIdxW = $clog2(CmdQueueDepth);
  localparam int unsigned QueueCountW = $clog2(CmdQueueDepth + 1);

  // Search: up to three children per node, one group of them per RAM word.
  // Levels 1 to 4 can have children, so 4 + 12 + 36 + 108 = 160 groups at
  // most, and every node with children keeps its occupant for the moves. A
  // search starts both RAMs at address 0, so they never wrap. The RAMs have
  // 256 words because 160 take two rows of 128-word macros anyway.
  localparam int unsigned Children = Ways - 1;
  localparam int unsigned GroupEntries = 256;
  localparam int unsigned GroupAddrW = $clog2(GroupEntries);
  localparam int unsigned ParentEntries = GroupEntries;
  localparam int unsigned ParentIdW = $clog2(ParentEntries);
  localparam int unsigned Ancestors = MaxMoves - 1;
  localparam int unsigned MetaDepth = 16;
  localparam int unsigned NodeCountW = 10;

  typedef struct packed {
    way_t   way;
    index_t index;
  } slot_loc_t;

  typedef struct packed {
    tenant_t tenant;
    key_t key;
  } node_key_t;

  typedef struct packed {
    tenant_t tenant;
    key_t key;
    action_t action;
  } occupant_t;

  // Pass tag: who waits for the result
  typedef enum logic [1:0] {
    TagCommand = 2'd0,
    TagSearch  = 2'd1,
    TagRemoval = 2'd2
  } tag_kind_e;

  typedef struct packed {
    tag_kind_e kind;
    logic epoch;
    logic [PassTagW-QueueIdxW-4:0] zero;
    logic [QueueIdxW-1:0] entry;
  } cmd_tag_t;

  typedef enum logic [1:0] {
    PassNone   = 2'd0,
    PassIssued = 2'd1,
    PassHave   = 2'd2
  } pass_state_e;

  // A node on its way to a pass: its level, its own slot and the chain of
  // ancestors above it (ancestor 0 is at level 1)
  typedef struct packed {
    logic epoch;
    moves_t level;
    slot_loc_t own;
    slot_loc_t [Ancestors-1:0] ancestor;
    logic [Ancestors-1:0][ParentIdW-1:0] ancestor_id;
  } node_meta_t;

  // The children of one node, in way order
  typedef struct packed {
    moves_t level;
    slot_loc_t [Ancestors-1:0] ancestor;
    logic [Ancestors-1:0][ParentIdW-1:0] ancestor_id;
    logic [Children-1:0] valid;
    slot_loc_t [Children-1:0] slot;
    node_key_t [Children-1:0] node;
  } node_group_t;

  // A write for the pipeline; move marks the writes of a cuckoo move
  typedef struct packed {
    logic move;
    pipe_slot_t slot;
  } cmd_write_t;

endpackage
