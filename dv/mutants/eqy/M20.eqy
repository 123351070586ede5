[gold]
read_slang -D SYNTHESIS {gold}/rtl/zci_pkg.sv {gold}/rtl/zci_sf_plru.sv {gold}/dv/mutants/eqy/zci_sf_touch_cut.sv --top zci_sf_touch_cut
prep -top zci_sf_touch_cut

[gate]
read_slang -D SYNTHESIS {gate}/rtl/zci_pkg.sv {gate}/rtl/zci_sf_plru.sv {gold}/dv/mutants/eqy/zci_sf_touch_cut.sv --top zci_sf_touch_cut
prep -top zci_sf_touch_cut

[match zci_sf_touch_cut]
gold-nomatch *touch_tree*
gate-nomatch *touch_tree*
gold-nomatch *touch_mask*
gate-nomatch *touch_mask*

[strategy sat]
use sat
depth 5
