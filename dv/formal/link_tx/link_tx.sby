[options]
mode prove

[engines]
# PDR takes from 20 s to over 5 minutes on this proof from run to run, so
# three runs race and the first answer counts
abc pdr
abc pdr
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
