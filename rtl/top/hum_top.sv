// Humidity-TM shared-buffer traffic manager.
module hum_top
  import hum_pkg::*;
#(
    parameter hum_cfg_t CFG = HUM_CFG_LARGE
) (
    input logic clk,
    input logic rst_n,

    // RX INGRESS FROM MAC AND STEERING
    input  logic [       DATA_W-1:0] s_rx_tdata,
    input  logic [       KEEP_W-1:0] s_rx_tkeep,
    input  logic                     s_rx_tlast,
    input  logic                     s_rx_tuser,   // frame error, sampled with tlast
    input  logic                     s_rx_tvalid,
    output logic                     s_rx_tready,
    input  logic [       PORT_W-1:0] s_rx_port,    // sideband, sampled with the first beat
    input  logic [CFG.functions-1:0] s_rx_bitmap,
    input  logic [      CLASS_W-1:0] s_rx_class,
    input  logic [        LEN_W-1:0] s_rx_len,

    // RX HOST LINKS TO THE DMA ENGINE
    output logic [CFG.hosts-1:0][ DATA_W-1:0] m_host_tdata,
    output logic [CFG.hosts-1:0][ KEEP_W-1:0] m_host_tkeep,
    output logic [CFG.hosts-1:0]              m_host_tlast,
    output logic [CFG.hosts-1:0]              m_host_tvalid,
    input  logic [CFG.hosts-1:0]              m_host_tready,
    output logic [CFG.hosts-1:0][ FUNC_W-1:0] m_host_func,
    output logic [CFG.hosts-1:0][CLASS_W-1:0] m_host_class,
    output logic [CFG.hosts-1:0][  LEN_W-1:0] m_host_len,
    output logic [CFG.hosts-1:0]              m_host_ecn,

    // RX CREDIT RETURNS FROM THE DMA ENGINE
    input logic                      rx_desc_valid,
    input logic [   FUNC_W-1:0]      rx_desc_func,
    input logic [          7:0]      rx_desc_count,
    input logic [CFG.hosts-1:0]      pcie_cred_valid,
    input logic [CFG.hosts-1:0][7:0] pcie_cred_cells,

    // TX DOORBELLS AND FETCHES
    input  logic                s_db_valid,
    output logic                s_db_ready,
    input  logic [  FUNC_W-1:0] s_db_func,
    input  logic [ CLASS_W-1:0] s_db_class,
    input  logic [   LEN_W-1:0] s_db_len,
    input  logic [HANDLE_W-1:0] s_db_handle,
    output logic                m_dbc_valid,
    output logic [ QUEUE_W-1:0] m_dbc_queue,
    output logic                m_fetch_valid,
    input  logic                m_fetch_ready,
    output logic [  FUNC_W-1:0] m_fetch_func,
    output logic [ CLASS_W-1:0] m_fetch_class,
    output logic [   LEN_W-1:0] m_fetch_len,
    output logic [HANDLE_W-1:0] m_fetch_handle,

    // TX FETCHED DATA
    input  logic [DATA_W-1:0] s_txd_tdata,
    input  logic [KEEP_W-1:0] s_txd_tkeep,
    input  logic              s_txd_tlast,
    input  logic              s_txd_tuser,   // fetch error, sampled with tlast
    input  logic              s_txd_tvalid,
    output logic              s_txd_tready,

    // TX NETWORK PORTS
    output logic [CFG.ports-1:0][ DATA_W-1:0] m_port_tdata,
    output logic [CFG.ports-1:0][ KEEP_W-1:0] m_port_tkeep,
    output logic [CFG.ports-1:0]              m_port_tlast,
    output logic [CFG.ports-1:0]              m_port_tvalid,
    input  logic [CFG.ports-1:0]              m_port_tready,
    output logic [CFG.ports-1:0][ FUNC_W-1:0] m_port_func,
    output logic [CFG.ports-1:0][CLASS_W-1:0] m_port_class,
    output logic [CFG.ports-1:0][  LEN_W-1:0] m_port_len,

    // PRIORITY FLOW CONTROL
    output logic [CFG.ports-1:0][CFG.classes-1:0] xoff_req,
    input  logic [CFG.ports-1:0][CFG.classes-1:0] pause_rx,

    // APB4
    input  logic [APB_ADDR_W-1:0] paddr,
    input  logic                  psel,
    input  logic                  penable,
    input  logic                  pwrite,
    input  logic [          31:0] pwdata,
    input  logic [           3:0] pstrb,
    input  logic [           2:0] pprot,
    output logic [          31:0] prdata,
    output logic                  pready,
    output logic                  pslverr,

    output logic irq
);

  localparam cb_cfg_t CB = cb_cfg_rx(CFG);
  localparam qm_cfg_t QM = qm_cfg_rx(CFG);
  localparam int unsigned CB_COUNT_W = $clog2(CB.cells + 1);
  localparam int unsigned QUEUES_PER_HOST = CFG.funcs_per_host * CFG.classes;
  localparam int unsigned COMMIT_ACKS = 8;
  localparam int unsigned OUT_FRAMES = CFG.egress_frames;

  // CONFIGURATION AND INITIALIZATION
  rx_cfg_t                   cfg;
  tx_cfg_t                   tx_cfg;
  rx_cfg_t                   cfg_shadow;
  tx_cfg_t                   tx_cfg_shadow;
  logic                      commit_req;
  logic    [COMMIT_ACKS-1:0] commit_ack;
  logic                      admission_commit_req;
  logic                      admission_commit_ack;
  logic    [  CFG.hosts-1:0] host_commit_ack;
  logic                      pfc_commit_ack;
  logic                      cfg_commit;
  logic                      cb_init_done;
  logic                      qm_init_done;
  logic                      acct_init_done;
  logic                      stats_init_done;
  logic                      init_done;

  logic                      tx_init_done;
  logic                      fetch_commit_ack;
  logic                      port_commit_ack;
  logic                      db_ovf;

  assign init_done = cb_init_done & qm_init_done & acct_init_done & tx_init_done & stats_init_done;

  // INGRESS AND ADMISSION
  logic                                                           frm_valid;
  logic                                                           frm_ready;
  rx_frame_t                                                      frm;
  logic                                                           dec_valid;
  logic                                                           dec_keep;
  logic                                                           eop_valid;
  rx_eop_t                                                        eop;
  logic                                                           err_valid;
  rx_event_t                                                      err;
  logic                                                           rx_ev_valid;
  rx_event_t                                                      rx_ev;
  logic                                                           adm_end_valid;
  logic                                                           adm_end_ready;
  cb_copy_t                                                       adm_end;
  acct_hr_t                                                       adm_end_hr;
  logic                                                           flr_sweep_valid;
  logic           [       FUNC_W-1:0]                             flr_sweep_func;
  logic                                                           flr_sweep_done;

  // CELL BUFFER
  logic           [   CB_COUNT_W-1:0]                             cb_avail;
  logic                                                           rsv_valid;
  logic           [      NCELL_W-1:0]                             rsv_cells;
  logic                                                           rsv_ret_valid;
  logic           [      NCELL_W-1:0]                             rsv_ret_cells;
  logic                                                           wr_valid;
  logic                                                           wr_ready;
  cb_wr_t                                                         wr;
  logic           [       CELL_W-1:0]                             wr_ptr;
  logic                                                           rcl_in_valid;
  logic                                                           rcl_in_ready;
  cb_chain_t                                                      rcl_in;
  logic                                                           walk_valid;
  logic                                                           walk_ready;
  cb_walk_t                                                       walk;
  logic                                                           walk_rsp_valid;
  cb_walk_rsp_t                                                   walk_rsp;
  logic                                                           rd_valid;
  logic                                                           rd_ready;
  cb_rd_t                                                         rd;
  logic                                                           rd_rsp_valid;
  cb_rd_rsp_t                                                     rd_rsp;
  logic                                                           copy_valid;
  logic                                                           copy_ready;
  cb_copy_t                                                       copy;
  logic                                                           copy_rsp_valid;
  logic                                                           copy_rsp_last;
  logic                                                           copy_rsp_hr;
  logic                                                           rcl_rd_valid;
  logic                                                           rcl_rd_ready;
  cb_chain_t                                                      rcl_rd;
  logic                                                           rcl_rd_held;
  logic                                                           rcl_held_done;
  logic                                                           rcl_last_held_done;
  logic           [   CB_COUNT_W-1:0]                             cb_free_cells;
  logic           [   CB_COUNT_W-1:0]                             cb_reserved_cells;
  logic           [   CB_COUNT_W-1:0]                             cb_reclaim_backlog;
  logic           [   CB_COUNT_W-1:0]                             cb_reclaim_held;

  // QUEUE MANAGER
  logic           [         PD_W-1:0]                             pd_avail;
  logic                                                           enq_valid;
  logic                                                           enq_ready;
  qm_enq_t                                                        enq;
  logic           [    QM.queues-1:0]                             q_nonempty;
  logic           [   CFG.queues-1:0]                             tx_nonempty;
  logic           [    CFG.hosts-1:0]                             grant_valid;
  logic           [    CFG.hosts-1:0]                             grant_ready;
  qm_grant_t      [    CFG.hosts-1:0]                             grant;
  logic           [    CFG.hosts-1:0][      TURNS-1:0]            withdraw_turns;
  logic           [    CFG.hosts-1:0]                             done_valid;
  qm_grant_done_t [    CFG.hosts-1:0]                             done;
  logic           [    CFG.hosts-1:0][     PCIE_W-1:0]            pcie_credit;
  logic           [    CFG.hosts-1:0]                             pcie_take_valid;
  logic           [    CFG.hosts-1:0][    NCELL_W-1:0]            pcie_take_cells;
  logic                                                           deq_valid;
  logic                                                           deq_ready;
  qm_deq_t                                                        deq;
  logic           [    CFG.hosts-1:0]                             slot_free;
  logic                                                           flush_room;
  logic                                                           flush_valid;
  logic                                                           flush_ready;
  logic           [      QUEUE_W-1:0]                             flush_qid;
  logic                                                           flush_yield;
  logic                                                           flush_done_valid;
  logic                                                           flush_done_more;
  logic           [      QUEUE_W-1:0]                             flush_done_qid;

  // FUNCTION-LEVEL RESET
  logic           [CFG.functions-1:0]                             flr_active;
  logic                                                           flr_start_valid;
  logic           [       FUNC_W-1:0]                             flr_start_func;
  logic                                                           flr_done_valid;
  logic           [       FUNC_W-1:0]                             flr_done_func;
  logic           [       FUNC_W-1:0]                             flr_inflight_func;
  logic           [    CFG.hosts-1:0]                             flr_inflight_hit;
  logic                                                           wd_flush_valid;
  logic                                                           wd_flush_ready;
  logic           [      QUEUE_W-1:0]                             wd_flush_qid;
  logic                                                           wd_flush_done_valid;
  logic           [      QUEUE_W-1:0]                             wd_flush_done_qid;
  logic                                                           tx_flush_valid;
  logic                                                           tx_flush_ready;
  logic           [      QUEUE_W-1:0]                             tx_flush_qid;
  logic                                                           tx_flush_done_valid;
  logic           [      QUEUE_W-1:0]                             tx_flush_done_qid;
  logic           [CFG.functions-1:0][      CNT_W-1:0]            tx_func_used;
  logic           [CFG.functions-1:0]                             tx_db_pending;
  logic           [CFG.functions-1:0]                             tx_grant_unsent;

  // PFC AND WATCHDOG
  logic           [    QM.queues-1:0]                             wd_drop;
  logic                                                           wdog_enter;
  logic                                                           wdog_end;
  logic           [      QUEUE_W-1:0]                             wdog_last_qid;
  logic           [      QUEUE_W-1:0]                             wdog_drop_count;
  logic           [    CFG.ports-1:0][CFG.classes-1:0]            rep_xoff;
  logic           [    CFG.ports-1:0][CFG.classes-1:0]            rep_hr_charged;
  logic           [              1:0]                             tx_err_valid;

  // ACCOUNTS
  logic                                                           acct_valid;
  logic                                                           acct_release;
  logic                                                           acct_hr;
  acct_copy_t                                                     acct;
  logic                                                           acct_depth_valid;
  logic           [        CNT_W-1:0]                             acct_depth;
  logic                                                           rel_valid;
  acct_copy_t                                                     rel;
  logic                                                           hr_rel_valid;
  acct_hr_t                                                       hr_rel;
  logic                                                           re_hr_rel_valid;
  acct_hr_t                                                       re_hr_rel;
  logic                                                           pcie_refund_valid;
  logic           [       HOST_W-1:0]                             pcie_refund_host;
  logic           [      NCELL_W-1:0]                             pcie_refund_cells;
  logic           [CFG.functions-1:0][      CNT_W-1:0]            func_min_used;
  logic           [CFG.functions-1:0][      CNT_W-1:0]            func_shared_used;
  logic           [CFG.functions-1:0][      CNT_W-1:0]            func_headroom_used;
  logic           [    CFG.hosts-1:0][      CNT_W-1:0]            host_used;
  logic           [        CNT_W-1:0]                             shared_total;
  logic           [        CNT_W-1:0]                             re_reclaim_cells;
  logic           [        CNT_W-1:0]                             reclaim_cells;
  logic           [        CNT_W-1:0]                             hr_early_cells;
  logic           [    CFG.ports-1:0][CFG.classes-1:0][CNT_W-1:0] port_hr_used;
  logic           [    CFG.ports-1:0][CFG.classes-1:0][CNT_W-1:0] lossless_used;
  logic           [  CFG.classes-1:0][      CNT_W-1:0]            class_used;
  logic           [    CFG.ports-1:0][      CNT_W-1:0]            port_used;

  // READ ENGINE AND EGRESS
  logic           [    CFG.hosts-1:0][    NCELL_W-1:0]            re_held_left;
  logic           [    CFG.hosts-1:0][     CELL_W-1:0]            re_held_head;
  logic           [    CFG.hosts-1:0]                             link_drop;
  logic           [    CFG.hosts-1:0]                             link_discard_valid;
  logic           [    CFG.hosts-1:0][    QUEUE_W-1:0]            link_discard_qid;
  logic           [    CFG.hosts-1:0][      LEN_W-1:0]            link_discard_len;
  logic           [    CFG.hosts-1:0]                             re_slot_free;
  logic           [    CFG.hosts-1:0]                             re_held_valid;
  acct_hr_t       [    CFG.hosts-1:0]                             re_held_hr;
  logic           [    CFG.hosts-1:0]                             out_stall;
  logic           [    CFG.hosts-1:0]                             out_drop;
  logic           [    CFG.hosts-1:0]                             egress_valid;
  rx_beat_t                                                       egress_beat;
  logic           [    CFG.hosts-1:0]                             egress_pop;
  logic           [    CFG.hosts-1:0]                             egress_frame_end;
  logic           [    CFG.hosts-1:0][ OUT_FRAMES-1:0]            re_hr_entries;
  logic                                                           stall_valid;
  logic                                                           rel_stall_out;
  acct_hr_t                                                       stall;

  // SCHEDULER FLAGS
  logic           [    CFG.hosts-1:0]                             desc_overflow;
  logic           [    CFG.hosts-1:0]                             pcie_overflow;
  logic           [      MAX_HOSTS:0]                             credit_ovf;

  // STATISTICS
  logic                                                           stat_req_valid;
  stat_req_t                                                      stat_req;
  logic                                                           stat_rsp_valid;
  stat_rsp_t                                                      stat_rsp;
  logic           [    CFG.hosts-1:0]                             host_frame_valid;
  stat_frame_t    [    CFG.hosts-1:0]                             host_frame;
  logic           [    CFG.ports-1:0]                             port_frame_valid;
  stat_frame_t    [    CFG.ports-1:0]                             port_frame;
  stat_frame_t                                                    tx_drop;
  logic                                                           adm_hold;
  logic           [    CFG.hosts-1:0]                             host_hold_next;
  logic           [    CFG.ports-1:0]                             port_hold_next;
  logic                                                           drop_hold;

  // REGISTERS
  always_comb begin
    commit_ack = '1;
    commit_ack[0] = admission_commit_ack;
    for (int h = 0; h < CFG.hosts; h++) begin
      commit_ack[h+1] = host_commit_ack[h];
    end
    commit_ack[5] = pfc_commit_ack;
    commit_ack[6] = fetch_commit_ack;
    commit_ack[7] = port_commit_ack;
    credit_ovf = '0;
    credit_ovf[0] = |desc_overflow;
    for (int h = 0; h < CFG.hosts; h++) begin
      credit_ovf[h+1] = pcie_overflow[h];
    end
  end

  // Admission stops taking frames while it acknowledges, so it is asked only once
  // every other consumer is ready. The schedulers take up to a few thousand cycles
  // to divide new charges, and ingress would be held off all that time.
  assign admission_commit_req = commit_req && (&commit_ack[COMMIT_ACKS-1:1]);

  hum_csr #(
      .CFG(CFG)
  ) u_csr (
      .clk(clk),
      .rst_n(rst_n),
      .paddr(paddr),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(pprot),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .stat_req_valid(stat_req_valid),
      .stat_req(stat_req),
      .stat_rsp_valid(stat_rsp_valid),
      .stat_rsp(stat_rsp),
      .cfg(cfg),
      .tx_cfg(tx_cfg),
      .cfg_shadow(cfg_shadow),
      .tx_cfg_shadow(tx_cfg_shadow),
      .commit_req(commit_req),
      .commit_ack(commit_ack),
      .cfg_commit(cfg_commit),
      .rx_ev_valid(rx_ev_valid),
      .rx_ev(rx_ev),
      .err_valid(err_valid),
      .tx_err_valid(tx_err_valid),
      .db_ovf(db_ovf),
      .wdog_enter(wdog_enter),
      .wdog_end(wdog_end),
      .wdog_last_qid(wdog_last_qid),
      .wdog_drop_count(wdog_drop_count),
      .wdog_link_drop(link_drop),
      .init_done(init_done),
      .credit_ovf(credit_ovf),
      .irq(irq),
      .flr_start_valid(flr_start_valid),
      .flr_start_func(flr_start_func),
      .flr_active(flr_active),
      .flr_done_valid(flr_done_valid),
      .flr_done_func(flr_done_func)
  );

  // FUNCTION-LEVEL RESET
  hum_flr #(
      .CFG(CFG)
  ) u_flr (
      .clk(clk),
      .rst_n(rst_n),
      .start_valid(flr_start_valid),
      .start_func(flr_start_func),
      .flr_active(flr_active),
      .done_valid(flr_done_valid),
      .done_func(flr_done_func),
      .sweep_valid(flr_sweep_valid),
      .sweep_func(flr_sweep_func),
      .sweep_done(flr_sweep_done),
      .wd_flush_valid(wd_flush_valid),
      .wd_flush_ready(wd_flush_ready),
      .wd_flush_qid(wd_flush_qid),
      .wd_flush_done_valid(wd_flush_done_valid),
      .wd_flush_done_qid(wd_flush_done_qid),
      .rx_flush_valid(flush_valid),
      .rx_flush_ready(flush_ready),
      .rx_flush_qid(flush_qid),
      .rx_flush_yield(flush_yield),
      .rx_flush_done_valid(flush_done_valid),
      .rx_flush_done_more(flush_done_more),
      .rx_flush_done_qid(flush_done_qid),
      .tx_flush_valid(tx_flush_valid),
      .tx_flush_ready(tx_flush_ready),
      .tx_flush_qid(tx_flush_qid),
      .tx_flush_done_valid(tx_flush_done_valid),
      .tx_flush_done_qid(tx_flush_done_qid),
      .func_min_used(func_min_used),
      .func_shared_used(func_shared_used),
      .func_headroom_used(func_headroom_used),
      .tx_func_used(tx_func_used),
      .tx_db_pending(tx_db_pending),
      .tx_grant_unsent(tx_grant_unsent),
      .wd_drop(wd_drop),
      .inflight_func(flr_inflight_func),
      .inflight_hit(flr_inflight_hit)
  );

  // RX INGRESS
  hum_rx_ingress #(
      .CFG(CFG)
  ) u_rx_ingress (
      .clk(clk),
      .rst_n(rst_n),
      .init_done(init_done),
      .s_rx_tdata(s_rx_tdata),
      .s_rx_tkeep(s_rx_tkeep),
      .s_rx_tlast(s_rx_tlast),
      .s_rx_tuser(s_rx_tuser),
      .s_rx_tvalid(s_rx_tvalid),
      .s_rx_tready(s_rx_tready),
      .s_rx_port(s_rx_port),
      .s_rx_bitmap(s_rx_bitmap),
      .s_rx_class(s_rx_class),
      .s_rx_len(s_rx_len),
      .frm_valid(frm_valid),
      .frm_ready(frm_ready),
      .frm(frm),
      .dec_valid(dec_valid),
      .dec_keep(dec_keep),
      .eop_valid(eop_valid),
      .eop(eop),
      .wr_valid(wr_valid),
      .wr_ready(wr_ready),
      .wr(wr),
      .wr_ptr(wr_ptr),
      .rcl_in_valid(rcl_in_valid),
      .rcl_in_ready(rcl_in_ready),
      .rcl_in(rcl_in),
      .rsv_ret_valid(rsv_ret_valid),
      .rsv_ret_cells(rsv_ret_cells),
      .err_valid(err_valid),
      .err(err)
  );

  // RX ADMISSION
  hum_rx_admission #(
      .CFG(CFG)
  ) u_rx_admission (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg),
      .commit_req(admission_commit_req),
      .commit_ack(admission_commit_ack),
      .flr(flr_active),
      .wd_drop(wd_drop),
      .link_drop(link_drop),
      .flr_sweep_valid(flr_sweep_valid),
      .flr_sweep_func(flr_sweep_func),
      .flr_sweep_done(flr_sweep_done),
      .stat_hold(adm_hold),
      .frm_valid(frm_valid),
      .frm_ready(frm_ready),
      .frm(frm),
      .dec_valid(dec_valid),
      .dec_keep(dec_keep),
      .eop_valid(eop_valid),
      .eop(eop),
      .cb_avail(CNT_W'(cb_avail)),
      .rsv_valid(rsv_valid),
      .rsv_cells(rsv_cells),
      .end_valid(adm_end_valid),
      .end_ready(adm_end_ready),
      .end_copy(adm_end),
      .end_hr(adm_end_hr),
      .pd_avail(CNT_W'(pd_avail)),
      .enq_valid(enq_valid),
      .enq_ready(enq_ready),
      .enq(enq),
      .pd_deq_valid(deq_valid && deq_ready),
      .pd_deq(deq),
      .acct_valid(acct_valid),
      .acct_release(acct_release),
      .acct_hr(acct_hr),
      .acct(acct),
      .acct_depth_valid(acct_depth_valid),
      .acct_depth(acct_depth),
      .func_min_used(func_min_used),
      .func_shared_used(func_shared_used),
      .host_used(host_used),
      .shared_total(shared_total),
      .reclaim_cells(reclaim_cells),
      .hr_early_cells(hr_early_cells),
      .port_hr_used(port_hr_used),
      .hr_rel_valid(hr_rel_valid),
      .hr_rel(hr_rel),
      .rep_xoff(rep_xoff),
      .rep_hr_charged(rep_hr_charged),
      .rx_ev_valid(rx_ev_valid),
      .rx_ev(rx_ev)
  );

  // RX ACCOUNTS
  hum_acct #(
      .CFG(CFG)
  ) u_rx_acct (
      .clk(clk),
      .rst_n(rst_n),
      .init_done(acct_init_done),
      .adm_valid(acct_valid),
      .adm_release(acct_release),
      .adm_hr(acct_hr),
      .adm(acct),
      .adm_depth_valid(acct_depth_valid),
      .adm_depth(acct_depth),
      .rel_valid(rel_valid),
      .rel(rel),
      .rel_stall_out(rel_stall_out),
      .hr_rel_valid(hr_rel_valid && !hr_rel.rep),
      .hr_rel(hr_rel),
      .stall_valid(stall_valid),
      .stall(stall),
      .func_min_used(func_min_used),
      .func_shared_used(func_shared_used),
      .func_headroom_used(func_headroom_used),
      .host_used(host_used),
      .shared_total(shared_total),
      .port_hr_used(port_hr_used),
      .lossless_used(lossless_used),
      .class_used(class_used),
      .port_used(port_used)
  );

  // RX CELL BUFFER
  hum_cell_buffer #(
      .CB(CB)
  ) u_rx_cell_buffer (
      .clk(clk),
      .rst_n(rst_n),
      .init_done(cb_init_done),
      .cb_avail(cb_avail),
      .rsv_valid(rsv_valid),
      .rsv_cells(rsv_cells),
      .rsv_ret_valid(rsv_ret_valid),
      .rsv_ret_cells(rsv_ret_cells),
      .wr_valid(wr_valid),
      .wr_ready(wr_ready),
      .wr(wr),
      .wr_ptr(wr_ptr),
      .walk_valid(walk_valid),
      .walk_ready(walk_ready),
      .walk(walk),
      .walk_rsp_valid(walk_rsp_valid),
      .walk_rsp(walk_rsp),
      .rd_valid(rd_valid),
      .rd_ready(rd_ready),
      .rd(rd),
      .rd_rsp_valid(rd_rsp_valid),
      .rd_rsp(rd_rsp),
      .copy_valid(copy_valid),
      .copy_ready(copy_ready),
      .copy(copy),
      .copy_rsp_valid(copy_rsp_valid),
      .copy_rsp_last(copy_rsp_last),
      .copy_rsp_hr(copy_rsp_hr),
      .rcl_in_valid(rcl_in_valid),
      .rcl_in_ready(rcl_in_ready),
      .rcl_in(rcl_in),
      .rcl_rd_valid(rcl_rd_valid),
      .rcl_rd_ready(rcl_rd_ready),
      .rcl_rd(rcl_rd),
      .rcl_rd_held(rcl_rd_held),
      .rcl_held_done(rcl_held_done),
      .rcl_last_held_done(rcl_last_held_done),
      .free_cells(cb_free_cells),
      .reserved_cells(cb_reserved_cells),
      .reclaim_backlog(cb_reclaim_backlog),
      .reclaim_held(cb_reclaim_held)
  );

  // RECLAIM COUNT
  // Cells whose accounts are released but which the walker has not freed yet:
  // discarded chains in the read engine, the chain of a dropped frame at the ingress
  // output and the walker's own backlog less its held chains, which are still in their
  // accounts. The sum is registered, so it rises and falls
  // one cycle after its parts. The rise still reaches admission ahead of the account
  // release, which takes at least three cycles more, and the fall comes after the
  // freed cell is in cb_avail.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reclaim_cells <= '0;
    end else begin
      reclaim_cells <= CNT_W'(cb_reclaim_backlog) - CNT_W'(cb_reclaim_held) + re_reclaim_cells +
          (rcl_in_valid ? CNT_W'(rcl_in.ncells) : '0);
    end
  end

  // RX QUEUE MANAGER
  hum_queue_mgr #(
      .QM(QM)
  ) u_rx_queue_mgr (
      .clk(clk),
      .rst_n(rst_n),
      .init_done(qm_init_done),
      .pd_avail(pd_avail),
      .enq_valid(enq_valid),
      .enq_ready(enq_ready),
      .enq(enq),
      .q_nonempty(q_nonempty),
      .grant_valid(grant_valid),
      .grant_ready(grant_ready),
      .grant(grant),
      .done_valid(done_valid),
      .done(done),
      .withdraw_turns(withdraw_turns),
      .pause('0),
      .func_stop(flr_active),
      .pcie_credit(pcie_credit),
      .pcie_take_valid(pcie_take_valid),
      .pcie_take_cells(pcie_take_cells),
      .deq_valid(deq_valid),
      .deq_ready(deq_ready),
      .deq(deq),
      .slot_free(slot_free),
      .flush_room(flush_room),
      .flush_valid(flush_valid),
      .flush_ready(flush_ready),
      .flush_qid(flush_qid),
      .flush_yield(flush_yield),
      .flush_done_valid(flush_done_valid),
      .flush_done_more(flush_done_more),
      .flush_done_qid(flush_done_qid)
  );

  // RX READ ENGINE
  hum_read_engine #(
      .CFG(CFG)
  ) u_rx_read_engine (
      .clk(clk),
      .rst_n(rst_n),
      .deq_valid(deq_valid),
      .deq_ready(deq_ready),
      .deq(deq),
      .slot_free(re_slot_free),
      .flush_room(flush_room),
      .flr(flr_active),
      .link_drop(out_drop),
      .inflight_func(flr_inflight_func),
      .inflight_hit(flr_inflight_hit),
      .walk_valid(walk_valid),
      .walk_ready(walk_ready),
      .walk(walk),
      .walk_rsp_valid(walk_rsp_valid),
      .walk_rsp(walk_rsp),
      .rd_valid(rd_valid),
      .rd_ready(rd_ready),
      .rd(rd),
      .rd_rsp_valid(rd_rsp_valid),
      .rd_rsp(rd_rsp),
      .copy_valid(copy_valid),
      .copy_ready(copy_ready),
      .copy(copy),
      .copy_rsp_valid(copy_rsp_valid),
      .copy_rsp_last(copy_rsp_last),
      .copy_rsp_hr(copy_rsp_hr),
      .rcl_rd_valid(rcl_rd_valid),
      .rcl_rd_ready(rcl_rd_ready),
      .rcl_rd(rcl_rd),
      .rcl_rd_held(rcl_rd_held),
      .rcl_held_done(rcl_held_done),
      .rcl_last_held_done(rcl_last_held_done),
      .adm_end_valid(adm_end_valid),
      .adm_end_ready(adm_end_ready),
      .adm_end(adm_end),
      .adm_end_hr(adm_end_hr),
      .rel_valid(rel_valid),
      .rel(rel),
      .rel_stall_out(rel_stall_out),
      .hr_rel_valid(re_hr_rel_valid),
      .hr_rel(re_hr_rel),
      .reclaim_cells(re_reclaim_cells),
      .pcie_refund_valid(pcie_refund_valid),
      .pcie_refund_host(pcie_refund_host),
      .pcie_refund_cells(pcie_refund_cells),
      .link_discard_valid(link_discard_valid),
      .link_discard_qid(link_discard_qid),
      .link_discard_len(link_discard_len),
      .egress_valid(egress_valid),
      .egress_beat(egress_beat),
      .egress_pop(egress_pop),
      .egress_frame_end(egress_frame_end),
      .held_valid(re_held_valid),
      .held_hr(re_held_hr),
      .held_left(re_held_left),
      .held_head(re_held_head),
      .hr_entries(re_hr_entries),
      .stall_valid(stall_valid),
      .stall(stall)
  );

  assign out_stall = m_host_tvalid & ~m_host_tready;

  // RX HOST SCHEDULERS AND LINKS
  for (genvar h = 0; h < CFG.hosts; h++) begin : g_host
    hum_rx_host_sched #(
        .CFG(CFG)
    ) u_sched (
        .clk(clk),
        .rst_n(rst_n),
        .host_id(HOST_W'(h)),
        .cfg(cfg),
        .cfg_shadow(cfg_shadow),
        .cfg_commit(cfg_commit),
        .commit_req(commit_req),
        .commit_ack(host_commit_ack[h]),
        .q_nonempty(q_nonempty[h*QUEUES_PER_HOST+:QUEUES_PER_HOST]),
        .flr(flr_active[h*CFG.funcs_per_host+:CFG.funcs_per_host]),
        .desc_valid(rx_desc_valid),
        .desc_func(rx_desc_func),
        .desc_count(rx_desc_count),
        .pcie_ret_valid(pcie_cred_valid[h]),
        .pcie_ret_cells(pcie_cred_cells[h]),
        .pcie_refund_valid(pcie_refund_valid && (32'(pcie_refund_host) == h)),
        .pcie_refund_cells(pcie_refund_cells),
        .desc_refund_valid(link_discard_valid[h]),
        .desc_refund_func(queue_func(CFG, link_discard_qid[h])),
        .grant_valid(grant_valid[h]),
        .grant_ready(grant_ready[h]),
        .grant(grant[h]),
        .withdraw_turns(withdraw_turns[h]),
        .done_valid(done_valid[h]),
        .done(done[h]),
        .pcie_credit(pcie_credit[h]),
        .pcie_take_valid(pcie_take_valid[h]),
        .pcie_take_cells(pcie_take_cells[h]),
        .desc_overflow(desc_overflow[h]),
        .pcie_overflow(pcie_overflow[h])
    );

    // The read engine sees a beat leave from the link handshake, so that tready
    // reaches no output of the adapter.
    assign egress_pop[h]       = m_host_tvalid[h] && m_host_tready[h];
    assign egress_frame_end[h] = egress_pop[h] && m_host_tlast[h];

    hum_egress #(
        .CFG(CFG)
    ) u_egress (
        .clk(clk),
        .rst_n(rst_n),
        .beat_valid(egress_valid[h]),
        .beat(egress_beat),
        .hold_next(host_hold_next[h]),
        .m_tdata(m_host_tdata[h]),
        .m_tkeep(m_host_tkeep[h]),
        .m_tlast(m_host_tlast[h]),
        .m_tvalid(m_host_tvalid[h]),
        .m_tready(m_host_tready[h]),
        .m_func(m_host_func[h]),
        .m_class(m_host_class[h]),
        .m_len(m_host_len[h]),
        .m_ecn(m_host_ecn[h])
    );
  end

  // PFC AND WATCHDOG

  hum_pfc_wdog #(
      .CFG(CFG)
  ) u_pfc_wdog (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg),
      .commit_req(commit_req),
      .commit_ack(pfc_commit_ack),
      .lossless_used(lossless_used),
      .headroom_used(port_hr_used),
      .rep_xoff(rep_xoff),
      .rep_hr_charged(rep_hr_charged),
      .xoff_req(xoff_req),
      .q_nonempty(q_nonempty),
      .enq_valid(enq_valid),
      .enq_ready(enq_ready),
      .enq(enq),
      .deq_valid(deq_valid),
      .deq_ready(deq_ready),
      .deq(deq),
      .flr(flr_active),
      .flush_valid(wd_flush_valid),
      .flush_ready(wd_flush_ready),
      .flush_qid(wd_flush_qid),
      .flush_done_valid(wd_flush_done_valid),
      .flush_done_qid(wd_flush_done_qid),
      .wd_drop(wd_drop),
      .wd_enter(wdog_enter),
      .wd_end(wdog_end),
      .wd_last_qid(wdog_last_qid),
      .wd_drop_count(wdog_drop_count),
      .out_stall(out_stall),
      .held_valid(re_held_valid),
      .held_hr(re_held_hr),
      .held_left(re_held_left),
      .held_head(re_held_head),
      .hr_entries(re_hr_entries),
      .out_drop(out_drop),
      .link_drop(link_drop),
      .slot_free_in(re_slot_free),
      .slot_free_out(slot_free),
      .hr_in_valid(re_hr_rel_valid),
      .hr_in(re_hr_rel),
      .hr_out_valid(hr_rel_valid),
      .hr_out(hr_rel),
      .hr_early_cells(hr_early_cells)
  );

  // TRANSMIT PATH
  tx_db_t    s_db;
  tx_fetch_t m_fetch;

  always_comb begin
    s_db.func   = s_db_func;
    s_db.tclass = s_db_class;
    s_db.len    = s_db_len;
    s_db.handle = s_db_handle;
  end

  assign m_fetch_func   = m_fetch.func;
  assign m_fetch_class  = m_fetch.tclass;
  assign m_fetch_len    = m_fetch.len;
  assign m_fetch_handle = m_fetch.handle;

  hum_tx_path #(
      .CFG(CFG)
  ) u_tx_path (
      .clk(clk),
      .rst_n(rst_n),
      .init_done(init_done),
      .tx_init_done(tx_init_done),
      .cfg(tx_cfg),
      .cfg_shadow(tx_cfg_shadow),
      .cfg_commit(cfg_commit),
      .commit_req(commit_req),
      .fetch_commit_ack(fetch_commit_ack),
      .port_commit_ack(port_commit_ack),
      .func_enable(cfg.func_enable[CFG.functions-1:0]),
      .func_stop(flr_active),
      .s_db_valid(s_db_valid),
      .s_db_ready(s_db_ready),
      .s_db(s_db),
      .m_dbc_valid(m_dbc_valid),
      .m_dbc_queue(m_dbc_queue),
      .m_fetch_valid(m_fetch_valid),
      .m_fetch_ready(m_fetch_ready),
      .m_fetch(m_fetch),
      .s_txd_tdata(s_txd_tdata),
      .s_txd_tkeep(s_txd_tkeep),
      .s_txd_tlast(s_txd_tlast),
      .s_txd_tuser(s_txd_tuser),
      .s_txd_tvalid(s_txd_tvalid),
      .s_txd_tready(s_txd_tready),
      .m_port_tdata(m_port_tdata),
      .m_port_tkeep(m_port_tkeep),
      .m_port_tlast(m_port_tlast),
      .m_port_tvalid(m_port_tvalid),
      .m_port_tready(m_port_tready),
      .m_port_func(m_port_func),
      .m_port_class(m_port_class),
      .m_port_len(m_port_len),
      .pause_rx(pause_rx),
      .port_hold_next(port_hold_next),
      .drop_hold(drop_hold),
      .flush_valid(tx_flush_valid),
      .flush_ready(tx_flush_ready),
      .flush_qid(tx_flush_qid),
      .flush_done_valid(tx_flush_done_valid),
      .flush_done_qid(tx_flush_done_qid),
      .func_used(tx_func_used),
      .db_pending(tx_db_pending),
      .grant_unsent(tx_grant_unsent),
      .err_valid(tx_err_valid),
      .drop_func(tx_drop.func),
      .drop_class(tx_drop.tclass),
      .drop_len(tx_drop.len),
      .db_ovf(db_ovf),
      .tx_nonempty(tx_nonempty)
  );

  // STATISTICS
  // Frames are counted at the last-beat handshake of each output link.
  always_comb begin
    for (int h = 0; h < CFG.hosts; h++) begin
      host_frame_valid[h]  = m_host_tvalid[h] && m_host_tready[h] && m_host_tlast[h];
      host_frame[h].func   = m_host_func[h];
      host_frame[h].tclass = m_host_class[h];
      host_frame[h].len    = m_host_len[h];
    end
    for (int p = 0; p < CFG.ports; p++) begin
      port_frame_valid[p]  = m_port_tvalid[p] && m_port_tready[p] && m_port_tlast[p];
      port_frame[p].func   = m_port_func[p];
      port_frame[p].tclass = m_port_class[p];
      port_frame[p].len    = m_port_len[p];
    end
  end

  hum_stats #(
      .CFG(CFG)
  ) u_stats (
      .clk(clk),
      .rst_n(rst_n),
      .init_done(stats_init_done),
      .stat_req_valid(stat_req_valid),
      .stat_req(stat_req),
      .stat_rsp_valid(stat_rsp_valid),
      .stat_rsp(stat_rsp),
      .rx_ev_valid(rx_ev_valid),
      .rx_ev(rx_ev),
      .host_frame_valid(host_frame_valid),
      .host_frame(host_frame),
      .port_frame_valid(port_frame_valid),
      .port_frame(port_frame),
      .tx_drop_valid(tx_err_valid[1]),
      .tx_drop(tx_drop),
      .xoff_req(xoff_req),
      .pause_rx(pause_rx),
      .link_discard_valid(link_discard_valid),
      .link_discard_qid(link_discard_qid),
      .link_discard_len(link_discard_len),
      .rx_nonempty(q_nonempty),
      .tx_nonempty(tx_nonempty),
      .tx_func_port(tx_cfg.func_port[CFG.functions-1:0]),
      .adm_hold(adm_hold),
      .host_hold_next(host_hold_next),
      .port_hold_next(port_hold_next),
      .drop_hold(drop_hold)
  );

  // Status that only later units read
  logic unused;

  assign unused = ^{err, m_fetch.port, cb_free_cells, cb_reserved_cells, class_used, port_used};

endmodule
