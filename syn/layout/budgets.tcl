# Written by make budgets from the unit netlists and the top wiring, do not edit by hand
set port_budgets {
  zci_ace_port {
    i_ar_req_ready {in 1558.3}
    i_aw_req_ready {in 1497.9}
    i_cd_ready {in 1118.3}
    i_dvm_ready {in 1839.3}
    i_lbr_data {in 1670.3}
    i_lbr_err {in 1478.2}
    i_lbr_ready {in 1356.0}
    i_quar {in 108.9}
    i_snoop_timeout {in 172.9}
    i_snp_valid {in 1065.5}
    o_ar_req {out 2029.1}
    o_ar_req_valid {out 2024.5}
    o_aw_req {out 2021.8}
    o_aw_req_valid {out 2032.4}
    o_dvm_valid {out 1857.2}
    o_lbr {out 1956.7}
    o_lbr_valid {out 1933.9}
  }
  zci_arb {
    i_ar_req {in 144.3}
    i_ar_valid {in 152.0}
    i_aw_req {in 150.2}
    i_aw_valid {in 145.8}
    i_can_alloc_mu {in 353.0}
    i_can_alloc_normal {in 314.8}
    i_lbw_ready {in 1868.8}
    i_port_next_ok {in 535.6}
    i_port_ok {in 544.9}
    o_ar_ready {out 613.7}
    o_aw_ready {out 674.1}
    o_lbw {out 1657.7}
    o_lbw_valid {out 1768.1}
  }
  zci_bar_dvm {
    i_dvm_valid {in 317.4}
    i_quar {in 108.9}
    i_snoop_timeout {in 172.9}
    o_dvm_ready {out 332.7}
  }
  zci_lbuf {
    i_mem_rd {in 478.6}
    i_mem_rd_valid {in 487.3}
    i_mem_wr {in 337.7}
    i_mem_wr_valid {in 263.7}
    i_mov_wr {in 514.3}
    i_mov_wr_valid {in 403.9}
    i_rsp_rd {in 1109.1}
    i_rsp_rd_valid {in 1004.7}
    i_snp_wr {in 765.5}
    i_snp_wr_valid {in 441.1}
    o_mem_rd_ready {out 412.7}
    o_mem_wr_ready {out 855.4}
    o_mov_wr_ready {out 303.2}
    o_rsp_rd_data {out 1196.6}
    o_rsp_rd_err {out 1639.4}
    o_rsp_rd_ready {out 1343.0}
    o_snp_wr_ready {out 971.1}
    o_wr {out 499.4}
    o_wr_valid {out 107.0}
  }
  zci_lite_port {
    i_ar_req_ready {in 1558.3}
    i_aw_req_ready {in 1497.9}
    i_lbr_data {in 1670.3}
    i_lbr_err {in 1478.2}
    i_lbr_ready {in 1356.0}
    i_quar {in 108.9}
    o_ar_req {out 2027.7}
    o_ar_req_valid {out 2022.6}
    o_aw_req {out 2022.0}
    o_aw_req_valid {out 2026.2}
    o_lbr {out 1956.7}
    o_lbr_valid {out 1905.6}
  }
  zci_mem_if {
    i_lbr_ready {in 1759.3}
    i_lbw_ready {in 1316.6}
    o_lbr {out 1693.4}
    o_lbr_valid {out 1684.7}
    o_lbw {out 1834.3}
    o_lbw_valid {out 1908.3}
    o_rbeat_valid {out 749.4}
  }
  zci_regs {
    o_quar {out 2063.1}
    o_quota {out 2059.3}
    o_snoop_timeout {out 1999.1}
  }
  zci_resp {
    i_lb_rd_data {in 975.4}
    i_lb_rd_err {in 532.6}
    i_lb_rd_ready {in 829.0}
    i_lbr {in 215.3}
    i_lbr_valid {in 266.4}
    o_lb_rd {out 1062.9}
    o_lb_rd_valid {out 1167.3}
    o_lbr_data {out 501.7}
    o_lbr_err {out 693.8}
    o_lbr_ready {out 816.0}
  }
  zci_sf {
    i_quar {in 108.9}
  }
  zci_snp {
    i_lbw_ready {in 1200.9}
    i_quar {in 108.9}
    i_snoop_timeout {in 172.9}
    o_ac_valid {out 1106.5}
    o_cd_ready {out 1053.7}
    o_lbw {out 1406.5}
    o_lbw_valid {out 1730.9}
  }
  zci_trk {
    i_lbuf_wr {in 1672.6}
    i_lbuf_wr_valid {in 2065.0}
    i_mem_rbeat_valid {in 1422.6}
    i_quota {in 112.7}
    o_can_alloc_mu {out 1819.0}
    o_can_alloc_normal {out 1857.2}
    o_port_next_ok {out 1636.4}
    o_port_ok {out 1627.1}
  }
}
