// Free PD list: never-used indices from a counter, returned ones through a RAM FIFO.
module hum_qm_free_list
  import hum_pkg::*;
#(
    parameter qm_cfg_t QM = qm_cfg_rx(HUM_CFG_LARGE),
    localparam int unsigned ADDR_W = $clog2(QM.pds)
) (
    input logic clk,
    input logic rst_n,

    // ALLOCATION, ONLY WHILE AVAIL
    output logic              avail,
    output logic [ADDR_W-1:0] alloc_idx,
    input  logic              alloc,

    // RETURN
    input logic              free_valid,
    input logic [ADDR_W-1:0] free_idx,

    // Free PDs, dummies excluded
    output logic [PD_W-1:0] free_count
);

  localparam int unsigned FREE_PDS = QM.pds - QM.queues;
  localparam int unsigned RAM_ADDR_W = $clog2(FREE_PDS);
  localparam int unsigned RAM_COUNT_W = $clog2(FREE_PDS + 1);
  localparam logic [RAM_ADDR_W-1:0] LAST_ENTRY = RAM_ADDR_W'(FREE_PDS - 1);
  localparam int unsigned CACHE_DEPTH = 4;
  localparam int unsigned CACHE_COUNT_W = 3;
  localparam logic [CACHE_COUNT_W-1:0] CACHE_FULL = CACHE_COUNT_W'(CACHE_DEPTH);

  // Never-used indices
  logic [         ADDR_W:0] fresh_next;
  logic                     fresh_left;

  // RAM FIFO of returned indices
  logic [   RAM_ADDR_W-1:0] wr_ptr;
  logic [   RAM_ADDR_W-1:0] rd_ptr;
  logic [  RAM_COUNT_W-1:0] ram_count;  // written in earlier cycles, not yet read
  logic                     ram_re;
  logic [       ADDR_W-1:0] ram_rdata;
  logic                     in_flight;

  // Prefetch cache, entry 0 is handed out next
  logic [       ADDR_W-1:0] cache                                                 [CACHE_DEPTH];
  logic [CACHE_COUNT_W-1:0] cache_count;
  logic                     refill_room;
  logic                     take_fresh;
  logic                     cache_push;
  logic [       ADDR_W-1:0] cache_push_idx;
  logic [              1:0] cache_slot;

  assign avail          = (cache_count != '0);
  assign alloc_idx      = cache[0];
  assign fresh_left     = (fresh_next < (ADDR_W + 1)'(QM.pds));

  // REFILL
  // A refill is started only while the cache and the read in flight leave a slot, so
  // the cache needs no look at this cycle's allocation. Never-used indices go first,
  // because the RAM alone refills at one per cycle only while it holds several.
  assign refill_room    = ((cache_count + CACHE_COUNT_W'(in_flight)) < CACHE_FULL);
  assign take_fresh     = refill_room && fresh_left;
  assign ram_re         = refill_room && !fresh_left && (ram_count != '0);
  assign cache_push     = in_flight || take_fresh;
  assign cache_push_idx = in_flight ? ram_rdata : fresh_next[ADDR_W-1:0];
  assign cache_slot     = 2'(cache_count - CACHE_COUNT_W'(alloc));

  hum_ram_1r1w #(
      .DEPTH(FREE_PDS),
      .WIDTH(ADDR_W)
  ) u_ram (
      .clk  (clk),
      .we   (free_valid),
      .waddr(wr_ptr),
      .wdata(free_idx),
      .re   (ram_re),
      .raddr(rd_ptr),
      .rdata(ram_rdata)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fresh_next  <= (ADDR_W + 1)'(QM.queues);
      wr_ptr      <= '0;
      rd_ptr      <= '0;
      ram_count   <= '0;
      in_flight   <= 1'b0;
      cache_count <= '0;
      free_count  <= PD_W'(FREE_PDS);
    end else begin
      if (take_fresh) fresh_next <= fresh_next + 1'b1;
      if (free_valid) wr_ptr <= (wr_ptr == LAST_ENTRY) ? '0 : wr_ptr + 1'b1;
      if (ram_re) rd_ptr <= (rd_ptr == LAST_ENTRY) ? '0 : rd_ptr + 1'b1;
      ram_count   <= ram_count + RAM_COUNT_W'(free_valid) - RAM_COUNT_W'(ram_re);
      in_flight   <= ram_re;
      cache_count <= cache_count + CACHE_COUNT_W'(cache_push) - CACHE_COUNT_W'(alloc);
      free_count  <= free_count + PD_W'(free_valid) - PD_W'(alloc);
    end
  end

  always_ff @(posedge clk) begin
    if (alloc) begin
      for (int unsigned i = 0; i + 1 < CACHE_DEPTH; i++) cache[i] <= cache[i+1];
    end
    if (cache_push) cache[cache_slot] <= cache_push_idx;
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  a_alloc_avail :
  assert property (@(posedge clk) disable iff (!rst_n) alloc |-> avail);

  a_cache_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) cache_count <= CACHE_FULL);

  a_ram_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(ram_count) <= FREE_PDS);

  a_count_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(free_count) <= FREE_PDS);

  // Every free PD is in the cache, in flight, in the RAM or not yet used.
  a_count_consistent :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(free_count) == 32'(cache_count) + 32'(in_flight) + 32'(ram_count)
      + (QM.pds - 32'(fresh_next)));

  // The RAM is read only at entries written in earlier cycles, so it never sees a
  // read and a write of one entry in the same cycle.
  a_ram_no_collision :
  assert property (@(posedge clk) disable iff (!rst_n) (free_valid && ram_re) |-> (wr_ptr != rd_ptr));

  a_free_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) free_valid |-> (32'(free_idx) < QM.pds));
`endif

endmodule
