package alq_bank_pkg;

  import alq_pkg::*;

  // operations that enter a lookup pipe
  typedef enum logic [2:0] {
    KindRequest   = 3'd0,
    KindWake      = 3'd1,
    KindResume    = 3'd2,
    KindFill      = 3'd3,
    KindWbInstall = 3'd4,
    KindRefused   = 3'd5,
    KindAtomic    = 3'd6
  } op_kind_e;

  typedef struct packed {
    op_kind_e          kind;
    bank_req_t         req;
    logic [EntryW-1:0] entry;
    logic              way_valid;
    logic [WayW-1:0]   way;
    logic              fill_error;
    logic              snoop_data;
    logic              snoop_dirty;
    port_vec_t         snoop_targets;
    port_vec_t         snoop_keep;
  } pipe_op_t;

  // what a replayed request or reposted completion waits for
  typedef enum logic [2:0] {
    WaitNone    = 3'd0,
    WaitTracker = 3'd1,
    WaitVictim  = 3'd2,
    WaitUnlock  = 3'd3,
    WaitCredit  = 3'd4
  } wait_e;

  localparam int unsigned NumWaits = 5;

  typedef logic [NumWaits-1:0] wait_vec_t;

  typedef struct packed {
    bank_req_t     req;
    replay_cause_e cause;
    wait_e         wait_on;
  } replay_t;

  // tracker entry phases
  typedef enum logic [2:0] {
    PhaseFree    = 3'd0,
    PhaseChained = 3'd1,
    PhaseFill    = 3'd2,
    PhaseSnoop   = 3'd3,
    PhaseAck     = 3'd4,
    PhaseWbData  = 3'd5,
    PhaseDrain   = 3'd6,
    PhaseUnlock  = 3'd7
  } trk_phase_e;

  localparam int unsigned DrainCountW = 3;

  // tracker update from a pipe's P3
  typedef struct packed {
    logic                   valid;
    logic [EntryW-1:0]      entry;
    logic                   alloc;
    line_addr_t             line;
    bank_op_e               opcode;
    logic [SrcW-1:0]        src;
    txn_t                   txn;
    trk_phase_e             phase;
    logic                   way_valid;
    logic [WayW-1:0]        way;
    logic                   chain;
    logic [EntryW-1:0]      prev;
    logic                   mem_read;
    logic                   victim_lock;
    line_addr_t             victim_line;
    logic                   release_line;
    logic                   takeover;
    logic [DrainCountW-1:0] drain_count;
    logic [SubbankW-1:0]    subbank;
    logic                   repost;
    op_kind_e               repost_kind;
    wait_e                  repost_wait;
    // i/o requests
    logic [PortW-1:0]       mask_index;
    logic                   io_full;
    logic                   io_ready;
    logic                   io_mem_write;
    logic                   io_bypass;
  } trk_cmd_t;

  // snoop request from a pipe's P3
  typedef struct packed {
    logic [EntryW-1:0] entry;
    logic              back_invalidate;
    logic              victim_valid;
    logic [3:0]        victim;
    snp_op_e           opcode;
    port_vec_t         targets;
    line_addr_t        line;
  } snp_req_t;

  // merged snoop result of one tracker entry
  typedef struct packed {
    logic      data;
    logic      dirty;
    port_vec_t keep;
  } snp_result_t;

  // one srsp response event toward the tracker or snoop engine
  typedef struct packed {
    logic [EntryW-1:0] entry;
    logic              data;
    logic              dirty;
    logic              keep_shared;
  } srsp_event_t;

  // outcome of a P3 decision, before a replay clears it
  typedef struct packed {
    logic            row_write;
    logic [WayW-1:0] row_way;
    dir_entry_t      row_dir;
    logic            plru_touch;
    logic            tag_write;
    trk_cmd_t        trk_cmd;
    logic            snp_valid;
    snp_req_t        snp;
    logic            data_valid;
    darr_cmd_t       data;
    logic            vb_alloc_valid;
    vb_alloc_t       vb_alloc;
    logic            vb_refill_valid;
    vb_refill_t      vb_refill;
    logic            vb_unmatch_valid;
    logic [3:0]      vb_unmatch;
    logic            slot_clear_valid;
    logic            rsp_valid;
    bank_rsp_t       rsp;
    logic            retry;
    replay_cause_e   retry_cause;
    wait_e           retry_wait;
    logic            way_wait;
    logic            writeback;
    logic            back_invalidate;
    logic            victim_hit;
    logic            protocol_error;
  } decision_t;

  // a decision as P3 takes it, with the lookup events
  typedef struct packed {
    decision_t         outcome;
    logic [EntryW-1:0] slot_clear_entry;
    logic              replay_valid;
    logic              lookup;
    logic              hit;
    logic              miss;
    logic              atomic_clean;
  } p3_decision_t;

  // Fields of a line address in a bank of 2**SetBits sets, two sets to a state row. The class
  // only scopes functions whose widths follow the parameter, so it needs no file of its own.
  /* verilator lint_off DECLFILENAME */
  /* verilator lint_off UNUSEDSIGNAL */
  virtual class line_fields #(
      int unsigned SetBits = 1
  );
    localparam int unsigned RowBits = (SetBits > 1) ? SetBits - 1 : 1;
    localparam int unsigned TagW = LineW - 2 - SetBits;

    static function automatic logic [SetBits-1:0] set_of(line_addr_t line);
      return line[2+:SetBits];
    endfunction

    static function automatic logic [RowBits-1:0] row_of(line_addr_t line);
      return (SetBits > 1) ? line[3+:RowBits] : '0;
    endfunction

    static function automatic logic [TagW-1:0] tag_of(line_addr_t line);
      return line[LineW-1-:TagW];
    endfunction
  endclass
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_on DECLFILENAME */

  function automatic decision_t replayed(decision_t decision, replay_cause_e cause, wait_e wait_on);
    decision_t result;
    result = decision;
    result.retry = 1'b1;
    result.retry_cause = cause;
    result.retry_wait = wait_on;
    return result;
  endfunction

endpackage
