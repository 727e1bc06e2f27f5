rtl/pkg/hum_pkg.sv
rtl/core/hum_wfq_pkg.sv
rtl/common/hum_ffs.sv
rtl/common/hum_rr_arb.sv
rtl/common/hum_fifo.sv
rtl/common/hum_ram_1rw.sv
rtl/common/hum_ram_1r1w.sv
rtl/common/hum_frame_check.sv
rtl/core/hum_wfq_selector.sv
rtl/core/hum_cb_copy_count.sv
rtl/core/hum_cb_link_bank.sv
rtl/core/hum_cb_reclaim.sv
rtl/core/hum_cell_buffer.sv
rtl/core/hum_qm_free_list.sv
rtl/core/hum_qm_pd_store.sv
rtl/core/hum_qm_tables.sv
rtl/core/hum_qm_grant_search.sv
rtl/core/hum_qm_grant_engine.sv
rtl/core/hum_queue_mgr.sv
rtl/core/hum_re_context.sv
rtl/core/hum_re_accounts.sv
rtl/core/hum_re_release.sv
rtl/core/hum_read_engine.sv
rtl/core/hum_acct.sv
rtl/core/hum_egress.sv
rtl/rx/hum_rx_ingress.sv
rtl/rx/hum_rx_adm_pkg.sv
rtl/rx/hum_rx_adm_copyq.sv
rtl/rx/hum_rx_rep_queue.sv
rtl/rx/hum_rx_rep_enq.sv
rtl/rx/hum_rx_rep_reserve.sv
rtl/rx/hum_rx_rep_hold.sv
rtl/rx/hum_rx_rep_close.sv
rtl/rx/hum_rx_rep_replay.sv
rtl/rx/hum_rx_adm_credit.sv
rtl/rx/hum_rx_adm_issue.sv
rtl/rx/hum_rx_adm_reserve.sv
rtl/rx/hum_rx_adm_decide.sv
rtl/rx/hum_rx_adm_mark.sv
rtl/rx/hum_rx_adm_eop.sv
rtl/rx/hum_rx_admission.sv
rtl/rx/hum_rx_sched_pkg.sv
rtl/rx/hum_rx_sched_div.sv
rtl/rx/hum_rx_sched_wfq.sv
rtl/rx/hum_rx_sched_class.sv
rtl/rx/hum_rx_sched_pend.sv
rtl/rx/hum_rx_sched_rows.sv
rtl/rx/hum_rx_sched_turn.sv
rtl/rx/hum_rx_host_sched.sv
rtl/rx/hum_pfc_link.sv
rtl/rx/hum_pfc_wdog.sv
rtl/tx/hum_tx_fetch_sched_db.sv
rtl/tx/hum_tx_fetch_sched_ofq.sv
rtl/tx/hum_tx_fetch_sched_claim.sv
rtl/tx/hum_tx_fetch_sched_out.sv
rtl/tx/hum_tx_fetch_sched_check.sv
rtl/tx/hum_tx_fetch_sched_pick.sv
rtl/tx/hum_tx_fetch_sched.sv
rtl/tx/hum_tx_acct.sv
rtl/tx/hum_tx_ingress.sv
rtl/tx/hum_tx_tokens.sv
rtl/tx/hum_tx_port_sched_div.sv
rtl/tx/hum_tx_start_bound.sv
rtl/tx/hum_tx_port_sched_class.sv
rtl/tx/hum_tx_port_sched_search.sv
rtl/tx/hum_tx_port_sched_charge.sv
rtl/tx/hum_tx_port_sched_grant.sv
rtl/tx/hum_tx_port_sched.sv
rtl/tx/hum_tx_path.sv
rtl/core/hum_flr.sv
rtl/csr/hum_csr_pkg.sv
rtl/csr/hum_csr_decode.sv
rtl/csr/hum_csr_shadow.sv
rtl/csr/hum_csr_events.sv
rtl/csr/hum_csr_flr.sv
rtl/csr/hum_csr.sv
rtl/stats/hum_stats_pkg.sv
rtl/stats/hum_stats_rmw.sv
rtl/stats/hum_stats_pause.sv
rtl/stats/hum_stats.sv
rtl/top/hum_top.sv
