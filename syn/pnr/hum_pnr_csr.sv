// Register block for layout, with only the configuration fields that the units read as ports.
module hum_pnr_csr
  import hum_pkg::*;
#(
    parameter hum_cfg_t CFG = HUM_CFG_SMALL,
    localparam int unsigned NF = CFG.functions,
    localparam int unsigned NC = CFG.classes,
    localparam int unsigned NP = CFG.ports,
    localparam int unsigned NH = CFG.hosts,
    localparam int unsigned COMMIT_ACKS = 8,
    localparam int unsigned OVF_W = MAX_HOSTS + 1
) (
    input logic clk,
    input logic rst_n,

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

    // STATISTICS WINDOW
    output logic      stat_req_valid,
    output stat_req_t stat_req,
    input  logic      stat_rsp_valid,
    input  stat_rsp_t stat_rsp,

    // ACTIVE RX CONFIGURATION
    output logic [         NF-1:0]                          rx_func_enable,
    output logic [         NF-1:0][WEIGHT_W-1:0]            rx_func_weight,
    output logic [         NF-1:0][   CNT_W-1:0]            rx_func_min,
    output logic [         NF-1:0][ ALPHA_W-1:0]            rx_func_alpha,
    output logic [      CNT_W-1:0]                          rx_shared_size,
    output logic [         NH-1:0][   CNT_W-1:0]            rx_host_quota,
    output logic [         NP-1:0][      NC-1:0]            rx_lossless,
    output logic [         NP-1:0][      NC-1:0][CNT_W-1:0] rx_headroom,
    output logic [         NP-1:0][      NC-1:0][CNT_W-1:0] rx_xoff_thr,
    output logic [         NP-1:0][      NC-1:0][CNT_W-1:0] rx_xon_thr,
    output logic [         NC-1:0]                          rx_ecn_enable,
    output logic [         NC-1:0][   CNT_W-1:0]            rx_ecn_thr,
    output logic [         NC-1:0]                          rx_class_strict,
    output logic [         NC-1:0][WEIGHT_W-1:0]            rx_class_weight,
    output logic [WDOG_TICK_W-1:0]                          rx_wdog_tick,
    output logic [ WDOG_CNT_W-1:0]                          rx_wdog_limit,
    output logic [ WDOG_CNT_W-1:0]                          rx_wdog_recovery,
    output logic [      CNT_W-1:0]                          rx_rep_lossy,
    output logic [      CNT_W-1:0]                          rx_rep_xoff,
    output logic [      CNT_W-1:0]                          rx_rep_cells,

    // ACTIVE TX CONFIGURATION
    output logic [   NF-1:0][     PORT_W-1:0]            tx_func_port,
    output logic [   NF-1:0][   WEIGHT_W-1:0]            tx_func_weight,
    output logic [   NF-1:0][      CNT_W-1:0]            tx_func_quota,
    output logic [   NF-1:0][      CNT_W-1:0]            tx_func_rate,
    output logic [   NF-1:0][      CNT_W-1:0]            tx_func_burst,
    output logic [   NC-1:0][   WEIGHT_W-1:0]            tx_class_weight,
    output logic [   NC-1:0]                             tx_class_strict,
    output logic [   NC-1:0][CAP_SHIFT_W-1:0]            tx_cap_shift,
    output logic [   NP-1:0][         NC-1:0][CNT_W-1:0] tx_pc_cap,
    output logic [CNT_W-1:0]                             tx_token_period,

    // SHADOW WEIGHTS FOR THE SCHEDULERS
    output logic [NF-1:0][WEIGHT_W-1:0] shadow_rx_func_weight,
    output logic [NF-1:0][WEIGHT_W-1:0] shadow_tx_func_weight,
    output logic [NC-1:0][WEIGHT_W-1:0] shadow_tx_class_weight,

    // COMMIT
    output logic                   commit_req,
    input  logic [COMMIT_ACKS-1:0] commit_ack,
    output logic                   cfg_commit,

    // EVENTS AND STATUS
    input  logic                    rx_ev_valid,
    input  rx_event_t               rx_ev,
    input  logic                    err_valid,
    input  logic      [        1:0] tx_err_valid,
    input  logic                    db_ovf,
    input  logic                    wdog_enter,
    input  logic                    wdog_end,
    input  logic      [QUEUE_W-1:0] wdog_last_qid,
    input  logic      [QUEUE_W-1:0] wdog_drop_count,
    input  logic      [     NH-1:0] wdog_link_drop,
    input  logic                    init_done,
    input  logic      [  OVF_W-1:0] credit_ovf,
    output logic                    irq,

    // FUNCTION-LEVEL RESET
    output logic              flr_start_valid,
    output logic [FUNC_W-1:0] flr_start_func,
    input  logic [    NF-1:0] flr_active,
    input  logic              flr_done_valid,
    input  logic [FUNC_W-1:0] flr_done_func
);

  // The top ties the acknowledge of each host scheduler it does not build high
  // and its credit overflow low, so they are constants here too.
  logic    [COMMIT_ACKS-1:0] ack;
  logic    [      OVF_W-1:0] ovf;
  rx_cfg_t                   cfg;
  tx_cfg_t                   tx_cfg;
  rx_cfg_t                   cfg_shadow;
  tx_cfg_t                   tx_cfg_shadow;

  always_comb begin
    ack = commit_ack;
    ovf = credit_ovf;
    for (int unsigned h = NH; h < MAX_HOSTS; h++) begin
      ack[h+1] = 1'b1;
      ovf[h+1] = 1'b0;
    end
  end

  hum_csr #(
      .CFG(CFG)
  ) u_csr (
      .clk            (clk),
      .rst_n          (rst_n),
      .paddr          (paddr),
      .psel           (psel),
      .penable        (penable),
      .pwrite         (pwrite),
      .pwdata         (pwdata),
      .pstrb          (pstrb),
      .pprot          (pprot),
      .prdata         (prdata),
      .pready         (pready),
      .pslverr        (pslverr),
      .stat_req_valid (stat_req_valid),
      .stat_req       (stat_req),
      .stat_rsp_valid (stat_rsp_valid),
      .stat_rsp       (stat_rsp),
      .cfg            (cfg),
      .tx_cfg         (tx_cfg),
      .cfg_shadow     (cfg_shadow),
      .tx_cfg_shadow  (tx_cfg_shadow),
      .commit_req     (commit_req),
      .commit_ack     (ack),
      .cfg_commit     (cfg_commit),
      .rx_ev_valid    (rx_ev_valid),
      .rx_ev          (rx_ev),
      .err_valid      (err_valid),
      .tx_err_valid   (tx_err_valid),
      .db_ovf         (db_ovf),
      .wdog_enter     (wdog_enter),
      .wdog_end       (wdog_end),
      .wdog_last_qid  (wdog_last_qid),
      .wdog_drop_count(wdog_drop_count),
      .wdog_link_drop (wdog_link_drop),
      .init_done      (init_done),
      .credit_ovf     (ovf),
      .irq            (irq),
      .flr_start_valid(flr_start_valid),
      .flr_start_func (flr_start_func),
      .flr_active     (flr_active),
      .flr_done_valid (flr_done_valid),
      .flr_done_func  (flr_done_func)
  );

  // FIELDS THE UNITS READ
  // The rest of each table reaches no unit, so its pins are left out.
  always_comb begin
    for (int unsigned f = 0; f < NF; f++) begin
      rx_func_enable[f]        = cfg.func_enable[f];
      rx_func_weight[f]        = cfg.func_weight[f];
      rx_func_min[f]           = cfg.func_min[f];
      rx_func_alpha[f]         = cfg.func_alpha[f];
      tx_func_port[f]          = tx_cfg.func_port[f];
      tx_func_weight[f]        = tx_cfg.func_weight[f];
      tx_func_quota[f]         = tx_cfg.func_quota[f];
      tx_func_rate[f]          = tx_cfg.func_rate[f];
      tx_func_burst[f]         = tx_cfg.func_burst[f];
      shadow_rx_func_weight[f] = cfg_shadow.func_weight[f];
      shadow_tx_func_weight[f] = tx_cfg_shadow.func_weight[f];
    end
    for (int unsigned h = 0; h < NH; h++) rx_host_quota[h] = cfg.host_quota[h];
    for (int unsigned c = 0; c < NC; c++) begin
      rx_ecn_enable[c]          = cfg.ecn_enable[c];
      rx_ecn_thr[c]             = cfg.ecn_thr[c];
      rx_class_strict[c]        = cfg.class_strict[c];
      rx_class_weight[c]        = cfg.class_weight[c];
      tx_class_weight[c]        = tx_cfg.class_weight[c];
      tx_class_strict[c]        = tx_cfg.class_strict[c];
      tx_cap_shift[c]           = tx_cfg.cap_shift[c];
      shadow_tx_class_weight[c] = tx_cfg_shadow.class_weight[c];
      for (int unsigned p = 0; p < NP; p++) begin
        rx_lossless[p][c] = cfg.lossless[p][c];
        rx_headroom[p][c] = cfg.headroom[p][c];
        rx_xoff_thr[p][c] = cfg.xoff_thr[p][c];
        rx_xon_thr[p][c]  = cfg.xon_thr[p][c];
        tx_pc_cap[p][c]   = tx_cfg.pc_cap[p][c];
      end
    end
  end

  assign rx_shared_size   = cfg.shared_size;
  assign rx_wdog_tick     = cfg.wdog_tick;
  assign rx_wdog_limit    = cfg.wdog_limit;
  assign rx_wdog_recovery = cfg.wdog_recovery;
  assign rx_rep_lossy     = cfg.rep_lossy;
  assign rx_rep_xoff      = cfg.rep_xoff;
  assign rx_rep_cells     = cfg.rep_cells;
  assign tx_token_period  = tx_cfg.token_period;

endmodule
