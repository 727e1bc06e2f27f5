// Selector at a size given by plain parameters, with flat key and mask ports.
module hum_sel_tb #(
    parameter int unsigned N      = 4,
    parameter int unsigned KEY_W  = 8,
    parameter int unsigned SLICES = 3,
    localparam int unsigned IDX_W = $clog2(N),
    localparam hum_pkg::sel_cfg_t SEL = '{n: N, key_w: KEY_W, slices_per_stage: SLICES},
    localparam int unsigned STAGES = hum_wfq_pkg::sel_stages(SEL)
) (
    input logic clk,
    input logic rst_n,

    input logic               in_valid,
    input logic [      N-1:0] in_cand,
    input logic [N*KEY_W-1:0] in_key,
    input logic [  IDX_W-1:0] in_ptr,

    output logic             out_valid,
    output logic             out_found,
    output logic [IDX_W-1:0] out_index,

    output logic [      7:0] latency,
    output logic [KEY_W*N-1:0] slice_mask,  // mask after bit slice b at [b*N +: N]
    output logic [(STAGES+1)*N-1:0] stage_mask  // boundary k at [k*N +: N]
);

  assign latency    = 8'(hum_wfq_pkg::sel_latency(SEL));
  assign slice_mask = u_sel.slice_mask;
  assign stage_mask = u_sel.stage_mask;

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

  // REFERENCE CHECK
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
