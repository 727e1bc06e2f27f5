// Round-robin arbiter whose pointer moves past the winner when the grant is taken.
module hum_rr_arb #(
    parameter  int unsigned N     = 4,
    localparam int unsigned IDX_W = (N > 1) ? $clog2(N) : 1
) (
    input logic clk,
    input logic rst_n,

    input  logic [    N-1:0] req,
    input  logic             accept,       // the granted request was taken
    output logic [    N-1:0] grant,        // one-hot
    output logic             grant_valid,
    output logic [IDX_W-1:0] grant_index
);

  localparam logic [IDX_W-1:0] LAST_INDEX = IDX_W'(N - 1);

  logic [IDX_W-1:0] pointer;  // highest priority requester

  // SEARCH
  hum_ffs #(
      .N(N)
  ) u_ffs (
      .vec  (req),
      .ptr  (pointer),
      .found(grant_valid),
      .index(grant_index)
  );

  always_comb begin
    for (int unsigned i = 0; i < N; i++) begin
      grant[i] = grant_valid && (grant_index == IDX_W'(i));
    end
  end

  // POINTER
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pointer <= '0;
    end else if (accept && grant_valid) begin
      pointer <= (grant_index == LAST_INDEX) ? '0 : grant_index + 1'b1;
    end
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  a_grant_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grant));

  a_grant_requested :
  assert property (@(posedge clk) disable iff (!rst_n) (grant & ~req) == '0);

  a_work_conserving :
  assert property (@(posedge clk) disable iff (!rst_n) (|req) |-> grant_valid);

  a_accept_granted :
  assert property (@(posedge clk) disable iff (!rst_n) accept |-> grant_valid);

  if (2 ** IDX_W != N) begin : g_pointer_range
    a_pointer_range :
    assert property (@(posedge clk) disable iff (!rst_n) pointer <= LAST_INDEX);
  end
`endif

endmodule
