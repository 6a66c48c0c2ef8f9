[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -D STAMP_PROOF --top ngp_upstream_buffer_formal ngp_pkg.sv ngp_upstream_buffer.sv ngp_aligner_ram_free.sv ngp_upstream_buffer_formal.sv
prep -top ngp_upstream_buffer_formal
flatten
setundef -undriven -anyseq
opt_clean

[files]
../../../rtl/ngp_pkg.sv
../../../rtl/ngp_upstream_buffer.sv
../aligner_slots/ngp_aligner_ram_free.sv
../aligner_slots/ngp_upstream_buffer_formal.sv
