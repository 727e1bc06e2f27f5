// One bank of the cell buffer link memory with its write buffer, free list and free cache.
module hum_cb_link_bank
  import hum_pkg::*;
#(
    parameter  cb_cfg_t     CB          = cb_cfg_rx(HUM_CFG_LARGE),
    parameter  int unsigned BANK        = 0,
    localparam int unsigned ROWS        = CB.cells / CB.banks,
    localparam int unsigned ROW_W       = $clog2(ROWS),
    localparam int unsigned BANK_W      = $clog2(CB.banks),
    localparam int unsigned PTR_W       = $clog2(CB.cells),
    localparam int unsigned LIST_W      = $clog2(ROWS + 1),
    localparam int unsigned CACHE_DEPTH = 4,
    localparam int unsigned CACHE_W     = $clog2(CACHE_DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    // reset sweep
    input logic             init_we,
    input logic [ROW_W-1:0] init_row,
    input logic             init_done,

    // chain walk from the read side, never offered while urgent is high
    input logic             walk_req,
    input logic [ROW_W-1:0] walk_row,

    // reclaim walker read
    input  logic             walker_req,
    input  logic [ROW_W-1:0] walker_row,
    output logic             walker_gnt,

    // result of the read granted in the previous cycle
    output logic [PTR_W-1:0] link_rdata,

    // chain link write
    input logic             link_wr,
    input logic [ROW_W-1:0] link_wr_row,
    input logic [PTR_W-1:0] link_wr_next,

    // released cell of this bank
    input logic             rel_valid,
    input logic [PTR_W-1:0] rel_cell,

    // allocation from the cache
    input  logic             alloc,
    output logic             cache_valid,
    output logic [PTR_W-1:0] cache_head,

    // status
    output logic              urgent,
    output logic              wbuf_full,
    output logic [LIST_W-1:0] free_count
);

  localparam int unsigned BUF_DEPTH = 3;
  localparam int unsigned BUF_IDX_W = $clog2(BUF_DEPTH);
  localparam int unsigned BUF_COUNT_W = $clog2(BUF_DEPTH + 1);

  typedef logic [PTR_W-1:0] ptr_t;
  typedef logic [ROW_W-1:0] row_t;

  // The bank bits of a pointer are implied by the bank.
  // verilator lint_off UNUSEDSIGNAL
  function automatic row_t row_of(input ptr_t pointer);
    return pointer[PTR_W-1:BANK_W];
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  function automatic ptr_t cell_at(input row_t row);
    return {row, BANK_W'(BANK)};
  endfunction

  // STATE
  logic [  BUF_DEPTH-1:0] buf_valid;
  row_t                   buf_row                                         [  BUF_DEPTH];
  ptr_t                   buf_next                                        [  BUF_DEPTH];
  logic [BUF_COUNT_W-1:0] buf_count;

  ptr_t                   cache                                           [CACHE_DEPTH];
  logic [    CACHE_W-1:0] cache_count;
  ptr_t                   list_head;
  logic [     LIST_W-1:0] list_count;
  logic                   pop_pending;  // list head arrives on link_rdata

  logic                   fwd_hit;
  ptr_t                   fwd_next;
  ptr_t                   ram_rdata;

  // PORT CHOICE
  logic                   rel_to_cache;
  logic                   rel_to_list;
  logic                   pop_want;
  logic                   pop_go;
  logic                   drain;
  logic [  BUF_IDX_W-1:0] drain_idx;
  logic                   read_go;
  row_t                   read_row;
  ptr_t                   head_now;

  logic                   ram_en;
  logic                   ram_we;
  row_t                   ram_addr;
  ptr_t                   ram_wdata;

  always_comb begin
    buf_count = '0;
    for (int unsigned i = 0; i < BUF_DEPTH; i++) buf_count = buf_count + BUF_COUNT_W'(buf_valid[i]);
  end

  assign urgent = (buf_count >= BUF_COUNT_W'(2));
  assign wbuf_full = (buf_count == BUF_COUNT_W'(BUF_DEPTH));

  assign head_now = pop_pending ? link_rdata : list_head;
  assign rel_to_cache = rel_valid && (cache_count < CACHE_W'(CACHE_DEPTH));
  assign rel_to_list = rel_valid && !rel_to_cache;

  // A refill takes the list head into the cache at once and reads its link to
  // find the next head, which becomes usable in the following cycle.
  assign pop_want = init_done && (list_count != '0) &&
      ((cache_count + CACHE_W'(rel_to_cache)) < CACHE_W'(CACHE_DEPTH));

  assign walker_gnt = walker_req && !init_we && !urgent && !walk_req;
  assign pop_go = pop_want && !init_we && !urgent && !walk_req && !walker_req;
  assign read_go = walk_req || walker_gnt || pop_go;
  assign drain = !init_we && (buf_valid != '0) && (urgent || !read_go);

  always_comb begin
    drain_idx = '0;
    for (int i = BUF_DEPTH - 1; i >= 0; i--) begin
      if (buf_valid[i]) drain_idx = BUF_IDX_W'(i);
    end
  end

  always_comb begin
    if (walk_req) read_row = walk_row;
    else if (walker_gnt) read_row = walker_row;
    else read_row = row_of(head_now);
  end

  // LINK RAM
  assign ram_en = init_we || drain || read_go;
  assign ram_we = init_we || drain;

  always_comb begin
    if (init_we) begin
      ram_addr  = init_row;
      ram_wdata = cell_at(init_row + 1'b1);
    end else if (drain) begin
      ram_addr  = buf_row[drain_idx];
      ram_wdata = buf_next[drain_idx];
    end else begin
      ram_addr  = read_row;
      ram_wdata = buf_next[drain_idx];
    end
  end

  hum_ram_1rw #(
      .DEPTH(ROWS),
      .WIDTH(PTR_W)
  ) u_link (
      .clk  (clk),
      .en   (ram_en),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(ram_wdata),
      .rdata(ram_rdata)
  );

  // READ FORWARDING
  // A read that finds its row in the write buffer takes the buffered pointer,
  // because the buffered write is newer than the RAM.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fwd_hit  <= 1'b0;
      fwd_next <= '0;
    end else begin
      fwd_hit <= 1'b0;
      if (read_go && !ram_we) begin
        for (int unsigned i = 0; i < BUF_DEPTH; i++) begin
          if (buf_valid[i] && (buf_row[i] == read_row)) begin
            fwd_hit  <= 1'b1;
            fwd_next <= buf_next[i];
          end
        end
      end
    end
  end

  assign link_rdata = fwd_hit ? fwd_next : ram_rdata;

  // WRITE BUFFER
  // A new write to a row already buffered overwrites that entry, so every
  // buffered row is unique and the drain order is free.
  logic [BUF_DEPTH-1:0] buf_valid_next;
  row_t                 buf_row_next   [BUF_DEPTH];
  ptr_t                 buf_next_next  [BUF_DEPTH];
  logic                 buf_overflow;
  logic                 link_placed;
  logic                 push_placed;

  always_comb begin
    buf_valid_next = buf_valid;
    buf_row_next = buf_row;
    buf_next_next = buf_next;
    buf_overflow = 1'b0;
    link_placed = 1'b0;
    push_placed = 1'b0;
    if (drain) buf_valid_next[drain_idx] = 1'b0;

    // chain link
    for (int unsigned i = 0; i < BUF_DEPTH; i++) begin
      if (link_wr && !link_placed && buf_valid_next[i] && (buf_row_next[i] == link_wr_row)) begin
        buf_next_next[i] = link_wr_next;
        link_placed      = 1'b1;
      end
    end
    for (int unsigned i = 0; i < BUF_DEPTH; i++) begin
      if (link_wr && !link_placed && !buf_valid_next[i]) begin
        buf_valid_next[i] = 1'b1;
        buf_row_next[i]   = link_wr_row;
        buf_next_next[i]  = link_wr_next;
        link_placed       = 1'b1;
      end
    end

    // free list push
    for (int unsigned i = 0; i < BUF_DEPTH; i++) begin
      if (rel_to_list && !push_placed && buf_valid_next[i] && (buf_row_next[i] == row_of(
              rel_cell
          ))) begin
        buf_next_next[i] = head_now;
        push_placed      = 1'b1;
      end
    end
    for (int unsigned i = 0; i < BUF_DEPTH; i++) begin
      if (rel_to_list && !push_placed && !buf_valid_next[i]) begin
        buf_valid_next[i] = 1'b1;
        buf_row_next[i]   = row_of(rel_cell);
        buf_next_next[i]  = head_now;
        push_placed       = 1'b1;
      end
    end

    buf_overflow = (link_wr && !link_placed) || (rel_to_list && !push_placed);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buf_valid <= '0;
      for (int unsigned i = 0; i < BUF_DEPTH; i++) begin
        buf_row[i]  <= '0;
        buf_next[i] <= '0;
      end
    end else begin
      buf_valid <= buf_valid_next;
      buf_row   <= buf_row_next;
      buf_next  <= buf_next_next;
    end
  end

  // FREE CACHE
  ptr_t               cache_next       [CACHE_DEPTH];
  logic [CACHE_W-1:0] cache_count_next;

  always_comb begin
    cache_next       = cache;
    cache_count_next = cache_count;
    if (alloc) begin
      for (int unsigned i = 0; i + 1 < CACHE_DEPTH; i++) cache_next[i] = cache[i+1];
      cache_count_next = cache_count_next - 1'b1;
    end
    if (rel_to_cache) begin
      for (int unsigned i = 0; i < CACHE_DEPTH; i++) begin
        if (CACHE_W'(i) == cache_count_next) cache_next[i] = rel_cell;
      end
      cache_count_next = cache_count_next + 1'b1;
    end
    if (pop_go) begin
      for (int unsigned i = 0; i < CACHE_DEPTH; i++) begin
        if (CACHE_W'(i) == cache_count_next) cache_next[i] = head_now;
      end
      cache_count_next = cache_count_next + 1'b1;
    end
  end

  // The reset state already holds the first rows in the cache. The sweep links
  // the rest into the list.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned i = 0; i < CACHE_DEPTH; i++) cache[i] <= cell_at(ROW_W'(i));
      cache_count <= CACHE_W'(CACHE_DEPTH);
    end else begin
      cache       <= cache_next;
      cache_count <= cache_count_next;
    end
  end

  assign cache_valid = (cache_count != '0);
  assign cache_head  = cache[0];

  // FREE LIST
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      list_head   <= cell_at(ROW_W'(CACHE_DEPTH));
      list_count  <= LIST_W'(ROWS - CACHE_DEPTH);
      pop_pending <= 1'b0;
    end else begin
      list_head   <= rel_to_list ? rel_cell : head_now;
      list_count  <= list_count + LIST_W'(rel_to_list) - LIST_W'(pop_go);
      pop_pending <= pop_go;
    end
  end

  assign free_count = LIST_W'(cache_count) + list_count;

`ifndef SYNTHESIS
  // ASSERTIONS
  initial begin
    a_rows :
    assert (ROWS > CACHE_DEPTH && 2 ** ROW_W == ROWS)
    else $fatal(1, "hum_cb_link_bank: rows per bank must be a power of two above the cache depth");
  end

  a_wbuf_room :
  assert property (@(posedge clk) disable iff (!rst_n) !buf_overflow)
  else $error("hum_cb_link_bank %0d: link write buffer overflow", BANK);

  a_walk_not_urgent :
  assert property (@(posedge clk) disable iff (!rst_n) walk_req |-> (!urgent && !init_we));

  a_chain_link_room :
  assert property (@(posedge clk) disable iff (!rst_n) link_wr |-> !wbuf_full);

  a_link_rows_differ :
  assert property (@(posedge clk) disable iff (!rst_n)
      (link_wr && rel_to_list) |-> (link_wr_row != row_of(
      rel_cell
  )));

  a_alloc_from_cache :
  assert property (@(posedge clk) disable iff (!rst_n) alloc |-> cache_valid);

  a_rel_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
      rel_valid |-> (rel_cell[BANK_W-1:0] == BANK_W'(BANK)));

  a_cache_range :
  assert property (@(posedge clk) disable iff (!rst_n) cache_count <= CACHE_W'(CACHE_DEPTH));

  a_list_range :
  assert property (@(posedge clk) disable iff (!rst_n) list_count <= LIST_W'(ROWS));

  a_one_port_use :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {init_we, drain, walk_req, walker_gnt, pop_go}
  ));
`endif

endmodule
