[options]
# 72 steps hold 32 edges of each clock only when both clocks run near the
# harness's fastest rate, so this checks the bound at ratios near 1:1 and
# after a short history. PDR runs of up to 15 minutes did not finish.
mode bmc
depth 72
multiclock on

[engines]
abc bmc3

[script]
read_slang -D SYNTHESIS -G CHECK_ORDER=0 -G RESTART_EDGES=32 --top ngp_cdc_fifo_formal ngp_regfile_pkg.sv ngp_sync.sv ngp_cdc_fifo.sv ngp_cdc_fifo_formal.sv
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
../cdc_fifo/ngp_cdc_fifo_formal.sv
