// Lookup decision and victim check

module zci_trk_decide
  import zci_pkg::*;
  import zci_trk_pkg::*;
#(
    parameter int SLICE    = 0,
    parameter int TRACKERS = NUM_TRK
) (
    input logic i_clk,
    input logic i_rst_n,

    // Filter answer and the lookup it belongs to
    input logic                      i_lkp_rsp_valid,
    // The error flags are counted by the filter itself
    /* verilator lint_off UNUSEDSIGNAL */
    input sf_lkp_rsp_t               i_lkp_rsp,
    /* verilator lint_on UNUSEDSIGNAL */
    // The ID was checked against the monitors before the decision
    /* verilator lint_off UNUSEDSIGNAL */
    input lkp_info_t                 i_lkp,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic        [SF_WAYS-1:0] i_locks,
    input logic                      i_dropped,
    input logic                      i_excl_pass,

    // Trackers
    input logic       [TRACKERS-1:0] i_valid,
    input line_addr_t [TRACKERS-1:0] i_lines,
    input logic       [TRACKERS-1:0] i_lock,
    input sf_way_t    [TRACKERS-1:0] i_ways,
    input logic                      i_alloc_valid,
    input line_addr_t                i_alloc_line,
    input logic                      i_evict_room,
    input logic                      i_rd_direct_ok,
    input logic                      i_snp_direct_ok,

    // Decisions
    output logic       o_lkp_cmd_valid,
    output trk_cmd_t   o_lkp_cmd,
    output logic       o_victim_cmd_valid,
    output trk_cmd_t   o_victim_cmd,
    output logic       o_victim_pending,
    output logic       o_evict_go,
    output trk_alloc_t o_evict,
    output flt_note_t  o_flt,

    // Exclusive monitors of the decided line
    output logic o_mon_set,
    output logic o_mon_clr
);

  lock_note_t               note_lkp_r;
  lock_note_t               note_lkp_late_r;
  lock_note_t               note_victim_r;
  lock_note_t               note_lkp_nxt;
  lock_note_t               note_victim_nxt;
  logic       [SF_WAYS-1:0] locks_now;
  victim_t                  v1_r;
  victim_t                  v2_r;
  victim_t                  v1_nxt;
  logic                     v2_conflict_r;
  logic       [SF_WAYS-1:0] v2_locks_r;

  function automatic logic [SF_WAYS-1:0] note_mask(lock_note_t note, sf_set_t set);
    return (note.valid && note.set == set) ? SF_WAYS'(1) << note.way : '0;
  endfunction

  always_comb begin
    ace_mask_t hit_presence;
    logic      hit_owner_unique;
    logic      hit_poison;
    ace_mask_t requester;
    ace_mask_t others;
    sf_set_t   set;
    txn_e      txn;
    logic      dropped;
    logic      wants_way;
    logic      free_ok;
    logic      victim_ok;
    logic      hit_locked;
    logic      all_poisoned;
    logic      writer_known;
    logic      writes_memory;
    logic      rebuild;
    logic      whole_line;
    logic      keep_clean;
    logic      poisoned_hit;
    logic      rebuild_miss;
    logic      lost_miss;
    logic      clean_write;
    logic      excl_fail;
    logic      performed;

    writer_known = 1'b0;
    writes_memory = 1'b0;
    hit_presence = i_lkp_rsp.hit_entry.presence;
    hit_owner_unique = i_lkp_rsp.hit_entry.owner_unique;
    hit_poison = i_lkp_rsp.hit_entry.poison;
    txn = i_lkp.txn;
    set = line_set(i_lkp.line);
    requester = port_mask(i_lkp.port);
    others = hit_presence & ~requester;
    dropped = i_dropped;

    // Count the way that the victim check weighs in this cycle as locked. Its lock is noted only
    // from the next cycle, and a quarantine that starts after the victim's answer can show that
    // way free to this lookup.
    locks_now = i_locks | note_mask(note_lkp_r, set) | note_mask(note_lkp_late_r, set) |
        note_mask(note_victim_r, set) |
        ((v2_r.valid && line_set(v2_r.line) == set) ? SF_WAYS'(1) << v2_r.way : '0);

    whole_line = i_lkp.full_line || txn == TXN_WRITE_LINE_UNIQUE;

    // Keep a clean entry with no holder for a line that a full-line write leaves unheld in a set
    // with a lost poisoned way, because a later miss there would poison the line again.
    keep_clean = whole_line && i_lkp_rsp.lost_poison;
    rebuild_miss = i_lkp_rsp.degraded && !i_lkp_rsp.hit;

    // A line with no entry in a set whose lost way held poison may be poisoned, so a ReadNoSnoop
    // there is refused. A full-line WriteNoSnoop leaves a clean entry, so it first broadcasts
    // MakeInvalid like a WriteLineUnique, because a lost way may name a port that holds the line.
    // With every way poisoned it only writes memory and leaves no entry.
    lost_miss = rebuild_miss && i_lkp_rsp.lost_poison;
    clean_write = lost_miss && txn == TXN_WRITE_NO_SNOOP && i_lkp.full_line;
    rebuild = rebuild_miss && (txn_rebuilds(txn) || clean_write);

    // A MakeUnique clears poison, so only the other read types stop at a poisoned entry
    poisoned_hit = i_lkp_rsp.hit && hit_poison && !txn_is_write(txn) && txn != TXN_MAKE_UNIQUE;

    // Fail an exclusive CleanUnique whose requester has left the entry, or an exclusive
    // write without its monitor. Either is answered OKAY and changes nothing.
    excl_fail = i_lkp.excl && !poisoned_hit &&
        ((txn == TXN_CLEAN_UNIQUE && !(i_lkp_rsp.hit && (hit_presence & requester) != '0)) ||
         (txn inside {TXN_WRITE_NO_SNOOP, TXN_WRITE_UNIQUE} && !i_excl_pass));
    wants_way = (txn_wants_way(txn) || txn == TXN_BACK_INVAL || rebuild) &&
        !i_lkp_rsp.hit && !excl_fail;
    free_ok = i_lkp_rsp.free_valid && !locks_now[i_lkp_rsp.free_way];
    victim_ok = !i_lkp_rsp.free_valid && i_lkp_rsp.victim_valid && !locks_now[i_lkp_rsp.victim_way];

    // A hit on a locked way finds a line whose way has been given to another line, because
    // the new line's update is still queued. Replay until that lock drops, so that no update
    // of this line lands in the way after the new line's update.
    hit_locked = i_lkp_rsp.hit && locks_now[i_lkp_rsp.hit_way];

    all_poisoned = !i_lkp_rsp.free_valid && !i_lkp_rsp.victim_valid && i_lkp_rsp.no_way
                   && i_lkp.sent_mask == '0;

    o_lkp_cmd = '0;
    o_lkp_cmd.trk = i_lkp.trk;
    o_lkp_cmd_valid = i_lkp_rsp_valid && i_lkp.valid && !dropped;
    v1_nxt = '0;
    note_lkp_nxt = '0;
    performed = 1'b1;
    o_flt = '0;
    o_flt.trk = i_lkp.trk;
    o_flt.chan = CHAN_AR;

    if (i_lkp_rsp.stale || i_lkp_rsp.ecc_corrected || hit_locked
        || (wants_way && !free_ok && !victim_ok && !all_poisoned)) begin
      o_lkp_cmd.replay      = 1'b1;
      o_lkp_cmd.avoid_clear = i_lkp_rsp.no_way;
    end else begin
      o_lkp_cmd.lkp_done = 1'b1;
      o_lkp_cmd.resp     = {2'b00, RESP_OKAY};
      o_lkp_cmd.exokay   = i_lkp.excl && !excl_fail;

      if (excl_fail) begin
        o_lkp_cmd.cpl  = 1'b1;
        o_lkp_cmd.done = 1'b1;
        performed      = 1'b0;
      end else if (rebuild) begin
        // Degraded set, so snoop every other ACE port and rebuild the entry from the answers
        if (victim_ok) begin
          o_lkp_cmd.lkp_done = 1'b0;
          o_lkp_cmd.hold     = 1'b1;

          // Hold back the EXOKAY and monitor clear of an exclusive write until the victim check
          // takes the way. A replay checks the monitor again, and must find it still set.
          if (i_lkp.excl && txn_is_write(txn)) begin
            o_lkp_cmd.exokay = 1'b0;
            performed        = 1'b0;
          end

          v1_nxt.valid       = o_lkp_cmd_valid;
          v1_nxt.trk         = i_lkp.trk;
          v1_nxt.txn         = txn;
          v1_nxt.excl        = i_lkp.excl;
          v1_nxt.rebuild     = 1'b1;
          v1_nxt.lost_poison = i_lkp_rsp.lost_poison;
          v1_nxt.line        = i_lkp.line;
          v1_nxt.port        = i_lkp.port;
          v1_nxt.way         = i_lkp_rsp.victim_way;
          v1_nxt.victim      = i_lkp_rsp.victim_entry;
        end else if (all_poisoned && clean_write) begin
          o_lkp_cmd.mem_wr      = 1'b1;
          o_lkp_cmd.cpl         = 1'b1;
          o_lkp_cmd.cpl_hold_io = 1'b1;
          o_lkp_cmd.done        = 1'b1;
        end else if (all_poisoned) begin
          o_lkp_cmd.cpl  = 1'b1;
          o_lkp_cmd.resp = {2'b00, RESP_SLVERR};
          o_lkp_cmd.done = 1'b1;
          o_flt.valid    = o_lkp_cmd_valid;
          o_flt.code     = SYN_ALL_WAYS_POISONED;
        end else begin
          o_lkp_cmd.lock             = 1'b1;
          o_lkp_cmd.way              = i_lkp_rsp.free_way;
          o_lkp_cmd.snoop            = 1'b1;
          o_lkp_cmd.snoop_type       = txn_snoop(txn, i_lkp.excl);
          o_lkp_cmd.targets          = ~requester;
          o_lkp_cmd.hit_presence     = ~requester;
          o_lkp_cmd.hit_owner_unique = 1'b1;
          o_lkp_cmd.hit_poison       = i_lkp_rsp.lost_poison;
          o_lkp_cmd.rebuild          = 1'b1;
        end
      end else if (poisoned_hit) begin
        // Poisoned line
        o_lkp_cmd.cpl  = 1'b1;
        o_lkp_cmd.resp = {2'b00, RESP_SLVERR};
        o_lkp_cmd.done = 1'b1;
        o_flt.valid    = o_lkp_cmd_valid;
        o_flt.code     = SYN_POISON_READ;
      end else begin
        case (txn)
          TXN_READ_NO_SNOOP: begin
            if (lost_miss) begin
              o_lkp_cmd.cpl  = 1'b1;
              o_lkp_cmd.resp = {2'b00, RESP_SLVERR};
            end else begin
              o_lkp_cmd.mem_rd      = 1'b1;
              o_lkp_cmd.cpl_on_data = 1'b1;
              o_lkp_cmd.has_data    = 1'b1;
            end
            o_lkp_cmd.done = 1'b1;
          end

          TXN_READ_ONCE, TXN_READ_CLEAN, TXN_READ_NOT_SHARED_DIRTY, TXN_READ_SHARED,
          TXN_READ_UNIQUE, TXN_CLEAN_UNIQUE, TXN_MAKE_UNIQUE: begin
            if (i_lkp_rsp.hit && others != '0) begin
              // Snoop the other holders
              o_lkp_cmd.lock             = 1'b1;
              o_lkp_cmd.way              = i_lkp_rsp.hit_way;
              o_lkp_cmd.snoop            = 1'b1;
              o_lkp_cmd.snoop_type       = txn_snoop(txn, i_lkp.excl);
              o_lkp_cmd.targets          = others;
              o_lkp_cmd.hit_presence     = hit_presence;
              o_lkp_cmd.hit_owner_unique = hit_owner_unique;
              o_lkp_cmd.hit_poison       = hit_poison;
            end else if (wants_way && victim_ok) begin
              // Hold until the victim check
              o_lkp_cmd.lkp_done = 1'b0;
              o_lkp_cmd.hold     = 1'b1;
              v1_nxt.valid       = o_lkp_cmd_valid;
              v1_nxt.trk         = i_lkp.trk;
              v1_nxt.txn         = txn;
              v1_nxt.excl        = i_lkp.excl;
              v1_nxt.line        = i_lkp.line;
              v1_nxt.port        = i_lkp.port;
              v1_nxt.way         = i_lkp_rsp.victim_way;
              v1_nxt.victim      = i_lkp_rsp.victim_entry;
            end else if (wants_way && all_poisoned) begin
              o_lkp_cmd.cpl  = 1'b1;
              o_lkp_cmd.resp = {2'b00, RESP_SLVERR};
              o_lkp_cmd.done = 1'b1;
              o_flt.valid    = o_lkp_cmd_valid;
              o_flt.code     = SYN_ALL_WAYS_POISONED;
            end else begin
              // Read memory, and enter the requester as the only holder
              if (txn != TXN_READ_ONCE) begin
                o_lkp_cmd.lock         = 1'b1;
                o_lkp_cmd.way          = i_lkp_rsp.hit ? i_lkp_rsp.hit_way : i_lkp_rsp.free_way;
                o_lkp_cmd.upd          = 1'b1;
                o_lkp_cmd.presence     = requester;
                o_lkp_cmd.owner_unique = 1'b1;
                o_lkp_cmd.touch        = 1'b1;
              end
              if (txn_is_dataless(txn)) begin
                o_lkp_cmd.cpl = 1'b1;
              end else begin
                o_lkp_cmd.mem_rd      = 1'b1;
                o_lkp_cmd.cpl_on_data = 1'b1;
                o_lkp_cmd.has_data    = 1'b1;
              end
              o_lkp_cmd.done = 1'b1;
            end
          end

          TXN_CLEAN_SHARED, TXN_CLEAN_INVALID, TXN_MAKE_INVALID, TXN_WRITE_UNIQUE,
          TXN_WRITE_LINE_UNIQUE: begin
            if (i_lkp_rsp.hit && others != '0) begin
              // Snoop the other holders
              o_lkp_cmd.lock             = 1'b1;
              o_lkp_cmd.way              = i_lkp_rsp.hit_way;
              o_lkp_cmd.snoop            = 1'b1;
              o_lkp_cmd.snoop_type       = txn_snoop(txn, i_lkp.excl);
              o_lkp_cmd.targets          = others;
              o_lkp_cmd.hit_presence     = hit_presence;
              o_lkp_cmd.hit_owner_unique = hit_owner_unique;

              // A full-line write clears poison, so it carries the lost poison for its result
              o_lkp_cmd.hit_poison       = whole_line ? i_lkp_rsp.lost_poison : hit_poison;
            end else if (txn_is_write(txn)) begin
              // Write memory, and clear owner-unique, and poison for a whole line
              if (i_lkp_rsp.hit) begin
                o_lkp_cmd.lock         = 1'b1;
                o_lkp_cmd.way          = i_lkp_rsp.hit_way;
                o_lkp_cmd.upd          = 1'b1;
                o_lkp_cmd.upd_after_wr = 1'b1;
                o_lkp_cmd.presence     = hit_presence;
                o_lkp_cmd.owner_unique = txn == TXN_WRITE_LINE_UNIQUE && hit_owner_unique;
                o_lkp_cmd.poison       = hit_poison && !whole_line;
                if (hit_presence == '0) begin
                  o_lkp_cmd.owner_unique = (hit_owner_unique && !hit_poison) || keep_clean;
                end
              end
              o_lkp_cmd.mem_wr      = 1'b1;
              o_lkp_cmd.cpl         = 1'b1;
              o_lkp_cmd.cpl_hold_io = 1'b1;
              o_lkp_cmd.done        = 1'b1;
            end else begin
              o_lkp_cmd.cpl  = 1'b1;
              o_lkp_cmd.done = 1'b1;
            end
          end

          // A failed eviction enters its line again as poisoned, with no presence bits
          TXN_BACK_INVAL: begin
            if (i_lkp_rsp.hit) begin
              o_lkp_cmd.lock         = 1'b1;
              o_lkp_cmd.way          = i_lkp_rsp.hit_way;
              o_lkp_cmd.upd          = 1'b1;
              o_lkp_cmd.presence     = hit_presence;
              o_lkp_cmd.owner_unique = hit_owner_unique;
              o_lkp_cmd.poison       = 1'b1;
              o_lkp_cmd.done         = 1'b1;
            end else if (victim_ok) begin
              o_lkp_cmd.lkp_done = 1'b0;
              o_lkp_cmd.hold     = 1'b1;
              v1_nxt.valid       = o_lkp_cmd_valid;
              v1_nxt.trk         = i_lkp.trk;
              v1_nxt.txn         = txn;
              v1_nxt.excl        = i_lkp.excl;
              v1_nxt.line        = i_lkp.line;
              v1_nxt.port        = i_lkp.port;
              v1_nxt.way         = i_lkp_rsp.victim_way;
              v1_nxt.victim      = i_lkp_rsp.victim_entry;
            end else if (all_poisoned) begin
              o_lkp_cmd.done = 1'b1;
              o_flt.valid    = o_lkp_cmd_valid;
              o_flt.code     = SYN_ALL_WAYS_POISONED;
            end else begin
              o_lkp_cmd.lock   = 1'b1;
              o_lkp_cmd.way    = i_lkp_rsp.free_way;
              o_lkp_cmd.upd    = 1'b1;
              o_lkp_cmd.poison = 1'b1;
              o_lkp_cmd.done   = 1'b1;
            end
          end

          TXN_WRITE_NO_SNOOP: begin
            if (i_lkp_rsp.hit && hit_poison && i_lkp.full_line) begin
              o_lkp_cmd.lock         = 1'b1;
              o_lkp_cmd.way          = i_lkp_rsp.hit_way;
              o_lkp_cmd.upd          = 1'b1;
              o_lkp_cmd.upd_after_wr = 1'b1;
              o_lkp_cmd.presence     = hit_presence;
              o_lkp_cmd.owner_unique = hit_presence == '0 ? keep_clean : hit_owner_unique;
            end
            o_lkp_cmd.mem_wr      = 1'b1;
            o_lkp_cmd.cpl         = 1'b1;
            o_lkp_cmd.cpl_hold_io = 1'b1;
            o_lkp_cmd.done        = 1'b1;
          end

          // A writer that the filter no longer names lost its line to a timeout, so its
          // data is stale and is dropped rather than written over newer data.
          TXN_WRITE_BACK, TXN_WRITE_CLEAN, TXN_WRITE_EVICT, TXN_EVICT: begin
            writer_known  = i_lkp_rsp.hit && (hit_presence & requester) != '0;

            // Write only dirty data, because a WriteEvict line is clean and memory is current
            writes_memory = writer_known && txn inside {TXN_WRITE_BACK, TXN_WRITE_CLEAN};

            // A degraded set may have lost the writer's entry, and a cache flush must keep its data
            if (rebuild_miss && txn inside {TXN_WRITE_BACK, TXN_WRITE_CLEAN}) writes_memory = 1'b1;
            performed = writes_memory;
            if (writer_known) begin
              o_lkp_cmd.lock         = 1'b1;
              o_lkp_cmd.way          = i_lkp_rsp.hit_way;
              o_lkp_cmd.upd          = 1'b1;
              o_lkp_cmd.upd_after_wr = writes_memory;
              o_lkp_cmd.poison       = hit_poison;
              if (txn == TXN_WRITE_CLEAN) begin
                o_lkp_cmd.presence     = hit_presence;
                o_lkp_cmd.owner_unique = hit_owner_unique;
              end else begin
                o_lkp_cmd.presence     = others;
                o_lkp_cmd.owner_unique = hit_owner_unique && others != '0;
              end
            end
            o_lkp_cmd.mem_wr      = writes_memory;
            o_lkp_cmd.cpl         = 1'b1;
            o_lkp_cmd.cpl_hold_io = o_lkp_cmd.mem_wr;
            o_lkp_cmd.done        = 1'b1;
          end

          default: begin
            o_lkp_cmd.cpl  = 1'b1;
            o_lkp_cmd.resp = {2'b00, RESP_SLVERR};
            o_lkp_cmd.done = 1'b1;
          end
        endcase
      end
    end

    // Issue the first request straight from the decision when its queue is idle
    o_lkp_cmd.mem_rd_direct = o_lkp_cmd.mem_rd && i_rd_direct_ok;
    o_lkp_cmd.snoop_direct  = o_lkp_cmd.snoop && i_snp_direct_ok;

    if (o_lkp_cmd_valid && o_lkp_cmd.lock) begin
      note_lkp_nxt.valid = 1'b1;
      note_lkp_nxt.set   = set;
      note_lkp_nxt.way   = o_lkp_cmd.way;
    end

    // Set and clear the monitors at serialization. A miss held for its victim check is
    // already serialized, because no other tracker of its line can decide before it.
    // An exclusive read sets its monitor even when it is answered with an error.
    o_mon_set = o_lkp_cmd_valid && !o_lkp_cmd.replay && i_lkp.excl && txn_monitored(txn) &&
        !txn_is_write(txn);
    o_mon_clr = o_lkp_cmd_valid && !o_lkp_cmd.replay && txn_clears_monitors(txn) && performed;
  end

  // Victim check and back-invalidation

  line_addr_t v1_line;
  line_addr_t v2_line;
  logic       victim_clash;
  logic       victim_locked;

  assign v1_line          = {v1_r.victim.tag, line_set(v1_r.line), 1'b0} | LINE_ADDR_W'(SLICE);
  assign v2_line          = {v2_r.victim.tag, line_set(v2_r.line), 1'b0} | LINE_ADDR_W'(SLICE);
  assign o_victim_pending = v2_r.valid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      v1_r.valid <= 1'b0;
      v2_r.valid <= 1'b0;
    end else begin
      v1_r.valid <= v1_nxt.valid;
      v2_r.valid <= v1_r.valid;
    end
  end

  // Compare the victim line with every tracker, one cycle ahead of the decision
  always_ff @(posedge i_clk) begin
    {v1_r.trk, v1_r.txn, v1_r.excl, v1_r.rebuild, v1_r.lost_poison, v1_r.line, v1_r.port, v1_r.way,
     v1_r.victim} <= {
      v1_nxt.trk,
      v1_nxt.txn,
      v1_nxt.excl,
      v1_nxt.rebuild,
      v1_nxt.lost_poison,
      v1_nxt.line,
      v1_nxt.port,
      v1_nxt.way,
      v1_nxt.victim
    };
    {v2_r.trk, v2_r.txn, v2_r.excl, v2_r.rebuild, v2_r.lost_poison, v2_r.line, v2_r.port, v2_r.way,
     v2_r.victim} <= {
      v1_r.trk,
      v1_r.txn,
      v1_r.excl,
      v1_r.rebuild,
      v1_r.lost_poison,
      v1_r.line,
      v1_r.port,
      v1_r.way,
      v1_r.victim
    };
    v2_conflict_r <= |line_match(
        i_valid, i_lines, v1_line
    ) || (i_alloc_valid && i_alloc_line == v1_line);
    v2_locks_r <= set_locks(i_lock, i_lines, i_ways, line_set(v1_r.line));
  end

  always_comb begin
    sf_set_t set;
    logic    handover;
    logic    take;
    set = line_set(v2_r.line);
    handover = v2_r.txn == TXN_BACK_INVAL;
    victim_clash = v2_conflict_r || (i_alloc_valid && i_alloc_line == v2_line);
    victim_locked = v2_locks_r[v2_r.way] || note_mask(note_lkp_r, set) [v2_r.way] ||
        note_mask(note_lkp_late_r, set) [v2_r.way] || note_mask(note_victim_r, set) [v2_r.way];
    o_evict_go = v2_r.valid && !victim_clash && !victim_locked && i_evict_room && !handover;
    take = o_evict_go || (v2_r.valid && handover && !victim_clash && !victim_locked);

    o_victim_cmd_valid = v2_r.valid;
    o_victim_cmd = '0;
    o_victim_cmd.trk = v2_r.trk;
    o_victim_cmd.way = v2_r.way;
    if (!take) begin
      o_victim_cmd.replay = 1'b1;
      o_victim_cmd.avoid  = victim_clash;
    end else begin
      o_victim_cmd.lkp_done = 1'b1;
      o_victim_cmd.lock     = 1'b1;
      o_victim_cmd.upd      = 1'b1;
      if (handover) begin
        // Write the poisoned line over the victim and carry on as the victim's eviction tracker
        o_victim_cmd.poison           = 1'b1;
        o_victim_cmd.handover         = 1'b1;
        o_victim_cmd.line             = v2_line;
        o_victim_cmd.snoop            = v2_r.victim.presence != '0;
        o_victim_cmd.snoop_type       = SNP_CLEAN_INVALID;
        o_victim_cmd.targets          = v2_r.victim.presence;
        o_victim_cmd.hit_presence     = v2_r.victim.presence;
        o_victim_cmd.hit_owner_unique = v2_r.victim.owner_unique;
        o_victim_cmd.done             = v2_r.victim.presence == '0;
      end else if (v2_r.rebuild) begin
        // Clear the victim from the way at once and broadcast, and let the answers decide the entry
        o_victim_cmd.touch            = 1'b1;
        o_victim_cmd.snoop            = 1'b1;
        o_victim_cmd.snoop_type       = txn_snoop(v2_r.txn, v2_r.excl);
        o_victim_cmd.targets          = ~port_mask(v2_r.port);
        o_victim_cmd.hit_presence     = ~port_mask(v2_r.port);
        o_victim_cmd.hit_owner_unique = 1'b1;
        o_victim_cmd.hit_poison       = v2_r.lost_poison;
        o_victim_cmd.rebuild          = 1'b1;
        o_victim_cmd.exokay           = v2_r.excl;
      end else begin
        // Install the requester as the only holder, completing at once or on the memory data
        o_victim_cmd.presence     = port_mask(v2_r.port);
        o_victim_cmd.owner_unique = 1'b1;
        o_victim_cmd.touch        = 1'b1;
        o_victim_cmd.resp         = {2'b00, RESP_OKAY};
        o_victim_cmd.done         = 1'b1;
        if (txn_is_dataless(v2_r.txn)) begin
          o_victim_cmd.cpl = 1'b1;
        end else begin
          o_victim_cmd.mem_rd      = 1'b1;
          o_victim_cmd.cpl_on_data = 1'b1;
          o_victim_cmd.has_data    = 1'b1;
        end
      end
    end

    // Note the way that a taken victim locks
    note_victim_nxt = '0;
    if (take) begin
      note_victim_nxt.valid = 1'b1;
      note_victim_nxt.set   = set;
      note_victim_nxt.way   = v2_r.way;
    end

    o_evict              = '0;
    o_evict.txn          = TXN_BACK_INVAL;
    o_evict.line         = v2_line;
    o_evict.port         = PORT_W'(NUM_ACE);
    o_evict.targets      = v2_r.victim.presence;
    o_evict.owner_unique = v2_r.victim.owner_unique;
  end

  // Keep a lookup decision's lock for two cycles, because the entries apply that decision
  // one cycle late and the registered locks show it only from the second cycle on
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      note_lkp_r.valid      <= 1'b0;
      note_lkp_late_r.valid <= 1'b0;
      note_victim_r.valid   <= 1'b0;
    end else begin
      note_lkp_r.valid      <= note_lkp_nxt.valid;
      note_lkp_late_r.valid <= note_lkp_r.valid;
      note_victim_r.valid   <= note_victim_nxt.valid;
    end
  end

  always_ff @(posedge i_clk) begin
    {note_lkp_r.set, note_lkp_r.way}           <= {note_lkp_nxt.set, note_lkp_nxt.way};
    {note_lkp_late_r.set, note_lkp_late_r.way} <= {note_lkp_r.set, note_lkp_r.way};
    {note_victim_r.set, note_victim_r.way}     <= {note_victim_nxt.set, note_victim_nxt.way};
  end

`ifndef SYNTHESIS
  a_victim_untracked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_evict_go |-> line_match(
      i_valid, i_lines, v2_line
  ) == '0);
  a_victim_not_locked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_evict_go |-> !set_locks(
      i_lock, i_lines, i_ways, line_set(v2_r.line)
  ) [v2_r.way]);
  a_handover_untracked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_victim_cmd_valid && o_victim_cmd.handover |-> line_match(
      i_valid, i_lines, v2_line
  ) == '0);
  a_lkp_way_unlocked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_lkp_cmd_valid && o_lkp_cmd.lock |-> !locks_now[o_lkp_cmd.way]);
  a_answer_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_lkp_rsp_valid |-> i_lkp.valid);
  a_excl_fail_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_lkp_cmd_valid && o_lkp_cmd.lkp_done && i_lkp.excl && !o_lkp_cmd.exokay |->
                   !o_lkp_cmd.snoop && !o_lkp_cmd.mem_wr && !o_lkp_cmd.upd && !o_lkp_cmd.lock &&
                   !o_mon_clr && !o_mon_set);
  a_distinct_trackers :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_lkp_cmd_valid && o_victim_cmd_valid |-> o_lkp_cmd.trk != o_victim_cmd.trk);
`endif

endmodule
