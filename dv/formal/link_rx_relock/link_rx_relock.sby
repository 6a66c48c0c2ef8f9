[options]
mode bmc
# The bound is 23 cycles at these sizes, so 25 steps check it once, for a
# link that is clean from the first cycle after reset. Deeper runs, which let
# the lanes carry faults first, did not finish in minutes.
depth 25

[engines]
abc bmc3

[script]
read_slang -D SYNTHESIS --top ngp_link_rx_relock_formal ngp_pkg.sv ngp_regfile_pkg.sv ngp_ram_1r1w_dual_clock.sv ngp_ram_1r1w.sv ngp_link_rx_lane.sv ngp_link_rx_search.sv ngp_link_rx_relock_formal.sv
prep -top ngp_link_rx_relock_formal
flatten
memory_map
opt -fast
opt_clean

[files]
ngp_pkg.sv
../../../rtl/ngp_regfile_pkg.sv
../../../rtl/ngp_ram_1r1w_dual_clock.sv
../../../rtl/ngp_ram_1r1w.sv
../../../rtl/ngp_link_rx_lane.sv
../../../rtl/ngp_link_rx_search.sv
ngp_link_rx_relock_formal.sv
