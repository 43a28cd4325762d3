// Uppsala-DTE shared types

package ud_pkg;

  // Configuration
  typedef struct packed {
    int unsigned banks;
    int unsigned rows;
    int unsigned lanes;
    int unsigned tree_slots;
    int unsigned tenants;
    int unsigned contexts;
    int unsigned queue_depth;
    int unsigned types;
    int unsigned fields;
    int unsigned classes;
    int unsigned leaf_words;
    int unsigned out_depth;
  } ud_cfg_t;

  // The reduced size keeps every width and only trims the unit counts that layout sees.
`ifdef UD_REDUCED
  localparam ud_cfg_t UdCfg = '{
      banks: 2,
      rows: 32,
      lanes: 32,
      tree_slots: 16,
      tenants: 2,
      contexts: 4,
      queue_depth: 16,
      types: 16,
      fields: 32,
      classes: 8,
      leaf_words: 512,
      out_depth: 16
  };
`elsif UD_LAYOUT
  localparam ud_cfg_t UdCfg = '{
      banks: 2,
      rows: 4,
      lanes: 4,
      tree_slots: 4,
      tenants: 2,
      contexts: 2,
      queue_depth: 8,
      types: 4,
      fields: 4,
      classes: 8,
      leaf_words: 64,
      out_depth: 4
  };
`else
  localparam ud_cfg_t UdCfg = '{
      banks: 8,
      rows: 32,
      lanes: 32,
      tree_slots: 16,
      tenants: 8,
      contexts: 4,
      queue_depth: 16,
      types: 16,
      fields: 32,
      classes: 8,
      leaf_words: 512,
      out_depth: 16
  };
`endif

  // Counts
  localparam int unsigned NumBanks = UdCfg.banks;
  localparam int unsigned NumRows = UdCfg.rows;
  localparam int unsigned NumLanes = UdCfg.lanes;
  localparam int unsigned NumSlots = UdCfg.tree_slots;
  localparam int unsigned NumTenants = UdCfg.tenants;
  localparam int unsigned NumContexts = UdCfg.contexts;
  localparam int unsigned QueueDepth = UdCfg.queue_depth;
  localparam int unsigned NumTypes = UdCfg.types;
  localparam int unsigned NumFields = UdCfg.fields;
  localparam int unsigned NumClasses = UdCfg.classes;
  localparam int unsigned LeafWords = UdCfg.leaf_words;
  localparam int unsigned OutDepth = UdCfg.out_depth;
  localparam int unsigned NumSubBanks = 2;
  // Leaf reads of one sub-bank in a cycle, each from its own copy of the sub-bank
  localparam int unsigned LeafReads = 2;
  localparam int unsigned RowTrees = 4;
  localparam int unsigned NumLeaves = 64;
  localparam int unsigned MaxDepth = 6;

  // Widths
  localparam int unsigned BankW = (NumBanks > 1) ? $clog2(NumBanks) : 1;
  localparam int unsigned RowW = $clog2(NumRows);
  localparam int unsigned RowCountW = RowW + 1;
  localparam int unsigned LaneW = $clog2(NumLanes);
  localparam int unsigned SlotW = $clog2(NumSlots);
  localparam int unsigned TenantW = (NumTenants > 1) ? $clog2(NumTenants) : 1;
  localparam int unsigned CtxW = $clog2(NumContexts);
  localparam int unsigned QueueW = $clog2(QueueDepth);
  localparam int unsigned TypeW = $clog2(NumTypes);
  localparam int unsigned FeatW = $clog2(NumFields);
  localparam int unsigned ClassW = $clog2(NumClasses);
  localparam int unsigned NoutW = ClassW + 1;
  localparam int unsigned LeafAddrW = $clog2(LeafWords);
  localparam int unsigned LeafW = $clog2(NumLeaves);
  localparam int unsigned TreeSelW = $clog2(RowTrees);
  localparam int unsigned PosW = 6;
  localparam int unsigned DepthW = 3;
  localparam int unsigned KeyW = 32;
  localparam int unsigned KnownW = 3;
  localparam int unsigned SeqW = 32;
  localparam int unsigned FrameTagW = 16;
  localparam int unsigned MsgNoW = 9;
  localparam int unsigned LeafValW = 16;
  localparam int unsigned SumW = 24;
  localparam int unsigned MarginW = 16;
  localparam int unsigned RecSeqW = 24;
  localparam int unsigned CountW = 32;
  localparam int unsigned WeightW = 8;

  // Port widths
  localparam int unsigned FeedW = 64;
  localparam int unsigned FeedKeepW = FeedW / 8;
  localparam int unsigned DecW = 64;
  localparam int unsigned DecUserW = 6;
  localparam int unsigned DecDestW = 3;
  localparam int unsigned ApbAddrW = 16;
  localparam int unsigned ApbDataW = 32;
  localparam int unsigned AxiAddrW = 20;
  localparam int unsigned AxiDataW = 64;
  localparam int unsigned AxiIdW = 4;

  // Field table entry
  typedef struct packed {
    logic       valid;
    logic       big_endian;
    logic       is_signed;
    logic [1:0] width_m1;
    logic [7:0] offset;
  } ud_field_t;

  typedef ud_field_t [NumFields-1:0] ud_field_row_t;

  // Node word
  typedef struct packed {
    logic                valid;
    logic [TreeSelW-1:0] tree_sel;
    logic [PosW-1:0]     pos;
    logic [FeatW-1:0]    feature;
    logic [KeyW-1:0]     threshold;
  } ud_node_t;

  localparam int unsigned NodeW = $bits(ud_node_t);

  typedef ud_node_t [NumLanes-1:0] ud_row_t;

  // Row header
  typedef struct packed {
    logic             valid;
    logic [SlotW-1:0] slot;
  } ud_hdr_tree_t;

  typedef ud_hdr_tree_t [RowTrees-1:0] ud_row_hdr_t;

  // Tree table entry
  typedef struct packed {
    logic [DepthW-1:0]    depth;
    logic [ClassW-1:0]    cls;
    logic [LeafAddrW-1:0] leaf_base;
  } ud_tree_t;

  // Partition
  typedef struct packed {
    logic [RowW-1:0]      row_lo;
    logic [RowW-1:0]      row_hi;
    logic [SlotW-1:0]     slot_lo;
    logic [SlotW-1:0]     slot_hi;
    logic [LeafAddrW-1:0] leaf_lo;
    logic [LeafAddrW-1:0] leaf_hi;
  } ud_part_t;

  // Model descriptor
  typedef struct packed {
    logic [RowCountW-1:0] count;
    logic [RowW-1:0]      first;
  } ud_rows_t;

  typedef struct packed {
    logic [NumTypes-1:0]                  type_mask;
    logic [NoutW-1:0]                     nout;
    logic [NumFields-1:0]                 feature_mask;
    ud_rows_t [NumBanks-1:0]              rows;
    logic [NumBanks-1:0][NumSlots-1:0]    trees;
    logic [NumClasses-1:0][SumW-1:0]      base;
    logic [NumClasses-1:0]                fire_classes;
    logic [SumW-1:0]                      fire_min_score;
    logic [MarginW-1:0]                   fire_min_margin;
  } ud_desc_t;

  // Per-tenant control from the register file
  typedef struct packed {
    logic                enable;
    logic                faulted;
    ud_part_t            part;
    logic                model_valid;
    logic                model_slot;
    logic [WeightW-1:0]  weight;
    logic [WeightW-1:0]  out_weight;
    logic [15:0]         bucket_rate;
    logic [15:0]         bucket_depth;
  } ud_tenant_cfg_t;

  // Reservation wheel entry
  localparam int unsigned WheelSlots = 32;

  typedef struct packed {
    logic               valid;
    logic [TenantW-1:0] tenant;
  } ud_wheel_t;

  typedef ud_wheel_t [WheelSlots-1:0] ud_wheel_bank_t;

  // Feature vector
  typedef struct packed {
    logic [NumFields-1:0][KeyW-1:0]   key;
    logic [NumFields-1:0][KnownW-1:0] known;
    logic [NumFields-1:0]             landed;
  } ud_fvec_t;

  // Message update from ingress
  typedef struct packed {
    logic                 valid;
    logic                 start;
    logic                 done;
    logic [TypeW-1:0]     mtype;
    logic [SeqW-1:0]      seq;
    logic [FrameTagW-1:0] frame_tag;
    logic [MsgNoW-1:0]    msg_no;
    logic [NumFields-1:0] absent;
    ud_fvec_t             vec;
  } ud_msg_t;

  // Frame close from ingress
  typedef struct packed {
    logic                 valid;
    logic                 bad;
    logic [FrameTagW-1:0] frame_tag;
  } ud_frame_t;

  typedef struct packed {
    ud_msg_t [1:0] lane;
    ud_frame_t     frame;
  } ud_ing_t;

  // Port statistics pulses
  typedef struct packed {
    logic frame;
    logic bad_frame;
    logic malformed;
    logic message;
    logic truncated;
  } ud_port_evt_t;

  // Bank grant
  typedef struct packed {
    logic               valid;
    logic [TenantW-1:0] tenant;
    logic [CtxW-1:0]    ctx;
    logic               port;
    logic               slot;
    logic [RowW-1:0]    row;
    logic               prefix;
  } ud_grant_t;

  // Row merge result
  typedef struct packed {
    logic                                  valid;
    logic [TenantW-1:0]                    tenant;
    logic [CtxW-1:0]                       ctx;
    logic                                  prefix;
    logic                                  resolved;
    logic                                  fault;
    logic [RowTrees-1:0]                   tree_valid;
    logic [RowTrees-1:0][SlotW-1:0]        tree_slot;
    logic [RowTrees-1:0][NumLeaves-1:0]    clear;
  } ud_merge_t;

  // Leaf-vector reset on context allocation
  typedef struct packed {
    logic                              valid;
    logic [CtxW-1:0]                   ctx;
    logic [NumBanks-1:0][NumSlots-1:0] trees;
  } ud_alloc_t;

  // Exit-leaf lookup
  typedef struct packed {
    logic             valid;
    logic [SlotW-1:0] slot;
    logic [CtxW-1:0]  ctx;
  } ud_exit_req_t;

  typedef struct packed {
    logic             valid;
    logic [LeafW-1:0] leaf;
  } ud_exit_rsp_t;

  // Drop cause of a message that leaves as a token
  typedef enum logic [1:0] {
    DropNone      = 2'd0,
    DropTruncated = 2'd1,
    DropVoid      = 2'd2,
    DropFault     = 2'd3
  } ud_drop_cause_e;

  // Message identity carried to the record. A token carries no record and retires its
  // message as one drop of its cause. Gap counts the queue overflow drops that retire
  // just ahead of this message.
  typedef struct packed {
    logic [TenantW-1:0]   tenant;
    logic [CtxW-1:0]      ctx;
    logic                 slot;
    logic [SeqW-1:0]      seq;
    logic [FrameTagW-1:0] frame_tag;
    logic [MsgNoW-1:0]    msg_no;
    logic                 void_msg;
    logic                 token;
    ud_drop_cause_e       cause;
    logic [CountW-1:0]    gap;
  } ud_tag_t;

  // Scoring admission, with the descriptor's tree set for the score unit
  typedef struct packed {
    logic                              valid;
    logic                              urgent;
    ud_tag_t                           tag;
    logic [NumBanks-1:0][NumSlots-1:0] trees;
  } ud_score_req_t;

  // Class sums to the decide unit
  typedef struct packed {
    logic                            valid;
    logic                            urgent;
    logic                            fault;
    ud_tag_t                         tag;
    logic [NoutW-1:0]                nout;
    logic [NumClasses-1:0][SumW-1:0] sum;
    logic [NumClasses-1:0]           sat;
  } ud_sums_t;

  // Decision record
  typedef struct packed {
    logic               saturated;
    logic               fire;
    logic               cancel;
    logic [ClassW-1:0]  cls;
    logic [RecSeqW-1:0] seq;
    logic [SumW-1:0]    score;
    logic [MarginW-1:0] margin;
  } ud_rec_t;

  typedef struct packed {
    logic    valid;
    logic    urgent;
    logic    fault;
    ud_tag_t tag;
    ud_rec_t rec;
  } ud_dec_t;

  // Context release from egress
  typedef struct packed {
    logic               valid;
    logic               dropped;
    logic [TenantW-1:0] tenant;
    logic [CtxW-1:0]    ctx;
  } ud_release_t;

  // Table writes from the load port
  typedef struct packed {
    logic                 valid;
    logic [BankW-1:0]     bank;
    logic [RowW-1:0]      row;
    ud_row_hdr_t          hdr;
    logic [NumFields-1:0] feature_mask;
    ud_row_t              nodes;
  } ud_row_wr_t;

  typedef struct packed {
    logic             valid;
    logic [BankW-1:0] bank;
    logic [SlotW-1:0] slot;
    ud_tree_t         tree;
  } ud_tree_wr_t;

  typedef struct packed {
    logic                 valid;
    logic [BankW-1:0]     bank;
    logic                 sub;
    logic [LeafAddrW-1:0] addr;
    logic [LeafValW-1:0]  value;
  } ud_leaf_wr_t;

  // Fault report
  typedef enum logic [2:0] {
    FaultNone    = 3'd0,
    FaultRow     = 3'd1,
    FaultSlot    = 3'd2,
    FaultLeaf    = 3'd3,
    FaultFeature = 3'd4
  } ud_fault_cause_e;

  typedef struct packed {
    logic               valid;
    logic [TenantW-1:0] tenant;
    ud_fault_cause_e    cause;
    logic [15:0]        addr;
  } ud_fault_t;

  // Per-tenant counter pulses. The scheduler counts a fault drop itself only for a
  // message of a faulted tenant that has nothing older outstanding.
  typedef struct packed {
    logic subscribed;
    logic drop_fault;
    logic [LaneW+BankW:0] compares;
    logic [BankW:0] row;
  } ud_sched_evt_t;

  // Retirement at the head of a tenant's output queue, at most one a cycle
  typedef struct packed {
    logic              decision;
    logic              cancel;
    logic              drop_truncated;
    logic              drop_fault;
    logic              drop_void;
    logic [CountW-1:0] drop_overflow;
  } ud_egress_evt_t;

endpackage
