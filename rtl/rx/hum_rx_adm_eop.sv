// Admission at end of frame: unicast copies enqueued or released, replicated entries marked ready.
module hum_rx_adm_eop
  import hum_pkg::*;
  import hum_rx_adm_pkg::*;
#(
    parameter hum_cfg_t CFG = HUM_CFG_LARGE,
    parameter type eop_t = hum_pkg::rx_eop_t,
    parameter type enq_t = hum_pkg::qm_enq_t,
    parameter type slot_t = hum_rx_adm_pkg::adm_slot_t,
    parameter type pend_t = hum_rx_adm_pkg::adm_pend_t,
    parameter type frame_t = hum_rx_adm_pkg::adm_frame_t,
    parameter int unsigned FRAMES = 8,
    parameter int unsigned PEND_DEPTH = 512,
    parameter int unsigned REP_ENQ_DEPTH = 8,
    localparam int unsigned FRAMES_W = $clog2(FRAMES + 1),
    localparam int unsigned PEND_W = $clog2(PEND_DEPTH + 4),
    localparam int unsigned REP_ENQ_W = $clog2(REP_ENQ_DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    // END OF FRAME FROM INGRESS
    input logic eop_valid,
    input eop_t eop,

    // FRAMES AND COPIES FROM STAGE 6
    input logic   rec_push,
    input frame_t rec_in,
    input logic   pend_push,
    input pend_t  pend_in,
    input logic   rep_enq_push,
    input enq_t   rep_enq_in,

    // FRAME AT THE HEAD
    output eop_t  eop_head,
    output logic  rep_end,       // replicated frame ended
    output logic  release_req,   // unicast copy of a dropped frame
    output slot_t release_slot,
    output logic  pend_pop,
    output logic  frame_finish,

    // QUEUE MANAGER
    output logic enq_valid,
    input  logic enq_ready,
    output enq_t enq,
    output logic enq_take,     // any copy enqueued
    output logic enq_take_rep, // replicated copy enqueued

    // FILL
    output logic [ FRAMES_W-1:0] eop_count,
    output logic [ FRAMES_W-1:0] rec_count,
    output logic [   PEND_W-1:0] pend_count,
    output logic [REP_ENQ_W-1:0] rep_enq_count
);

  // ===========================================================================
  // END OF FRAME QUEUES
  // ===========================================================================
  logic   eop_out_valid;
  logic   eop_in_ready;
  logic   rec_in_ready;
  logic   rec_out_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  frame_t rec_head;  // class is implied by the queue
  /* verilator lint_on UNUSEDSIGNAL */
  logic   pend_out_valid;
  pend_t  pend_head;

  hum_fifo #(
      .DEPTH (FRAMES),
      .data_t(eop_t)
  ) u_eop_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (eop_valid),
      .in_ready (eop_in_ready),
      .in_data  (eop),
      .out_valid(eop_out_valid),
      .out_ready(frame_finish),
      .out_data (eop_head),
      .count    (eop_count)
  );

  hum_fifo #(
      .DEPTH (FRAMES),
      .data_t(frame_t)
  ) u_rec_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (rec_push),
      .in_ready (rec_in_ready),
      .in_data  (rec_in),
      .out_valid(rec_out_valid),
      .out_ready(frame_finish),
      .out_data (rec_head),
      .count    (rec_count)
  );

  hum_rx_adm_copyq #(
      .DEPTH(PEND_DEPTH),
      .WIDTH($bits(pend_t))
  ) u_pend (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (pend_push),
      .in_data  (pend_in),
      .out_valid(pend_out_valid),
      .out_ready(pend_pop),
      .out_data (pend_head),
      .count    (pend_count)
  );

  // ===========================================================================
  // ENQUEUE AND RELEASE
  // ===========================================================================
  logic frame_ready;
  logic uni_ready;
  logic uni_enq_valid;
  logic uni_enq_take;
  enq_t uni_enq;

  assign frame_ready   = eop_out_valid && rec_out_valid;
  assign uni_ready     = frame_ready && !rec_head.rep;
  assign uni_enq_valid = uni_ready && !eop_head.drop && pend_out_valid;
  assign release_req   = uni_ready && eop_head.drop && pend_out_valid;
  assign enq_take      = uni_enq_take || enq_take_rep;
  assign rep_end       = frame_ready && rec_head.rep;

  // Releases always win the issue slot, so a request is taken at once
  assign pend_pop      = uni_enq_take || release_req;
  assign frame_finish  = pend_pop || rep_end;

  always_comb begin
    uni_enq             = '0;
    uni_enq.qid         = pend_head.qid;
    uni_enq.pd.head     = eop_head.head;
    uni_enq.pd.len      = rec_head.len;
    uni_enq.pd.port     = rec_head.port;
    uni_enq.pd.pool     = pend_head.pool;
    uni_enq.pd.hr_frame = rec_head.hr;
    uni_enq.pd.lossless = pend_head.lossless;
    uni_enq.pd.ecn      = pend_head.ecn;
    uni_enq.pd.copies   = COPY_W'(1);
  end

  always_comb begin
    release_slot        = '0;
    release_slot.valid  = 1'b1;
    release_slot.op     = OP_RELEASE;
    release_slot.func   = queue_func(CFG, pend_head.qid);
    release_slot.tclass = queue_class(CFG, pend_head.qid);
    release_slot.qid    = pend_head.qid;
    release_slot.port   = rec_head.port;
    release_slot.ncells = rec_head.ncells;
    release_slot.len    = rec_head.len;
    release_slot.pool   = pend_head.pool;
    release_slot.hr     = rec_head.hr;
    release_slot.host   = func_host(CFG, release_slot.func);
  end

  hum_rx_rep_enq #(
      .DEPTH(REP_ENQ_DEPTH),
      .enq_t(enq_t)
  ) u_enq (
      .clk      (clk),
      .rst_n    (rst_n),
      .uni_valid(uni_enq_valid),
      .uni      (uni_enq),
      .uni_take (uni_enq_take),
      .rep_push (rep_enq_push),
      .rep_in   (rep_enq_in),
      .rep_take (enq_take_rep),
      .rep_count(rep_enq_count),
      .enq_valid(enq_valid),
      .enq_ready(enq_ready),
      .enq      (enq)
  );

`ifndef SYNTHESIS
  // ASSERTIONS
  a_enq_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      (enq_valid && !enq_ready) |=> (enq_valid && $stable(
      enq
  )));

  a_eop_room :
  assert property (@(posedge clk) disable iff (!rst_n) eop_valid |-> eop_in_ready);

  a_rec_room :
  assert property (@(posedge clk) disable iff (!rst_n) rec_push |-> rec_in_ready);

  a_pend_room :
  assert property (@(posedge clk) disable iff (!rst_n) pend_push |-> (32'(pend_count) < PEND_DEPTH));
`endif

endmodule
