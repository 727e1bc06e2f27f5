// Pipelined minimum search over candidate keys with a round-robin tie break.
//
// The search follows the MAX/MIN circuitry of "Implementing Associative Search and
// Responder Resolution" (section 2.2), applied to the minimum, and breaks ties with
// the prefix-OR responder resolution of section 3.1, started at a pointer.
module hum_wfq_selector
  import hum_pkg::*;
#(
    parameter sel_cfg_t SEL = sel_cfg_rx(HUM_CFG_LARGE),
    localparam int unsigned N = SEL.n,
    localparam int unsigned KEY_W = SEL.key_w,
    localparam int unsigned IDX_W = (N > 1) ? $clog2(N) : 1
) (
    input logic clk,
    input logic rst_n,

    input logic                        in_valid,
    input logic [    N-1:0]            in_cand,   // candidates taking part
    input logic [    N-1:0][KEY_W-1:0] in_key,
    input logic [IDX_W-1:0]            in_ptr,    // first index tried on a tie

    output logic             out_valid,
    output logic             out_found,
    output logic [IDX_W-1:0] out_index,
    output logic [    N-1:0] out_tied    // every candidate at the minimum
);

  localparam int unsigned SLICES = SEL.slices_per_stage;
  localparam int unsigned STAGES = hum_wfq_pkg::sel_stages(SEL);

  // Key bits still to be searched after a given number of stages
  function automatic int unsigned keep_bits(input int unsigned stage_count);
    return (stage_count * SLICES >= KEY_W) ? 0 : KEY_W - stage_count * SLICES;
  endfunction

  // Position of a boundary's keys in the packed key pipeline
  function automatic int unsigned key_offset(input int unsigned boundary);
    int unsigned bits;
    bits = 0;
    for (int unsigned b = 1; b < boundary; b++) bits += keep_bits(b);
    return N * bits;
  endfunction

  localparam int unsigned KEY_BITS = key_offset(STAGES);

  // CONFIGURATION CHECK
  if (SLICES < 2 || SLICES > 3 || KEY_W <= SLICES || N < 2) begin : g_bad_config
    $error("hum_wfq_selector: unsupported configuration");
  end

  // STAGE BOUNDARIES
  // Boundary 0 is the input and boundary k the registers after stage k.
  logic [    STAGES:0]            stage_valid;
  logic [    STAGES:0][    N-1:0] stage_mask;
  logic [    STAGES:0][IDX_W-1:0] stage_ptr;
  logic [KEY_BITS-1:0]            key_pipe;
  logic [   KEY_W-1:0][    N-1:0] slice_mask;  // mask after each bit slice

  assign stage_valid[0] = in_valid;
  assign stage_mask[0]  = in_cand;
  assign stage_ptr[0]   = in_ptr;

  // BIT-SLICE STAGES
  for (genvar k = 0; k < STAGES; k++) begin : g_stage
    localparam int unsigned KEY_IN = keep_bits(k);
    localparam int unsigned KEY_OUT = keep_bits(k + 1);
    localparam int unsigned COUNT = KEY_IN - KEY_OUT;

    logic [    N-1:0][KEY_IN-1:0] key_in;
    logic [COUNT-1:0][     N-1:0] mask_step;  // after each slice of the stage
    logic                         valid_q;
    logic [    N-1:0]             mask_q;
    logic [IDX_W-1:0]             ptr_q;

    if (k == 0) begin : g_input
      assign key_in = in_key;
    end else begin : g_pipe
      assign key_in = key_pipe[key_offset(k)+:N*KEY_IN];
    end

    // A candidate with a one in the slice drops out, unless every candidate would.
    always_comb begin
      logic [N-1:0] mask;
      logic [N-1:0] slice_bits;
      logic [N-1:0] survivors;

      mask = stage_mask[k];
      for (int unsigned s = 0; s < COUNT; s++) begin
        for (int unsigned i = 0; i < N; i++) slice_bits[i] = key_in[i][KEY_IN-1-s];
        survivors = mask & ~slice_bits;
        if (|survivors) mask = survivors;
        mask_step[s] = mask;
      end
    end

    for (genvar s = 0; s < COUNT; s++) begin : g_slice
      assign slice_mask[KEY_IN-1-s] = mask_step[s];
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) valid_q <= 1'b0;
      else valid_q <= stage_valid[k];
    end

    always_ff @(posedge clk) begin
      if (stage_valid[k]) begin
        mask_q <= mask_step[COUNT-1];
        ptr_q  <= stage_ptr[k];
      end
    end

    if (KEY_OUT > 0) begin : g_keys
      logic [N-1:0][KEY_OUT-1:0] key_q;

      always_ff @(posedge clk) begin
        if (stage_valid[k]) begin
          for (int unsigned i = 0; i < N; i++) key_q[i] <= key_in[i][KEY_OUT-1:0];
        end
      end

      assign key_pipe[key_offset(k+1)+:N*KEY_OUT] = key_q;
    end

    assign stage_valid[k+1] = valid_q;
    assign stage_mask[k+1]  = mask_q;
    assign stage_ptr[k+1]   = ptr_q;
  end

  // RESPONDER RESOLUTION
  logic             any_left;
  logic [IDX_W-1:0] first_index;

  hum_ffs #(
      .N(N)
  ) u_first (
      .vec  (stage_mask[STAGES]),
      .ptr  (stage_ptr[STAGES]),
      .found(any_left),
      .index(first_index)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
      out_found <= 1'b0;
    end else begin
      out_valid <= stage_valid[STAGES];
      out_found <= stage_valid[STAGES] && any_left;
    end
  end

  always_ff @(posedge clk) begin
    if (stage_valid[STAGES]) begin
      out_index <= first_index;
      out_tied  <= stage_mask[STAGES];
    end
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  a_found_valid :
  assert property (@(posedge clk) disable iff (!rst_n) out_found |-> out_valid);

  a_index_range :
  assert property (@(posedge clk) disable iff (!rst_n) out_found |-> (32'(out_index) < N));

  a_found_candidate :
  assert property (@(posedge clk) disable iff (!rst_n)
      stage_valid[STAGES] && any_left |-> stage_mask[STAGES][first_index]);

  for (genvar k = 0; k < STAGES; k++) begin : g_stage_checks
    // A stage only removes candidates, and never the last one.
    a_mask_shrinks :
    assert property (@(posedge clk) disable iff (!rst_n)
        stage_valid[k] |=> ((stage_mask[k+1] & ~$past(
        stage_mask[k]
    )) == '0));

    a_mask_last_slice :
    assert property (@(posedge clk) disable iff (!rst_n)
        stage_valid[k] |=> (stage_mask[k+1] == $past(
        slice_mask[keep_bits(k+1)]
    )));

    a_mask_kept :
    assert property (@(posedge clk) disable iff (!rst_n)
        stage_valid[k] && (|stage_mask[k]) |=> (|stage_mask[k+1]));
  end
`endif

endmodule
