// Grants of one host link that the queue manager holds, oldest first.
module hum_rx_sched_pend #(
    parameter type info_t = logic,  // record of an issued grant, with field dead
    parameter int unsigned GRANT_DEPTH = 8
) (
    input logic clk,
    input logic rst_n,

    input logic                    offer,       // a grant is on offer
    input logic                    accept,      // the grant on offer is accepted
    input info_t                   offer_info,
    input logic                    done_valid,  // the oldest grant is done
    input logic                    kill_offer,  // the grant on offer will take no frame
    input logic  [GRANT_DEPTH-1:0] kill_pend,   // grants in flight that will take no frame

    output info_t [GRANT_DEPTH-1:0] pend,
    output logic  [GRANT_DEPTH-1:0] pend_valid
);

  // SHIFT AND PUSH
  logic [GRANT_DEPTH-1:0] valid_next;

  always_comb begin
    valid_next = pend_valid;
    if (done_valid) begin
      for (int unsigned k = 0; k + 1 < GRANT_DEPTH; k++) valid_next[k] = pend_valid[k+1];
      valid_next[GRANT_DEPTH-1] = 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_valid <= '0;
    end else begin
      logic [GRANT_DEPTH-1:0] valid_push;
      valid_push = valid_next;
      if (accept) begin
        for (int unsigned k = GRANT_DEPTH; k > 0; k--) begin
          if (!valid_next[k-1] && ((k == 1) || valid_next[k-2])) valid_push[k-1] = 1'b1;
        end
      end
      pend_valid <= valid_push;
    end
  end

  always_ff @(posedge clk) begin
    info_t [GRANT_DEPTH-1:0] pend_next;
    info_t [GRANT_DEPTH-1:0] pend_marked;
    info_t                   push_info;
    pend_marked = pend;
    for (int unsigned k = 0; k < GRANT_DEPTH; k++) begin
      if (kill_pend[k]) pend_marked[k].dead = 1'b1;
    end
    push_info = offer_info;
    if (kill_offer) push_info.dead = 1'b1;
    pend_next = pend_marked;
    if (done_valid) begin
      for (int unsigned k = 0; k + 1 < GRANT_DEPTH; k++) pend_next[k] = pend_marked[k+1];
    end
    if (accept) begin
      for (int unsigned k = GRANT_DEPTH; k > 0; k--) begin
        if (!valid_next[k-1] && ((k == 1) || valid_next[k-2])) pend_next[k-1] = push_info;
      end
    end
    pend <= pend_next;
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  a_pend_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      accept |-> (!pend_valid[GRANT_DEPTH-1] || done_valid));

  a_pend_order :
  assert property (@(posedge clk) disable iff (!rst_n) pend_valid[GRANT_DEPTH-1] |-> pend_valid[0]);

  a_accept_offer :
  assert property (@(posedge clk) disable iff (!rst_n) accept |-> offer);

  a_kill_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((kill_pend & ~pend_valid) == '0) && (!kill_offer || offer));
`endif

endmodule
