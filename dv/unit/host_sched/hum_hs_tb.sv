// Host scheduler with flat configuration and record ports for the testbench.
module hum_hs_tb #(
    parameter bit LARGE = 1'b0,
    localparam hum_pkg::hum_cfg_t CFG = LARGE ? hum_pkg::HUM_CFG_LARGE : hum_pkg::HUM_CFG_SMALL,
    localparam int unsigned NF = CFG.funcs_per_host,
    localparam int unsigned NC = CFG.classes
) (
    input logic clk,
    input logic rst_n,

    input logic [hum_pkg::HOST_W-1:0] host_id,

    input  logic [    hum_pkg::MAX_FUNCS-1:0] func_enable,
    input  logic [  hum_pkg::MAX_FUNCS*8-1:0] func_weight,
    input  logic [  hum_pkg::MAX_FUNCS*8-1:0] shadow_weight,
    input  logic [  hum_pkg::MAX_CLASSES-1:0] class_strict,
    input  logic [hum_pkg::MAX_CLASSES*8-1:0] class_weight,
    input  logic                              cfg_commit,
    input  logic                              commit_req,
    output logic                              commit_ack,

    input logic [NF*NC-1:0] q_nonempty,
    input logic [   NF-1:0] flr,

    input logic                       desc_valid,
    input logic [hum_pkg::FUNC_W-1:0] desc_func,
    input logic [                7:0] desc_count,
    input logic                       pcie_ret_valid,
    input logic [                7:0] pcie_ret_cells,

    output logic                         grant_valid,
    input  logic                         grant_ready,
    output logic [ hum_pkg::QUEUE_W-1:0] grant_qid,
    output logic [hum_pkg::CREDIT_W-1:0] grant_credit,
    output logic [hum_pkg::CREDIT_W-1:0] grant_cap,
    output logic [  hum_pkg::DESC_W-1:0] grant_desc,
    output logic                         grant_cont,
    output logic [  hum_pkg::TURN_W-1:0] grant_turn,
    output logic [   hum_pkg::TURNS-1:0] withdraw_turns,

    input logic                         done_valid,
    input logic [ hum_pkg::QUEUE_W-1:0] done_qid,
    input logic [hum_pkg::CREDIT_W-1:0] done_bytes,
    input logic [  hum_pkg::DESC_W-1:0] done_frames,
    input logic [                  2:0] done_reason,
    input logic [  hum_pkg::TURN_W-1:0] done_turn,

    output logic [ hum_pkg::PCIE_W-1:0] pcie_credit,
    input  logic                        pcie_take_valid,
    input  logic [hum_pkg::NCELL_W-1:0] pcie_take_cells,

    output logic desc_overflow,
    output logic pcie_overflow
);

  hum_pkg::rx_cfg_t        cfg;
  hum_pkg::rx_cfg_t        cfg_shadow;
  hum_pkg::qm_grant_t      grant;
  hum_pkg::qm_grant_done_t done;

  always_comb begin
    cfg                    = '0;
    cfg.func_enable        = func_enable;
    cfg.func_weight        = func_weight;
    cfg.class_strict       = class_strict;
    cfg.class_weight       = class_weight;
    cfg_shadow             = cfg;
    cfg_shadow.func_weight = shadow_weight;
  end

  assign grant_qid    = grant.qid;
  assign grant_credit = grant.credit;
  assign grant_cap    = grant.cap;
  assign grant_desc   = grant.desc;
  assign grant_cont   = grant.cont;
  assign grant_turn   = grant.turn;

  assign done.qid    = done_qid;
  assign done.bytes  = done_bytes;
  assign done.frames = done_frames;
  assign done.reason = hum_pkg::grant_end_e'(done_reason);
  assign done.turn   = done_turn;

  hum_rx_host_sched #(
      .CFG    (CFG),
      .grant_t(hum_pkg::qm_grant_t),
      .done_t (hum_pkg::qm_grant_done_t)
  ) u_sched (
      .clk              (clk),
      .rst_n            (rst_n),
      .host_id          (host_id),
      .cfg              (cfg),
      .cfg_shadow       (cfg_shadow),
      .cfg_commit       (cfg_commit),
      .commit_req       (commit_req),
      .commit_ack       (commit_ack),
      .q_nonempty       (q_nonempty),
      .flr              (flr),
      .desc_valid       (desc_valid),
      .desc_func        (desc_func),
      .desc_count       (desc_count),
      .pcie_ret_valid   (pcie_ret_valid),
      .pcie_ret_cells   (pcie_ret_cells),
      .pcie_refund_valid(1'b0),
      .pcie_refund_cells('0),
      .desc_refund_valid(1'b0),
      .desc_refund_func ('0),
      .grant_valid      (grant_valid),
      .grant_ready      (grant_ready),
      .grant            (grant),
      .withdraw_turns   (withdraw_turns),
      .done_valid       (done_valid),
      .done             (done),
      .pcie_credit      (pcie_credit),
      .pcie_take_valid  (pcie_take_valid),
      .pcie_take_cells  (pcie_take_cells),
      .desc_overflow    (desc_overflow),
      .pcie_overflow    (pcie_overflow)
  );

endmodule
