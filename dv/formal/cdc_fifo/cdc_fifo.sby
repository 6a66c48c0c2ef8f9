[options]
mode bmc
depth 40
multiclock on

[engines]
abc bmc3

[script]
read_slang -D SYNTHESIS -G CHECK_RESTART=0 --top ngp_cdc_fifo_formal ngp_regfile_pkg.sv ngp_sync.sv ngp_cdc_fifo.sv ngp_cdc_fifo_formal.sv
hierarchy -top ngp_cdc_fifo_formal
proc
formalff -clk2ff ngp_cdc_fifo_formal/w:global_clk %co:+[CLK]
setattr -unset replaced_by_gclk w:*
prep -top ngp_cdc_fifo_formal
# Map the synchronizer arrays here, or the witness of a failure cannot be read back
memory_map
opt -fast

[files]
../../../rtl/ngp_regfile_pkg.sv
../../../rtl/ngp_sync.sv
../../../rtl/ngp_cdc_fifo.sv
ngp_cdc_fifo_formal.sv
