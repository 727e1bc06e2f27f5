// Receive scheduler of one host link: WFQ among its functions, classes inside each.
module hum_rx_host_sched
  import hum_pkg::*;
#(
    parameter hum_cfg_t CFG = HUM_CFG_LARGE,
    parameter type grant_t = hum_pkg::qm_grant_t,
    parameter type done_t = hum_pkg::qm_grant_done_t,
    parameter type turn_t = hum_rx_sched_pkg::sched_turn_t,
    localparam int unsigned NF = CFG.funcs_per_host,
    localparam int unsigned NC = CFG.classes,
    localparam int unsigned RET_W = 8  // descriptor and PCIe credit returns
) (
    input logic clk,
    input logic rst_n,

    input logic [HOST_W-1:0] host_id,

    // Configuration. Only the function and class fields are read here.
    /* verilator lint_off UNUSEDSIGNAL */
    input  rx_cfg_t cfg,
    input  rx_cfg_t cfg_shadow,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic    cfg_commit,
    input  logic    commit_req,
    output logic    commit_ack,

    // Queue state
    input logic [NF*NC-1:0] q_nonempty,  // local * classes + class
    input logic [   NF-1:0] flr,

    // Descriptor returns for any function
    input logic              desc_valid,
    input logic [FUNC_W-1:0] desc_func,
    input logic [ RET_W-1:0] desc_count,

    input logic               pcie_ret_valid,
    input logic [  RET_W-1:0] pcie_ret_cells,
    input logic               pcie_refund_valid,  // credit of a frame discarded after commit
    input logic [NCELL_W-1:0] pcie_refund_cells,
    input logic               desc_refund_valid,  // descriptor of a frame link drop mode discarded
    input logic [ FUNC_W-1:0] desc_refund_func,

    // Grants
    output logic grant_valid,
    input logic grant_ready,
    output grant_t grant,
    output logic [TURNS-1:0] withdraw_turns,

    input logic  done_valid,
    input done_t done,

    // PCIe credit for the grant engine
    output logic [ PCIE_W-1:0] pcie_credit,
    input  logic               pcie_take_valid,
    input  logic [NCELL_W-1:0] pcie_take_cells,

    output logic desc_overflow,
    output logic pcie_overflow
);

  localparam int unsigned LIDX_W = $clog2(NF);
  localparam int unsigned CLASS_UNIT_SHIFT = $clog2(QUANTUM_BYTES);  // class weight unit
  localparam int unsigned DEF_W = WEIGHT_W + CLASS_UNIT_SHIFT + 2;  // class deficit, signed
  localparam int unsigned GRANT_DEPTH = 8;  // grants the queue manager holds per output
  localparam int unsigned TAG_W = CFG.tag_w;

  localparam logic [DESC_W-1:0] DESC_MAX = '1;
  localparam logic [PCIE_W-1:0] PCIE_MAX = '1;

  // FUNCTION VIEW OF THE CONFIGURATION
  logic [FUNC_W-1:0]               host_base;
  logic [    NF-1:0]               func_enable;
  logic [    NF-1:0][WEIGHT_W-1:0] func_weight;
  logic [    NF-1:0][WEIGHT_W-1:0] shadow_weight;
  logic [    NC-1:0]               class_strict;
  logic [    NC-1:0][   DEF_W-1:0] class_quantum;

  assign host_base = FUNC_W'(host_id) * FUNC_W'(NF);

  // A mux over hosts rather than an index by host_base, so each bit selects from
  // a handful of table entries.
  always_comb begin
    for (int unsigned l = 0; l < NF; l++) begin
      func_enable[l]   = cfg.func_enable[l];
      func_weight[l]   = cfg.func_weight[l];
      shadow_weight[l] = cfg_shadow.func_weight[l];
      for (int unsigned h = 1; h < CFG.hosts; h++) begin
        if (32'(host_id) == h) begin
          func_enable[l]   = cfg.func_enable[h*NF+l];
          func_weight[l]   = cfg.func_weight[h*NF+l];
          shadow_weight[l] = cfg_shadow.func_weight[h*NF+l];
        end
      end
    end
  end

  always_comb begin
    for (int unsigned c = 0; c < NC; c++) begin
      class_strict[c] = cfg.class_strict[c];
      class_quantum[c] = DEF_W'((cfg.class_weight[c] == '0) ? WEIGHT_W'(1) : cfg.class_weight[c])
          << CLASS_UNIT_SHIFT;
    end
  end

  // The class fields reach the class choice from registers, so they take effect
  // in the cycle after cfg_commit, together with the function weights, and no
  // port sits ahead of the turn engine's picks. The reset values are those of
  // the register block.
  logic [NC-1:0]            class_strict_q;
  logic [NC-1:0][DEF_W-1:0] class_quantum_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      class_strict_q  <= '0;
      class_quantum_q <= {NC{DEF_W'(1) << CLASS_UNIT_SHIFT}};
    end else begin
      class_strict_q  <= class_strict;
      class_quantum_q <= class_quantum;
    end
  end

  // ELIGIBILITY
  logic [NF-1:0]             backlog;
  logic [NF-1:0]             eligible;
  logic [NF-1:0]             refund_wait;
  logic [NF-1:0][DESC_W-1:0] desc_cnt;

  always_comb begin
    for (int unsigned l = 0; l < NF; l++) begin
      backlog[l]  = |q_nonempty[l*NC+:NC];
      eligible[l] = backlog[l] && (desc_cnt[l] != '0) && !flr[l] && func_enable[l];
    end
  end

  // WFQ DECISIONS AND TURN ENGINE
  logic               turn_valid;
  logic               turn_pop;
  turn_t              turn_head;
  logic               serve_valid;
  logic  [ TAG_W-1:0] serve_start;
  logic  [ TAG_W-1:0] serve_finish;
  logic               issue_busy;
  logic               hold;
  logic               name;
  logic  [ TAG_W-1:0] join_finish;
  logic               refund_valid;
  turn_t              refund_rec;
  logic  [LIDX_W-1:0] done_local;

  // A function waiting for the outcome of a named turn is not decided again
  // until the turn is refunded or kept.
  hum_rx_sched_wfq #(
      .CFG   (CFG),
      .turn_t(turn_t)
  ) u_wfq (
      .clk          (clk),
      .rst_n        (rst_n),
      .eligible     (eligible & ~refund_wait),
      .present      (eligible),
      .flr          (flr),
      .weight       (func_weight),
      .shadow_weight(shadow_weight),
      .cfg_commit   (cfg_commit),
      .commit_req   (commit_req),
      .commit_ack   (commit_ack),
      .turn_valid   (turn_valid),
      .turn_pop     (turn_pop),
      .turn_head    (turn_head),
      .serve_valid  (serve_valid),
      .serve_start  (serve_start),
      .serve_finish (serve_finish),
      .issue_busy   (issue_busy),
      .hold         (hold),
      .name         (name),
      .join_finish  (join_finish),
      .refund_valid (refund_valid),
      .refund_rec   (refund_rec)
  );

  hum_rx_sched_turn #(
      .CFG        (CFG),
      .grant_t    (grant_t),
      .done_t     (done_t),
      .turn_t     (turn_t),
      .GRANT_DEPTH(GRANT_DEPTH)
  ) u_turn (
      .clk           (clk),
      .rst_n         (rst_n),
      .host_base     (host_base),
      .func_enable   (func_enable),
      .class_strict  (class_strict_q),
      .class_quantum (class_quantum_q),
      .q_nonempty    (q_nonempty),
      .flr           (flr),
      .desc_cnt      (desc_cnt),
      .turn_valid    (turn_valid),
      .turn_pop      (turn_pop),
      .turn_head     (turn_head),
      .serve_valid   (serve_valid),
      .serve_start   (serve_start),
      .serve_finish  (serve_finish),
      .issue_busy    (issue_busy),
      .hold          (hold),
      .name          (name),
      .join_finish   (join_finish),
      .withdraw_turns(withdraw_turns),
      .refund_valid  (refund_valid),
      .refund_rec    (refund_rec),
      .refund_wait   (refund_wait),
      .grant_valid   (grant_valid),
      .grant_ready   (grant_ready),
      .grant         (grant),
      .done_valid    (done_valid),
      .done          (done),
      .done_local    (done_local)
  );

  // DESCRIPTOR RETURNS
  // A return is decoded to a local function and registered before it is added.
  // The function is compared with the build's range first, because func_host
  // gives the last host every number from its first function up.
  logic              desc_in_build;
  logic              desc_mine;
  logic [LIDX_W-1:0] desc_local;
  logic              ret_valid;
  logic [LIDX_W-1:0] ret_local;
  logic [ RET_W-1:0] ret_count;
  logic [    NF-1:0] ret_flr;  // FLR state in the cycle of the return

  assign desc_in_build = 32'(desc_func) < CFG.functions;
  assign desc_mine     = desc_valid && desc_in_build && (func_host(CFG, desc_func) == host_id);
  assign desc_local    = LIDX_W'(desc_func - host_base);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ret_valid <= 1'b0;
      ret_flr   <= '0;
    end else begin
      ret_valid <= desc_mine;
      ret_flr   <= flr;
    end
  end

  always_ff @(posedge clk) begin
    ret_local <= desc_local;
    ret_count <= desc_count;
  end

  // DESCRIPTOR COUNTS
  // A return made while its function was in FLR is dropped, also when the FLR
  // has ended by the time the return is added.
  //
  // The registered return is added ahead, once alone and once with a refund,
  // and the refund, which comes straight from a port, only selects the sum.
  logic [LIDX_W-1:0]             refund_local;
  logic [    NF-1:0]             refund_hit;
  logic [    NF-1:0][DESC_W+1:0] desc_base;
  logic [    NF-1:0][DESC_W+1:0] desc_base_refund;
  logic [    NF-1:0][DESC_W+1:0] desc_sum;

  assign refund_local = LIDX_W'(desc_refund_func - host_base);

  always_comb begin
    for (int unsigned l = 0; l < NF; l++) begin
      logic [DESC_W+1:0] spent;
      desc_base[l] = {2'b00, desc_cnt[l]};
      if (ret_valid && (ret_local == LIDX_W'(l)) && !ret_flr[l]) begin
        desc_base[l] = desc_base[l] + (DESC_W + 2)'(ret_count);
      end
      desc_base_refund[l] = desc_base[l] + (DESC_W + 2)'(1);
      refund_hit[l] = desc_refund_valid && (refund_local == LIDX_W'(l));
      spent = '0;
      if (done_valid && (done_local == LIDX_W'(l))) spent = (DESC_W + 2)'(done.frames);
      desc_sum[l] = refund_hit[l] ? (desc_base_refund[l] - spent) : (desc_base[l] - spent);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      desc_cnt      <= '0;
      desc_overflow <= 1'b0;
    end else begin
      desc_overflow <= 1'b0;
      for (int unsigned l = 0; l < NF; l++) begin
        if (flr[l]) begin
          desc_cnt[l] <= '0;
        end else if (desc_sum[l][DESC_W+1]) begin
          desc_cnt[l] <= '0;
        end else if (desc_sum[l][DESC_W]) begin
          desc_cnt[l]   <= DESC_MAX;
          desc_overflow <= 1'b1;
        end else begin
          desc_cnt[l] <= DESC_W'(desc_sum[l]);
        end
      end
    end
  end

  // PCIE CREDIT
  // The take comes straight from the grant engine's PD read, so it is registered
  // before the subtraction. The grant engine counts its previous take against
  // pcie_credit for exactly this cycle of delay.
  logic [ PCIE_W+1:0] pcie_sum;
  logic               take_q_valid;
  logic [NCELL_W-1:0] take_q_cells;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      take_q_valid <= 1'b0;
      take_q_cells <= '0;
    end else begin
      take_q_valid <= pcie_take_valid;
      take_q_cells <= pcie_take_cells;
    end
  end

  always_comb begin
    pcie_sum = {2'b00, pcie_credit};
    if (pcie_ret_valid) pcie_sum = pcie_sum + (PCIE_W + 2)'(pcie_ret_cells);
    if (pcie_refund_valid) pcie_sum = pcie_sum + (PCIE_W + 2)'(pcie_refund_cells);
    if (take_q_valid) pcie_sum = pcie_sum - (PCIE_W + 2)'(take_q_cells);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pcie_credit   <= '0;
      pcie_overflow <= 1'b0;
    end else begin
      pcie_overflow <= 1'b0;
      if (pcie_sum[PCIE_W+1]) begin
        pcie_credit <= '0;
      end else if (pcie_sum[PCIE_W]) begin
        pcie_credit   <= PCIE_MAX;
        pcie_overflow <= 1'b1;
      end else begin
        pcie_credit <= PCIE_W'(pcie_sum);
      end
    end
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  a_desc_refund_mine :
  assert property (@(posedge clk) disable iff (!rst_n) desc_refund_valid |-> (func_host(
      CFG, desc_refund_func
  ) == host_id));

  a_return_local :
  assert property (@(posedge clk) disable iff (!rst_n) ret_valid |-> (32'(ret_local) < NF));

  a_desc_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      done_valid |-> (!desc_sum[done_local][DESC_W+1] || flr[done_local]));

  a_pcie_take_fits :
  assert property (@(posedge clk) disable iff (!rst_n)
      pcie_take_valid |->
      ((PCIE_W + 1)'(pcie_take_cells) + (take_q_valid ? (PCIE_W + 1)'(take_q_cells) : '0)
       <= (PCIE_W + 1)'(pcie_credit)));
`endif

endmodule
