// Selector and its reference check with free inputs, for the proof.
module hum_sel_formal
  import hum_pkg::*;
#(
    parameter  int unsigned N      = 5,
    parameter  int unsigned KEY_W  = 6,
    parameter  int unsigned SLICES = 3,
    localparam int unsigned IDX_W  = $clog2(N),
    localparam sel_cfg_t    SEL    = '{n: N, key_w: KEY_W, slices_per_stage: SLICES}
) (
    input logic clk,
    input logic rst_n,

    input logic                        in_valid,
    input logic [    N-1:0]            in_cand,
    input logic [    N-1:0][KEY_W-1:0] in_key,
    input logic [IDX_W-1:0]            in_ptr
);

  logic             out_valid;
  logic             out_found;
  logic [IDX_W-1:0] out_index;

  // RESET
  logic             first_cycle = 1'b1;

  always_ff @(posedge clk) first_cycle <= 1'b0;

  always_comb begin
    if (first_cycle)
      assume (!rst_n);
      else assume (rst_n);
  end

  hum_wfq_selector #(
      .SEL(SEL)
  ) u_sel (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_cand  (in_cand),
      .in_key   (in_key),
      .in_ptr   (in_ptr),
      .out_valid(out_valid),
      .out_found(out_found),
      .out_index(out_index)
  );

  hum_sel_check #(
      .SEL(SEL)
  ) u_check (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_cand  (in_cand),
      .in_key   (in_key),
      .in_ptr   (in_ptr),
      .out_valid(out_valid),
      .out_found(out_found),
      .out_index(out_index)
  );

endmodule
