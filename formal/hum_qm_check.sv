// FIFO order of one queue and descriptor conservation, checked at the queue manager ports.
module hum_qm_check
  import hum_pkg::*;
#(
    parameter qm_cfg_t QM = qm_cfg_rx(HUM_CFG_LARGE),
    parameter int unsigned DEPTH = 8,  // PDs the watched queue can hold, dequeue FIFO included
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1),
    localparam int unsigned IDX_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic clk,
    input logic rst_n,

    input logic [QUEUE_W-1:0] watch_qid,

    input logic               enq_fire,
    input qm_enq_t            enq,
    input logic               deq_fire,
    input qm_deq_t            deq,
    input logic               pd_free,   // a PD returns to the free list
    input logic    [PD_W-1:0] pd_avail
);

  // SHADOW QUEUE
  pd_t                shadow       [DEPTH];
  logic [  IDX_W-1:0] shadow_head;
  logic [  IDX_W-1:0] shadow_tail;
  logic [COUNT_W-1:0] shadow_count;
  logic               push;
  logic               pop;

  assign push = enq_fire && (enq.qid == watch_qid);
  assign pop  = deq_fire && (deq.qid == watch_qid);

  function automatic logic [IDX_W-1:0] advance(input logic [IDX_W-1:0] index);
    return (32'(index) == DEPTH - 1) ? '0 : index + 1'b1;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_head  <= '0;
      shadow_tail  <= '0;
      shadow_count <= '0;
    end else begin
      if (push) shadow_tail <= advance(shadow_tail);
      if (pop) shadow_head <= advance(shadow_head);
      shadow_count <= shadow_count + COUNT_W'(push) - COUNT_W'(pop);
    end
  end

  always_ff @(posedge clk) begin
    if (push) shadow[shadow_tail] <= enq.pd;
  end

  // FREE DESCRIPTORS
  // Every PD taken by an enqueue stays held until the queue manager frees it, so
  // the free count is the spare PDs less those held.
  logic [PD_W-1:0] free_expect;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) free_expect <= PD_W'(QM.pds - QM.queues);
    else free_expect <= free_expect + PD_W'(pd_free) - PD_W'(enq_fire);
  end

  logic order_ok;
  logic room_ok;
  logic pds_ok;

  assign order_ok = (shadow_count != '0) && (deq.pd == shadow[shadow_head]);
  assign room_ok  = (32'(shadow_count) + 32'(push) - 32'(pop) <= DEPTH);
  assign pds_ok   = (pd_avail == free_expect);

  // PROPERTIES
`ifdef FORMAL
  always_ff @(posedge clk) begin
    if (rst_n) begin
      if (pop) a_fifo_order : assert (order_ok);
      a_shadow_room : assert (room_ok);
      a_pd_conservation : assert (pds_ok);
    end
  end
`else
  a_fifo_order :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> order_ok)
  else $error("hum_qm_check: queue %0d dequeued a PD that is not its oldest", watch_qid);

  a_shadow_room :
  assert property (@(posedge clk) disable iff (!rst_n) room_ok)
  else $error("hum_qm_check: queue %0d holds more PDs than the check can follow", watch_qid);

  a_pd_conservation :
  assert property (@(posedge clk) disable iff (!rst_n) pds_ok)
  else $error("hum_qm_check: %0d free PDs where %0d were expected", pd_avail, free_expect);
`endif

endmodule
