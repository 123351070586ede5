# Written by make budgets from the unit netlists and the top wiring, do not edit by hand
set port_budgets {
  zci_ace_port {
    i_ar_req_ready {in 1637.6}
    i_aw_req_ready {in 1637.8}
    i_cd_ready {in 1353.2}
    i_dvm_ready {in 1808.0}
    i_lbr_data {in 1622.1}
    i_lbr_err {in 1465.1}
    i_lbr_ready {in 1557.7}
    i_quar {in 330.8}
    i_snoop_timeout {in 336.6}
    i_snp_valid {in 1241.5}
    o_ar_req {out 2040.3}
    o_ar_req_valid {out 2038.2}
    o_aw_req {out 2036.1}
    o_aw_req_valid {out 2041.8}
    o_dvm_valid {out 1911.8}
    o_lbr {out 1968.2}
    o_lbr_valid {out 1951.1}
  }
  zci_arb {
    i_ar_req {in 282.5}
    i_ar_valid {in 286.1}
    i_aw_req {in 286.1}
    i_aw_valid {in 285.1}
    i_can_alloc_mu {in 528.6}
    i_can_alloc_normal {in 447.5}
    i_lbw_ready {in 1861.9}
    i_port_next_ok {in 714.9}
    i_port_ok {in 721.7}
    o_ar_ready {out 684.4}
    o_aw_ready {out 684.2}
    o_lbw {out 1704.3}
    o_lbw_valid {out 1786.4}
  }
  zci_bar_dvm {
    i_dvm_valid {in 411.7}
    i_quar {in 330.8}
    i_snoop_timeout {in 336.6}
    o_dvm_ready {out 514.0}
  }
  zci_lbuf {
    i_mem_rd {in 528.9}
    i_mem_rd_valid {in 564.2}
    i_mem_wr {in 487.4}
    i_mem_wr_valid {in 410.6}
    i_mov_wr {in 617.7}
    i_mov_wr_valid {in 535.6}
    i_rsp_rd {in 1347.1}
    i_rsp_rd_valid {in 1212.6}
    i_snp_wr {in 741.8}
    i_snp_wr_valid {in 608.8}
    o_mem_rd_ready {out 448.3}
    o_mem_wr_ready {out 996.5}
    o_mov_wr_ready {out 460.1}
    o_rsp_rd_data {out 1600.4}
    o_rsp_rd_err {out 1836.3}
    o_rsp_rd_ready {out 1289.2}
    o_snp_wr_ready {out 1173.3}
    o_wr {out 557.0}
    o_wr_valid {out 287.0}
  }
  zci_lite_port {
    i_ar_req_ready {in 1637.6}
    i_aw_req_ready {in 1637.8}
    i_lbr_data {in 1622.1}
    i_lbr_err {in 1465.1}
    i_lbr_ready {in 1557.7}
    i_quar {in 330.8}
    o_ar_req {out 2040.3}
    o_ar_req_valid {out 2038.2}
    o_aw_req {out 2036.1}
    o_aw_req_valid {out 2042.0}
    o_lbr {out 1968.2}
    o_lbr_valid {out 1949.4}
  }
  zci_mem_if {
    i_lbr_ready {in 1873.7}
    i_lbw_ready {in 1330.7}
    o_lbr {out 1793.1}
    o_lbr_valid {out 1757.8}
    o_lbw {out 1834.6}
    o_lbw_valid {out 1912.3}
    o_rbeat_valid {out 701.9}
  }
  zci_regs {
    o_quar {out 1991.2}
    o_quota {out 2068.8}
    o_snoop_timeout {out 1985.4}
  }
  zci_resp {
    i_lb_rd_data {in 721.6}
    i_lb_rd_err {in 485.7}
    i_lb_rd_ready {in 1032.8}
    i_lbr {in 353.8}
    i_lbr_valid {in 417.3}
    o_lb_rd {out 974.9}
    o_lb_rd_valid {out 1109.4}
    o_lbr_data {out 699.9}
    o_lbr_err {out 856.9}
    o_lbr_ready {out 764.3}
  }
  zci_sf {
    i_quar {in 330.8}
  }
  zci_snp {
    i_lbw_ready {in 1148.7}
    i_quar {in 330.8}
    i_snoop_timeout {in 336.6}
    o_ac_valid {out 1080.5}
    o_cd_ready {out 968.8}
    o_lbw {out 1580.2}
    o_lbw_valid {out 1713.2}
  }
  zci_trk {
    i_lbuf_wr {in 1769.7}
    i_lbuf_wr_valid {in 2040.1}
    i_mem_rbeat_valid {in 1626.5}
    i_quota {in 253.2}
    o_can_alloc_mu {out 1800.2}
    o_can_alloc_normal {out 1881.9}
    o_port_next_ok {out 1611.0}
    o_port_ok {out 1604.2}
  }
}
