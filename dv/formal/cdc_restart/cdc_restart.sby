[options]
# Both clocks have an edge in every step, so 80 steps hold 32 edges of
# each clock after a last reset up to step 48. With the ratio free, BMC had
# reached only step 40 of 56 after eight minutes, so the bound is proved at
# the fixed ratios 1:1 here and 1:2 and 2:1 beside.
mode bmc
depth 80
multiclock on

[engines]
abc bmc3

[script]
read_slang -D SYNTHESIS -G CHECK_ORDER=0 -G CHECK_RESTART=1 -G RESTART_EDGES=32 -G WR_TICK_STEPS=1 -G RD_TICK_STEPS=1 --top ngp_cdc_fifo_metastable ngp_regfile_pkg.sv ngp_sync_metastable.sv ngp_cdc_fifo.sv ngp_cdc_fifo_formal.sv ngp_cdc_fifo_metastable.sv
hierarchy -top ngp_cdc_fifo_metastable
proc
# Each synchronizer's choice of step and of old bits is free in every step
setundef -anyseq w:*take_old %ci1
setundef -anyseq w:*pick_step %ci1
formalff -clk2ff w:*global_clk %co:+[CLK]
setattr -unset replaced_by_gclk w:*
memory_map
# Every step with a clock high is an edge of that clock, as in cdc_metastable
clk2fflogic
delete t:$ff n:*sample_control_edge* %i
setattr -unset init w:*sample_control_edge*
setundef -zero -undriven w:*sample_control_edge*
prep -top ngp_cdc_fifo_metastable
opt -fast

[files]
../../../rtl/ngp_regfile_pkg.sv
../../../rtl/ngp_cdc_fifo.sv
../cdc_fifo/ngp_cdc_fifo_formal.sv
../cdc_metastable/ngp_sync_metastable.sv
../cdc_metastable/ngp_cdc_fifo_metastable.sv
