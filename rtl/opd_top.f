rtl/opd_pkg.sv
rtl/opd_ecc_pkg.sv
rtl/opd_regs_pkg.sv
rtl/opd_addr_map.sv
rtl/opd_age_matrix.sv
rtl/opd_age_pick.sv
rtl/opd_axi_beat_step.sv
rtl/opd_axi_port.sv
rtl/opd_burst_list.sv
rtl/opd_axi_rd_in.sv
rtl/opd_axi_rd_split.sv
rtl/opd_axi_wr_split.sv
rtl/opd_bank_timing.sv
rtl/opd_cmd_history.sv
rtl/opd_cmd_queue.sv
rtl/opd_dbi_dec.sv
rtl/opd_dbi_enc.sv
rtl/opd_dfi_cmd.sv
rtl/opd_ecc_dec.sv
rtl/opd_ecc_enc.sv
rtl/opd_evt_counters.sv
rtl/opd_faw_window.sv
rtl/opd_fifo.sv
rtl/opd_init_seq.sv
rtl/opd_line_range.sv
rtl/opd_port_arb.sv
rtl/opd_ram_1r1w.sv
rtl/opd_rd_path.sv
rtl/opd_rd_queue.sv
rtl/opd_regs_cfg.sv
rtl/opd_regs.sv
rtl/opd_rob_out.sv
rtl/opd_rob.sv
rtl/opd_rr_pick.sv
rtl/opd_sched_pick.sv
rtl/opd_scheduler.sv
rtl/opd_timing_bank.sv
rtl/opd_timing_channel.sv
rtl/opd_timing_conv.sv
rtl/opd_timing_count.sv
rtl/opd_timing_group.sv
rtl/opd_timing_rank.sv
rtl/opd_wr_path.sv
rtl/opd_wr_queue.sv
rtl/opd_refresh.sv
rtl/opd_maint_rank.sv
rtl/opd_maint.sv
rtl/opd_scrub.sv
rtl/opd_alert_reopen.sv
rtl/opd_alert_replay.sv
rtl/opd_top.sv
