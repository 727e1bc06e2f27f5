// RX admission for layout, with only the configuration fields it reads as ports.
module hum_pnr_admission
  import hum_pkg::*;
#(
    parameter hum_cfg_t CFG = HUM_CFG_SMALL,
    localparam int unsigned NF = CFG.functions,
    localparam int unsigned NC = CFG.classes,
    localparam int unsigned NP = CFG.ports,
    localparam int unsigned NH = CFG.hosts,
    localparam int unsigned CB_COUNT_W = $clog2(cb_cfg_rx(CFG).cells + 1)
) (
    input logic clk,
    input logic rst_n,

    // CONFIGURATION FIELDS
    input  logic [         NF-1:0]                         func_enable,
    input  logic [         NF-1:0][  CNT_W-1:0]            func_min,
    input  logic [         NF-1:0][ALPHA_W-1:0]            func_alpha,
    input  logic [      CNT_W-1:0]                         shared_size,
    input  logic [         NH-1:0][  CNT_W-1:0]            host_quota,
    input  logic [         NP-1:0][     NC-1:0]            lossless,
    input  logic [         NP-1:0][     NC-1:0][CNT_W-1:0] headroom,
    input  logic [         NC-1:0]                         ecn_enable,
    input  logic [         NC-1:0][  CNT_W-1:0]            ecn_thr,
    input  logic [WDOG_TICK_W-1:0]                         wdog_tick,
    input  logic [      CNT_W-1:0]                         rep_lossy,
    input  logic [      CNT_W-1:0]                         rep_xoff,
    input  logic [      CNT_W-1:0]                         rep_cells,
    input  logic                                           commit_req,
    output logic                                           commit_ack,

    input  logic [        NF-1:0] flr,
    input  logic [CFG.queues-1:0] wd_drop,
    input  logic [        NH-1:0] link_drop,
    input  logic                  flr_sweep_valid,
    input  logic [    FUNC_W-1:0] flr_sweep_func,
    output logic                  flr_sweep_done,
    input  logic                  stat_hold,

    // INGRESS
    input  logic      frm_valid,
    output logic      frm_ready,
    input  rx_frame_t frm,
    output logic      dec_valid,
    output logic      dec_keep,
    input  logic      eop_valid,
    input  rx_eop_t   eop,

    // CELL BUFFER
    input  logic [CB_COUNT_W-1:0] cb_avail,
    output logic                  rsv_valid,
    output logic [   NCELL_W-1:0] rsv_cells,

    // REFUSED COPIES
    output logic     end_valid,
    input  logic     end_ready,
    output cb_copy_t end_copy,
    output acct_hr_t end_hr,

    // QUEUE MANAGER
    input  logic    [CNT_W-1:0] pd_avail,
    output logic                enq_valid,
    input  logic                enq_ready,
    output qm_enq_t             enq,
    input  logic                pd_deq_valid,
    input  qm_deq_t             pd_deq,

    // ACCOUNTS
    output logic                                         acct_valid,
    output logic                                         acct_release,
    output logic                                         acct_hr,
    output acct_copy_t                                   acct,
    input  logic                                         acct_depth_valid,
    input  logic       [CNT_W-1:0]                       acct_depth,
    input  logic       [   NF-1:0][CNT_W-1:0]            func_min_used,
    input  logic       [   NF-1:0][CNT_W-1:0]            func_shared_used,
    input  logic       [   NH-1:0][CNT_W-1:0]            host_used,
    input  logic       [CNT_W-1:0]                       shared_total,
    input  logic       [CNT_W-1:0]                       reclaim_cells,
    input  logic       [CNT_W-1:0]                       hr_early_cells,
    input  logic       [   NP-1:0][   NC-1:0][CNT_W-1:0] port_hr_used,
    input  logic                                         hr_rel_valid,
    input  acct_hr_t                                     hr_rel,

    output logic [NP-1:0][NC-1:0] rep_xoff_req,
    output logic [NP-1:0][NC-1:0] rep_hr_charged,

    // EVENTS
    output logic      rx_ev_valid,
    output rx_event_t rx_ev
);

  // Fields the unit does not read are tied off, so they get no pins. The
  // buffer count is zero-extended in the top.
  rx_cfg_t cfg;

  always_comb begin
    cfg = '0;
    for (int unsigned f = 0; f < NF; f++) begin
      cfg.func_enable[f] = func_enable[f];
      cfg.func_min[f]    = func_min[f];
      cfg.func_alpha[f]  = func_alpha[f];
    end
    cfg.shared_size = shared_size;
    for (int unsigned h = 0; h < NH; h++) cfg.host_quota[h] = host_quota[h];
    for (int unsigned p = 0; p < NP; p++) begin
      for (int unsigned c = 0; c < NC; c++) begin
        cfg.lossless[p][c] = lossless[p][c];
        cfg.headroom[p][c] = headroom[p][c];
      end
    end
    for (int unsigned c = 0; c < NC; c++) begin
      cfg.ecn_enable[c] = ecn_enable[c];
      cfg.ecn_thr[c]    = ecn_thr[c];
    end
    cfg.wdog_tick = wdog_tick;
    cfg.rep_lossy = rep_lossy;
    cfg.rep_xoff  = rep_xoff;
    cfg.rep_cells = rep_cells;
  end

  hum_rx_admission #(
      .CFG(CFG)
  ) u_admission (
      .clk             (clk),
      .rst_n           (rst_n),
      .cfg             (cfg),
      .commit_req      (commit_req),
      .commit_ack      (commit_ack),
      .flr             (flr),
      .wd_drop         (wd_drop),
      .link_drop       (link_drop),
      .flr_sweep_valid (flr_sweep_valid),
      .flr_sweep_func  (flr_sweep_func),
      .flr_sweep_done  (flr_sweep_done),
      .stat_hold       (stat_hold),
      .frm_valid       (frm_valid),
      .frm_ready       (frm_ready),
      .frm             (frm),
      .dec_valid       (dec_valid),
      .dec_keep        (dec_keep),
      .eop_valid       (eop_valid),
      .eop             (eop),
      .cb_avail        (CNT_W'(cb_avail)),
      .rsv_valid       (rsv_valid),
      .rsv_cells       (rsv_cells),
      .end_valid       (end_valid),
      .end_ready       (end_ready),
      .end_copy        (end_copy),
      .end_hr          (end_hr),
      .pd_avail        (pd_avail),
      .enq_valid       (enq_valid),
      .enq_ready       (enq_ready),
      .enq             (enq),
      .pd_deq_valid    (pd_deq_valid),
      .pd_deq          (pd_deq),
      .acct_valid      (acct_valid),
      .acct_release    (acct_release),
      .acct_hr         (acct_hr),
      .acct            (acct),
      .acct_depth_valid(acct_depth_valid),
      .acct_depth      (acct_depth),
      .func_min_used   (func_min_used),
      .func_shared_used(func_shared_used),
      .host_used       (host_used),
      .shared_total    (shared_total),
      .reclaim_cells   (reclaim_cells),
      .hr_early_cells  (hr_early_cells),
      .port_hr_used    (port_hr_used),
      .hr_rel_valid    (hr_rel_valid),
      .hr_rel          (hr_rel),
      .rep_xoff        (rep_xoff_req),
      .rep_hr_charged  (rep_hr_charged),
      .rx_ev_valid     (rx_ev_valid),
      .rx_ev           (rx_ev)
  );

endmodule
