// Credit and DWRR rows of the functions of one host link, read ahead of each turn.
module hum_rx_sched_rows
  import hum_pkg::*;
#(
    parameter hum_cfg_t CFG = HUM_CFG_LARGE,
    parameter type row_t = logic,
    localparam int unsigned NF = CFG.funcs_per_host,
    localparam int unsigned LIDX_W = $clog2(NF)
) (
    input logic clk,
    input logic rst_n,

    input logic [NF-1:0] flr,

    // Read of the function at the head of the turn queue
    input  logic              read_valid,
    input  logic [LIDX_W-1:0] read_func,
    output logic              head_read,   // the read of the previous cycle was for read_func
    output row_t              head_row,

    // Write-back of a retired entry
    input logic              we,
    input logic [LIDX_W-1:0] waddr,
    input row_t              wdata
);

  // READ
  // A turn starts only on a read issued for its own function in the previous
  // cycle. A write to that row in the cycle of the read is forwarded, because
  // the RAM's result is then not defined.
  row_t              ram_rdata;
  logic [LIDX_W-1:0] read_func_q;
  logic              read_valid_q;
  logic              write_hit_q;
  row_t              write_data_q;
  logic [    NF-1:0] row_clear;  // row reads as zero after reset or FLR

  hum_ram_1r1w #(
      .DEPTH(NF),
      .WIDTH($bits(row_t))
  ) u_rows (
      .clk  (clk),
      .we   (we),
      .waddr(waddr),
      .wdata(wdata),
      .re   (read_valid),
      .raddr(read_func),
      .rdata(ram_rdata)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) read_valid_q <= 1'b0;
    else read_valid_q <= read_valid;
  end

  always_ff @(posedge clk) begin
    read_func_q  <= read_func;
    write_hit_q  <= we && (waddr == read_func);
    write_data_q <= wdata;
  end

  assign head_read = read_valid_q && (read_func_q == read_func);
  assign head_row  = row_clear[read_func_q] ? '0 : (write_hit_q ? write_data_q : ram_rdata);

  // CLEAR FLAGS
  // A write-back clears the flag, unless FLR holds the function.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_clear <= '1;
    end else begin
      for (int unsigned l = 0; l < NF; l++) begin
        if (flr[l]) row_clear[l] <= 1'b1;
        else if (we && (waddr == LIDX_W'(l))) row_clear[l] <= 1'b0;
      end
    end
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  a_write_range :
  assert property (@(posedge clk) disable iff (!rst_n) we |-> (32'(waddr) < NF));
`endif

endmodule
