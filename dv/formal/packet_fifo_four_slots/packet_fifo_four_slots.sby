[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS -G SLOTS=4 -G SHORT_BEATS=2 --top ngp_packet_fifo_formal ngp_pkg.sv ngp_regfile_pkg.sv ngp_ram_1r1w_dual_clock.sv ngp_ram_1r1w.sv ngp_fifo.sv ngp_packet_fifo.sv ngp_packet_fifo_formal.sv
prep -top ngp_packet_fifo_formal

[files]
../../../rtl/ngp_pkg.sv
../../../rtl/ngp_regfile_pkg.sv
../../../rtl/ngp_ram_1r1w_dual_clock.sv
../../../rtl/ngp_ram_1r1w.sv
../../../rtl/ngp_fifo.sv
../../../rtl/ngp_packet_fifo.sv
../packet_fifo/ngp_packet_fifo_formal.sv
