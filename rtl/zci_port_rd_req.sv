// Port read requests

module zci_port_rd_req
  import zci_pkg::*;
#(
    parameter  int PORT      = 0,
    parameter  bit LITE      = 1'b0,
    parameter  int ID_BITS   = ACE_ID_W,
    parameter  int SLOTS     = ACE_RD_SLOTS + DVM_CPL_SLOTS,
    parameter  int CPL_SLOTS = DVM_CPL_SLOTS,
    localparam int SW        = $clog2(SLOTS),
    localparam int LEFT_W    = LEN_W + 1
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_init_done,
    input logic i_enable,
    input logic i_quar,
    input logic i_flt_room,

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

    output logic o_req_valid,
    output req_t o_req,
    input  logic i_req_ready,

    // Slot table
    input  logic               i_free_valid,
    input  logic [     SW-1:0] i_free_slot,
    input  logic               i_free_next,
    input  logic [  SLOTS-1:0] i_alloc_match,
    output logic [ID_BITS-1:0] o_query_id,
    input  logic [  SLOTS-1:0] i_query_match,
    input  logic [  SLOTS-1:0] i_sent,
    input  logic [  SLOTS-1:0] i_delivered,
    input  logic               i_free_go,
    input  logic [     SW-1:0] i_free_sel,

    // New slot, from the AR or from the read split
    output logic                  o_al_valid,
    output logic                  o_al_local,
    output logic                  o_al_held,
    output logic                  o_al_snp_hold,
    output logic                  o_al_bar,
    output logic                  o_al_keep,
    output logic [   ID_BITS-1:0] o_al_id,
    output logic [LINE_OFS_W-1:0] o_al_offset,
    output logic [    SIZE_W-1:0] o_al_size,
    output logic [LINE_OFS_W-1:0] o_al_wrap,
    output logic [    LEFT_W-1:0] o_al_left,
    output logic [    RESP_W-1:0] o_al_lresp,

    // Request fields of every slot
    output addr_t               o_slot_addr [SLOTS],
    output logic  [ID_BITS-1:0] o_slot_id   [SLOTS],
    output txn_e                o_slot_txn  [SLOTS],
    output logic  [ PROT_W-1:0] o_slot_prot [SLOTS],
    output logic  [  SLOTS-1:0] o_slot_final,

    // Presentation state
    output logic [SLOTS-1:0] o_sent_set,
    output logic [SLOTS-1:0] o_split_open,
    output logic             o_split_busy,
    output logic             o_bar_head,
    output logic [   SW-1:0] o_head_slot,
    input  logic             i_bar_pop,
    output logic             o_dvm_cpl,
    output logic             o_ar_local,

    // Request answered by the checker
    output logic o_flt_valid,
    output syn_e o_flt_syn
);

  localparam int PCNT_W = $clog2(SLOTS + 1);
  localparam int SPAN_W = LINE_OFS_W + 1;
  localparam int PIECE_W = 7;
  localparam int NORMAL_SLOTS = LITE ? SLOTS : SLOTS - CPL_SLOTS;
  localparam int NCNT_W = $clog2(SLOTS + 1);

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

  // Request fields of each slot
  addr_t                  addr_r      [SLOTS];
  logic  [   ID_BITS-1:0] id_r        [SLOTS];
  txn_e                   txn_r       [SLOTS];
  logic  [     QOS_W-1:0] qos_r       [SLOTS];
  logic  [    PROT_W-1:0] prot_r      [SLOTS];
  logic  [     SLOTS-1:0] final_r;
  logic  [     SLOTS-1:0] excl_r;
  logic  [     SLOTS-1:0] slice_vec;
  logic  [        SW-1:0] head_slot;

  // New slot
  logic                   al_valid;
  logic                   al_local;
  logic                   al_held;
  logic                   al_bar;
  logic                   al_excl;
  addr_t                  al_addr;
  logic  [   ID_BITS-1:0] al_id;
  txn_e                   al_txn;
  logic  [     QOS_W-1:0] al_qos;
  logic  [    PROT_W-1:0] al_prot;
  logic  [    SIZE_W-1:0] al_size;
  logic  [LINE_OFS_W-1:0] al_wrap;
  logic  [    LEFT_W-1:0] al_left;
  logic                   al_final;

  logic                   arready_r;
  logic                   ar_hs;
  logic                   ar_port_txn;

  assign ar_hs = i_arvalid && arready_r;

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
  logic                        normal_room;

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
  assign sp_alloc = sp_busy_r && i_free_valid && normal_room && !ar_hs;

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

  assign o_al_valid = al_valid;
  assign o_al_local = al_local;
  assign o_al_held  = al_held;

  // A read that fails a check holds snoops of its line until its RACK
  assign o_al_snp_hold = ar_hs && chk_local && !i_quar;
  assign o_al_bar   = al_bar;
  assign o_al_keep  = ar_hs && i_quar;
  assign o_al_id    = al_id;
  assign o_al_offset = al_addr[LINE_OFS_W-1:0];
  assign o_al_size  = al_size;
  assign o_al_wrap  = al_wrap;
  assign o_al_left  = al_left;
  assign o_al_lresp = i_quar ? RESP_SLVERR : chk_resp;

  always_ff @(posedge i_clk) begin
    if (al_valid) begin
      addr_r[i_free_slot]  <= al_addr;
      id_r[i_free_slot]    <= al_id;
      txn_r[i_free_slot]   <= al_txn;
      qos_r[i_free_slot]   <= al_qos;
      prot_r[i_free_slot]  <= al_prot;
      excl_r[i_free_slot]  <= al_excl;
      final_r[i_free_slot] <= al_final;
    end
  end

  always_comb begin
    for (int i = 0; i < SLOTS; i++) slice_vec[i] = addr_r[i][SLICE_BIT];
  end

  assign o_slot_addr  = addr_r;
  assign o_slot_id    = id_r;
  assign o_slot_txn   = txn_r;
  assign o_slot_prot  = prot_r;
  assign o_slot_final = final_r;

  // Request presentation in acceptance order
  logic              pf_push;
  logic              pf_pop;
  logic              pf_valid;
  // The queue checks its own bounds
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
  logic              req_valid_r;
  req_t              req_r;
  logic              req_final_r;

  zci_fifo #(
      .WIDTH(SW),
      .DEPTH(SLOTS)
  ) u_present (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (pf_push),
      .i_data (i_free_slot),
      .i_pop  (pf_pop),
      .o_valid(pf_valid),
      .o_data (head_slot),
      .o_count(pf_count)
  );

  assign o_query_id = id_r[head_slot];

  // Hold a line-holding read while an older same-ID read is open in the other slice
  assign head_block = !LITE && txn_holds_line(
      txn_r[head_slot]
  ) &&
      |(i_query_match & i_sent & ~i_delivered & (slice_vec ^{SLOTS{addr_r[head_slot][SLICE_BIT]}}));
  assign new_block = !LITE && txn_holds_line(
      al_txn
  ) && |(i_alloc_match & i_sent & ~i_delivered & (slice_vec ^{SLOTS{al_addr[SLICE_BIT]}}));

  // A barrier keeps its place in the order but never reaches the output
  // register, and at the head it holds every later read
  assign out_free = !req_valid_r || i_req_ready;
  assign new_fabric = al_valid && !al_local;
  assign head_bar = txn_r[head_slot] == TXN_READ_BARRIER;
  assign head_send = pf_valid && !head_bar && !head_block && out_free;
  assign pf_pop = head_send || i_bar_pop;
  assign bypass = new_fabric && !pf_valid && !new_block && out_free;
  assign pf_push = (new_fabric && !bypass) || al_bar;

  assign o_bar_head = pf_valid && head_bar;
  assign o_head_slot = head_slot;

  always_comb begin
    o_sent_set = '0;
    if (head_send) o_sent_set[head_slot] = 1'b1;
    if (bypass) o_sent_set[i_free_slot] = 1'b1;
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
      req_r.txn   <= txn_r[head_slot];
      req_r.addr  <= addr_r[head_slot];
      req_r.slot  <= slot_t'(head_slot);
      req_r.id    <= id_t'(id_r[head_slot]);
      req_r.qos   <= qos_r[head_slot];
      req_r.prot  <= prot_r[head_slot];
      req_r.excl  <= excl_r[head_slot];
      req_final_r <= final_r[head_slot];
    end else if (bypass) begin
      req_r.txn   <= al_txn;
      req_r.addr  <= al_addr;
      req_r.slot  <= slot_t'(i_free_slot);
      req_r.id    <= id_t'(al_id);
      req_r.qos   <= al_qos;
      req_r.prot  <= al_prot;
      req_r.excl  <= al_excl;
      req_final_r <= al_final;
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
  logic [SLOTS-1:0] split_open_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      split_open_r <= '0;
    end else begin
      if (req_valid_r && i_req_ready && req_final_r) split_open_r <= split_open_r & ~i_sent;
      if (al_valid) split_open_r[i_free_slot] <= !ar_hs || ar_multi;
    end
  end

  assign o_split_open = split_open_r;
  assign o_split_busy = sp_busy_r;

  // Count open normal slots
  // A DVM Complete may take any free slot, every other read only one of
  // NORMAL_SLOTS. The AR on offer is known only when no handshake happens in
  // this cycle, so the cycle after a handshake admits normal ARs only.
  logic              al_normal;
  logic              free_normal;
  logic              normal_room_nxt;
  logic              offer_cpl;
  logic [NCNT_W-1:0] normal_cnt_r;
  logic [NCNT_W-1:0] normal_cnt_nxt;

  assign al_normal = al_valid && !(ar_hs && !LITE && chk_txn == TXN_DVM_COMPLETE);
  assign free_normal = i_free_go && !(!LITE && txn_r[i_free_sel] == TXN_DVM_COMPLETE);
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
      arready_r <= i_init_done && i_free_next && i_flt_room &&
          (split_run_nxt ? offer_cpl && i_arid != sp_id_r : normal_room_nxt || offer_cpl);
    end
  end

  assign o_arready = arready_r;

  // Report a DVM Complete in the cycle after its AR is taken
  // The report is registered because the barrier and DVM unit counts it, and
  // the decode starts from the enable and quarantine inputs of the port.
  logic dvm_cpl_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) dvm_cpl_r <= 1'b0;
    else dvm_cpl_r <= !LITE && ar_hs && !chk_local && !i_quar && chk_txn == TXN_DVM_COMPLETE;
  end

  assign o_dvm_cpl   = dvm_cpl_r;

  assign o_ar_local  = chk_local;
  assign o_flt_valid = ar_hs && chk_local && !i_quar;
  assign o_flt_syn   = chk_syn;

`ifndef SYNTHESIS
  a_ar_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ar_hs |-> i_free_valid);
  a_one_alloc :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(ar_hs && sp_alloc));
  a_split_cpl_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   ar_hs && sp_busy_r |-> chk_txn == TXN_DVM_COMPLETE && i_arid != sp_id_r);
  a_port_txn_whole :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ar_hs && ar_port_txn |-> !ar_multi);
  a_normal_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) normal_cnt_r <= NCNT_W'(NORMAL_SLOTS));
  a_req_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_req_valid && !i_req_ready |=> o_req_valid && $stable(
      o_req
  ));
  a_req_final :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_req_valid |-> req_final_r == final_r[req_r.slot[SW-1:0]]);
  a_fabric_supported :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_req_valid |-> txn_supported(
      o_req.txn
  ) && !txn_is_write(
      o_req.txn
  ));
  a_no_ready_before_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_init_done |=> !o_arready);
`endif

endmodule
