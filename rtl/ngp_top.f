rtl/ngp_pkg.sv
rtl/ngp_regfile_pkg.sv
rtl/ngp_sync.sv
rtl/ngp_ram_1rw.sv
rtl/ngp_ram_1r1w_dual_clock.sv
rtl/ngp_ram_1r1w.sv
rtl/ngp_fifo.sv
rtl/ngp_cdc_fifo.sv
rtl/ngp_tag_delay.sv
rtl/ngp_staged_in_force.sv
rtl/ngp_ctrl_time.sv
rtl/ngp_ctrl.sv
rtl/ngp_ingest_write.sv
rtl/ngp_ingest_stats.sv
rtl/ngp_coarse_delay.sv
rtl/ngp_ingest.sv
rtl/ngp_sk_accumulate.sv
rtl/ngp_sk_compare.sv
rtl/ngp_sk.sv
rtl/ngp_branch_filter.sv
rtl/ngp_beam_lane.sv
rtl/ngp_adder_tree.sv
rtl/ngp_event_count.sv
rtl/ngp_beamformer.sv
rtl/ngp_phasor.sv
rtl/ngp_table_axi.sv
rtl/ngp_table_bank.sv
rtl/ngp_engine_eval.sv
rtl/ngp_model_engine.sv
rtl/ngp_skew_buffer.sv
rtl/ngp_upstream_buffer.sv
rtl/ngp_crc32.sv
rtl/ngp_link_rx_lane.sv
rtl/ngp_link_rx_search.sv
rtl/ngp_link_rx_frame.sv
rtl/ngp_link_rx_events.sv
rtl/ngp_link_rx.sv
rtl/ngp_aligner.sv
rtl/ngp_packet_fifo.sv
rtl/ngp_tail.sv
rtl/ngp_link_tx_framer.sv
rtl/ngp_link_tx.sv
rtl/ngp_top.sv
