// Find the first set bit at or after a pointer, wrapping around.
module hum_ffs #(
    parameter  int unsigned N     = 8,
    localparam int unsigned IDX_W = (N > 1) ? $clog2(N) : 1
) (
    input  logic [    N-1:0] vec,
    input  logic [IDX_W-1:0] ptr,    // a pointer at or past N counts as 0
    output logic             found,
    output logic [IDX_W-1:0] index
);

  logic [N-1:0] upper;  // bits at or after the pointer
  logic [N-1:0] upper_hits;
  logic [N-1:0] search;
  logic [N-1:0] prefix;  // inclusive prefix OR from bit 0
  logic [N-1:0] first;

  // SEARCH WINDOW
  always_comb begin
    for (int unsigned i = 0; i < N; i++) begin
      upper[i] = (32'(ptr) <= i);
    end
  end

  assign upper_hits = vec & upper;
  assign search     = (|upper_hits) ? upper_hits : vec;
  assign found      = |vec;

  // PREFIX OR
  // Doubling spans give log2(N) levels of OR instead of a ripple chain.
  always_comb begin
    prefix = search;
    for (int unsigned span = 1; span < N; span = span * 2) begin
      prefix = prefix | (prefix << span);
    end
  end

  if (N > 1) begin : g_first
    assign first = search & ~{prefix[N-2:0], 1'b0};
  end else begin : g_single
    assign first = search;
  end

  // ENCODE
  always_comb begin
    index = '0;
    for (int unsigned i = 0; i < N; i++) begin
      if (first[i]) index = index | IDX_W'(i);
    end
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  function automatic logic [IDX_W:0] reference(input logic [N-1:0] bits,
                                               input logic [IDX_W-1:0] start);
    int unsigned position;
    position = (32'(start) < N) ? 32'(start) : 0;
    for (int unsigned k = 0; k < N; k++) begin
      if (bits[position]) return {1'b1, IDX_W'(position)};
      position = (position == N - 1) ? 0 : position + 1;
    end
    return '0;
  endfunction

  always_comb begin
    if (!$isunknown({vec, ptr})) begin
      a_matches_reference :
      assert ({found, index} == reference(vec, ptr) || !found)
      else
        $error(
            "hum_ffs: index %0d differs from the reference %0d for %b from %0d",
            index,
            reference(
                vec, ptr
            ),
            vec,
            ptr
        );
      a_found :
      assert (found == reference(vec, ptr) [IDX_W])
      else $error("hum_ffs: found flag wrong");
      a_first_onehot :
      assert ($onehot0(first))
      else $error("hum_ffs: more than one first bit");
    end
  end
`endif

endmodule
