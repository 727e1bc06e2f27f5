// Class choice of one pick of a turn: strict classes first, then weighted classes by DWRR.
module hum_rx_sched_class
  import hum_pkg::*;
#(
    parameter hum_cfg_t CFG = HUM_CFG_LARGE,
    localparam int unsigned NC = CFG.classes,
    localparam int unsigned CIDX_W = (NC > 1) ? $clog2(NC) : 1,
    localparam int unsigned DEF_W = WEIGHT_W + $clog2(QUANTUM_BYTES) + 2
) (
    input logic        [      NC-1:0]            class_strict,
    input logic        [      NC-1:0][DEF_W-1:0] class_quantum,
    input logic        [      NC-1:0]            func_ne,        // queues of the turn's function
    input logic        [      NC-1:0]            issued,         // granted in this round
    input logic signed [      NC-1:0][DEF_W-1:0] deficit,
    input logic        [  CIDX_W-1:0]            ptr,
    input logic signed [CREDIT_W-1:0]            credit,         // byte credit of the turn

    output logic        [    NC-1:0] cand_ne,
    output logic                     strict_found,
    output logic        [CIDX_W-1:0] strict_class,
    output logic                     weighted_found,
    output logic        [CIDX_W-1:0] weighted_class,
    output logic signed [ DEF_W-1:0] visit_deficit,
    output logic                     visit_short,     // the quantum alone leaves it not positive
    output logic                     visit_positive,  // the visit can grant
    output logic                     visit_capped,    // the deficit is below the credit
    output logic        [CIDX_W-1:0] next_class,      // the class after the weighted one
    output logic        [    NC-1:0] passed           // skipped from the pointer to it
);

  typedef logic signed [DEF_W-1:0] deficit_t;

  logic [    NC-1:0] strict_ne;
  logic [    NC-1:0] weighted_seen;
  logic              seen_found;
  logic [CIDX_W-1:0] seen_class;

  assign cand_ne       = func_ne & ~issued;
  assign strict_ne     = cand_ne & class_strict;
  assign weighted_seen = (func_ne | issued) & ~class_strict;
  assign strict_found  = |strict_ne;

  // STRICT
  // Strict classes go highest first.
  always_comb begin
    strict_class = '0;
    for (int unsigned c = 0; c < NC; c++) begin
      if (strict_ne[c]) strict_class = CIDX_W'(c);
    end
  end

  // WEIGHTED
  // The visit goes to the first class at or after the pointer that is backlogged
  // or granted in this round. A granted class found first ends the round, because
  // its deficit and queue are known only from its done.
  hum_ffs #(
      .N(NC)
  ) u_class_rr (
      .vec  (weighted_seen),
      .ptr  (ptr),
      .found(seen_found),
      .index(seen_class)
  );

  assign weighted_found = seen_found && !issued[seen_class];
  assign weighted_class = seen_class;

  // The classes the visit skips are neither backlogged nor granted, so their
  // deficits restart from zero.
  logic [NC-1:0] from_ptr;
  logic [NC-1:0] below_seen;

  assign from_ptr = ~((NC'(1) << ptr) - 1'b1);
  assign below_seen = (NC'(1) << seen_class) - 1'b1;
  assign passed     = ((seen_class >= ptr) ? (from_ptr & below_seen) : (from_ptr | below_seen))
      & ~class_strict;

  // A weighted class is given its quantum when it is visited with no deficit
  // left. If that is still not enough to cover an earlier overshoot, the pick
  // moves on to the next class in the following cycle. A class that is the only
  // one backlogged is served at once and its debt forgiven, because no other
  // class can be owed anything then.
  // Classes already granted in the round still count as backlogged here.
  logic [NC-1:0] weighted_all;
  logic          weighted_alone;

  assign weighted_all   = func_ne & ~class_strict;
  assign weighted_alone = (weighted_all != '0) && ((weighted_all & (weighted_all - 1'b1)) == '0);

  // VISIT OF EACH CLASS
  // The deficit, credit and quanta come from registers and the queue flags only
  // choose the class, so every class's visit and its tests are formed ahead and
  // the flags select one of them late.
  deficit_t [NC-1:0] visit_alone;  // the class is the only one backlogged
  deficit_t [NC-1:0] visit_shared;
  logic     [NC-1:0] short_of;
  logic     [NC-1:0] positive_alone;
  logic     [NC-1:0] positive_shared;
  logic     [NC-1:0] capped_alone;
  logic     [NC-1:0] capped_shared;

  always_comb begin
    for (int unsigned c = 0; c < NC; c++) begin
      deficit_t held;
      deficit_t quantum;
      deficit_t sum;
      held               = deficit[c];
      quantum            = class_quantum[c];
      sum                = held + quantum;
      short_of[c]        = (held <= 0) && (sum <= 0);
      visit_shared[c]    = (held > 0) ? held : sum;
      visit_alone[c]     = short_of[c] ? quantum : visit_shared[c];
      positive_shared[c] = (visit_shared[c] > 0);
      positive_alone[c]  = (visit_alone[c] > 0);
      capped_shared[c]   = (visit_shared[c] < deficit_t'(credit));
      capped_alone[c]    = (visit_alone[c] < deficit_t'(credit));
    end
  end

  assign visit_short = short_of[weighted_class];
  assign visit_deficit = weighted_alone ? visit_alone[weighted_class] : visit_shared[weighted_class];
  assign visit_positive = weighted_alone ? positive_alone[weighted_class]
      : positive_shared[weighted_class];
  assign visit_capped = weighted_alone ? capped_alone[weighted_class] : capped_shared[weighted_class];
  assign next_class = (weighted_class == CIDX_W'(NC - 1)) ? '0 : weighted_class + 1'b1;

endmodule
