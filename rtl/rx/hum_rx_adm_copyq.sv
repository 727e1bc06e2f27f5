// Pending-copy FIFO of admission in a 1R1W RAM with a small flop output queue.
module hum_rx_adm_copyq #(
    parameter  int unsigned DEPTH   = 512,
    parameter  int unsigned WIDTH   = 16,
    localparam int unsigned ADDR_W  = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 4)
) (
    input logic clk,
    input logic rst_n,

    // The writer holds its own credits, so there is no ready.
    input logic             in_valid,
    input logic [WIDTH-1:0] in_data,

    output logic             out_valid,
    input  logic             out_ready,
    output logic [WIDTH-1:0] out_data,

    output logic [COUNT_W-1:0] count  // entries held, output queue included
);

  localparam int unsigned OUT_DEPTH = 3;
  localparam int unsigned OUT_COUNT_W = $clog2(OUT_DEPTH + 1);
  localparam logic [ADDR_W-1:0] LAST_ADDR = ADDR_W'(DEPTH - 1);

  logic [     ADDR_W-1:0] wr_addr;
  logic [     ADDR_W-1:0] rd_addr;
  logic [    COUNT_W-1:0] ram_count;  // written and not yet read
  logic                   read_issue;
  logic                   read_pending;  // RAM data arrives this cycle
  logic [      WIDTH-1:0] ram_rdata;
  logic [OUT_COUNT_W-1:0] out_count;
  logic                   out_in_ready;

  // RAM READ AHEAD
  // A read is issued only while the output queue can take every read in flight.
  assign read_issue = (ram_count != '0) && ((32'(out_count) + 32'(read_pending)) < OUT_DEPTH);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_addr      <= '0;
      rd_addr      <= '0;
      ram_count    <= '0;
      read_pending <= 1'b0;
    end else begin
      if (in_valid) wr_addr <= (wr_addr == LAST_ADDR) ? '0 : wr_addr + 1'b1;
      if (read_issue) rd_addr <= (rd_addr == LAST_ADDR) ? '0 : rd_addr + 1'b1;
      ram_count    <= ram_count + COUNT_W'(in_valid) - COUNT_W'(read_issue);
      read_pending <= read_issue;
    end
  end

  hum_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk  (clk),
      .we   (in_valid),
      .waddr(wr_addr),
      .wdata(in_data),
      .re   (read_issue),
      .raddr(rd_addr),
      .rdata(ram_rdata)
  );

  // OUTPUT QUEUE
  hum_fifo #(
      .DEPTH(OUT_DEPTH),
      .WIDTH(WIDTH)
  ) u_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (read_pending),
      .in_ready (out_in_ready),
      .in_data  (ram_rdata),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data),
      .count    (out_count)
  );

  assign count = ram_count + COUNT_W'(read_pending) + COUNT_W'(out_count);

`ifndef SYNTHESIS
  // ASSERTIONS
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> (32'(count) < DEPTH));

  a_out_room :
  assert property (@(posedge clk) disable iff (!rst_n) read_pending |-> out_in_ready);

  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(count) <= DEPTH);
`endif

endmodule
