[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS --top ngp_upstream_buffer_formal ngp_pkg.sv ngp_upstream_buffer.sv ngp_aligner_ram_free.sv ngp_upstream_buffer_formal.sv
prep -top ngp_upstream_buffer_formal
flatten
cutpoint w:u_dut.class_out_r w:u_dut.class_equal_r
setundef -undriven -anyseq
opt_clean

[files]
../../../rtl/ngp_pkg.sv
../../../rtl/ngp_upstream_buffer.sv
ngp_aligner_ram_free.sv
ngp_upstream_buffer_formal.sv
