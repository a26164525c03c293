package alq_pkg;

  // block size
  localparam int unsigned NumPorts = 8;
  localparam int unsigned NumBanks = 4;
  localparam int unsigned NumSets = 512;
  localparam int unsigned NumWays = 16;
  localparam int unsigned NumTrackers = 48;
  localparam int unsigned NumVictims = 16;
  localparam int unsigned NumIoClasses = 4;
  localparam int unsigned NumPipes = 2;
  localparam int unsigned PrefetchReserve = 8;

  // field widths, sized for the full block so that reduced builds share one message format
  localparam int unsigned PortW = 3;
  localparam int unsigned BankW = 2;
  localparam int unsigned WayW = 4;
  localparam int unsigned SetW = 9;
  localparam int unsigned PaW = 48;
  localparam int unsigned LineOffW = 6;
  localparam int unsigned LineW = PaW - LineOffW;
  localparam int unsigned TxnW = 5;
  localparam int unsigned EntryW = 6;
  localparam int unsigned IdW = BankW + EntryW;
  localparam int unsigned BeatW = 256;
  localparam int unsigned WordW = 64;
  localparam int unsigned WordsPerBeat = BeatW / WordW;
  localparam int unsigned BeatsPerLine = 2;
  localparam int unsigned WordsPerLine = WordsPerBeat * BeatsPerLine;
  localparam int unsigned LineBytes = 64;
  localparam int unsigned EccW = 8;
  localparam int unsigned SrcW = 4;
  localparam int unsigned AgeW = 16;
  localparam int unsigned IoClassW = 2;
  localparam int unsigned AmoSlotW = 3;

  // sources of bank requests
  localparam logic [SrcW-1:0] SrcIo = 4'd8;
  localparam logic [SrcW-1:0] SrcPrefetch = 4'd9;
  localparam logic [SrcW-1:0] SrcMaint = 4'd10;
  localparam int unsigned NumSrc = NumPorts + 2;

  // snoop and grant ids: index below NumTrackers names a tracker entry,
  // index VictimIdBase + v names victim entry v (back-invalidation snoops)
  localparam int unsigned VictimIdBase = 48;

  // credits: the l2 grants these to each l1, an l1 grants up to MaxL1Credits per channel
  localparam int unsigned L2ReqCredits = 16;
  localparam int unsigned L2SrspCredits = 8;
  localparam int unsigned MaxL1Credits = 15;
  localparam int unsigned CreditW = 4;

  // memory side
  localparam int unsigned MemIdW = 7;
  localparam int unsigned MemReadsOutstanding = 96;
  localparam int unsigned MemWritesOutstanding = 96;
  localparam int unsigned MemUserW = WordsPerBeat;

  // I/O slave
  localparam int unsigned IoDataW = 128;
  localparam int unsigned IoIdW = 6;
  localparam int unsigned IoUserW = IoClassW;

  // control port
  localparam int unsigned ApbAddrW = 16;
  localparam int unsigned ApbDataW = 32;

  // check bits that decode as an uncorrectable error, xored onto the true check bits
  localparam logic [EccW-1:0] PoisonCheckFlip = 8'b1000_0001;

  typedef logic [LineW-1:0] line_addr_t;
  typedef logic [TxnW-1:0] txn_t;
  typedef logic [IdW-1:0] msg_id_t;
  typedef logic [NumPorts-1:0] port_vec_t;
  typedef logic [NumWays-1:0] way_mask_t;
  typedef logic [WordsPerBeat-1:0] beat_poison_t;
  typedef logic [WordsPerLine-1:0] line_poison_t;
  typedef logic [AgeW-1:0] age_t;

  // coherent port opcodes
  typedef enum logic [2:0] {
    ReqReadShared = 3'd0,
    ReqReadUnique = 3'd1,
    ReqUpgrade    = 3'd2,
    ReqWriteBack  = 3'd3,
    ReqEvict      = 3'd4,
    ReqAtomic     = 3'd5
  } req_op_e;

  typedef enum logic [2:0] {
    RspGrantMNoData = 3'd0,
    RspWriteBackGo  = 3'd1,
    RspWriteBackAck = 3'd2,
    RspEvictAck     = 3'd3,
    RspAtomicResult = 3'd4
  } rsp_op_e;

  typedef enum logic [1:0] {
    DatGrantS = 2'd0,
    DatGrantE = 2'd1,
    DatGrantM = 2'd2
  } dat_op_e;

  typedef enum logic [1:0] {
    SnpInv  = 2'd0,
    SnpDown = 2'd1,
    SnpFwd  = 2'd2
  } snp_op_e;

  typedef enum logic [1:0] {
    SrspSnpAck  = 2'd0,
    SrspSnpData = 2'd1,
    SrspCompAck = 2'd2,
    SrspWbData  = 2'd3
  } srsp_op_e;

  typedef enum logic [1:0] {
    StatusOk          = 2'd0,
    StatusBusError    = 2'd1,
    StatusPoisoned    = 2'd2,
    StatusUnsupported = 2'd3
  } status_e;

  typedef enum logic [3:0] {
    AmoSwap = 4'd0,
    AmoAdd  = 4'd1,
    AmoAnd  = 4'd2,
    AmoOr   = 4'd3,
    AmoXor  = 4'd4,
    AmoMin  = 4'd5,
    AmoMax  = 4'd6,
    AmoMinu = 4'd7,
    AmoMaxu = 4'd8,
    AmoCas  = 4'd9
  } amo_op_e;

  // coherent port messages
  typedef struct packed {
    req_op_e          opcode;
    logic [PaW-1:0]   addr;
    txn_t             txn;
    amo_op_e          amo_op;
    logic             amo_size64;
    logic [WordW-1:0] operand;
    logic [WordW-1:0] compare;
  } req_msg_t;

  typedef struct packed {
    rsp_op_e          opcode;
    txn_t             txn;
    msg_id_t          id;
    status_e          status;
    logic [WordW-1:0] data;
  } rsp_msg_t;

  typedef struct packed {
    dat_op_e          opcode;
    txn_t             txn;
    msg_id_t          id;
    logic             beat;
    status_e          status;
    beat_poison_t     poison;
    logic [BeatW-1:0] data;
  } dat_msg_t;

  typedef struct packed {
    snp_op_e    opcode;
    line_addr_t line;
    msg_id_t    id;
  } snp_msg_t;

  typedef struct packed {
    srsp_op_e         opcode;
    msg_id_t          id;
    logic             beat;
    logic             dirty;
    logic             keep_shared;
    beat_poison_t     poison;
    logic [BeatW-1:0] data;
  } srsp_msg_t;

  // bank request, as queued by the ingress and issued by the bank arbiter
  typedef enum logic [3:0] {
    OpReadShared = 4'd0,
    OpReadUnique = 4'd1,
    OpUpgrade    = 4'd2,
    OpWriteBack  = 4'd3,
    OpEvict      = 4'd4,
    OpAtomic     = 4'd5,
    OpIoRead     = 4'd8,
    OpIoWrite    = 4'd9,
    OpPrefetch   = 4'd10,
    OpClean      = 4'd12,
    OpInvalidate = 4'd13,
    OpCleanInval = 4'd14
  } bank_op_e;

  typedef struct packed {
    bank_op_e            opcode;
    logic [SrcW-1:0]     src;
    line_addr_t          line;
    logic [LineOffW-1:0] offset;
    txn_t                txn;
    amo_op_e             amo_op;
    logic                amo_size64;
    // operand buffer entry of an atomic, set by the bank arbiter
    logic [AmoSlotW-1:0] amo_slot;
    // way mask of a prefetch's port or of an i/o class
    logic [PortW-1:0]    mask_index;
    logic                io_full;
    age_t                age;
  } bank_req_t;

  // operand and compare value of the atomic that a port offers the banks
  typedef struct packed {
    logic [WordW-1:0] operand;
    logic [WordW-1:0] compare;
  } amo_value_t;

  // i/o port and bank: a write holds its line from ready until its commit
  typedef struct packed {
    txn_t              txn;
    logic [EntryW-1:0] entry;
    status_e           status;
  } io_ready_t;

  typedef struct packed {
    logic [EntryW-1:0]  entry;
    logic               beat;
    logic [BeatW/8-1:0] strobe;
    logic [BeatW-1:0]   data;
  } io_commit_t;

  // messages leaving a bank toward one port egress
  typedef struct packed {
    logic [PortW-1:0] dst;
    rsp_msg_t         msg;
  } bank_rsp_t;

  typedef struct packed {
    logic [PortW-1:0] dst;
    logic             to_io;
    dat_msg_t         msg;
  } bank_dat_t;

  // memory interface, one per bank pair
  typedef struct packed {
    line_addr_t        line;
    logic [EntryW-1:0] entry;
  } mem_rd_req_t;

  typedef struct packed {
    logic [EntryW-1:0] entry;
    logic              beat;
    logic              error;
    beat_poison_t      poison;
    logic [BeatW-1:0]  data;
  } mem_rd_dat_t;

  // write tag: index below NumTrackers is a tracker slot, VictimIdBase + v a victim entry
  typedef struct packed {
    line_addr_t        line;
    logic [EntryW-1:0] tag;
  } mem_wr_req_t;

  typedef struct packed {
    logic             beat;
    beat_poison_t     poison;
    logic [BeatW-1:0] data;
  } mem_wr_dat_t;

  typedef struct packed {
    logic [EntryW-1:0] tag;
    logic              error;
  } mem_wr_done_t;

  // directory state of one way
  typedef struct packed {
    logic             valid;
    logic             dirty;
    port_vec_t        sharers;
    logic             owner_valid;
    logic [PortW-1:0] owner;
  } dir_entry_t;

  localparam int unsigned DirEntryW = $bits(dir_entry_t);

  // bank events, one pulse per occurrence, toward the event counters
  typedef enum logic [2:0] {
    ReplaySetAlloc    = 3'd0,
    ReplayNoTracker   = 3'd1,
    ReplayNoVictim    = 3'd2,
    ReplayWaysBusy    = 3'd3,
    ReplaySubbankFull = 3'd4,
    ReplayVictimDrain = 3'd5,
    ReplayBehindMaint = 3'd6
  } replay_cause_e;

  localparam int unsigned NumReplayCauses = 7;

  // the atomic forwards lead the struct, so that the layout of the older fields is kept
  typedef struct packed {
    logic [NumPipes-1:0]                      atomic_forward;
    logic [NumPipes-1:0]                      lookup;
    logic [NumPipes-1:0]                      hit;
    logic [NumPipes-1:0]                      miss;
    logic [NumPipes-1:0][NumReplayCauses-1:0] replay;
    logic                                     snoop;
    logic [NumPipes-1:0]                      back_invalidate;
    logic [NumPipes-1:0]                      writeback;
    logic [NumPipes-1:0]                      victim_hit;
    logic [NumPipes-1:0]                      ecc_corrected;
    logic [NumPipes-1:0]                      ecc_uncorrected;
  } bank_events_t;

  typedef enum logic [2:0] {
    ErrEccCorrected   = 3'd0,
    ErrEccUncorrected = 3'd1,
    ErrMemRead        = 3'd2,
    ErrMemWrite       = 3'd3,
    ErrProtocol       = 3'd4,
    ErrWayMask        = 3'd5,
    ErrMaint          = 3'd6
  } err_kind_e;

  typedef struct packed {
    err_kind_e       kind;
    line_addr_t      line;
    logic [2:0]      word;
    logic [EccW-1:0] syndrome;
  } err_report_t;

  // ecc injection, applied to the next data-array write of the bank
  typedef struct packed {
    logic       enable;
    logic       double_bit;
    logic [2:0] word;
  } ecc_inject_t;


  // bank data path: commands from a lookup pipe's P3 into a sub-bank queue
  localparam int unsigned SubbankW = 3;
  localparam int unsigned NumSubbanks = 8;
  localparam int unsigned SubbankQueueDepth = 4;

  typedef enum logic [2:0] {
    DaReadGrant  = 3'd0,
    DaReadVictim = 3'd1,
    DaReadSlot   = 3'd2,
    DaWriteSlot  = 3'd3,
    DaSlotGrant  = 3'd4,
    DaAtomic     = 3'd7
  } darr_op_e;

  // atomic operation carried by a data-array command
  typedef struct packed {
    amo_op_e             op;
    logic                size64;
    logic [LineOffW-1:0] offset;
    logic [WordW-1:0]    operand;
    logic [WordW-1:0]    compare;
  } amo_args_t;

  typedef struct packed {
    logic [PortW-1:0] dst;
    logic             to_io;
    dat_op_e          opcode;
    txn_t             txn;
    msg_id_t          id;
    status_e          status;
  } grant_hdr_t;

  typedef struct packed {
    darr_op_e          opcode;
    logic [SetW-1:0]   set;
    logic [WayW-1:0]   way;
    logic [EntryW-1:0] entry;
    line_addr_t        line;
    logic              grant_valid;
    grant_hdr_t        grant;
    amo_args_t         amo;
  } darr_cmd_t;

  // victim buffer: allocation at a miss's P3 and refill of a later miss
  typedef struct packed {
    logic [3:0] victim;
    line_addr_t line;
    logic       l2_dirty;
    logic       read_array;
    logic       back_invalidate;
    // a clean's entry only drains, since the line stays in the l2
    logic       drain_only;
  } vb_alloc_t;

  typedef struct packed {
    logic [3:0]        victim;
    logic [EntryW-1:0] entry;
  } vb_refill_t;

  // slot events toward the tracker
  typedef enum logic [1:0] {
    SlotMemFill    = 2'd0,
    SlotSrspData   = 2'd1,
    SlotArrayRead  = 2'd2,
    SlotVictimCopy = 2'd3
  } slot_src_e;

  typedef struct packed {
    slot_src_e         src;
    logic [EntryW-1:0] entry;
    logic              error;
    logic              poisoned;
  } slot_event_t;

  // maintenance: one line operation from the engine into a lookup pipe. by set and way,
  // the line field carries only the set and the pipe reads the line from the way's tag.
  typedef enum logic [1:0] {
    MaintNone       = 2'd0,
    MaintClean      = 2'd1,
    MaintInvalidate = 2'd2,
    MaintCleanInval = 2'd3
  } maint_kind_e;

  typedef enum logic [1:0] {
    MaintByAddr   = 2'd0,
    MaintBySetWay = 2'd1,
    MaintAll      = 2'd2
  } maint_target_e;

  typedef struct packed {
    maint_kind_e      kind;
    maint_target_e    target;
    line_addr_t       line;
    logic [BankW-1:0] bank;
    logic [SetW-1:0]  set;
    logic [WayW-1:0]  way;
  } maint_cmd_t;

  typedef struct packed {
    bank_op_e        opcode;
    logic            by_way;
    line_addr_t      line;
    logic [WayW-1:0] way;
  } maint_op_t;

  // bank hash, an xor fold of line-address bits 11:0 into two bits
  function automatic logic [BankW-1:0] bank_of(line_addr_t line);
    return line[1:0] ^ line[3:2] ^ line[5:4] ^ line[7:6] ^ line[9:8] ^ line[11:10];
  endfunction

  // line address from the bank and the bits above the bank field
  function automatic line_addr_t line_of(logic [LineW-3:0] upper, logic [BankW-1:0] bank);
    logic [BankW-1:0] low;
    low = bank ^ upper[1:0] ^ upper[3:2] ^ upper[5:4] ^ upper[7:6] ^ upper[9:8];
    return {upper, low};
  endfunction

endpackage
