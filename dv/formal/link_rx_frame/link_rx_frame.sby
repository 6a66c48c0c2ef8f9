[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS --top ngp_link_rx_frame_formal ngp_pkg.sv ngp_link_rx_frame.sv ngp_link_rx_frame_formal.sv
prep -top ngp_link_rx_frame_formal
flatten
setundef -undriven -anyseq
opt_clean

[files]
../../../rtl/ngp_pkg.sv
../../../rtl/ngp_link_rx_frame.sv
ngp_link_rx_frame_formal.sv
