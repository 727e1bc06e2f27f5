// Register block and statistics unit together, for the register map sweep.
module hum_map_tb
  import hum_pkg::*;
#(
    parameter bit SMALL = 1'b0,
    localparam hum_cfg_t CFG = SMALL ? HUM_CFG_SMALL : HUM_CFG_LARGE
) (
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
    output logic                  init_done
);

  logic                      stat_req_valid;
  stat_req_t                 stat_req;
  logic                      stat_rsp_valid;
  stat_rsp_t                 stat_rsp;
  rx_cfg_t                   cfg;
  tx_cfg_t                   tx_cfg;
  rx_cfg_t                   cfg_shadow;
  tx_cfg_t                   tx_cfg_shadow;
  logic                      commit_req;
  logic                      cfg_commit;
  logic                      irq;
  logic                      adm_hold;
  logic      [CFG.hosts-1:0] host_hold;
  logic      [CFG.ports-1:0] port_hold;
  logic                      drop_hold;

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
      .commit_ack     ('1),
      .cfg_commit     (cfg_commit),
      .flr_start_valid(),
      .flr_start_func (),
      .flr_active     ('0),
      .flr_done_valid (1'b0),
      .flr_done_func  ('0),
      .rx_ev_valid    (1'b0),
      .rx_ev          ('0),
      .err_valid      (1'b0),
      .tx_err_valid   ('0),
      .db_ovf         (1'b0),
      .wdog_enter     (1'b0),
      .wdog_end       (1'b0),
      .wdog_last_qid  ('0),
      .wdog_drop_count('0),
      .wdog_link_drop ('0),
      .init_done      (init_done),
      .credit_ovf     ('0),
      .irq            (irq)
  );

  hum_stats #(
      .CFG(CFG)
  ) u_stats (
      .clk               (clk),
      .rst_n             (rst_n),
      .init_done         (init_done),
      .stat_req_valid    (stat_req_valid),
      .stat_req          (stat_req),
      .stat_rsp_valid    (stat_rsp_valid),
      .stat_rsp          (stat_rsp),
      .rx_ev_valid       (1'b0),
      .rx_ev             ('0),
      .host_frame_valid  ('0),
      .host_frame        ('0),
      .port_frame_valid  ('0),
      .port_frame        ('0),
      .tx_drop_valid     (1'b0),
      .tx_drop           ('0),
      .xoff_req          ('0),
      .pause_rx          ('0),
      .link_discard_valid('0),
      .link_discard_qid  ('0),
      .link_discard_len  ('0),
      .rx_nonempty       ('0),
      .tx_nonempty       ('0),
      .tx_func_port      ('0),
      .adm_hold          (adm_hold),
      .host_hold_next    (host_hold),
      .port_hold_next    (port_hold),
      .drop_hold         (drop_hold)
  );

endmodule
