// Queue manager with a configuration built from plain parameters for the unit testbench.
module hum_qm_tb
  import hum_pkg::*;
#(
    parameter int unsigned QUEUES = 16,
    parameter int unsigned FREE_PDS = 64,
    parameter int unsigned OUTPUTS = 4,
    parameter int unsigned EGRESS = 8,
    parameter int unsigned CLASSES = 4,
    parameter int unsigned GRANTS = 8,
    localparam int unsigned FUNCS = QUEUES / CLASSES,
    localparam qm_cfg_t QM = '{
        queues: QUEUES,
        classes: CLASSES,
        pds: QUEUES + FREE_PDS,
        outputs: OUTPUTS,
        egress_frames: EGRESS
    }
) (
    input  logic clk,
    input  logic rst_n,
    output logic init_done,

    output logic    [  PD_W-1:0] pd_avail,
    input  logic                 enq_valid,
    output logic                 enq_ready,
    input  qm_enq_t              enq,
    output logic    [QUEUES-1:0] q_nonempty,

    input  logic           [OUTPUTS-1:0] grant_valid,
    output logic           [OUTPUTS-1:0] grant_ready,
    input  qm_grant_t      [OUTPUTS-1:0] grant,
    output logic           [OUTPUTS-1:0] done_valid,
    output qm_grant_done_t [OUTPUTS-1:0] done,

    input logic [OUTPUTS-1:0][  TURNS-1:0] withdraw_turns,
    input logic [OUTPUTS-1:0][CLASSES-1:0] pause,
    input logic [  FUNCS-1:0]              func_stop,

    input  logic [OUTPUTS-1:0][ PCIE_W-1:0] pcie_credit,
    output logic [OUTPUTS-1:0]              pcie_take_valid,
    output logic [OUTPUTS-1:0][NCELL_W-1:0] pcie_take_cells,

    output logic                  deq_valid,
    input  logic                  deq_ready,
    output qm_deq_t               deq,
    input  logic    [OUTPUTS-1:0] slot_free,

    input  logic               flush_valid,
    output logic               flush_ready,
    input  logic [QUEUE_W-1:0] flush_qid,
    input  logic               flush_yield,
    output logic               flush_done_valid,
    output logic               flush_done_more,
    output logic [QUEUE_W-1:0] flush_done_qid
);

  hum_queue_mgr #(
      .QM    (QM),
      .GRANTS(GRANTS)
  ) u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .init_done       (init_done),
      .pd_avail        (pd_avail),
      .enq_valid       (enq_valid),
      .enq_ready       (enq_ready),
      .enq             (enq),
      .q_nonempty      (q_nonempty),
      .grant_valid     (grant_valid),
      .grant_ready     (grant_ready),
      .grant           (grant),
      .done_valid      (done_valid),
      .done            (done),
      .withdraw_turns  (withdraw_turns),
      .pause           (pause),
      .func_stop       (func_stop),
      .pcie_credit     (pcie_credit),
      .pcie_take_valid (pcie_take_valid),
      .pcie_take_cells (pcie_take_cells),
      .deq_valid       (deq_valid),
      .deq_ready       (deq_ready),
      .deq             (deq),
      .slot_free       (slot_free),
      .flush_room      (1'b1),
      .flush_valid     (flush_valid),
      .flush_ready     (flush_ready),
      .flush_qid       (flush_qid),
      .flush_yield     (flush_yield),
      .flush_done_valid(flush_done_valid),
      .flush_done_more (flush_done_more),
      .flush_done_qid  (flush_done_qid)
  );

  // FIFO CHECK
  // The first queues are checked, up to 1,024 PDs each, to keep large builds small.
  localparam int unsigned CHECKED = (QUEUES < 16) ? QUEUES : 16;
  localparam int unsigned CHECK_DEPTH = (FREE_PDS + 3 < 1024) ? FREE_PDS + 3 : 1024;

  for (genvar q = 0; q < CHECKED; q++) begin : g_check
    hum_qm_check #(
        .QM   (QM),
        .DEPTH(CHECK_DEPTH)
    ) u_check (
        .clk      (clk),
        .rst_n    (rst_n),
        .watch_qid(QUEUE_W'(q)),
        .enq_fire (enq_valid && enq_ready),
        .enq      (enq),
        .deq_fire (deq_valid && deq_ready),
        .deq      (deq),
        .pd_free  (u_dut.commit_any),
        .pd_avail (pd_avail)
    );
  end

endmodule
