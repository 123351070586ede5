rtl/zci_pkg.sv
rtl/zci_trk_pkg.sv
rtl/zci_ace_port.sv
rtl/zci_arb.sv
rtl/zci_bar_dvm.sv
rtl/zci_lbuf.sv
rtl/zci_lite_port.sv
rtl/zci_mem_if.sv
rtl/zci_ram_1p.sv
rtl/zci_ram_1r1w.sv
rtl/zci_regs.sv
rtl/zci_resp.sv
rtl/zci_sf.sv
rtl/zci_snp.sv
rtl/zci_top.sv
rtl/zci_trk.sv
// units add their submodules below
rtl/zci_ace_snoop.sv
rtl/zci_arb_mover.sv
rtl/zci_arb_qos.sv
rtl/zci_excl.sv
rtl/zci_fifo.sv
rtl/zci_port_ack.sv
rtl/zci_port_check.sv
rtl/zci_port_dvm.sv
rtl/zci_port_flt.sv
rtl/zci_port_rd_req.sv
rtl/zci_port_rd_slots.sv
rtl/zci_port_rd_engine.sv
rtl/zci_port_rd.sv
rtl/zci_port_slice.sv
rtl/zci_port_wait.sv
rtl/zci_port_wdata.sv
rtl/zci_port_bar.sv
rtl/zci_port_wr_aw.sv
rtl/zci_port_wr_bar.sv
rtl/zci_port_wr_class.sv
rtl/zci_port_wr_req.sv
rtl/zci_port_wr_resp.sv
rtl/zci_port_wr_slots.sv
rtl/zci_port_wr.sv
rtl/zci_port_core.sv
rtl/zci_regs_log.sv
rtl/zci_rr_pick.sv
rtl/zci_sf_ecc_dec.sv
rtl/zci_sf_ecc_enc.sv
rtl/zci_sf_plru.sv
rtl/zci_sf_walk.sv
rtl/zci_slot_table.sv
rtl/zci_snp_chan.sv
rtl/zci_trk_alloc.sv
rtl/zci_trk_cam.sv
rtl/zci_trk_cam_line.sv
rtl/zci_trk_chain.sv
rtl/zci_trk_decide.sv
rtl/zci_trk_entry.sv
rtl/zci_trk_entry_queue.sv
rtl/zci_trk_events.sv
rtl/zci_trk_fanout.sv
rtl/zci_trk_flt.sv
rtl/zci_trk_issue.sv
rtl/zci_trk_lookup.sv
rtl/zci_trk_mon.sv
rtl/zci_trk_note.sv
rtl/zci_trk_snoop.sv
rtl/zci_wbuf.sv
