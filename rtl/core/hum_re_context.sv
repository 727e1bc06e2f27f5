// One host read context of the read engine.
module hum_re_context
  import hum_pkg::*;
#(
    parameter hum_cfg_t CFG = HUM_CFG_LARGE,
    parameter type deq_t = hum_pkg::qm_deq_t,
    parameter type rel_t = hum_pkg::acct_copy_t,
    parameter type hr_t = hum_pkg::acct_hr_t,
    parameter int unsigned LINK_IDX_W = 4
) (
    input logic clk,
    input logic rst_n,

    // PD ARRIVAL
    input logic                     push_valid,
    input deq_t                     push_pd,
    input logic [CFG.functions-1:0] flr,
    input logic                     link_drop,   // the host link is in drop mode

    // CHAIN WALK
    output logic              walk_req,
    output logic [CELL_W-1:0] walk_ptr,
    input  logic              walk_take,      // walk handshake for this context
    input  logic              walk_held,      // the walk offered last cycle is repeated
    input  logic              walk_rsp_mine,  // walk response for this context
    input  logic [CELL_W-1:0] walk_next,

    // CELL READ
    output logic              rd_req,    // a pointer is ready and the egress has room
    output logic              rd_drop,   // the request discards a PD instead of a read
    output logic [CELL_W-1:0] rd_ptr,
    output logic              rd_last,   // last cell of the PD
    output deq_t              rd_pd,     // PD read, or PD discarded
    input  logic              rd_take,
    output logic              slot_drop, // a discarded PD left the queue

    // EGRESS CREDIT
    input logic egress_pop,

    // LINK DEPARTURES
    input  logic                  egress_frame_end,
    output logic [LINK_IDX_W-1:0] link_idx,          // entry of the copy read last
    input  logic                  outcome_valid,     // copy count of a replicated copy
    input  logic [LINK_IDX_W-1:0] outcome_idx,
    output logic                  retire_valid,
    output rel_t                  retire_rel,
    output logic                  retire_stall_out,  // its occupancy left with drop mode
    input  logic                  retire_take,

    // FRAMES IN FLIGHT
    input  logic [FUNC_W-1:0] inflight_func,  // function asked about
    output logic              inflight_hit,   // a frame of it is held or in flight

    // FRAME BEING READ
    output logic               held_valid,  // started, and its headroom charge not yet returned
    output hr_t                held_hr,
    output logic [NCELL_W-1:0] held_left,   // cells of the started frame not yet read
    output logic [ CELL_W-1:0] held_head,
    output logic [ COPY_W-1:0] held_copies,

    // FRAME OF A STOPPED LINK
    output logic              query_req,     // ask the copy count for the frame's charge
    input  logic              query_take,
    input  logic              charge_valid,  // a copy end found the frame's charge held
    input  logic [CELL_W-1:0] charge_head,
    output logic              stall_req,     // a frame leaves its lossless occupancy
    output hr_t               stall_hr,      // pair and cells of that frame
    input  logic              stall_take,

    // FRAMES WITH A HEADROOM CHARGE
    output logic [CFG.egress_frames-1:0] hr_entries  // entries holding a lossless frame
);

  // The host egress FIFO holds this many beats, and every read in flight takes one.
  localparam int unsigned EGRESS_BEATS = CB_RD_LAT + 5;
  localparam int unsigned EGRESS_CNT_W = $clog2(EGRESS_BEATS + 1);

  localparam int unsigned PDQ_DEPTH = CFG.egress_frames;
  localparam int unsigned PDQ_IDX_W = (PDQ_DEPTH > 1) ? $clog2(PDQ_DEPTH) : 1;
  localparam int unsigned PDQ_CNT_W = $clog2(PDQ_DEPTH + 1);
  localparam logic [PDQ_IDX_W-1:0] PDQ_LAST = PDQ_IDX_W'(PDQ_DEPTH - 1);

  // Frames read and not yet retired. The egress credit bounds the frames between the
  // read and the link, and four more entries cover the retire lag.
  localparam int unsigned LINK_DEPTH = EGRESS_BEATS + 4;
  localparam int unsigned LINK_CNT_W = $clog2(LINK_DEPTH + 1);
  localparam logic [LINK_IDX_W-1:0] LINK_LAST = LINK_IDX_W'(LINK_DEPTH - 1);

  // Three entries cover the walk round trip, so one context follows a chain at one
  // cell per cycle.
  localparam int unsigned PTRQ_DEPTH = 4;
  localparam int unsigned PTRQ_IDX_W = 2;
  localparam int unsigned PTRQ_CNT_W = 3;

  localparam int unsigned FUNC_IDX_W = $clog2(CFG.functions);

  // PD QUEUE
  // Entries run from the read index (oldest PD not yet fully read) through the load
  // index (next PD to load into the cursor) to the write index.
  deq_t pdq[PDQ_DEPTH];
  logic [NCELL_W-1:0] pdq_ncells[PDQ_DEPTH];
  logic [PDQ_DEPTH-1:0] pdq_discarded;  // released already, left in place until it pops
  logic [PDQ_DEPTH-1:0] pdq_walked_in;  // loaded with its head in the pointer queue
  logic [PDQ_DEPTH-1:0] pdq_hr;  // lossless or headroom PD, not fully read or discarded
  logic [PDQ_IDX_W-1:0] pdq_wr_idx;
  logic [PDQ_IDX_W-1:0] pdq_load_idx;
  logic [PDQ_IDX_W-1:0] pdq_read_idx;
  logic [PDQ_CNT_W-1:0] pdq_waiting;  // PDs not yet loaded into the cursor
  logic [PDQ_CNT_W-1:0] pdq_held;  // PDs not yet fully read or popped
  logic load_pop;
  logic read_pop;

  // CURSOR
  logic [NCELL_W-1:0] remaining;  // links still to follow
  logic [CELL_W-1:0] cursor;
  logic [PDQ_IDX_W-1:0] cursor_idx;  // entry of the PD loaded last
  logic [FUNC_IDX_W-1:0] load_func;
  logic load_flr;  // the next PD belongs to a function in FLR
  logic load;
  logic pass;  // a discarded PD passes the load stage
  logic read_take;
  logic started;  // a cell of the PD at the read index has been read

  // FLR DISCARD
  logic [PDQ_IDX_W-1:0] scan_idx;
  logic scan_valid_q;
  logic [PDQ_IDX_W-1:0] scan_idx_q;
  logic [FUNC_IDX_W-1:0] scan_func_q;
  logic [PDQ_IDX_W-1:0] scan_age;  // entries between the read index and the scanned one
  logic scan_hit;
  logic drop_req;
  logic [PDQ_IDX_W-1:0] drop_idx;
  logic drop_cursor;  // the discarded PD is still being walked
  logic drop_offer;
  logic drop_take;
  logic head_discarded;
  logic skip;  // a pointer of a discarded PD leaves without a read
  logic bare_pop;  // a discarded PD that never reached the pointer queue leaves

  // POINTER QUEUE
  logic [CELL_W-1:0] ptrq_ptr[PTRQ_DEPTH];
  logic [PTRQ_DEPTH-1:0] ptrq_last;
  logic [PTRQ_DEPTH-1:0] ptrq_filled;
  logic [PTRQ_DEPTH-1:0] ptrq_walked;  // link already read, or no link to read
  logic [PTRQ_IDX_W-1:0] ptrq_wr_idx;
  logic [PTRQ_IDX_W-1:0] ptrq_rd_idx;
  logic [PTRQ_IDX_W-1:0] ptrq_fill_idx;  // slot waiting for the walk response
  logic [PTRQ_IDX_W-1:0] ptrq_newest;
  logic [PTRQ_CNT_W-1:0] ptrq_count;
  logic ptrq_room;
  logic ptrq_push;
  logic ptrq_pop;

  // EGRESS CREDIT
  logic [EGRESS_CNT_W-1:0] egress_used;

  // LINK QUEUE
  rel_t link_rel[LINK_DEPTH];
  logic [LINK_DEPTH-1:0] link_known;  // copy count done, or nothing to wait for
  logic [LINK_IDX_W-1:0] link_wr_idx;
  logic [LINK_IDX_W-1:0] link_rd_idx;
  logic [LINK_CNT_W-1:0] link_count;
  logic [LINK_CNT_W-1:0] link_departed;  // oldest entries whose frame has left the link
  logic link_room;
  logic link_push;
  logic read_replicated;
  logic [LINK_DEPTH-1:0] link_held;  // entries read and not retired
  logic [LINK_DEPTH-1:0] link_stall_out;  // lossless occupancy already left
  logic [LINK_DEPTH-1:0] link_waiting;  // read, and its last beat not yet taken
  logic [LINK_IDX_W-1:0] link_end_idx;  // oldest waiting entry

  // FRAMES OF A STOPPED LINK
  localparam int unsigned LINK_PICK_W = (LINK_DEPTH > 1) ? $clog2(LINK_DEPTH) : 1;

  logic stall_out_q;  // the started frame's occupancy has left
  logic frame_stall_req;  // the started frame asks
  logic [LINK_DEPTH-1:0] entry_stall_cand;
  logic entry_stall_found;
  logic entry_stall_req;  // a waiting entry asks, ahead of the started frame
  logic [LINK_PICK_W-1:0] entry_stall_pick;
  logic [LINK_IDX_W-1:0] entry_stall_idx;
  logic asked_q;  // the copy count was asked about the started frame
  logic rep_charged_q;  // the started frame's replicated charge is known to be held
  logic frame_end;
  logic charge_hit;
  logic held_rep_lossless;  // the started frame is a copy of a lossless replicated frame

  // FRAMES IN FLIGHT
  logic [PDQ_DEPTH-1:0] pdq_live;  // pushed and not popped
  logic [PDQ_DEPTH-1:0] pdq_match;
  logic [LINK_DEPTH-1:0] link_match;

  // PD QUEUE
  assign load_pop = load || pass;
  assign read_pop = (read_take && rd_last) || bare_pop || (skip && ptrq_last[ptrq_rd_idx]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pdq_wr_idx    <= '0;
      pdq_load_idx  <= '0;
      pdq_read_idx  <= '0;
      pdq_waiting   <= '0;
      pdq_held      <= '0;
      pdq_discarded <= '0;
      pdq_walked_in <= '0;
      pdq_live      <= '0;
      pdq_hr        <= '0;
    end else begin
      if (push_valid) pdq_wr_idx <= (pdq_wr_idx == PDQ_LAST) ? '0 : pdq_wr_idx + 1'b1;
      if (load_pop) pdq_load_idx <= (pdq_load_idx == PDQ_LAST) ? '0 : pdq_load_idx + 1'b1;
      if (read_pop) pdq_read_idx <= (pdq_read_idx == PDQ_LAST) ? '0 : pdq_read_idx + 1'b1;

      if (push_valid && !load_pop) pdq_waiting <= pdq_waiting + 1'b1;
      else if (load_pop && !push_valid) pdq_waiting <= pdq_waiting - 1'b1;

      if (push_valid && !read_pop) pdq_held <= pdq_held + 1'b1;
      else if (read_pop && !push_valid) pdq_held <= pdq_held - 1'b1;

      if (push_valid) begin
        pdq_discarded[pdq_wr_idx] <= 1'b0;
        pdq_walked_in[pdq_wr_idx] <= 1'b0;
      end
      if (drop_take) pdq_discarded[drop_idx] <= 1'b1;
      if (load) pdq_walked_in[pdq_load_idx] <= 1'b1;

      if (read_pop) pdq_live[pdq_read_idx] <= 1'b0;
      if (push_valid) pdq_live[pdq_wr_idx] <= 1'b1;

      if (read_pop) pdq_hr[pdq_read_idx] <= 1'b0;
      if (drop_take) pdq_hr[drop_idx] <= 1'b0;
      if (push_valid) pdq_hr[pdq_wr_idx] <= push_pd.pd.hr_frame || push_pd.pd.lossless;
    end
  end

  always_ff @(posedge clk) begin
    if (push_valid) begin
      pdq[pdq_wr_idx]        <= push_pd;
      pdq_ncells[pdq_wr_idx] <= cells_of_len(push_pd.pd.len);
    end
  end

  // CURSOR
  // A PD is loaded only once the previous chain is fully walked, and its head goes
  // straight into the pointer queue. A discarded PD passes the load stage in any
  // cycle, because it needs neither the cursor nor a slot.
  assign load_func = FUNC_IDX_W'(queue_func(CFG, pdq[pdq_load_idx].qid));
  assign load_flr = flr[load_func];
  assign pass = (pdq_waiting != '0) && pdq_discarded[pdq_load_idx];
  assign load = (remaining == '0) && (pdq_waiting != '0) && ptrq_room && !load_flr &&
      !pdq_discarded[pdq_load_idx] && !(drop_req && (drop_idx == pdq_load_idx));

  // While the PD being walked waits to be discarded, the cursor offers no new walk,
  // so the walk can stop at the discard without breaking a held offer.
  assign walk_req = (remaining != '0) && ptrq_room && !(drop_cursor && !walk_held);
  assign walk_ptr = walk_rsp_mine ? walk_next : cursor;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      remaining  <= '0;
      cursor     <= '0;
      cursor_idx <= '0;
    end else begin
      if (load) begin
        remaining  <= pdq_ncells[pdq_load_idx] - 1'b1;
        cursor     <= pdq[pdq_load_idx].pd.head;
        cursor_idx <= pdq_load_idx;
      end else if (drop_take && drop_cursor) begin
        remaining <= '0;
      end else begin
        if (walk_take) remaining <= remaining - 1'b1;
        if (walk_rsp_mine) cursor <= walk_next;
      end
    end
  end

  // POINTER QUEUE
  // A walk reserves its slot at the handshake, and the response fills it one cycle
  // later. Reads take slots in order, so an unfilled slot blocks the ones behind it.
  // A read with free set returns the cell at once, so a cell is read only after its
  // own link has been walked. The cursor always walks the newest slot.
  assign ptrq_room = (ptrq_count != PTRQ_CNT_W'(PTRQ_DEPTH));
  assign ptrq_push = load || walk_take;
  assign ptrq_pop = read_take || skip;
  assign ptrq_newest = ptrq_wr_idx - 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ptrq_wr_idx   <= '0;
      ptrq_rd_idx   <= '0;
      ptrq_fill_idx <= '0;
      ptrq_count    <= '0;
      ptrq_filled   <= '0;
      ptrq_walked   <= '0;
      ptrq_last     <= '0;
    end else begin
      if (ptrq_push) ptrq_wr_idx <= ptrq_wr_idx + 1'b1;
      if (ptrq_pop) ptrq_rd_idx <= ptrq_rd_idx + 1'b1;
      if (walk_take) ptrq_fill_idx <= ptrq_wr_idx;

      if (ptrq_push && !ptrq_pop) ptrq_count <= ptrq_count + 1'b1;
      else if (ptrq_pop && !ptrq_push) ptrq_count <= ptrq_count - 1'b1;

      if (ptrq_pop) ptrq_filled[ptrq_rd_idx] <= 1'b0;
      if (walk_rsp_mine) ptrq_filled[ptrq_fill_idx] <= 1'b1;
      if (load) begin
        ptrq_filled[ptrq_wr_idx] <= 1'b1;
        ptrq_walked[ptrq_wr_idx] <= (pdq_ncells[pdq_load_idx] <= NCELL_W'(1));
        ptrq_last[ptrq_wr_idx]   <= (pdq_ncells[pdq_load_idx] <= NCELL_W'(1));
      end
      if (walk_take) begin
        ptrq_walked[ptrq_newest] <= 1'b1;
        ptrq_filled[ptrq_wr_idx] <= 1'b0;
        ptrq_walked[ptrq_wr_idx] <= (remaining == NCELL_W'(1));
        ptrq_last[ptrq_wr_idx]   <= (remaining == NCELL_W'(1));
      end
      // A walk stopped by a discard ends its PD at the newest slot.
      if (drop_take && drop_cursor) begin
        ptrq_walked[ptrq_newest] <= 1'b1;
        ptrq_last[ptrq_newest]   <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (load) ptrq_ptr[ptrq_wr_idx] <= pdq[pdq_load_idx].pd.head;
    if (walk_rsp_mine) ptrq_ptr[ptrq_fill_idx] <= walk_next;
  end

  // FLR DISCARD
  // A scan visits one entry per cycle. An entry of a function in FLR that has not
  // started is discarded through the read port, wherever it sits in the queue, so a
  // stalled frame ahead of it never holds it back. Its accounts and cells go to the
  // release path at once, and the entry stays in place, marked, until the read
  // index reaches it. Its pointers then leave without reads, one per cycle.
  // The function lookup has a cycle of its own, and the state that can move is
  // checked in the cycle after it. A read that starts the entry at the read index
  // in that cycle cancels the hit, and while a discard is pending the context
  // starts no read and loads nothing into that entry, so the hit still holds at the
  // handshake.
  assign scan_age = (scan_idx_q >= pdq_read_idx) ? (scan_idx_q - pdq_read_idx) :
      PDQ_IDX_W'(32'(scan_idx_q) + PDQ_DEPTH - 32'(pdq_read_idx));
  assign scan_hit = scan_valid_q && flr[scan_func_q] && !pdq_discarded[scan_idx_q] &&
      (PDQ_CNT_W'(scan_age) < pdq_held) &&
      !((scan_idx_q == pdq_read_idx) && (started || read_take));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_idx     <= '0;
      scan_valid_q <= 1'b0;
      scan_idx_q   <= '0;
      scan_func_q  <= '0;
      drop_req     <= 1'b0;
      drop_idx     <= '0;
    end else begin
      if (!drop_req) scan_idx <= (scan_idx == PDQ_LAST) ? '0 : scan_idx + 1'b1;
      // An entry written in the lookup cycle was looked up with its old content.
      scan_valid_q <= !drop_req && !(push_valid && (pdq_wr_idx == scan_idx));
      scan_idx_q   <= scan_idx;
      scan_func_q  <= FUNC_IDX_W'(queue_func(CFG, pdq[scan_idx].qid));
      if (drop_take) begin
        drop_req <= 1'b0;
      end else if (!drop_req && scan_hit) begin
        drop_req <= 1'b1;
        drop_idx <= scan_idx_q;
      end
    end
  end

  assign drop_cursor = drop_req && (drop_idx == cursor_idx) && (remaining != '0);
  assign drop_offer = drop_req && !(drop_cursor && walk_held);
  assign drop_take = rd_take && rd_drop;
  assign read_take = rd_take && !rd_drop;

  // Discarded PDs at the read index leave in order behind the frames ahead.
  assign head_discarded = (pdq_held != pdq_waiting) && pdq_discarded[pdq_read_idx];
  assign bare_pop = head_discarded && !pdq_walked_in[pdq_read_idx];
  assign skip = head_discarded && pdq_walked_in[pdq_read_idx] && (ptrq_count != '0) &&
      ptrq_filled[ptrq_rd_idx];
  assign slot_drop = bare_pop || (skip && ptrq_last[ptrq_rd_idx]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) started <= 1'b0;
    else if (read_take) started <= !rd_last;
  end

  // CELL READ
  assign rd_drop = drop_offer;
  assign rd_req = drop_offer || (!drop_req && !head_discarded && (ptrq_count != '0) &&
      ptrq_filled[ptrq_rd_idx] && ptrq_walked[ptrq_rd_idx] &&
      (egress_used != EGRESS_CNT_W'(EGRESS_BEATS)) && (link_room || !ptrq_last[ptrq_rd_idx]) &&
      !(frame_stall_req && ptrq_last[ptrq_rd_idx]));
  assign rd_ptr = ptrq_ptr[ptrq_rd_idx];
  assign rd_last = drop_offer || ptrq_last[ptrq_rd_idx];
  assign rd_pd = drop_req ? pdq[drop_idx] : pdq[pdq_read_idx];

  // EGRESS CREDIT
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      egress_used <= '0;
    end else if (read_take && !egress_pop) begin
      egress_used <= egress_used + 1'b1;
    end else if (egress_pop && !read_take) begin
      egress_used <= egress_used - 1'b1;
    end
  end

  // LINK QUEUE
  // Every frame read onto the link keeps its charges here until its last beat leaves
  // the host link. Frames leave in read order, so a count of departed entries at the
  // head is enough. A replicated copy also waits for its copy count, which says
  // whether it freed the chain and so returns the frame's headroom. The count can
  // land before or after the departure, and the entry is not reused before both.
  assign link_room = (link_count != LINK_CNT_W'(LINK_DEPTH));
  assign link_push = read_take && rd_last;
  assign link_idx = link_wr_idx;
  assign read_replicated = (rd_pd.pd.copies > COPY_W'(1));

  assign retire_valid = (link_departed != '0) && link_known[link_rd_idx];
  assign retire_rel = link_rel[link_rd_idx];
  assign retire_stall_out = link_stall_out[link_rd_idx];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      link_wr_idx    <= '0;
      link_rd_idx    <= '0;
      link_count     <= '0;
      link_departed  <= '0;
      link_known     <= '0;
      link_held      <= '0;
      link_stall_out <= '0;
      link_waiting   <= '0;
      link_end_idx   <= '0;
    end else begin
      if (link_push) link_wr_idx <= (link_wr_idx == LINK_LAST) ? '0 : link_wr_idx + 1'b1;
      if (retire_take) link_rd_idx <= (link_rd_idx == LINK_LAST) ? '0 : link_rd_idx + 1'b1;

      if (link_push && !retire_take) link_count <= link_count + 1'b1;
      else if (retire_take && !link_push) link_count <= link_count - 1'b1;

      if (egress_frame_end && !retire_take) link_departed <= link_departed + 1'b1;
      else if (retire_take && !egress_frame_end) link_departed <= link_departed - 1'b1;

      if (outcome_valid) link_known[outcome_idx] <= 1'b1;
      if (link_push) link_known[link_wr_idx] <= !read_replicated;

      if (retire_take) link_held[link_rd_idx] <= 1'b0;
      if (link_push) link_held[link_wr_idx] <= 1'b1;

      if (egress_frame_end) begin
        link_end_idx <= (link_end_idx == LINK_LAST) ? '0 : link_end_idx + 1'b1;
        link_waiting[link_end_idx] <= 1'b0;
      end
      if (link_push) link_waiting[link_wr_idx] <= 1'b1;

      if (link_push) link_stall_out[link_wr_idx] <= stall_out_q;
      if (stall_take && entry_stall_req) link_stall_out[entry_stall_idx] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (link_push) begin
      link_rel[link_wr_idx]        <= '0;
      link_rel[link_wr_idx].func   <= queue_func(CFG, rd_pd.qid);
      link_rel[link_wr_idx].tclass <= queue_class(CFG, rd_pd.qid);
      link_rel[link_wr_idx].port   <= rd_pd.pd.port;
      link_rel[link_wr_idx].pool   <= rd_pd.pd.pool;
      link_rel[link_wr_idx].ncells <= pdq_ncells[pdq_read_idx];
    end
  end

  // FRAMES IN FLIGHT
  // A PD counts from its push until its link entry retires, or until its discard. A
  // waiting PD counts too, because one of a function in FLR can still start until the
  // scan reaches it, and a slow scan must not open a gap in what the FLR sees.
  always_comb begin
    for (int unsigned i = 0; i < PDQ_DEPTH; i++) begin
      pdq_match[i] = pdq_live[i] && !pdq_discarded[i] &&
          (queue_func(CFG, pdq[i].qid) == inflight_func);
    end
    for (int unsigned i = 0; i < LINK_DEPTH; i++) begin
      link_match[i] = link_held[i] && (link_rel[i].func == inflight_func);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) inflight_hit <= 1'b0;
    else inflight_hit <= (pdq_match != '0) || (link_match != '0);
  end

  // FRAME BEING READ
  // A started frame returns its headroom only after its last cell is read, which a
  // stopped link can put off for good. A replicated copy decided ahead of its frame's
  // charge carries no headroom mark, but it holds the charge while the frame does.
  assign held_valid = started && (pdq[pdq_read_idx].pd.hr_frame || rep_charged_q);

  always_comb begin
    held_hr        = '0;
    held_hr.port   = pdq[pdq_read_idx].pd.port;
    held_hr.tclass = queue_class(CFG, pdq[pdq_read_idx].qid);
    held_hr.ncells = pdq_ncells[pdq_read_idx];
    held_hr.rep    = (pdq[pdq_read_idx].pd.copies > COPY_W'(1));
  end

  // Cells read of the PD at the read index
  logic [NCELL_W-1:0] cells_read;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) cells_read <= '0;
    else if (read_take) cells_read <= rd_last ? '0 : cells_read + 1'b1;
  end

  assign held_left = started ? (pdq_ncells[pdq_read_idx] - cells_read) : '0;
  assign held_head = pdq[pdq_read_idx].pd.head;
  assign held_copies = pdq[pdq_read_idx].pd.copies;

  // FRAMES OF A STOPPED LINK
  // In drop mode every MIN or SHARED frame that the link holds leaves the lossless
  // occupancy of its pair once, oldest first, and its link entry is marked so that
  // its retire does not take it out again. A waiting entry asks only until its last
  // beat is taken, so its mark is set before it can retire. The started frame's last
  // cell is not read while its request waits, so the mark is set before its entry
  // is written.
  //
  // A lossless replicated copy without the headroom mark asks the copy count once
  // whether an end of its frame carried the charge. An answer with the charge, or a
  // later end that carries it, shows that the frame still holds it until this copy
  // ends. Ends counted before the question are in its answer, because the count
  // handles them in order.
  assign frame_end = read_take && rd_last;
  assign charge_hit = charge_valid && started && (charge_head == held_head);
  assign frame_stall_req = started && link_drop && !stall_out_q &&
      (pdq[pdq_read_idx].pd.pool != POOL_HEADROOM);

  always_comb begin
    for (int unsigned i = 0; i < LINK_DEPTH; i++) begin
      entry_stall_cand[i] = link_waiting[i] && !link_stall_out[i] &&
          (link_rel[i].pool != POOL_HEADROOM);
    end
  end

  hum_ffs #(
      .N(LINK_DEPTH)
  ) u_entry_stall (
      .vec  (entry_stall_cand),
      .ptr  (LINK_PICK_W'(link_end_idx)),
      .found(entry_stall_found),
      .index(entry_stall_pick)
  );

  assign entry_stall_req = link_drop && entry_stall_found;
  assign entry_stall_idx = LINK_IDX_W'(entry_stall_pick);
  assign stall_req = entry_stall_req || frame_stall_req;

  always_comb begin
    stall_hr = held_hr;
    stall_hr.rep = 1'b0;
    if (entry_stall_req) begin
      stall_hr.port   = link_rel[entry_stall_idx].port;
      stall_hr.tclass = link_rel[entry_stall_idx].tclass;
      stall_hr.ncells = link_rel[entry_stall_idx].ncells;
    end
  end

  assign held_rep_lossless = pdq[pdq_read_idx].pd.lossless && (held_copies > COPY_W'(1));
  assign query_req = started && link_drop && !asked_q && !rep_charged_q &&
      held_rep_lossless && !pdq[pdq_read_idx].pd.hr_frame;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stall_out_q   <= 1'b0;
      asked_q       <= 1'b0;
      rep_charged_q <= 1'b0;
    end else if (frame_end) begin
      stall_out_q   <= 1'b0;
      asked_q       <= 1'b0;
      rep_charged_q <= 1'b0;
    end else begin
      if (stall_take && !entry_stall_req) stall_out_q <= 1'b1;
      if (query_take) asked_q <= 1'b1;
      if (charge_hit && held_rep_lossless) rep_charged_q <= 1'b1;
    end
  end

  // FRAMES WITH A HEADROOM CHARGE
  // Every copy of a lossless replicated frame counts, because a copy decided ahead
  // of the charging copy can be the last to end. Straight from flops, because the
  // watchdog judges them in the cycle they change.
  assign hr_entries = pdq_hr;

`ifndef SYNTHESIS
  // ASSERTIONS
  logic walk_take_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) walk_take_q <= 1'b0;
    else walk_take_q <= walk_take;
  end

  a_pdq_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      push_valid |-> (pdq_held != PDQ_CNT_W'(PDQ_DEPTH)));

  a_pdq_order :
  assert property (@(posedge clk) disable iff (!rst_n) pdq_waiting <= pdq_held);

  a_walk_requested :
  assert property (@(posedge clk) disable iff (!rst_n) walk_take |-> walk_req);

  a_walk_rsp_timing :
  assert property (@(posedge clk) disable iff (!rst_n) walk_rsp_mine == walk_take_q);

  a_ptrq_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) ptrq_count <= PTRQ_CNT_W'(PTRQ_DEPTH));

  a_walk_newest :
  assert property (@(posedge clk) disable iff (!rst_n)
      walk_take |-> (ptrq_count != '0) && !ptrq_walked[ptrq_wr_idx-1'b1]);

  a_read_requested :
  assert property (@(posedge clk) disable iff (!rst_n) rd_take |-> rd_req);

  a_read_active_pd :
  assert property (@(posedge clk) disable iff (!rst_n) read_take |-> (pdq_held > pdq_waiting));

  a_read_in_chain :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_take |-> (cells_read < pdq_ncells[pdq_read_idx]) &&
      (rd_last == (cells_read == pdq_ncells[pdq_read_idx] - 1'b1)));

  a_read_head_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      (read_take && cells_read == '0) |-> (rd_ptr == rd_pd.pd.head));

  // A discard takes an entry that is held, not yet discarded and not started.
  int unsigned drop_age;

  assign drop_age = (drop_idx >= pdq_read_idx) ? 32'(drop_idx - pdq_read_idx) :
      32'(drop_idx) + PDQ_DEPTH - 32'(pdq_read_idx);

  a_drop_unstarted :
  assert property (@(posedge clk) disable iff (!rst_n)
      drop_take |-> (drop_age < 32'(pdq_held)) && !pdq_discarded[drop_idx] &&
      !((drop_idx == pdq_read_idx) && started));

  a_drop_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      (drop_req && !drop_take) |=> (drop_req && $stable(
      drop_idx
  )));

  a_drop_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      drop_req |-> !(push_valid && (pdq_wr_idx == drop_idx)));

  a_read_not_discarded :
  assert property (@(posedge clk) disable iff (!rst_n) read_take |-> !head_discarded && !drop_req);

  a_load_not_discarded :
  assert property (@(posedge clk) disable iff (!rst_n)
      load |-> !pdq_discarded[pdq_load_idx] && !load_flr);

  // A stopped walk leaves nothing to follow, and no walk of a discarded PD is issued.
  a_walk_not_discarded :
  assert property (@(posedge clk) disable iff (!rst_n)
      walk_take |-> !pdq_discarded[cursor_idx] && !(drop_take && drop_cursor));

  a_skip_owned :
  assert property (@(posedge clk) disable iff (!rst_n) skip |-> (ptrq_count != '0));

  a_started_head :
  assert property (@(posedge clk) disable iff (!rst_n)
      started |-> (pdq_held != pdq_waiting) && !head_discarded);

  a_egress_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) egress_used <= EGRESS_CNT_W'(EGRESS_BEATS));

  a_link_room :
  assert property (@(posedge clk) disable iff (!rst_n) link_push |-> link_room);

  a_link_departed :
  assert property (@(posedge clk) disable iff (!rst_n) link_departed <= link_count);

  // A frame end always belongs to a queued frame that has not left yet.
  a_frame_end_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      egress_frame_end |-> (link_departed < link_count));

  a_retire_requested :
  assert property (@(posedge clk) disable iff (!rst_n) retire_take |-> retire_valid);

  // A copy count lands once, on a queued replicated entry still waiting for it.
  int unsigned outcome_age;  // entries ahead of the counted one

  assign outcome_age = (outcome_idx >= link_rd_idx) ? 32'(outcome_idx - link_rd_idx) :
      32'(outcome_idx) + LINK_DEPTH - 32'(link_rd_idx);

  a_outcome_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      outcome_valid |-> !link_known[outcome_idx] && (outcome_age < 32'(link_count)));

  a_link_config :
  assert property (@(posedge clk) disable iff (!rst_n) LINK_DEPTH <= (2 ** LINK_IDX_W));

  a_pdq_live :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(pdq_live) == 32'(pdq_held));

  a_link_held :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(link_held) == 32'(link_count));

  a_hr_entries_held :
  assert property (@(posedge clk) disable iff (!rst_n) (pdq_hr & ~(pdq_live & ~pdq_discarded)) == '0);

  // An entry is empty in the cycle it is filled, so the watchdog sees every frame apart.
  a_hr_entry_filled :
  assert property (@(posedge clk) disable iff (!rst_n) push_valid |-> !pdq_hr[pdq_wr_idx]);

  a_held_in_entries :
  assert property (@(posedge clk) disable iff (!rst_n) held_valid |-> pdq_hr[pdq_read_idx]);

  // The occupancy of a stopped frame leaves once, before its link entry is written
  // or while the entry waits for its last beat, so never in the cycle of its retire.
  a_stall_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      stall_take |-> entry_stall_req ? (link_waiting[entry_stall_idx] &&
      !link_stall_out[entry_stall_idx]) : (frame_stall_req && !stall_out_q));

  a_stall_before_entry :
  assert property (@(posedge clk) disable iff (!rst_n) link_push |-> !frame_stall_req);

  a_retire_departed :
  assert property (@(posedge clk) disable iff (!rst_n) retire_valid |-> !link_waiting[link_rd_idx]);

  a_link_waiting :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(
      link_waiting
  ) == 32'(link_count) - 32'(link_departed));

  a_frame_end_oldest :
  assert property (@(posedge clk) disable iff (!rst_n)
      egress_frame_end |-> link_waiting[link_end_idx]);

  a_query_once :
  assert property (@(posedge clk) disable iff (!rst_n) query_take |-> query_req);

  a_stall_started :
  assert property (@(posedge clk) disable iff (!rst_n)
      (stall_out_q || asked_q || rep_charged_q) |-> started);

  a_egress_pop_known :
  assert property (@(posedge clk) disable iff (!rst_n) egress_pop |-> (egress_used != '0));
`endif

endmodule
