[options]
mode prove
depth 5

[engines]
smtbmc yices

[script]
read_slang --max-constexpr-steps 100000000 -D SYNTHESIS -D CRC_HALF --top ngp_link_rx_frame_formal ngp_pkg.sv ngp_crc32_reference.sv ngp_link_rx_frame.sv ngp_link_rx_frame_formal.sv
# The stand-in's free outputs must be one signal each, so they are made
# free before any optimization turns them into separate undefined bits
setundef -undriven -anyseq
prep -top ngp_link_rx_frame_formal
flatten
opt
opt_clean

[files]
../../../rtl/ngp_pkg.sv
../crc32/ngp_crc32_reference.sv
../../../rtl/ngp_link_rx_frame.sv
../link_rx_frame/ngp_link_rx_frame_formal.sv
