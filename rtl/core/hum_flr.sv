// Function-level reset: function masks, queue flushes, replication sweeps and completion.
module hum_flr
  import hum_pkg::*;
#(
    parameter hum_cfg_t CFG = HUM_CFG_LARGE,
    localparam int unsigned FUNCS = CFG.functions
) (
    input logic clk,
    input logic rst_n,

    // START AND COMPLETION
    input  logic              start_valid,
    input  logic [FUNC_W-1:0] start_func,
    output logic [ FUNCS-1:0] flr_active,
    output logic              done_valid,
    output logic [FUNC_W-1:0] done_func,

    // REPLICATION SWEEP
    output logic              sweep_valid,
    output logic [FUNC_W-1:0] sweep_func,
    input  logic              sweep_done,

    // WATCHDOG FLUSHES, PASSED THROUGH
    input  logic               wd_flush_valid,
    output logic               wd_flush_ready,
    input  logic [QUEUE_W-1:0] wd_flush_qid,
    output logic               wd_flush_done_valid,
    output logic [QUEUE_W-1:0] wd_flush_done_qid,

    // RX QUEUE MANAGER FLUSH PORT
    output logic               rx_flush_valid,
    input  logic               rx_flush_ready,
    output logic [QUEUE_W-1:0] rx_flush_qid,
    output logic               rx_flush_yield,
    input  logic               rx_flush_done_valid,
    input  logic               rx_flush_done_more,
    input  logic [QUEUE_W-1:0] rx_flush_done_qid,

    // TX QUEUE MANAGER FLUSH PORT
    output logic               tx_flush_valid,
    input  logic               tx_flush_ready,
    output logic [QUEUE_W-1:0] tx_flush_qid,
    input  logic               tx_flush_done_valid,
    input  logic [QUEUE_W-1:0] tx_flush_done_qid,

    // ACCOUNTS OF EVERY FUNCTION
    input logic [     FUNCS-1:0][CNT_W-1:0] func_min_used,
    input logic [     FUNCS-1:0][CNT_W-1:0] func_shared_used,
    input logic [     FUNCS-1:0][CNT_W-1:0] func_headroom_used,
    input logic [     FUNCS-1:0][CNT_W-1:0] tx_func_used,
    input logic [     FUNCS-1:0]            tx_db_pending,       // doorbells still in the FIFOs
    input logic [     FUNCS-1:0]            tx_grant_unsent,     // TX decisions not yet taken
    input logic [CFG.queues-1:0]            wd_drop,             // RX queues in watchdog drop mode

    // RX FRAMES HELD BY THE READ CONTEXTS
    output logic [   FUNC_W-1:0] inflight_func,
    input  logic [CFG.hosts-1:0] inflight_hit    // registered by the read contexts
);

  localparam int unsigned IDX_W = $clog2(FUNCS);
  localparam int unsigned CLASS_CNT_W = $clog2(CFG.classes + 1);
  localparam logic [CLASS_CNT_W-1:0] CLASSES = CLASS_CNT_W'(CFG.classes);
  localparam int unsigned RETRY_W = 8;  // a failed check is retried every 256 cycles

  typedef enum logic [1:0] {
    PASS_IDLE,
    PASS_FLUSH,  // flushes of the function's RX and TX queues
    PASS_READ,   // account read
    PASS_CHECK   // completion test
  } pass_state_e;

  // FUNCTION STATE
  logic [FUNCS-1:0] active_q;
  logic [FUNCS-1:0] swept_q;  // replication sweep ended since the start
  logic [FUNCS-1:0] todo_q;  // a flush pass is due
  logic [FUNCS-1:0] waiting_q;  // accounts not zero at the last check

  // SWEEP ENGINE
  logic             sweep_busy_q;
  logic [IDX_W-1:0] sweep_idx_q;
  logic [IDX_W-1:0] sweep_ptr_q;
  logic [FUNCS-1:0] sweep_need;
  logic             sweep_found;
  logic [IDX_W-1:0] sweep_pick;
  logic             sweep_issue;

  assign sweep_need  = active_q & ~swept_q;
  assign sweep_issue = !sweep_busy_q && sweep_found;

  hum_ffs #(
      .N(FUNCS)
  ) u_sweep_pick (
      .vec  (sweep_need),
      .ptr  (sweep_ptr_q),
      .found(sweep_found),
      .index(sweep_pick)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_busy_q <= 1'b0;
      sweep_idx_q  <= '0;
      sweep_ptr_q  <= '0;
      sweep_valid  <= 1'b0;
    end else begin
      sweep_valid <= sweep_issue;
      if (sweep_issue) begin
        sweep_busy_q <= 1'b1;
        sweep_idx_q  <= sweep_pick;
        sweep_ptr_q  <= (32'(sweep_pick) == FUNCS - 1) ? '0 : sweep_pick + 1'b1;
      end else if (sweep_done) begin
        sweep_busy_q <= 1'b0;
      end
    end
  end

  assign sweep_func = FUNC_W'(sweep_idx_q);

  // PASS ENGINE
  pass_state_e                   pass_state;
  logic        [      IDX_W-1:0] pass_idx_q;
  logic        [      IDX_W-1:0] pass_ptr_q;
  logic        [    QUEUE_W-1:0] pass_base_q;
  logic        [CLASS_CNT_W-1:0] rx_issued_q;
  logic        [CLASS_CNT_W-1:0] rx_done_q;
  logic        [CLASS_CNT_W-1:0] tx_issued_q;
  logic        [CLASS_CNT_W-1:0] tx_done_q;
  logic        [      CNT_W-1:0] read_min_q;
  logic        [      CNT_W-1:0] read_shared_q;
  logic        [      CNT_W-1:0] read_headroom_q;
  logic        [      CNT_W-1:0] read_tx_q;
  logic                          read_db_q;
  logic                          read_drop_q;
  logic                          read_inflight_q;
  logic                          read_unsent_q;
  logic        [      FUNCS-1:0] func_drop;
  logic                          pass_found;
  logic        [      IDX_W-1:0] pass_pick;
  logic                          pass_start;
  logic                          flushes_done;
  logic                          accounts_zero;
  logic                          released;
  logic                          complete;
  logic                          retry;
  logic                          rx_req_valid;
  logic                          rx_req_ready;
  logic                          rx_req_done;
  logic                          rx_req_yielded;  // the pass's flush gave the port up
  logic                          rx_resume_q;  // its queue waits for the watchdog's take
  logic                          tx_fire;

  hum_ffs #(
      .N(FUNCS)
  ) u_pass_pick (
      .vec  (todo_q),
      .ptr  (pass_ptr_q),
      .found(pass_found),
      .index(pass_pick)
  );

  assign pass_start = (pass_state == PASS_IDLE) && pass_found;
  assign flushes_done = (rx_done_q == CLASSES) && (tx_done_q == CLASSES);
  assign accounts_zero = (read_min_q == '0) && (read_shared_q == '0)
      && (read_headroom_q == '0) && (read_tx_q == '0) && !read_db_q && !read_drop_q;
  assign released = accounts_zero && !read_inflight_q && !read_unsent_q;
  assign complete = (pass_state == PASS_CHECK) && released && swept_q[pass_idx_q];

  assign rx_req_valid = (pass_state == PASS_FLUSH) && (rx_issued_q != CLASSES) && !rx_resume_q;
  assign tx_flush_valid = (pass_state == PASS_FLUSH) && (tx_issued_q != CLASSES);
  assign tx_flush_qid = pass_base_q + QUEUE_W'(tx_issued_q);
  assign tx_fire = tx_flush_valid && tx_flush_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_state  <= PASS_IDLE;
      pass_idx_q  <= '0;
      pass_ptr_q  <= '0;
      pass_base_q <= '0;
      rx_issued_q <= '0;
      rx_done_q   <= '0;
      tx_issued_q <= '0;
      tx_done_q   <= '0;
    end else begin
      unique case (pass_state)
        PASS_IDLE: begin
          if (pass_start) begin
            pass_state  <= PASS_FLUSH;
            pass_idx_q  <= pass_pick;
            pass_ptr_q  <= (32'(pass_pick) == FUNCS - 1) ? '0 : pass_pick + 1'b1;
            pass_base_q <= queue_of(CFG, FUNC_W'(pass_pick), '0);
            rx_issued_q <= '0;
            rx_done_q   <= '0;
            tx_issued_q <= '0;
            tx_done_q   <= '0;
          end
        end
        PASS_FLUSH: begin
          if (rx_req_valid && rx_req_ready) rx_issued_q <= rx_issued_q + 1'b1;
          else if (rx_req_yielded) rx_issued_q <= rx_issued_q - 1'b1;
          if (rx_req_done) rx_done_q <= rx_done_q + 1'b1;
          if (tx_fire) tx_issued_q <= tx_issued_q + 1'b1;
          if (tx_flush_done_valid) tx_done_q <= tx_done_q + 1'b1;
          if (flushes_done) pass_state <= PASS_READ;
        end
        PASS_READ:  pass_state <= PASS_CHECK;
        PASS_CHECK: pass_state <= PASS_IDLE;
        default:    pass_state <= PASS_IDLE;
      endcase
    end
  end

  always_comb begin
    for (int unsigned f = 0; f < FUNCS; f++) begin
      func_drop[f] = |wd_drop[f*CFG.classes+:CFG.classes];
    end
  end

  // The account mux is registered on its own, because it spans every function.
  always_ff @(posedge clk) begin
    if (pass_state == PASS_READ) begin
      read_min_q      <= func_min_used[pass_idx_q];
      read_shared_q   <= func_shared_used[pass_idx_q];
      read_headroom_q <= func_headroom_used[pass_idx_q];
      read_tx_q       <= tx_func_used[pass_idx_q];
      read_db_q       <= tx_db_pending[pass_idx_q];
      read_drop_q     <= func_drop[pass_idx_q];
      read_inflight_q <= (inflight_hit != '0);
      read_unsent_q   <= tx_grant_unsent[pass_idx_q];
    end
  end

  // FRAMES HELD BY THE READ CONTEXTS
  // A replicated HEADROOM copy holds no account of its function, so its frame on a
  // stalled link shows only here. Each context reports the frames of the function it
  // holds, waiting or started, until they retire or are discarded, one cycle late and
  // inside the flush state of the pass. Grants of the function stop within a few
  // cycles of the start, long before its sweep ends, so one sample misses nothing.
  assign inflight_func = FUNC_W'(pass_idx_q);

  // RETRY TICK
  // Functions whose accounts were not zero are flushed and checked again together,
  // so a frame enqueued behind a flush, or still streaming, cannot hold an FLR
  // open. A function that waits only for its sweep is passed again at the sweep end.
  logic [RETRY_W-1:0] retry_count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retry_count_q <= '0;
    end else if (waiting_q != '0) begin
      retry_count_q <= retry_count_q + 1'b1;
    end
  end

  assign retry = (waiting_q != '0) && (retry_count_q == '1);

  // FUNCTION STATE UPDATE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q  <= '0;
      swept_q   <= '0;
      todo_q    <= '0;
      waiting_q <= '0;
    end else begin
      for (int unsigned f = 0; f < FUNCS; f++) begin
        logic starting;
        logic picked;
        logic checked;
        logic sweep_end;
        logic closing;
        starting  = start_valid && (32'(start_func) == f);
        picked    = pass_start && (32'(pass_pick) == f);
        checked   = (pass_state == PASS_CHECK) && (32'(pass_idx_q) == f);
        sweep_end = sweep_done && sweep_busy_q && (32'(sweep_idx_q) == f);
        closing   = done_valid && (32'(done_func) == f);

        if (starting) begin
          active_q[f]  <= 1'b1;
          swept_q[f]   <= 1'b0;
          todo_q[f]    <= 1'b1;
          waiting_q[f] <= 1'b0;
        end else if (closing) begin
          active_q[f] <= 1'b0;
          swept_q[f]  <= 1'b0;
        end else if (checked && complete) begin
          todo_q[f]    <= 1'b0;
          waiting_q[f] <= 1'b0;
        end else begin
          if (sweep_end) swept_q[f] <= 1'b1;
          if (sweep_end || (retry && waiting_q[f])) todo_q[f] <= 1'b1;
          else if (picked) todo_q[f] <= 1'b0;
          if (checked && !released) waiting_q[f] <= 1'b1;
          else if (retry) waiting_q[f] <= 1'b0;
        end
      end
    end
  end

  assign flr_active = active_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_valid <= 1'b0;
      done_func  <= '0;
    end else begin
      done_valid <= complete;
      if (complete) done_func <= FUNC_W'(pass_idx_q);
    end
  end

  // RX FLUSH ARBITER
  // The queue manager runs one flush at a time. When both requesters wait, the one
  // that did not own the last flush is offered, and an offer stays on the port until
  // it is taken, so each requester waits for at most one flush of the other. A pass
  // flush yields to a waiting watchdog flush after its next PD, and its queue is
  // offered again once the watchdog's flush has been taken.
  //
  // Every port of the arbiter is driven from flops, because the watchdog and the
  // queue manager sit in other layout units. The watchdog's request is registered
  // before it is offered, and its take and done reach it a cycle after the queue
  // manager's. The next offer is already on the port while a flush runs, so it can
  // be taken in the cycle of the done. It can still change until the port is free.
  // A pass request in its first cycle goes behind a registered watchdog request,
  // which was raised a cycle earlier. Otherwise the registration cycle would let a
  // later pass overtake the watchdog on a free port.
  logic               rx_outstanding_q;  // a flush was taken and its done has not come
  logic               rx_owner_wd_q;  // the outstanding or last flush is the watchdog's
  logic               rx_hold_q;  // an offer was on the free port and not taken
  logic               rx_hold_wd_q;  // the held offer is the watchdog's
  logic               rx_req_asked_q;  // the pass asked in the cycle before
  logic               wd_req_q;  // the watchdog's flush waits for its take
  logic [QUEUE_W-1:0] wd_qid_q;
  logic               wd_taken_q;
  logic               wd_done_q;
  logic [QUEUE_W-1:0] wd_done_qid_q;
  logic               rx_free;
  logic               offer_wd;
  logic               rx_fire;
  logic               wd_taken;

  assign rx_free = !rx_outstanding_q || rx_flush_done_valid;
  assign rx_flush_yield = wd_req_q && rx_outstanding_q && !rx_owner_wd_q;
  assign rx_req_yielded = rx_flush_done_valid && rx_flush_done_more && !rx_owner_wd_q;
  assign offer_wd = rx_hold_q ? rx_hold_wd_q :
      (wd_req_q && (!rx_req_valid || !rx_owner_wd_q || !rx_req_asked_q));

  assign rx_flush_valid = wd_req_q || rx_req_valid;
  assign rx_flush_qid = offer_wd ? wd_qid_q : (pass_base_q + QUEUE_W'(rx_issued_q));
  assign rx_fire = rx_flush_valid && rx_flush_ready;
  assign wd_taken = rx_fire && offer_wd;
  assign rx_req_ready = rx_fire && !offer_wd;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_outstanding_q <= 1'b0;
      rx_owner_wd_q    <= 1'b0;
      rx_hold_q        <= 1'b0;
      rx_hold_wd_q     <= 1'b0;
      rx_req_asked_q   <= 1'b0;
      rx_resume_q      <= 1'b0;
      wd_req_q         <= 1'b0;
      wd_qid_q         <= '0;
      wd_taken_q       <= 1'b0;
      wd_done_q        <= 1'b0;
      wd_done_qid_q    <= '0;
    end else begin
      if (wd_taken || !wd_req_q) rx_resume_q <= 1'b0;
      else if (rx_req_yielded) rx_resume_q <= 1'b1;

      // The request is still high in the cycle of its registered take.
      wd_req_q   <= wd_flush_valid && !wd_taken_q && !wd_taken;
      wd_taken_q <= wd_taken;
      if (wd_flush_valid) wd_qid_q <= wd_flush_qid;

      rx_hold_q <= rx_flush_valid && !rx_flush_ready && rx_free;
      if (rx_flush_valid) rx_hold_wd_q <= offer_wd;
      rx_req_asked_q <= rx_req_valid;

      if (rx_fire) begin
        rx_outstanding_q <= 1'b1;
        rx_owner_wd_q    <= offer_wd;
      end else if (rx_flush_done_valid) begin
        rx_outstanding_q <= 1'b0;
      end

      wd_done_q <= rx_flush_done_valid && rx_owner_wd_q;
      if (rx_flush_done_valid) wd_done_qid_q <= rx_flush_done_qid;
    end
  end

  assign wd_flush_ready = wd_taken_q;
  assign wd_flush_done_valid = wd_done_q;
  assign wd_flush_done_qid = wd_done_qid_q;
  assign rx_req_done = rx_flush_done_valid && !rx_owner_wd_q && !rx_flush_done_more;

`ifndef SYNTHESIS
  // ASSERTIONS
  logic [QUEUE_W-1:0] rx_taken_qid;
  logic [QUEUE_W-1:0] tx_taken_qid;
  logic               tx_outstanding;
  logic [  FUNCS-1:0] active_before;
  logic [  FUNCS-1:0] swept_before;

  always_ff @(posedge clk) begin
    active_before <= active_q;
    swept_before  <= swept_q;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_taken_qid   <= '0;
      tx_taken_qid   <= '0;
      tx_outstanding <= 1'b0;
    end else begin
      if (rx_fire) rx_taken_qid <= rx_flush_qid;
      if (tx_fire) begin
        tx_taken_qid   <= tx_flush_qid;
        tx_outstanding <= 1'b1;
      end else if (tx_flush_done_valid) begin
        tx_outstanding <= 1'b0;
      end
    end
  end

  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      start_valid |-> ((32'(start_func) < FUNCS) && !active_q[IDX_W'(start_func)]));

  // Each RX requester is taken after at most one flush of the other requester, the one
  // running at its first offer or one taken during the wait, and two take bounds of free
  // port. The watchdog waits for a pass flush only until that flush yields, which takes
  // the queue manager one PD read. The first PD of a flush waits for the release path's
  // room, which returns once the reclaim walker has freed at most four maximum chains,
  // and then for at most 16 cycles of the PD read port.
  localparam int unsigned RX_TAKE_MAX = CFG.hosts + 2;  // queue manager take bound
  localparam int unsigned RX_FREE_WAIT_MAX = 2 * RX_TAKE_MAX;
  localparam int unsigned RX_YIELD_MAX = 4 * MAX_FRAME_CELLS + 24;
  localparam int unsigned YIELD_W = $clog2(RX_YIELD_MAX + 1);
  localparam int unsigned WINDOW_W = $clog2(RX_FREE_WAIT_MAX + 1);

  logic [WINDOW_W-1:0] wd_free_wait;  // free-port cycles since the watchdog's first offer
  logic [WINDOW_W-1:0] pass_free_wait;
  logic [ YIELD_W-1:0] wd_busy_wait;  // cycles behind a pass flush since then
  logic [         1:0] wd_other;  // pass flushes running at the first offer or taken since
  logic [         1:0] pass_other;
  logic                wd_asking;  // the watchdog's request, up to the queue manager's take
  logic                wd_waiting;
  logic                pass_waiting;
  logic [         1:0] wd_other_next;
  logic [         1:0] pass_other_next;

  assign wd_asking = wd_flush_valid && !wd_taken_q;

  // A requester that rises behind a running flush of the other one counts it
  assign wd_other_next = wd_waiting ? wd_other :
      2'(rx_outstanding_q && !rx_owner_wd_q && !rx_flush_done_valid);
  assign pass_other_next = pass_waiting ? pass_other :
      2'(rx_outstanding_q && rx_owner_wd_q && !rx_flush_done_valid);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wd_waiting     <= 1'b0;
      pass_waiting   <= 1'b0;
      wd_free_wait   <= '0;
      pass_free_wait <= '0;
      wd_busy_wait   <= '0;
      wd_other       <= '0;
      pass_other     <= '0;
    end else begin
      wd_waiting <= wd_asking && !wd_taken;
      if (!wd_asking || wd_taken) begin
        wd_free_wait <= '0;
        wd_busy_wait <= '0;
        wd_other     <= '0;
      end else begin
        if (rx_free && (wd_free_wait != '1)) wd_free_wait <= wd_free_wait + 1'b1;
        if (!rx_free && (wd_busy_wait != '1)) wd_busy_wait <= wd_busy_wait + 1'b1;
        wd_other <= (wd_other_next != '1) ? wd_other_next + 2'(rx_req_ready) : wd_other_next;
      end
      pass_waiting <= rx_req_valid && !rx_req_ready;
      if (!rx_req_valid || rx_req_ready) begin
        pass_free_wait <= '0;
        pass_other     <= '0;
      end else begin
        if (rx_free && (pass_free_wait != '1)) pass_free_wait <= pass_free_wait + 1'b1;
        pass_other <= (pass_other_next != '1) ? pass_other_next + 2'(wd_taken) : pass_other_next;
      end
    end
  end

  a_wd_flush_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      (32'(wd_free_wait) < RX_FREE_WAIT_MAX) && (32'(wd_busy_wait) <= RX_YIELD_MAX)
      && (wd_other <= 2'd1));

  a_pass_flush_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      (32'(pass_free_wait) < RX_FREE_WAIT_MAX) && (pass_other <= 2'd1));

  // An offer stays on the port until it is taken
  a_rx_offer_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      (rx_flush_valid && !rx_flush_ready && rx_free) |=> (rx_flush_valid && $stable(
      rx_flush_qid
  ) && (offer_wd == $past(
      offer_wd
  ))));

  // With both waiting, the requester that did not own the last flush is taken next
  a_rx_turns :
  assert property (@(posedge clk) disable iff (!rst_n)
      (rx_fire && wd_req_q && rx_req_valid && rx_req_asked_q && !rx_hold_q)
      |-> (offer_wd == !rx_owner_wd_q));

  // A pass request that rose after the watchdog's waits behind it
  a_rx_wd_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      (wd_req_q && rx_req_valid && !rx_req_asked_q && !rx_hold_q) |-> offer_wd);

  // A yielded pass flush hands the port to the watchdog, and its queue comes back
  a_rx_yield_to_wd :
  assert property (@(posedge clk) disable iff (!rst_n) rx_req_yielded |-> offer_wd);

  a_rx_resume_same :
  assert property (@(posedge clk) disable iff (!rst_n)
      rx_req_yielded |-> (pass_base_q + QUEUE_W'(rx_issued_q - 1'b1) == rx_flush_done_qid));

  c_rx_yield :
  cover property (@(posedge clk) disable iff (!rst_n) rx_req_yielded && wd_taken);

  c_rx_turn_held :
  cover property (@(posedge clk) disable iff (!rst_n)
      rx_hold_q && wd_req_q && rx_req_valid && !rx_flush_ready);

  a_tx_flush_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      (tx_flush_valid && !tx_flush_ready) |=> (tx_flush_valid && $stable(
      tx_flush_qid
  )));

  a_wd_flush_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      (wd_flush_valid && !wd_flush_ready) |=> (wd_flush_valid && $stable(
      wd_flush_qid
  )));

  a_rx_one_flush :
  assert property (@(posedge clk) disable iff (!rst_n)
      rx_fire |-> (!rx_outstanding_q || rx_flush_done_valid));

  a_rx_done_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      rx_flush_done_valid |-> (rx_outstanding_q && (rx_flush_done_qid == rx_taken_qid)));

  a_tx_done_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      tx_flush_done_valid |-> (tx_outstanding && (tx_flush_done_qid == tx_taken_qid)));

  a_sweep_one :
  assert property (@(posedge clk) disable iff (!rst_n) sweep_valid |-> $past(!sweep_busy_q));

  a_sweep_done_expected :
  assert property (@(posedge clk) disable iff (!rst_n) sweep_done |-> sweep_busy_q);

  a_sweep_of_active :
  assert property (@(posedge clk) disable iff (!rst_n) sweep_busy_q |-> active_q[sweep_idx_q]);

  a_pass_of_active :
  assert property (@(posedge clk) disable iff (!rst_n)
      (pass_state != PASS_IDLE) |-> active_q[pass_idx_q]);

  a_done_falls :
  assert property (@(posedge clk) disable iff (!rst_n)
      done_valid |=> (active_before[IDX_W'(done_func)] && !active_q[IDX_W'(done_func)]));

  a_done_swept :
  assert property (@(posedge clk) disable iff (!rst_n)
      done_valid |-> swept_before[IDX_W'(done_func)]);

  a_flags_of_active :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((swept_q | todo_q | waiting_q) & ~active_q) == '0);

  a_rise_on_start :
  assert property (@(posedge clk) disable iff (!rst_n) (active_q & ~active_before) == '0 || $past(
      start_valid
  ));
`endif

endmodule
