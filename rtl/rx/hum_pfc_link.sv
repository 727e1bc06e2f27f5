// Watchdog judgement of the host links, and the headroom of frames that stopped links hold.
module hum_pfc_link
  import hum_pkg::*;
#(
    parameter hum_cfg_t CFG = HUM_CFG_LARGE,
    parameter type cfg_t = hum_pkg::rx_cfg_t,
    parameter type hr_t = hum_pkg::acct_hr_t
) (
    input logic clk,
    input logic rst_n,

    // CONFIGURATION
    /* verilator lint_off UNUSEDSIGNAL */
    input cfg_t cfg,  // watchdog limit only
    /* verilator lint_on UNUSEDSIGNAL */
    input logic tick_last,  // last cycle of a tick
    input logic [CFG.hosts-1:0] link_hold,  // flushes of the host's queues keep drop mode

    // HOST OUTPUTS
    input logic [CFG.hosts-1:0] out_stall,  // a beat offered and not taken
    input logic [CFG.hosts-1:0] held_valid,  // frame being read holds a headroom charge
    input hr_t [CFG.hosts-1:0] held_hr,
    input logic [CFG.hosts-1:0][NCELL_W-1:0] held_left,  // its cells not yet read
    input logic [CFG.hosts-1:0][CELL_W-1:0] held_head,
    input logic [CFG.hosts-1:0][CFG.egress_frames-1:0] hr_entries,  // output frames with a charge
    output logic [CFG.hosts-1:0] out_drop,
    input logic [CFG.hosts-1:0] slot_free_in,  // from the read engine
    output logic [CFG.hosts-1:0] slot_free_out,  // to the queue manager

    // HEADROOM RETURNS
    input  logic hr_in_valid,
    input  hr_t  hr_in,
    output logic hr_out_valid,
    output hr_t  hr_out,

    // CELLS OF FRAMES WHOSE HEADROOM WENT BACK EARLY
    output logic [CELL_W:0] hr_early_cells
);

  localparam int unsigned HOSTS = CFG.hosts;
  localparam int unsigned HOST_IDX_W = (HOSTS > 1) ? $clog2(HOSTS) : 1;
  localparam int unsigned SLOT_CNT_W = $clog2(CFG.egress_frames + 1);
  localparam int unsigned ENTRIES = CFG.egress_frames;
  localparam logic [WDOG_CNT_W-1:0] TICKS_MAX = '1;
  localparam int unsigned REFUSED_W = WDOG_TICK_W + 1;

  // OUTPUT JUDGEMENT
  // A host output is judged on the ticks counted from reset. A tick is stalled when
  // the link offered a beat and took none in every one of its cycles, or when one
  // lossless frame stayed in the output through all of it, being read or waiting
  // behind another frame, while the link refused an offered beat in at least half
  // of its cycles. The second case catches a host that takes a beat now and then,
  // and the refusals keep it from judging a host that takes what it is offered. An
  // entry cannot leave and be filled again in one cycle, so a later frame in the
  // same entry never continues a kept bit. A link due to leave stays in drop mode
  // while link_hold is high, because a flush of the host's queues started under the
  // link's drop mode would discard frames admitted after it left.
  //
  // Refused cycles count up and all others down, so the sign at the tick end tells
  // whether half were refused, with no compare against the tick length.
  logic [HOSTS-1:0]                 out_active_q;  // a cycle of this tick was not a stall
  logic [HOSTS-1:0][WDOG_CNT_W-1:0] out_ticks_q;
  logic [HOSTS-1:0]                 out_drop_q;
  logic [HOSTS-1:0][   ENTRIES-1:0] out_kept_q;  // lossless in every cycle of this tick so far
  logic [HOSTS-1:0][   ENTRIES-1:0] out_kept;
  logic [HOSTS-1:0][ REFUSED_W-1:0] out_refused_q;  // refused cycles less the others, so far
  logic [HOSTS-1:0]                 out_refusing;  // refused in at least half of this tick
  logic [HOSTS-1:0]                 out_stalled;
  logic [HOSTS-1:0][WDOG_CNT_W-1:0] out_ticks;
  logic [HOSTS-1:0]                 out_enter;
  logic [HOSTS-1:0]                 out_leave;
  logic [HOSTS-1:0]                 out_ready;  // a tick that was not stalled has ended
  logic [HOSTS-1:0]                 out_pending_q;  // the link may leave once the hold clears

  always_comb begin
    for (int unsigned h = 0; h < HOSTS; h++) begin
      out_kept[h] = out_kept_q[h] & hr_entries[h];
      out_refusing[h] = out_stall[h] ?
          ($signed(out_refused_q[h]) >= -1) : ($signed(out_refused_q[h]) >= 1);
      out_stalled[h] = tick_last && ((!out_active_q[h] && out_stall[h]) ||
          ((out_kept[h] != '0) && out_refusing[h]));
      out_ticks[h] = (out_ticks_q[h] == TICKS_MAX) ? TICKS_MAX : out_ticks_q[h] + 1'b1;
      out_enter[h] = !out_drop_q[h] && out_stalled[h] && (cfg.wdog_limit != '0) &&
          (out_ticks[h] >= cfg.wdog_limit);
      out_ready[h] = tick_last ? !out_stalled[h] : out_pending_q[h];
      out_leave[h] = out_drop_q[h] && out_ready[h] && !link_hold[h];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_active_q <= '0;
      out_kept_q <= '1;
      out_refused_q <= '0;
      out_ticks_q <= '0;
      out_drop_q <= '0;
      out_pending_q <= '0;
    end else begin
      for (int unsigned h = 0; h < HOSTS; h++) begin
        if (tick_last) out_active_q[h] <= 1'b0;
        else if (!out_stall[h]) out_active_q[h] <= 1'b1;

        out_kept_q[h] <= tick_last ? '1 : out_kept[h];

        if (tick_last) out_refused_q[h] <= '0;
        else if (out_stall[h]) out_refused_q[h] <= out_refused_q[h] + 1'b1;
        else out_refused_q[h] <= out_refused_q[h] - 1'b1;

        if (tick_last) begin
          if (out_stalled[h] && !out_drop_q[h] && !out_enter[h] && (cfg.wdog_limit != '0)) begin
            out_ticks_q[h] <= out_ticks[h];
          end else begin
            out_ticks_q[h] <= '0;
          end
        end

        if (out_enter[h]) out_drop_q[h] <= 1'b1;
        else if (out_leave[h]) out_drop_q[h] <= 1'b0;
        out_pending_q[h] <= out_drop_q[h] && out_ready[h] && link_hold[h];
      end
    end
  end

  assign out_drop = out_drop_q;

  // SLOTS OF A STOPPED OUTPUT
  // Discarded frames at the head of a stopped output pop at once, and their slots
  // would let the queue manager drain the host's queues into discards. The slots
  // are kept until drop mode ends, so the queues stall and the queue rules flush
  // them and refuse their copies. Kept slots go back one per cycle in cycles with
  // no slot of the read engine.
  logic [HOSTS-1:0][SLOT_CNT_W-1:0] slots_kept_q;
  logic [HOSTS-1:0]                 slot_return;

  always_comb begin
    for (int unsigned h = 0; h < HOSTS; h++) begin
      slot_return[h]   = !out_drop_q[h] && !slot_free_in[h] && (slots_kept_q[h] != '0);
      slot_free_out[h] = out_drop_q[h] ? 1'b0 : (slot_free_in[h] || slot_return[h]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slots_kept_q <= '0;
    end else begin
      for (int unsigned h = 0; h < HOSTS; h++) begin
        if (out_drop_q[h] && slot_free_in[h]) slots_kept_q[h] <= slots_kept_q[h] + 1'b1;
        else if (slot_return[h]) slots_kept_q[h] <= slots_kept_q[h] - 1'b1;
      end
    end
  end

  // HEADROOM OF A STOPPED FRAME
  // The frame that a stopped output has begun to read can neither be discarded nor
  // finish, so its headroom goes back as soon as the output is in drop mode. Its own
  // return comes later, after its last cell is read (unicast) or its last copy ends
  // (replicated), and the first return that matches it from then on is dropped.
  // Returns of equal size for one pair are interchangeable, so the accounts end up
  // the same whichever one is dropped.
  //
  // A replicated frame can be read by several stopped outputs at once. Only one of
  // them takes its charge back, and no other output takes it again until the
  // dropped return has put the frame back in its pair's count.
  //
  // A replicated frame can end on its output long before its last copy ends
  // elsewhere. Its owed return then moves to a shared table, so that the output can
  // return the headroom of its next frame early. Each frame whose charge went back
  // early takes one of hosts slots until its own return is dropped, which keeps
  // hr_early_cells within the stall reserve. An owed return waiting for the table
  // holds a slot, so the table of hosts entries always has room for it.
  localparam int unsigned OWED = HOSTS;
  localparam int unsigned SLOT_W = $clog2(HOSTS + OWED + 1);
  localparam int unsigned MATCH_W = HOSTS + OWED;

  logic [     HOSTS-1:0]             holder;  // owns an early return not yet matched
  logic [     HOSTS-1:0]             same_frame;
  logic [     HOSTS-1:0]             want;  // could return its frame's charge now
  logic [     HOSTS-1:0]             move;
  logic [     HOSTS-1:0]             moved_q;  // returned early, last cell not read yet
  logic [     HOSTS-1:0]             owed_q;  // last cell read, its own return still to drop
  logic [     HOSTS-1:0]             send_q;  // early return still to send
  hr_t  [     HOSTS-1:0]             moved_hr_q;
  logic [     HOSTS-1:0][CELL_W-1:0] moved_head_q;
  logic [    SLOT_W-1:0]             slots_used;
  logic [    SLOT_W-1:0]             slots_free;
  logic [     HOSTS-1:0]             match;
  logic [   MATCH_W-1:0]             match_all;
  logic [   MATCH_W-1:0]             hit_all;
  logic                              drop_in;
  logic [     HOSTS-1:0]             drop_hit;  // the owed return taken by this input
  logic                              pass;
  logic                              send;
  logic [HOST_IDX_W-1:0]             send_host;

  // Owed returns of replicated frames
  logic [      OWED-1:0]             table_valid_q;
  hr_t  [      OWED-1:0]             table_hr_q;
  logic [      OWED-1:0][CELL_W-1:0] table_head_q;
  logic [      OWED-1:0]             table_match;
  logic [      OWED-1:0]             table_hit;
  logic [     HOSTS-1:0]             store_ready;
  logic [     HOSTS-1:0]             store;  // the owed return moves to the table
  logic [      OWED-1:0]             table_take;
  hr_t                               store_hr;
  logic [    CELL_W-1:0]             store_head;

  assign holder = moved_q | owed_q | send_q;

  always_comb begin
    slots_used = SLOT_W'($countones(holder)) + SLOT_W'($countones(table_valid_q));
    slots_free = (slots_used >= SLOT_W'(HOSTS)) ? '0 : SLOT_W'(HOSTS) - slots_used;
  end

  always_comb begin
    logic [SLOT_W-1:0] ahead;
    ahead = '0;
    for (int unsigned h = 0; h < HOSTS; h++) begin
      same_frame[h] = 1'b0;
      for (int unsigned k = 0; k < HOSTS; k++) begin
        if (k != h && holder[k] && moved_hr_q[k].rep && moved_head_q[k] == held_head[h]) begin
          same_frame[h] = 1'b1;
        end
        if (k < h && held_hr[k].rep && held_head[k] == held_head[h] && out_drop_q[k] &&
            held_valid[k] && !holder[k]) begin
          same_frame[h] = 1'b1;
        end
      end
      for (int unsigned i = 0; i < OWED; i++) begin
        if (table_valid_q[i] && table_head_q[i] == held_head[h]) same_frame[h] = 1'b1;
      end
      want[h] = out_drop_q[h] && held_valid[h] && !holder[h] && !(held_hr[h].rep && same_frame[h]);
      move[h] = want[h] && (ahead < slots_free);
      ahead   = ahead + SLOT_W'(want[h]);
    end
  end

  always_comb begin
    for (int unsigned h = 0; h < HOSTS; h++) begin
      match[h] = hr_in_valid && owed_q[h] && (hr_in == moved_hr_q[h]);
    end
    for (int unsigned i = 0; i < OWED; i++) begin
      table_match[i] = hr_in_valid && table_valid_q[i] && (hr_in == table_hr_q[i]);
    end
    match_all = {table_match, match};
    hit_all   = match_all & (~match_all + 1'b1);
    drop_hit  = hit_all[HOSTS-1:0];
    table_hit = hit_all[MATCH_W-1:HOSTS];
    drop_in   = (match_all != '0);
  end

  assign pass = hr_in_valid && !drop_in;

  always_comb begin
    send      = 1'b0;
    send_host = '0;
    for (int h = HOSTS - 1; h >= 0; h--) begin
      if (send_q[h]) begin
        send      = !pass;
        send_host = HOST_IDX_W'(h);
      end
    end
  end

  // Table store, lowest host into the lowest free entry, one a cycle
  always_comb begin
    logic found;
    for (int unsigned h = 0; h < HOSTS; h++) begin
      store_ready[h] = owed_q[h] && moved_hr_q[h].rep && !send_q[h] && !drop_hit[h];
    end
    store = store_ready & (~store_ready + 1'b1);
    table_take = '0;
    found = 1'b0;
    for (int unsigned i = 0; i < OWED; i++) begin
      if (!table_valid_q[i] && !found && (store != '0)) begin
        table_take[i] = 1'b1;
        found = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      moved_q <= '0;
      owed_q  <= '0;
      send_q  <= '0;
    end else begin
      for (int unsigned h = 0; h < HOSTS; h++) begin
        if (move[h]) moved_q[h] <= 1'b1;
        else if (moved_q[h] && !held_valid[h]) moved_q[h] <= 1'b0;

        if (moved_q[h] && !held_valid[h]) owed_q[h] <= 1'b1;
        else if (drop_hit[h] || store[h]) owed_q[h] <= 1'b0;

        if (move[h]) send_q[h] <= 1'b1;
        else if (send && (send_host == HOST_IDX_W'(h))) send_q[h] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned h = 0; h < HOSTS; h++) begin
      if (move[h]) begin
        moved_hr_q[h]   <= held_hr[h];
        moved_head_q[h] <= held_head[h];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_valid_q <= '0;
    end else begin
      for (int unsigned i = 0; i < OWED; i++) begin
        if (table_take[i]) table_valid_q[i] <= 1'b1;
        else if (table_hit[i]) table_valid_q[i] <= 1'b0;
      end
    end
  end

  always_comb begin
    store_hr   = '0;
    store_head = '0;
    for (int unsigned h = 0; h < HOSTS; h++) begin
      if (store[h]) begin
        store_hr   = moved_hr_q[h];
        store_head = moved_head_q[h];
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned i = 0; i < OWED; i++) begin
      if (table_take[i]) begin
        table_hr_q[i]   <= store_hr;
        table_head_q[i] <= store_head;
      end
    end
  end

  assign hr_out_valid = pass || send;
  assign hr_out = pass ? hr_in : moved_hr_q[send_host];

  // EARLY CELLS
  // A frame's cells count here from the cycle its early return leaves the pools,
  // two cycles after the send, and each unicast cell leaves in the cycle it is back
  // in the free count, three cycles after its read. A replicated frame's cells are
  // freed only when its last copy ends, so they count until its return is dropped,
  // in the table once its output has read it.
  logic [HOSTS-1:0]              early_q;
  logic [HOSTS-1:0]              send_mine;
  logic [HOSTS-1:0]              early_set;
  logic [HOSTS-1:0][NCELL_W-1:0] left_q;
  logic [HOSTS-1:0][NCELL_W-1:0] early_part;
  logic [ CELL_W:0]              early_sum;

  always_comb begin
    early_sum = '0;
    for (int unsigned h = 0; h < HOSTS; h++) begin
      send_mine[h] = send && (send_host == HOST_IDX_W'(h));
      early_set[h] = send_mine[h] && (moved_hr_q[h].rep ? ((moved_q[h] || owed_q[h]) &&
          !drop_hit[h]) : (moved_q[h] && held_valid[h]));
      early_part[h] = !early_q[h] ? '0 : (moved_hr_q[h].rep ? moved_hr_q[h].ncells : left_q[h]);
      early_sum = early_sum + (CELL_W + 1)'(early_part[h]);
    end
    for (int unsigned i = 0; i < OWED; i++) begin
      if (table_valid_q[i]) early_sum = early_sum + (CELL_W + 1)'(table_hr_q[i].ncells);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      early_q        <= '0;
      left_q         <= '0;
      hr_early_cells <= '0;
    end else begin
      for (int unsigned h = 0; h < HOSTS; h++) begin
        if (early_set[h]) early_q[h] <= 1'b1;
        else if (moved_hr_q[h].rep ? (drop_hit[h] || store[h]) : (moved_q[h] && !held_valid[h]))
        begin
          early_q[h] <= 1'b0;
        end
      end
      left_q         <= held_left;
      hr_early_cells <= early_sum;
    end
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  a_out_enter_enabled :
  assert property (@(posedge clk) disable iff (!rst_n)
      (out_enter != '0) |-> (cfg.wdog_limit != '0));

  a_out_enter_leave :
  assert property (@(posedge clk) disable iff (!rst_n) (out_enter & out_leave) == '0);

  a_move_once :
  assert property (@(posedge clk) disable iff (!rst_n) (move & holder) == '0);

  a_owed_after_send :
  assert property (@(posedge clk) disable iff (!rst_n) (owed_q & moved_q) == '0);

  a_drop_owed :
  assert property (@(posedge clk) disable iff (!rst_n) (drop_hit & ~owed_q) == '0);

  a_hr_out_source :
  assert property (@(posedge clk) disable iff (!rst_n) hr_out_valid |-> (pass != send));

  a_early_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(hr_early_cells) <= HOSTS * MAX_FRAME_CELLS);

  a_early_holder :
  assert property (@(posedge clk) disable iff (!rst_n) (early_q & ~holder) == '0);

  a_slots_bound :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(slots_used) <= HOSTS);

  a_table_room :
  assert property (@(posedge clk) disable iff (!rst_n) (store != '0) |-> $onehot(table_take));

  a_table_take_free :
  assert property (@(posedge clk) disable iff (!rst_n) (table_take & table_valid_q) == '0);

  a_table_hit_valid :
  assert property (@(posedge clk) disable iff (!rst_n) (table_hit & ~table_valid_q) == '0);

  a_store_early :
  assert property (@(posedge clk) disable iff (!rst_n) (store & ~early_q) == '0);

  for (genvar i = 0; i < OWED; i++) begin : g_table_check
    for (genvar h = 0; h < HOSTS; h++) begin : g_host
      a_table_one_holder :
      assert property (@(posedge clk) disable iff (!rst_n)
          (table_valid_q[i] && holder[h] && moved_hr_q[h].rep) |->
          (table_head_q[i] != moved_head_q[h]));
    end
    for (genvar j = i + 1; j < OWED; j++) begin : g_entry
      a_table_one_entry :
      assert property (@(posedge clk) disable iff (!rst_n)
          (table_valid_q[i] && table_valid_q[j]) |-> (table_head_q[i] != table_head_q[j]));
    end
  end

  for (genvar h = 0; h < HOSTS; h++) begin : g_host_check
    a_slot_kept_range :
    assert property (@(posedge clk) disable iff (!rst_n) 32'(slots_kept_q[h]) <= CFG.egress_frames);

    a_out_drop_stalled :
    assert property (@(posedge clk) disable iff (!rst_n) $rose(
        out_drop_q[h]
    ) |-> $past(
        out_stall[h] || ((hr_entries[h] != '0) && ($signed(out_refused_q[h]) >= 1))
    ));

    a_held_left :
    assert property (@(posedge clk) disable iff (!rst_n)
        held_valid[h] |-> (held_left[h] != '0) && (held_left[h] <= held_hr[h].ncells));

    // One early return for a replicated frame among every output at once
    for (genvar k = 0; k < HOSTS; k++) begin : g_pair
      if (k != h) begin : g_other
        a_rep_one_holder :
        assert property (@(posedge clk) disable iff (!rst_n)
            (holder[h] && holder[k] && moved_hr_q[h].rep && moved_hr_q[k].rep) |->
            (moved_head_q[h] != moved_head_q[k]));
      end
    end
  end
`endif

endmodule
