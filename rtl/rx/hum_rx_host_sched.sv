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

  typedef enum logic [1:0] {
    TURN_IDLE,
    TURN_PICK,
    TURN_GRANT,
    TURN_WAIT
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
      key_q[l] <= behind[l] ? '0 : lead[l];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) cand_q <= '0;
    else cand_q <= eligible;
  end

  // SEARCH
  // One search is in flight at a time. The winner's tag lands in the cycle after
  // the result and the keys one cycle later, so the next search waits for both.
  logic              search_busy;
  logic              search_cool;
  logic              launch;
  logic [LIDX_W-1:0] rr_ptr;
  logic              sel_valid;
  logic              sel_found;
  logic [LIDX_W-1:0] sel_index;
  logic              turn_push;
  logic              turn_push_ready;
  logic [       1:0] turn_count;

  assign launch = !search_busy && !search_cool && !commit_req && (|cand_q)
      && (turn_count < 2'(TURN_DEPTH));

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
      commit_ack  <= 1'b0;
    end else begin
      if (launch) search_busy <= 1'b1;
      else if (sel_valid) search_busy <= 1'b0;
      search_cool <= sel_valid;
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

  assign turn_push = sel_valid && sel_found && eligible[sel_index] && !charge_stale[sel_index];
  assign win_tag = tag[sel_index];
  assign win_divisor = divisor[sel_index];
  assign residue_sum = {1'b0, residue[sel_index]} + {1'b0, rem[sel_index]};
  assign residue_carry = (residue_sum >= {1'b0, win_divisor});
  assign residue_next = residue_carry ? WEIGHT_W'(residue_sum - {1'b0, win_divisor})
                                      : WEIGHT_W'(residue_sum);
  assign tag_next = win_tag + TAG_W'(quo[sel_index]) + TAG_W'(residue_carry);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vtime  <= '0;
      rr_ptr <= '0;
    end else if (turn_push) begin
      vtime  <= win_tag;
      rr_ptr <= (sel_index == LAST_LOCAL) ? '0 : sel_index + 1'b1;
    end
  end

  // Tags behind virtual time are raised to it, so they never wrap. FLR holds a
  // function's tag at virtual time.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag <= '0;
    end else begin
      for (int unsigned l = 0; l < NF; l++) begin
        if (turn_push && (sel_index == LIDX_W'(l))) tag[l] <= tag_next;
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
        end else if (turn_push && (sel_index == LIDX_W'(l))) begin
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
      .in_data  (sel_index),
      .out_valid(turn_avail),
      .out_ready(turn_pop),
      .out_data (turn_head),
      .count    (turn_count)
  );

  // TURN ENGINE
  turn_state_e                turn_state;
  logic        [  LIDX_W-1:0] turn_func;
  logic        [  CIDX_W-1:0] turn_class;
  logic                       turn_weighted;
  logic        [SETTLE_W-1:0] settle;
  grant_t                     grant_q;

  logic        [      NC-1:0] func_ne;
  logic        [      NC-1:0] strict_ne;
  logic        [      NC-1:0] weighted_ne;
  logic        [  CIDX_W-1:0] strict_class;
  logic                       weighted_found;
  logic        [  CIDX_W-1:0] weighted_class;
  credit_t                    turn_credit;
  logic        [  DESC_W-1:0] turn_desc;
  logic                       turn_can_send;
  deficit_t                   pick_deficit;
  deficit_t                   visit_deficit;
  logic                       pick_ready;
  logic                       pick_end;
  logic                       pick_strict;
  logic                       pick_weighted;
  logic        [  CIDX_W-1:0] pick_next_class;

  logic                       done_turn;
  logic signed [CREDIT_W+1:0] done_spend;
  credit_t                    done_credit_left;

  assign func_ne = q_nonempty[turn_func*NC+:NC];
  assign strict_ne = func_ne & class_strict;
  assign weighted_ne = func_ne & ~class_strict;
  assign turn_credit = credit[turn_func];
  assign turn_desc = desc_cnt[turn_func];
  assign turn_can_send = (|func_ne) && (turn_desc != '0) && !flr[turn_func]
      && func_enable[turn_func];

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
  logic weighted_alone;

  assign weighted_alone = (weighted_ne != '0) && ((weighted_ne & (weighted_ne - 1'b1)) == '0);
  assign pick_deficit = deficit[turn_func][weighted_class];
  assign visit_deficit  = (pick_deficit > 0) ? pick_deficit
                        : (weighted_alone && (pick_deficit + class_quantum[weighted_class] <= 0))
                        ? class_quantum[weighted_class]
                        : pick_deficit + class_quantum[weighted_class];
  assign pick_next_class = (weighted_class == CIDX_W'(NC - 1)) ? '0 : weighted_class + 1'b1;

  assign pick_ready = (turn_state == TURN_PICK) && (settle == '0);
  assign pick_end = pick_ready && ((turn_credit <= 0) || !turn_can_send);
  assign pick_strict = pick_ready && !pick_end && (|strict_ne);
  assign pick_weighted = pick_ready && !pick_end && !(|strict_ne) && weighted_found;

  assign turn_pop = (turn_state == TURN_IDLE) && turn_avail;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      turn_state    <= TURN_IDLE;
      turn_func     <= '0;
      turn_class    <= '0;
      turn_weighted <= 1'b0;
      settle        <= '0;
    end else begin
      if (done_valid) settle <= SETTLE_W'(SETTLE);
      else if (settle != '0) settle <= settle - 1'b1;

      case (turn_state)
        TURN_IDLE: begin
          if (turn_pop) begin
            turn_func  <= turn_head;
            turn_state <= TURN_PICK;
          end
        end

        TURN_PICK: begin
          if (pick_end) begin
            turn_state <= TURN_IDLE;
          end else if (pick_strict) begin
            turn_class    <= strict_class;
            turn_weighted <= 1'b0;
            turn_state    <= TURN_GRANT;
          end else if (pick_weighted && (visit_deficit > 0)) begin
            turn_class    <= weighted_class;
            turn_weighted <= 1'b1;
            turn_state    <= TURN_GRANT;
          end
        end

        TURN_GRANT: begin
          if (grant_ready) turn_state <= TURN_WAIT;
        end

        TURN_WAIT: begin
          if (done_valid) begin
            if ((done.reason == GRANT_ABORT) || (done_credit_left <= 0)) turn_state <= TURN_IDLE;
            else turn_state <= TURN_PICK;
          end
        end

        default: turn_state <= TURN_IDLE;
      endcase
    end
  end

  // GRANT
  // The payload is fixed at the pick, so it holds while the grant waits.
  always_ff @(posedge clk) begin
    if (pick_strict || (pick_weighted && (visit_deficit > 0))) begin
      grant_q.qid <= queue_of(
          CFG, host_base + FUNC_W'(turn_func), CLASS_W'(pick_strict ? strict_class : weighted_class)
      );
      grant_q.credit <= turn_credit;
      grant_q.desc <= turn_desc;
    end
  end

  assign grant_valid = (turn_state == TURN_GRANT);
  assign grant       = grant_q;

  // BYTE CREDIT
  // One write per cycle: the quantum at a turn's start, the spend at a done, or
  // the clear of unused credit when the function has nothing left to send.
  logic                 credit_we;
  logic    [LIDX_W-1:0] credit_local;
  credit_t              credit_wdata;

  assign done_turn = done_valid && (turn_state == TURN_WAIT);
  assign done_spend = (CREDIT_W + 2)'(turn_credit) - (CREDIT_W + 2)'({1'b0, done.bytes});
  assign done_credit_left = credit_clamp(done_spend);

  always_comb begin
    credit_we    = 1'b0;
    credit_local = turn_func;
    credit_wdata = turn_credit;
    if (turn_pop) begin
      credit_we    = 1'b1;
      credit_local = turn_head;
      credit_wdata = credit_clamp((CREDIT_W + 2)'(credit[turn_head]) + QUANTUM_WIDE);
    end else if (done_turn) begin
      credit_we = 1'b1;
      if ((done.reason == GRANT_ABORT) && (done_credit_left > 0)) credit_wdata = '0;
      else credit_wdata = done_credit_left;
    end else if (pick_end && (turn_credit > 0)) begin
      credit_we    = 1'b1;
      credit_wdata = '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit <= '0;
    end else begin
      for (int unsigned l = 0; l < NF; l++) begin
        if (flr[l]) credit[l] <= '0;
        else if (credit_we && (credit_local == LIDX_W'(l))) credit[l] <= credit_wdata;
      end
    end
  end

  // CLASS DEFICITS
  // A class that ran empty restarts from zero. The pointer stays on a class that
  // still has deficit when the function's credit runs out first.
  deficit_t done_deficit;

  assign done_deficit = deficit[turn_func][turn_class] - DEF_W'({1'b0, done.bytes});

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned l = 0; l < NF; l++) deficit[l] <= '0;
      dwrr_ptr <= '0;
    end else begin
      for (int unsigned l = 0; l < NF; l++) begin
        if (flr[l]) begin
          deficit[l]  <= '0;
          dwrr_ptr[l] <= '0;
        end else if (turn_func == LIDX_W'(l)) begin
          if (pick_weighted) begin
            if (weighted_class != dwrr_ptr[l]) deficit[l][dwrr_ptr[l]] <= '0;
            deficit[l][weighted_class] <= visit_deficit;
            dwrr_ptr[l] <= (visit_deficit > 0) ? weighted_class : pick_next_class;
          end else if (done_turn && turn_weighted) begin
            if (done.reason == GRANT_EMPTY) begin
              deficit[l][turn_class] <= '0;
            end else begin
              deficit[l][turn_class] <= done_deficit;
            end
            if ((done.reason == GRANT_EMPTY) || (done_deficit <= 0)) begin
              dwrr_ptr[l] <= (turn_class == CIDX_W'(NC - 1)) ? '0 : turn_class + 1'b1;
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
      if (done_turn && (turn_func == LIDX_W'(l))) begin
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
  assert property (@(posedge clk) disable iff (!rst_n) grant_valid |-> (grant.credit > 0));

  a_grant_desc :
  assert property (@(posedge clk) disable iff (!rst_n) grant_valid |-> (grant.desc != '0));

  a_done_expected :
  assert property (@(posedge clk) disable iff (!rst_n) done_valid |-> (turn_state == TURN_WAIT));

  a_done_queue :
  assert property (@(posedge clk) disable iff (!rst_n) done_valid |-> (done.qid == grant_q.qid));

  a_done_frames :
  assert property (@(posedge clk) disable iff (!rst_n)
      done_valid |-> ((DESC_W + 1)'(done.frames) <= (DESC_W + 1)'(grant_q.desc)));

  a_desc_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      !desc_sum[turn_func][DESC_W+1] || flr[turn_func]);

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

  a_winner_not_behind :
  assert property (@(posedge clk) disable iff (!rst_n) turn_push |=> !behind[$past(sel_index)]);
`endif

endmodule
