package alq_data_pkg;

  import alq_pkg::*;

  // one stored row: a beat and the check bits of its four words
  localparam int unsigned RowW = BeatW + WordsPerBeat * EccW;
  localparam int unsigned SubbanksPerPipe = NumSubbanks / NumPipes;
  localparam int unsigned LocalW = $clog2(SubbanksPerPipe);

  // output buffers, sized so that a pipe can start a line every other cycle
  localparam int unsigned LaneDepth = 6;
  localparam int unsigned FillDepth = 4;
  localparam int unsigned RefillDepth = 2;

  // Snoop and writeback data waits here for the slot write port, which memory data takes
  // first. The depth covers a run of memory beats, so that the flits behind it in a port's
  // srsp queue (acknowledgments, data for other banks) are not held up.
  localparam int unsigned SrspDepth = 8;
  localparam int unsigned SrspCountW = $clog2(SrspDepth + 1);

  typedef enum logic [2:0] {
    KindReadGrant  = 3'd0,
    KindReadVictim = 3'd1,
    KindReadSlot   = 3'd2,
    KindWriteSlot  = 3'd3,
    KindSlotGrant  = 3'd4,
    KindScrub      = 3'd5,
    KindAtomicRmw  = 3'd6
  } row_kind_e;

  // operand slots of a data pipe, each held by one atomic from P3 until the atomic unit
  localparam int unsigned OperandSlots = 8;
  localparam int unsigned OperandSlotW = $clog2(OperandSlots);

  typedef struct packed {
    amo_op_e          op;
    logic             size64;
    logic [WordW-1:0] operand;
    logic [WordW-1:0] compare;
  } amo_operands_t;

  // a command as queued in a sub-bank, an atomic with its word offset and operand slot
  typedef struct packed {
    darr_op_e                opcode;
    logic [SetW-1:0]         set;
    logic [WayW-1:0]         way;
    logic [EntryW-1:0]       entry;
    line_addr_t              line;
    logic                    grant_valid;
    grant_hdr_t              grant;
    logic [LineOffW-1:0]     amo_offset;
    logic [OperandSlotW-1:0] amo_slot;
  } queue_cmd_t;

  // a row in flight between a sub-bank and the ecc stage
  typedef struct packed {
    row_kind_e         kind;
    logic [LocalW-1:0] local_index;
    logic              beat;
    queue_cmd_t        cmd;
  } row_meta_t;

  // a beat on its way into a tracker slot or a victim entry
  typedef struct packed {
    logic              victim;
    logic [EntryW-1:0] index;
    logic              beat;
    beat_poison_t      poison;
    logic [BeatW-1:0]  data;
  } fill_beat_t;

  // a beat offered to the slot write port
  typedef struct packed {
    slot_src_e         src;
    logic [EntryW-1:0] entry;
    logic              beat;
    beat_poison_t      poison;
    logic [BeatW-1:0]  data;
  } slot_beat_t;

  // a beat offered to the victim write port
  typedef struct packed {
    logic [3:0]       victim;
    logic             beat;
    logic             dirty;
    beat_poison_t     poison;
    logic [BeatW-1:0] data;
  } victim_beat_t;

  typedef struct packed {
    beat_poison_t     poison;
    logic [BeatW-1:0] data;
  } stored_beat_t;

  function automatic logic is_read_kind(row_kind_e kind);
    return kind inside {KindReadGrant, KindReadVictim, KindReadSlot, KindScrub, KindAtomicRmw};
  endfunction

  function automatic logic is_slot_kind(row_kind_e kind);
    return kind inside {KindWriteSlot, KindSlotGrant};
  endfunction

endpackage
