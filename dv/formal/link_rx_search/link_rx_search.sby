[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS --top ngp_link_rx_search_formal ngp_pkg.sv ngp_link_rx_search.sv ngp_link_rx_search_formal.sv
prep -top ngp_link_rx_search_formal
flatten
opt_clean

[files]
../../../rtl/ngp_pkg.sv
../../../rtl/ngp_link_rx_search.sv
ngp_link_rx_search_formal.sv
