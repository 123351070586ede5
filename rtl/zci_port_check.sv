// Port request decode and checker

module zci_port_check
  import zci_pkg::*;
#(
    parameter bit LITE = 1'b0,
    parameter bit WRITE = 1'b0,
    localparam int PAGE_LINE_W = 6,
    localparam int PIECE_W = 7
) (
    input  logic                   i_enable,
    input  logic [  ARSNOOP_W-1:0] i_snoop,
    input  logic [   DOMAIN_W-1:0] i_domain,
    // Memory and synchronization barriers are handled alike, so AxBAR[1] is not read
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [      BAR_W-1:0] i_bar,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                   i_lock,
    input  logic [ LINE_OFS_W-1:0] i_offset,
    input  logic [PAGE_LINE_W-1:0] i_line = '0,
    input  logic [      LEN_W-1:0] i_len,
    input  logic [     SIZE_W-1:0] i_size,
    input  logic [    BURST_W-1:0] i_burst,
    output txn_e                   o_txn,
    output logic                   o_local,
    output logic [     RESP_W-1:0] o_resp,
    output syn_e                   o_syn,
    output logic                   o_one_beat,
    output logic                   o_no_wdata,
    output logic [    PIECE_W-1:0] o_pieces
);

  localparam int BYTES_W = LEN_W + 8;
  localparam int PAGE_BYTES = 4096;

  logic                  legal;
  logic                  snoop_domain;
  logic                  line_type;
  logic                  coherent_part;
  logic                  allowed;
  logic                  lock_ok;
  logic                  no_burst_check;
  logic                  keep_on_disable;
  logic [   BYTES_W-1:0] total_bytes;
  logic [   BYTES_W-1:0] burst_end;
  logic [LINE_OFS_W-1:0] size_mask;
  logic [LINE_OFS_W-1:0] aligned;
  logic                  bad_form;
  logic                  whole_line;
  logic                  crosses;
  logic                  over_four_lines;
  logic                  crosses_page;
  logic [   BYTES_W-1:0] wrap_lines;
  // A burst within a 4 KB page touches at most 64 lines
  /* verilator lint_off UNUSEDSIGNAL */
  logic [   BYTES_W-1:0] incr_lines;
  /* verilator lint_on UNUSEDSIGNAL */

  // Decode AxSNOOP, AxDOMAIN and AxBAR
  assign snoop_domain = i_domain == DOMAIN_INNER || i_domain == DOMAIN_OUTER;

  always_comb begin
    legal = 1'b1;
    o_txn = WRITE ? TXN_WRITE_NO_SNOOP : TXN_READ_NO_SNOOP;
    if (i_bar[0]) begin
      o_txn = WRITE ? TXN_WRITE_BARRIER : TXN_READ_BARRIER;
      legal = i_snoop == '0 && i_domain != DOMAIN_SYSTEM;
    end else if (!WRITE) begin
      case (i_snoop)
        4'b0000: o_txn = snoop_domain ? TXN_READ_ONCE : TXN_READ_NO_SNOOP;
        4'b0001: o_txn = TXN_READ_SHARED;
        4'b0010: o_txn = TXN_READ_CLEAN;
        4'b0011: o_txn = TXN_READ_NOT_SHARED_DIRTY;
        4'b0111: o_txn = TXN_READ_UNIQUE;
        4'b1011: o_txn = TXN_CLEAN_UNIQUE;
        4'b1100: o_txn = TXN_MAKE_UNIQUE;
        4'b1110: o_txn = TXN_DVM_COMPLETE;
        4'b1111: o_txn = TXN_DVM_MESSAGE;
        4'b1000: o_txn = TXN_CLEAN_SHARED;
        4'b1001: o_txn = TXN_CLEAN_INVALID;
        4'b1101: o_txn = TXN_MAKE_INVALID;
        default: legal = 1'b0;
      endcase
      if (i_domain == DOMAIN_SYSTEM && i_snoop != 4'b0000) legal = 1'b0;
      if (i_domain == DOMAIN_NON_SHARE &&
          !(i_snoop inside {4'b0000, 4'b1000, 4'b1001, 4'b1101})) begin
        legal = 1'b0;
      end
    end else begin
      case (i_snoop[AWSNOOP_W-1:0])
        3'b000:  o_txn = snoop_domain ? TXN_WRITE_UNIQUE : TXN_WRITE_NO_SNOOP;
        3'b001:  o_txn = TXN_WRITE_LINE_UNIQUE;
        3'b010:  o_txn = TXN_WRITE_CLEAN;
        3'b011:  o_txn = TXN_WRITE_BACK;
        3'b100:  o_txn = TXN_EVICT;
        3'b101:  o_txn = TXN_WRITE_EVICT;
        default: legal = 1'b0;
      endcase
      if (i_snoop[ARSNOOP_W-1:AWSNOOP_W] != '0) legal = 1'b0;
      if (i_domain == DOMAIN_SYSTEM && i_snoop[AWSNOOP_W-1:0] != 3'b000) legal = 1'b0;
      if (i_domain == DOMAIN_NON_SHARE &&
          !(i_snoop[AWSNOOP_W-1:0] inside {3'b000, 3'b010, 3'b011, 3'b101})) begin
        legal = 1'b0;
      end
    end
  end

  // Classify the decoded type
  assign line_type = o_txn inside {TXN_READ_CLEAN, TXN_READ_NOT_SHARED_DIRTY, TXN_READ_SHARED,
                                   TXN_READ_UNIQUE, TXN_CLEAN_UNIQUE, TXN_MAKE_UNIQUE,
                                   TXN_CLEAN_SHARED, TXN_CLEAN_INVALID, TXN_MAKE_INVALID,
                                   TXN_WRITE_LINE_UNIQUE, TXN_WRITE_BACK, TXN_WRITE_CLEAN,
                                   TXN_WRITE_EVICT, TXN_EVICT};
  assign coherent_part = o_txn inside {TXN_READ_ONCE, TXN_WRITE_UNIQUE};
  assign no_burst_check = o_txn inside {TXN_DVM_COMPLETE, TXN_DVM_MESSAGE, TXN_READ_BARRIER,
                                        TXN_WRITE_BARRIER};

  // Carry barrier halves and DVM Complete on a disabled port
  // A half answered locally would pair the next barrier with the wrong half, and a
  // DVM Complete answered locally would leave a Sync waiting for its timeout.
  assign keep_on_disable = o_txn inside {TXN_READ_BARRIER, TXN_WRITE_BARRIER, TXN_DVM_COMPLETE};
  assign lock_ok = o_txn inside {TXN_READ_NO_SNOOP, TXN_READ_ONCE, TXN_READ_CLEAN,
                                 TXN_READ_SHARED, TXN_CLEAN_UNIQUE, TXN_WRITE_NO_SNOOP,
                                 TXN_WRITE_UNIQUE};
  assign allowed = !LITE || o_txn inside {TXN_READ_NO_SNOOP, TXN_READ_ONCE, TXN_CLEAN_SHARED,
                                          TXN_CLEAN_INVALID, TXN_MAKE_INVALID,
                                          TXN_WRITE_NO_SNOOP, TXN_WRITE_UNIQUE,
                                          TXN_WRITE_LINE_UNIQUE, TXN_READ_BARRIER,
                                          TXN_WRITE_BARRIER};

  // Measure the burst against the line
  assign total_bytes = BYTES_W'({1'b0, i_len} + 9'd1) << i_size;
  assign size_mask = LINE_OFS_W'((7'd1 << i_size) - 7'd1);
  assign aligned = i_offset & ~size_mask;
  assign burst_end = BYTES_W'(aligned) + total_bytes;
  assign whole_line = i_len == 8'd3 && i_size == 3'd4 &&
                      (i_burst == BURST_INCR || i_burst == BURST_WRAP) && i_offset[3:0] == '0;
  assign bad_form = i_burst == 2'b11 || i_size > 3'd4 ||
                    (i_burst == BURST_WRAP &&
                     (!(i_len inside {8'd1, 8'd3, 8'd7, 8'd15}) || (i_offset & size_mask) != '0));
  assign crosses = i_burst == BURST_WRAP ? total_bytes > BYTES_W'(LINE_BYTES)
                                         : burst_end > BYTES_W'(LINE_BYTES);
  assign over_four_lines = i_burst != BURST_WRAP && burst_end > BYTES_W'(4 * LINE_BYTES);
  assign crosses_page = i_burst == BURST_INCR &&
                        BYTES_W'({i_line, LINE_OFS_W'(0)}) + burst_end > BYTES_W'(PAGE_BYTES);

  // Count the lines the burst touches
  // Barriers and DVM requests ignore their burst fields and are one piece
  assign incr_lines = (burst_end + BYTES_W'(LINE_BYTES - 1)) >> LINE_OFS_W;
  assign wrap_lines = total_bytes >> LINE_OFS_W;
  assign o_pieces = no_burst_check ? PIECE_W'(1) :
                    i_burst == BURST_INCR ? PIECE_W'(incr_lines) :
                    i_burst == BURST_WRAP && wrap_lines > BYTES_W'(1) ? PIECE_W'(wrap_lines) :
                    PIECE_W'(1);

  // Pick the first failing check
  always_comb begin
    o_local = 1'b1;
    o_resp  = RESP_SLVERR;
    o_syn   = SYN_NONE;
    if (!i_enable && !keep_on_disable) begin
      o_syn = SYN_PORT_DISABLED;
    end else if (!legal) begin
      o_resp = RESP_DECERR;
      o_syn  = SYN_ILLEGAL_ENCODING;
    end else if (!allowed) begin
      o_resp = RESP_DECERR;
      o_syn  = SYN_TYPE_NOT_ALLOWED;
    end else if (i_lock && !lock_ok) begin
      o_resp = RESP_DECERR;
      o_syn  = SYN_LOCK_NOT_ALLOWED;
    end else if (!no_burst_check && line_type && !whole_line) begin
      o_resp = RESP_DECERR;
      o_syn  = SYN_BAD_SIZE_LEN;
    end else if (!no_burst_check && line_type && crosses) begin
      o_resp = RESP_DECERR;
      o_syn  = SYN_LINE_CROSS;
    end else if (!no_burst_check && !line_type && (bad_form || crosses_page)) begin
      o_resp = RESP_DECERR;
      o_syn  = SYN_BAD_SIZE_LEN;
    end else if (!no_burst_check && i_burst == BURST_FIXED) begin
      o_syn = SYN_FIXED_BURST;
    end else if (coherent_part && i_size != 3'd4 && i_len != '0) begin
      o_syn = SYN_NARROW_COHERENT;
    end else if (coherent_part && crosses) begin
      o_resp = RESP_DECERR;
      o_syn  = SYN_LINE_CROSS;
    end else if (WRITE && !LITE && !no_burst_check && over_four_lines) begin
      o_syn = SYN_WRITE_TOO_LONG;
    end else if (!txn_supported(o_txn) || (i_lock && crosses)) begin
      o_syn = SYN_NOT_SUPPORTED;
    end else begin
      o_local = 1'b0;
      o_resp  = RESP_OKAY;
    end
  end

  // Count response beats and write data beats
  // An illegal encoding answers ARLEN+1 beats, and a write marked as a barrier
  // brings no W data whatever its other fields say.
  assign o_one_beat = legal && txn_is_dataless(o_txn);
  assign o_no_wdata = i_bar[0] || (legal && o_txn == TXN_EVICT);

`ifndef SYNTHESIS
  // Purely combinational, so the checks are immediate.
  always_comb begin
    if (!o_local) begin
      a_carried_supported : assert (txn_supported(o_txn));
      a_carried_lock_one_line : assert (!i_lock || !crosses);
    end
    if (o_local) begin
      a_local_has_code : assert (o_syn != SYN_NONE);
    end
  end
`endif

endmodule
