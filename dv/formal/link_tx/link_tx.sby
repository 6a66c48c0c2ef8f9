[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS --top ngp_link_tx_formal ngp_pkg.sv ngp_fifo.sv ngp_link_tx_framer.sv ngp_link_tx_abstract.sv ngp_link_tx_formal.sv
prep -top ngp_link_tx_formal
flatten
setundef -undriven -anyseq
opt_clean

[files]
../../../rtl/ngp_pkg.sv
../../../rtl/ngp_fifo.sv
../../../rtl/ngp_link_tx_framer.sv
ngp_link_tx_abstract.sv
ngp_link_tx_formal.sv
