[options]
mode prove
depth 6

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS --top ngp_sk_formal ngp_pkg.sv ngp_staged_in_force.sv ngp_sk_accumulate.sv ngp_sk_compare.sv ngp_sk.sv ngp_sk_formal.sv
blackbox ngp_sk_accumulate ngp_sk_compare
cutpoint -blackbox
prep -top ngp_sk_formal

[files]
../../../rtl/ngp_pkg.sv
../../../rtl/ngp_staged_in_force.sv
../../../rtl/ngp_sk_accumulate.sv
../../../rtl/ngp_sk_compare.sv
../../../rtl/ngp_sk.sv
ngp_sk_formal.sv
