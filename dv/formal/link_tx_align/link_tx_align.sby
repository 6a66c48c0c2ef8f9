[options]
mode prove
depth 12

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -D ALIGN_PROOF --top ngp_link_tx_formal ngp_pkg.sv ngp_fifo.sv ngp_link_tx_framer.sv ngp_link_tx_abstract.sv ngp_link_tx_formal.sv
prep -top ngp_link_tx_formal
flatten
setundef -undriven -anyseq
opt_clean

[files]
../../../rtl/ngp_pkg.sv
../../../rtl/ngp_fifo.sv
../../../rtl/ngp_link_tx_framer.sv
../link_tx/ngp_link_tx_abstract.sv
../link_tx/ngp_link_tx_formal.sv
