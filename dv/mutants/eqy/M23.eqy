[gold]
read_slang -D SYNTHESIS {gold}/rtl/zci_pkg.sv {gold}/rtl/zci_sf_plru.sv --top zci_sf_plru
prep -top zci_sf_plru

[gate]
read_slang -D SYNTHESIS {gate}/rtl/zci_pkg.sv {gate}/rtl/zci_sf_plru.sv --top zci_sf_plru
prep -top zci_sf_plru

[strategy sat]
use sat
depth 5
