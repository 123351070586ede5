# Written by make budgets from the unit netlists and the top wiring, do not edit by hand
set port_budgets {
  zci_ace_port {
    i_ar_req_ready {in 1463.0}
    i_aw_req_ready {in 1484.5}
    i_cd_ready {in 1160.6}
    i_dvm_ready {in 1839.4}
    i_lbr_data {in 1670.3}
    i_lbr_err {in 1478.2}
    i_lbr_ready {in 1320.1}
    i_quar {in 181.0}
    i_snoop_timeout {in 181.6}
    i_snp_valid {in 1040.1}
    o_ar_req {out 2033.1}
    o_ar_req_valid {out 2029.1}
    o_aw_req {out 2024.9}
    o_aw_req_valid {out 2034.7}
    o_dvm_valid {out 1854.4}
    o_lbr {out 1956.5}
    o_lbr_valid {out 1932.6}
  }
  zci_arb {
    i_ar_req {in 140.6}
    i_ar_valid {in 147.1}
    i_aw_req {in 147.5}
    i_aw_valid {in 146.0}
    i_can_alloc_mu {in 337.8}
    i_can_alloc_normal {in 296.8}
    i_lbw_ready {in 1814.2}
    i_port_next_ok {in 525.0}
    i_port_ok {in 533.9}
    o_ar_ready {out 709.0}
    o_aw_ready {out 687.5}
    o_lbw {out 1638.3}
    o_lbw_valid {out 1740.5}
  }
  zci_bar_dvm {
    i_dvm_valid {in 320.8}
    i_quar {in 181.0}
    i_snoop_timeout {in 181.6}
    o_dvm_ready {out 332.6}
  }
  zci_lbuf {
    i_mem_rd {in 461.2}
    i_mem_rd_valid {in 498.9}
    i_mem_wr {in 356.3}
    i_mem_wr_valid {in 285.0}
    i_mov_wr {in 533.7}
    i_mov_wr_valid {in 431.5}
    i_rsp_rd {in 1131.6}
    i_rsp_rd_valid {in 1026.5}
    i_snp_wr {in 648.5}
    i_snp_wr_valid {in 503.1}
    o_mem_rd_ready {out 405.0}
    o_mem_wr_ready {out 854.0}
    o_mov_wr_ready {out 357.8}
    o_rsp_rd_data {out 1196.6}
    o_rsp_rd_err {out 1639.4}
    o_rsp_rd_ready {out 1302.6}
    o_snp_wr_ready {out 1251.1}
    o_wr {out 499.5}
    o_wr_valid {out 130.4}
  }
  zci_lite_port {
    i_ar_req_ready {in 1463.0}
    i_aw_req_ready {in 1484.5}
    i_lbr_data {in 1670.3}
    i_lbr_err {in 1478.2}
    i_lbr_ready {in 1320.1}
    i_quar {in 181.0}
    o_ar_req {out 2033.1}
    o_ar_req_valid {out 2029.1}
    o_aw_req {out 2024.9}
    o_aw_req_valid {out 2035.0}
    o_lbr {out 1956.5}
    o_lbr_valid {out 1930.5}
  }
  zci_mem_if {
    i_lbr_ready {in 1767.0}
    i_lbw_ready {in 1350.0}
    o_lbr {out 1710.8}
    o_lbr_valid {out 1673.1}
    o_lbw {out 1815.7}
    o_lbw_valid {out 1891.0}
    o_rbeat_valid {out 724.9}
  }
  zci_regs {
    o_quar {out 1991.0}
    o_quota {out 2060.3}
    o_snoop_timeout {out 1990.4}
  }
  zci_resp {
    i_lb_rd_data {in 975.4}
    i_lb_rd_err {in 532.6}
    i_lb_rd_ready {in 869.4}
    i_lbr {in 215.5}
    i_lbr_valid {in 300.3}
    o_lb_rd {out 1040.4}
    o_lb_rd_valid {out 1145.5}
    o_lbr_data {out 501.7}
    o_lbr_err {out 693.8}
    o_lbr_ready {out 851.9}
  }
  zci_sf {
    i_quar {in 181.0}
  }
  zci_snp {
    i_lbw_ready {in 920.9}
    i_quar {in 181.0}
    i_snoop_timeout {in 181.6}
    o_ac_valid {out 1131.9}
    o_cd_ready {out 1011.4}
    o_lbw {out 1523.5}
    o_lbw_valid {out 1668.9}
  }
  zci_trk {
    i_lbuf_wr {in 1692.0}
    i_lbuf_wr_valid {in 2053.9}
    i_mem_rbeat_valid {in 1482.3}
    i_quota {in 111.7}
    o_can_alloc_mu {out 1834.3}
    o_can_alloc_normal {out 1875.4}
    o_port_next_ok {out 1683.3}
    o_port_ok {out 1674.7}
  }
}
