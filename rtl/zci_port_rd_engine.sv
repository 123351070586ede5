// Port R engine

module zci_port_rd_engine
  import zci_pkg::*;
#(
    parameter  int PORT       = 0,
    parameter  int ID_BITS    = ACE_ID_W,
    parameter  int SLOTS      = ACE_RD_SLOTS + DVM_CPL_SLOTS,
    parameter  int RRESP_BITS = RRESP_ACE_W,
    localparam int SW         = $clog2(SLOTS),
    localparam int LEFT_W     = LEN_W + 1
) (
    input logic     i_clk,
    input logic     i_rst_n,
    input logic     i_quar,
    input logic     i_rd_interleave_off,
    input timeout_t i_resp_timeout,

    // New slot
    input logic                  i_al_valid,
    input logic [        SW-1:0] i_al_slot,
    input logic [LINE_OFS_W-1:0] i_al_offset,
    input logic [    SIZE_W-1:0] i_al_size,
    input logic [LINE_OFS_W-1:0] i_al_wrap,
    input logic [    LEFT_W-1:0] i_al_left,
    input logic [    RESP_W-1:0] i_al_lresp,
    input logic                  i_al_keep,

    // Answer of a barrier taken from the head of the queue
    input logic              i_bar_pop,
    input logic [    SW-1:0] i_bar_slot,
    input logic [RESP_W-1:0] i_bar_resp,

    // Slot state
    input logic [   ID_BITS-1:0] i_slot_id   [SLOTS],
    input logic [     SLOTS-1:0] i_slot_slice,
    input logic [     SLOTS-1:0] i_slot_final,
    input logic [     SLOTS-1:0] i_local,
    input logic [     SLOTS-1:0] i_has_data,
    input trk_t                  i_trk       [SLOTS],
    input logic [RRESP_BITS-1:0] i_cresp     [SLOTS],
    input logic [     SLOTS-1:0] i_pending,
    input logic [     SLOTS-1:0] i_wait,
    input logic [     SLOTS-1:0] i_cdone,
    input logic [     SLOTS-1:0] i_sent,
    input logic [     SLOTS-1:0] i_split_open,

    // Completions and line buffer notices
    input logic     [NUM_SLICES-1:0]                 i_cpl_valid,
    input cpl_t     [NUM_SLICES-1:0]                 i_cpl,
    input logic     [NUM_SLICES-1:0][LBUF_BANKS-1:0] i_note_valid,
    input rd_note_t [NUM_SLICES-1:0][LBUF_BANKS-1:0] i_note,

    // Line buffer beat reads
    output logic      o_lbr_valid,
    output lbuf_ref_t o_lbr,
    input  logic      i_lbr_ready,
    // Data always follows one cycle after the beat is accepted, so the valid is only checked
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic      i_lbr_data_valid,
    /* verilator lint_on UNUSEDSIGNAL */
    input  data_t     i_lbr_data,
    input  logic      i_lbr_err,

    // R channel
    output logic                   o_rvalid,
    input  logic                   i_rready,
    output logic  [   ID_BITS-1:0] o_rid,
    output data_t                  o_rdata,
    output logic  [RRESP_BITS-1:0] o_rresp,
    output logic                   o_rlast,

    // Progress of the slots
    output logic     [SLOTS-1:0] o_last_pick,
    output logic     [SLOTS-1:0] o_delivered_set,
    output logic                 o_done,
    output logic     [   SW-1:0] o_head_slot,
    output logic                 o_piece_free,
    output logic     [   SW-1:0] o_piece_free_slot,
    output logic                 o_r_drop,
    output logic                 o_rdone_valid,
    output trk_ref_t             o_rdone,
    output logic                 o_racc_fire,
    output logic                 o_hold_valid,
    output logic                 o_hold_load,
    output logic                 o_hold_owe,
    output logic                 o_last_queued,
    output logic     [   SW-1:0] o_last_queued_slot
);

  localparam int RDEPTH = 4;
  localparam int IDEPTH = 2;
  localparam int RCNT_W = $clog2(RDEPTH + 1);
  localparam int ICNT_W = $clog2(IDEPTH + 1);

  // Beat on its way from the pick to the R channel
  typedef struct packed {
    logic                  fetch;
    logic                  slice;
    trk_t                  trk;
    beat_t                 beat;
    logic [ID_BITS-1:0]    id;
    logic [RRESP_BITS-1:0] resp;
    logic                  rlast;
    logic                  trk_done;
    logic [SW-1:0]         slot;
    logic                  keep;
  } issue_t;

  typedef struct packed {
    logic [ID_BITS-1:0]    id;
    logic [RRESP_BITS-1:0] resp;
    logic                  rlast;
    logic                  trk_done;
    logic                  slice;
    trk_t                  trk;
    logic [SW-1:0]         slot;
    logic                  keep;
    data_t                 data;
  } r_entry_t;

  typedef struct packed {
    logic [ID_BITS-1:0]    id;
    logic [RRESP_BITS-1:0] resp;
    logic                  rlast;
    data_t                 data;
  } r_beat_t;

  // Beat state of each slot
  logic [LINE_OFS_W-1:0] off_r  [SLOTS];
  logic [    LEFT_W-1:0] left_r [SLOTS];
  logic [    SIZE_W-1:0] size_r [SLOTS];
  logic [LINE_OFS_W-1:0] wrap_r [SLOTS];
  logic [    RESP_W-1:0] lresp_r[SLOTS];
  logic [     SLOTS-1:0] keep_r;

  always_ff @(posedge i_clk) begin
    if (i_al_valid) begin
      size_r[i_al_slot]  <= i_al_size;
      wrap_r[i_al_slot]  <= i_al_wrap;
      lresp_r[i_al_slot] <= i_al_lresp;
      keep_r[i_al_slot]  <= i_al_keep;
    end
    if (i_bar_pop) lresp_r[i_bar_slot] <= i_bar_resp;
  end

  // Register the notices of this port
  // The notices come late in the cycle, so they are used one cycle after they
  // arrive to keep them off the beat pick. A notice that arrives in the
  // allocation cycle of its slot belongs to the slot's previous read and is
  // dropped here.
  logic     [NUM_SLICES-1:0][LBUF_BANKS-1:0] note_valid_r;
  rd_note_t [NUM_SLICES-1:0][LBUF_BANKS-1:0] note_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      note_valid_r <= '0;
    end else begin
      for (int s = 0; s < NUM_SLICES; s++) begin
        for (int b = 0; b < LBUF_BANKS; b++) begin
          note_valid_r[s][b] <= i_note_valid[s][b] && i_note[s][b].port == port_t'(PORT) &&
              !(i_al_valid && i_note[s][b].slot == slot_t'(i_al_slot));
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    note_r <= i_note;
  end

  // Collect the line buffer beats written for each slot
  // Notices are taken from allocation on, so one may come before or after the
  // completion. A notice of a slot's previous read comes no later than its
  // allocation cycle, so it is dropped above or cleared by the allocation.
  logic [LINE_BEATS-1:0] present_r  [SLOTS];
  logic [LINE_BEATS-1:0] present_set[SLOTS];
  logic [LINE_BEATS-1:0] present_now[SLOTS];

  always_comb begin
    for (int i = 0; i < SLOTS; i++) begin
      present_set[i] = '0;
      for (int s = 0; s < NUM_SLICES; s++) begin
        for (int b = 0; b < LBUF_BANKS; b++) begin
          if (note_valid_r[s][b] && note_r[s][b].slot == slot_t'(i)) begin
            present_set[i][note_r[s][b].beat] = 1'b1;
          end
        end
      end
      present_now[i] = present_r[i] | present_set[i];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int i = 0; i < SLOTS; i++) present_r[i] <= '0;
    end else begin
      for (int i = 0; i < SLOTS; i++) begin
        present_r[i] <= (i_al_valid && i_al_slot == SW'(i)) ? '0 : present_now[i];
      end
    end
  end

  // Offer a slot in its completion cycle, with the first beat checked against
  // the notices taken in this cycle too
  logic [SLOTS-1:0] fast_vec;
  logic [SLOTS-1:0] fast_upper;
  logic [SLOTS-1:0] fetch_vec;
  logic [SLOTS-1:0] last_vec;
  logic [SLOTS-1:0] beat_here;

  always_comb begin
    for (int i = 0; i < SLOTS; i++) begin
      beat_here[i] = present_now[i][off_r[i][LINE_OFS_W-1-:BEAT_W]];
    end
    fast_vec   = '0;
    fast_upper = '0;
    for (int s = 0; s < NUM_SLICES; s++) begin
      for (int i = 0; i < SLOTS; i++) begin
        if (i_cpl_valid[s] && !i_cpl[s].is_write && i_cpl[s].slot[SW-1:0] == SW'(i) &&
            i_pending[i] && !i_wait[i] && !i_cdone[i] && (!i_cpl[s].has_data || beat_here[i])) begin
          fast_vec[i]   = 1'b1;
          fast_upper[i] = s != 0;
        end
      end
    end
  end

  // Pick any slot whose next beat is ready
  logic [  SLOTS-1:0] cand;
  logic [  SLOTS-1:0] beat_grant;
  logic [  SLOTS-1:0] last_pick;
  logic               room;
  logic               beat_go;
  logic               lock_valid_r;
  logic [ID_BITS-1:0] lock_id_r;
  logic [ ICNT_W-1:0] iq_count;
  logic [ RCNT_W-1:0] rf_count;
  logic               p1_valid_r;
  logic [  SLOTS-1:0] held;

  always_comb begin
    for (int i = 0; i < SLOTS; i++) begin
      fetch_vec[i] = !i_local[i] && i_has_data[i];
      last_vec[i] = left_r[i] == LEFT_W'(1);
      cand[i] = i_pending[i] && !i_wait[i] && ((i_cdone[i] &&
          (!fetch_vec[i] || beat_here[i])) || fast_vec[i]);
    end

    // Without interleaving, a started burst keeps the channel to its last beat.
    // The lock names the ID, because the pieces of a split burst are separate
    // slots that the chain serves one after another.
    if (i_rd_interleave_off && lock_valid_r) begin
      for (int i = 0; i < SLOTS; i++) begin
        if (i_slot_id[i] != lock_id_r) cand[i] = 1'b0;
      end
    end

    // Hold back a split burst whose last piece is not yet in the fabric while
    // other fabric reads of the port still have beats to pick. Its later pieces
    // may need trackers or quota that only those reads can free.
    held = i_sent & i_pending & ~i_split_open;
    if (i_rd_interleave_off && !lock_valid_r && |held) begin
      for (int i = 0; i < SLOTS; i++) begin
        if (i_split_open[i]) cand[i] = 1'b0;
      end
    end
  end

  assign room = iq_count < ICNT_W'(IDEPTH) &&
      RCNT_W'(iq_count) + RCNT_W'(p1_valid_r) + rf_count < RCNT_W'(RDEPTH);
  // A grant implies a candidate, so the slot updates below need only room
  assign beat_go = room && |cand;
  assign last_pick = room ? beat_grant & last_vec : '0;
  assign o_last_pick = last_pick;

  zci_rr_pick #(
      .N(SLOTS)
  ) u_beat_pick (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_req    (cand),
      .i_advance(room),
      .o_grant  (beat_grant)
  );

  // Step the beat address of every slot, wrapping inside the line for a one-line WRAP
  logic [LINE_OFS_W-1:0] next_off[SLOTS];

  always_comb begin
    for (int i = 0; i < SLOTS; i++) begin
      logic [LINE_OFS_W-1:0] size_mask;
      size_mask = LINE_OFS_W'((7'd1 << size_r[i]) - 7'd1);
      next_off[i] = (off_r[i] & ~wrap_r[i]) |
                    (((off_r[i] & ~size_mask) + (size_mask + LINE_OFS_W'(1))) & wrap_r[i]);
    end
  end

  // Form the beat entry from the granted slot
  issue_t slot_entry [SLOTS];
  issue_t pick_entry;

  always_comb begin
    for (int i = 0; i < SLOTS; i++) begin
      slot_entry[i].slice    = i_slot_slice[i];
      slot_entry[i].beat     = off_r[i][LINE_OFS_W-1-:BEAT_W];
      slot_entry[i].id       = i_slot_id[i];
      slot_entry[i].rlast    = last_vec[i] && i_slot_final[i];
      slot_entry[i].trk_done = last_vec[i] && !i_local[i];
      slot_entry[i].slot     = SW'(i);
      slot_entry[i].keep     = keep_r[i];
      if (fast_vec[i]) begin
        slot_entry[i].fetch = i_cpl[fast_upper[i]].has_data;
        slot_entry[i].trk   = i_cpl[fast_upper[i]].trk;
        slot_entry[i].resp  = i_cpl[fast_upper[i]].resp[RRESP_BITS-1:0];
      end else begin
        slot_entry[i].fetch = fetch_vec[i];
        slot_entry[i].trk   = i_trk[i];
        slot_entry[i].resp  = i_cresp[i];
        if (i_local[i]) begin
          slot_entry[i].resp = '0;
          slot_entry[i].resp[RESP_W-1:0] = lresp_r[i];
        end
      end
    end

    // One-hot grant, so an OR tree selects the entry
    pick_entry = '0;
    for (int i = 0; i < SLOTS; i++) begin
      pick_entry = pick_entry | (beat_grant[i] ? slot_entry[i] : '0);
    end
  end

  // Update the slot that issued
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lock_valid_r <= 1'b0;
    end else begin
      if (beat_go) lock_valid_r <= i_rd_interleave_off && !(|(last_pick & i_slot_final));
    end
  end

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < SLOTS; i++) begin
      if (i_al_valid && i_al_slot == SW'(i)) begin
        off_r[i]  <= i_al_offset;
        left_r[i] <= i_al_left;
      end else if (room && beat_grant[i]) begin
        off_r[i]  <= next_off[i];
        left_r[i] <= left_r[i] - LEFT_W'(1);
      end
    end
    if (beat_go) lock_id_r <= pick_entry.id;
  end

  // Issue queue towards response return
  issue_t iq_head;
  logic   iq_valid;
  logic   iq_pop;

  zci_fifo #(
      .WIDTH($bits(issue_t)),
      .DEPTH(IDEPTH)
  ) u_iq (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (beat_go),
      .i_data (pick_entry),
      .i_pop  (iq_pop),
      .o_valid(iq_valid),
      .o_data (iq_head),
      .o_count(iq_count)
  );

  assign o_lbr_valid = iq_valid && iq_head.fetch;
  assign o_lbr.slice = iq_head.slice;
  assign o_lbr.trk = iq_head.trk;
  assign o_lbr.beat = iq_head.beat;
  assign iq_pop = iq_valid && (!iq_head.fetch || i_lbr_ready);

  // Meet the line buffer data one cycle after the beat is accepted
  // The beat number only addresses the line buffer
  /* verilator lint_off UNUSEDSIGNAL */
  issue_t p1_r;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) p1_valid_r <= 1'b0;
    else p1_valid_r <= iq_pop;
  end

  always_ff @(posedge i_clk) begin
    if (iq_pop) p1_r <= iq_head;
  end

  // R output queue
  // A memory error on a beat turns that beat into SLVERR.
  r_entry_t rf_in;
  r_entry_t rf_head;
  logic     rf_valid;
  logic     r_drop_r;
  logic     quar_r;
  logic     drop_head;
  logic     r_take;

  always_comb begin
    rf_in.id       = p1_r.id;
    rf_in.resp     = p1_r.resp;
    rf_in.rlast    = p1_r.rlast;
    rf_in.trk_done = p1_r.trk_done;
    rf_in.slice    = p1_r.slice;
    rf_in.trk      = p1_r.trk;
    rf_in.slot     = p1_r.slot;
    rf_in.keep     = p1_r.keep;
    rf_in.data     = p1_r.fetch ? i_lbr_data : '0;
    if (p1_r.fetch && i_lbr_err) rf_in.resp[RESP_W-1:0] = RESP_SLVERR;
  end

  zci_fifo #(
      .WIDTH($bits(r_entry_t)),
      .DEPTH(RDEPTH)
  ) u_rq (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (p1_valid_r),
      .i_data (rf_in),
      .i_pop  (r_take),
      .o_valid(rf_valid),
      .o_data (rf_head),
      .o_count(rf_count)
  );

  // Drop responses of a quarantined port, except the local answers given since,
  // and every response after an R acceptance timeout until the port is released
  logic    offered_r;
  logic    hold_valid_r;
  r_beat_t hold_r;
  logic    hold_load;
  logic    hold_take;
  logic    show_head;
  logic    untimed;

  assign drop_head = r_drop_r || (quar_r && !rf_head.keep);

  // Keep a beat already offered when its drop starts. It moves to the hold
  // register and leaves the queue as dropped, so the beats and trackers behind
  // it drain while it waits for its handshake.
  assign show_head = !hold_valid_r && rf_valid && (!drop_head || offered_r);
  assign hold_load = !hold_valid_r && rf_valid && drop_head && offered_r && !i_rready;
  assign hold_take = hold_valid_r && i_rready;
  assign r_take = rf_valid && (drop_head || (!hold_valid_r && i_rready));
  assign untimed = hold_valid_r ? quar_r || r_drop_r || !rf_valid :
      rf_valid && drop_head && offered_r;

  assign o_rvalid = hold_valid_r || show_head;
  assign o_rid = hold_valid_r ? hold_r.id : rf_head.id;
  assign o_rdata = hold_valid_r ? hold_r.data : rf_head.data;
  assign o_rresp = hold_valid_r ? hold_r.resp : rf_head.resp;
  assign o_rlast = hold_valid_r ? hold_r.rlast : rf_head.rlast;
  assign o_done = r_take && rf_head.rlast;
  assign o_head_slot = rf_head.slot;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      offered_r    <= 1'b0;
      hold_valid_r <= 1'b0;
    end else begin
      offered_r <= o_rvalid && !i_rready;
      if (hold_load) hold_valid_r <= 1'b1;
      else if (hold_take) hold_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (hold_load) begin
      hold_r.id    <= rf_head.id;
      hold_r.resp  <= rf_head.resp;
      hold_r.rlast <= rf_head.rlast;
      hold_r.data  <= rf_head.data;
    end
  end

  // Report the last beat of a slot entering the R queue
  assign o_last_queued      = p1_valid_r && p1_r.rlast;
  assign o_last_queued_slot = p1_r.slot;

  // A held last beat taken outside the drop owes the RACK of a retired read
  assign o_hold_valid       = hold_valid_r;
  assign o_hold_load        = hold_load;
  assign o_hold_owe         = hold_take && hold_r.rlast && !quar_r && !r_drop_r;

  // Mark a slot delivered when its last beat is taken, the last beat of a
  // piece before the last one of a split included
  always_comb begin
    o_delivered_set = '0;
    if (r_take && (rf_head.rlast || rf_head.trk_done)) o_delivered_set[rf_head.slot] = 1'b1;
  end

  // Free a piece before the last one of a split when its last beat is taken.
  // Its tracker sends notices until it hears of that beat, so the slot must not
  // be reused any earlier.
  logic          piece_free_r;
  logic [SW-1:0] piece_free_slot_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) piece_free_r <= 1'b0;
    else piece_free_r <= r_take && rf_head.trk_done && !rf_head.rlast;
  end

  always_ff @(posedge i_clk) begin
    if (r_take) piece_free_slot_r <= rf_head.slot;
  end

  assign o_piece_free = piece_free_r;
  assign o_piece_free_slot = piece_free_slot_r;

  // Tell the tracker that the data went out
  logic     rdone_valid_r;
  trk_ref_t rdone_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) rdone_valid_r <= 1'b0;
    else rdone_valid_r <= r_take && rf_head.trk_done;
  end

  always_ff @(posedge i_clk) begin
    if (r_take && rf_head.trk_done) begin
      rdone_r.slice <= rf_head.slice;
      rdone_r.trk   <= rf_head.trk;
    end
  end

  assign o_rdone_valid = rdone_valid_r;
  assign o_rdone = rdone_r;

  // R acceptance timeout
  // A held beat is timed only after the release and while a beat waits behind
  // it, so a master that never takes it cannot stall the port's new reads, and
  // an idle master that keeps RREADY low after its reset is not caught.
  zci_port_wait u_racc (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_wait   (o_rvalid && !i_rready && !untimed),
      .i_timeout(i_resp_timeout),
      .o_fire   (o_racc_fire)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      r_drop_r <= 1'b0;
      quar_r   <= 1'b0;
    end else begin
      quar_r <= i_quar;
      if (o_racc_fire) r_drop_r <= 1'b1;
      else if (quar_r && !i_quar) r_drop_r <= 1'b0;
    end
  end

  assign o_r_drop = r_drop_r;

`ifndef SYNTHESIS
  a_lbr_data_timing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_lbr_data_valid == (p1_valid_r && p1_r.fetch));
  a_lbr_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_lbr_valid && !i_lbr_ready |=> o_lbr_valid && $stable(
      o_lbr
  ));
  a_fetch_present :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   beat_go && pick_entry.fetch |-> (beat_grant & beat_here) != '0);
  a_r_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_rvalid && !i_rready |=> o_rvalid && $stable(
      o_rdata
  ) && $stable(
      o_rid
  ) && $stable(
      o_rresp
  ) && $stable(
      o_rlast
  ));
  a_hold_dropped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) hold_load |-> r_take && drop_head);
  a_hold_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) hold_valid_r |-> !hold_load);
  a_pick_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   beat_go |-> (beat_grant & i_pending & ~i_wait) != '0);
  a_interleave_off :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_rd_interleave_off && lock_valid_r && beat_go |-> pick_entry.id == lock_id_r);
  a_split_lock_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_rd_interleave_off && !lock_valid_r && beat_go && |(beat_grant & i_split_open)
                   |-> held == '0);
`endif

endmodule
