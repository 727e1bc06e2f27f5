// Queue of outstanding fetches in RAM, with a small flop buffer at its output.
module hum_tx_fetch_sched_ofq #(
    parameter  int unsigned DEPTH   = 256,
    parameter  type         data_t  = hum_pkg::tx_fetch_t,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    input logic  in_valid,  // the caller keeps count below DEPTH
    input data_t in_data,

    output logic  out_valid,
    input  logic  out_ready,
    output data_t out_data,

    output logic [COUNT_W-1:0] count
);

  localparam int unsigned RAM_DEPTH = DEPTH;
  localparam int unsigned ADDR_W = $clog2(RAM_DEPTH);
  localparam int unsigned BUFFER = 3;  // covers the read latency at one pop per cycle
  localparam int unsigned BUF_CNT_W = $clog2(BUFFER + 1);
  localparam logic [ADDR_W-1:0] LAST_ADDR = ADDR_W'(RAM_DEPTH - 1);

  logic  [   ADDR_W-1:0] wr_addr;
  logic  [   ADDR_W-1:0] rd_addr;
  logic  [  COUNT_W-1:0] stored;  // entries in the RAM not yet read
  logic                  rd_issue;
  logic                  rd_pending;
  data_t                 rd_data;
  logic  [BUF_CNT_W-1:0] buffered;
  logic                  buf_ready;
  logic                  pop;

  // RAM READS
  assign rd_issue = (stored != '0) && ((32'(buffered) + 32'(rd_pending)) < BUFFER);
  assign pop = out_valid && out_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_addr    <= '0;
      rd_addr    <= '0;
      stored     <= '0;
      rd_pending <= 1'b0;
      count      <= '0;
    end else begin
      if (in_valid) wr_addr <= (wr_addr == LAST_ADDR) ? '0 : wr_addr + 1'b1;
      if (rd_issue) rd_addr <= (rd_addr == LAST_ADDR) ? '0 : rd_addr + 1'b1;
      stored     <= stored + COUNT_W'(in_valid) - COUNT_W'(rd_issue);
      rd_pending <= rd_issue;
      count      <= count + COUNT_W'(in_valid) - COUNT_W'(pop);
    end
  end

  hum_ram_1r1w #(
      .DEPTH(RAM_DEPTH),
      .WIDTH($bits(data_t))
  ) u_ram (
      .clk  (clk),
      .we   (in_valid),
      .waddr(wr_addr),
      .wdata(in_data),
      .re   (rd_issue),
      .raddr(rd_addr),
      .rdata(rd_data)
  );

  // OUTPUT BUFFER
  hum_fifo #(
      .DEPTH (BUFFER),
      .data_t(data_t)
  ) u_buffer (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (rd_pending),
      .in_ready (buf_ready),
      .in_data  (rd_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data),
      .count    (buffered)
  );

`ifndef SYNTHESIS
  // ASSERTIONS
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> (32'(count) < DEPTH));

  a_buffer_room :
  assert property (@(posedge clk) disable iff (!rst_n) rd_pending |-> buf_ready);

  a_count_sum :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(count) == (32'(stored) + 32'(rd_pending) + 32'(buffered)));
`endif

endmodule
