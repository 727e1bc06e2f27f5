// Queue manager with free traffic on a small configuration, and the check of one queue.
module hum_qm_formal
  import hum_pkg::*;
#(
    parameter  bit          FLUSHES = 1'b1,
    localparam qm_cfg_t     QM      = hum_formal_pkg::FORMAL_QM,
    localparam int unsigned OUTPUTS = QM.outputs,
    localparam int unsigned FUNCS   = QM.queues / QM.classes,
    localparam int unsigned FRAME   = 64                          // bytes of every frame
) (
    input logic clk,
    input logic rst_n,

    input logic [QUEUE_W-1:0] watch_qid,

    input logic                    enq_valid,
    input qm_enq_t                 enq,
    input logic      [OUTPUTS-1:0] grant_valid,
    input qm_grant_t [OUTPUTS-1:0] grant,
    input logic                    deq_ready,
    input logic      [OUTPUTS-1:0] slot_free,
    input logic                    flush_valid,
    input logic      [QUEUE_W-1:0] flush_qid,
    input logic                    flush_yield
);

  logic init_done;
  logic [PD_W-1:0] pd_avail;
  logic enq_ready;
  logic [QM.queues-1:0] q_nonempty;
  logic [OUTPUTS-1:0] grant_ready;
  logic [OUTPUTS-1:0] done_valid;
  qm_grant_done_t [OUTPUTS-1:0] done;
  logic [OUTPUTS-1:0][PCIE_W-1:0] pcie_credit;
  logic [OUTPUTS-1:0][TURNS-1:0] withdraw_turns;
  logic [OUTPUTS-1:0][QM.classes-1:0] pause;
  logic [FUNCS-1:0] func_stop;
  logic [OUTPUTS-1:0] pcie_take_valid;
  logic [OUTPUTS-1:0][NCELL_W-1:0] pcie_take_cells;
  logic deq_valid;
  qm_deq_t deq;
  logic flush_ready;
  logic flush_done_valid;
  logic [QUEUE_W-1:0] flush_done_qid;

  // RESET
  logic first_cycle = 1'b1;

  always_ff @(posedge clk) first_cycle <= 1'b0;

  always_comb begin
    if (first_cycle)
      assume (!rst_n);
      else assume (rst_n);
  end

  // INPUT CONTRACT
  // Requests hold until taken. Grants carry enough credit that only their frame
  // budget, an empty queue or a stop ends them, and PCIe credit never runs out.
  logic [QUEUE_W-1:0] watch_first;
  logic enq_wait;
  qm_enq_t enq_held;
  logic [OUTPUTS-1:0] grant_wait;
  qm_grant_t [OUTPUTS-1:0] grant_held;
  logic flush_wait;
  logic [QUEUE_W-1:0] flush_held;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enq_wait   <= 1'b0;
      grant_wait <= '0;
      flush_wait <= 1'b0;
    end else begin
      enq_wait   <= enq_valid && !enq_ready;
      grant_wait <= grant_valid & ~grant_ready;
      flush_wait <= flush_valid && !flush_ready;
    end
  end

  always_ff @(posedge clk) begin
    if (first_cycle) watch_first <= watch_qid;
    enq_held   <= enq;
    grant_held <= grant;
    flush_held <= flush_qid;
  end

  always_comb begin
    assume (32'(watch_qid) < QM.queues);
    if (!first_cycle) assume (watch_qid == watch_first);
    if (enq_valid) begin
      assume (32'(enq.qid) < QM.queues);
      assume (enq.pd.len == LEN_W'(FRAME));
      // PDs differ in their head cell only, which tells them apart.
      assume ((enq.pd.head >> 4) == '0);
      assume ({enq.pd.port, enq.pd.pool, enq.pd.hr_frame, enq.pd.lossless, enq.pd.ecn,
              enq.pd.copies} == '0);
    end
    if (enq_wait) assume (enq_valid && (enq == enq_held));
    for (int unsigned o = 0; o < OUTPUTS; o++) begin
      if (grant_valid[o]) begin
        assume (32'(grant[o].qid) < QM.queues);
        assume (grant[o].credit == CREDIT_W'(16'sd8192));
        assume ((grant[o].desc != '0) && (grant[o].desc <= DESC_W'(3)));
      end
      if (grant_wait[o]) assume (grant_valid[o] && (grant[o] == grant_held[o]));
    end
    if (!FLUSHES) assume (!flush_valid);
    if (flush_valid) assume (32'(flush_qid) < QM.queues);
    if (flush_wait) assume (flush_valid && (flush_qid == flush_held));
  end

  // Stops end grants early but do not move PDs, so they are left out to keep the
  // proof short.
  assign pcie_credit = '1;
  assign withdraw_turns = '0;
  assign pause       = '0;
  assign func_stop   = '0;

  hum_queue_mgr #(
      .QM(QM)
  ) u_qm (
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
      /* verilator lint_off PINCONNECTEMPTY */
      .flush_done_more (),
      /* verilator lint_on PINCONNECTEMPTY */
      .flush_done_qid  (flush_done_qid)
  );

  hum_qm_check #(
      .QM   (QM),
      .DEPTH(QM.pds - QM.queues + 3)
  ) u_check (
      .clk      (clk),
      .rst_n    (rst_n),
      .watch_qid(watch_qid),
      .enq_fire (enq_valid && enq_ready),
      .enq      (enq),
      .deq_fire (deq_valid && deq_ready),
      .deq      (deq),
      .pd_free  (u_qm.commit_any),
      .pd_avail (pd_avail)
  );

  // REACHABILITY
  always_ff @(posedge clk) begin
    if (rst_n) begin
      c_dequeue : cover (u_check.pop);
      c_second_in_order : cover (u_check.pop && (u_check.shadow_count == 2));
      c_flushed : cover (u_check.pop && deq.discard);
    end
  end

endmodule
