// Admission decision pipeline: account reads, limit checks and the decision of each slot.
module hum_rx_adm_decide
  import hum_pkg::*;
  import hum_rx_adm_pkg::*;
#(
    parameter hum_cfg_t CFG = HUM_CFG_LARGE,
    parameter type slot_t = hum_rx_adm_pkg::adm_slot_t,
    parameter type dcsn_t = hum_rx_adm_pkg::adm_dcsn_t,
    parameter type cfg_t = hum_pkg::rx_cfg_t,
    localparam int unsigned REP_W = $clog2(CFG.rep_entries + 1)
) (
    input logic clk,
    input logic rst_n,

    // CONFIGURATION
    /* verilator lint_off UNUSEDSIGNAL */
    input cfg_t                     cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [CFG.functions-1:0] flr,
    input logic [   CFG.queues-1:0] wd_drop,
    input logic [    CFG.hosts-1:0] link_drop,

    // ACCOUNTS
    input logic [CFG.functions-1:0][      CNT_W-1:0]            func_min_used,
    input logic [CFG.functions-1:0][      CNT_W-1:0]            func_shared_used,
    input logic [    CFG.hosts-1:0][      CNT_W-1:0]            host_used,
    input logic [        CNT_W-1:0]                             shared_total,
    input logic [        CNT_W-1:0]                             reclaim_cells,
    input logic [        CNT_W-1:0]                             hr_early_cells,
    input logic [    CFG.ports-1:0][CFG.classes-1:0][CNT_W-1:0] port_hr_used,
    input logic signed [        CNT_W+2:0]                      shared_room,  // less MIN excess
    input logic [        CNT_W+4:0]                             keep_cells,

    // FREE CELLS AND PDS
    input logic [       CNT_W-1:0]                             cb_avail,
    input logic [       CNT_W-1:0]                             pd_avail,
    input logic [       CNT_W-1:0]                             pd_pending,
    input logic [ADM_PD_SUM_W-1:0]                             hr_reserve,
    input logic [   CFG.ports-1:0][CFG.classes-1:0][CNT_W-1:0] rep_hr_held,
    input logic [   CFG.ports-1:0][CFG.classes-1:0][CNT_W-1:0] rep_hr_cells,

    // REPLICATION QUEUE
    input logic [ REP_W-1:0] rep_count,
    input logic [ CNT_W-1:0] rep_cells_used,
    input logic              sweep_active,
    input logic [FUNC_W-1:0] sweep_func_q,

    // SLOTS
    input  slot_t                     s0,
    input  logic                      bitmap_load,
    input  logic  [CFG.functions-1:0] bitmap_0,
    output slot_t                     s1,
    output slot_t                     s2,
    output slot_t                     s3,
    output slot_t                     s4,
    output slot_t                     s5,
    output dcsn_t                     d4,
    output dcsn_t                     d5,
    output logic  [CFG.functions-1:0] bitmap_4,

    // A replicated copy at stage 3 waits, so it and every later replicated slot are
    // issued again
    output logic rewind
);

  // SIZES
  localparam int unsigned F = CFG.functions;
  localparam int unsigned FUNC_IDX_W = $clog2(CFG.functions);
  localparam int unsigned QUEUE_IDX_W = $clog2(CFG.queues);
  localparam int unsigned HOST_IDX_W = (CFG.hosts > 1) ? $clog2(CFG.hosts) : 1;
  localparam int unsigned SLACK_W = CNT_W + 3;  // signed room left in a limit
  localparam int unsigned SCALE_W = CNT_W + 4;  // alpha_scale result
  localparam int unsigned CHUNK = 32;  // popcount chunk
  localparam int unsigned CHUNKS = (F + CHUNK - 1) / CHUNK;
  localparam int unsigned CHUNK_W = $clog2(CHUNK + 1);
  localparam int unsigned PAIR_SHIFT = $clog2(CFG.ports * CFG.classes);

  typedef logic signed [SLACK_W-1:0] slack_t;
  typedef logic [SCALE_W-1:0] scale_t;
  typedef logic [ADM_PD_SUM_W-1:0] pd_sum_t;
  typedef logic [F-1:0] bitmap_t;

  // Same-counter flags against an older slot
  typedef struct packed {
    logic func;
    logic host;
    logic port_class;
  } match_t;

  dcsn_t                              d3;

  // ===========================================================================
  // STAGE 1: ACCOUNT AND CONFIGURATION READS
  // ===========================================================================
  slack_t                             r_min_slack;
  logic    [  CNT_W-1:0]              r_shared_used;
  slack_t                             r_free;
  slack_t                             r_host_slack;
  slack_t                             r_hr_slack;
  logic    [ALPHA_W-1:0]              r_alpha;
  logic                               r_lossless;
  logic                               r_refuse;
  logic                               r_wdog;
  match_t                             r_match_a;  // against the slot one ahead
  match_t                             r_match_b;  // two ahead
  match_t                             r_match_c;  // three ahead
  bitmap_t                            bitmap_1;  // bitmap of a replicated frame by stage
  bitmap_t                            bitmap_2;
  bitmap_t                            bitmap_3;
  logic    [ CHUNKS-1:0][CHUNK_W-1:0] r_chunks;  // popcount by chunk
  slack_t                             r_ride_slack;  // replicated headroom PDs left
  slack_t                             r_share_slack;  // replicated headroom cells left

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic match_t match_of(input slot_t young, input slot_t old);
    match_t m;
    m.func = old.valid && (old.op == OP_COPY) && (old.func == young.func);
    m.host = old.valid && (old.op == OP_COPY) && (old.host == young.host);
    m.port_class = old.valid && (old.op == OP_COPY) && (old.port == young.port) &&
        (old.tclass == young.tclass);
    return m;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1 <= '0;
    end else begin
      s1 <= s0;
      if (rewind && s0.rep) s1.valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (bitmap_load) bitmap_1 <= bitmap_0;
    bitmap_2 <= bitmap_1;
    bitmap_3 <= bitmap_2;
    bitmap_4 <= bitmap_3;
  end

  always_ff @(posedge clk) begin
    r_min_slack <= slack_t'(cfg.func_min[s1.func]) - slack_t'(func_min_used[s1.func]);
    r_shared_used <= func_shared_used[s1.func];
    r_free <= slack_t'(shared_room) - slack_t'(shared_total) - slack_t'(reclaim_cells);
    r_host_slack <= slack_t'(cfg.host_quota[s1.host]) - slack_t'(host_used[s1.host]);
    r_hr_slack    <= slack_t'(cfg.headroom[s1.port][s1.tclass]) -
        slack_t'(port_hr_used[s1.port][s1.tclass]);
    r_alpha <= cfg.func_alpha[s1.func];
    r_lossless <= cfg.lossless[s1.port][s1.tclass];
    r_ride_slack <= slack_t'(CNT_W'(cfg.rep_cells >> PAIR_SHIFT)) -
        slack_t'(rep_hr_held[s1.port][s1.tclass]);
    r_share_slack <= slack_t'(CNT_W'(cfg.rep_cells >> PAIR_SHIFT)) -
        slack_t'(rep_hr_cells[s1.port][s1.tclass]);
    r_refuse <= !cfg.func_enable[s1.func] || flr[FUNC_IDX_W'(s1.func)];
    r_wdog <= wd_drop[QUEUE_IDX_W'(s1.qid)] || link_drop[HOST_IDX_W'(s1.host)];
    r_match_a <= match_of(s1, s2);
    r_match_b <= match_of(s1, s3);
    r_match_c <= match_of(s1, s4);
    for (int unsigned k = 0; k < CHUNKS; k++) begin
      logic [CHUNK_W-1:0] ones;
      ones = '0;
      for (int unsigned b = 0; b < CHUNK; b++) begin
        if (k * CHUNK + b < F) ones = ones + CHUNK_W'(bitmap_1[k*CHUNK+b]);
      end
      r_chunks[k] <= ones;
    end
  end

  // ===========================================================================
  // STAGE 2: LIMIT CHECKS
  // ===========================================================================
  // Slots two and three ahead are decided, so their charges are added here. The
  // slot one ahead is deciding now, so each check is made both without and with
  // its charge, and stage 3 picks one.
  slack_t              fwd_min;
  slack_t              fwd_shared_func;
  slack_t              fwd_shared_total;
  slack_t              fwd_host;
  slack_t              fwd_hr;
  slack_t              fwd_share;
  slack_t              own_cells;
  slack_t              ahead_cells;
  slack_t              free_now;
  slack_t              free_after;
  scale_t              used_now;
  scale_t              used_after;
  scale_t              limit_now;
  scale_t              limit_after;
  logic   [COPY_W-1:0] frame_copies_total;
  logic                c_min_ok;
  logic                c_min_ok_after;
  logic                c_shared_ok;  // one ahead not in SHARED
  logic                c_shared_ok_other;  // one ahead in SHARED for another function
  logic                c_shared_ok_same;  // one ahead in SHARED for this function
  logic                c_host_ok;
  logic                c_host_ok_after;
  logic                c_hr_ok;
  logic                c_hr_ok_after;
  logic                c_share_ok;  // a replicated charge fits the pair's share
  logic                c_share_ok_after;
  slack_t              fwd_ride;
  logic                c_ride_ok;  // a replicated copy may enter the HEADROOM pool
  logic                c_ride_ok_after;
  logic   [ CNT_W-1:0] c_need;  // cells to reserve
  logic   [ CNT_W-1:0] c_need_after;  // plus the reservation one ahead
  logic   [CNT_W+5:0]  c_keep;  // cells to reserve plus the cells kept free
  logic   [CNT_W+5:0]  c_keep_after;
  logic   [   CNT_W:0] c_rep_need;  // queue cells an acceptance needs
  logic                c_lossless;
  logic                c_refuse;
  logic                c_wdog;
  match_t              c_match_a;

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic slack_t charge_of(input logic hit, input slot_t slot);
    return hit ? slack_t'(slot.ncells) : '0;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic rep_headroom(input slot_t slot, input dcsn_t dcsn);
    return slot.valid && slot.rep && dcsn.admit && (dcsn.pool == POOL_HEADROOM);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic [CNT_W-1:0] clamp_free(input slack_t free);
    return (free < 0) ? '0 : CNT_W'(free);
  endfunction

  always_comb begin
    fwd_min = charge_of(d4.admit && (d4.pool == POOL_MIN) && r_match_b.func, s4) +
        charge_of(d5.admit && (d5.pool == POOL_MIN) && r_match_c.func, s5);
    fwd_shared_func = charge_of(d4.admit && (d4.pool == POOL_SHARED) && r_match_b.func, s4) +
        charge_of(d5.admit && (d5.pool == POOL_SHARED) && r_match_c.func, s5);
    fwd_shared_total = charge_of(d4.admit && (d4.pool == POOL_SHARED), s4) +
        charge_of(d5.admit && (d5.pool == POOL_SHARED), s5);
    fwd_host = charge_of(d4.admit && r_match_b.host, s4) +
        charge_of(d5.admit && r_match_c.host, s5);
    fwd_hr = charge_of(d4.hr_charge && r_match_b.port_class, s4) +
        charge_of(d5.hr_charge && r_match_c.port_class, s5);
    fwd_share = charge_of(d4.rep_hr_charge && r_match_b.port_class, s4) +
        charge_of(d5.rep_hr_charge && r_match_c.port_class, s5);
    fwd_ride = slack_t'(rep_headroom(s4, d4) && r_match_b.port_class) +
        slack_t'(rep_headroom(s5, d5) && r_match_c.port_class);
    own_cells = slack_t'(s2.ncells);
    ahead_cells = slack_t'(s3.ncells);

    free_now = r_free - fwd_shared_total;
    free_after = free_now - ahead_cells;
    used_now = scale_t'(r_shared_used) + scale_t'(fwd_shared_func) + scale_t'(s2.ncells);
    used_after = used_now + scale_t'(s3.ncells);
    limit_now = alpha_scale(r_alpha, clamp_free(free_now));
    limit_after = alpha_scale(r_alpha, clamp_free(free_after));

    frame_copies_total = '0;
    for (int unsigned k = 0; k < CHUNKS; k++) begin
      frame_copies_total = frame_copies_total + COPY_W'(r_chunks[k]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2 <= '0;
    end else begin
      s2 <= s1;
      if (rewind && s1.rep) s2.valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    c_min_ok <= (r_min_slack - fwd_min - own_cells) >= 0;
    c_min_ok_after <= (r_min_slack - fwd_min - own_cells - ahead_cells) >= 0;
    c_shared_ok <= (used_now <= limit_now) && ((free_now - own_cells) >= 0);
    c_shared_ok_other <= (used_now <= limit_after) && ((free_after - own_cells) >= 0);
    c_shared_ok_same <= (used_after <= limit_after) && ((free_after - own_cells) >= 0);
    c_host_ok <= (r_host_slack - fwd_host - own_cells) >= 0;
    c_host_ok_after <= (r_host_slack - fwd_host - own_cells - ahead_cells) >= 0;
    c_hr_ok <= (r_hr_slack - fwd_hr - own_cells) >= 0;
    c_hr_ok_after <= (r_hr_slack - fwd_hr - own_cells - ahead_cells) >= 0;
    c_share_ok <= (r_share_slack - fwd_share - own_cells) >= 0;
    c_share_ok_after <= (r_share_slack - fwd_share - own_cells - ahead_cells) >= 0;
    c_ride_ok <= (r_ride_slack - fwd_ride) >= 1;
    c_ride_ok_after <= (r_ride_slack - fwd_ride) >= 2;
    c_need <= CNT_W'(s2.ncells);
    c_need_after <= CNT_W'(s2.ncells) + CNT_W'(s3.ncells);
    c_keep <= (CNT_W + 6)'(s2.ncells) + (CNT_W + 6)'(keep_cells);
    c_keep_after <= (CNT_W + 6)'(s2.ncells) + (CNT_W + 6)'(s3.ncells) + (CNT_W + 6)'(keep_cells);
    c_rep_need <= (CNT_W + 1)'(s2.ncells);
    c_lossless <= r_lossless;
    c_refuse <= r_refuse;
    c_wdog <= r_wdog;
    c_match_a <= r_match_a;
  end

  // ===========================================================================
  // STAGE 3: DECISION
  // ===========================================================================
  logic              rep_any;  // the entry in decision has an admitted copy
  logic              rep_hr;  // the entry holds a headroom charge
  logic [COPY_W-1:0] rep_admitted;
  logic [ REP_W-1:0] rep_entries_now;
  logic [   CNT_W:0] rep_cells_now;
  logic              any_now;
  logic              hr_now;
  logic [COPY_W-1:0] copies_now;
  logic              ahead_min;
  logic              ahead_shared;
  logic              pd_ok;
  logic              pd_free_ok;  // outside the headroom reserve
  logic              cb_ok;
  logic              keep_ok;  // MIN and SHARED leave the unused reserves free
  logic [CNT_W+5:0]  keep_free;
  logic              min_ok;
  logic              shared_ok;
  logic              host_ok;
  logic              hr_ok;
  logic              ride_ok;
  logic              share_ok;
  logic              wait_head;
  logic              min_take;
  logic              shared_take;
  logic              hr_take;
  logic              refused;
  logic              swept;
  logic              admit;
  logic              accept;
  logic              entry_room;

  assign any_now = s3.rep && !s3.first && rep_any;
  assign hr_now = s3.rep && !s3.first && rep_hr;
  assign copies_now = (s3.rep && !s3.first) ? rep_admitted : '0;
  assign ahead_min = d4.admit && (d4.pool == POOL_MIN);
  assign ahead_shared = d4.admit && (d4.pool == POOL_SHARED);

  assign pd_ok = d4.admit ? (pd_avail > (pd_pending + 1'b1)) : (pd_avail > pd_pending);
  assign pd_free_ok = pd_sum_t'(pd_avail) >
      (pd_sum_t'(pd_pending) + hr_reserve + pd_sum_t'(d4.admit));
  assign cb_ok = d4.rsv ? (cb_avail >= c_need_after) : (cb_avail >= c_need);
  // Cells held by stopped links count in the free cells here, because the stall
  // reserve in the keep count already stands for them.
  assign keep_free = (CNT_W + 6)'(cb_avail) + (CNT_W + 6)'(hr_early_cells);
  assign keep_ok = d4.rsv ? (keep_free >= c_keep_after) : (keep_free >= c_keep);

  assign min_ok = (ahead_min && c_match_a.func) ? c_min_ok_after : c_min_ok;
  assign host_ok = (d4.admit && c_match_a.host) ? c_host_ok_after : c_host_ok;
  assign shared_ok = host_ok &&
      (ahead_shared ? (c_match_a.func ? c_shared_ok_same : c_shared_ok_other) : c_shared_ok);
  // A replicated copy takes no port headroom. Its frame charges the pair's
  // replicated share once, and later copies ride on that charge.
  assign share_ok = (d4.rep_hr_charge && c_match_a.port_class) ? c_share_ok_after : c_share_ok;
  assign hr_ok = c_lossless && (s3.rep ? (hr_now || share_ok) :
      ((d4.hr_charge && c_match_a.port_class) ? c_hr_ok_after : c_hr_ok));
  assign ride_ok = (rep_headroom(s4, d4) && c_match_a.port_class) ? c_ride_ok_after : c_ride_ok;

  // Replicated copies passed the PD reserve when they left the queue, and their
  // cells were reserved at acceptance within REP_CELLS, so they need only a free PD
  // here and skip the cell reserve test.
  assign min_take = min_ok && (s3.rep ? pd_ok : (pd_free_ok && keep_ok));
  assign shared_take = shared_ok && (s3.rep ? pd_ok : (pd_free_ok && keep_ok));
  assign hr_take = hr_ok && pd_ok && (!s3.rep || ride_ok);

  assign swept = s3.rep && (s3.swept || (sweep_active && (s3.func == sweep_func_q)));
  assign refused = c_refuse || c_wdog || swept;
  assign admit = s3.valid && (s3.op == OP_COPY) && !refused && (s3.rep || cb_ok) &&
      (min_take || shared_take || hr_take);

  // WAITING HEAD
  logic no_room;  // lossless replicated copy that no pool takes
  logic wait_refuse;  // refused at step 5 once the wait is over
  logic waiting;  // a copy went back to the head and is not yet decided
  logic wait_expired;  // it has waited a whole tick
  logic no_wait;  // copies that no pool takes are refused at once

  // A lossless replicated copy that no pool takes goes back to the head instead of
  // being refused at step 5, because its frame was never covered by XOFF.
  assign no_room = s3.valid && (s3.op == OP_COPY) && s3.rep && !refused && c_lossless &&
      !(min_take || shared_take || hr_take);
  assign wait_refuse = no_room && (wait_expired || no_wait);
  assign wait_head = no_room && !wait_refuse;
  assign rewind = wait_head;

  // Acceptance sees the entries and cells of the acceptance one ahead.
  assign rep_entries_now = rep_count + REP_W'(s4.valid && (s4.op == OP_ACCEPT) && d4.rsv);
  assign rep_cells_now = (CNT_W + 1)'(rep_cells_used) + c_rep_need +
      ((s4.valid && (s4.op == OP_ACCEPT) && d4.rsv) ? (CNT_W + 1)'(s4.ncells) : '0);
  assign entry_room = (32'(rep_entries_now) < CFG.rep_entries) &&
      (rep_cells_now <= (CNT_W + 1)'(cfg.rep_cells)) &&
      (c_lossless || ((CNT_W + 1)'(rep_entries_now) < (CNT_W + 1)'(cfg.rep_lossy)));
  assign accept = s3.valid && (s3.op == OP_ACCEPT) && entry_room && cb_ok;

  always_comb begin
    d3 = '0;
    d3.admit = admit;
    d3.pool = min_take ? POOL_MIN : (shared_take ? POOL_SHARED : POOL_HEADROOM);
    if (s3.op == OP_RELEASE) d3.pool = s3.pool;
    d3.hr_charge = admit && !min_take && !shared_take && !s3.rep;
    d3.rep_hr_charge = admit && !min_take && !shared_take && s3.rep && !hr_now;
    d3.lossless = c_lossless;
    d3.refused = (s3.op == OP_COPY) && refused;
    d3.wdog = (s3.op == OP_COPY) && c_wdog && !c_refuse && !swept;
    d3.frame_hr = hr_now || d3.hr_charge || d3.rep_hr_charge;
    d3.frame_copies = copies_now + COPY_W'(admit);
    if (s3.valid) begin
      case (s3.op)
        OP_NONE: begin
          d3.dec = 1'b1;
          d3.frame_end_drop = 1'b1;
        end
        OP_ACCEPT: begin
          d3.rsv = accept;
          d3.dec = 1'b1;
          d3.keep = accept;
          d3.frame_end_drop = !accept;
          d3.frame_kept = accept;
        end
        OP_COPY: begin
          if (!s3.rep) begin
            d3.rsv = admit;
            d3.dec = 1'b1;
            d3.keep = admit;
            d3.frame_end_drop = !admit;
            d3.frame_kept = admit;
          end
        end
        default: begin
          d3.frame_hr = hr_now;
        end
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s3           <= '0;
      rep_any      <= 1'b0;
      rep_hr       <= 1'b0;
      rep_admitted <= '0;
    end else begin
      s3 <= s2;
      if (s2.op == OP_ACCEPT) s3.copies <= frame_copies_total;
      if (rewind && s2.rep) s3.valid <= 1'b0;
      if (s3.valid && s3.rep && !rewind) begin
        rep_any      <= any_now || admit;
        rep_hr       <= d3.frame_hr;
        rep_admitted <= d3.frame_copies;
      end
    end
  end

  // ===========================================================================
  // WAIT BOUND
  // ===========================================================================
  // The timer runs from the first rewind of a waiting copy until that copy is
  // decided, and the copy is refused at its first decision after one tick. After
  // such a refusal no copy waits until a whole tick has passed without another,
  // so a stalled host costs the other functions one tick and not one per frame.
  localparam logic [WDOG_TICK_W-1:0] MIN_TICK = WDOG_TICK_W'(CFG.queues);

  logic [WDOG_TICK_W-1:0] tick_len;
  logic [WDOG_TICK_W-1:0] wait_timer;
  logic                   wait_decided;
  logic                   timer_end;

  assign tick_len = (cfg.wdog_tick < MIN_TICK) ? MIN_TICK : cfg.wdog_tick;
  assign timer_end = (wait_timer >= (tick_len - 1'b1));

  // After a rewind the next replicated slot at stage 3 is the waiting copy again.
  assign wait_decided = waiting && s3.valid && s3.rep && !rewind;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      waiting      <= 1'b0;
      wait_expired <= 1'b0;
      no_wait      <= 1'b0;
      wait_timer   <= '0;
    end else if (wait_refuse) begin
      waiting      <= 1'b0;
      wait_expired <= 1'b0;
      no_wait      <= 1'b1;
      wait_timer   <= '0;
    end else if (wait_decided) begin
      waiting      <= 1'b0;
      wait_expired <= 1'b0;
      wait_timer   <= '0;
    end else if (rewind && !waiting) begin
      waiting    <= 1'b1;
      wait_timer <= '0;
    end else if (waiting || no_wait) begin
      if (!timer_end) begin
        wait_timer <= wait_timer + 1'b1;
      end else if (no_wait) begin
        no_wait    <= 1'b0;
        wait_timer <= '0;
      end else begin
        wait_expired <= 1'b1;
      end
    end
  end

  // ===========================================================================
  // STAGE 4 AND 5 REGISTERS
  // ===========================================================================
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s4 <= '0;
      d4 <= '0;
      s5 <= '0;
      d5 <= '0;
    end else begin
      s4 <= s3;
      d4 <= s3.valid ? d3 : '0;
      if (rewind) begin
        s4.valid <= 1'b0;
        d4       <= '0;
      end
      s5 <= s4;
      d5 <= d4;
    end
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  // A replicated copy left the queue against free PDs outside the reserve, so it
  // never finds the PDs gone.
  a_rep_copy_has_pd :
  assert property (@(posedge clk) disable iff (!rst_n)
      (s3.valid && s3.rep && (s3.op == OP_COPY) && !s3.swept) |-> pd_ok);

  // Only lossless copies wait, and never for a PD or cells
  a_wait_lossless :
  assert property (@(posedge clk) disable iff (!rst_n) wait_head |-> (c_lossless && pd_ok));

  // The copy refused at the bound is the one that waited, or the head is past a bound
  a_bound_refusal :
  assert property (@(posedge clk) disable iff (!rst_n)
      wait_refuse |-> ((waiting && wait_expired) || (no_wait && !waiting)));

  a_wait_modes :
  assert property (@(posedge clk) disable iff (!rst_n) !(no_wait && waiting));
`endif

endmodule
