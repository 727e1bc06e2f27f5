// Transmit token buckets and fetched-but-unsent bytes of every function.
module hum_tx_tokens
  import hum_pkg::*;
#(
    parameter hum_cfg_t CFG = HUM_CFG_LARGE,
    parameter type deq_t = hum_pkg::qm_deq_t,
    parameter type fetch_t = hum_pkg::tx_fetch_t,
    localparam int unsigned NF = CFG.functions
) (
    input logic clk,
    input logic rst_n,

    // Configuration. Only the rate fields are read here.
    /* verilator lint_off UNUSEDSIGNAL */
    input tx_cfg_t          cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic    [NF-1:0] flr,

    // Frame dequeued for a port, at most one per cycle. A discarded PD is a flush.
    input logic deq_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input deq_t deq,
    /* verilator lint_on UNUSEDSIGNAL */

    // Fetch issued, and fetched frame dropped by TX ingress
    input logic   fetch_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input fetch_t fetch,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic   drop_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input fetch_t drop,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic [NF-1:0] send_ok,    // tokens not negative, or no limit
    output logic [NF-1:0] send_full,  // tokens for a whole quantum, or no limit
    output logic [NF-1:0] fetch_ok    // tokens less unsent bytes not negative, or no limit
);

  localparam int unsigned FIDX_W = $clog2(NF);
  localparam int unsigned UNSENT_W = $clog2(CFG.tx_cells * CELL_BYTES + 1);
  localparam int unsigned SUM_W = UNSENT_W + 2;  // signed room for both counts
  localparam int unsigned SLOTS = 4;  // refill, dequeue, fetch, drop
  localparam int unsigned REFILL = 0;
  localparam int unsigned DEQUEUE = 1;
  localparam int unsigned FETCH = 2;
  localparam int unsigned DROP = 3;
  localparam int unsigned PERIOD_W = CNT_W;
  localparam logic [FIDX_W-1:0] LAST_FUNC = FIDX_W'(NF - 1);
  localparam logic signed [TOKEN_W-1:0] TOKEN_MIN = {1'b1, {(TOKEN_W - 1) {1'b0}}};

  typedef logic signed [TOKEN_W-1:0] token_t;
  typedef logic signed [SUM_W-1:0] sum_t;

  // RATE VIEW
  logic [NF-1:0] unlimited;

  always_comb begin
    for (int unsigned f = 0; f < NF; f++) unlimited[f] = (cfg.func_rate[f] == '0);
  end

  // REFILL SWEEP
  // Every period the sweep visits each function once, one per cycle. A period
  // shorter than the sweep is taken as the sweep's length.
  logic [PERIOD_W-1:0] period;
  logic [PERIOD_W-1:0] period_left;
  logic                sweep_on;
  logic [  FIDX_W-1:0] sweep_func;

  assign period = (cfg.token_period < PERIOD_W'(NF)) ? PERIOD_W'(NF) : cfg.token_period;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      period_left <= '0;
      sweep_on    <= 1'b0;
      sweep_func  <= '0;
    end else begin
      if (period_left == '0) begin
        period_left <= period - 1'b1;
        sweep_on    <= 1'b1;
        sweep_func  <= '0;
      end else begin
        period_left <= period_left - 1'b1;
        if (sweep_on) begin
          if (sweep_func == LAST_FUNC) sweep_on <= 1'b0;
          else sweep_func <= sweep_func + 1'b1;
        end
      end
    end
  end

  // EVENTS, REGISTERED
  logic [SLOTS-1:0][FIDX_W-1:0] in_func;
  logic [SLOTS-1:0]             ev_valid;
  logic [SLOTS-1:0][FIDX_W-1:0] ev_func;
  logic [SLOTS-1:0][ LEN_W-1:0] ev_len;
  logic                         ev_debit;  // the dequeue takes tokens
  logic [CNT_W-1:0]             ev_rate;
  logic [CNT_W-1:0]             ev_burst;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ev_valid <= '0;
    end else begin
      ev_valid[REFILL]  <= sweep_on;
      ev_valid[DEQUEUE] <= deq_valid;
      ev_valid[FETCH]   <= fetch_valid;
      ev_valid[DROP]    <= drop_valid;
    end
  end

  assign in_func[REFILL]  = sweep_func;
  assign in_func[DEQUEUE] = FIDX_W'(queue_func(CFG, deq.qid));
  assign in_func[FETCH]   = FIDX_W'(fetch.func);
  assign in_func[DROP]    = FIDX_W'(drop.func);

  always_ff @(posedge clk) begin
    ev_func         <= in_func;
    ev_len[REFILL]  <= '0;
    ev_rate         <= cfg.func_rate[sweep_func];
    ev_burst        <= cfg.func_burst[sweep_func];
    ev_len[DEQUEUE] <= deq.pd.len;
    ev_debit        <= !deq.discard;
    ev_len[FETCH]   <= fetch.len;
    ev_len[DROP]    <= drop.len;
  end

  // COUNTS
  token_t [   NF-1:0]               tokens;
  logic   [   NF-1:0][UNSENT_W-1:0] unsent;
  logic   [   NF-1:0]               fetch_fits;  // tokens >= unsent

  // Each event's function gets its count after every event of the cycle, so
  // events that meet on one function all apply.
  token_t [SLOTS-1:0]               slot_tokens;
  logic   [SLOTS-1:0][UNSENT_W-1:0] slot_unsent;
  logic   [SLOTS-1:0]               slot_fits;
  logic   [SLOTS-1:0]               slot_under;  // more bytes left than were fetched

  // OPERAND READ
  // The counts of each event's function are read in the cycle the event is
  // registered, with the counts written in that cycle forwarded. This keeps the
  // function-wide read mux off the update, which misses the clock with it.
  token_t [SLOTS-1:0]               op_tokens;
  logic   [SLOTS-1:0][UNSENT_W-1:0] op_unsent;

  always_ff @(posedge clk) begin
    for (int unsigned k = 0; k < SLOTS; k++) begin
      op_tokens[k] <= flr[in_func[k]] ? '0 : tokens[in_func[k]];
      op_unsent[k] <= unsent[in_func[k]];
      for (int unsigned j = 0; j < SLOTS; j++) begin
        if (ev_valid[j] && (ev_func[j] == in_func[k])) begin
          op_tokens[k] <= slot_tokens[j];
          op_unsent[k] <= slot_unsent[j];
        end
      end
    end
  end

  // UPDATE
  // FLR and the unlimited flag select among results computed without them, so
  // their read muxes run beside the arithmetic.
  always_comb begin
    for (int unsigned k = 0; k < SLOTS; k++) begin
      logic [FIDX_W-1:0] func;
      sum_t              tok_refill;
      sum_t              tok_debit;
      sum_t              uns;
      logic              fits_refill;
      logic              fits_debit;
      func = ev_func[k];

      // Tokens: refill up to the burst, then the dequeue's debit
      tok_refill = sum_t'(op_tokens[k]);
      if (ev_valid[REFILL] && (ev_func[REFILL] == func)) begin
        if (ev_rate == '0) tok_refill = '0;
        else begin
          tok_refill = tok_refill + sum_t'({1'b0, ev_rate});
          if (tok_refill > sum_t'({1'b0, ev_burst})) tok_refill = sum_t'({1'b0, ev_burst});
        end
      end
      tok_debit = tok_refill;
      if (ev_valid[DEQUEUE] && (ev_func[DEQUEUE] == func) && ev_debit) begin
        tok_debit = tok_debit - sum_t'({1'b0, ev_len[DEQUEUE]});
        if (tok_debit < sum_t'(TOKEN_MIN)) tok_debit = sum_t'(TOKEN_MIN);
      end

      // Unsent bytes
      uns = sum_t'({1'b0, op_unsent[k]});
      if (ev_valid[FETCH] && (ev_func[FETCH] == func)) uns = uns + sum_t'({1'b0, ev_len[FETCH]});
      if (ev_valid[DEQUEUE] && (ev_func[DEQUEUE] == func)) begin
        uns = uns - sum_t'({1'b0, ev_len[DEQUEUE]});
      end
      if (ev_valid[DROP] && (ev_func[DROP] == func)) uns = uns - sum_t'({1'b0, ev_len[DROP]});
      slot_under[k] = (uns < 0);
      if (uns < 0) uns = '0;
      fits_refill = (tok_refill >= uns);
      fits_debit  = (tok_debit >= uns);

      // A function in FLR ends with no tokens, and an unlimited one is not debited
      if (flr[func]) begin
        slot_tokens[k] = '0;
        slot_fits[k]   = (uns == '0);
      end else if (unlimited[func]) begin
        slot_tokens[k] = TOKEN_W'(tok_refill);
        slot_fits[k]   = fits_refill;
      end else begin
        slot_tokens[k] = TOKEN_W'(tok_debit);
        slot_fits[k]   = fits_debit;
      end
      slot_unsent[k] = UNSENT_W'(uns);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tokens     <= '0;
      unsent     <= '0;
      fetch_fits <= '1;
    end else begin
      for (int unsigned f = 0; f < NF; f++) begin
        logic hit;
        hit = 1'b0;
        for (int unsigned k = SLOTS; k > 0; k--) begin
          if (ev_valid[k-1] && (ev_func[k-1] == FIDX_W'(f))) begin
            hit = 1'b1;
            tokens[f]     <= slot_tokens[k-1];
            unsent[f]     <= slot_unsent[k-1];
            fetch_fits[f] <= slot_fits[k-1];
          end
        end
        if (!hit && flr[f]) begin
          tokens[f]     <= '0;
          fetch_fits[f] <= (unsent[f] == '0);
        end
      end
    end
  end

  // FLAGS
  // A fetch reaches fetch_fits two cycles after it is seen here, so fetch_ok of
  // its function is held low over those cycles. Otherwise a second fetch could
  // pass on the flag from before the first.
  logic [NF-1:0] fetch_seen;

  always_comb begin
    for (int unsigned f = 0; f < NF; f++) begin
      fetch_seen[f] = (fetch_valid && (FIDX_W'(fetch.func) == FIDX_W'(f))) ||
          (ev_valid[FETCH] && (ev_func[FETCH] == FIDX_W'(f)));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      send_ok   <= '1;
      send_full <= '1;
      fetch_ok  <= '1;
    end else begin
      for (int unsigned f = 0; f < NF; f++) begin
        send_ok[f]   <= unlimited[f] || !tokens[f][TOKEN_W-1];
        send_full[f] <= unlimited[f] || (tokens[f] >= token_t'(QUANTUM_BYTES));
        fetch_ok[f]  <= unlimited[f] || (fetch_fits[f] && !fetch_seen[f]);
      end
    end
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  // Unsent bytes are added at the fetch before the frame can leave or drop.
  a_unsent_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) (ev_valid & slot_under) == '0);

  a_func_range :
  assert property (@(posedge clk) disable iff (!rst_n) (deq_valid -> (32'(queue_func(
      CFG, deq.qid
  )) < NF)) && (fetch_valid -> (32'(fetch.func) < NF)) && (drop_valid -> (32'(drop.func) < NF)));

  a_tokens_under_burst :
  assert property (@(posedge clk) disable iff (!rst_n)
      ev_valid[REFILL] && (ev_rate != '0) |=> (sum_t'(tokens[$past(
      ev_func[REFILL]
  )]) <= $past(
      sum_t'({1'b0, ev_burst})
  )));
`endif

endmodule
