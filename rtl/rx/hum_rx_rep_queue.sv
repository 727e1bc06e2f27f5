// Replication queue of admission: frames waiting for their copies, in arrival order.
module hum_rx_rep_queue
  import hum_pkg::*;
#(
    parameter  hum_cfg_t    CFG     = HUM_CFG_LARGE,
    parameter  type         rec_t   = hum_pkg::rx_rep_rec_t,
    localparam int unsigned DEPTH   = CFG.rep_entries,
    localparam int unsigned ROW_W   = $clog2(DEPTH),
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    // ACCEPTANCE
    input logic                     alloc_valid,
    input logic [CFG.functions-1:0] alloc_bitmap,
    input rec_t                     alloc_rec,

    // END OF FRAME, IN ACCEPTANCE ORDER
    input logic              end_valid,
    input logic [CELL_W-1:0] end_head,
    input logic              end_drop,

    // HEAD ENTRY
    output logic              head_valid,
    output rec_t              head_rec,
    output logic [CELL_W-1:0] head_cell,
    output logic              head_dead,    // dropped at end of frame
    output logic              head_any,     // a copy is left
    output logic              head_single,  // exactly one copy is left
    output logic [FUNC_W-1:0] head_func,    // lowest function left
    input  logic              head_take,    // one copy issued
    input  logic              head_pop,     // entry finished

    // FUNCTION-LEVEL RESET SWEEP
    input  logic              sweep_valid,
    input  logic [FUNC_W-1:0] sweep_func,
    output logic              sweep_done,
    output logic              sweep_active,

    // ENTRY ACCOUNTS
    // An entry counts from its acceptance until admission closes it with its last
    // copy, which can be after it left the head.
    input  logic                                  close_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input  rec_t                                  close_rec,    // length and copies unused
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [    CNT_W-1:0]                  xoff_level,
    input  logic [    CNT_W-1:0]                  cells_limit,
    input  logic [CFG.ports-1:0][CFG.classes-1:0] lossless,
    output logic [CFG.ports-1:0][CFG.classes-1:0] xoff,
    output logic [    CNT_W-1:0]                  cells_used,

    output logic [COUNT_W-1:0] count  // entries held
);

  localparam int unsigned F = CFG.functions;

  typedef logic [F-1:0] bitmap_t;
  typedef logic [ROW_W-1:0] row_t;

  typedef struct packed {
    logic [CELL_W-1:0] head;
    logic              drop;
  } end_rec_t;

  // SWEEP MASK
  // The mask applies to every copy of the bitmaps outside the RAM from the start
  // cycle to the done cycle, so the RAM sweep needs to cover each row once.
  bitmap_t sweep_mask;
  bitmap_t start_mask;
  bitmap_t mask_now;

  always_comb begin
    for (int unsigned f = 0; f < F; f++) start_mask[f] = (sweep_func != FUNC_W'(f));
  end

  assign mask_now = sweep_active ? sweep_mask : (sweep_valid ? start_mask : '1);

  // POINTERS
  row_t tail_row;  // next row to allocate
  row_t end_row;  // next row to end
  row_t read_row;  // next row to prefetch
  logic [COUNT_W-1:0] ready_count;  // ended and not yet prefetched
  logic prefetch;
  logic prefetch_pending;
  logic next_valid;
  logic head_load;  // next entry moves to the head

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tail_row    <= '0;
      end_row     <= '0;
      read_row    <= '0;
      ready_count <= '0;
      count       <= '0;
    end else begin
      if (alloc_valid) tail_row <= tail_row + 1'b1;
      if (end_valid) end_row <= end_row + 1'b1;
      if (prefetch) read_row <= read_row + 1'b1;
      ready_count <= ready_count + COUNT_W'(end_valid) - COUNT_W'(prefetch);
      count       <= count + COUNT_W'(alloc_valid) - COUNT_W'(head_valid && head_pop);
    end
  end

  // MEMORIES
  logic     sweep_read;
  row_t     sweep_row;
  logic     sweep_write;
  row_t     sweep_write_row;
  bitmap_t  sweep_write_data;
  bitmap_t  bitmap_rdata;
  rec_t     rec_rdata;
  end_rec_t end_rdata;
  end_rec_t end_in;

  assign end_in = '{head: end_head, drop: end_drop};

  hum_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(F)
  ) u_bitmap (
      .clk  (clk),
      .we   (alloc_valid || sweep_write),
      .waddr(alloc_valid ? tail_row : sweep_write_row),
      .wdata(alloc_valid ? (alloc_bitmap & mask_now) : sweep_write_data),
      .re   (prefetch || sweep_read),
      .raddr(prefetch ? read_row : sweep_row),
      .rdata(bitmap_rdata)
  );

  hum_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH($bits(rec_t))
  ) u_record (
      .clk  (clk),
      .we   (alloc_valid),
      .waddr(tail_row),
      .wdata(alloc_rec),
      .re   (prefetch),
      .raddr(read_row),
      .rdata(rec_rdata)
  );

  hum_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH($bits(end_rec_t))
  ) u_end (
      .clk  (clk),
      .we   (end_valid),
      .waddr(end_row),
      .wdata(end_in),
      .re   (prefetch),
      .raddr(read_row),
      .rdata(end_rdata)
  );

  // PREFETCH
  // Up to two entries wait behind the head. A read is issued from registered
  // counts only, which keeps the head pop off the RAM read enables, and the second
  // entry covers the cycle that this costs. The entries are a ring, so the head pop
  // moves no data between them.
  localparam int unsigned NEXT_DEPTH = 2;

  rec_t                 next_rec                                      [NEXT_DEPTH];
  bitmap_t              next_bitmap                                   [NEXT_DEPTH];
  logic    [CELL_W-1:0] next_cell                                     [NEXT_DEPTH];
  logic                 next_dead                                     [NEXT_DEPTH];
  logic    [       1:0] next_count;
  logic                 next_read;  // entry that the head takes next
  logic                 next_write;  // entry that the read data fills

  assign next_valid = (next_count != '0);
  assign head_load = next_valid && (!head_valid || head_pop);
  assign prefetch = (ready_count != '0) && ((32'(next_count) + 32'(prefetch_pending)) < NEXT_DEPTH);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prefetch_pending <= 1'b0;
      next_count       <= '0;
      next_read        <= 1'b0;
      next_write       <= 1'b0;
    end else begin
      prefetch_pending <= prefetch;
      next_count       <= next_count + 2'(prefetch_pending) - 2'(head_load);
      if (head_load) next_read <= !next_read;
      if (prefetch_pending) next_write <= !next_write;
    end
  end

  always_ff @(posedge clk) begin
    next_bitmap[0] <= next_bitmap[0] & mask_now;
    next_bitmap[1] <= next_bitmap[1] & mask_now;
    if (prefetch_pending) begin
      next_rec[next_write]    <= rec_rdata;
      next_bitmap[next_write] <= bitmap_rdata & mask_now;
      next_cell[next_write]   <= end_rdata.head;
      next_dead[next_write]   <= end_rdata.drop;
    end
  end

  // HEAD
  // The lowest function left, the count flags and the rest of the bitmap are
  // registered, each computed from the value the bitmap takes next, so the
  // decision reads flops only. The lowest function is picked on the entry being
  // loaded and on the rest, and the take and pop just select between them.
  localparam int unsigned LEVELS = $clog2(F);
  localparam int unsigned LEAVES = 2 ** LEVELS;

  typedef struct packed {
    logic              any;
    logic              many;  // two or more bits set
    logic [FUNC_W-1:0] func;  // lowest bit set
  } pick_t;

  bitmap_t rest;  // bits left above head_func
  bitmap_t load_bitmap;
  bitmap_t load_rest;
  pick_t   load_pick;
  bitmap_t take_bitmap;
  bitmap_t take_rest;
  pick_t   take_pick;
  logic    head_kept;  // sweep leaves head_func set
  logic    first_kept;

  // A balanced tree keeps the pick at LEVELS mux stages. A prefix OR over the
  // bitmap was mapped by abc as an OR chain about 40 gates deep.
  function automatic pick_t pick_lowest(bitmap_t bits);
    logic  [LEAVES-1:0] padded;
    pick_t              node   [LEAVES];
    pick_t              low;
    pick_t              high;
    padded = LEAVES'(bits);
    for (int unsigned i = 0; i < LEAVES; i++) begin
      node[i] = '{any: padded[i], many: 1'b0, func: '0};
    end
    for (int unsigned level = 0; level < LEVELS; level++) begin
      for (int unsigned i = 0; i < (LEAVES >> (level + 1)); i++) begin
        low          = node[2*i];
        high         = node[2*i+1];
        node[i].any  = low.any || high.any;
        node[i].many = low.many || high.many || (low.any && high.any);
        node[i].func = (low.any || !high.any) ? low.func : (high.func | FUNC_W'(1 << level));
      end
    end
    return node[0];
  endfunction

  function automatic bitmap_t clear_bit(bitmap_t bits, logic [FUNC_W-1:0] func);
    bitmap_t cleared;
    for (int unsigned f = 0; f < F; f++) begin
      cleared[f] = bits[f] && (func != FUNC_W'(f));
    end
    return cleared;
  endfunction

  function automatic logic holds(bitmap_t bits, logic [FUNC_W-1:0] func);
    logic found;
    found = 1'b0;
    for (int unsigned f = 0; f < F; f++) begin
      if (func == FUNC_W'(f)) found = bits[f];
    end
    return found;
  endfunction

  always_comb begin
    load_bitmap = next_bitmap[next_read] & mask_now;
    load_pick   = pick_lowest(load_bitmap);
    load_rest   = clear_bit(load_bitmap, load_pick.func);
    take_bitmap = rest & mask_now;
    take_pick   = pick_lowest(take_bitmap);
    take_rest   = clear_bit(take_bitmap, take_pick.func);
  end

  // The swept function is compared with head_func directly, which keeps the
  // sweep's start off a 260-input select.
  always_comb begin
    if (sweep_active) head_kept = holds(sweep_mask, head_func);
    else head_kept = !(sweep_valid && (sweep_func == head_func));
  end

  assign first_kept = head_any && head_kept;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_valid <= 1'b0;
    end else if (head_load) begin
      head_valid <= 1'b1;
    end else if (head_pop) begin
      head_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (head_load) begin
      head_rec    <= next_rec[next_read];
      head_cell   <= next_cell[next_read];
      head_dead   <= next_dead[next_read];
      rest        <= load_rest;
      head_func   <= load_pick.func;
      head_any    <= load_pick.any;
      head_single <= load_pick.any && !load_pick.many;
    end else if (head_take || !first_kept) begin
      rest        <= take_rest;
      head_func   <= take_pick.func;
      head_any    <= take_pick.any;
      head_single <= take_pick.any && !take_pick.many;
    end else begin
      rest        <= take_bitmap;
      head_single <= !take_pick.any;
    end
  end

  // RAM SWEEP
  // Each row is read and written back without the function's bit. The read port
  // goes to the prefetch first and the write port to acceptance first. A row that
  // acceptance writes between the sweep's read and its write-back already has the
  // mask, so the stale write-back is dropped.
  logic    sweep_rows_left;
  logic    sweep_inflight;
  row_t    sweep_inflight_row;
  logic    sweep_inflight_stale;
  logic    hold_valid;
  row_t    hold_row;
  bitmap_t hold_data;
  logic    capture_write;  // read data written back at once
  logic    capture_hold;
  logic    sweep_last;

  assign sweep_read = sweep_active && sweep_rows_left && !prefetch && !hold_valid &&
      !(sweep_inflight && alloc_valid);
  assign capture_write = sweep_inflight && !sweep_inflight_stale && !alloc_valid;
  assign capture_hold = sweep_inflight && !sweep_inflight_stale && alloc_valid &&
      (tail_row != sweep_inflight_row);
  assign sweep_write = capture_write || (hold_valid && !alloc_valid);
  assign sweep_write_row = capture_write ? sweep_inflight_row : hold_row;
  assign sweep_write_data = capture_write ? (bitmap_rdata & mask_now) : hold_data;
  assign sweep_last = sweep_active && !sweep_rows_left && !sweep_inflight && !hold_valid;
  assign sweep_done = sweep_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_active         <= 1'b0;
      sweep_mask           <= '1;
      sweep_row            <= '0;
      sweep_rows_left      <= 1'b0;
      sweep_inflight       <= 1'b0;
      sweep_inflight_row   <= '0;
      sweep_inflight_stale <= 1'b0;
      hold_valid           <= 1'b0;
      hold_row             <= '0;
    end else begin
      if (sweep_valid && !sweep_active) begin
        sweep_active    <= 1'b1;
        sweep_mask      <= start_mask;
        sweep_row       <= '0;
        sweep_rows_left <= 1'b1;
      end else if (sweep_last) begin
        sweep_active <= 1'b0;
        sweep_mask   <= '1;
      end
      if (sweep_read) begin
        sweep_row <= sweep_row + 1'b1;
        if (sweep_row == row_t'(DEPTH - 1)) sweep_rows_left <= 1'b0;
      end
      sweep_inflight       <= sweep_read;
      sweep_inflight_row   <= sweep_row;
      sweep_inflight_stale <= alloc_valid && (tail_row == sweep_row);
      if (capture_hold) begin
        hold_valid <= 1'b1;
        hold_row   <= sweep_inflight_row;
      end else if (hold_valid && (!alloc_valid || (tail_row == hold_row))) begin
        hold_valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (capture_hold) hold_data <= bitmap_rdata & mask_now;
  end

  // ENTRY ACCOUNTS
  // An entry whose last copy has left the head but may still go back to it is
  // held, so the frame count falls at the close and not at the pop.
  logic [COUNT_W-1:0] held;  // entries accepted and not yet closed

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cells_used <= '0;
      held       <= '0;
    end else if (alloc_valid) begin
      cells_used <= cells_used + CNT_W'(alloc_rec.ncells);
      held       <= held + 1'b1;
    end else if (close_valid) begin
      cells_used <= cells_used - CNT_W'(close_rec.ncells);
      held       <= held - 1'b1;
    end
  end

  // REPLICATION XOFF
  // Every lossless pair is paused, whatever frames the queue holds, because a port
  // can switch to another lossless class within its response. The cell level
  // leaves ROOM_CELLS below the limit: for each port 540 cycles of 129-byte frames
  // and a jumbo frame already started, plus the skid FIFO.
  localparam int unsigned RESPONSE_CELLS = 252;
  localparam int unsigned STARTED_CELLS = 72;
  localparam int unsigned SKID_CELLS = 87;
  localparam int unsigned ROOM_CELLS = CFG.ports * (RESPONSE_CELLS + STARTED_CELLS) + SKID_CELLS;

  logic over_entries;
  logic over_cells;

  assign over_entries = ((CNT_W + 1)'(held) >= (CNT_W + 1)'(xoff_level));
  assign over_cells = (cells_used != '0) &&
      (((CNT_W + 1)'(cells_used) + (CNT_W + 1)'(ROOM_CELLS)) >= (CNT_W + 1)'(cells_limit));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      xoff <= '0;
    end else begin
      xoff <= lossless & {(CFG.ports * CFG.classes) {over_entries || over_cells}};
    end
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  initial begin
    a_depth_power :
    assert (2 ** ROW_W == DEPTH)
    else $fatal(1, "hum_rx_rep_queue: entries must be a power of two");
  end

  a_alloc_room :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_valid |-> (32'(count) < DEPTH));

  a_end_allocated :
  assert property (@(posedge clk) disable iff (!rst_n)
      end_valid |-> (32'(ready_count) + 32'(next_count) + 32'(head_valid) +
      32'(prefetch_pending) < 32'(count) + 32'(alloc_valid)));

  a_next_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      (32'(next_count) + 32'(prefetch_pending)) <= NEXT_DEPTH);

  a_take_live :
  assert property (@(posedge clk) disable iff (!rst_n) head_take |-> (head_valid && head_any));

  a_pop_live :
  assert property (@(posedge clk) disable iff (!rst_n) head_pop |-> head_valid);

  a_one_sweep :
  assert property (@(posedge clk) disable iff (!rst_n) sweep_valid |-> !sweep_active);

  a_swept_head :
  assert property (@(posedge clk) disable iff (!rst_n)
      (sweep_active && head_valid) |-> (((rest & ~sweep_mask) == '0) &&
      (!head_any || holds(
      sweep_mask, head_func
  ))));

  // Registered head against a prefix-OR find-first of the whole bitmap
  function automatic bitmap_t lowest(bitmap_t bits);
    bitmap_t prefix;
    prefix = bits;
    for (int unsigned span = 1; span < F; span = span * 2) begin
      prefix = prefix | (prefix << span);
    end
    return bits & ~(prefix << 1);
  endfunction

  function automatic logic [FUNC_W-1:0] encode(bitmap_t one_hot);
    logic [FUNC_W-1:0] func;
    func = '0;
    for (int unsigned f = 0; f < F; f++) begin
      if (one_hot[f]) func = func | FUNC_W'(f);
    end
    return func;
  endfunction

  bitmap_t check_bitmap;
  bitmap_t check_first;
  logic    check_lowest;
  logic    check_flags;

  always_comb begin
    for (int unsigned f = 0; f < F; f++) begin
      check_bitmap[f] = rest[f] || (head_any && (head_func == FUNC_W'(f)));
    end
    check_first = lowest(check_bitmap);
    check_lowest = (encode(check_first) == head_func) && (check_first == (check_bitmap & ~rest));
    check_flags = (head_any == (check_bitmap != '0)) && (head_single == (head_any && (rest == '0)));
  end

  a_head_func_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      (head_valid && head_any) |-> (32'(head_func) < F));

  a_head_lowest :
  assert property (@(posedge clk) disable iff (!rst_n) head_valid |-> check_lowest);

  a_head_flags :
  assert property (@(posedge clk) disable iff (!rst_n) head_valid |-> check_flags);

  a_one_account_op :
  assert property (@(posedge clk) disable iff (!rst_n) !(alloc_valid && close_valid));

  a_cells_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      close_valid |-> (cells_used >= CNT_W'(close_rec.ncells)));

  a_held_range :
  assert property (@(posedge clk) disable iff (!rst_n) held >= count);

  a_close_held :
  assert property (@(posedge clk) disable iff (!rst_n) close_valid |-> (held != '0));

  a_write_ports :
  assert property (@(posedge clk) disable iff (!rst_n) !(capture_write && hold_valid));
`endif

endmodule
