[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS --top ngp_ctrl_formal ngp_pkg.sv ngp_ctrl_time.sv ngp_ctrl.sv ngp_ctrl_formal.sv
prep -top ngp_ctrl_formal

[files]
../../../rtl/ngp_pkg.sv
../../../rtl/ngp_ctrl_time.sv
../../../rtl/ngp_ctrl.sv
ngp_ctrl_formal.sv
