// RX read engine: per-host contexts that walk, read and release dequeued frames.
module hum_read_engine
  import hum_pkg::*;
#(
    parameter hum_cfg_t CFG = HUM_CFG_LARGE,
    parameter type deq_t = hum_pkg::qm_deq_t,
    parameter type walk_t = hum_pkg::cb_walk_t,
    parameter type walk_rsp_t = hum_pkg::cb_walk_rsp_t,
    parameter type rd_t = hum_pkg::cb_rd_t,
    parameter type rd_rsp_t = hum_pkg::cb_rd_rsp_t,
    parameter type copy_t = hum_pkg::cb_copy_t,
    parameter type chain_t = hum_pkg::cb_chain_t,
    parameter type rel_t = hum_pkg::acct_copy_t,
    parameter type hr_t = hum_pkg::acct_hr_t,
    parameter type beat_t = hum_pkg::rx_beat_t
) (
    input logic clk,
    input logic rst_n,

    // QUEUE MANAGER
    input  logic                 deq_valid,
    output logic                 deq_ready,
    input  deq_t                 deq,
    output logic [CFG.hosts-1:0] slot_free,
    output logic                 flush_room, // room for one more flushed PD

    // FUNCTION-LEVEL RESET
    input  logic [CFG.functions-1:0] flr,            // functions whose waiting frames are dropped
    input  logic [    CFG.hosts-1:0] link_drop,      // hosts whose waiting frames are dropped
    input  logic [       FUNC_W-1:0] inflight_func,  // function asked about
    output logic [    CFG.hosts-1:0] inflight_hit,   // a frame of it is held or in flight

    // FRAMES BEING READ
    output logic [CFG.hosts-1:0] held_valid,  // started, headroom charge not yet returned
    output hr_t [CFG.hosts-1:0] held_hr,
    output logic [CFG.hosts-1:0][NCELL_W-1:0] held_left,  // cells not yet read
    output logic [CFG.hosts-1:0][CELL_W-1:0] held_head,
    output logic [CFG.hosts-1:0][CFG.egress_frames-1:0] hr_entries,  // frames with a charge

    // LOSSLESS OCCUPANCY OF STOPPED FRAMES
    output logic stall_valid,
    output hr_t  stall,

    // CELL BUFFER WALK
    output logic      walk_valid,
    input  logic      walk_ready,
    output walk_t     walk,
    input  logic      walk_rsp_valid,
    input  walk_rsp_t walk_rsp,

    // CELL BUFFER READ
    output logic    rd_valid,
    input  logic    rd_ready,
    output rd_t     rd,
    input  logic    rd_rsp_valid,
    // The response last flag is not used because the read pipeline carries its own.
    /* verilator lint_off UNUSEDSIGNAL */
    input  rd_rsp_t rd_rsp,
    /* verilator lint_on UNUSEDSIGNAL */

    // CELL BUFFER COPY ENDS AND RECLAIM
    output logic   copy_valid,
    input  logic   copy_ready,
    output copy_t  copy,
    input  logic   copy_rsp_valid,
    input  logic   copy_rsp_last,
    input  logic   copy_rsp_hr,
    output logic   rcl_rd_valid,
    input  logic   rcl_rd_ready,
    output chain_t rcl_rd,
    output logic   rcl_rd_held,    // the chain's cells are still in the accounts
    input  logic   rcl_held_done,  // the walker freed the last cell of a held chain
    input  logic   rcl_last_held_done,  // the same for the chain of a held last copy end

    // COPIES REFUSED AT ADMISSION
    input  logic  adm_end_valid,
    output logic  adm_end_ready,
    input  copy_t adm_end,
    input  hr_t   adm_end_hr,

    // ACCOUNTS
    output logic rel_valid,
    output rel_t rel,
    output logic rel_stall_out,  // the release leaves lossless occupancy alone
    output logic hr_rel_valid,
    output hr_t  hr_rel,

    // CELLS RELEASED FROM THE ACCOUNTS AND NOT YET WITH THE WALKER
    output logic [CNT_W-1:0] reclaim_cells,

    // PCIE CREDIT OF DISCARDED FRAMES
    output logic               pcie_refund_valid,
    output logic [ HOST_W-1:0] pcie_refund_host,
    output logic [NCELL_W-1:0] pcie_refund_cells,

    // DISCARDS OF LINK DROP MODE
    output logic [CFG.hosts-1:0]              link_discard_valid,
    output logic [CFG.hosts-1:0][QUEUE_W-1:0] link_discard_qid,
    output logic [CFG.hosts-1:0][  LEN_W-1:0] link_discard_len,

    // HOST EGRESS
    output logic  [CFG.hosts-1:0] egress_valid,
    output beat_t                 egress_beat,      // shared by every host
    input  logic  [CFG.hosts-1:0] egress_pop,
    input  logic  [CFG.hosts-1:0] egress_frame_end
);

  localparam int unsigned HOSTS = CFG.hosts;
  localparam int unsigned HOST_IDX_W = (HOSTS > 1) ? $clog2(HOSTS) : 1;
  localparam int unsigned SLOT_CNT_W = $clog2(CFG.egress_frames + 1);
  localparam int unsigned FUNC_IDX_W = $clog2(CFG.functions);

  // Must cover the link queue depth of the contexts.
  localparam int unsigned LINK_IDX_W = $clog2(CB_RD_LAT + 5 + 4);

  // Host and link entry of a replicated read copy
  typedef struct packed {
    logic [HOST_IDX_W-1:0] host;
    logic [LINK_IDX_W-1:0] idx;
  } tag_t;

  // Read metadata carried alongside the cell buffer latency
  typedef struct packed {
    logic [HOST_IDX_W-1:0] host;
    logic                  last;
    rx_side_t              side;
  } flight_t;

  // DEQUEUE ROUTING
  logic                     live;  // out of reset
  logic                     deq_take;
  logic                     discard_valid;
  logic                     discard_ready;
  logic    [     HOSTS-1:0] push_valid;

  // CONTEXTS
  logic    [     HOSTS-1:0] walk_req;
  logic    [    CELL_W-1:0] walk_ptr                                                    [    HOSTS];
  logic    [     HOSTS-1:0] walk_take;
  logic    [     HOSTS-1:0] walk_held;
  logic    [     HOSTS-1:0] walk_rsp_mine;
  logic    [     HOSTS-1:0] rd_req;
  logic    [    CELL_W-1:0] rd_ptr                                                      [    HOSTS];
  logic    [     HOSTS-1:0] rd_last;
  logic    [     HOSTS-1:0] rd_drop;
  deq_t                     rd_pd                                                       [    HOSTS];
  logic    [     HOSTS-1:0] rd_take;
  logic    [     HOSTS-1:0] slot_drop;
  logic    [LINK_IDX_W-1:0] link_idx                                                    [    HOSTS];
  logic    [     HOSTS-1:0] outcome_mine;
  logic    [     HOSTS-1:0] retire_req;
  rel_t                     retire_rel                                                  [    HOSTS];
  logic    [     HOSTS-1:0] retire_stall_out;
  logic    [     HOSTS-1:0] retire_take;
  logic    [    COPY_W-1:0] held_copies                                                 [    HOSTS];
  logic    [     HOSTS-1:0] query_req;
  logic    [     HOSTS-1:0] query_take;
  logic    [     HOSTS-1:0] stall_req;
  hr_t                      stall_hr                                                    [    HOSTS];
  logic    [     HOSTS-1:0] stall_take;

  // STOPPED FRAMES
  logic                     query_valid;
  logic                     query_ready;
  copy_t                    query;
  logic                     query_load;
  logic                     charge_valid;
  logic    [    CELL_W-1:0] charge_head;

  // RETIRE ARBITER
  logic    [     HOSTS-1:0] retire_grant;
  logic                     retire_grant_valid;
  logic    [HOST_IDX_W-1:0] retire_grant_index;
  logic                     retire_ready;
  logic                     outcome_valid;
  tag_t                     outcome_tag;

  // WALK ARBITER
  logic    [     HOSTS-1:0] walk_arb_req;
  logic    [     HOSTS-1:0] walk_grant;
  logic                     walk_grant_valid;
  logic    [HOST_IDX_W-1:0] walk_grant_index;
  logic                     walk_hold;  // a walk was offered and not taken
  logic    [     HOSTS-1:0] walk_hold_mask;

  // READ ARBITER
  logic                     read_end_room;
  logic                     discard_room;
  logic    [     HOSTS-1:0] rd_cand;
  logic    [     HOSTS-1:0] rd_arb_req;
  logic    [     HOSTS-1:0] rd_grant;
  logic                     rd_grant_valid;
  logic    [HOST_IDX_W-1:0] rd_grant_index;
  logic                     rd_hold;
  logic    [     HOSTS-1:0] rd_hold_mask;
  deq_t                     rd_sel_pd;
  logic                     rd_handshake;
  logic                     drop_handshake;
  logic                     read_end_valid;
  deq_t                     read_end;
  tag_t                     read_end_tag;

  // READ PIPELINE
  logic    [ CB_RD_LAT-1:0] flight_valid;
  flight_t                  flight                                                      [CB_RD_LAT];
  flight_t                  flight_issue;
  flight_t                  flight_out;
  logic    [CELL_SHIFT-1:0] tail_bytes;  // bytes of the last cell, zero for a full cell

  // DEQUEUE ROUTING
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) live <= 1'b0;
    else live <= 1'b1;
  end

  // Slot credits held by the queue manager guarantee room in the PD queue of every
  // context, and a flushed PD is read only against room in the discard queue.
  assign deq_ready = live && (discard_ready || !deq.discard);
  assign deq_take = deq_valid && deq_ready;
  assign discard_valid = deq_valid && deq.discard && live;

  always_comb begin
    for (int unsigned h = 0; h < HOSTS; h++) begin
      push_valid[h] = deq_take && !deq.discard && (32'(deq.out) == h);
    end
  end

  // CONTEXTS
  // A host link in drop mode discards its waiting frames as an FLR of each of its
  // functions would.
  for (genvar h = 0; h < HOSTS; h++) begin : g_context
    logic [CFG.functions-1:0] context_drop;

    always_comb begin
      context_drop = flr;
      for (int unsigned l = 0; l < CFG.funcs_per_host; l++) begin
        if (link_drop[h]) context_drop[h*CFG.funcs_per_host+l] = 1'b1;
      end
    end

    assign walk_rsp_mine[h] = walk_rsp_valid && (32'(walk_rsp.tag) == h);
    assign walk_take[h] = walk_grant[h] && walk_ready;
    assign walk_held[h] = walk_hold && walk_hold_mask[h];
    assign rd_take[h] = rd_grant[h] && (rd_ready || rd_drop[h]);
    assign outcome_mine[h] = outcome_valid && (32'(outcome_tag.host) == h);
    assign retire_take[h] = retire_grant[h] && retire_ready;

    hum_re_context #(
        .CFG       (CFG),
        .deq_t     (deq_t),
        .rel_t     (rel_t),
        .hr_t      (hr_t),
        .LINK_IDX_W(LINK_IDX_W)
    ) u_context (
        .clk             (clk),
        .rst_n           (rst_n),
        .push_valid      (push_valid[h]),
        .push_pd         (deq),
        .flr             (context_drop),
        .link_drop       (link_drop[h]),
        .walk_req        (walk_req[h]),
        .walk_ptr        (walk_ptr[h]),
        .walk_take       (walk_take[h]),
        .walk_held       (walk_held[h]),
        .walk_rsp_mine   (walk_rsp_mine[h]),
        .walk_next       (walk_rsp.next),
        .rd_req          (rd_req[h]),
        .rd_drop         (rd_drop[h]),
        .rd_ptr          (rd_ptr[h]),
        .rd_last         (rd_last[h]),
        .rd_pd           (rd_pd[h]),
        .rd_take         (rd_take[h]),
        .slot_drop       (slot_drop[h]),
        .egress_pop      (egress_pop[h]),
        .egress_frame_end(egress_frame_end[h]),
        .link_idx        (link_idx[h]),
        .outcome_valid   (outcome_mine[h]),
        .outcome_idx     (outcome_tag.idx),
        .retire_valid    (retire_req[h]),
        .retire_rel      (retire_rel[h]),
        .retire_stall_out(retire_stall_out[h]),
        .retire_take     (retire_take[h]),
        .inflight_func   (inflight_func),
        .inflight_hit    (inflight_hit[h]),
        .held_valid      (held_valid[h]),
        .held_hr         (held_hr[h]),
        .held_left       (held_left[h]),
        .held_head       (held_head[h]),
        .held_copies     (held_copies[h]),
        .query_req       (query_req[h]),
        .query_take      (query_take[h]),
        .charge_valid    (charge_valid),
        .charge_head     (charge_head),
        .stall_req       (stall_req[h]),
        .stall_hr        (stall_hr[h]),
        .stall_take      (stall_take[h]),
        .hr_entries      (hr_entries[h])
    );
  end

  // STOPPED FRAMES
  // Requests of stopped links are rare and each is made once per frame, so the lowest
  // host goes first. A copy count question is registered before the release unit takes
  // it, and an occupancy release goes straight to the accounts.
  logic                  query_any;
  logic [HOST_IDX_W-1:0] query_host;
  logic                  stall_any;
  logic [HOST_IDX_W-1:0] stall_host;

  always_comb begin
    query_any  = 1'b0;
    query_host = '0;
    stall_any  = 1'b0;
    stall_host = '0;
    for (int h = HOSTS - 1; h >= 0; h--) begin
      if (query_req[h]) begin
        query_any  = 1'b1;
        query_host = HOST_IDX_W'(h);
      end
      if (stall_req[h]) begin
        stall_any  = 1'b1;
        stall_host = HOST_IDX_W'(h);
      end
    end
  end

  assign query_load = !query_valid || query_ready;

  always_comb begin
    for (int unsigned h = 0; h < HOSTS; h++) begin
      query_take[h] = query_load && query_any && (query_host == HOST_IDX_W'(h));
      stall_take[h] = stall_any && (stall_host == HOST_IDX_W'(h));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      query_valid <= 1'b0;
      stall_valid <= 1'b0;
    end else begin
      if (query_load) query_valid <= query_any;
      stall_valid <= stall_any;
    end
  end

  // A question counts no end, so the count and its flags stay as they are.
  always_ff @(posedge clk) begin
    if (query_load) begin
      query        <= '0;
      query.head   <= held_head[query_host];
      query.ncells <= held_hr[query_host].ncells;
      query.copies <= held_copies[query_host];
    end
    stall <= stall_hr[stall_host];
  end

  // RETIRE ARBITER
  // Several hosts can end frames in one cycle. Their entries wait in the link queues
  // and retire one per cycle.
  hum_rr_arb #(
      .N(HOSTS)
  ) u_retire_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (retire_req),
      .accept     (retire_grant_valid && retire_ready),
      .grant      (retire_grant),
      .grant_valid(retire_grant_valid),
      .grant_index(retire_grant_index)
  );

  // WALK ARBITER
  // An offer that was not taken is repeated to the same context, so the payload
  // holds until the handshake.
  assign walk_arb_req = walk_hold ? (walk_req & walk_hold_mask) : walk_req;

  hum_rr_arb #(
      .N(HOSTS)
  ) u_walk_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (walk_arb_req),
      .accept     (walk_valid && walk_ready),
      .grant      (walk_grant),
      .grant_valid(walk_grant_valid),
      .grant_index(walk_grant_index)
  );

  assign walk_valid = walk_grant_valid;

  always_comb begin
    walk     = '0;
    walk.ptr = walk_ptr[walk_grant_index];
    walk.tag = HOST_W'(walk_grant_index);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_hold      <= 1'b0;
      walk_hold_mask <= '0;
    end else begin
      walk_hold      <= walk_valid && !walk_ready;
      walk_hold_mask <= walk_grant;
    end
  end

  // READ ARBITER
  // A context with a last cell ready waits while the read-end queue is full, and a
  // discard also waits for a chain slot in the release unit.
  assign rd_cand = rd_req & ~(rd_last &{HOSTS{!read_end_room}}) &
      ~(rd_drop &{HOSTS{!discard_room}});
  assign rd_arb_req = rd_hold ? (rd_cand & rd_hold_mask) : rd_cand;

  hum_rr_arb #(
      .N(HOSTS)
  ) u_read_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (rd_arb_req),
      .accept     (rd_handshake || drop_handshake),
      .grant      (rd_grant),
      .grant_valid(rd_grant_valid),
      .grant_index(rd_grant_index)
  );

  // A granted drop takes no cell buffer cycle.
  assign rd_valid = rd_grant_valid && !rd_drop[rd_grant_index];
  assign drop_handshake = rd_grant_valid && rd_drop[rd_grant_index];
  assign rd_sel_pd = rd_pd[rd_grant_index];
  assign rd_handshake = rd_valid && rd_ready;

  always_comb begin
    rd      = '0;
    rd.ptr  = rd_ptr[rd_grant_index];
    rd.tag  = HOST_W'(rd_grant_index);
    rd.last = rd_last[rd_grant_index];
    rd.free = (rd_sel_pd.pd.copies <= COPY_W'(1));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_hold      <= 1'b0;
      rd_hold_mask <= '0;
    end else begin
      rd_hold      <= rd_valid && !rd_ready;
      rd_hold_mask <= rd_grant;
    end
  end

  // READ PIPELINE
  always_comb begin
    flight_issue.host        = rd_grant_index;
    flight_issue.last        = rd_last[rd_grant_index];
    flight_issue.side.func   = queue_func(CFG, rd_sel_pd.qid);
    flight_issue.side.tclass = queue_class(CFG, rd_sel_pd.qid);
    flight_issue.side.len    = rd_sel_pd.pd.len;
    flight_issue.side.ecn    = rd_sel_pd.pd.ecn;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flight_valid <= '0;
    end else begin
      flight_valid <= {flight_valid[CB_RD_LAT-2:0], rd_handshake};
    end
  end

  always_ff @(posedge clk) begin
    flight[0] <= flight_issue;
    for (int unsigned s = 1; s < CB_RD_LAT; s++) begin
      flight[s] <= flight[s-1];
    end
  end

  // EGRESS BEATS
  assign flight_out = flight[CB_RD_LAT-1];
  assign tail_bytes = flight_out.side.len[CELL_SHIFT-1:0];

  always_comb begin
    for (int unsigned h = 0; h < HOSTS; h++) begin
      egress_valid[h] = rd_rsp_valid && (32'(flight_out.host) == h);
    end
  end

  always_comb begin
    egress_beat      = '0;
    egress_beat.data = rd_rsp.data;
    egress_beat.last = flight_out.last;
    egress_beat.side = flight_out.side;
    for (int unsigned b = 0; b < KEEP_W; b++) begin
      egress_beat.keep[b] = !flight_out.last || (tail_bytes == '0) || (b < 32'(tail_bytes));
    end
  end

  // SLOT RETURNS
  // A discarded PD owes its slot once it has left its context. The return waits for
  // a cycle without a frame end on that host, so at most one slot leaves per host and
  // cycle.
  for (genvar h = 0; h < HOSTS; h++) begin : g_slot
    logic [SLOT_CNT_W-1:0] owed;

    assign slot_free[h] = egress_frame_end[h] || (owed != '0);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        owed <= '0;
      end else if (slot_drop[h]) begin
        if (owed == '0 || egress_frame_end[h]) owed <= owed + 1'b1;
      end else if (owed != '0 && !egress_frame_end[h]) begin
        owed <= owed - 1'b1;
      end
    end

`ifndef SYNTHESIS
    a_owed_range :
    assert property (@(posedge clk) disable iff (!rst_n) owed <= SLOT_CNT_W'(CFG.egress_frames));
`endif
  end

  // PCIE REFUND
  // The grant engine took a discarded frame's cells from its host's credit at
  // commit, and no DMA return will follow for a frame that never leaves.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pcie_refund_valid <= 1'b0;
      pcie_refund_host  <= '0;
      pcie_refund_cells <= '0;
    end else begin
      pcie_refund_valid <= drop_handshake;
      if (drop_handshake) begin
        pcie_refund_host  <= HOST_W'(rd_grant_index);
        pcie_refund_cells <= cells_of_len(rd_sel_pd.pd.len);
      end
    end
  end

  // DISCARDS OF LINK DROP MODE
  // A discard of a function not in FLR was made by link drop mode. Its grant took
  // an RX descriptor that no DMA will use, so the event also returns it.
  logic link_event;

  assign link_event = drop_handshake && !flr[FUNC_IDX_W'(queue_func(CFG, rd_sel_pd.qid))];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      link_discard_valid <= '0;
    end else begin
      for (int unsigned h = 0; h < HOSTS; h++) begin
        link_discard_valid[h] <= link_event && (rd_grant_index == HOST_IDX_W'(h));
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned h = 0; h < HOSTS; h++) begin
      link_discard_qid[h] <= rd_sel_pd.qid;
      link_discard_len[h] <= rd_sel_pd.pd.len;
    end
  end

  // RELEASE PATH
  // A replicated copy ends its count on the cell buffer at once, so its cells are
  // freed without waiting for the host. A unicast copy that holds headroom returns
  // it as its last cell is read, which is when its cells are free.
  assign read_end_valid = (rd_handshake && rd.last && (!rd.free || rd_sel_pd.pd.hr_frame)) ||
      drop_handshake;

  always_comb begin
    read_end          = rd_sel_pd;
    read_end.discard  = drop_handshake;
    read_end_tag.host = rd_grant_index;
    read_end_tag.idx  = link_idx[rd_grant_index];
  end

  hum_re_release #(
      .CFG    (CFG),
      .deq_t  (deq_t),
      .copy_t (copy_t),
      .chain_t(chain_t),
      .rel_t  (rel_t),
      .hr_t   (hr_t),
      .tag_t  (tag_t)
  ) u_release (
      .clk               (clk),
      .rst_n             (rst_n),
      .read_end_valid    (read_end_valid),
      .read_end          (read_end),
      .read_end_tag      (read_end_tag),
      .read_end_room     (read_end_room),
      .discard_valid     (discard_valid),
      .discard_ready     (discard_ready),
      .discard           (deq),
      .discard_room      (discard_room),
      .flush_room        (flush_room),
      .copy_valid        (copy_valid),
      .copy_ready        (copy_ready),
      .copy              (copy),
      .copy_rsp_valid    (copy_rsp_valid),
      .copy_rsp_last     (copy_rsp_last),
      .copy_rsp_hr       (copy_rsp_hr),
      .query_valid       (query_valid),
      .query_ready       (query_ready),
      .query             (query),
      .charge_valid      (charge_valid),
      .charge_head       (charge_head),
      .adm_end_valid     (adm_end_valid),
      .adm_end_ready     (adm_end_ready),
      .adm_end           (adm_end),
      .adm_end_hr        (adm_end_hr),
      .rcl_rd_valid      (rcl_rd_valid),
      .rcl_rd_ready      (rcl_rd_ready),
      .rcl_rd            (rcl_rd),
      .rcl_rd_held       (rcl_rd_held),
      .rcl_held_done     (rcl_held_done),
      .rcl_last_held_done(rcl_last_held_done),
      .outcome_valid     (outcome_valid),
      .outcome_tag       (outcome_tag),
      .retire_valid      (retire_grant_valid),
      .retire_ready      (retire_ready),
      .retire            (retire_rel[retire_grant_index]),
      .retire_stall_out  (retire_stall_out[retire_grant_index]),
      .rel_valid         (rel_valid),
      .rel               (rel),
      .rel_stall_out     (rel_stall_out),
      .hr_rel_valid      (hr_rel_valid),
      .hr_rel            (hr_rel),
      .reclaim_cells     (reclaim_cells)
  );

`ifndef SYNTHESIS
  // ASSERTIONS
  a_deq_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      (deq_valid && !deq_ready) |=> (deq_valid && $stable(
      deq
  )));

  a_deq_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      deq_valid |-> (deq.pd.len != '0) &&
      (32'(deq.pd.len) <= ((2 ** NCELL_W) - 1) * CELL_BYTES));

  a_deq_output :
  assert property (@(posedge clk) disable iff (!rst_n)
      (deq_valid && !deq.discard) |-> (32'(deq.out) < HOSTS));

  a_walk_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      (walk_valid && !walk_ready) |=> (walk_valid && $stable(
      walk
  )));

  a_rd_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      (rd_valid && !rd_ready) |=> (rd_valid && $stable(
      rd
  )));

  a_rd_rsp_timing :
  assert property (@(posedge clk) disable iff (!rst_n) rd_rsp_valid == flight_valid[CB_RD_LAT-1]);

  // Responses carry the tag of the read that is due, so per-host data stays in order.
  a_rd_rsp_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_rsp_valid |-> (32'(rd_rsp.tag) == 32'(flight_out.host)));

  a_walk_rsp_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
      walk_rsp_valid |-> (32'(walk_rsp.tag) < HOSTS));

  // A copy is released at most once, and only after it was dequeued.
  logic [15:0] rel_owed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) rel_owed <= '0;
    else rel_owed <= rel_owed + 16'(deq_take) - 16'(rel_valid);
  end

  a_rel_owed :
  assert property (@(posedge clk) disable iff (!rst_n) rel_valid |-> (rel_owed != '0));

  a_slot_free_known :
  assert property (@(posedge clk) disable iff (!rst_n) (egress_frame_end & ~egress_pop) == '0);
`endif

endmodule
