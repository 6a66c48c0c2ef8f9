[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS --top ngp_fifo_formal ngp_fifo.sv ngp_fifo_formal.sv
prep -top ngp_fifo_formal

[files]
../../../rtl/ngp_fifo.sv
ngp_fifo_formal.sv
