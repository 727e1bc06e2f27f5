// Banked single-port PD memory whose writes wait in per-bank buffers while a read holds the bank.
module hum_qm_pd_store
  import hum_pkg::*;
#(
    parameter qm_cfg_t QM = qm_cfg_rx(HUM_CFG_LARGE),
    parameter int unsigned WIDTH = 64,
    parameter int unsigned BANKS = 8,
    parameter int unsigned BUFFER_DEPTH = 4,
    localparam int unsigned ADDR_W = $clog2(QM.pds)
) (
    input logic clk,
    input logic rst_n,

    // WRITE
    input logic              wr_valid,
    input logic [ADDR_W-1:0] wr_addr,
    input logic [ WIDTH-1:0] wr_data,

    // READ, DATA ONE CYCLE LATER
    input  logic              rd_valid,
    input  logic [ADDR_W-1:0] rd_addr,
    output logic [ WIDTH-1:0] rd_data,

    // A buffer may not take two more writes
    output logic buffer_high
);

  localparam int unsigned BANK_W = $clog2(BANKS);
  localparam int unsigned ROW_W = ADDR_W - BANK_W;
  localparam int unsigned ROWS = (QM.pds + BANKS - 1) / BANKS;
  localparam int unsigned COUNT_W = $clog2(BUFFER_DEPTH + 1);
  localparam int unsigned SLOT_W = $clog2(BUFFER_DEPTH);
  localparam logic [COUNT_W-1:0] FULL_COUNT = COUNT_W'(BUFFER_DEPTH);
  localparam logic [COUNT_W-1:0] HIGH_COUNT = COUNT_W'(BUFFER_DEPTH - 1);

  logic [ BANK_W-1:0] wr_bank;
  logic [  ROW_W-1:0] wr_row;
  logic [ BANK_W-1:0] rd_bank;
  logic [  ROW_W-1:0] rd_row;

  // Write buffers, entry 0 oldest
  logic [  ROW_W-1:0] buf_row    [BANKS] [BUFFER_DEPTH];
  logic [  WIDTH-1:0] buf_data   [BANKS] [BUFFER_DEPTH];
  logic [COUNT_W-1:0] buf_count  [BANKS];

  logic [  BANKS-1:0] bank_en;
  logic [  BANKS-1:0] bank_we;
  logic [  ROW_W-1:0] bank_row   [BANKS];
  logic [  WIDTH-1:0] bank_wdata [BANKS];
  logic [  WIDTH-1:0] bank_rdata [BANKS];
  logic [  BANKS-1:0] drain;
  logic [  BANKS-1:0] direct;
  logic [  BANKS-1:0] push;

  logic               fwd_hit;
  logic [  WIDTH-1:0] fwd_data;
  logic               fwd_hit_q;
  logic [  WIDTH-1:0] fwd_data_q;
  logic [ BANK_W-1:0] rd_bank_q;

  assign wr_bank = wr_addr[BANK_W-1:0];
  assign wr_row  = wr_addr[ADDR_W-1:BANK_W];
  assign rd_bank = rd_addr[BANK_W-1:0];
  assign rd_row  = rd_addr[ADDR_W-1:BANK_W];

  // BANK PORTS
  // A read always wins its bank. A buffered write drains in the first cycle its bank
  // is not read, and a new write goes behind any buffered one of its bank. The write
  // data is chosen without the read address, which comes late from the grant
  // engine and would otherwise fan out to every macro of the bank.
  always_comb begin
    for (int unsigned b = 0; b < BANKS; b++) begin
      logic read_here;
      logic write_here;
      read_here     = rd_valid && (rd_bank == BANK_W'(b));
      write_here    = wr_valid && (wr_bank == BANK_W'(b));
      drain[b]      = !read_here && (buf_count[b] != '0);
      direct[b]     = !read_here && (buf_count[b] == '0) && write_here;
      push[b]       = write_here && !direct[b];
      bank_en[b]    = read_here || drain[b] || direct[b];
      bank_we[b]    = drain[b] || direct[b];
      bank_row[b]   = read_here ? rd_row : (drain[b] ? buf_row[b][0] : wr_row);
      bank_wdata[b] = (buf_count[b] != '0) ? buf_data[b][0] : wr_data;
    end
  end

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    hum_ram_1rw #(
        .DEPTH(ROWS),
        .WIDTH(WIDTH)
    ) u_ram (
        .clk  (clk),
        .en   (bank_en[b]),
        .we   (bank_we[b]),
        .addr (bank_row[b]),
        .wdata(bank_wdata[b]),
        .rdata(bank_rdata[b])
    );
  end

  // WRITE BUFFERS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned b = 0; b < BANKS; b++) buf_count[b] <= '0;
    end else begin
      for (int unsigned b = 0; b < BANKS; b++) begin
        buf_count[b] <= buf_count[b] + COUNT_W'(push[b]) - COUNT_W'(drain[b]);
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned b = 0; b < BANKS; b++) begin
      logic [SLOT_W-1:0] slot;
      if (drain[b]) begin
        for (int unsigned i = 0; i + 1 < BUFFER_DEPTH; i++) begin
          buf_row[b][i]  <= buf_row[b][i+1];
          buf_data[b][i] <= buf_data[b][i+1];
        end
      end
      slot = SLOT_W'(buf_count[b] - COUNT_W'(drain[b]));
      if (push[b]) begin
        buf_row[b][slot]  <= wr_row;
        buf_data[b][slot] <= wr_data;
      end
    end
  end

  always_comb begin
    buffer_high = 1'b0;
    for (int unsigned b = 0; b < BANKS; b++) begin
      if (buf_count[b] >= HIGH_COUNT) buffer_high = 1'b1;
    end
  end

  // READ FORWARDING
  // The newest pending write of the read address wins, and a write in the read
  // cycle itself is newer than anything buffered.
  always_comb begin
    fwd_hit  = 1'b0;
    fwd_data = wr_data;
    for (int unsigned i = 0; i < BUFFER_DEPTH; i++) begin
      if ((COUNT_W'(i) < buf_count[rd_bank]) && (buf_row[rd_bank][i] == rd_row)) begin
        fwd_hit  = 1'b1;
        fwd_data = buf_data[rd_bank][i];
      end
    end
    if (wr_valid && (wr_addr == rd_addr)) begin
      fwd_hit  = 1'b1;
      fwd_data = wr_data;
    end
  end

  always_ff @(posedge clk) begin
    if (rd_valid) begin
      fwd_hit_q  <= fwd_hit;
      fwd_data_q <= fwd_data;
      rd_bank_q  <= rd_bank;
    end
  end

  assign rd_data = fwd_hit_q ? fwd_data_q : bank_rdata[rd_bank_q];

`ifndef SYNTHESIS
  // ASSERTIONS
  for (genvar b = 0; b < BANKS; b++) begin : g_assert
    a_buffer_no_overflow :
    assert property (@(posedge clk) disable iff (!rst_n)
        push[b] |-> (buf_count[b] != FULL_COUNT) || drain[b]);

    a_buffer_count_range :
    assert property (@(posedge clk) disable iff (!rst_n) buf_count[b] <= FULL_COUNT);
  end

  a_bank_power_of_two :
  assert property (@(posedge clk) (2 ** BANK_W) == BANKS);

  a_rd_addr_range :
  assert property (@(posedge clk) disable iff (!rst_n) rd_valid |-> (32'(rd_addr) < QM.pds));

  a_wr_addr_range :
  assert property (@(posedge clk) disable iff (!rst_n) wr_valid |-> (32'(wr_addr) < QM.pds));
`endif

endmodule
