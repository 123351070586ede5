// Tracker internal types

package zci_trk_pkg;
  import zci_pkg::*;

  // Number of decision sources that can address a tracker
  // A unit linted alone reads this package without using these
  /* verilator lint_off UNUSEDPARAM */
  localparam int CMD_SRCS = 3;
  localparam int CMD_LKP = 0;
  localparam int CMD_VICTIM = 1;
  localparam int CMD_SNOOP = 2;

  // Entries that share one copy of a decision
  localparam int CMD_GROUP_W = 3;
  /* verilator lint_on UNUSEDPARAM */

  typedef logic [NUM_TRK-1:0] trk_vec_t;

  // Lookup in flight, aligned with the filter pipeline
  typedef struct packed {
    logic               valid;
    trk_t               trk;
    txn_e               txn;
    line_addr_t         line;
    port_t              port;
    id_t                id;
    logic               excl;
    logic               full_line;
    logic [SF_WAYS-1:0] sent_mask;
  } lkp_info_t;

  // Recent lock taken by a decision
  typedef struct packed {
    logic    valid;
    sf_set_t set;
    sf_way_t way;
  } lock_note_t;

  // Miss waiting for its victim check
  typedef struct packed {
    logic       valid;
    trk_t       trk;
    txn_e       txn;
    logic       excl;
    logic       rebuild;
    logic       lost_poison;
    line_addr_t line;
    port_t      port;
    sf_way_t    way;
    sf_entry_t  victim;
  } victim_t;

  // Fault before it is expanded into a syndrome. The event named after the request is valid
  // on its own, and each snooped port in the mask raises one SNOOP_PROTOCOL of the tracker.
  typedef struct packed {
    logic      valid;
    syn_e      code;
    chan_e     chan;
    trk_t      trk;
    ace_mask_t snooped;
  } flt_note_t;

  // Allocation of one tracker, by the arbiter or by a back-invalidation
  typedef struct packed {
    txn_e              txn;
    line_addr_t        line;
    port_t             port;
    slot_t             slot;
    id_t               id;
    logic [PROT_W-1:0] prot;
    logic              excl;
    logic              full_line;
    logic              pred_valid;
    trk_t              pred;
    logic              bypass;
    trk_t              bypass_target;
    logic              lkp_direct;
    ace_mask_t         targets;
    logic              owner_unique;
  } trk_alloc_t;

  // Outcome of a decision for one tracker
  typedef struct packed {
    trk_t                   trk;
    logic                   replay;
    logic                   avoid;
    logic                   avoid_clear;
    logic                   hold;
    logic                   lkp_done;
    logic                   snp_done;
    logic                   lock;
    sf_way_t                way;
    logic                   unlock;
    logic                   snoop;
    logic                   snoop_direct;
    snp_e                   snoop_type;
    ace_mask_t              targets;
    ace_mask_t              hit_presence;
    logic                   hit_owner_unique;
    logic                   hit_poison;
    logic                   rebuild;
    logic                   reinstall;
    logic                   handover;
    line_addr_t             line;
    logic                   mem_rd;
    logic                   mem_rd_direct;
    logic                   mem_wr;
    logic                   upd;
    logic                   upd_after_wr;
    ace_mask_t              presence;
    logic                   owner_unique;
    logic                   poison;
    logic                   touch;
    logic                   cpl;
    logic                   cpl_direct;
    logic                   cpl_hold_io;
    logic                   cpl_on_data;
    logic                   cpl_at_last;
    logic                   cpl_shared_dyn;
    logic [RRESP_ACE_W-1:0] resp;
    logic                   has_data;
    logic                   exokay;
    ace_mask_t              wpend_wait;
    logic                   done;
  } trk_cmd_t;

  // State of one tracker as seen by the shared logic
  typedef struct packed {
    logic                   valid;
    txn_e                   txn;
    line_addr_t             line;
    port_t                  port;
    slot_t                  slot;
    id_t                    id;
    logic [PROT_W-1:0]      prot;
    logic                   excl;
    logic                   exokay;
    logic                   full_line;
    logic                   is_mu;
    logic                   is_evict;
    logic                   write_open;
    logic                   tail;
    logic                   holds;
    logic                   wait_pred;
    logic                   bypass;
    logic                   bypass_done;
    logic                   lock;
    sf_way_t                lock_way;
    logic [SF_WAYS-1:0]     avoid;
    ace_mask_t              wpend_wait;
    ace_mask_t              ahead_wb;
    ace_mask_t              ahead_wc;
    snp_e                   snoop_type;
    ace_mask_t              targets;
    ace_mask_t              hit_presence;
    logic                   hit_owner_unique;
    logic                   hit_poison;
    logic                   rebuild;
    logic                   alt_valid;
    logic                   alt_tail;
    line_addr_t             alt_line;
    line_addr_t             upd_line;
    ace_mask_t              cancel_hit;
    ace_mask_t              upd_presence;
    logic                   upd_owner_unique;
    logic                   upd_poison;
    logic                   upd_touch;
    logic                   cpl_on_data;
    logic                   cpl_at_last;
    logic [RRESP_ACE_W-1:0] cpl_resp;
    logic                   cpl_has_data;
    logic                   req_lkp;
    logic                   req_snp;
    logic                   req_rd;
    logic                   req_wr;
    logic                   req_upd;
    logic                   req_cpl;
    logic                   req_retire;
    logic                   req_clr;
    logic                   snp_open;
    logic                   bydone;
    trk_t                   bydone_target;
    logic                   bydone_err;
    logic                   bydone_keep;
  } trk_state_t;

  // Filter write queued by a tracker
  typedef struct packed {
    logic      need;
    ace_mask_t presence;
    logic      owner_unique;
    logic      poison;
    logic      touch;
  } trk_upd_t;

  // Queue steps and write-pending wait of one tracker as seen by the rest of its entry
  typedef struct packed {
    logic                   need_snp;
    logic                   snp_busy;
    logic                   need_rd;
    logic                   rd_busy;
    logic                   need_wr;
    logic                   wr_busy;
    trk_upd_t               upd;
    logic                   upd_busy;
    logic                   upd_alt;
    logic                   io_busy;
    logic                   cpl_on_data;
    logic                   cpl_at_last;
    logic [RRESP_ACE_W-1:0] cpl_resp;
    logic                   cpl_has_data;
    logic                   b_acked;
    logic                   ack_wait;
    logic                   port_idle;
    logic                   req_rd;
    logic                   req_wr;
    logic                   req_upd;
    logic                   req_cpl;
    ace_mask_t              wpend_wait;
    ace_mask_t              cancel_hit;
    logic                   wait_event;
    logic                   wait_done;
    logic                   wait_fail;
    logic                   bydone;
    logic                   bydone_err;
    logic                   clr_pending;
  } trk_queue_t;

  // Port bit of an ACE requester, zero for ACE-Lite
  function automatic ace_mask_t port_mask(port_t port);
    return (port < PORT_W'(NUM_ACE)) ? ace_mask_t'(1) << port[1:0] : '0;
  endfunction

  // Lowest ACE port of a mask, port 0 for an empty mask
  function automatic port_t mask_port(ace_mask_t mask);
    port_t port;
    port = '0;
    for (int p = NUM_ACE - 1; p >= 0; p--) begin
      if (mask[p]) port = PORT_W'(p);
    end
    return port;
  endfunction

  // Field extractors read part of their argument
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic sf_set_t line_set(line_addr_t line);
    return line[SF_SET_W:1];
  endfunction

  function automatic sf_tag_t line_tag(line_addr_t line);
    return line[LINE_ADDR_W-1-:SF_TAG_W];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Reads that add the requester to the filter
  function automatic logic txn_is_read_shared(txn_e txn);
    return txn inside {TXN_READ_CLEAN, TXN_READ_NOT_SHARED_DIRTY, TXN_READ_SHARED};
  endfunction

  // Types whose data comes from a port write buffer
  function automatic logic txn_has_wdata(txn_e txn);
    return txn inside {TXN_WRITE_NO_SNOOP, TXN_WRITE_UNIQUE, TXN_WRITE_LINE_UNIQUE,
                       TXN_WRITE_BACK, TXN_WRITE_CLEAN, TXN_WRITE_EVICT};
  endfunction

  // Types that enter the requester in the filter and take a way on a miss
  function automatic logic txn_wants_way(txn_e txn);
    return txn inside {TXN_READ_CLEAN, TXN_READ_NOT_SHARED_DIRTY, TXN_READ_SHARED,
                       TXN_READ_UNIQUE, TXN_CLEAN_UNIQUE, TXN_MAKE_UNIQUE};
  endfunction

  // Types whose snoop removes every snooped copy
  function automatic logic txn_invalidates(txn_e txn);
    return txn inside {TXN_READ_UNIQUE, TXN_CLEAN_UNIQUE, TXN_MAKE_UNIQUE, TXN_CLEAN_INVALID,
                       TXN_MAKE_INVALID, TXN_WRITE_NO_SNOOP, TXN_WRITE_UNIQUE,
                       TXN_WRITE_LINE_UNIQUE, TXN_BACK_INVAL};
  endfunction

  // Types that snoop, so a miss in a degraded set is rebuilt by a broadcast
  function automatic logic txn_rebuilds(txn_e txn);
    return !(txn inside {TXN_READ_NO_SNOOP, TXN_WRITE_NO_SNOOP, TXN_WRITE_BACK, TXN_WRITE_CLEAN,
                         TXN_WRITE_EVICT, TXN_EVICT, TXN_BACK_INVAL});
  endfunction

  // Snoop sent to the other holders, written as a priority chain so that synthesis builds no ROM.
  // An exclusive ReadOnce snoops with ReadShared, so that a later store needs a unique grant.
  function automatic snp_e txn_snoop(txn_e txn, logic excl);
    snp_e snoop;
    snoop = SNP_READ_ONCE;
    if (txn == TXN_READ_ONCE && excl) snoop = SNP_READ_SHARED;
    if (txn == TXN_READ_SHARED) snoop = SNP_READ_SHARED;
    if (txn == TXN_READ_CLEAN) snoop = SNP_READ_CLEAN;
    if (txn == TXN_READ_NOT_SHARED_DIRTY) snoop = SNP_READ_NOT_SHARED_DIRTY;
    if (txn == TXN_READ_UNIQUE) snoop = SNP_READ_UNIQUE;
    if (txn == TXN_CLEAN_SHARED) snoop = SNP_CLEAN_SHARED;
    if (txn inside {TXN_CLEAN_UNIQUE, TXN_CLEAN_INVALID, TXN_WRITE_UNIQUE, TXN_BACK_INVAL}) begin
      snoop = SNP_CLEAN_INVALID;
    end
    if (txn inside {TXN_MAKE_UNIQUE, TXN_MAKE_INVALID, TXN_WRITE_NO_SNOOP, TXN_WRITE_LINE_UNIQUE})
    begin
      snoop = SNP_MAKE_INVALID;
    end
    return snoop;
  endfunction

  // Exclusive reads that return EXOKAY whatever the monitors hold
  function automatic logic txn_excl_read(txn_e txn);
    return txn inside {TXN_READ_NO_SNOOP, TXN_READ_ONCE, TXN_READ_CLEAN, TXN_READ_SHARED};
  endfunction

  // Types whose serialization clears every monitor of the line, writes only when performed
  function automatic logic txn_clears_monitors(txn_e txn);
    return txn inside {TXN_READ_CLEAN, TXN_READ_NOT_SHARED_DIRTY, TXN_READ_SHARED,
                       TXN_READ_UNIQUE, TXN_CLEAN_UNIQUE, TXN_MAKE_UNIQUE, TXN_MAKE_INVALID,
                       TXN_WRITE_NO_SNOOP, TXN_WRITE_UNIQUE, TXN_WRITE_LINE_UNIQUE,
                       TXN_WRITE_BACK, TXN_WRITE_CLEAN};
  endfunction

  // Index of the single set bit of a tracker vector, one OR tree per index bit
  function automatic trk_t trk_index(logic [NUM_TRK-1:0] onehot);
    trk_t               index;
    trk_t               value;
    logic [NUM_TRK-1:0] has_bit;
    for (int b = 0; b < TRK_W; b++) begin
      for (int i = 0; i < NUM_TRK; i++) begin
        value      = trk_t'(i);
        has_bit[i] = value[b];
      end
      index[b] = |(onehot & has_bit);
    end
    return index;
  endfunction

  // Set bits at and above the lowest set bit, in log2(NUM_TRK) levels of OR
  function automatic logic [NUM_TRK-1:0] trk_up_from(logic [NUM_TRK-1:0] vector);
    logic [NUM_TRK-1:0] span;
    span = vector;
    for (int shift = 1; shift < NUM_TRK; shift = shift * 2) span = span | (span << shift);
    return span;
  endfunction

  // Lowest set bit of a tracker vector
  function automatic logic [NUM_TRK-1:0] trk_lowest(logic [NUM_TRK-1:0] vector);
    return vector & ~(trk_up_from(vector) << 1);
  endfunction

  // Trackers of one line
  function automatic logic [NUM_TRK-1:0] line_match(
      logic [NUM_TRK-1:0] valid, line_addr_t [NUM_TRK-1:0] lines, line_addr_t query);
    logic [NUM_TRK-1:0] match;
    for (int i = 0; i < NUM_TRK; i++) match[i] = valid[i] && lines[i] == query;
    return match;
  endfunction

  // Tracker in one group of entries
  function automatic logic in_group(trk_t trk, trk_t group);
    return (trk >> CMD_GROUP_W) == group;
  endfunction

  // Copy of a decision for one group of entries, cleared outside that group
  function automatic trk_cmd_t group_cmd(trk_cmd_t cmd, trk_t group);
    return in_group(cmd.trk, group) ? cmd : '0;
  endfunction

  // Ways of one set locked by trackers, one OR tree per way
  function automatic logic [SF_WAYS-1:0] set_locks(logic [NUM_TRK-1:0] lock,
                                                   line_addr_t [NUM_TRK-1:0] lines,
                                                   sf_way_t [NUM_TRK-1:0] ways, sf_set_t set);
    logic [SF_WAYS-1:0] mask;
    logic [NUM_TRK-1:0] in_set;
    logic [NUM_TRK-1:0] on_way;
    for (int i = 0; i < NUM_TRK; i++) in_set[i] = lock[i] && line_set(lines[i]) == set;
    for (int w = 0; w < SF_WAYS; w++) begin
      for (int i = 0; i < NUM_TRK; i++) on_way[i] = ways[i] == sf_way_t'(w);
      mask[w] = |(in_set & on_way);
    end
    return mask;
  endfunction

endpackage
