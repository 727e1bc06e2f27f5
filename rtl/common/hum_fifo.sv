// Flop FIFO with a valid/ready handshake on both sides.
module hum_fifo #(
    parameter  int unsigned DEPTH   = 4,
    parameter  int unsigned WIDTH   = 8,
    parameter  type         data_t  = logic                           [WIDTH-1:0],
    localparam int unsigned PTR_W   = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    input  logic  in_valid,
    output logic  in_ready,
    input  data_t in_data,

    output logic  out_valid,
    input  logic  out_ready,
    output data_t out_data,

    output logic [COUNT_W-1:0] count
);

  localparam logic [PTR_W-1:0] LAST_SLOT = PTR_W'(DEPTH - 1);
  localparam logic [COUNT_W-1:0] FULL_COUNT = COUNT_W'(DEPTH);

  data_t             slots  [DEPTH];
  logic  [PTR_W-1:0] wr_ptr;
  logic  [PTR_W-1:0] rd_ptr;
  logic              push;
  logic              pop;

  // HANDSHAKES
  // Ready depends on the count alone, so there is no path from out_ready to in_ready.
  assign in_ready  = (count != FULL_COUNT);
  assign out_valid = (count != '0);
  assign push      = in_valid && in_ready;
  assign pop       = out_valid && out_ready;
  assign out_data  = slots[rd_ptr];

  // POINTERS AND COUNT
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr <= '0;
      rd_ptr <= '0;
      count  <= '0;
    end else begin
      if (push) wr_ptr <= (wr_ptr == LAST_SLOT) ? '0 : wr_ptr + 1'b1;
      if (pop) rd_ptr <= (rd_ptr == LAST_SLOT) ? '0 : rd_ptr + 1'b1;
      if (push && !pop) count <= count + 1'b1;
      else if (pop && !push) count <= count - 1'b1;
    end
  end

  // STORAGE
  always_ff @(posedge clk) begin
    if (push) slots[wr_ptr] <= in_data;
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  if (2 ** COUNT_W != DEPTH + 1) begin : g_count_range
    a_count_range :
    assert property (@(posedge clk) disable iff (!rst_n) count <= FULL_COUNT);
  end

  if (2 ** PTR_W != DEPTH) begin : g_ptr_range
    a_ptr_range :
    assert property (@(posedge clk) disable iff (!rst_n) (wr_ptr <= LAST_SLOT) && (rd_ptr <= LAST_SLOT));
  end

  a_ptr_match :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((count == '0) || (count == FULL_COUNT)) |-> (wr_ptr == rd_ptr));

  a_out_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      (out_valid && !out_ready) |=> (out_valid && $stable(
      out_data
  )));

  a_in_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      (in_valid && !in_ready) |=> (in_valid && $stable(
      in_data
  )));
`endif

endmodule
