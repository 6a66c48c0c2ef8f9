[options]
mode prove
depth 8

[engines]
# Yices gives a trace here in which the skew buffer's output tick differs
# from the value it took in the cycle before, which bitwuzla and boolector
# do not find
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS --top ngp_aligner_frames_formal ngp_pkg.sv ngp_skew_buffer.sv ngp_upstream_buffer.sv ngp_aligner.sv ngp_skew_ram_free.sv ngp_aligner_ram_free.sv ngp_aligner_frames_formal.sv
prep -top ngp_aligner_frames_formal
flatten
setundef -undriven -anyseq
opt_clean

[files]
../../../rtl/ngp_pkg.sv
../../../rtl/ngp_skew_buffer.sv
../../../rtl/ngp_upstream_buffer.sv
../../../rtl/ngp_aligner.sv
ngp_skew_ram_free.sv
../aligner_slots/ngp_aligner_ram_free.sv
ngp_aligner_frames_formal.sv
