// Grants, dones and per-queue byte credits of one port scheduler.
module hum_tx_port_sched_grant
  import hum_pkg::*;
#(
    parameter hum_cfg_t CFG = HUM_CFG_LARGE,
    parameter type grant_t = hum_pkg::qm_grant_t,
    parameter type done_t = hum_pkg::qm_grant_done_t,
    localparam int unsigned NQ = CFG.queues,
    localparam int unsigned NF = CFG.functions,
    localparam int unsigned NC = CFG.classes,
    localparam int unsigned QIDX_W = $clog2(NQ),
    localparam int unsigned FIDX_W = $clog2(NF),
    localparam int unsigned CLASS_SHIFT = $clog2(NC)  // queue = function * classes + class
) (
    input logic clk,
    input logic rst_n,

    // RAM clear after reset
    input logic              clear_on,
    input logic [QIDX_W-1:0] clear_qid,

    // Credit read at a pick, returned with the quantum added
    input  logic                       pick_take,
    input  logic        [  QIDX_W-1:0] pick_qid,
    input  logic                       flr_clear,    // the credit reads as zero
    output logic signed [CREDIT_W-1:0] credit_next,
    input  logic                       read_valid,
    input  logic        [  QIDX_W-1:0] read_qid,

    // Decision write
    output logic                       dec_ready,  // room for the decision's write
    input  logic                       dec_write,
    input  logic                       dec_grant,  // the decision issues a grant
    input  logic                       dec_drop,   // the decision is dropped unwritten
    input  logic        [  QIDX_W-1:0] dec_qid,
    input  logic signed [CREDIT_W-1:0] dec_credit,

    // Grants to the queue manager output of this port
    output logic   grant_valid,
    input  logic   grant_ready,
    output grant_t grant,

    input logic  done_valid,
    input done_t done,

    // Grants in flight
    output logic              done_apply,  // a registered done is applied now
    output logic [QIDX_W-1:0] done_qid,
    output logic [    NQ-1:0] busy,
    output logic [    NQ-1:0] end_hit,     // a grant of the queue ends here in FLR now

    // Decisions not yet taken by the queue manager, for the FLR
    input  logic [NF-1:0] flr,
    output logic [NF-1:0] unsent
);

  localparam int unsigned GRANT_DEPTH = 8;  // grants the queue manager holds per output
  localparam logic signed [CREDIT_W-1:0] CREDIT_MAX = {1'b0, {(CREDIT_W - 1) {1'b1}}};
  localparam logic signed [CREDIT_W-1:0] CREDIT_MIN = {1'b1, {(CREDIT_W - 1) {1'b0}}};
  localparam logic signed [CREDIT_W+1:0] QUANTUM_WIDE = (CREDIT_W + 2)'(QUANTUM_BYTES);

  typedef logic signed [CREDIT_W-1:0] credit_t;

  typedef struct packed {
    logic [QIDX_W-1:0] qid;
    credit_t           credit;
  } pend_t;

  // Saturate a wide signed sum into a byte credit
  function automatic credit_t credit_clamp(input logic signed [CREDIT_W+1:0] value);
    if (value > (CREDIT_W + 2)'(CREDIT_MAX)) return CREDIT_MAX;
    if (value < (CREDIT_W + 2)'(CREDIT_MIN)) return CREDIT_MIN;
    return CREDIT_W'(value);
  endfunction

  // BYTE CREDIT RAM
  // Byte credits are written by dones and by decisions that issue no grant, and
  // read at a pick.
  logic                 credit_we;
  logic    [QIDX_W-1:0] credit_waddr;
  credit_t              credit_wdata;
  credit_t              credit_rdata;
  logic                 credit_fwd;
  credit_t              credit_fwd_data;
  credit_t              credit_rd;
  logic                 hold_valid;  // decision credit write waiting for the port
  logic    [QIDX_W-1:0] hold_qid;
  credit_t              hold_credit;

  hum_ram_1r1w #(
      .DEPTH(NQ),
      .WIDTH(CREDIT_W)
  ) u_credit (
      .clk  (clk),
      .we   (credit_we),
      .waddr(credit_waddr),
      .wdata(credit_wdata),
      .re   (pick_take),
      .raddr(pick_qid),
      .rdata(credit_rdata)
  );

  // A credit write in the cycle of the read is forwarded, because the RAM returns
  // the old value.
  logic hold_fwd;  // the read in flight took its value from the hold

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_fwd <= 1'b0;
      hold_fwd   <= 1'b0;
    end else if (pick_take) begin
      credit_fwd <= (credit_we && (credit_waddr == pick_qid)) || (hold_valid && (hold_qid == pick_qid));
      hold_fwd <= hold_valid && (hold_qid == pick_qid);
    end
  end

  // A held credit write is newer than one written by a done in the same cycle.
  always_ff @(posedge clk) begin
    if (pick_take) begin
      credit_fwd_data <= (hold_valid && (hold_qid == pick_qid)) ? hold_credit : credit_wdata;
    end
  end

  always_comb begin
    if (flr_clear) credit_rd = '0;
    else if (credit_fwd) credit_rd = credit_fwd_data;
    else credit_rd = credit_rdata;
  end

  assign credit_next = credit_clamp((CREDIT_W + 2)'(credit_rd) + QUANTUM_WIDE);

  // GRANT
  pend_t pend_in;
  logic [$clog2(GRANT_DEPTH+3)-1:0] pend_count;
  logic [1:0] grant_count;
  pend_t pend_head;
  logic pend_avail;
  logic pend_ready;
  logic grant_room;
  logic done_q_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  done_t done_q;  // frame count not needed
  /* verilator lint_on UNUSEDSIGNAL */

  // The write waits while the grant queue or the credit hold is full.
  assign dec_ready = dec_grant ? grant_room : !hold_valid;

  // GRANT QUEUE
  // Two grants wait for the queue manager, so its ready stays off the decision's
  // write path. A grant of a function in FLR leaves the queue in the next cycle
  // with no frame, also while it is on offer, so a port that takes no grant never
  // holds an FLR open.
  localparam int unsigned GQ_DEPTH = 2;

  grant_t                grant_in;
  logic   [GQ_DEPTH-1:0] gq_valid;
  grant_t [GQ_DEPTH-1:0] gq_data;
  logic   [GQ_DEPTH-1:0] gq_end;  // function in FLR, ends with no frame now
  logic   [GQ_DEPTH-1:0] gq_keep;
  logic                  gq_push;

  always_comb begin
    grant_in        = grant_t'('0);
    grant_in.qid    = QUEUE_W'(dec_qid);
    grant_in.credit = dec_credit;
    grant_in.desc   = '1;
    grant_in.cont   = 1'b0;
  end

  always_comb begin
    for (int unsigned k = 0; k < GQ_DEPTH; k++) begin
      logic taken;
      taken      = (k == 0) && grant_valid && grant_ready;
      gq_end[k]  = gq_valid[k] && !taken && flr[FIDX_W'(QIDX_W'(gq_data[k].qid)>>CLASS_SHIFT)];
      gq_keep[k] = gq_valid[k] && !taken && !gq_end[k];
    end
  end

  assign grant_room  = !gq_valid[GQ_DEPTH-1];
  assign gq_push     = dec_write && dec_grant;
  assign grant_valid = gq_valid[0];
  assign grant       = gq_data[0];
  assign grant_count = 2'(gq_valid[0]) + 2'(gq_valid[1]);

  // The grants kept move to the front in order, and a new one goes behind them.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gq_valid <= '0;
    end else begin
      gq_valid[0] <= gq_keep[0] || gq_keep[1] || gq_push;
      gq_valid[1] <= (gq_keep[0] && gq_keep[1]) || ((gq_keep[0] || gq_keep[1]) && gq_push);
    end
  end

  always_ff @(posedge clk) begin
    if (gq_keep[0]) gq_data[0] <= gq_data[0];
    else if (gq_keep[1]) gq_data[0] <= gq_data[1];
    else gq_data[0] <= grant_in;
    if (gq_keep[0] && gq_keep[1]) gq_data[1] <= gq_data[1];
    else gq_data[1] <= grant_in;
  end

  assign pend_in = '{qid: QIDX_W'(grant.qid), credit: grant.credit};

  // The queue manager can take a grant in the cycle of a done, and the done is
  // applied a cycle later, so two entries more than it holds are kept.
  hum_fifo #(
      .DEPTH (GRANT_DEPTH + 2),
      .data_t(pend_t)
  ) u_pend (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (grant_valid && grant_ready),
      .in_ready (pend_ready),
      .in_data  (pend_in),
      .out_valid(pend_avail),
      .out_ready(done_q_valid),
      .out_data (pend_head),
      .count    (pend_count)
  );

  // DONES AND BYTE CREDIT
  // A done is registered before it is applied. The spent credit is written back,
  // and a positive credit is cleared unless the grant stopped for lack of it.
  logic signed [CREDIT_W+1:0] done_left;
  credit_t                    done_credit;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) done_q_valid <= 1'b0;
    else done_q_valid <= done_valid;
  end

  always_ff @(posedge clk) begin
    if (done_valid) done_q <= done;
  end

  assign done_left = (CREDIT_W + 2)'(pend_head.credit) - (CREDIT_W + 2)'({1'b0, done_q.bytes});
  assign done_credit = ((done_q.reason != GRANT_CREDIT) && (done_left > 0)) ? '0 : credit_clamp(
      done_left
  );

  // A decision's credit write waits for a cycle without a done. A done of the held
  // queue drops the hold, because the queue's later decision took the held value and
  // the done writes what is left of it.
  logic hold_overtaken;

  assign hold_overtaken = done_q_valid && (pend_head.qid == hold_qid);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_valid <= 1'b0;
    end else if (dec_write && !dec_grant) begin
      hold_valid <= 1'b1;
    end else if (!done_q_valid || hold_overtaken) begin
      hold_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (dec_write && !dec_grant) begin
      hold_qid    <= dec_qid;
      hold_credit <= dec_credit;
    end
  end

  assign credit_we = clear_on || done_q_valid || hold_valid;
  assign credit_waddr = clear_on ? clear_qid : (done_q_valid ? pend_head.qid : hold_qid);
  assign credit_wdata = clear_on ? '0 : (done_q_valid ? done_credit : hold_credit);

  // GRANTS IN FLIGHT
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy <= '0;
    end else begin
      for (int unsigned q = 0; q < NQ; q++) begin
        if (dec_write && dec_grant && (dec_qid == QIDX_W'(q))) busy[q] <= 1'b1;
        else if (done_q_valid && (pend_head.qid == QIDX_W'(q))) busy[q] <= 1'b0;
        else if (end_hit[q]) busy[q] <= 1'b0;
      end
    end
  end

  assign done_apply = done_q_valid;
  assign done_qid   = pend_head.qid;

  // Queues whose grant ends in the grant queue now
  always_comb begin
    end_hit = '0;
    for (int unsigned k = 0; k < GQ_DEPTH; k++) begin
      if (gq_end[k]) end_hit[QIDX_W'(gq_data[k].qid)] = 1'b1;
    end
  end

  // DECISIONS NOT YET TAKEN
  // A queue is marked from its pick until the queue manager takes its grant, until
  // its decision is written without one, or until it ends here in FLR. The FLR
  // completes only once no queue of the function is marked.
  logic [    NQ-1:0] decided;
  logic              grant_take;
  logic [QIDX_W-1:0] grant_take_qid;

  assign grant_take     = grant_valid && grant_ready;
  assign grant_take_qid = QIDX_W'(grant.qid);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decided <= '0;
    end else begin
      for (int unsigned q = 0; q < NQ; q++) begin
        if (pick_take && (pick_qid == QIDX_W'(q))) decided[q] <= 1'b1;
        else if (grant_take && (grant_take_qid == QIDX_W'(q))) decided[q] <= 1'b0;
        else if (end_hit[q]) decided[q] <= 1'b0;
        else if (((dec_write && !dec_grant) || dec_drop) && (dec_qid == QIDX_W'(q))) begin
          decided[q] <= 1'b0;
        end
      end
    end
  end

  always_comb begin
    for (int unsigned f = 0; f < NF; f++) unsent[f] = |decided[f*NC+:NC];
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  // A grant on offer stays until it is taken, unless its function is in FLR.
  a_grant_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      grant_valid && !grant_ready && !gq_end[0] |=> grant_valid && $stable(
      grant
  ));

  a_grant_credit_positive :
  assert property (@(posedge clk) disable iff (!rst_n) grant_valid |-> (grant.credit > 0));

  a_grant_fresh :
  assert property (@(posedge clk) disable iff (!rst_n) grant_valid |-> !grant.cont);

  a_pend_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      (grant_valid && grant_ready) |-> pend_ready && (32'(pend_count) <= GRANT_DEPTH + 1));

  // Every queue marked busy has its grant in the grant FIFO or at the queue manager.
  a_busy_count :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(
      busy
  ) == (32'(pend_count) + 32'(grant_count)));

  a_done_expected :
  assert property (@(posedge clk) disable iff (!rst_n) done_q_valid |-> pend_avail);

  a_done_queue :
  assert property (@(posedge clk) disable iff (!rst_n)
      done_q_valid |-> (QIDX_W'(done_q.qid) == pend_head.qid));

  a_done_busy :
  assert property (@(posedge clk) disable iff (!rst_n) done_q_valid |-> busy[pend_head.qid]);

  a_grant_not_busy :
  assert property (@(posedge clk) disable iff (!rst_n) (dec_write && dec_grant) |-> !busy[dec_qid]);

  a_write_ready :
  assert property (@(posedge clk) disable iff (!rst_n) dec_write |-> dec_ready);

  // A queue is picked again only after its decision has left.
  a_pick_not_decided :
  assert property (@(posedge clk) disable iff (!rst_n) pick_take |-> !decided[pick_qid]);

  a_grant_decided :
  assert property (@(posedge clk) disable iff (!rst_n) grant_take |-> decided[grant_take_qid]);

  // A grant of a function already in FLR in the previous cycle is never offered.
  logic [NF-1:0] flr_past;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) flr_past <= '0;
    else flr_past <= flr;
  end

  a_no_grant_in_flr :
  assert property (@(posedge clk) disable iff (!rst_n)
      grant_valid |-> !flr_past[FIDX_W'(grant_take_qid >> CLASS_SHIFT)]);

  a_classes_power_of_two :
  assert property (@(posedge clk) (1 << CLASS_SHIFT) == NC);

  c_flr_grant_end_offered :
  cover property (@(posedge clk) disable iff (!rst_n) gq_end[0] && !grant_ready && gq_keep[1]);

  c_flr_grant_end_behind :
  cover property (@(posedge clk) disable iff (!rst_n) gq_end[1] && gq_keep[0]);

  // No credit write meets the read of its own queue while the decision is open, except
  // the hold writing the value that the read took from it.
  a_credit_no_meet :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_valid && credit_we |-> (credit_waddr != read_qid)
      || (hold_fwd && !clear_on && !done_q_valid));

  c_credit_hold_forwarded :
  cover property (@(posedge clk) disable iff (!rst_n)
      read_valid && credit_we && (credit_waddr == read_qid));
`endif

endmodule
