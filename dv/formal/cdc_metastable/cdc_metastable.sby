[options]
mode bmc
depth 40
multiclock on

[engines]
abc bmc3

[script]
read_slang -D SYNTHESIS --top ngp_cdc_fifo_metastable ngp_regfile_pkg.sv ngp_sync_metastable.sv ngp_cdc_fifo.sv ngp_cdc_fifo_formal.sv ngp_cdc_fifo_metastable.sv
hierarchy -top ngp_cdc_fifo_metastable
proc
# Each synchronizer's choice of old bits is free in every step
setundef -anyseq w:*take_old %ci1
formalff -clk2ff w:*global_clk %co:+[CLK]
setattr -unset replaced_by_gclk w:*
prep -top ngp_cdc_fifo_metastable
memory_map
opt -fast

[files]
../../../rtl/ngp_regfile_pkg.sv
../../../rtl/ngp_cdc_fifo.sv
../cdc_fifo/ngp_cdc_fifo_formal.sv
ngp_sync_metastable.sv
ngp_cdc_fifo_metastable.sv
