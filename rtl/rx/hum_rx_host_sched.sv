// Receive scheduler of one host link: WFQ among its functions, classes inside each.
module hum_rx_host_sched
  import hum_pkg::*;
#(
    parameter hum_cfg_t CFG = HUM_CFG_LARGE,
    parameter type grant_t = hum_pkg::qm_grant_t,
    parameter type done_t = hum_pkg::qm_grant_done_t,
    localparam int unsigned NF = CFG.funcs_per_host,
    localparam int unsigned NC = CFG.classes,
    localparam int unsigned RET_W = 8  // descriptor and PCIe credit returns
) (
    input logic clk,
    input logic rst_n,

    input logic [HOST_W-1:0] host_id,

    // Configuration. Only the function and class fields are read here.
    /* verilator lint_off UNUSEDSIGNAL */
    input  rx_cfg_t cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic    cfg_commit,
    input  logic    commit_req,
    output logic    commit_ack,

    // Queue state
    input logic [NF*NC-1:0] q_nonempty,  // local * classes + class
    input logic [   NF-1:0] flr,

    // Descriptor returns for any function
    input logic              desc_valid,
    input logic [FUNC_W-1:0] desc_func,
    input logic [ RET_W-1:0] desc_count,

    input logic             pcie_ret_valid,
    input logic [RET_W-1:0] pcie_ret_cells,

    // Grants
    output logic   grant_valid,
    input  logic   grant_ready,
    output grant_t grant,

    input logic  done_valid,
    input done_t done,

    // PCIe credit for the grant engine
    output logic [ PCIE_W-1:0] pcie_credit,
    input  logic               pcie_take_valid,
    input  logic [NCELL_W-1:0] pcie_take_cells,

    output logic desc_overflow,
    output logic pcie_overflow
);

  localparam int unsigned LIDX_W = $clog2(NF);
  localparam int unsigned CIDX_W = (NC > 1) ? $clog2(NC) : 1;
  localparam sel_cfg_t SEL = sel_cfg_rx(CFG);
  localparam int unsigned SEL_LAT = hum_wfq_pkg::sel_latency(SEL);
  localparam int unsigned TAG_W = CFG.tag_w;
  localparam int unsigned QUO_W = $clog2(QUANTUM_BYTES) + CFG.tag_frac + 1;
  localparam int unsigned CLASS_UNIT_SHIFT = $clog2(QUANTUM_BYTES);  // class weight unit
  localparam int unsigned DEF_W = WEIGHT_W + CLASS_UNIT_SHIFT + 2;  // class deficit, signed
  localparam int unsigned TURN_DEPTH = 2;
  localparam int unsigned GRANT_DEPTH = 8;  // grants the queue manager holds per output
  localparam int unsigned SETTLE = 2;  // cycles for q_nonempty to follow a done
  localparam int unsigned SETTLE_W = $clog2(SETTLE + 1);

  localparam logic [LIDX_W-1:0] LAST_LOCAL = LIDX_W'(NF - 1);
  localparam logic signed [CREDIT_W-1:0] CREDIT_MAX = {1'b0, {(CREDIT_W - 1) {1'b1}}};
  localparam logic signed [CREDIT_W-1:0] CREDIT_MIN = {1'b1, {(CREDIT_W - 1) {1'b0}}};
  localparam logic signed [CREDIT_W+1:0] QUANTUM_WIDE = (CREDIT_W + 2)'(QUANTUM_BYTES);
  localparam logic [DESC_W-1:0] DESC_MAX = '1;
  localparam logic [PCIE_W-1:0] PCIE_MAX = '1;

  typedef logic signed [CREDIT_W-1:0] credit_t;
  typedef logic signed [DEF_W-1:0] deficit_t;

  typedef enum logic {
    TURN_IDLE,
    TURN_PICK
  } turn_state_e;

  // Saturate a wide signed sum into a byte credit
  function automatic credit_t credit_clamp(input logic signed [CREDIT_W+1:0] value);
    if (value > (CREDIT_W + 2)'(CREDIT_MAX)) return CREDIT_MAX;
    if (value < (CREDIT_W + 2)'(CREDIT_MIN)) return CREDIT_MIN;
    return CREDIT_W'(value);
  endfunction

  // FUNCTION VIEW OF THE CONFIGURATION
  logic [FUNC_W-1:0]               host_base;
  logic [    NF-1:0]               func_enable;
  logic [    NF-1:0][WEIGHT_W-1:0] func_weight;
  logic [    NC-1:0]               class_strict;
  logic [    NC-1:0][   DEF_W-1:0] class_quantum;

  assign host_base = FUNC_W'(host_id) * FUNC_W'(NF);

  // A mux over hosts rather than an index by host_base, so each bit selects from
  // a handful of table entries.
  always_comb begin
    for (int unsigned l = 0; l < NF; l++) begin
      func_enable[l] = cfg.func_enable[l];
      func_weight[l] = cfg.func_weight[l];
      for (int unsigned h = 1; h < CFG.hosts; h++) begin
        if (32'(host_id) == h) begin
          func_enable[l] = cfg.func_enable[h*NF+l];
          func_weight[l] = cfg.func_weight[h*NF+l];
        end
      end
    end
  end

  always_comb begin
    for (int unsigned c = 0; c < NC; c++) begin
      class_strict[c] = cfg.class_strict[c];
      class_quantum[c] = DEF_W'((cfg.class_weight[c] == '0) ? WEIGHT_W'(1) : cfg.class_weight[c])
          << CLASS_UNIT_SHIFT;
    end
  end

  // PER-FUNCTION STATE
  logic     [   NF-1:0][   TAG_W-1:0] tag;
  logic     [   NF-1:0][   QUO_W-1:0] quo;
  logic     [   NF-1:0][WEIGHT_W-1:0] rem;
  logic     [   NF-1:0][WEIGHT_W-1:0] divisor;  // weight behind quo and rem
  logic     [   NF-1:0][WEIGHT_W-1:0] residue;
  credit_t  [   NF-1:0]               credit;
  logic     [   NF-1:0][  DESC_W-1:0] desc_cnt;
  deficit_t [   NF-1:0][      NC-1:0] deficit;
  logic     [   NF-1:0][  CIDX_W-1:0] dwrr_ptr;
  logic     [TAG_W-1:0]               vtime;

  // ELIGIBILITY AND KEYS
  logic     [   NF-1:0]               backlog;
  logic     [   NF-1:0]               eligible;
  logic     [   NF-1:0][   TAG_W-1:0] lead;  // tag minus virtual time, modulo 2^W
  logic     [   NF-1:0]               behind;
  logic     [   NF-1:0][   TAG_W-1:0] key_q;
  logic     [   NF-1:0]               key_zero_q;  // at or behind virtual time
  logic     [   NF-1:0]               cand_q;

  always_comb begin
    for (int unsigned l = 0; l < NF; l++) begin
      backlog[l]  = |q_nonempty[l*NC+:NC];
      eligible[l] = backlog[l] && (desc_cnt[l] != '0) && !flr[l] && func_enable[l];
      lead[l]     = tag[l] - vtime;
      behind[l]   = lead[l][TAG_W-1];
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned l = 0; l < NF; l++) begin
      key_q[l]      <= behind[l] ? '0 : lead[l];
      key_zero_q[l] <= behind[l] || (lead[l] == '0);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) cand_q <= '0;
    else cand_q <= eligible;
  end

  // SEARCH
  // One search is in flight at a time. The winner's tag lands in the cycle after
  // the result and the keys one cycle later, so the next search waits for both.
  // When some candidate's key is zero, that is the minimum, and the search would
  // return the first such candidate from the pointer. That candidate is then
  // taken at once without a search. Such a decision leaves virtual time where it
  // was, so in the next cycle the keys are still right for every function but
  // the winner, which is masked. Decisions can then come every cycle while
  // functions sit at virtual time.
  logic              search_busy;
  logic              search_cool;
  logic              search_free;
  logic              launch;
  logic [LIDX_W-1:0] rr_ptr;
  logic              sel_valid;
  logic              sel_found;
  logic [LIDX_W-1:0] sel_index;
  logic              turn_push;
  logic              turn_push_ready;
  logic [       1:0] turn_count;
  logic              zero_found;
  logic [LIDX_W-1:0] zero_index;
  logic              fast_pick;
  logic              fast_q;  // the last cycle's decision was taken without a search
  logic [    NF-1:0] fast_mask;
  logic [LIDX_W-1:0] dec_index;
  logic [LIDX_W-1:0] dec_index_q;

  assign search_free = !search_busy && !search_cool && !commit_req && (turn_count < 2'(TURN_DEPTH));

  always_comb begin
    fast_mask = '1;
    if (fast_q) fast_mask[dec_index_q] = 1'b0;
  end

  hum_ffs #(
      .N(NF)
  ) u_zero_ffs (
      .vec  (cand_q & key_zero_q & fast_mask),
      .ptr  (rr_ptr),
      .found(zero_found),
      .index(zero_index)
  );

  assign fast_pick = search_free && zero_found;
  assign launch = search_free && !fast_q && !zero_found && (|cand_q);

  hum_wfq_selector #(
      .SEL(SEL)
  ) u_selector (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (launch),
      .in_cand  (cand_q),
      .in_key   (key_q),
      .in_ptr   (rr_ptr),
      .out_valid(sel_valid),
      .out_found(sel_found),
      .out_index(sel_index)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      search_busy <= 1'b0;
      search_cool <= 1'b0;
      fast_q      <= 1'b0;
      commit_ack  <= 1'b0;
    end else begin
      if (launch) search_busy <= 1'b1;
      else if (sel_valid) search_busy <= 1'b0;
      search_cool <= sel_valid;
      fast_q      <= fast_pick && turn_push;
      commit_ack  <= commit_req && !search_busy && !search_cool;
    end
  end

  // DECISION
  // A winner that lost its eligibility during the search is dropped uncharged.
  // So is a winner whose charge was divided from a weight other than its active
  // one, because a weight commit restarts the divider sweep and the new charge
  // can take a whole sweep to arrive. The search repeats until it has.
  logic [      NF-1:0] charge_stale;
  logic [   TAG_W-1:0] win_tag;
  logic [WEIGHT_W-1:0] win_divisor;
  logic [  WEIGHT_W:0] residue_sum;
  logic                residue_carry;
  logic [WEIGHT_W-1:0] residue_next;
  logic [   TAG_W-1:0] tag_next;

  always_comb begin
    for (int unsigned l = 0; l < NF; l++) begin
      charge_stale[l] = (divisor[l] != ((func_weight[l] == '0) ? WEIGHT_W'(1) : func_weight[l]));
    end
  end

  assign dec_index = fast_pick ? zero_index : sel_index;

  always_ff @(posedge clk) begin
    if (turn_push) dec_index_q <= dec_index;
  end
  assign turn_push = (fast_pick ? eligible[zero_index] : (sel_valid && sel_found
      && eligible[sel_index])) && !charge_stale[dec_index];
  assign win_tag = tag[dec_index];
  assign win_divisor = divisor[dec_index];
  assign residue_sum = {1'b0, residue[dec_index]} + {1'b0, rem[dec_index]};
  assign residue_carry = (residue_sum >= {1'b0, win_divisor});
  assign residue_next = residue_carry ? WEIGHT_W'(residue_sum - {1'b0, win_divisor})
                                      : WEIGHT_W'(residue_sum);
  assign tag_next = win_tag + TAG_W'(quo[dec_index]) + TAG_W'(residue_carry);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vtime  <= '0;
      rr_ptr <= '0;
    end else if (turn_push) begin
      vtime  <= win_tag;
      rr_ptr <= (dec_index == LAST_LOCAL) ? '0 : dec_index + 1'b1;
    end
  end

  // Tags behind virtual time are raised to it, so they never wrap. FLR holds a
  // function's tag at virtual time.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag <= '0;
    end else begin
      for (int unsigned l = 0; l < NF; l++) begin
        if (turn_push && (dec_index == LIDX_W'(l))) tag[l] <= tag_next;
        else if (flr[l] || behind[l]) tag[l] <= vtime;
      end
    end
  end

  // CHARGE TABLE
  logic                div_valid;
  logic [  LIDX_W-1:0] div_local;
  logic [   QUO_W-1:0] div_quo;
  logic [WEIGHT_W-1:0] div_rem;
  logic [WEIGHT_W-1:0] div_weight;

  // The divider also runs once after reset.
  hum_rx_sched_div #(
      .CFG(CFG)
  ) u_div (
      .clk       (clk),
      .rst_n     (rst_n),
      .start     (cfg_commit),
      .weight    (func_weight),
      .upd_valid (div_valid),
      .upd_local (div_local),
      .upd_quo   (div_quo),
      .upd_rem   (div_rem),
      .upd_weight(div_weight)
  );

  // Until the divider has run, every function is charged as weight one.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quo     <= {NF{QUO_W'(QUANTUM_BYTES) << CFG.tag_frac}};
      rem     <= '0;
      divisor <= {NF{WEIGHT_W'(1)}};
      residue <= '0;
    end else begin
      for (int unsigned l = 0; l < NF; l++) begin
        if (div_valid && (div_local == LIDX_W'(l))) begin
          quo[l]     <= div_quo;
          rem[l]     <= div_rem;
          divisor[l] <= div_weight;
          residue[l] <= '0;
        end else if (turn_push && (dec_index == LIDX_W'(l))) begin
          residue[l] <= residue_next;
        end
      end
    end
  end

  // TURN QUEUE
  logic              turn_pop;
  logic              turn_avail;
  logic [LIDX_W-1:0] turn_head;

  hum_fifo #(
      .DEPTH(TURN_DEPTH),
      .WIDTH(LIDX_W)
  ) u_turns (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (turn_push),
      .in_ready (turn_push_ready),
      .in_data  (dec_index),
      .out_valid(turn_avail),
      .out_ready(turn_pop),
      .out_data (turn_head),
      .count    (turn_count)
  );

  // TURN ENGINE
  // Class grants of a turn are issued back to back. A grant issued while an
  // earlier grant of the turn is outstanding continues the turn, so the queue
  // manager hands it the credit and descriptors the previous grant left. Each
  // class backlogged at a pick is granted once until the turn's grants are all
  // done. A turn with nothing left to grant is closed at once while its last
  // grants run, and the next turn starts.
  typedef struct packed {
    logic [LIDX_W-1:0] func;
    logic [CIDX_W-1:0] tclass;
    logic weighted;
    deficit_t added;  // deficit given at the pick, taken back if the grant finds no credit
    logic last;  // last grant of a closed turn
  } issued_t;

  turn_state_e                   turn_state;
  logic        [     LIDX_W-1:0] turn_func;
  logic        [         NC-1:0] issued;  // classes granted in this round of the turn
  logic                          turn_dead;  // a done of the turn spent its credit
  logic        [   SETTLE_W-1:0] settle;
  grant_t                        grant_q;
  logic                          grant_valid_q;
  issued_t                       grant_info_q;

  // Grants accepted and not yet done, oldest first
  issued_t     [GRANT_DEPTH-1:0] pend;
  logic        [GRANT_DEPTH-1:0] pend_valid;
  issued_t                       done_info;

  // Turn closed early: its youngest grant in flight is marked as its last
  logic                          mark_reg;
  logic        [GRANT_DEPTH-1:0] mark_pend;

  logic        [         NC-1:0] func_ne;
  logic        [         NC-1:0] cand_ne;
  logic        [         NC-1:0] strict_ne;
  logic        [         NC-1:0] weighted_ne;
  logic        [     CIDX_W-1:0] strict_class;
  logic                          weighted_found;
  logic        [     CIDX_W-1:0] weighted_class;
  credit_t                       turn_credit;
  logic        [     DESC_W-1:0] turn_desc;
  logic                          turn_can_send;
  logic                          turn_out;  // a grant of the turn is in flight
  logic                          turn_exact;  // credit and counts of the turn are final
  logic                          turn_settled;
  logic                          issue_free;
  deficit_t                      pick_deficit;
  deficit_t                      visit_deficit;
  logic                          pick_active;
  logic                          pick_end;
  logic                          pick_revive;
  logic                          pick_round;
  logic                          pick_close;
  logic                          pick_last;  // the grant issued now is the round's last
  logic                          turn_close;
  logic                          turn_end;
  logic                          pick_strict;
  logic                          pick_weighted;
  logic                          pick_issue;
  logic        [     CIDX_W-1:0] pick_class;
  logic        [     CIDX_W-1:0] pick_next_class;
  logic                          head_busy;

  logic                          done_turn;
  logic signed [   CREDIT_W+1:0] done_spend;
  credit_t                       done_credit_left;

  assign done_info = pend[0];
  assign func_ne = q_nonempty[turn_func*NC+:NC];
  assign cand_ne = func_ne & ~issued;
  assign strict_ne = cand_ne & class_strict;
  assign weighted_ne = cand_ne & ~class_strict;
  assign turn_credit = credit[turn_func];
  assign turn_desc = desc_cnt[turn_func];
  assign turn_can_send = (|func_ne) && (turn_desc != '0) && !flr[turn_func]
      && func_enable[turn_func];

  always_comb begin
    turn_out = grant_valid_q && (grant_info_q.func == turn_func);
    for (int unsigned k = 0; k < GRANT_DEPTH; k++) begin
      if (pend_valid[k] && (pend[k].func == turn_func)) turn_out = 1'b1;
    end
  end

  assign turn_exact   = !turn_out;
  assign turn_settled = (settle == '0);
  assign issue_free   = !grant_valid_q || grant_ready;

  // Strict classes go highest first.
  always_comb begin
    strict_class = '0;
    for (int unsigned c = 0; c < NC; c++) begin
      if (strict_ne[c]) strict_class = CIDX_W'(c);
    end
  end

  hum_ffs #(
      .N(NC)
  ) u_class_rr (
      .vec  (weighted_ne),
      .ptr  (dwrr_ptr[turn_func]),
      .found(weighted_found),
      .index(weighted_class)
  );

  // A weighted class is given its quantum when it is visited with no deficit
  // left. If that is still not enough to cover an earlier overshoot, the pick
  // moves on to the next class in the following cycle. A class that is the only
  // one backlogged is served at once and its debt forgiven, because no other
  // class can be owed anything then.
  // Classes already granted in the round still count as backlogged here.
  logic          weighted_alone;
  logic [NC-1:0] weighted_all;

  assign weighted_all = func_ne & ~class_strict;
  assign weighted_alone = (weighted_all != '0) && ((weighted_all & (weighted_all - 1'b1)) == '0);
  assign pick_deficit = deficit[turn_func][weighted_class];
  assign visit_deficit  = (pick_deficit > 0) ? pick_deficit
                        : (weighted_alone && (pick_deficit + class_quantum[weighted_class] <= 0))
                        ? class_quantum[weighted_class]
                        : pick_deficit + class_quantum[weighted_class];
  assign pick_next_class = (weighted_class == CIDX_W'(NC - 1)) ? '0 : weighted_class + 1'b1;

  // PICK DECISIONS
  // The end test needs the final credit, and the nonempty flags two cycles after
  // the last done of the function.
  assign pick_active = (turn_state == TURN_PICK);
  assign pick_end = pick_active && turn_exact
      && ((turn_credit <= 0) || (turn_settled && !turn_can_send));
  assign pick_revive = pick_active && !pick_end && turn_exact && turn_settled && turn_dead;
  assign pick_round = pick_active && !pick_end && !turn_dead && turn_exact && turn_settled
      && !(|strict_ne) && !weighted_found && (issued != '0);
  // A turn whose credit ran out closes without waiting for the grants queued
  // behind, which end empty.
  assign pick_close = pick_active && !turn_exact
      && (turn_dead ? (turn_credit <= 0) : (!(|strict_ne) && !weighted_found));
  assign pick_strict = pick_active && !pick_end && !turn_dead && issue_free && (|strict_ne);
  assign pick_weighted = pick_active && !pick_end && !turn_dead && issue_free
      && !(|strict_ne) && weighted_found && (turn_exact || (visit_deficit > 0));
  assign pick_issue = pick_strict || (pick_weighted && (visit_deficit > 0));
  assign pick_class = pick_strict ? strict_class : weighted_class;
  assign pick_last = pick_issue && ((cand_ne & ~(NC'(1) << pick_class)) == '0);

  // A turn closes with its last grants in flight, and the next turn of another
  // function can start in the same cycle.
  assign turn_close = pick_close || pick_last;
  assign turn_end = pick_end || turn_close;

  // A turn waits behind any grant or closing turn of the same function.
  always_comb begin
    head_busy = 1'b0;
    for (int unsigned k = 0; k < GRANT_DEPTH; k++) begin
      if (pend_valid[k] && (pend[k].func == turn_head)) head_busy = 1'b1;
    end
    if (grant_valid_q && (grant_info_q.func == turn_head)) head_busy = 1'b1;
  end

  assign turn_pop = turn_avail && !head_busy
      && ((turn_state == TURN_IDLE) || (turn_end && (turn_head != turn_func)));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      turn_state <= TURN_IDLE;
      turn_func  <= '0;
      issued     <= '0;
      turn_dead  <= 1'b0;
      settle     <= '0;
    end else begin
      if (done_turn) settle <= SETTLE_W'(SETTLE);
      else if (settle != '0) settle <= settle - 1'b1;

      if (done_turn && ((done.reason == GRANT_ABORT) || (done.reason == GRANT_DESC)
                        || (done_credit_left <= 0))) begin
        turn_dead <= 1'b1;
      end

      case (turn_state)
        TURN_IDLE: begin
          if (turn_pop) begin
            turn_func  <= turn_head;
            issued     <= '0;
            turn_dead  <= 1'b0;
            settle     <= '0;
            turn_state <= TURN_PICK;
          end
        end

        TURN_PICK: begin
          if (turn_pop) begin
            turn_func <= turn_head;
            issued    <= '0;
            turn_dead <= 1'b0;
            settle    <= '0;
          end else if (turn_end) begin
            turn_state <= TURN_IDLE;
          end else if (pick_revive || pick_round) begin
            issued    <= '0;
            turn_dead <= 1'b0;
          end else if (pick_issue) begin
            issued[pick_class] <= 1'b1;
          end
        end

        default: turn_state <= TURN_IDLE;
      endcase
    end
  end

  // GRANT
  // The payload is fixed at the pick, so it holds while the grant waits. A grant
  // issued with none of the turn in flight carries the final credit and count.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grant_valid_q <= 1'b0;
    end else if (pick_issue) begin
      grant_valid_q <= 1'b1;
    end else if (grant_ready) begin
      grant_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (pick_issue) begin
      grant_q.qid <= queue_of(CFG, host_base + FUNC_W'(turn_func), CLASS_W'(pick_class));
      grant_q.credit <= turn_credit;
      grant_q.desc <= turn_desc;
      grant_q.cont <= !turn_exact;
      grant_info_q <= '{
          func: turn_func,
          tclass: pick_class,
          weighted: !pick_strict,
          added: pick_strict ? '0 : visit_deficit - pick_deficit,
          last: pick_last
      };
    end else if (mark_reg) begin
      grant_info_q.last <= 1'b1;
    end
  end

  assign grant_valid = grant_valid_q;
  assign grant       = grant_q;

  // GRANTS IN FLIGHT
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_valid <= '0;
    end else begin
      logic [GRANT_DEPTH-1:0] valid_next;
      valid_next = pend_valid;
      if (done_valid) begin
        for (int unsigned k = 0; k + 1 < GRANT_DEPTH; k++) valid_next[k] = pend_valid[k+1];
        valid_next[GRANT_DEPTH-1] = 1'b0;
      end
      if (grant_valid_q && grant_ready) begin
        for (int unsigned k = GRANT_DEPTH; k > 0; k--) begin
          if (!valid_next[k-1] && ((k == 1) || valid_next[k-2])) valid_next[k-1] = 1'b1;
        end
      end
      pend_valid <= valid_next;
    end
  end

  // A turn closed with no candidate left marks its youngest grant, which is in
  // the grant register or else the youngest entry in flight.
  always_comb begin
    mark_reg  = pick_close && grant_valid_q;
    mark_pend = '0;
    for (int unsigned k = 0; k < GRANT_DEPTH; k++) begin
      if (pick_close && !grant_valid_q && pend_valid[k]
          && ((k + 1 == GRANT_DEPTH) || !pend_valid[k+1])) begin
        mark_pend[k] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    logic [GRANT_DEPTH-1:0] valid_next;
    issued_t [GRANT_DEPTH-1:0] pend_next;
    issued_t [GRANT_DEPTH-1:0] pend_marked;
    issued_t push_info;
    pend_marked = pend;
    for (int unsigned k = 0; k < GRANT_DEPTH; k++) begin
      if (mark_pend[k]) pend_marked[k].last = 1'b1;
    end
    push_info = grant_info_q;
    if (mark_reg) push_info.last = 1'b1;
    valid_next = pend_valid;
    pend_next  = pend_marked;
    if (done_valid) begin
      for (int unsigned k = 0; k + 1 < GRANT_DEPTH; k++) begin
        valid_next[k] = pend_valid[k+1];
        pend_next[k]  = pend_marked[k+1];
      end
      valid_next[GRANT_DEPTH-1] = 1'b0;
    end
    if (grant_valid_q && grant_ready) begin
      for (int unsigned k = GRANT_DEPTH; k > 0; k--) begin
        if (!valid_next[k-1] && ((k == 1) || valid_next[k-2])) pend_next[k-1] = push_info;
      end
    end
    pend <= pend_next;
  end

  // BYTE CREDIT
  // The quantum at a turn's start, the spend at a done, and the clear of unused
  // credit when the function has nothing left to send. These never meet on one
  // function, because a turn starts only with no grant of its function in flight.
  logic    credit_done_we;
  credit_t credit_done;

  assign done_turn = done_valid && (done_info.func == turn_func) && (turn_state == TURN_PICK);
  assign done_spend = (CREDIT_W + 2)'(credit[done_info.func]) - (CREDIT_W + 2)'({1'b0, done.bytes});
  assign done_credit_left = credit_clamp(done_spend);
  assign credit_done_we = done_valid;
  // Credit is still positive after a closed turn's last done only if each of its
  // grants ran its queue empty, so that credit is cleared.
  assign credit_done = (((done.reason == GRANT_ABORT) || done_info.last) && (done_credit_left > 0))
      ? '0 : done_credit_left;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit <= '0;
    end else begin
      for (int unsigned l = 0; l < NF; l++) begin
        if (flr[l]) begin
          credit[l] <= '0;
        end else if (turn_pop && (turn_head == LIDX_W'(l))) begin
          credit[l] <= credit_clamp((CREDIT_W + 2)'(credit[l]) + QUANTUM_WIDE);
        end else if (credit_done_we && (done_info.func == LIDX_W'(l))) begin
          credit[l] <= credit_done;
        end else if (pick_end && (turn_func == LIDX_W'(l)) && (credit[l] > 0)) begin
          credit[l] <= '0;
        end
      end
    end
  end

  // CLASS DEFICITS
  // A class that ran empty restarts from zero. A pick ahead of the dones may give
  // a class its quantum before the turn is known to reach it, so a grant that ends
  // with no frame for lack of credit takes that quantum back. A class whose visit
  // would not be enough to grant is passed over only with no grant of the turn in
  // flight. Picks run ahead of the dones, so
  // the pointer is set again by each done that took frames: past the class when
  // it ran empty or spent its deficit, and on the class when the function's credit
  // ran out first. A done with no frame that did not find its queue empty leaves
  // the pointer alone, because its grant was issued after the turn's credit ran out.
  deficit_t done_deficit;
  deficit_t done_undo;
  logic     done_moves;

  assign done_deficit = deficit[done_info.func][done_info.tclass] - DEF_W'({1'b0, done.bytes});
  assign done_moves = (done.frames != '0) || (done.reason == GRANT_EMPTY);
  assign done_undo = deficit[done_info.func][done_info.tclass] - done_info.added;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned l = 0; l < NF; l++) deficit[l] <= '0;
      dwrr_ptr <= '0;
    end else begin
      for (int unsigned l = 0; l < NF; l++) begin
        if (flr[l]) begin
          deficit[l]  <= '0;
          dwrr_ptr[l] <= '0;
        end else begin
          if ((turn_func == LIDX_W'(l)) && pick_weighted) begin
            if ((weighted_class != dwrr_ptr[l]) && !issued[dwrr_ptr[l]])
              deficit[l][dwrr_ptr[l]] <= '0;
            deficit[l][weighted_class] <= visit_deficit;
            dwrr_ptr[l] <= (visit_deficit > 0) ? weighted_class : pick_next_class;
          end
          if (done_valid && done_info.weighted && (done_info.func == LIDX_W'(l))) begin
            if (done.reason == GRANT_EMPTY) deficit[l][done_info.tclass] <= '0;
            else if (!done_moves) deficit[l][done_info.tclass] <= done_undo;
            else deficit[l][done_info.tclass] <= done_deficit;
            if (done_moves) begin
              if ((done.reason == GRANT_EMPTY) || (done_deficit <= 0)) begin
                dwrr_ptr[l] <= (done_info.tclass == CIDX_W'(NC - 1)) ? '0 : done_info.tclass + 1'b1;
              end else begin
                dwrr_ptr[l] <= done_info.tclass;
              end
            end
          end
        end
      end
    end
  end

  // DESCRIPTOR COUNTS
  logic                          desc_mine;
  logic [LIDX_W-1:0]             desc_local;
  logic [    NF-1:0][DESC_W+1:0] desc_sum;

  assign desc_mine  = desc_valid && (func_host(CFG, desc_func) == host_id);
  assign desc_local = LIDX_W'(desc_func - host_base);

  always_comb begin
    for (int unsigned l = 0; l < NF; l++) begin
      desc_sum[l] = {2'b00, desc_cnt[l]};
      if (desc_mine && (desc_local == LIDX_W'(l))) begin
        desc_sum[l] = desc_sum[l] + (DESC_W + 2)'(desc_count);
      end
      if (done_valid && (done_info.func == LIDX_W'(l))) begin
        desc_sum[l] = desc_sum[l] - (DESC_W + 2)'(done.frames);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      desc_cnt      <= '0;
      desc_overflow <= 1'b0;
    end else begin
      desc_overflow <= 1'b0;
      for (int unsigned l = 0; l < NF; l++) begin
        if (flr[l]) begin
          desc_cnt[l] <= '0;
        end else if (desc_sum[l][DESC_W+1]) begin
          desc_cnt[l] <= '0;
        end else if (desc_sum[l][DESC_W]) begin
          desc_cnt[l]   <= DESC_MAX;
          desc_overflow <= 1'b1;
        end else begin
          desc_cnt[l] <= DESC_W'(desc_sum[l]);
        end
      end
    end
  end

  // PCIE CREDIT
  // The take comes straight from the grant engine's PD read, so it is registered
  // before the subtraction. The grant engine counts its previous take against
  // pcie_credit for exactly this cycle of delay.
  logic [ PCIE_W+1:0] pcie_sum;
  logic               take_q_valid;
  logic [NCELL_W-1:0] take_q_cells;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      take_q_valid <= 1'b0;
      take_q_cells <= '0;
    end else begin
      take_q_valid <= pcie_take_valid;
      take_q_cells <= pcie_take_cells;
    end
  end

  always_comb begin
    pcie_sum = {2'b00, pcie_credit};
    if (pcie_ret_valid) pcie_sum = pcie_sum + (PCIE_W + 2)'(pcie_ret_cells);
    if (take_q_valid) pcie_sum = pcie_sum - (PCIE_W + 2)'(take_q_cells);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pcie_credit   <= '0;
      pcie_overflow <= 1'b0;
    end else begin
      pcie_overflow <= 1'b0;
      if (pcie_sum[PCIE_W+1]) begin
        pcie_credit <= '0;
      end else if (pcie_sum[PCIE_W]) begin
        pcie_credit   <= PCIE_MAX;
        pcie_overflow <= 1'b1;
      end else begin
        pcie_credit <= PCIE_W'(pcie_sum);
      end
    end
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  a_grant_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      grant_valid && !grant_ready |=> grant_valid && $stable(
      grant
  ));

  a_grant_credit_positive :
  assert property (@(posedge clk) disable iff (!rst_n)
      (grant_valid && !grant.cont) |-> (grant.credit > 0));

  a_grant_desc :
  assert property (@(posedge clk) disable iff (!rst_n)
      (grant_valid && !grant.cont) |-> (grant.desc != '0));

  a_done_expected :
  assert property (@(posedge clk) disable iff (!rst_n) done_valid |-> pend_valid[0]);

  a_done_queue :
  assert property (@(posedge clk) disable iff (!rst_n) done_valid |-> (done.qid == queue_of(
      CFG, host_base + FUNC_W'(done_info.func), CLASS_W'(done_info.tclass)
  )));

  // The queue manager holds at most GRANT_DEPTH grants of the output.
  a_pend_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      (grant_valid && grant_ready) |-> (!pend_valid[GRANT_DEPTH-1] || done_valid));

  a_pend_order :
  assert property (@(posedge clk) disable iff (!rst_n) pend_valid[GRANT_DEPTH-1] |-> pend_valid[0]);

  a_issue_room :
  assert property (@(posedge clk) disable iff (!rst_n) pick_issue |-> issue_free);

  a_desc_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      done_valid |-> (!desc_sum[done_info.func][DESC_W+1] || flr[done_info.func]));

  a_turn_room :
  assert property (@(posedge clk) disable iff (!rst_n) turn_push |-> turn_push_ready);

  a_result_latency :
  assert property (@(posedge clk) disable iff (!rst_n) sel_valid |-> $past(launch, SEL_LAT));

  a_result_expected :
  assert property (@(posedge clk) disable iff (!rst_n) sel_valid |-> search_busy);

  a_result_range :
  assert property (@(posedge clk) disable iff (!rst_n) sel_found |-> (32'(sel_index) < NF));

  a_pcie_take_fits :
  assert property (@(posedge clk) disable iff (!rst_n)
      pcie_take_valid |->
      ((PCIE_W + 1)'(pcie_take_cells) + (take_q_valid ? (PCIE_W + 1)'(take_q_cells) : '0)
       <= (PCIE_W + 1)'(pcie_credit)));

  a_commit_ack_idle :
  assert property (@(posedge clk) disable iff (!rst_n) commit_ack |-> !search_busy);

  a_residue_range :
  assert property (@(posedge clk) disable iff (!rst_n) turn_push |-> (residue_next < win_divisor));

  // A decision without a search leaves virtual time unchanged.
  a_fast_at_vtime :
  assert property (@(posedge clk) disable iff (!rst_n) (fast_pick && turn_push) |-> (win_tag == vtime));

  a_winner_not_behind :
  assert property (@(posedge clk) disable iff (!rst_n) turn_push |=> !behind[$past(dec_index)]);
`endif

endmodule
