// Shared sizes, types and encodings of the Esens-ACL classifier.
package esn_pkg;

  // BUILD SIZE
  // The reduced build keeps every field kind and every stride; it only has
  // fewer column blocks, MAC blocks and prefix-length groups.
`ifdef ESN_BUILD_SMALL
  localparam int unsigned NumBlocks = 4;
  localparam int unsigned NumMacBlocks = 1;
  localparam int unsigned NumGroups = 4;
`else
  localparam int unsigned NumBlocks = 16;
  localparam int unsigned NumMacBlocks = 4;
  localparam int unsigned NumGroups = 16;
`endif

  // LANES
  // The dual-lane build takes a beat of two keys per advance. Every table
  // that keys read from a macro then has one copy per lane, and lane k reads
  // copy k.
`ifdef ESN_BUILD_DUAL
  localparam int unsigned NumLanes = 2;
`else
  localparam int unsigned NumLanes = 1;
`endif
  localparam int unsigned NumCopies = NumLanes;
  localparam int unsigned CopyW = 1;  // copy field of a report, 0 in the single-lane build

  // COLUMNS AND RULES
  localparam int unsigned BlockCols = 64;
  localparam int unsigned BlockColW = 6;
  localparam int unsigned NumCols = NumBlocks * BlockCols;
  localparam int unsigned NumMacCols = NumMacBlocks * BlockCols;
  localparam int unsigned BlockW = (NumBlocks > 1) ? $clog2(NumBlocks) : 1;
  localparam int unsigned ColW = 10;  // column index, fixed width in every build
  localparam int unsigned RuleW = 10;  // rule index as seen at the ports
  localparam int unsigned NumRules = NumCols;
  localparam int unsigned PrioW = 16;
  localparam int unsigned ActionW = 32;
  localparam int unsigned TagW = 8;

  // KEY FIELDS
  localparam int unsigned PolicyW = 4;
  localparam int unsigned PortIdW = 16;
  localparam int unsigned MacAddrW = 48;
  localparam int unsigned EthTypeW = 16;
  localparam int unsigned VlanW = 12;
  localparam int unsigned PcpW = 3;
  localparam int unsigned AddrW = 128;
  localparam int unsigned Ipv4W = 32;
  localparam int unsigned ProtoW = 8;
  localparam int unsigned DscpW = 6;
  localparam int unsigned L4PortW = 16;
  localparam int unsigned PktLenW = 14;
  localparam int unsigned PfxLenW = 8;  // 0 to 128

  // STRIDES
  // Small ternary fields {policy, key_type, in_port, vlan, pcp, dscp} are cut
  // 9, 9, 8, 8, 8 from the top; {dmac, smac} is cut into eight strides of 9
  // and three of 8.
  localparam int unsigned SmallW = 42;
  localparam int unsigned NumSmallStrides = 5;
  localparam int unsigned MacW = 96;
  localparam int unsigned NumMacStrides = 11;
  localparam int unsigned StrideAddrW = 9;
  localparam int unsigned BankRows = 256;
  localparam int unsigned BankRowW = 8;
  localparam int unsigned PartBits = 128;  // data bits per parity bit
  localparam int unsigned PartsPerRow = NumCols / PartBits;
  localparam int unsigned MacPartsPerRow = NumMacCols / PartBits;

  // VALUE MAPS
  localparam int unsigned NumEthEntries = 31;
  localparam int unsigned EthCodeW = 5;
  localparam logic [EthCodeW-1:0] EthCodeOther = 5'd31;
  localparam int unsigned NumProtoEntries = 15;
  localparam int unsigned ProtoCodeW = 4;
  localparam logic [ProtoCodeW-1:0] ProtoCodeOther = 4'd15;
  localparam int unsigned RefCountW = 11;

  // PREFIX ENGINES
  localparam int unsigned NumEngines = 2;  // 0 source, 1 destination
  localparam int unsigned GroupW = 4;
  localparam int unsigned NumBuckets = 32;
  localparam int unsigned BucketW = 5;
  localparam int unsigned SlotsPerBucket = 4;
  localparam int unsigned LabelW = 9;
  localparam int unsigned NumLabels = 512;  // label 0 means no labelled prefix
  localparam int unsigned StashDepth = 8;

  // PORT RANGES
  localparam int unsigned HighCodeW = 3;
  localparam int unsigned LowCodeW = 2;
  localparam logic [HighCodeW-1:0] HighInside = 3'b111;
  localparam logic [HighCodeW-1:0] HighAtUpper = 3'b100;
  localparam logic [HighCodeW-1:0] HighAtLower = 3'b001;
  localparam logic [HighCodeW-1:0] HighAtBoth = 3'b010;
  localparam logic [HighCodeW-1:0] HighOutside = 3'b000;

  // COUNTERS
  localparam int unsigned PktCountW = 36;
  localparam int unsigned ByteCountW = 48;

  // PIPELINE
  // A slot sits in stage k while the stage-k registers hold it. A macro read
  // "in stage k" takes its address from stage-k registers, is clocked on the
  // advance that moves the slot on, and its data is seen in stage k+1.
  localparam int unsigned StageKey = 0;
  localparam int unsigned StageHash = 1;  // vmap compare, prefix mask and hash
  localparam int unsigned StageBucketRead = 2;
  localparam int unsigned StageBucketCheck = 3;
  localparam int unsigned StageLongest = 4;
  localparam int unsigned StageStrideRead = 5;
  localparam int unsigned StageStrideCheck = 6;  // AND, valid mask, commit
  localparam int unsigned StageFirstHit = 7;
  localparam int unsigned StageMetaSelect = 8;  // metadata writes land here
  localparam int unsigned StageTreeLow = 9;
  localparam int unsigned StageTreeHigh = 10;
  localparam int unsigned StageActionRead = 11;
  localparam int unsigned StageResult = 12;
  localparam int unsigned NumStages = 13;
  localparam int unsigned InitSteps = 256;
  localparam int unsigned PassSteps = 513;
  localparam int unsigned SlotArgW = 16;

  // KEY
  typedef struct packed {
    logic [PolicyW-1:0]  policy;
    logic                key_type;  // 0 IPv4, 1 IPv6
    logic [PortIdW-1:0]  in_port;
    logic [MacAddrW-1:0] dmac;
    logic [MacAddrW-1:0] smac;
    logic [EthTypeW-1:0] ethertype;
    logic [VlanW-1:0]    vlan;
    logic [PcpW-1:0]     pcp;
    logic [AddrW-1:0]    sip;
    logic [AddrW-1:0]    dip;
    logic [ProtoW-1:0]   proto;
    logic [DscpW-1:0]    dscp;
    logic [L4PortW-1:0]  sport;
    logic [L4PortW-1:0]  dport;
    logic [PktLenW-1:0]  pkt_len;
  } esn_key_t;

  // RULE SPEC
  typedef struct packed {
    logic [PolicyW-1:0]  policy_value;
    logic [PolicyW-1:0]  policy_mask;
    logic                key_type_value;
    logic                key_type_mask;
    logic [PortIdW-1:0]  in_port_value;
    logic [PortIdW-1:0]  in_port_mask;
    logic [MacAddrW-1:0] dmac_value;
    logic [MacAddrW-1:0] dmac_mask;
    logic [MacAddrW-1:0] smac_value;
    logic [MacAddrW-1:0] smac_mask;
    logic [EthTypeW-1:0] ethertype_value;
    logic [EthTypeW-1:0] ethertype_mask;
    logic [VlanW-1:0]    vlan_value;
    logic [VlanW-1:0]    vlan_mask;
    logic [PcpW-1:0]     pcp_value;
    logic [PcpW-1:0]     pcp_mask;
    logic [AddrW-1:0]    sip_value;
    logic [AddrW-1:0]    sip_mask;
    logic [AddrW-1:0]    dip_value;
    logic [AddrW-1:0]    dip_mask;
    logic [ProtoW-1:0]   proto_value;
    logic [ProtoW-1:0]   proto_mask;
    logic [DscpW-1:0]    dscp_value;
    logic [DscpW-1:0]    dscp_mask;
    logic [L4PortW-1:0]  sport_lo;
    logic [L4PortW-1:0]  sport_hi;
    logic [L4PortW-1:0]  dport_lo;
    logic [L4PortW-1:0]  dport_hi;
  } esn_spec_t;

  // COMMANDS AND STATUS
  localparam int unsigned ErrRowW = 12;
  localparam int unsigned ErrPartW = 5;

  // table, part and row as the error log gives them
  typedef struct packed {
    logic [5:0]          table_id;
    logic [ErrPartW-1:0] part;
    logic [ErrRowW-1:0]  row;
  } esn_target_t;

  typedef enum logic [3:0] {
    OpInsert   = 4'd1,
    OpModify   = 4'd2,
    OpDelete   = 4'd3,
    OpMove     = 4'd4,
    OpCounters = 4'd5,
    OpRepairOpen   = 4'd6,   // open the repair of one logged row part
    OpRepairRule   = 4'd7,   // supply one committed rule of the open part
    OpRebuildRule  = 4'd8,   // rebuild a rule-table entry from its spec
    OpRebuildLabel = 4'd9    // rebuild a label-table entry
  } esn_opcode_e;

  typedef enum logic [7:0] {
    StOk         = 8'd0,
    StBadOpcode  = 8'd1,
    StBadIndex   = 8'd2,
    StBadSpec    = 8'd3,
    StExists     = 8'd4,
    StAbsent     = 8'd5,
    StRulesFull  = 8'd6,
    StMacFull    = 8'd7,
    StMapFull    = 8'd8,
    StGroupsFull = 8'd9,
    StLabelsFull = 8'd10,
    StStashFull  = 8'd11,
    StTableError = 8'd12,
    StNoRepair   = 8'd13,  // no repair open, or the rule is not in its part
    StRepairOwed = 8'd14,  // column taken, more are owed
    StMismatch   = 8'd15,  // rebuilt entry is not one bit from the stored one
    StSpecDiffer = 8'd16   // spec disagrees with the engine's own tables
  } esn_status_e;

  localparam int unsigned SeqW = 16;
  localparam int unsigned PassCountW = 8;  // at most two walks of a block plus two
  localparam int unsigned OpcodeW = 4;

  typedef struct packed {
    logic [SeqW-1:0]    seq;
    logic [OpcodeW-1:0] opcode;  // raw, checked by the update engine
    logic               clear;  // counter read also clears
    logic [RuleW-1:0]   rule;
    logic [PrioW-1:0]   prio;
    logic [ActionW-1:0] action;
    esn_spec_t          spec;
    esn_target_t        target;  // repair and rebuild commands
  } esn_cmd_t;

  typedef struct packed {
    logic [SeqW-1:0]       seq;
    logic [OpcodeW-1:0]    opcode;
    logic [RuleW-1:0]      rule;
    esn_status_e           code;
    logic [PktCountW-1:0]  packets;
    logic [ByteCountW-1:0] bytes;
    logic                  owed_valid;  // repair: a column is still owed
    logic [ColW-1:0]       owed_column;
    logic [PassCountW-1:0] passes;  // column passes the command ran
    logic                  evicted;
  } esn_sts_t;

  // TABLE IDENTIFIERS (error log)
  typedef enum logic [5:0] {
    TblCode        = 6'd0,
    TblSipLabel    = 6'd1,
    TblDipLabel    = 6'd2,
    TblSmall0      = 6'd3,   // small strides 0 to 4 are 3 to 7
    TblMac0        = 6'd8,   // MAC strides 0 to 10 are 8 to 18
    TblSportHigh   = 6'd19,
    TblSportLow    = 6'd20,
    TblDportHigh   = 6'd21,
    TblDportLow    = 6'd22,
    TblSipBucket   = 6'd23,
    TblDipBucket   = 6'd24,
    TblSipStash    = 6'd25,
    TblDipStash    = 6'd26,
    TblVmapEth     = 6'd27,
    TblVmapProto   = 6'd28,
    TblAction      = 6'd29,
    TblRule        = 6'd30,
    TblSipLabelTab = 6'd31,
    TblDipLabelTab = 6'd32,
    TblMeta        = 6'd33   // column metadata, row = column
  } esn_table_e;

  typedef struct packed {
    logic                valid;
    logic [CopyW-1:0]    copy;  // copy whose read found the error
    logic [5:0]          table_id;
    logic [ErrPartW-1:0] part;
    logic [ErrRowW-1:0]  row;
  } esn_err_rpt_t;

  // outcome of a heal, from the unit that owns the healed table
  typedef struct packed {
    logic valid;  // one cycle, when the heal write slot leaves the write stage
    logic healed;  // a part that read bad in one copy was written from a good copy
    logic unhealed;  // the part reads bad in every copy after the heal
  } esn_heal_sts_t;

  // SLOTS
  typedef enum logic [1:0] {
    SlotIdle   = 2'd0,  // carries the scrub row in arg
    SlotKey    = 2'd1,
    SlotUpdate = 2'd2,
    SlotInit   = 2'd3   // clears row arg of every table after reset
  } esn_slot_kind_e;

  typedef enum logic [3:0] {
    UopNone     = 4'd0,
    UopPass     = 4'd1,   // column pass step arg, stride and range tables
    UopRowRead  = 4'd2,   // label row arg of engine into the copy buffer
    UopRowWrite = 4'd3,   // copy buffer to label row arg of engine
    UopPfxRead  = 4'd4,   // prefix engine ops, operands posted by esn_pfxmgr
    UopPfxWrite = 4'd5,
    UopPfxProbe = 4'd6,
    UopPfxScan  = 4'd7,
    UopMeta     = 4'd8,   // column metadata write, posted by esn_update
    UopValid    = 4'd9,   // commit or delete, posted by esn_update
    UopActWrite = 4'd10,  // action store write, posted by esn_update
    UopActRead  = 4'd11,  // action store read of column arg
    UopCount    = 4'd12,  // counter op on the slot's bank, arg {clear, rule}
    UopRepAcc   = 4'd13,  // repair: one column's bits into the part accumulator
    UopRepWrite = 4'd14,  // repair: compare and write the accumulated part
    UopHeal     = 4'd15   // clear the free columns of one logged part
  } esn_uop_e;

  typedef struct packed {
    esn_slot_kind_e      kind;
    logic                parity;  // toggles on every advance
    esn_uop_e            uop;
    logic                engine;  // prefix engine of a prefix or label-row op
    logic [SlotArgW-1:0] arg;
    logic [NumLanes-1:0] lanes;  // key lanes of a key slot, lane 0 in every one
    logic [NumLanes-1:0][TagW-1:0] tag;
  } esn_slot_t;

  typedef struct packed {
    logic                valid;
    logic                parity_en;  // grant only a slot of this parity
    logic                parity;
    esn_uop_e            uop;
    logic                engine;
    logic [SlotArgW-1:0] arg;
  } esn_slot_req_t;

  localparam int unsigned CountClearBit = 15;  // in the arg of UopCount

  // LOOKUP RESULT (esn_resolve to esn_intake, stage 12)
  typedef struct packed {
    logic             hit;
    logic [RuleW-1:0] rule;
    logic [ColW-1:0]  column;
    logic             error;
  } esn_lookup_t;

  // POSTED UPDATE OPERANDS
  // Held stable by esn_update from before the first slot that uses them is
  // requested until the last one has passed the consuming stage.
  typedef enum logic [1:0] {
    PassWrite = 2'd0,  // bits from the descriptor
    PassCopy  = 2'd1   // bits copied from column source in the same row
  } esn_pass_mode_e;

  typedef struct packed {
    esn_pass_mode_e         mode;
    logic [ColW-1:0]        column;
    logic [ColW-1:0]        source;
    logic [EthCodeW-1:0]    eth_code;
    logic                   eth_any;
    logic [ProtoCodeW-1:0]  proto_code;
    logic                   proto_any;
    logic [SmallW-1:0]      small_value;
    logic [SmallW-1:0]      small_mask;
    logic [MacW-1:0]        mac_value;
    logic [MacW-1:0]        mac_mask;
    logic [L4PortW-1:0]     sport_lo;
    logic [L4PortW-1:0]     sport_hi;
    logic [L4PortW-1:0]     dport_lo;
    logic [L4PortW-1:0]     dport_hi;
  } esn_pass_t;

  typedef struct packed {
    logic            set_en;
    logic [ColW-1:0] set_column;
    logic            clear_en;
    logic [ColW-1:0] clear_column;
  } esn_commit_t;

  typedef struct packed {
    logic [ColW-1:0]  column;
    logic [PrioW-1:0] prio;
    logic [RuleW-1:0] rule;
  } esn_meta_t;

  typedef struct packed {
    logic [ColW-1:0]    column;
    logic [ActionW-1:0] action;
  } esn_act_wr_t;

  typedef struct packed {
    logic                  valid;  // one cycle, on the advance leaving the stage
    logic [PktCountW-1:0]  packets;
    logic [ByteCountW-1:0] bytes;
  } esn_count_rsp_t;

  typedef struct packed {
    logic               valid;
    logic [ActionW-1:0] action;
    logic               error;
  } esn_act_rsp_t;

  // per-column metadata as seen by placement and by the host
  typedef struct packed {
    logic             valid;
    logic [PrioW-1:0] prio;
    logic [RuleW-1:0] rule;
  } esn_col_info_t;

  // metadata entry that placement found bad, for the error log
  typedef struct packed {
    logic            valid;
    logic [ColW-1:0] column;
  } esn_meta_rpt_t;

  // VALUE MAP CONTROL
  typedef struct packed {
    logic                take;  // one-cycle pulses
    logic                drop;
    logic [EthTypeW-1:0] value;  // acquire
    logic [EthCodeW-1:0] code;  // release
  } esn_vmap_eth_ctl_t;

  typedef struct packed {
    logic                hit;  // value has an entry, code is its code
    logic                room;  // a free entry exists, code is the free one
    logic [EthCodeW-1:0] code;
  } esn_vmap_eth_sts_t;

  typedef struct packed {
    logic                  take;
    logic                  drop;
    logic [ProtoW-1:0]     value;
    logic [ProtoCodeW-1:0] code;
  } esn_vmap_proto_ctl_t;

  typedef struct packed {
    logic                  hit;
    logic                  room;
    logic [ProtoCodeW-1:0] code;
  } esn_vmap_proto_sts_t;

  // PREFIX MANAGER CONTROL
  typedef enum logic [2:0] {
    PmIdle         = 3'd0,
    PmCheck        = 3'd1,  // can this prefix get a label; nothing changes
    PmAcquire      = 3'd2,  // take a reference, placing a new label if needed
    PmCover        = 3'd3,  // build the cover vector of this prefix
    PmRelease      = 3'd4,  // drop one reference of label
    PmRebuild      = 3'd5,  // rewrite the label-table entry of label from count and a probe
    PmReleaseCheck = 3'd6   // read the entry a release of label reads; nothing changes
  } esn_pm_op_e;

  typedef struct packed {
    logic              start;  // one-cycle pulse, only while done was seen
    esn_pm_op_e        op;
    logic              ipv6;
    logic [PfxLenW-1:0] length;
    logic [AddrW-1:0]  prefix;  // masked to length, IPv4 in the low 32 bits
    logic [LabelW-1:0] label;  // release, rebuild
    logic [RefCountW-1:0] count;  // rebuild
  } esn_pm_cmd_t;

  typedef struct packed {
    logic              busy;
    logic              done;  // one-cycle pulse at the end of an op
    esn_status_e       status;  // StOk, StGroupsFull, StLabelsFull, StStashFull, StTableError
    logic [LabelW-1:0] label;  // check: existing label or 0; acquire: the label
    logic              fresh;  // check: a new label would be placed
  } esn_pm_sts_t;

  // ERROR SOURCES (index into the scrub report array)
  localparam int unsigned ErrSrcVmap = 0;
  localparam int unsigned ErrSrcSipPfx = 1;
  localparam int unsigned ErrSrcDipPfx = 2;
  localparam int unsigned ErrSrcSipPfxmgr = 3;
  localparam int unsigned ErrSrcDipPfxmgr = 4;
  localparam int unsigned ErrSrcBvmem = 5;
  localparam int unsigned ErrSrcRange = 6;
  localparam int unsigned ErrSrcAction = 7;
  localparam int unsigned ErrSrcUpdate = 8;
  localparam int unsigned ErrSrcResolve = 9;
  localparam int unsigned NumErrSources = 10;
  localparam int unsigned LogDepth = 16;
  localparam int unsigned LogOverflowW = 16;

  // HOST
  localparam int unsigned AxiAddrW = 12;
  localparam int unsigned AxiDataW = 32;
  localparam int unsigned CmdQueueDepth = 2;
  localparam int unsigned StsQueueDepth = 4;

  // HELPERS
  // Bit-count flags by a pairwise tree of "any set" and "more than one set",
  // in place of a popcount or a borrow chain. Inputs are zero-extended.
  localparam int unsigned FlagTreeLevels = 8;
  localparam int unsigned FlagTreeW = 1 << FlagTreeLevels;

  function automatic logic [1:0] bit_flags(input logic [FlagTreeW-1:0] bits);
    logic [FlagTreeW-1:0] any;
    logic [FlagTreeW-1:0] many;
    any  = bits;
    many = '0;
    for (int level = 0; level < FlagTreeLevels; level++) begin
      for (int node = 0; node < (FlagTreeW >> (level + 1)); node++) begin
        many[node] = many[2*node] || many[2*node+1] || (any[2*node] && any[2*node+1]);
        any[node]  = any[2*node] || any[2*node+1];
      end
    end
    return {many[0], any[0]};
  endfunction

  function automatic logic exactly_one(input logic [FlagTreeW-1:0] bits);
    logic [1:0] flags;
    flags = bit_flags(bits);
    return flags[0] && !flags[1];
  endfunction

  function automatic logic at_most_one(input logic [FlagTreeW-1:0] bits);
    logic [1:0] flags;
    flags = bit_flags(bits);
    return !flags[1];
  endfunction

  function automatic logic [SmallW-1:0] small_bits(input esn_key_t key);
    return {key.policy, key.key_type, key.in_port, key.vlan, key.pcp, key.dscp};
  endfunction

  function automatic logic [MacW-1:0] mac_bits(input esn_key_t key);
    return {key.dmac, key.smac};
  endfunction

  function automatic int unsigned small_stride_width(input int unsigned stride);
    return (stride < 2) ? 9 : 8;
  endfunction

  function automatic int unsigned small_stride_lsb(input int unsigned stride);
    return (stride < 2) ? (33 - 9 * stride) : (16 - 8 * (stride - 2));
  endfunction

  function automatic int unsigned mac_stride_width(input int unsigned stride);
    return (stride < 8) ? 9 : 8;
  endfunction

  function automatic int unsigned mac_stride_lsb(input int unsigned stride);
    return (stride < 8) ? (87 - 9 * stride) : (16 - 8 * (stride - 8));
  endfunction

  function automatic int unsigned stride_rows(input int unsigned width);
    return 1 << width;
  endfunction

endpackage
