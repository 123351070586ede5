// Tracker decision without the hold flag

// No tracker logic reads the hold flag of a decision, so it is cleared here and
// every other output of the decision stage is compared.
module zci_trk_decide_cut
  import zci_pkg::*;
  import zci_trk_pkg::*;
(
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_lkp_rsp_valid,
    input  sf_lkp_rsp_t               i_lkp_rsp,
    input  lkp_info_t                 i_lkp,
    input  logic        [SF_WAYS-1:0] i_locks,
    input  logic                      i_dropped,
    input  trk_vec_t                  i_valid,
    input  line_addr_t  [NUM_TRK-1:0] i_lines,
    input  trk_vec_t                  i_lock,
    input  sf_way_t     [NUM_TRK-1:0] i_ways,
    input  logic                      i_alloc_valid,
    input  line_addr_t                i_alloc_line,
    input  logic                      i_evict_room,
    input  logic                      i_rd_direct_ok,
    input  logic                      i_snp_direct_ok,
    output logic                      o_lkp_cmd_valid,
    output trk_cmd_t                  o_lkp_cmd,
    output logic                      o_victim_cmd_valid,
    output trk_cmd_t                  o_victim_cmd,
    output logic                      o_victim_pending,
    output logic                      o_evict_go,
    output trk_alloc_t                o_evict,
    output flt_note_t                 o_flt
);

  trk_cmd_t lkp_cmd;
  trk_cmd_t victim_cmd;

  zci_trk_decide u_decide (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_lkp_rsp_valid   (i_lkp_rsp_valid),
      .i_lkp_rsp         (i_lkp_rsp),
      .i_lkp             (i_lkp),
      .i_locks           (i_locks),
      .i_dropped         (i_dropped),
      .i_valid           (i_valid),
      .i_lines           (i_lines),
      .i_lock            (i_lock),
      .i_ways            (i_ways),
      .i_alloc_valid     (i_alloc_valid),
      .i_alloc_line      (i_alloc_line),
      .i_evict_room      (i_evict_room),
      .i_rd_direct_ok    (i_rd_direct_ok),
      .i_snp_direct_ok   (i_snp_direct_ok),
      .o_lkp_cmd_valid   (o_lkp_cmd_valid),
      .o_lkp_cmd         (lkp_cmd),
      .o_victim_cmd_valid(o_victim_cmd_valid),
      .o_victim_cmd      (victim_cmd),
      .o_victim_pending  (o_victim_pending),
      .o_evict_go        (o_evict_go),
      .o_evict           (o_evict),
      .o_flt             (o_flt)
  );

  always_comb begin
    o_lkp_cmd         = lkp_cmd;
    o_lkp_cmd.hold    = 1'b0;
    o_victim_cmd      = victim_cmd;
    o_victim_cmd.hold = 1'b0;
  end

endmodule
