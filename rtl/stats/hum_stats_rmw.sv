// Read-modify-write pipeline of one statistics source over its own counter RAM.
module hum_stats_rmw
  import hum_pkg::*;
  import hum_stats_pkg::*;
#(
    parameter stat_rmw_cfg_t RMW = '{depth: 64, lanes: 1},
    parameter type op_t = hum_stats_pkg::stat_op_t,
    localparam int unsigned ADDR_W = (RMW.depth > 1) ? $clog2(RMW.depth) : 1,
    localparam int unsigned WIDTH = RMW.lanes * STAT_COUNT_W
) (
    input  logic clk,
    input  logic rst_n,
    output logic init_done,

    // OPERATIONS
    input logic op_valid,
    input op_t  op,

    // ACCESS RESULT
    output logic                    rsp_valid,  // in the write cycle of an access
    output logic [STAT_COUNT_W-1:0] rsp_value   // the lane as written
);

  typedef logic [RMW.lanes-1:0][STAT_COUNT_W-1:0] entry_t;

  // INITIALIZATION SWEEP
  logic              init_busy;
  logic [ADDR_W-1:0] init_addr;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_busy <= 1'b1;
      init_addr <= '0;
    end else if (init_busy) begin
      init_addr <= init_addr + ADDR_W'(1);
      if (32'(init_addr) == RMW.depth - 1) init_busy <= 1'b0;
    end
  end

  assign init_done = !init_busy;

  // PIPELINE STATE
  // Stage 1 holds the operation whose RAM read is returning, stage 2 the entry
  // read and its operation, stage 3 the new entry being written, and stages 4
  // and 5 the entries written in the two cycles before. The read data is
  // registered before the add, because the tile select of a wide RAM has a
  // large fanout.
  logic                     s1_valid;
  op_t                      s1_op;
  logic                     s2_valid;
  op_t                      s2_op;
  entry_t                   s2_read;
  logic                     s3_valid;
  logic                     s3_access;
  logic   [     ADDR_W-1:0] s3_addr;
  logic   [STAT_LANE_W-1:0] s3_lane;
  entry_t                   s3_value;
  logic                     s4_valid;
  logic   [     ADDR_W-1:0] s4_addr;
  entry_t                   s4_value;
  entry_t                   s5_value;
  entry_t                   ram_rdata;
  logic   [     ADDR_W-1:0] s1_addr;
  logic   [     ADDR_W-1:0] s2_addr;
  logic   [            2:0] s2_match;  // stages 3 to 5 hold this entry
  entry_t                   base;
  entry_t                   next;

  assign s1_addr = ADDR_W'(s1_op.addr);
  assign s2_addr = ADDR_W'(s2_op.addr);

  // COUNTER RAM
  logic                ram_we;
  logic   [ADDR_W-1:0] ram_waddr;
  entry_t              ram_wdata;

  assign ram_we    = init_busy || s3_valid;
  assign ram_waddr = init_busy ? init_addr : s3_addr;
  assign ram_wdata = init_busy ? '0 : s3_value;

  hum_ram_1r1w #(
      .DEPTH(RMW.depth),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk  (clk),
      .we   (ram_we),
      .waddr(ram_waddr),
      .wdata(ram_wdata),
      .re   (op_valid),
      .raddr(ADDR_W'(op.addr)),
      .rdata(ram_rdata)
  );

  // STAGE 2: FORWARD AND ADD
  // The read missed the writes of stage 3 (at the end of this cycle), stage 4
  // and stage 5 (at the edge that took the read, which gives old data). The
  // address matches are found a cycle early, against the stages these entries
  // occupy in stage 1's cycle, to keep the compare out of the 64-bit add.
  always_comb begin
    base = s2_read;
    if (s2_match[2]) base = s5_value;
    if (s2_match[1]) base = s4_value;
    if (s2_match[0]) base = s3_value;
    for (int unsigned l = 0; l < RMW.lanes; l++) begin
      next[l] = base[l] + STAT_COUNT_W'(s2_op.add[l]);
      if (s2_op.kind == STAT_OP_WRITE && 32'(s2_op.lane) == l) begin
        next[l] = merge_bytes(next[l], s2_op.wdata, s2_op.bytes);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid  <= 1'b0;
      s2_valid  <= 1'b0;
      s3_valid  <= 1'b0;
      s3_access <= 1'b0;
      s4_valid  <= 1'b0;
    end else begin
      s1_valid  <= op_valid;
      s2_valid  <= s1_valid;
      s3_valid  <= s2_valid;
      s3_access <= s2_valid && (s2_op.kind != STAT_OP_ADD);
      s4_valid  <= s3_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (op_valid) s1_op <= op;
    if (s1_valid) begin
      s2_op <= s1_op;
      s2_read <= ram_rdata;
      s2_match <= {
        s4_valid && s4_addr == s1_addr,
        s3_valid && s3_addr == s1_addr,
        s2_valid && s2_addr == s1_addr
      };
    end
    if (s2_valid) begin
      s3_addr  <= s2_addr;
      s3_lane  <= s2_op.lane;
      s3_value <= next;
    end
    if (s3_valid) begin
      s4_addr  <= s3_addr;
      s4_value <= s3_value;
    end
    if (s4_valid) begin
      s5_value <= s4_value;
    end
  end

  // ACCESS RESULT
  assign rsp_valid = s3_access;

  always_comb begin
    rsp_value = s3_value[0];
    for (int unsigned l = 1; l < RMW.lanes; l++) begin
      if (32'(s3_lane) == l) rsp_value = s3_value[l];
    end
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  a_no_op_in_sweep :
  assert property (@(posedge clk) disable iff (!rst_n) op_valid |-> !init_busy);

  a_op_addr :
  assert property (@(posedge clk) disable iff (!rst_n) op_valid |-> (32'(op.addr) < RMW.depth));

  a_op_lane :
  assert property (@(posedge clk) disable iff (!rst_n)
      (op_valid && op.kind != STAT_OP_ADD) |-> (32'(op.lane) < RMW.lanes));

  a_op_kind :
  assert property (@(posedge clk) disable iff (!rst_n) op_valid |-> (op.kind != 2'd3));
`endif

endmodule
