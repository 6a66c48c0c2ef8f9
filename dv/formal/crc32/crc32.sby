[options]
mode prove

[engines]
abc pdr

[script]
read_slang --max-constexpr-steps 100000000 -D SYNTHESIS --top ngp_crc32_formal ngp_pkg.sv ngp_crc32_reference.sv ngp_crc32.sv ngp_crc32_formal.sv
prep -top ngp_crc32_formal
flatten
opt
opt_clean

[files]
../../../rtl/ngp_pkg.sv
ngp_crc32_reference.sv
../../../rtl/ngp_crc32.sv
ngp_crc32_formal.sv
