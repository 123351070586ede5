# Written by make budgets from the unit netlists and the top wiring, do not edit by hand
set port_budgets {
  zci_ace_port {
    i_ar_req_ready {in 1558.1}
    i_aw_req_ready {in 1592.5}
    i_cd_ready {in 1326.8}
    i_dvm_ready {in 1757.6}
    i_lbr_data {in 1513.8}
    i_lbr_err {in 1361.0}
    i_lbr_ready {in 1633.7}
    i_quar {in 334.1}
    i_snoop_timeout {in 323.1}
    i_snp_valid {in 1298.7}
    o_ar_req {out 2023.8}
    o_ar_req_valid {out 2013.2}
    o_aw_req {out 2015.3}
    o_aw_req_valid {out 2009.7}
    o_dvm_valid {out 1891.7}
    o_lbr {out 1968.9}
    o_lbr_valid {out 1910.2}
  }
  zci_arb {
    i_ar_req {in 298.4}
    i_ar_valid {in 308.8}
    i_aw_req {in 306.7}
    i_aw_valid {in 312.3}
    i_can_alloc_mu {in 597.8}
    i_can_alloc_normal {in 508.2}
    i_lbw_ready {in 1735.7}
    i_port_next_ok {in 442.7}
    i_port_ok {in 445.7}
    o_ar_ready {out 763.9}
    o_aw_ready {out 729.5}
    o_lbw {out 1612.9}
    o_lbw_valid {out 1713.5}
  }
  zci_bar_dvm {
    i_dvm_valid {in 430.3}
    i_quar {in 334.1}
    i_snoop_timeout {in 323.1}
    o_dvm_ready {out 564.4}
  }
  zci_lbuf {
    i_mem_rd {in 520.5}
    i_mem_rd_valid {in 548.6}
    i_mem_wr {in 556.3}
    i_mem_wr_valid {in 467.5}
    i_mov_wr {in 709.1}
    i_mov_wr_valid {in 608.5}
    i_rsp_rd {in 1361.7}
    i_rsp_rd_valid {in 1206.4}
    i_snp_wr {in 328.2}
    i_snp_wr_valid {in 329.5}
    o_mem_rd_ready {out 447.9}
    o_mem_wr_ready {out 1135.8}
    o_mov_wr_ready {out 586.3}
    o_rsp_rd_data {out 1642.4}
    o_rsp_rd_err {out 1862.7}
    o_rsp_rd_ready {out 1201.5}
    o_snp_wr_ready {out 966.7}
    o_wr {out 725.2}
    o_wr_valid {out 481.1}
  }
  zci_lite_port {
    i_ar_req_ready {in 1558.1}
    i_aw_req_ready {in 1592.5}
    i_lbr_data {in 1513.8}
    i_lbr_err {in 1361.0}
    i_lbr_ready {in 1633.7}
    i_quar {in 334.1}
    o_ar_req {out 2023.6}
    o_ar_req_valid {out 2014.8}
    o_aw_req {out 2015.5}
    o_aw_req_valid {out 2009.7}
    o_lbr {out 1968.9}
    o_lbr_valid {out 1917.7}
  }
  zci_mem_if {
    i_lbr_ready {in 1874.1}
    i_lbw_ready {in 1186.2}
    o_lbr {out 1801.5}
    o_lbr_valid {out 1773.4}
    o_lbw {out 1765.7}
    o_lbw_valid {out 1854.5}
    o_rbeat_valid {out 813.6}
  }
  zci_regs {
    o_quar {out 1987.9}
    o_snoop_timeout {out 1998.9}
  }
  zci_resp {
    i_lb_rd_data {in 679.6}
    i_lb_rd_err {in 459.3}
    i_lb_rd_ready {in 1120.5}
    i_lbr {in 353.1}
    i_lbr_valid {in 411.8}
    o_lb_rd {out 960.3}
    o_lb_rd_valid {out 1115.6}
    o_lbr_data {out 808.2}
    o_lbr_err {out 961.0}
    o_lbr_ready {out 688.3}
  }
  zci_sf {
    i_quar {in 334.1}
  }
  zci_snp {
    i_lbw_ready {in 1355.3}
    i_quar {in 334.1}
    i_snoop_timeout {in 323.1}
    o_ac_valid {out 1023.3}
    o_cd_ready {out 995.2}
    o_lbw {out 1993.8}
    o_lbw_valid {out 1992.5}
  }
  zci_trk {
    i_lbuf_wr {in 1596.8}
    i_lbuf_wr_valid {in 1840.9}
    i_mem_rbeat_valid {in 1508.4}
    o_can_alloc_mu {out 1724.2}
    o_can_alloc_normal {out 1813.8}
    o_port_next_ok {out 1879.3}
    o_port_ok {out 1876.3}
  }
}
