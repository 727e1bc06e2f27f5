// Reference check of the selector result against the inputs of the same search.
module hum_sel_check
  import hum_pkg::*;
#(
    parameter  sel_cfg_t    SEL     = sel_cfg_rx(HUM_CFG_LARGE),
    localparam int unsigned N       = SEL.n,
    localparam int unsigned KEY_W   = SEL.key_w,
    localparam int unsigned IDX_W   = (N > 1) ? $clog2(N) : 1,
    localparam int unsigned LATENCY = hum_wfq_pkg::sel_latency(SEL)
) (
    input logic clk,
    input logic rst_n,

    input logic                        in_valid,
    input logic [    N-1:0]            in_cand,
    input logic [    N-1:0][KEY_W-1:0] in_key,
    input logic [IDX_W-1:0]            in_ptr,

    input logic             out_valid,
    input logic             out_found,
    input logic [IDX_W-1:0] out_index
);

  typedef logic [N-1:0][KEY_W-1:0] keys_t;

  // SEARCH SHADOW
  logic  [LATENCY-1:0] shadow_valid;
  logic  [      N-1:0] shadow_cand  [LATENCY];
  keys_t               shadow_key   [LATENCY];
  logic  [  IDX_W-1:0] shadow_ptr   [LATENCY];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) shadow_valid <= '0;
    else shadow_valid <= {shadow_valid[LATENCY-2:0], in_valid};
  end

  always_ff @(posedge clk) begin
    shadow_cand[0] <= in_cand;
    shadow_key[0]  <= in_key;
    shadow_ptr[0]  <= in_ptr;
    for (int unsigned s = 1; s < LATENCY; s++) begin
      shadow_cand[s] <= shadow_cand[s-1];
      shadow_key[s]  <= shadow_key[s-1];
      shadow_ptr[s]  <= shadow_ptr[s-1];
    end
  end

  // REFERENCE
  logic  [    N-1:0] cand;
  keys_t             key;
  logic  [KEY_W-1:0] lowest;
  logic  [    N-1:0] ahead;  // candidates with the lowest key before the result in pointer order
  logic              minimum_ok;
  logic              first_ok;
  logic              found_ok;

  assign cand = shadow_cand[LATENCY-1];
  assign key  = shadow_key[LATENCY-1];

  always_comb begin
    int unsigned start;
    int unsigned position;
    logic        passed;

    lowest = '1;
    for (int unsigned i = 0; i < N; i++) begin
      if (cand[i] && key[i] < lowest) lowest = key[i];
    end

    // Walk from the pointer to the result, wrapping at N.
    start  = (32'(shadow_ptr[LATENCY-1]) < N) ? 32'(shadow_ptr[LATENCY-1]) : 0;
    ahead  = '0;
    passed = 1'b0;
    for (int unsigned step = 0; step < N; step++) begin
      position = (start + step < N) ? start + step : start + step - N;
      if (32'(out_index) == position) passed = 1'b1;
      if (!passed && cand[position] && key[position] == lowest) ahead[position] = 1'b1;
    end

    minimum_ok = (32'(out_index) < N) && cand[out_index] && (key[out_index] == lowest);
    first_ok   = (ahead == '0);
    found_ok   = (out_found == (|cand));
  end

  // PROPERTIES
`ifdef FORMAL
  always_ff @(posedge clk) begin
    if (rst_n) begin
      a_latency : assert (out_valid == shadow_valid[LATENCY-1]);
      if (out_valid) a_found : assert (found_ok);
      if (out_found) a_minimum : assert (minimum_ok);
      if (out_found) a_first_after_pointer : assert (first_ok);
    end
  end
`else
  a_latency :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid == shadow_valid[LATENCY-1])
  else $error("hum_sel_check: result valid out of step with the searches");

  a_found :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> found_ok)
  else $error("hum_sel_check: found flag differs from the candidate mask");

  a_minimum :
  assert property (@(posedge clk) disable iff (!rst_n) out_found |-> minimum_ok)
  else $error("hum_sel_check: index %0d is not a candidate with the lowest key", out_index);

  a_first_after_pointer :
  assert property (@(posedge clk) disable iff (!rst_n) out_found |-> first_ok)
  else $error("hum_sel_check: a lowest key comes before index %0d from the pointer", out_index);
`endif

endmodule
