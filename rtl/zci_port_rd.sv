// Port read channel

module zci_port_rd
  import zci_pkg::*;
#(
    parameter int PORT = 0,
    parameter bit LITE = 1'b0,
    parameter int ID_BITS = ACE_ID_W,
    parameter int SLOTS = ACE_RD_SLOTS + DVM_CPL_SLOTS,
    parameter int RRESP_BITS = RRESP_ACE_W,
    localparam int SW = $clog2(SLOTS)
) (
    input logic     i_clk,
    input logic     i_rst_n,
    input logic     i_init_done,
    input logic     i_enable,
    input logic     i_quar,
    input logic     i_rd_interleave_off,
    input timeout_t i_ack_timeout,
    input timeout_t i_resp_timeout,
    input logic     i_flt_room,

    input  logic                  i_arvalid,
    output logic                  o_arready,
    input  logic  [  ID_BITS-1:0] i_arid,
    input  addr_t                 i_araddr,
    input  logic  [    LEN_W-1:0] i_arlen,
    input  logic  [   SIZE_W-1:0] i_arsize,
    input  logic  [  BURST_W-1:0] i_arburst,
    input  logic                  i_arlock,
    input  logic  [   PROT_W-1:0] i_arprot,
    input  logic  [    QOS_W-1:0] i_arqos,
    input  logic  [ARSNOOP_W-1:0] i_arsnoop,
    input  logic  [ DOMAIN_W-1:0] i_ardomain,
    input  logic  [    BAR_W-1:0] i_arbar,

    output logic                   o_rvalid,
    input  logic                   i_rready,
    output logic  [   ID_BITS-1:0] o_rid,
    output data_t                  o_rdata,
    output logic  [RRESP_BITS-1:0] o_rresp,
    output logic                   o_rlast,
    input  logic                   i_rack,

    output logic o_req_valid,
    output req_t o_req,
    input  logic i_req_ready,

    input logic [NUM_SLICES-1:0] i_cpl_valid,
    input cpl_t [NUM_SLICES-1:0] i_cpl,

    input  logic      [NUM_SLICES-1:0][NUM_TRK*LINE_BEATS-1:0] i_lb_beat_valid,
    output logic                                               o_lbr_valid,
    output lbuf_ref_t                                          o_lbr,
    input  logic                                               i_lbr_ready,
    // Data always follows one cycle after the beat is accepted, so the valid is only checked
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                                               i_lbr_data_valid,
    /* verilator lint_on UNUSEDSIGNAL */
    input  data_t                                              i_lbr_data,
    input  logic                                               i_lbr_err,

    output logic     o_rdone_valid,
    output trk_ref_t o_rdone,
    output logic     o_rack_valid,
    output trk_ref_t o_rack,
    output logic     o_drained,

    // An ACE-Lite port takes no barriers or DVM messages
    /* verilator lint_off UNUSEDSIGNAL */
    output logic     o_bar_ready,
    input  logic     i_bar_done,
    output logic     o_dvm_valid,
    output dvm_req_t o_dvm,
    input  logic     i_dvm_ready,
    input  logic     i_dvm_done,
    output logic     o_dvm_cpl,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic [2:0] o_flt_valid,
    output flt_t [2:0] o_flt
);

  localparam int RDEPTH = 4;
  localparam int IDEPTH = 2;
  localparam int RCNT_W = $clog2(RDEPTH + 1);
  localparam int ICNT_W = $clog2(IDEPTH + 1);
  localparam int PCNT_W = $clog2(SLOTS + 1);
  localparam int LEFT_W = LEN_W + 1;
  localparam int SPAN_W = LINE_OFS_W + 1;
  localparam int PIECE_W = 7;
  localparam int NORMAL_SLOTS = LITE ? SLOTS : SLOTS - DVM_CPL_SLOTS;
  localparam int NCNT_W = $clog2(SLOTS + 1);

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

  // Burst span up to the end of the line, in beats
  function automatic logic [SPAN_W-1:0] beats_to_line_end(logic [LINE_OFS_W-1:0] offset,
                                                          logic [SIZE_W-1:0] size);
    logic [LINE_OFS_W-1:0] aligned;
    aligned = offset & ~LINE_OFS_W'((7'd1 << size) - 7'd1);
    return (SPAN_W'(LINE_BYTES) - SPAN_W'(aligned)) >> size;
  endfunction

  // Request checker
  txn_e               chk_txn;
  logic               chk_local;
  logic [ RESP_W-1:0] chk_resp;
  syn_e               chk_syn;
  logic               chk_one_beat;
  logic [PIECE_W-1:0] chk_pieces;
  // Reads carry no W data
  /* verilator lint_off UNUSEDSIGNAL */
  logic               chk_no_wdata;
  /* verilator lint_on UNUSEDSIGNAL */

  zci_port_check #(
      .LITE (LITE),
      .WRITE(1'b0)
  ) u_check (
      .i_enable  (i_enable),
      .i_snoop   (i_arsnoop),
      .i_domain  (i_ardomain),
      .i_bar     (i_arbar),
      .i_lock    (i_arlock),
      .i_offset  (i_araddr[LINE_OFS_W-1:0]),
      .i_line    (i_araddr[11:LINE_OFS_W]),
      .i_len     (i_arlen),
      .i_size    (i_arsize),
      .i_burst   (i_arburst),
      .o_txn     (chk_txn),
      .o_local   (chk_local),
      .o_resp    (chk_resp),
      .o_syn     (chk_syn),
      .o_one_beat(chk_one_beat),
      .o_no_wdata(chk_no_wdata),
      .o_pieces  (chk_pieces)
  );

  // Slot contents
  addr_t                             addr_r           [SLOTS];
  logic  [   ID_BITS-1:0]            id_r             [SLOTS];
  txn_e                              txn_r            [SLOTS];
  logic  [     QOS_W-1:0]            qos_r            [SLOTS];
  logic  [    PROT_W-1:0]            prot_r           [SLOTS];
  logic  [    RESP_W-1:0]            lresp_r          [SLOTS];
  logic  [    SIZE_W-1:0]            size_r           [SLOTS];
  logic  [LINE_OFS_W-1:0]            off_r            [SLOTS];
  logic  [LINE_OFS_W-1:0]            wrap_r           [SLOTS];
  logic  [    LEFT_W-1:0]            left_r           [SLOTS];
  trk_t                              trk_r            [SLOTS];
  logic  [RRESP_BITS-1:0]            cresp_r          [SLOTS];
  logic  [LINE_BEATS-1:0]            present_r        [SLOTS];
  logic  [     SLOTS-1:0]            local_r;
  logic  [     SLOTS-1:0]            excl_r;
  logic  [     SLOTS-1:0]            final_r;
  logic  [     SLOTS-1:0]            keep_r;
  logic  [     SLOTS-1:0]            has_data_r;
  logic  [     SLOTS-1:0]            sent_r;
  logic  [     SLOTS-1:0]            sent_set;
  logic  [     SLOTS-1:0]            delivered_r;
  logic  [     SLOTS-1:0]            delivered_set;
  logic  [     SLOTS-1:0]            split_open_r;
  logic  [     SLOTS-1:0]            slice_vec;
  logic  [        SW-1:0]            head_slot;

  // New slot, from the AR or from the read split
  logic                              al_valid;
  logic                              al_local;
  logic                              al_held;
  logic                              al_bar;
  logic                              al_excl;
  addr_t                             al_addr;
  logic  [   ID_BITS-1:0]            al_id;
  txn_e                              al_txn;
  logic  [     QOS_W-1:0]            al_qos;
  logic  [    PROT_W-1:0]            al_prot;
  logic  [    SIZE_W-1:0]            al_size;
  logic  [LINE_OFS_W-1:0]            al_wrap;
  logic  [    LEFT_W-1:0]            al_left;
  logic                              al_final;

  // Slot table
  logic                              arready_r;
  logic                              ar_hs;
  logic                              ar_port_txn;
  logic                              al_normal;
  logic                              free_normal;
  logic                              normal_room;
  logic                              normal_room_nxt;
  logic                              offer_cpl;
  logic  [    NCNT_W-1:0]            normal_cnt_r;
  logic  [    NCNT_W-1:0]            normal_cnt_nxt;
  logic                              free_valid;
  logic  [        SW-1:0]            free_slot;
  logic                              free_next;
  logic  [     SLOTS-1:0]            alloc_match;
  logic  [     SLOTS-1:0]            query_match;
  logic  [     SLOTS-1:0]            done_set;
  logic  [     SLOTS-1:0]            cpl_set;
  logic  [     SLOTS-1:0]            held_done_set;
  // The read side keeps same-ID order itself, so the table's pick is unused
  /* verilator lint_off UNUSEDSIGNAL */
  logic                              pick_unused;
  logic  [        SW-1:0]            pick_slot_unused;
  logic                              fast_unused;
  logic  [        SW-1:0]            fast_slot_unused;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                              free_go;
  logic  [        SW-1:0]            free_sel;
  logic  [     SLOTS-1:0]            free_pend_r;
  logic  [     SLOTS-1:0]            free_pend_nxt;
  logic  [     SLOTS-1:0]            busy;
  // Reads are presented in order, so no age matrix is kept
  /* verilator lint_off UNUSEDSIGNAL */
  logic  [     SLOTS-1:0][SLOTS-1:0] older_unused;
  /* verilator lint_on UNUSEDSIGNAL */

  assign ar_hs = i_arvalid && arready_r;

  zci_slot_table #(
      .SLOTS  (SLOTS),
      .ID_BITS(ID_BITS),
      .AGE    (1'b0),
      .EARLY  (1'b0),
      .ORDER  (1'b0)
  ) u_slots (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_alloc       (al_valid),
      .i_alloc_id    (al_id),
      .i_alloc_done  (al_local && !al_held),
      .o_free_valid  (free_valid),
      .o_free_slot   (free_slot),
      .o_free_next   (free_next),
      .o_alloc_match (alloc_match),
      .i_query_id    (id_r[head_slot]),
      .o_query_match (query_match),
      .i_done_set    (done_set),
      .o_pick_valid  (pick_unused),
      .o_pick_slot   (pick_slot_unused),
      .i_pick_take   (1'b0),
      .o_fast_valid  (fast_unused),
      .o_fast_slot   (fast_slot_unused),
      .i_fast_take   (1'b0),
      .i_release     (1'b0),
      .i_release_slot('0),
      .i_free        (free_go),
      .i_free_slot   (free_sel),
      .o_busy        (busy),
      .o_older       (older_unused)
  );

  // Read split
  // A ReadNoSnoop over several lines becomes one slot per line piece, each a
  // fabric request of its own. The pieces share the ID, so the slot chain
  // returns them in address order.
  logic                        sp_busy_r;
  logic       [   ID_BITS-1:0] sp_id_r;
  txn_e                        sp_txn_r;
  logic       [     QOS_W-1:0] sp_qos_r;
  logic       [    PROT_W-1:0] sp_prot_r;
  logic       [    SIZE_W-1:0] sp_size_r;
  line_addr_t                  sp_line_r;
  logic       [    LEFT_W-1:0] sp_left_r;
  logic                        sp_wrap_r;
  logic       [           1:0] sp_wrap_lines_r;
  logic                        sp_alloc;
  logic       [    LEFT_W-1:0] sp_beats;
  logic                        sp_last;
  line_addr_t                  sp_next_line;

  logic       [    LEFT_W-1:0] ar_total;
  logic       [    SPAN_W-1:0] ar_to_end;
  logic                        ar_multi;
  logic       [    LEFT_W-1:0] ar_first;
  logic       [LINE_OFS_W-1:0] ar_wrap;
  logic       [           1:0] ar_wrap_lines;
  line_addr_t                  ar_next_line;
  logic       [    LEFT_W-1:0] burst_bytes;

  assign burst_bytes = ({1'b0, i_arlen} + LEFT_W'(1)) << i_arsize;
  assign ar_total = chk_one_beat ? LEFT_W'(1) : LEFT_W'(i_arlen) + LEFT_W'(1);
  assign ar_to_end = beats_to_line_end(i_araddr[LINE_OFS_W-1:0], i_arsize);
  assign ar_multi = !chk_local && !i_quar && chk_pieces != PIECE_W'(1);
  assign ar_first = ar_multi && ar_total > LEFT_W'(ar_to_end) ? LEFT_W'(ar_to_end) : ar_total;
  assign ar_wrap = i_arburst == BURST_WRAP && !ar_multi ? LINE_OFS_W'(burst_bytes - LEFT_W'(1)) : '1;
  assign ar_wrap_lines = 2'(burst_bytes >> LINE_OFS_W) - 2'd1;

  // Step to the next line, wrapping inside the burst for WRAP
  function automatic line_addr_t next_line(line_addr_t line, logic wrap, logic [1:0] wrap_lines);
    line_addr_t step;
    step = line + line_addr_t'(1);
    if (wrap) step = {line[LINE_ADDR_W-1:2], (step[1:0] & wrap_lines) | (line[1:0] & ~wrap_lines)};
    return step;
  endfunction

  assign ar_next_line = next_line(
      i_araddr[ADDR_W-1:LINE_OFS_W], i_arburst == BURST_WRAP, ar_wrap_lines
  );
  assign sp_beats = sp_left_r > LEFT_W'(beats_to_line_end(
      '0, sp_size_r
  )) ? LEFT_W'(beats_to_line_end(
      '0, sp_size_r
  )) : sp_left_r;
  assign sp_last = sp_beats == sp_left_r;
  assign sp_next_line = next_line(sp_line_r, sp_wrap_r, sp_wrap_lines_r);
  assign sp_alloc = sp_busy_r && free_valid && normal_room && !ar_hs;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sp_busy_r <= 1'b0;
    end else begin
      if (ar_hs && ar_multi) sp_busy_r <= 1'b1;
      else if (sp_alloc && sp_last) sp_busy_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (ar_hs && ar_multi) begin
      sp_id_r         <= i_arid;
      sp_txn_r        <= chk_txn;
      sp_qos_r        <= i_arqos;
      sp_prot_r       <= i_arprot;
      sp_size_r       <= i_arsize;
      sp_line_r       <= ar_next_line;
      sp_left_r       <= ar_total - ar_first;
      sp_wrap_r       <= i_arburst == BURST_WRAP;
      sp_wrap_lines_r <= ar_wrap_lines;
    end else if (sp_alloc) begin
      sp_line_r <= sp_next_line;
      sp_left_r <= sp_left_r - sp_beats;
    end
  end

  // Answer barriers, DVM messages and DVM Complete in the port
  assign ar_port_txn = chk_txn inside {TXN_READ_BARRIER, TXN_DVM_MESSAGE, TXN_DVM_COMPLETE};

  // Take the new slot from the AR, else the next piece
  always_comb begin
    al_valid = ar_hs || sp_alloc;
    if (ar_hs) begin
      al_local = chk_local || i_quar || ar_port_txn;
      al_held  = !chk_local && !i_quar && chk_txn inside {TXN_READ_BARRIER, TXN_DVM_MESSAGE};
      al_bar   = !chk_local && !i_quar && chk_txn == TXN_READ_BARRIER;
      al_excl  = i_arlock;
      al_addr  = i_araddr;
      al_id    = i_arid;
      al_txn   = chk_txn;
      al_qos   = i_arqos;
      al_prot  = i_arprot;
      al_size  = i_arsize;
      al_wrap  = ar_wrap;
      al_left  = ar_first;
      al_final = !ar_multi;
    end else begin
      al_local = 1'b0;
      al_held  = 1'b0;
      al_bar   = 1'b0;
      al_excl  = 1'b0;
      al_addr  = {sp_line_r, LINE_OFS_W'(0)};
      al_id    = sp_id_r;
      al_txn   = sp_txn_r;
      al_qos   = sp_qos_r;
      al_prot  = sp_prot_r;
      al_size  = sp_size_r;
      al_wrap  = '1;
      al_left  = sp_beats;
      al_final = sp_last;
    end
  end

  always_ff @(posedge i_clk) begin
    if (al_valid) begin
      addr_r[free_slot]  <= al_addr;
      id_r[free_slot]    <= al_id;
      txn_r[free_slot]   <= al_txn;
      qos_r[free_slot]   <= al_qos;
      prot_r[free_slot]  <= al_prot;
      lresp_r[free_slot] <= i_quar ? RESP_SLVERR : chk_resp;
      size_r[free_slot]  <= al_size;
      wrap_r[free_slot]  <= al_wrap;
      local_r[free_slot] <= al_local;
      excl_r[free_slot]  <= al_excl;
      final_r[free_slot] <= al_final;
      keep_r[free_slot]  <= ar_hs && i_quar;
    end
    for (int s = 0; s < NUM_SLICES; s++) begin
      if (i_cpl_valid[s] && !i_cpl[s].is_write) begin
        trk_r[i_cpl[s].slot[SW-1:0]]      <= i_cpl[s].trk;
        cresp_r[i_cpl[s].slot[SW-1:0]]    <= i_cpl[s].resp[RRESP_BITS-1:0];
        has_data_r[i_cpl[s].slot[SW-1:0]] <= i_cpl[s].has_data;
      end
    end
  end

  always_comb begin
    cpl_set = '0;
    for (int s = 0; s < NUM_SLICES; s++) begin
      if (i_cpl_valid[s] && !i_cpl[s].is_write) cpl_set[i_cpl[s].slot[SW-1:0]] = 1'b1;
    end
    done_set = cpl_set | held_done_set;
    for (int i = 0; i < SLOTS; i++) slice_vec[i] = addr_r[i][SLICE_BIT];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sent_r      <= '0;
      delivered_r <= '0;
    end else begin
      sent_r      <= sent_r | sent_set;
      delivered_r <= delivered_r | delivered_set;
      if (al_valid) begin
        sent_r[free_slot]      <= sent_set[free_slot];
        delivered_r[free_slot] <= 1'b0;
      end
    end
  end

  // Request presentation in acceptance order
  logic              pf_push;
  logic              pf_pop;
  logic              pf_valid;
  // The queues check their own bounds
  /* verilator lint_off UNUSEDSIGNAL */
  logic [PCNT_W-1:0] pf_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic              out_free;
  logic              head_block;
  logic              new_block;
  logic              new_fabric;
  logic              bypass;
  logic              head_bar;
  logic              head_send;
  logic              bar_pop;
  logic              req_valid_r;
  req_t              req_r;

  zci_fifo #(
      .WIDTH(SW),
      .DEPTH(SLOTS)
  ) u_present (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (pf_push),
      .i_data (free_slot),
      .i_pop  (pf_pop),
      .o_valid(pf_valid),
      .o_data (head_slot),
      .o_count(pf_count)
  );

  // Hold a line-holding read while an older same-ID read is open in the other slice
  assign head_block = !LITE && txn_holds_line(
      txn_r[head_slot]
  ) && |(query_match & sent_r & ~delivered_r & (slice_vec ^{SLOTS{addr_r[head_slot][SLICE_BIT]}}));
  assign new_block = !LITE && txn_holds_line(
      al_txn
  ) && |(alloc_match & sent_r & ~delivered_r & (slice_vec ^{SLOTS{al_addr[SLICE_BIT]}}));

  // A barrier keeps its place in the order but never reaches the output
  // register, and at the head it holds every later read
  assign out_free = !req_valid_r || i_req_ready;
  assign new_fabric = al_valid && !al_local;
  assign head_bar = txn_r[head_slot] == TXN_READ_BARRIER;
  assign head_send = pf_valid && !head_bar && !head_block && out_free;
  assign pf_pop = head_send || bar_pop;
  assign bypass = new_fabric && !pf_valid && !new_block && out_free;
  assign pf_push = (new_fabric && !bypass) || al_bar;

  always_comb begin
    sent_set = '0;
    if (head_send) sent_set[head_slot] = 1'b1;
    if (bypass) sent_set[free_slot] = 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_valid_r <= 1'b0;
    end else begin
      if (head_send || bypass) req_valid_r <= 1'b1;
      else if (i_req_ready) req_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (head_send) begin
      req_r.txn  <= txn_r[head_slot];
      req_r.addr <= addr_r[head_slot];
      req_r.slot <= slot_t'(head_slot);
      req_r.id   <= id_t'(id_r[head_slot]);
      req_r.qos  <= qos_r[head_slot];
      req_r.prot <= prot_r[head_slot];
      req_r.excl <= excl_r[head_slot];
    end else if (bypass) begin
      req_r.txn  <= al_txn;
      req_r.addr <= al_addr;
      req_r.slot <= slot_t'(free_slot);
      req_r.id   <= id_t'(al_id);
      req_r.qos  <= al_qos;
      req_r.prot <= al_prot;
      req_r.excl <= al_excl;
    end
    req_r.port      <= port_t'(PORT);
    req_r.full_line <= 1'b0;
    req_r.wbuf_line <= '0;
  end

  assign o_req_valid = req_valid_r;
  assign o_req = req_r;

  // Mark the pieces of a split until its last piece is accepted
  // Requests are accepted in allocation order, so every slot sent before the
  // accepted last piece belongs to a burst that is wholly in the fabric.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      split_open_r <= '0;
    end else begin
      if (req_valid_r && i_req_ready && final_r[req_r.slot[SW-1:0]]) begin
        split_open_r <= split_open_r & ~sent_r;
      end
      if (al_valid) split_open_r[free_slot] <= !ar_hs || ar_multi;
    end
  end

  // Count open normal slots
  // A DVM Complete may take any free slot, every other read only one of
  // NORMAL_SLOTS. The AR on offer is known only when no handshake happens in
  // this cycle, so the cycle after a handshake admits normal ARs only.
  assign al_normal = al_valid && !(ar_hs && !LITE && chk_txn == TXN_DVM_COMPLETE);
  assign free_normal = free_go && !(!LITE && txn_r[free_sel] == TXN_DVM_COMPLETE);
  assign normal_cnt_nxt = normal_cnt_r + NCNT_W'(al_normal) - NCNT_W'(free_normal);
  assign normal_room = normal_cnt_r < NCNT_W'(NORMAL_SLOTS);
  assign normal_room_nxt = normal_cnt_nxt < NCNT_W'(NORMAL_SLOTS);
  assign offer_cpl = !LITE && i_arvalid && !ar_hs && chk_txn == TXN_DVM_COMPLETE;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) normal_cnt_r <= '0;
    else normal_cnt_r <= normal_cnt_nxt;
  end

  // Ready for a new AR when a slot and room for its fault event will be free.
  // While a split runs, only a DVM Complete of another ID is taken, in a cycle
  // the split gives up, so that the pieces of one ID stay back to back.
  logic split_run_nxt;

  assign split_run_nxt = (ar_hs && ar_multi) || (sp_busy_r && !(sp_alloc && sp_last));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) arready_r <= 1'b0;
    else begin
      arready_r <= i_init_done && free_next && i_flt_room &&
          (split_run_nxt ? offer_cpl && i_arid != sp_id_r : normal_room_nxt || offer_cpl);
    end
  end

  assign o_arready = arready_r;

  // Track which beats of each slot's line are in the line buffer
  // Beat valid bits only rise while a slot reads its line, so a mask one cycle
  // old never names a beat that is missing.
  trk_t trk_nxt[SLOTS];

  always_comb begin
    for (int i = 0; i < SLOTS; i++) begin
      trk_nxt[i] = trk_r[i];
      for (int s = 0; s < NUM_SLICES; s++) begin
        if (i_cpl_valid[s] && !i_cpl[s].is_write && i_cpl[s].slot[SW-1:0] == SW'(i)) begin
          trk_nxt[i] = i_cpl[s].trk;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < SLOTS; i++) begin
      present_r[i] <= i_lb_beat_valid[slice_vec[i]][{trk_nxt[i], BEAT_W'(0)}+:LINE_BEATS];
    end
  end

  // Keep same-ID order
  // A slot waits for the slot allocated before it with the same ID, and may
  // send its first beat in the cycle after that slot's last beat was picked.
  logic [SLOTS-1:0] tail_r;
  logic [SLOTS-1:0] wait_r;
  logic [SLOTS-1:0] pending_r;
  logic [SLOTS-1:0] cdone_r;
  logic [   SW-1:0] prev_r     [SLOTS];
  logic [SLOTS-1:0] last_vec;
  logic [SLOTS-1:0] last_pick;
  logic [SLOTS-1:0] tail_match;
  logic [SLOTS-1:0] alloc_vec;
  logic [SLOTS-1:0] free_vec;
  logic [   SW-1:0] tail_slot;

  always_comb begin
    alloc_vec = '0;
    free_vec  = '0;
    if (al_valid) alloc_vec[free_slot] = 1'b1;
    if (free_go) free_vec[free_sel] = 1'b1;
    tail_match = al_valid ? alloc_match & tail_r & pending_r & ~last_pick : '0;
    tail_slot  = '0;
    for (int i = 0; i < SLOTS; i++) begin
      if (tail_match[i]) tail_slot = tail_slot | SW'(i);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tail_r    <= '0;
      wait_r    <= '0;
      pending_r <= '0;
      cdone_r   <= '0;
    end else begin
      tail_r    <= (tail_r & ~tail_match & ~free_vec) | alloc_vec;
      pending_r <= (pending_r & ~last_pick) | alloc_vec;
      cdone_r   <= cdone_r | done_set;
      for (int i = 0; i < SLOTS; i++) begin
        if (last_pick[prev_r[i]]) wait_r[i] <= 1'b0;
      end
      if (al_valid) begin
        wait_r[free_slot]  <= |tail_match;
        cdone_r[free_slot] <= al_local && !al_held;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (al_valid) prev_r[free_slot] <= tail_slot;
  end

  // Barriers and DVM messages
  if (!LITE) begin : g_dvm
    logic [   SW-1:0] dvm_head_slot;
    logic [SLOTS-1:0] dvm_done_set;
    logic             fabric_idle;

    assign fabric_idle = !req_valid_r && !(|(busy & sent_r & ~cdone_r & ~local_r));

    zci_port_dvm #(
        .SLOTS(SLOTS),
        .DEPTH(NORMAL_SLOTS)
    ) u_dvm (
        .i_clk        (i_clk),
        .i_rst_n      (i_rst_n),
        .i_quar       (i_quar),
        .i_bar_push   (al_bar),
        .i_bar_head   (pf_valid && head_bar),
        .i_fabric_idle(fabric_idle),
        .o_bar_ready  (o_bar_ready),
        .i_bar_done   (i_bar_done),
        .o_bar_pop    (bar_pop),
        .i_push       (al_held && !al_bar),
        .i_push_slot  (free_slot),
        .o_head_slot  (dvm_head_slot),
        .i_head_addr  (addr_r[dvm_head_slot]),
        .i_head_prot  (prot_r[dvm_head_slot]),
        .o_dvm_valid  (o_dvm_valid),
        .o_dvm        (o_dvm),
        .i_dvm_ready  (i_dvm_ready),
        .i_dvm_done   (i_dvm_done),
        .o_done_set   (dvm_done_set)
    );

    assign held_done_set = dvm_done_set | (bar_pop ? SLOTS'(1) << head_slot : '0);
  end else begin : g_no_dvm
    assign o_bar_ready = 1'b0;
    assign bar_pop = 1'b0;
    assign o_dvm_valid = 1'b0;
    assign o_dvm = '0;
    assign held_done_set = '0;
  end

  // Report a DVM Complete in the cycle its AR is taken
  assign o_dvm_cpl = !LITE && ar_hs && !chk_local && !i_quar && chk_txn == TXN_DVM_COMPLETE;

  // Offer a slot in its completion cycle, with the first beat checked straight
  // against the line buffer, so the miss path gains no cycle
  logic [NUM_SLICES-1:0][LINE_BEATS-1:0] cpl_present;
  logic [     SLOTS-1:0]                 fast_vec;
  logic [     SLOTS-1:0]                 fast_upper;
  logic [     SLOTS-1:0]                 fetch_vec;

  always_comb begin
    for (int s = 0; s < NUM_SLICES; s++) begin
      cpl_present[s] = i_lb_beat_valid[s][{i_cpl[s].trk, BEAT_W'(0)}+:LINE_BEATS];
      if (!i_cpl[s].has_data) cpl_present[s] = '1;
    end
    fast_vec   = '0;
    fast_upper = '0;
    for (int s = 0; s < NUM_SLICES; s++) begin
      for (int i = 0; i < SLOTS; i++) begin
        if (i_cpl_valid[s] && !i_cpl[s].is_write && i_cpl[s].slot[SW-1:0] == SW'(i) &&
            pending_r[i] && !wait_r[i] && !cdone_r[i] &&
            cpl_present[s][off_r[i][LINE_OFS_W-1-:BEAT_W]]) begin
          fast_vec[i]   = 1'b1;
          fast_upper[i] = s != 0;
        end
      end
    end
  end

  // Pick any slot whose next beat is ready
  logic [  SLOTS-1:0] cand;
  logic [  SLOTS-1:0] beat_grant;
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
      fetch_vec[i] = !local_r[i] && has_data_r[i];
      last_vec[i] = left_r[i] == LEFT_W'(1);
      cand[i] = pending_r[i] && !wait_r[i] && ((cdone_r[i] &&
          (!fetch_vec[i] || present_r[i][off_r[i][LINE_OFS_W-1-:BEAT_W]])) || fast_vec[i]);
    end

    // Without interleaving, a started burst keeps the channel to its last beat.
    // The lock names the ID, because the pieces of a split burst are separate
    // slots that the chain serves one after another.
    if (i_rd_interleave_off && lock_valid_r) begin
      for (int i = 0; i < SLOTS; i++) begin
        if (id_r[i] != lock_id_r) cand[i] = 1'b0;
      end
    end

    // Hold back a split burst whose last piece is not yet in the fabric while
    // other fabric reads of the port still have beats to pick. Its later pieces
    // may need trackers or quota that only those reads can free.
    held = sent_r & pending_r & ~split_open_r;
    if (i_rd_interleave_off && !lock_valid_r && |held) begin
      for (int i = 0; i < SLOTS; i++) begin
        if (split_open_r[i]) cand[i] = 1'b0;
      end
    end
  end

  assign room = iq_count < ICNT_W'(IDEPTH) &&
      RCNT_W'(iq_count) + RCNT_W'(p1_valid_r) + rf_count < RCNT_W'(RDEPTH);
  assign beat_go = room && |cand;
  assign last_pick = beat_go ? beat_grant & last_vec : '0;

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
      slot_entry[i].slice    = slice_vec[i];
      slot_entry[i].beat     = off_r[i][LINE_OFS_W-1-:BEAT_W];
      slot_entry[i].id       = id_r[i];
      slot_entry[i].rlast    = last_vec[i] && final_r[i];
      slot_entry[i].trk_done = last_vec[i] && !local_r[i];
      slot_entry[i].slot     = SW'(i);
      slot_entry[i].keep     = keep_r[i];
      if (fast_vec[i]) begin
        slot_entry[i].fetch = i_cpl[fast_upper[i]].has_data;
        slot_entry[i].trk   = i_cpl[fast_upper[i]].trk;
        slot_entry[i].resp  = i_cpl[fast_upper[i]].resp[RRESP_BITS-1:0];
      end else begin
        slot_entry[i].fetch = fetch_vec[i];
        slot_entry[i].trk   = trk_r[i];
        slot_entry[i].resp  = cresp_r[i];
        if (local_r[i]) begin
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
  logic          piece_free_r;
  logic [SW-1:0] piece_free_slot_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lock_valid_r <= 1'b0;
      piece_free_r <= 1'b0;
    end else begin
      if (beat_go) lock_valid_r <= i_rd_interleave_off && !(|(last_pick & final_r));
      piece_free_r <= |(last_pick & ~final_r);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < SLOTS; i++) begin
      if (alloc_vec[i]) begin
        off_r[i]  <= al_addr[LINE_OFS_W-1:0];
        left_r[i] <= al_left;
      end else if (beat_go && beat_grant[i]) begin
        off_r[i]  <= next_off[i];
        left_r[i] <= left_r[i] - LEFT_W'(1);
      end
    end
    if (beat_go) lock_id_r <= pick_entry.id;
    piece_free_slot_r <= pick_entry.slot;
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
  logic     r_last_take;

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
  assign drop_head = r_drop_r || (quar_r && !rf_head.keep);
  assign o_rvalid = rf_valid && !drop_head;
  assign o_rid = rf_head.id;
  assign o_rdata = rf_head.data;
  assign o_rresp = rf_head.resp;
  assign o_rlast = rf_head.rlast;
  assign r_take = rf_valid && (i_rready || drop_head);
  assign r_last_take = r_take && rf_head.rlast;

  always_comb begin
    delivered_set = '0;
    if (r_last_take) delivered_set[rf_head.slot] = 1'b1;
  end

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
  logic racc_fire;

  zci_port_wait u_racc (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_wait   (o_rvalid && !i_rready),
      .i_timeout(i_resp_timeout),
      .o_fire   (racc_fire)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      r_drop_r <= 1'b0;
      quar_r   <= 1'b0;
    end else begin
      quar_r <= i_quar;
      if (racc_fire) r_drop_r <= 1'b1;
      else if (quar_r && !i_quar) r_drop_r <= 1'b0;
    end
  end

  // RACK order and slot release
  // A missing RACK retires the transaction at its timeout. A quarantined port,
  // or one whose responses are dropped, retires every transaction without one,
  // because the master never saw the data.
  logic              ack_fire;
  logic              ack_late;
  logic              ack_free;
  logic     [SW-1:0] ack_slot;
  logic              rack_valid_r;
  trk_ref_t          rack_r;

  zci_port_ack #(
      .SLOTS (SLOTS),
      .ACKS  (!LITE),
      .RETIRE(1'b1)
  ) u_ack (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_done     (r_last_take),
      .i_done_slot(rf_head.slot),
      .i_ack      (i_rack),
      .i_timeout  (i_ack_timeout),
      .i_flush    (i_quar || r_drop_r),
      .o_free     (ack_free),
      .o_free_slot(ack_slot),
      .o_fire     (ack_fire),
      .o_late     (ack_late)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rack_valid_r <= 1'b0;
    end else begin
      rack_valid_r <= !LITE && ack_free && !local_r[ack_slot] && txn_holds_line(txn_r[ack_slot]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (ack_free) begin
      rack_r.slice <= addr_r[ack_slot][SLICE_BIT];
      rack_r.trk   <= trk_r[ack_slot];
    end
  end

  assign o_rack_valid = rack_valid_r;
  assign o_rack = rack_r;

  // Free slots one per cycle
  // A piece before the last one of a split is freed once its last beat has
  // issued, and may meet a RACK free in the same cycle.
  always_comb begin
    free_pend_nxt = free_pend_r;
    if (ack_free) free_pend_nxt[ack_slot] = 1'b1;
    if (piece_free_r) free_pend_nxt[piece_free_slot_r] = 1'b1;
    free_sel = '0;
    for (int i = SLOTS - 1; i >= 0; i--) begin
      if (free_pend_r[i]) free_sel = SW'(i);
    end
    free_go = |free_pend_r;
    if (free_go) free_pend_nxt[free_sel] = 1'b0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) free_pend_r <= '0;
    else free_pend_r <= free_pend_nxt;
  end

  // Drained when no slot is open and no event to the trackers is pending
  assign o_drained = !(|busy) && !sp_busy_r && !rdone_valid_r && !rack_valid_r;

  // Fault events: checker, RACK timeout, R acceptance timeout
  always_comb begin
    o_flt_valid   = {racc_fire, ack_fire || ack_late, ar_hs && chk_local && !i_quar};
    o_flt[0].code = chk_syn;
    o_flt[0].port = port_t'(PORT);
    o_flt[0].id   = id_t'(i_arid);
    o_flt[0].addr = i_araddr;
    o_flt[0].chan = CHAN_AR;
    o_flt[1].code = SYN_RACK_TIMEOUT;
    o_flt[1].port = port_t'(PORT);
    o_flt[1].id   = id_t'(id_r[ack_slot]);
    o_flt[1].addr = addr_r[ack_slot];
    o_flt[1].chan = CHAN_R;
    o_flt[2].code = SYN_R_ACCEPT_TIMEOUT;
    o_flt[2].port = port_t'(PORT);
    o_flt[2].id   = id_t'(o_rid);
    o_flt[2].addr = addr_r[rf_head.slot];
    o_flt[2].chan = CHAN_R;

    // A late RACK belongs to a retired read, so its event names no ID or address
    if (ack_late) begin
      o_flt[1].code = SYN_LATE_ACK;
      o_flt[1].id   = '0;
      o_flt[1].addr = '0;
    end
  end

`ifndef SYNTHESIS
  a_ar_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ar_hs |-> free_valid);
  a_one_alloc :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(ar_hs && sp_alloc));
  a_split_cpl_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   ar_hs && sp_busy_r |-> chk_txn == TXN_DVM_COMPLETE && i_arid != sp_id_r);
  a_normal_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) normal_cnt_r <= NCNT_W'(NORMAL_SLOTS));
  a_lbr_data_timing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_lbr_data_valid == (p1_valid_r && p1_r.fetch));
  a_cpl_sent :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (cpl_set & ~(busy & sent_r)) == '0);
  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_cpl_check
    a_cpl_slice :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     (i_cpl_valid[s] && !i_cpl[s].is_write) |->
                     addr_r[i_cpl[s].slot[SW-1:0]][SLICE_BIT] == 1'(s));
  end
  a_req_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_req_valid && !i_req_ready |=> o_req_valid && $stable(
      o_req
  ));
  a_lbr_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_lbr_valid && !i_lbr_ready |=> o_lbr_valid && $stable(
      o_lbr
  ));
  a_lbr_present :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_lbr_valid |-> i_lb_beat_valid[o_lbr.slice][{
    o_lbr.trk, o_lbr.beat
  }]);
  a_r_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_rvalid && !i_rready |=> drop_head || (o_rvalid && $stable(
      o_rdata
  ) && $stable(
      o_rid
  )));
  a_fabric_supported :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_req_valid |-> txn_supported(
      o_req.txn
  ) && !txn_is_write(
      o_req.txn
  ));
  a_pick_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   beat_go |-> (beat_grant & pending_r & ~wait_r) != '0);
  a_last_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(last_pick));
  a_cpl_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (done_set & (cdone_r | ~pending_r)) == '0);
  a_wait_has_prev :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   al_valid && |tail_match |-> id_r[tail_slot] == al_id);
  a_interleave_off :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_rd_interleave_off && lock_valid_r && beat_go |-> pick_entry.id == lock_id_r);
  a_split_lock_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_rd_interleave_off && !lock_valid_r && beat_go && |(beat_grant & split_open_r)
                   |-> held == '0);
  a_no_ready_before_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_init_done |=> !o_arready);
`endif

endmodule
