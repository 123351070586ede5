[gold]
read_slang -D SYNTHESIS {gold}/rtl/zci_pkg.sv {gold}/rtl/zci_trk_pkg.sv {gold}/rtl/zci_trk_decide.sv {gold}/dv/mutants/eqy/zci_trk_decide_cut.sv --top zci_trk_decide_cut
prep -top zci_trk_decide_cut

[gate]
read_slang -D SYNTHESIS {gate}/rtl/zci_pkg.sv {gate}/rtl/zci_trk_pkg.sv {gate}/rtl/zci_trk_decide.sv {gold}/dv/mutants/eqy/zci_trk_decide_cut.sv --top zci_trk_decide_cut
prep -top zci_trk_decide_cut

[match zci_trk_decide_cut]
gold-nomatch *lkp_cmd*
gate-nomatch *lkp_cmd*

[strategy sat]
use sat
depth 5
timeout 20

[strategy pdr]
use sby
engine abc pdr
