// Enqueue port of admission, shared by unicast copies and decided replicated copies.
module hum_rx_rep_enq
  import hum_pkg::*;
#(
    parameter  int unsigned DEPTH   = 8,                  // decided replicated copies
    parameter  type         enq_t   = hum_pkg::qm_enq_t,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    // UNICAST COPY AT END OF FRAME
    input  logic uni_valid,
    input  enq_t uni,
    output logic uni_take,

    // DECIDED REPLICATED COPIES
    // The writer holds its own credits, so there is no ready.
    input  logic               rep_push,
    input  enq_t               rep_in,
    output logic               rep_take,
    output logic [COUNT_W-1:0] rep_count,

    // QUEUE MANAGER
    output logic enq_valid,
    input  logic enq_ready,
    output enq_t enq
);

  logic rep_room;
  logic rep_valid;
  enq_t rep_head;
  logic pick_rep;
  logic hold_rep;  // a replicated copy was offered and not taken

  hum_fifo #(
      .DEPTH (DEPTH),
      .data_t(enq_t)
  ) u_copies (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (rep_push),
      .in_ready (rep_room),
      .in_data  (rep_in),
      .out_valid(rep_valid),
      .out_ready(rep_take),
      .out_data (rep_head),
      .count    (rep_count)
  );

  // Unicast copies go first, so they never wait behind replicated ones. An offer
  // holds until it is taken.
  assign pick_rep  = hold_rep || (!uni_valid && rep_valid);
  assign enq_valid = uni_valid || rep_valid;
  assign enq       = pick_rep ? rep_head : uni;
  assign uni_take  = enq_valid && enq_ready && !pick_rep;
  assign rep_take  = enq_valid && enq_ready && pick_rep;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_rep <= 1'b0;
    end else begin
      hold_rep <= enq_valid && !enq_ready && pick_rep;
    end
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  a_rep_room :
  assert property (@(posedge clk) disable iff (!rst_n) rep_push |-> rep_room);

  a_enq_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      (enq_valid && !enq_ready) |=> (enq_valid && $stable(
      enq
  )));

  // The held offer is still at the FIFO head, because only a take pops it.
  a_hold_offered :
  assert property (@(posedge clk) disable iff (!rst_n) hold_rep |-> rep_valid);

  a_uni_hold :
  assert property (@(posedge clk) disable iff (!rst_n) (uni_valid && !uni_take) |=> uni_valid);
`endif

endmodule
