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
    input logic                        bank,          // active bank of the charges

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
    output logic [CIDX_W-1:0] pick_class,
    output logic              repair       // a class charge did not match its weight
);

  localparam int unsigned TAG_W = CFG.tag_w;
  localparam sel_cfg_t SEL_CLASS = sel_cfg_tx_class(CFG);
  localparam logic [TAG_W-1:0] KEY_BASE = TAG_W'(1) << (TAG_W - 2);  // key of a tag at virtual time
  localparam logic [CIDX_W-1:0] LAST_CLASS = CIDX_W'(NC - 1);

  typedef struct packed {
    logic [QUO_W-1:0]    quo;
    logic [WEIGHT_W-1:0] rem;
    logic [WEIGHT_W-1:0] divisor;
  } charge_t;

  typedef enum logic {
    CLASS_IDLE,
    CLASS_SEARCH
  } class_state_e;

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
  logic    [    NC-1:0][   TAG_W-1:0] class_lead;
  logic    [    NC-1:0]               class_behind;
  logic    [    NC-1:0]               class_far;  // more than a quarter of the range behind
  logic    [    NC-1:0][   TAG_W-1:0] class_key_q;
  logic    [    NC-1:0]               class_behind_q;

  always_comb begin
    for (int unsigned c = 0; c < NC; c++) begin
      class_lead[c]   = class_tag[c] - class_vtime;
      class_behind[c] = class_lead[c][TAG_W-1];
      class_far[c]    = class_lead[c][TAG_W-1] && !class_lead[c][TAG_W-2];
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned c = 0; c < NC; c++) begin
      class_key_q[c]    <= class_far[c] ? '0 : class_lead[c] + KEY_BASE;
      class_behind_q[c] <= class_behind[c];
    end
  end

  // PICK
  // Classes are picked up to two decisions ahead of the function search, and a
  // weighted class is charged at its pick, so class searches run while function
  // searches do. A pick whose function search finds no queue keeps its charge,
  // which only a class that stopped being backlogged can meet.
  class_state_e              state;
  logic                      pick_room;
  logic         [       1:0] pick_count;
  logic                      push;
  logic         [CIDX_W-1:0] push_class;
  logic                      cool;  // class keys do not yet follow the last charge
  logic         [    NC-1:0] class_zero;
  logic                      pick_go;
  logic         [    NC-1:0] strict_avail;
  logic         [    NC-1:0] weighted_avail;
  logic                      weighted_single;
  logic         [    NC-1:0] fast_vec;
  logic                      fast_found;
  logic         [CIDX_W-1:0] fast_index;
  logic                      launch;
  logic                      sel_valid;
  logic                      sel_found;
  logic         [CIDX_W-1:0] sel_index;
  logic                      found;
  logic                      stale;
  logic                      take;  // a weighted class is picked and charged now
  logic         [CIDX_W-1:0] index;

  assign pick_go = go && pick_room && (state == CLASS_IDLE);
  assign strict_avail = class_elig & class_strict;
  assign weighted_avail = class_elig & ~class_strict;
  assign weighted_single = ((weighted_avail & (weighted_avail - 1'b1)) == '0);

  // A class at virtual time is the minimum only while no candidate is behind it.
  // The test at virtual time is taken from the live tags, so that a class can be
  // taken at virtual time in the cycle after a charge. The behind flags may lag
  // a cycle, because a charge never moves a candidate behind virtual time.
  always_comb begin
    for (int unsigned c = 0; c < NC; c++) class_zero[c] = (class_tag[c] == class_vtime);
    if (weighted_single) fast_vec = weighted_avail;
    else if ((weighted_avail & class_behind_q) != '0) fast_vec = '0;
    else fast_vec = weighted_avail & class_zero;
  end

  assign launch = pick_go && !cool && !(|strict_avail) && (|weighted_avail) && !fast_found;

  // A lone weighted class, or one at virtual time, is taken without a search.
  hum_ffs #(
      .N(NC)
  ) u_fast (
      .vec  (fast_vec),
      .ptr  (class_rr_ptr),
      .found(fast_found),
      .index(fast_index)
  );

  hum_wfq_selector #(
      .SEL(SEL_CLASS)
  ) u_sel (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (launch),
      .in_cand  (weighted_avail),
      .in_key   (class_key_q),
      .in_ptr   (class_rr_ptr),
      .out_valid(sel_valid),
      .out_found(sel_found),
      .out_index(sel_index)
  );

  // CHARGE
  charge_t                charge;
  logic    [   TAG_W-1:0] start;
  logic    [WEIGHT_W-1:0] residue;
  logic    [  WEIGHT_W:0] sum;
  logic                   carry;
  logic    [WEIGHT_W-1:0] weight;

  assign found = (pick_go && !(|strict_avail) && fast_found)
      || ((state == CLASS_SEARCH) && sel_valid && sel_found && class_elig[sel_index]
          && !pause_rx[sel_index] && !class_strict[sel_index]);
  assign index = (state == CLASS_SEARCH) ? sel_index : fast_index;
  assign charge = class_charge[bank][index];
  assign weight = (class_weight[index] == '0) ? WEIGHT_W'(1) : class_weight[index];
  assign stale = (charge.divisor != weight);
  assign take = found && !stale;
  assign repair = found && stale;
  assign start = class_far[index] ? class_vtime : class_tag[index];
  assign residue = (class_residue[index] < charge.divisor) ? class_residue[index] : '0;
  assign sum = {1'b0, residue} + {1'b0, charge.rem};
  assign carry = (sum >= {1'b0, charge.divisor});

  assign push = (pick_go && (|strict_avail)) || take;
  assign push_class = (pick_go && (|strict_avail)) ? highest_class(strict_avail) : index;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= CLASS_IDLE;
      cool  <= 1'b0;
    end else begin
      cool <= push;
      case (state)
        CLASS_IDLE: begin
          if (launch) state <= CLASS_SEARCH;
        end

        CLASS_SEARCH: begin
          if (sel_valid) state <= CLASS_IDLE;
        end

        default: state <= CLASS_IDLE;
      endcase
    end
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
        if (take && (index == CIDX_W'(c))) begin
          class_tag[c] <= start + TAG_W'(charge.quo) + TAG_W'(carry);
          class_residue[c] <= carry ? WEIGHT_W'(sum - {1'b0, charge.divisor}) : WEIGHT_W'(sum);
        end else if (class_far[c] || (class_behind[c] && !class_elig[c])) begin
          class_tag[c] <= class_vtime;
        end
      end
      if (take) begin
        class_vtime  <= class_behind[index] ? class_vtime : start;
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
      take |-> ((carry ? WEIGHT_W'(sum - {1'b0, charge.divisor}) : WEIGHT_W'(sum)) < charge.divisor));
`endif

endmodule
