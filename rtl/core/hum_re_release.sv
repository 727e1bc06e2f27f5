// Copy ends of the read engine: copy counts, discarded chains and account releases.
module hum_re_release
  import hum_pkg::*;
#(
    parameter hum_cfg_t CFG = HUM_CFG_LARGE,
    parameter type deq_t = hum_pkg::qm_deq_t,
    parameter type copy_t = hum_pkg::cb_copy_t,
    parameter type chain_t = hum_pkg::cb_chain_t,
    parameter type rel_t = hum_pkg::acct_copy_t,
    parameter type hr_t = hum_pkg::acct_hr_t,
    parameter type tag_t = logic  // host and link entry of a read copy
) (
    input logic clk,
    input logic rst_n,

    // READ ENDS
    input  logic read_end_valid,  // last cell read of a replicated or headroom copy, or a drop
    input  deq_t read_end,
    input  tag_t read_end_tag,
    output logic read_end_room,

    // DISCARDS
    input  logic discard_valid,
    output logic discard_ready,
    input  deq_t discard,

    // ROOM FOR DISCARDED CHAINS
    output logic discard_room,  // a read context may discard one PD
    output logic flush_room,    // the queue manager may read one more flushed PD

    // COPY COUNT QUESTIONS OF STOPPED LINKS
    input  logic               query_valid,
    output logic               query_ready,
    input  copy_t              query,         // count of zero
    output logic               charge_valid,  // an end found its frame's charge held
    output logic  [CELL_W-1:0] charge_head,

    // COPIES REFUSED AT ADMISSION
    input  logic  adm_end_valid,
    output logic  adm_end_ready,
    input  copy_t adm_end,
    input  hr_t   adm_end_hr,

    // CELL BUFFER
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

    // COPY COUNTS OF READ COPIES
    output logic outcome_valid,
    output tag_t outcome_tag,

    // COPIES THAT LEFT THE LINK
    input  logic retire_valid,
    output logic retire_ready,
    input  rel_t retire,
    input  logic retire_stall_out, // its lossless occupancy left with drop mode

    // ACCOUNTS
    output logic rel_valid,
    output rel_t rel,
    output logic rel_stall_out,
    output logic hr_rel_valid,
    output hr_t  hr_rel,

    // CELLS RELEASED FROM THE ACCOUNTS AND NOT YET WITH THE WALKER
    output logic [CNT_W-1:0] reclaim_cells
);

  localparam int unsigned END_DEPTH = 4;
  localparam int unsigned END_CNT_W = $clog2(END_DEPTH + 1);
  localparam int unsigned PEND_DEPTH = 8;
  localparam int unsigned PEND_CNT_W = $clog2(PEND_DEPTH + 1);
  localparam int unsigned HR_DEPTH = 2;
  localparam int unsigned HR_CNT_W = $clog2(HR_DEPTH + 1);

  // Discarded unicast chains wait here for the reclaim walker. A slot is taken when a
  // discard enters the unit, so the event stage never waits for the walker. The
  // queue manager can have read up to FLUSH_AHEAD flushed PDs that have not arrived
  // yet, and the room tests keep that many slots spare.
  localparam int unsigned CHAIN_DEPTH = 8;
  localparam int unsigned FLUSH_AHEAD = 3;
  localparam int unsigned CHAIN_CNT_W = $clog2(CHAIN_DEPTH + 1);
  localparam int unsigned CHAIN_USED_W = $clog2(2 * CHAIN_DEPTH + 1);

  // A unicast discard from the MIN or HEADROOM pool keeps its accounts until the walker
  // has freed its chain, because that room has no other cells behind it. Its releases
  // wait here, one entry per chain in the chain queue, the walker or done. The chain
  // queue and the walker hold 13 chains at most, so three entries are left for
  // releases that wait for the account port.
  localparam int unsigned HELD_DEPTH = 16;
  localparam int unsigned HELD_CNT_W = $clog2(HELD_DEPTH + 1);

  // A replicated discard keeps its charge until its copy count answers. If other
  // copies still hold the frame the charge goes back then, and if it was the last
  // hold on a MIN or HEADROOM frame it waits for the walker to free the chain. A
  // discard offers its copy end only with room in both queues below.
  localparam int unsigned REP_DEPTH = 4;
  localparam int unsigned REP_CNT_W = $clog2(REP_DEPTH + 1);

  // Read end with the link entry it answers to
  typedef struct packed {
    deq_t pd;
    tag_t tag;
  } end_t;

  // Discarded chain for the walker
  typedef struct packed {
    logic   held;  // released when the walker has freed it
    chain_t chain;
  } chain_entry_t;

  // Releases of a held chain
  typedef struct packed {
    rel_t rel;
    logic hr;
    hr_t  hr_rel;
  } held_t;

  // Copy end waiting for its copy count. Only read copies answer to a link entry.
  typedef struct packed {
    logic              discard;
    logic              release_charge;  // a discarded copy whose charge waits for the count
    tag_t              tag;
    rel_t              rel;
    logic [CELL_W-1:0] head;
  } pend_t;

  // Sources of the copy port
  typedef enum logic [1:0] {
    COPY_EVENT = 2'd0,
    COPY_ADM   = 2'd1,
    COPY_QUERY = 2'd2
  } copy_src_e;

  // EVENT QUEUES
  end_t                      read_in;
  logic                      read_out_valid;
  logic                      read_out_ready;
  end_t                      read_out;
  logic   [   END_CNT_W-1:0] read_count;
  logic                      discard_out_valid;
  logic                      discard_out_ready;
  deq_t                      discard_out;
  logic   [   END_CNT_W-1:0] discard_count;

  // EVENT STAGE
  logic                      event_valid;
  // The output field of a PD does not matter once it reaches this stage.
  /* verilator lint_off UNUSEDSIGNAL */
  deq_t                      event_pd;
  /* verilator lint_on UNUSEDSIGNAL */
  tag_t                            event_tag;
  logic         [     NCELL_W-1:0] event_ncells;
  logic                            event_load;
  logic                            event_done;
  logic                            event_replicated;
  logic                            event_hr;  // unicast copy whose headroom goes with it
  logic                            event_copy;  // the event offers its copy end
  logic                            copy_fire;
  copy_src_e                       copy_src;
  logic                            copy_pick_adm;
  logic                            copy_hold;  // an offer was not taken
  copy_src_e                       copy_hold_src;
  logic                            adm_copy;
  logic                            query_copy;
  logic                            pick_discard;
  logic                            discard_first;  // alternates between the two queues
  deq_t                            next_event;

  // PENDING COPIES AND HEADROOM
  logic                      pend_in_ready;
  pend_t                     pend_in;
  logic                      pend_out_valid;
  pend_t                     pend_out;
  logic   [  PEND_CNT_W-1:0] pend_count;
  logic                      hr_in_ready;
  hr_t                       hr_in;
  logic                      hr_out_valid;
  logic                      hr_out_ready;
  hr_t                       hr_out;
  logic   [    HR_CNT_W-1:0] hr_count;
  logic                      hr_room;
  logic                      copy_hr;  // an end completed the count of a headroom frame
  logic                      event_rel;  // a unicast discard releases from this stage
  hr_t                       rep_hr;

  // DISCARDED CHAINS
  logic                      event_drop;  // unicast discard in the event stage
  logic                      chain_push;
  logic                      chain_in_ready;
  chain_entry_t              chain_in;
  chain_entry_t              chain_out;
  logic   [ CHAIN_CNT_W-1:0] chain_count;
  logic   [ CHAIN_CNT_W-1:0] chain_owed;  // unicast discards taken and not yet queued
  logic   [CHAIN_USED_W-1:0] chain_used;
  logic                      chain_spare;
  logic                      flush_in;
  logic                      context_in;

  // DISCARD RELEASES
  logic                      drop_in_valid;
  logic                      drop_in_ready;
  rel_t                      drop_in;
  rel_t                      drop_event;
  logic                      hr_in_valid;
  hr_t                       hr_in_data;

  // HELD RELEASES
  logic                      event_held;  // unicast discard from MIN or with headroom
  logic                      held_in_ready;
  held_t                     held_in;
  logic                      held_out_valid;
  held_t                     held_out;
  logic   [  HELD_CNT_W-1:0] held_count;
  logic   [  HELD_CNT_W-1:0] held_freed;  // entries at the head whose chains are free
  logic                      held_take;
  logic                      held_hr;

  // REPLICATED DISCARD RELEASES
  logic                      rep_room;
  logic   [   REP_CNT_W-1:0] rep_pend;  // discards waiting for their copy count
  logic                      rep_answer;
  logic                      rep_keep;  // the count dropped the last hold of a MIN copy
  logic                      rep_now_in_ready;
  logic                      rep_now_valid;
  rel_t                      rep_now_out;
  logic   [   REP_CNT_W-1:0] rep_now_count;
  logic                      rep_now_take;
  logic                      rep_held_in_ready;
  logic                      rep_held_valid;
  rel_t                      rep_held_out;
  logic   [   REP_CNT_W-1:0] rep_held_count;
  logic   [   REP_CNT_W-1:0] rep_freed;  // entries at the head whose chains are free
  logic                      rep_held_take;
  logic                      rel_busy;  // a queued release takes the account port

  // EVENT QUEUES
  assign read_in.pd  = read_end;
  assign read_in.tag = read_end_tag;

  hum_fifo #(
      .DEPTH (END_DEPTH),
      .data_t(end_t)
  ) u_read_ends (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (read_end_valid),
      .in_ready (read_end_room),
      .in_data  (read_in),
      .out_valid(read_out_valid),
      .out_ready(read_out_ready),
      .out_data (read_out),
      .count    (read_count)
  );

  hum_fifo #(
      .DEPTH (END_DEPTH),
      .data_t(deq_t)
  ) u_discards (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (discard_valid),
      .in_ready (discard_ready),
      .in_data  (discard),
      .out_valid(discard_out_valid),
      .out_ready(discard_out_ready),
      .out_data (discard_out),
      .count    (discard_count)
  );

  // EVENT STAGE
  assign event_load = !event_valid || event_done;
  assign pick_discard = discard_out_valid && (discard_first || !read_out_valid);
  assign next_event = pick_discard ? discard_out : read_out.pd;
  assign read_out_ready = event_load && !pick_discard;
  assign discard_out_ready = event_load && pick_discard;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_valid   <= 1'b0;
      discard_first <= 1'b0;
    end else if (event_load) begin
      event_valid <= read_out_valid || discard_out_valid;
      if (read_out_valid && discard_out_valid) discard_first <= !pick_discard;
    end
  end

  always_ff @(posedge clk) begin
    if (event_load) begin
      event_pd     <= next_event;
      event_tag    <= read_out.tag;
      event_ncells <= cells_of_len(next_event.pd.len);
    end
  end

  // A copy count of one or zero is unicast and frees cells as they are read. A
  // unicast event is a discard, or a read whose frame returns its headroom now
  // that its cells are free.
  assign event_replicated = (event_pd.pd.copies > COPY_W'(1));
  assign event_hr = !event_replicated && event_pd.pd.hr_frame;
  assign hr_room = (hr_count != HR_CNT_W'(HR_DEPTH));

  // COPY ENDS
  // Valid is raised only with room for the follow-up, and that room can only grow
  // until the handshake. An offer that was not taken keeps its source, so the
  // payload holds.
  assign event_copy = event_valid && event_replicated && pend_in_ready &&
      (!event_pd.discard || rep_room);
  assign adm_copy = adm_end_valid && pend_in_ready;
  assign query_copy = query_valid && pend_in_ready;

  always_comb begin
    if (copy_hold) copy_src = copy_hold_src;
    else if (query_copy) copy_src = COPY_QUERY;
    else if (adm_copy) copy_src = COPY_ADM;
    else copy_src = COPY_EVENT;
  end

  always_comb begin
    unique case (copy_src)
      COPY_QUERY: copy_valid = query_copy;
      COPY_ADM:   copy_valid = adm_copy;
      default:    copy_valid = event_copy;
    endcase
  end

  assign copy_pick_adm = (copy_src == COPY_ADM);
  assign copy_fire = copy_valid && copy_ready;
  assign adm_end_ready = copy_fire && copy_pick_adm;
  assign query_ready = copy_fire && (copy_src == COPY_QUERY);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copy_hold     <= 1'b0;
      copy_hold_src <= COPY_EVENT;
    end else begin
      copy_hold     <= copy_valid && !copy_ready;
      copy_hold_src <= copy_src;
    end
  end

  // Queued releases take the account port ahead of the event stage.
  assign event_drop = event_valid && !event_replicated && event_pd.discard;
  assign event_held = event_drop && ((event_pd.pd.pool != POOL_SHARED) || event_hr);
  assign held_take = held_out_valid && (held_freed != '0) && drop_in_ready &&
      (!held_out.hr || hr_room);
  assign held_hr = held_take && held_out.hr;
  assign rep_held_take = rep_held_valid && (rep_freed != '0) && drop_in_ready && !held_take;
  assign rep_now_take = rep_now_valid && drop_in_ready && !held_take && !rep_held_take;
  assign rel_busy = held_take || rep_held_take || rep_now_take;
  assign chain_push = event_drop && chain_in_ready &&
      (event_held ? held_in_ready : (drop_in_ready && !rel_busy));
  assign event_done = event_replicated ? (copy_fire && (copy_src == COPY_EVENT)) :
      (event_pd.discard ? chain_push : (event_valid && hr_room && !held_hr));

  always_comb begin
    copy = '0;
    if (copy_src == COPY_QUERY) begin
      copy = query;
    end else if (copy_pick_adm) begin
      copy = adm_end;
    end else begin
      copy.head   = event_pd.pd.head;
      copy.ncells = event_ncells;
      copy.copies = event_pd.pd.copies;
      copy.count  = COPY_W'(1);
      copy.hr     = event_pd.pd.hr_frame;
      copy.held   = event_pd.discard && (event_pd.pd.pool == POOL_MIN);
    end
    chain_in              = '0;
    chain_in.held         = event_held;
    chain_in.chain.head   = event_pd.pd.head;
    chain_in.chain.ncells = event_ncells;
  end

  // DISCARDED CHAINS
  // The flush test also keeps places in the discard queue for the flushed PDs on
  // their way, so a flushed PD is taken in the cycle it is offered.
  assign flush_in = discard_valid && discard_ready && (discard.pd.copies <= COPY_W'(1));
  assign context_in = read_end_valid && read_end_room && read_end.discard &&
      (read_end.pd.copies <= COPY_W'(1));
  assign chain_used = CHAIN_USED_W'(chain_count) + CHAIN_USED_W'(chain_owed);
  assign chain_spare = (chain_used <= CHAIN_USED_W'(CHAIN_DEPTH - FLUSH_AHEAD - 1));
  assign discard_room = chain_spare;
  assign flush_room = chain_spare && (discard_count <= END_CNT_W'(END_DEPTH - FLUSH_AHEAD));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chain_owed <= '0;
    end else begin
      chain_owed <= chain_owed + CHAIN_CNT_W'(flush_in) + CHAIN_CNT_W'(context_in) -
          CHAIN_CNT_W'(chain_push);
    end
  end

  hum_fifo #(
      .DEPTH (CHAIN_DEPTH),
      .data_t(chain_entry_t)
  ) u_chains (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (chain_push),
      .in_ready (chain_in_ready),
      .in_data  (chain_in),
      .out_valid(rcl_rd_valid),
      .out_ready(rcl_rd_ready),
      .out_data (chain_out),
      .count    (chain_count)
  );

  assign rcl_rd      = chain_out.chain;
  assign rcl_rd_held = chain_out.held;

  // HELD RELEASES
  // Chains reach the walker in queue order and the walker frees them in that order, so
  // each freed held chain completes the oldest entry.
  always_comb begin
    held_in        = '0;
    held_in.rel    = drop_event;
    held_in.hr     = event_hr;
    held_in.hr_rel = hr_in;
  end

  hum_fifo #(
      .DEPTH (HELD_DEPTH),
      .data_t(held_t)
  ) u_held (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (chain_push && event_held),
      .in_ready (held_in_ready),
      .in_data  (held_in),
      .out_valid(held_out_valid),
      .out_ready(held_take),
      .out_data (held_out),
      .count    (held_count)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_freed <= '0;
    end else begin
      held_freed <= held_freed + HELD_CNT_W'(rcl_held_done) - HELD_CNT_W'(held_take);
    end
  end

  // PENDING COPIES
  always_comb begin
    pend_in     = '0;
    pend_in.tag = event_tag;
    if (copy_src == COPY_QUERY) begin
      pend_in.discard = 1'b1;
      pend_in.head    = query.head;
    end else if (copy_pick_adm) begin
      pend_in.discard    = 1'b1;
      pend_in.head       = adm_end.head;
      pend_in.rel.port   = adm_end_hr.port;
      pend_in.rel.tclass = adm_end_hr.tclass;
      pend_in.rel.ncells = adm_end_hr.ncells;
    end else begin
      pend_in.discard        = event_pd.discard;
      pend_in.release_charge = event_pd.discard;
      pend_in.rel            = drop_event;
      pend_in.head           = event_pd.pd.head;
    end
  end

  hum_fifo #(
      .DEPTH (PEND_DEPTH),
      .data_t(pend_t)
  ) u_pending (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (copy_fire),
      .in_ready (pend_in_ready),
      .in_data  (pend_in),
      .out_valid(pend_out_valid),
      .out_ready(copy_rsp_valid),
      .out_data (pend_out),
      .count    (pend_count)
  );

  // UNICAST HEADROOM
  always_comb begin
    hr_in        = '0;
    hr_in.port   = event_pd.pd.port;
    hr_in.tclass = queue_class(CFG, event_pd.qid);
    hr_in.ncells = event_ncells;
  end

  assign hr_in_valid = (event_done && event_hr && !event_pd.discard) || held_hr;
  assign hr_in_data  = held_hr ? held_out.hr_rel : hr_in;

  hum_fifo #(
      .DEPTH (HR_DEPTH),
      .data_t(hr_t)
  ) u_headroom (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (hr_in_valid),
      .in_ready (hr_in_ready),
      .in_data  (hr_in_data),
      .out_valid(hr_out_valid),
      .out_ready(hr_out_ready),
      .out_data (hr_out),
      .count    (hr_count)
  );

  // COPY COUNTS
  // The count of a read copy goes back to its link entry, which releases when the
  // copy has left the link. Discards, refused copies and questions have no link to
  // wait for.
  assign outcome_valid = copy_rsp_valid && !pend_out.discard;
  assign outcome_tag   = pend_out.tag;

  // An end that is not the last, or a question, that finds the headroom flag shows
  // that the frame holds its replicated charge until a later end.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) charge_valid <= 1'b0;
    else charge_valid <= copy_rsp_valid && copy_rsp_hr && !copy_rsp_last;
  end

  always_ff @(posedge clk) begin
    charge_head <= pend_out.head;
  end

  // RECLAIM COUNT
  // A unicast SHARED discard releases its accounts as it leaves the event stage, long
  // before the walker frees its cells. Admission counts these cells against the shared
  // pool, so they are counted here from the cycle the discard leaves until the walker
  // takes the chain. Held chains stay in their accounts and are not counted. A
  // replicated discard releases only once its count has answered, and a last chain
  // is then already in the walker's own count.
  logic [CNT_W-1:0] reclaim_add;
  logic [CNT_W-1:0] reclaim_sub;

  assign reclaim_add = (chain_push && !event_held) ? CNT_W'(event_ncells) : '0;
  assign reclaim_sub = (rcl_rd_valid && rcl_rd_ready && !rcl_rd_held) ?
      CNT_W'(rcl_rd.ncells) : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reclaim_cells <= '0;
    end else begin
      reclaim_cells <= reclaim_cells + reclaim_add - reclaim_sub;
    end
  end

  // REPLICATED DISCARD RELEASES
  assign rep_room = ((REP_CNT_W + 1)'(rep_pend) + (REP_CNT_W + 1)'(rep_now_count) <
      (REP_CNT_W + 1)'(REP_DEPTH)) && ((REP_CNT_W + 1)'(rep_pend) +
      (REP_CNT_W + 1)'(rep_held_count) < (REP_CNT_W + 1)'(REP_DEPTH));
  assign rep_answer = copy_rsp_valid && pend_out.release_charge;
  // A HEADROOM copy holds only the frame's replicated headroom charge, which goes back at
  // the count. Its last chain must then stay in reclaim, so only a MIN discard is held.
  assign rep_keep = copy_rsp_last && (pend_out.rel.pool == POOL_MIN);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rep_pend  <= '0;
      rep_freed <= '0;
    end else begin
      rep_pend <= rep_pend + REP_CNT_W'(copy_fire && pend_in.release_charge) -
          REP_CNT_W'(rep_answer);
      rep_freed <= rep_freed + REP_CNT_W'(rcl_last_held_done) - REP_CNT_W'(rep_held_take);
    end
  end

  hum_fifo #(
      .DEPTH (REP_DEPTH),
      .data_t(rel_t)
  ) u_rep_now (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (rep_answer && !rep_keep),
      .in_ready (rep_now_in_ready),
      .in_data  (pend_out.rel),
      .out_valid(rep_now_valid),
      .out_ready(rep_now_take),
      .out_data (rep_now_out),
      .count    (rep_now_count)
  );

  // Last chains reach the walker in count order and are freed in that order, so each
  // freed held chain completes the oldest entry.
  hum_fifo #(
      .DEPTH (REP_DEPTH),
      .data_t(rel_t)
  ) u_rep_held (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (rep_answer && rep_keep),
      .in_ready (rep_held_in_ready),
      .in_data  (pend_out.rel),
      .out_valid(rep_held_valid),
      .out_ready(rep_held_take),
      .out_data (rep_held_out),
      .count    (rep_held_count)
  );

  // ACCOUNT OUTPUTS
  assign copy_hr = copy_rsp_valid && copy_rsp_last && copy_rsp_hr;
  assign event_rel = event_done && event_pd.discard && !event_replicated && !event_held;
  assign drop_in_valid = event_rel || rel_busy;

  always_comb begin
    if (held_take) drop_in = held_out.rel;
    else if (rep_held_take) drop_in = rep_held_out;
    else if (rep_now_take) drop_in = rep_now_out;
    else drop_in = drop_event;
  end

  always_comb begin
    drop_event        = '0;
    drop_event.func   = queue_func(CFG, event_pd.qid);
    drop_event.tclass = queue_class(CFG, event_pd.qid);
    drop_event.port   = event_pd.pd.port;
    drop_event.pool   = event_pd.pd.pool;
    drop_event.ncells = event_ncells;
    rep_hr         = '0;
    rep_hr.port    = pend_out.rel.port;
    rep_hr.tclass  = pend_out.rel.tclass;
    rep_hr.ncells  = pend_out.rel.ncells;
    rep_hr.rep     = 1'b1;
  end

  hum_re_accounts #(
      .rel_t(rel_t),
      .hr_t (hr_t)
  ) u_accounts (
      .clk             (clk),
      .rst_n           (rst_n),
      .drop_in_valid   (drop_in_valid),
      .drop_in_ready   (drop_in_ready),
      .drop_in         (drop_in),
      .retire_valid    (retire_valid),
      .retire_ready    (retire_ready),
      .retire          (retire),
      .retire_stall_out(retire_stall_out),
      .rep_hr_valid    (copy_hr),
      .rep_hr          (rep_hr),
      .uni_hr_valid    (hr_out_valid),
      .uni_hr_ready    (hr_out_ready),
      .uni_hr          (hr_out),
      .rel_valid       (rel_valid),
      .rel             (rel),
      .rel_stall_out   (rel_stall_out),
      .hr_rel_valid    (hr_rel_valid),
      .hr_rel          (hr_rel)
  );

`ifndef SYNTHESIS
  // ASSERTIONS
  // Every event leaves once, a discard as one release, a replicated read copy as
  // one copy count and a unicast read as its headroom.
  logic [7:0] outstanding;
  logic [7:0] pend_reads;  // read copies waiting for their copy count

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding <= '0;
      pend_reads  <= '0;
    end else begin
      outstanding <= outstanding + 8'(read_end_valid && read_end_room) +
          8'(discard_valid && discard_ready) - 8'(event_done && event_pd.discard) -
          8'(outcome_valid) -
          8'(event_done && !event_replicated && !event_pd.discard);
      pend_reads <= pend_reads + 8'(copy_fire && (copy_src == COPY_EVENT) && !event_pd.discard) -
          8'(outcome_valid);
    end
  end

  a_release_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      outstanding == 8'(read_count) + 8'(discard_count) + 8'(event_valid) + pend_reads);

  a_read_end_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_end_valid |-> read_end.discard || (read_end.pd.copies > COPY_W'(1)) ||
      read_end.pd.hr_frame);

  a_query_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
      query_valid |-> (query.count == '0) && (query.copies > COPY_W'(1)) && !query.held);

  a_query_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      (query_valid && !query_ready) |=> (query_valid && $stable(
      query
  )));

  a_adm_end_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      adm_end_valid |-> ((adm_end.count != '0) && (adm_end.copies > COPY_W'(1))));

  a_read_end_room :
  assert property (@(posedge clk) disable iff (!rst_n) read_end_valid |-> read_end_room);

  a_discard_kind :
  assert property (@(posedge clk) disable iff (!rst_n) discard_valid |-> discard.discard);

  a_copies_known :
  assert property (@(posedge clk) disable iff (!rst_n) event_valid |-> (event_pd.pd.copies != '0));

  a_copy_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      (copy_valid && !copy_ready) |=> (copy_valid && $stable(
      copy
  )));

  a_rcl_rd_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      (rcl_rd_valid && !rcl_rd_ready) |=> (rcl_rd_valid && $stable(
      rcl_rd
  )));

  a_copy_rsp_expected :
  assert property (@(posedge clk) disable iff (!rst_n) copy_rsp_valid |-> pend_out_valid);

  a_headroom_room :
  assert property (@(posedge clk) disable iff (!rst_n) hr_in_valid |-> hr_in_ready);

  a_one_drop_rel :
  assert property (@(posedge clk) disable iff (!rst_n) !(event_rel && rel_busy));

  // Replicated discard releases never wait for room, and a held one goes back only
  // once the walker has freed its chain.
  a_rep_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      rep_answer |-> (rep_keep ? rep_held_in_ready : rep_now_in_ready));

  a_rep_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      (32'(rep_pend) + 32'(rep_now_count) <= REP_DEPTH) &&
      (32'(rep_pend) + 32'(rep_held_count) <= REP_DEPTH));

  a_rep_freed :
  assert property (@(posedge clk) disable iff (!rst_n) rep_freed <= rep_held_count);

  a_rep_pend :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(rep_pend) <= 32'(pend_count));

  a_one_hr_in :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(event_done && event_hr && !event_pd.discard && held_hr));

  // Every held entry has its chain in the queue, in the walker or freed, and is
  // released only once its chain is free.
  logic [HELD_CNT_W-1:0] held_queued;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_queued <= '0;
    end else begin
      held_queued <= held_queued + HELD_CNT_W'(chain_push && event_held) -
          HELD_CNT_W'(rcl_rd_valid && rcl_rd_ready && rcl_rd_held);
    end
  end

  a_held_freed :
  assert property (@(posedge clk) disable iff (!rst_n)
      (held_freed <= held_count) && (held_queued <= held_count - held_freed));

  a_pending_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      copy_fire |-> (pend_count != PEND_CNT_W'(PEND_DEPTH)));

  // Discarded chains. A unicast discard never waits for a chain slot, the queue
  // never holds more than its slots, and every unicast discard taken leaves as
  // exactly one chain of its own cells.
  logic [15:0] chains_taken;
  logic [23:0] cells_taken;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chains_taken <= '0;
      cells_taken  <= '0;
    end else begin
      chains_taken <= chains_taken + 16'(flush_in) + 16'(context_in) -
          16'(rcl_rd_valid && rcl_rd_ready);
      cells_taken <= cells_taken + (flush_in ? 24'(cells_of_len(
          discard.pd.len
      )) : '0) + (context_in ? 24'(cells_of_len(
          read_end.pd.len
      )) : '0) - ((rcl_rd_valid && rcl_rd_ready) ? 24'(rcl_rd.ncells) : '0);
    end
  end

  a_chain_slot :
  assert property (@(posedge clk) disable iff (!rst_n) event_drop |-> chain_in_ready);

  a_chain_bound :
  assert property (@(posedge clk) disable iff (!rst_n) chain_used <= CHAIN_USED_W'(CHAIN_DEPTH));

  a_chain_conservation :
  assert property (@(posedge clk) disable iff (!rst_n)
      (32'(chains_taken) == 32'(chain_owed) + 32'(chain_count)) &&
      ((chains_taken == '0) == (cells_taken == '0)));

  // The reclaim count covers every queued chain that left its accounts.
  logic [CNT_W-1:0] queued_cells;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queued_cells <= '0;
    end else begin
      queued_cells <= queued_cells + ((chain_push && !event_held) ? CNT_W'(event_ncells) : '0) -
          ((rcl_rd_valid && rcl_rd_ready && !rcl_rd_held) ? CNT_W'(rcl_rd.ncells) : '0);
    end
  end

  a_reclaim_covers_chains :
  assert property (@(posedge clk) disable iff (!rst_n)
      (queued_cells <= reclaim_cells) && ((chain_count == '0) -> (queued_cells == '0)));

  a_flush_taken :
  assert property (@(posedge clk) disable iff (!rst_n) discard_valid |-> discard_ready);

`endif

endmodule
