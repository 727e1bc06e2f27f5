// Host scheduler for layout, with only the configuration fields it reads as ports.
module hum_pnr_host_sched
  import hum_pkg::*;
#(
    parameter hum_cfg_t CFG = HUM_CFG_SMALL,
    parameter int unsigned HOST = 1,
    localparam int unsigned NF = CFG.funcs_per_host,
    localparam int unsigned NC = CFG.classes,
    localparam int unsigned RET_W = 8
) (
    input logic clk,
    input logic rst_n,

    // CONFIGURATION FIELDS
    input  logic [CFG.functions-1:0]               func_enable,
    input  logic [CFG.functions-1:0][WEIGHT_W-1:0] func_weight,
    input  logic [CFG.functions-1:0][WEIGHT_W-1:0] shadow_weight,
    input  logic [           NC-1:0]               class_strict,
    input  logic [           NC-1:0][WEIGHT_W-1:0] class_weight,
    input  logic                                   cfg_commit,
    input  logic                                   commit_req,
    output logic                                   commit_ack,

    // QUEUE STATE
    input logic [NF*NC-1:0] q_nonempty,
    input logic [   NF-1:0] flr,

    // CREDIT RETURNS
    input logic               desc_valid,
    input logic [ FUNC_W-1:0] desc_func,
    input logic [  RET_W-1:0] desc_count,
    input logic               pcie_ret_valid,
    input logic [  RET_W-1:0] pcie_ret_cells,
    input logic               pcie_refund_valid,
    input logic [NCELL_W-1:0] pcie_refund_cells,
    input logic               desc_refund_valid,
    input logic [ FUNC_W-1:0] desc_refund_func,

    // GRANTS
    output logic                       grant_valid,
    input  logic                       grant_ready,
    output qm_grant_t                  grant,
    output logic           [TURNS-1:0] withdraw_turns,
    input  logic                       done_valid,
    input  qm_grant_done_t             done,

    // PCIE CREDIT
    output logic [ PCIE_W-1:0] pcie_credit,
    input  logic               pcie_take_valid,
    input  logic [NCELL_W-1:0] pcie_take_cells,

    output logic desc_overflow,
    output logic pcie_overflow
);

  // The top ties each scheduler's host number, so it is a constant here too.
  // Fields the scheduler does not read are tied off, so they get no pins.
  rx_cfg_t cfg;
  rx_cfg_t cfg_shadow;

  always_comb begin
    cfg = '0;
    cfg_shadow = '0;
    for (int unsigned f = 0; f < CFG.functions; f++) begin
      cfg.func_enable[f] = func_enable[f];
      cfg.func_weight[f] = func_weight[f];
      cfg_shadow.func_weight[f] = shadow_weight[f];
    end
    for (int unsigned c = 0; c < NC; c++) begin
      cfg.class_strict[c] = class_strict[c];
      cfg.class_weight[c] = class_weight[c];
    end
  end

  hum_rx_host_sched #(
      .CFG(CFG)
  ) u_sched (
      .clk              (clk),
      .rst_n            (rst_n),
      .host_id          (HOST_W'(HOST)),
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
      .pcie_refund_valid(pcie_refund_valid),
      .pcie_refund_cells(pcie_refund_cells),
      .desc_refund_valid(desc_refund_valid),
      .desc_refund_func (desc_refund_func),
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
