// Register block in the small build.
module hum_csr_small
  import hum_pkg::*;
(
    input logic clk,
    input logic rst_n,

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

    output logic      stat_req_valid,
    output stat_req_t stat_req,
    input  logic      stat_rsp_valid,
    input  stat_rsp_t stat_rsp,

    output rx_cfg_t       cfg,
    output tx_cfg_t       tx_cfg,
    output rx_cfg_t       cfg_shadow,
    output tx_cfg_t       tx_cfg_shadow,
    output logic          commit_req,
    input  logic    [7:0] commit_ack,
    output logic          cfg_commit,

    input  logic                                rx_ev_valid,
    input  rx_event_t                           rx_ev,
    input  logic                                err_valid,
    input  logic      [                    1:0] tx_err_valid,
    input  logic                                db_ovf,
    input  logic                                wdog_enter,
    input  logic                                wdog_end,
    input  logic      [            QUEUE_W-1:0] wdog_last_qid,
    input  logic      [            QUEUE_W-1:0] wdog_drop_count,
    input  logic      [HUM_CFG_SMALL.hosts-1:0] wdog_link_drop,
    input  logic                                init_done,
    input  logic      [            MAX_HOSTS:0] credit_ovf,
    output logic                                irq,

    output logic                               flr_start_valid,
    output logic [                 FUNC_W-1:0] flr_start_func,
    input  logic [HUM_CFG_SMALL.functions-1:0] flr_active,
    input  logic                               flr_done_valid,
    input  logic [                 FUNC_W-1:0] flr_done_func
);

  hum_csr #(
      .CFG(HUM_CFG_SMALL)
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
      .commit_ack     (commit_ack),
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
      .credit_ovf     (credit_ovf),
      .irq            (irq),
      .flr_start_valid(flr_start_valid),
      .flr_start_func (flr_start_func),
      .flr_active     (flr_active),
      .flr_done_valid (flr_done_valid),
      .flr_done_func  (flr_done_func)
  );

endmodule
