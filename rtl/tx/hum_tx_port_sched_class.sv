// Class picks of one port scheduler: strict classes first, then WFQ on class tags.
module hum_tx_port_sched_class
  import hum_pkg::*;
#(
    parameter hum_cfg_t CFG = HUM_CFG_LARGE,
    localparam int unsigned NC = CFG.classes,
    localparam int unsigned CIDX_W = (NC > 1) ? $clog2(NC) : 1,
    localparam int unsigned QUO_W = $clog2(QUANTUM_BYTES) + CFG.tag_frac + 1
) (
    input logic clk,
    input logic rst_n,

    input logic                        go,            // charges ready, picks may start
    input logic [NC-1:0]               class_elig,    // backlogged and not paused
    input logic [NC-1:0]               pause_rx,
    input logic [NC-1:0]               class_strict,
    input logic [NC-1:0][WEIGHT_W-1:0] class_weight,  // active weights
    input logic [NC-1:0]               bank,          // active bank of each class's charge

    // Charges from the divider
    input logic                upd_valid,
    input logic                upd_bank,
    input logic [  CIDX_W-1:0] upd_class,
    input logic [   QUO_W-1:0] upd_quo,
    input logic [WEIGHT_W-1:0] upd_rem,
    input logic [WEIGHT_W-1:0] upd_divisor,

    // Picks for the function search
    output logic              pick_ready,
    input  logic              pick_used,
    input  logic [    NC-1:0] class_open,  // a pick of the class is open at the function side
    output logic [CIDX_W-1:0] pick_class,
    output logic              repair       // a class charge did not match its weight
);

  localparam int unsigned TAG_W = CFG.tag_w;
  localparam logic [TAG_W-1:0] KEY_BASE = TAG_W'(1) << (TAG_W - 2);  // key of a tag at virtual time
  localparam logic [CIDX_W-1:0] LAST_CLASS = CIDX_W'(NC - 1);

  typedef struct packed {
    logic [QUO_W-1:0]    quo;
    logic [WEIGHT_W-1:0] rem;
    logic [WEIGHT_W-1:0] divisor;
  } charge_t;

  // Highest set bit of a class vector
  function automatic logic [CIDX_W-1:0] highest_class(input logic [NC-1:0] vec);
    logic [CIDX_W-1:0] index;
    index = '0;
    for (int unsigned c = 0; c < NC; c++) begin
      if (vec[c]) index = CIDX_W'(c);
    end
    return index;
  endfunction

  // CLASS STATE
  logic    [    NC-1:0][   TAG_W-1:0] class_tag;
  logic    [ TAG_W-1:0]               class_vtime;
  logic    [    NC-1:0][WEIGHT_W-1:0] class_residue;
  logic    [CIDX_W-1:0]               class_rr_ptr;
  charge_t [       1:0][      NC-1:0] class_charge;  // per bank

  // CLASS KEYS
  // The key is the finish tag of the class's next charge relative to virtual time,
  // with the start tag held within one charge of virtual time, as for the functions.
  logic    [    NC-1:0][   TAG_W-1:0] class_lead;
  logic    [    NC-1:0]               class_behind;
  logic    [    NC-1:0]               class_far;  // more than a quarter of the range behind
  logic    [    NC-1:0][  WEIGHT_W:0] class_sum;  // residue and remainder of the next charge
  logic    [    NC-1:0]               class_extra;  // the next charge adds a unit
  logic    [    NC-1:0][   TAG_W-1:0] class_finish;  // held finish tag less virtual time
  logic    [    NC-1:0][   TAG_W-1:0] class_charged;  // held finish tag
  logic    [    NC-1:0]               class_high;  // start tag held ahead
  logic    [    NC-1:0][   TAG_W-1:0] class_key_q;

  always_comb begin
    for (int unsigned c = 0; c < NC; c++) begin
      logic [WEIGHT_W-1:0] divisor;
      logic [WEIGHT_W-1:0] left;
      divisor         = class_charge[bank[c]][c].divisor;
      left            = (class_residue[c] < divisor) ? class_residue[c] : '0;
      class_sum[c]    = {1'b0, left} + {1'b0, class_charge[bank[c]][c].rem};
      class_extra[c]  = (class_sum[c] >= {1'b0, divisor});
      class_behind[c] = class_lead[c][TAG_W-1];
      class_far[c]    = class_lead[c][TAG_W-1] && !class_lead[c][TAG_W-2];
    end
  end

  for (genvar c = 0; c < NC; c++) begin : g_bound
    hum_tx_start_bound #(
        .TAG_W(TAG_W),
        .QUO_W(QUO_W)
    ) u_bound (
        .tag    (class_tag[c]),
        .vtime  (class_vtime),
        .quo    (class_charge[bank[c]][c].quo),
        .extra  (class_extra[c]),
        .lead   (class_lead[c]),
        .finish (class_finish[c]),
        .charged(class_charged[c]),
        .high   (class_high[c])
    );
  end

  always_ff @(posedge clk) begin
    for (int unsigned c = 0; c < NC; c++) class_key_q[c] <= KEY_BASE + class_finish[c];
  end

  // PICK
  // A weighted class is charged at its pick, up to two picks ahead of the function
  // search. A class at virtual time is not the minimum under finish keys, so the
  // keys of every pair of weighted classes are compared in one cycle. The keys are
  // registered, so a pick waits a cycle after a charge unless the class is the
  // only weighted one.
  //
  // A class that wins while a pick of it is still queued or open is not picked
  // until that pick has been written, and no other weighted class meanwhile. Its
  // charges otherwise run ahead of its grants, which wait for each other's dones,
  // while later picks of other classes are granted first, and that took two
  // classes past their fairness bound.
  logic                            pick_room;
  logic [       1:0]               pick_count;
  logic                            push;
  logic [CIDX_W-1:0]               push_class;
  logic                            cool;  // class keys do not yet follow the last charge
  logic                            pick_go;
  logic [    NC-1:0]               strict_avail;
  logic [    NC-1:0]               weighted_avail;
  logic                            weighted_single;
  logic [    NC-1:0]               win;  // smallest key, ties to the first at the pointer
  logic [    NC-1:0]               class_stale;
  logic [    NC-1:0][   TAG_W-1:0] class_vtime_next;  // virtual time after the class's pick
  logic [    NC-1:0][   TAG_W-1:0] class_tag_next;
  logic [    NC-1:0][WEIGHT_W-1:0] class_residue_next;
  logic                            found;
  logic                            take;  // a weighted class is picked and charged now
  logic [CIDX_W-1:0]               index;

  assign pick_go = go && pick_room;
  assign strict_avail = class_elig & class_strict;
  assign weighted_avail = class_elig & ~class_strict & ~pause_rx;
  assign weighted_single = ((weighted_avail & (weighted_avail - 1'b1)) == '0);

  always_comb begin
    for (int unsigned c = 0; c < NC; c++) begin
      logic [CIDX_W-1:0] place_c;
      place_c = CIDX_W'(c) - class_rr_ptr;
      win[c]  = weighted_avail[c];
      for (int unsigned d = 0; d < NC; d++) begin
        logic [CIDX_W-1:0] place_d;
        place_d = CIDX_W'(d) - class_rr_ptr;
        if ((d != c) && weighted_avail[d]) begin
          win[c] = win[c] && ((class_key_q[c] < class_key_q[d])
              || ((class_key_q[c] == class_key_q[d]) && (place_c < place_d)));
        end
      end
    end
  end

  always_comb begin
    index = '0;
    for (int unsigned c = 0; c < NC; c++) begin
      if (win[c]) index = CIDX_W'(c);
    end
  end

  // CHARGE
  // Every class's charged tag is formed beside the pick, which only selects it.
  always_comb begin
    for (int unsigned c = 0; c < NC; c++) begin
      logic [WEIGHT_W-1:0] divisor;
      logic [   QUO_W-1:0] quo;
      divisor = class_charge[bank[c]][c].divisor;
      quo = class_charge[bank[c]][c].quo;
      class_stale[c] = (divisor != ((class_weight[c] == '0) ? WEIGHT_W'(1) : class_weight[c]));
      if (class_high[c]) class_vtime_next[c] = class_vtime + TAG_W'(quo) + TAG_W'(1);
      else if (class_behind[c]) class_vtime_next[c] = class_vtime;
      else class_vtime_next[c] = class_tag[c];
      class_tag_next[c] = class_charged[c];
      class_residue_next[c] = class_extra[c] ? WEIGHT_W'(class_sum[c] - {1'b0, divisor})
                                             : WEIGHT_W'(class_sum[c]);
    end
  end

  logic [NC-1:0] queued;  // a pick of the class waits in the FIFO

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) queued <= '0;
    else begin
      for (int unsigned c = 0; c < NC; c++) begin
        if (push && (push_class == CIDX_W'(c))) queued[c] <= 1'b1;
        else if (pick_used && (pick_class == CIDX_W'(c))) queued[c] <= 1'b0;
      end
    end
  end

  assign found  = pick_go && !(|strict_avail) && (|(win & ~queued & ~class_open))
      && (!cool || weighted_single);
  assign take = found && !class_stale[index];
  assign repair = found && class_stale[index];

  assign push = (pick_go && (|strict_avail)) || take;
  assign push_class = (pick_go && (|strict_avail)) ? highest_class(strict_avail) : index;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) cool <= 1'b0;
    else cool <= push;
  end

  hum_fifo #(
      .DEPTH(2),
      .WIDTH(CIDX_W)
  ) u_picks (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (push),
      .in_ready (pick_room),
      .in_data  (push_class),
      .out_valid(pick_ready),
      .out_ready(pick_used),
      .out_data (pick_class),
      .count    (pick_count)
  );

  // TAGS AND VIRTUAL TIME
  // A tag behind virtual time is raised to it while its class is not
  // backlogged, and any tag more than a quarter of the range behind.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      class_tag     <= '0;
      class_vtime   <= '0;
      class_residue <= '0;
      class_rr_ptr  <= '0;
    end else begin
      for (int unsigned c = 0; c < NC; c++) begin
        if (take && win[c]) begin
          class_tag[c]     <= class_tag_next[c];
          class_residue[c] <= class_residue_next[c];
        end else if (class_far[c] || (class_behind[c] && !class_elig[c])) begin
          class_tag[c] <= class_vtime;
        end
      end
      if (take) begin
        class_vtime  <= class_vtime_next[index];
        class_rr_ptr <= (index == LAST_CLASS) ? '0 : index + 1'b1;
      end
    end
  end

  // CHARGE TABLE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      class_charge <= '0;
    end else if (upd_valid) begin
      class_charge[upd_bank][upd_class] <= '{quo: upd_quo, rem: upd_rem, divisor: upd_divisor};
    end
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  a_strict_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      (pick_go && (|strict_avail)) |-> push && class_strict[push_class]);

  a_pick_room :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> pick_room);

  a_pick_count :
  assert property (@(posedge clk) disable iff (!rst_n) pick_ready == (pick_count != '0));

  a_pick_weighted_live :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> !pause_rx[index]);

  a_class_range :
  assert property (@(posedge clk) disable iff (!rst_n) upd_valid |-> (32'(upd_class) < NC));

  a_residue_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      take |-> (class_residue_next[index] < class_charge[bank[index]][index].divisor));

  a_one_winner :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(win));

  a_winner_found :
  assert property (@(posedge clk) disable iff (!rst_n) (|weighted_avail) |-> (|win));
`endif

endmodule
