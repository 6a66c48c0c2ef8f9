[options]
# The read clock has an edge in every step and the write clock in every
# other step. The shortest trace in which both sides restart twice after
# the power-up resets takes 50 steps.
mode bmc
depth 88
multiclock on

[engines]
abc bmc3

[script]
read_slang -D SYNTHESIS -G WR_TICK_STEPS=2 -G RD_TICK_STEPS=1 --top ngp_cdc_fifo_metastable ngp_regfile_pkg.sv ngp_sync_metastable.sv ngp_cdc_fifo.sv ngp_cdc_fifo_formal.sv ngp_cdc_fifo_metastable.sv
hierarchy -top ngp_cdc_fifo_metastable
proc
# Each synchronizer's choice of step and of old bits is free in every step
setundef -anyseq w:*take_old %ci1
setundef -anyseq w:*pick_step %ci1
formalff -clk2ff w:*global_clk %co:+[CLK]
setattr -unset replaced_by_gclk w:*
memory_map
# Every step with a clock high is an edge of that clock. The flops on the
# two clocks sample their clocks, and without that sample an edge is the
# clock itself.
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
