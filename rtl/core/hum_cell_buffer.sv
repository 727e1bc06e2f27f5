// Banked cell buffer with free lists, chain links, copy counters and the reclaim walker.
module hum_cell_buffer
  import hum_pkg::*;
#(
    parameter  cb_cfg_t     CB         = cb_cfg_rx(HUM_CFG_LARGE),
    parameter  type         wr_t       = hum_pkg::cb_wr_t,
    parameter  type         walk_t     = hum_pkg::cb_walk_t,
    parameter  type         walk_rsp_t = hum_pkg::cb_walk_rsp_t,
    parameter  type         rd_t       = hum_pkg::cb_rd_t,
    parameter  type         rd_rsp_t   = hum_pkg::cb_rd_rsp_t,
    parameter  type         copy_t     = hum_pkg::cb_copy_t,
    parameter  type         chain_t    = hum_pkg::cb_chain_t,
    localparam int unsigned COUNT_W    = $clog2(CB.cells + 1)
) (
    input  logic clk,
    input  logic rst_n,
    output logic init_done,

    // reservation
    output logic [COUNT_W-1:0] cb_avail,
    input  logic               rsv_valid,
    input  logic [NCELL_W-1:0] rsv_cells,
    input  logic               rsv_ret_valid,
    input  logic [NCELL_W-1:0] rsv_ret_cells,

    // cell write
    input  logic              wr_valid,
    output logic              wr_ready,
    input  wr_t               wr,
    output logic [CELL_W-1:0] wr_ptr,

    // chain walk
    input  logic      walk_valid,
    output logic      walk_ready,
    input  walk_t     walk,
    output logic      walk_rsp_valid,
    output walk_rsp_t walk_rsp,

    // cell read
    input  logic    rd_valid,
    output logic    rd_ready,
    input  rd_t     rd,
    output logic    rd_rsp_valid,
    output rd_rsp_t rd_rsp,

    // ends of copies of a replicated frame
    input  logic  copy_valid,
    output logic  copy_ready,
    input  copy_t copy,
    output logic  copy_rsp_valid,
    output logic  copy_rsp_last,
    output logic  copy_rsp_hr,

    // whole chains to return
    input  logic   rcl_in_valid,
    output logic   rcl_in_ready,
    input  chain_t rcl_in,
    input  logic   rcl_rd_valid,
    output logic   rcl_rd_ready,
    input  chain_t rcl_rd,
    input  logic   rcl_rd_held,    // the chain's cells are still in the accounts
    output logic   rcl_held_done,  // last cell of a held chain freed
    output logic   rcl_last_held_done,  // the same for a held chain of a last copy end

    // status
    output logic [COUNT_W-1:0] free_cells,
    output logic [COUNT_W-1:0] reserved_cells,
    output logic [COUNT_W-1:0] reclaim_backlog,
    output logic [COUNT_W-1:0] reclaim_held  // cells of held chains in the backlog
);

  localparam int unsigned BANKS = CB.banks;
  localparam int unsigned ROWS = CB.cells / CB.banks;
  localparam int unsigned ROW_W = $clog2(ROWS);
  localparam int unsigned BANK_W = $clog2(CB.banks);
  localparam int unsigned PTR_W = $clog2(CB.cells);
  localparam int unsigned LIST_W = $clog2(ROWS + 1);
  localparam int unsigned READ_STAGES = CB_RD_LAT - 1;  // accept to bank access

  typedef logic [PTR_W-1:0] ptr_t;
  typedef logic [ROW_W-1:0] row_t;
  typedef logic [BANK_W-1:0] bank_t;

  // verilator lint_off UNUSEDSIGNAL
  function automatic bank_t bank_of(input ptr_t pointer);
    return pointer[BANK_W-1:0];
  endfunction

  function automatic row_t row_of(input ptr_t pointer);
    return pointer[PTR_W-1:BANK_W];
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // RESET SWEEP
  logic init_busy;
  row_t init_row;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_busy <= 1'b1;
      init_row  <= '0;
    end else if (init_busy) begin
      init_row <= init_row + 1'b1;
      if (init_row == ROW_W'(ROWS - 1)) init_busy <= 1'b0;
    end
  end

  assign init_done = !init_busy;

  // BANK SIGNALS
  logic  [      BANKS-1:0] walk_req;
  logic  [      BANKS-1:0] walker_req;
  logic  [      BANKS-1:0] walker_gnt;
  row_t                    walker_row;
  ptr_t                    link_rdata    [      BANKS];
  logic  [      BANKS-1:0] link_wr;
  logic  [      BANKS-1:0] rel_valid;
  ptr_t                    rel_cell      [      BANKS];
  logic  [      BANKS-1:0] alloc;
  logic  [      BANKS-1:0] cache_valid;
  ptr_t                    cache_head    [      BANKS];
  logic  [      BANKS-1:0] urgent;
  logic  [      BANKS-1:0] wbuf_full;
  logic  [     LIST_W-1:0] bank_free     [      BANKS];
  logic  [     DATA_W-1:0] data_rdata    [      BANKS];

  // READ PIPELINE
  // A read is accepted two cycles before it reaches its bank, so the allocator
  // always knows which bank the read of the current cycle occupies.
  logic  [READ_STAGES-1:0] pipe_valid;
  ptr_t                    pipe_ptr      [READ_STAGES];
  logic  [READ_STAGES-1:0] pipe_last;
  logic  [READ_STAGES-1:0] pipe_free;
  logic  [     HOST_W-1:0] pipe_tag      [READ_STAGES];
  logic                    rsp_valid;
  bank_t                   rsp_bank;
  logic  [     HOST_W-1:0] rsp_tag;
  logic                    rsp_last;

  logic                    rd_fire;
  logic                    bank_read;
  ptr_t                    bank_read_ptr;
  logic                    read_rel;

  assign rd_ready      = init_done;
  assign rd_fire       = rd_valid && rd_ready;
  assign bank_read     = pipe_valid[READ_STAGES-1];
  assign bank_read_ptr = pipe_ptr[READ_STAGES-1];
  assign read_rel      = bank_read && pipe_free[READ_STAGES-1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pipe_valid <= '0;
      pipe_last  <= '0;
      pipe_free  <= '0;
      for (int unsigned s = 0; s < READ_STAGES; s++) begin
        pipe_ptr[s] <= '0;
        pipe_tag[s] <= '0;
      end
      rsp_valid <= 1'b0;
      rsp_bank  <= '0;
      rsp_tag   <= '0;
      rsp_last  <= 1'b0;
    end else begin
      pipe_valid[0] <= rd_fire;
      pipe_ptr[0]   <= PTR_W'(rd.ptr);
      pipe_last[0]  <= rd.last;
      pipe_free[0]  <= rd.free;
      pipe_tag[0]   <= rd.tag;
      for (int unsigned s = 1; s < READ_STAGES; s++) begin
        pipe_valid[s] <= pipe_valid[s-1];
        pipe_ptr[s]   <= pipe_ptr[s-1];
        pipe_last[s]  <= pipe_last[s-1];
        pipe_free[s]  <= pipe_free[s-1];
        pipe_tag[s]   <= pipe_tag[s-1];
      end
      rsp_valid <= bank_read;
      rsp_bank  <= bank_of(bank_read_ptr);
      rsp_tag   <= pipe_tag[READ_STAGES-1];
      rsp_last  <= pipe_last[READ_STAGES-1];
    end
  end

  // ALLOCATOR
  // The write takes the cache head of the first bank at or after the round-robin
  // pointer whose cache is not empty and that the read of this cycle leaves free.
  logic  [BANKS-1:0] write_banks;
  logic              write_found;
  bank_t             write_bank;
  bank_t             alloc_ptr;
  ptr_t              write_cell;
  logic              wr_fire;
  ptr_t              prev_cell;
  logic              prev_valid;
  logic              link_room;

  always_comb begin
    for (int unsigned b = 0; b < BANKS; b++) begin
      write_banks[b] = cache_valid[b] && !(bank_read && (bank_of(bank_read_ptr) == BANK_W'(b)));
    end
  end

  hum_ffs #(
      .N(BANKS)
  ) u_write_pick (
      .vec  (write_banks),
      .ptr  (alloc_ptr),
      .found(write_found),
      .index(write_bank)
  );

  // A chain link write waits while the previous cell's bank has a full write buffer.
  assign link_room  = !(prev_valid && wbuf_full[bank_of(prev_cell)]);
  assign wr_ready   = init_done && write_found && link_room;
  assign wr_fire    = wr_valid && wr_ready;
  assign write_cell = cache_head[write_bank];
  assign wr_ptr     = CELL_W'(write_cell);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_ptr  <= '0;
      prev_cell  <= '0;
      prev_valid <= 1'b0;
    end else if (wr_fire) begin
      alloc_ptr  <= write_bank + 1'b1;
      prev_cell  <= write_cell;
      prev_valid <= 1'b1;
    end
  end

  // WALK
  logic walk_fire;
  ptr_t walk_cell;
  logic walk_pending;
  bank_t walk_bank;
  logic [HOST_W-1:0] walk_tag;

  assign walk_cell  = PTR_W'(walk.ptr);
  assign walk_ready = init_done && !urgent[bank_of(walk_cell)];
  assign walk_fire  = walk_valid && walk_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_pending <= 1'b0;
      walk_bank    <= '0;
      walk_tag     <= '0;
    end else begin
      walk_pending <= walk_fire;
      if (walk_fire) begin
        walk_bank <= bank_of(walk_cell);
        walk_tag  <= walk.tag;
      end
    end
  end

  assign walk_rsp_valid = walk_pending;
  assign walk_rsp.next  = CELL_W'(link_rdata[walk_bank]);
  assign walk_rsp.tag   = walk_tag;

  // RECLAIM
  logic   last_valid;
  chain_t last_chain;
  logic   last_held;
  logic   last_room;
  logic   walker_rel;
  ptr_t   walker_cell;

  hum_cb_reclaim #(
      .CB     (CB),
      .chain_t(chain_t)
  ) u_reclaim (
      .clk           (clk),
      .rst_n         (rst_n),
      .init_done     (init_done),
      .rcl_in_valid  (rcl_in_valid),
      .rcl_in_ready  (rcl_in_ready),
      .rcl_in        (rcl_in),
      .rcl_rd_valid  (rcl_rd_valid),
      .rcl_rd_ready  (rcl_rd_ready),
      .rcl_rd        (rcl_rd),
      .rcl_rd_held   (rcl_rd_held),
      .rcl_held_done (rcl_held_done),
      .last_valid    (last_valid),
      .last_chain    (last_chain),
      .last_held     (last_held),
      .last_room     (last_room),
      .last_held_done(rcl_last_held_done),
      .walker_req    (walker_req),
      .walker_row    (walker_row),
      .walker_gnt    (walker_gnt),
      .link_rdata    (link_rdata),
      .read_rel_valid(read_rel),
      .read_rel_bank (bank_of(bank_read_ptr)),
      .rel_valid     (walker_rel),
      .rel_cell      (walker_cell),
      .backlog       (reclaim_backlog),
      .held_backlog  (reclaim_held)
  );

  // COPY COUNTERS
  logic copy_fire;

  assign copy_ready = init_done && last_room;
  assign copy_fire  = copy_valid && copy_ready;

  hum_cb_copy_count #(
      .CB     (CB),
      .copy_t (copy_t),
      .chain_t(chain_t)
  ) u_copy_count (
      .clk      (clk),
      .rst_n    (rst_n),
      .init_we  (init_busy),
      .init_row (init_row),
      .req_valid(copy_fire),
      .req      (copy),
      .rsp_valid(copy_rsp_valid),
      .rsp_last (last_valid),
      .rsp_hr   (copy_rsp_hr),
      .rsp_held (last_held),
      .rsp_chain(last_chain)
  );

  assign copy_rsp_last = last_valid;

  // LINK AND DATA BANKS
  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    logic data_wr;
    logic data_rd;

    assign walk_req[b] = walk_fire && (bank_of(walk_cell) == BANK_W'(b));
    assign link_wr[b] = wr_fire && !wr.sop && prev_valid && (bank_of(prev_cell) == BANK_W'(b));
    assign alloc[b] = wr_fire && (write_bank == BANK_W'(b));
    assign rel_valid[b] = (read_rel && (bank_of(
        bank_read_ptr
    ) == BANK_W'(b))) || (walker_rel && (bank_of(
        walker_cell
    ) == BANK_W'(b)));
    assign rel_cell[b] = (read_rel && (bank_of(
        bank_read_ptr
    ) == BANK_W'(b))) ? bank_read_ptr : walker_cell;

    hum_cb_link_bank #(
        .CB  (CB),
        .BANK(b)
    ) u_link_bank (
        .clk         (clk),
        .rst_n       (rst_n),
        .init_we     (init_busy),
        .init_row    (init_row),
        .init_done   (init_done),
        .walk_req    (walk_req[b]),
        .walk_row    (row_of(walk_cell)),
        .walker_req  (walker_req[b]),
        .walker_row  (walker_row),
        .walker_gnt  (walker_gnt[b]),
        .link_rdata  (link_rdata[b]),
        .link_wr     (link_wr[b]),
        .link_wr_row (row_of(prev_cell)),
        .link_wr_next(write_cell),
        .rel_valid   (rel_valid[b]),
        .rel_cell    (rel_cell[b]),
        .alloc       (alloc[b]),
        .cache_valid (cache_valid[b]),
        .cache_head  (cache_head[b]),
        .urgent      (urgent[b]),
        .wbuf_full   (wbuf_full[b]),
        .free_count  (bank_free[b])
    );

    assign data_wr = alloc[b];
    assign data_rd = bank_read && (bank_of(bank_read_ptr) == BANK_W'(b));

    hum_ram_1rw #(
        .DEPTH(ROWS),
        .WIDTH(DATA_W)
    ) u_data (
        .clk  (clk),
        .en   (data_wr || data_rd),
        .we   (data_wr),
        .addr (data_wr ? row_of(write_cell) : row_of(bank_read_ptr)),
        .wdata(wr.data),
        .rdata(data_rdata[b])
    );
  end

  // READ RESPONSE
  assign rd_rsp_valid = rsp_valid;
  assign rd_rsp.data  = data_rdata[rsp_bank];
  assign rd_rsp.tag   = rsp_tag;
  assign rd_rsp.last  = rsp_last;

  // CELL COUNTS
  // Physically free cells include the reserved ones. Writes take from both
  // counts, so the unreserved count moves only with releases and reservations.
  logic [        1:0] released;
  logic [COUNT_W-1:0] free_q;
  logic [COUNT_W-1:0] reserved_q;
  logic [COUNT_W-1:0] avail_q;
  logic [COUNT_W-1:0] held_q;  // written and not yet released
  logic [COUNT_W-1:0] rsv_add;
  logic [COUNT_W-1:0] rsv_sub;

  assign released = 2'(read_rel) + 2'(walker_rel);
  assign rsv_add  = rsv_valid ? COUNT_W'(rsv_cells) : '0;
  assign rsv_sub  = rsv_ret_valid ? COUNT_W'(rsv_ret_cells) : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_q     <= COUNT_W'(CB.cells);
      reserved_q <= '0;
      avail_q    <= COUNT_W'(CB.cells);
      held_q     <= '0;
    end else begin
      free_q     <= free_q + COUNT_W'(released) - COUNT_W'(wr_fire);
      reserved_q <= reserved_q + rsv_add - rsv_sub - COUNT_W'(wr_fire);
      avail_q    <= avail_q + COUNT_W'(released) - rsv_add + rsv_sub;
      held_q     <= held_q + COUNT_W'(wr_fire) - COUNT_W'(released);
    end
  end

  assign cb_avail       = avail_q;
  assign free_cells     = free_q;
  assign reserved_cells = reserved_q;

`ifndef SYNTHESIS
  // ASSERTIONS
  initial begin
    a_banks :
    assert (BANKS >= 2 && 2 ** BANK_W == BANKS && ROWS * BANKS == CB.cells)
    else $fatal(1, "hum_cell_buffer: banks must be a power of two dividing the cells");
  end

  // conservation
  logic [COUNT_W+LIST_W-1:0] bank_free_sum;

  always_comb begin
    bank_free_sum = '0;
    for (int unsigned b = 0; b < BANKS; b++)
    bank_free_sum = bank_free_sum + (COUNT_W + LIST_W)'(bank_free[b]);
  end

  a_conservation :
  assert property (@(posedge clk) disable iff (!rst_n)
      (32'(avail_q) + 32'(reserved_q) + 32'(held_q) == CB.cells) &&
      (32'(free_q) == 32'(avail_q) + 32'(reserved_q)))
  else $error("hum_cell_buffer: cells not conserved");

  a_bank_lists_match :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(bank_free_sum) == 32'(free_q))
  else
    $error(
        "hum_cell_buffer: bank free lists hold %0d cells, count says %0d", bank_free_sum, free_q
    );

  a_backlog_held :
  assert property (@(posedge clk) disable iff (!rst_n) reclaim_backlog <= held_q);

  a_reserve_available :
  assert property (@(posedge clk) disable iff (!rst_n) rsv_valid |-> (COUNT_W'(rsv_cells) <= avail_q));

  a_return_reserved :
  assert property (@(posedge clk) disable iff (!rst_n) rsv_ret_valid |-> (rsv_sub <= reserved_q + rsv_add));

  a_write_reserved :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_fire |-> (32'(reserved_q) + 32'(rsv_add) > 32'(rsv_sub)))
  else $error("hum_cell_buffer: write without a reserved cell");

  a_reserve_after_init :
  assert property (@(posedge clk) disable iff (!rst_n) (rsv_valid || rsv_ret_valid) |-> init_done);

  // no double free
  logic shadow_free[CB.cells];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned c = 0; c < CB.cells; c++) shadow_free[c] <= 1'b1;
    end else begin
      if (wr_fire) begin
        a_alloc_free :
        assert (shadow_free[write_cell])
        else $error("hum_cell_buffer: cell %0d allocated while in use", write_cell);
        shadow_free[write_cell] <= 1'b0;
      end
      if (read_rel) begin
        a_read_free_once :
        assert (!shadow_free[bank_read_ptr])
        else $error("hum_cell_buffer: cell %0d freed twice by a read", bank_read_ptr);
        shadow_free[bank_read_ptr] <= 1'b1;
      end
      if (walker_rel) begin
        a_walker_free_once :
        assert (!shadow_free[walker_cell] && !(read_rel && walker_cell == bank_read_ptr))
        else $error("hum_cell_buffer: cell %0d freed twice by the reclaim walker", walker_cell);
        shadow_free[walker_cell] <= 1'b1;
      end
    end
  end

  // bank use
  a_read_write_banks_differ :
  assert property (@(posedge clk) disable iff (!rst_n)
      (wr_fire && bank_read) |-> (write_bank != bank_of(
      bank_read_ptr
  )));

  a_one_release_per_bank :
  assert property (@(posedge clk) disable iff (!rst_n) (read_rel && walker_rel) |-> (bank_of(
      walker_cell
  ) != bank_of(
      bank_read_ptr
  )));

  a_rd_ready_after_init :
  assert property (@(posedge clk) disable iff (!rst_n) init_done |-> rd_ready);

  a_cell_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      (rd_valid |-> (32'(rd.ptr) < CB.cells)) and (walk_valid |-> (32'(walk.ptr) < CB.cells)) and
      (copy_valid |-> (32'(copy.head) < CB.cells)));

  // handshakes
  a_wr_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      (wr_valid && !wr_ready) |=> (wr_valid && $stable(
      wr
  )));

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

  a_copy_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      (copy_valid && !copy_ready) |=> (copy_valid && $stable(
      copy
  )));

  a_wr_ptr_known :
  assert property (@(posedge clk) disable iff (!rst_n) wr_fire |-> !$isunknown(wr_ptr));

  a_rd_rsp_known :
  assert property (@(posedge clk) disable iff (!rst_n) rd_rsp_valid |-> !$isunknown(rd_rsp.tag));
`endif

endmodule
