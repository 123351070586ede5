[tasks]
hazard
hazard_unbounded
retire
retire_unbounded
cover

[options]
hazard: mode bmc
hazard: depth 14
hazard_unbounded: mode prove
hazard_unbounded: depth 8
retire: mode bmc
retire: depth 32
retire_unbounded: mode prove
retire_unbounded: depth 28
cover: mode cover
cover: depth 14

[engines]
hazard: abc bmc3
hazard_unbounded: smtbmc bitwuzla
retire: abc bmc3
retire_unbounded: smtbmc yices
cover: smtbmc yices

[script]
hazard: read_slang -D FORMAL zci_pkg.sv zci_trk_pkg.sv zci_trk_formal.sv -y . --libext .sv --top zci_trk_formal -G INVARIANTS=0
hazard_unbounded: read_slang -D FORMAL zci_pkg.sv zci_trk_pkg.sv zci_trk_formal.sv -y . --libext .sv --top zci_trk_formal -G TRACKERS=4 -G LINE_TAGS_W=1 -G CHECK_RELEASED_ALT=0 -G WRITE_PENDING=0
cover: read_slang -D FORMAL zci_pkg.sv zci_trk_pkg.sv zci_trk_formal.sv -y . --libext .sv --top zci_trk_formal -G INVARIANTS=0
retire: read_slang -D FORMAL zci_pkg.sv zci_trk_pkg.sv zci_trk_formal.sv -y . --libext .sv --top zci_trk_formal -G TRACKERS=3 -G LINE_TAGS_W=1 -G BOUNDED=1 -G ANSWER_LIMIT=1 -G ALLOC_CYCLES=4 -G RETIRE_LIMIT=26 -G INVARIANTS=0
retire_unbounded: read_slang -D FORMAL zci_pkg.sv zci_trk_pkg.sv zci_trk_formal.sv -y . --libext .sv --top zci_trk_formal -G TRACKERS=3 -G LINE_TAGS_W=1 -G BOUNDED=1 -G ANSWER_LIMIT=1 -G ALLOC_CYCLES=4 -G RETIRE_LIMIT=26 -G CHECK_RELEASED_ALT=0 -G WRITE_PENDING=0
prep -top zci_trk_formal

[files]
../../rtl/zci_pkg.sv
../../rtl/zci_trk_pkg.sv
../../rtl/zci_trk.sv
../../rtl/zci_trk_alloc.sv
../../rtl/zci_trk_cam.sv
../../rtl/zci_trk_cam_line.sv
../../rtl/zci_trk_chain.sv
../../rtl/zci_trk_entry.sv
../../rtl/zci_trk_entry_queue.sv
../../rtl/zci_trk_events.sv
../../rtl/zci_trk_decide.sv
../../rtl/zci_trk_fanout.sv
../../rtl/zci_trk_issue.sv
../../rtl/zci_trk_lookup.sv
../../rtl/zci_trk_mon.sv
../../rtl/zci_trk_note.sv
../../rtl/zci_trk_snoop.sv
../../rtl/zci_trk_flt.sv
../../rtl/zci_rr_pick.sv
../../rtl/zci_excl.sv
zci_trk_formal.sv
