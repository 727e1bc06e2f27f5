// Per-head-cell copy counters of replicated frames, one read-modify-write per cycle.
module hum_cb_copy_count
  import hum_pkg::*;
#(
    parameter  cb_cfg_t     CB      = cb_cfg_rx(HUM_CFG_LARGE),
    parameter  type         copy_t  = hum_pkg::cb_copy_t,
    parameter  type         chain_t = hum_pkg::cb_chain_t,
    localparam int unsigned ROWS    = CB.cells / CB.banks,
    localparam int unsigned ROW_W   = $clog2(ROWS),
    localparam int unsigned BANK_W  = $clog2(CB.banks),
    localparam int unsigned PTR_W   = $clog2(CB.cells)
) (
    input logic clk,
    input logic rst_n,

    // reset sweep
    input logic             init_we,
    input logic [ROW_W-1:0] init_row,

    // accepted end of one copy
    input logic  req_valid,
    input copy_t req,

    // one cycle later
    output logic   rsp_valid,
    output logic   rsp_last,
    output chain_t rsp_chain
);

  typedef logic [COPY_W-1:0] count_t;

  // The counters are banked like the cells, so the reset sweep clears them in
  // one pass over the rows together with the link memory.
  logic   [CB.banks-1:0] bank_re;
  logic   [CB.banks-1:0] bank_we;
  count_t                bank_rdata  [CB.banks];
  count_t                write_value;

  logic   [  BANK_W-1:0] req_bank;
  logic   [   ROW_W-1:0] req_row;

  // UPDATE STAGE
  logic                  upd_valid;
  logic   [   PTR_W-1:0] upd_head;
  logic   [ NCELL_W-1:0] upd_ncells;
  count_t                upd_copies;

  // LAST WRITE FOR FORWARDING
  logic                  fwd_valid;
  logic   [   PTR_W-1:0] fwd_head;
  count_t                fwd_value;

  count_t                stored;
  count_t                done;
  logic                  last;

  assign req_bank = req.head[BANK_W-1:0];
  assign req_row  = req.head[PTR_W-1:BANK_W];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      upd_valid  <= 1'b0;
      upd_head   <= '0;
      upd_ncells <= '0;
      upd_copies <= '0;
    end else begin
      upd_valid <= req_valid;
      if (req_valid) begin
        upd_head   <= PTR_W'(req.head);
        upd_ncells <= req.ncells;
        upd_copies <= req.copies;
      end
    end
  end

  // The RAM returns the old value when the previous cycle wrote the same
  // counter, so that write is forwarded.
  assign stored = (fwd_valid && (fwd_head == upd_head)) ? fwd_value :
      bank_rdata[upd_head[BANK_W-1:0]];
  assign done = stored + 1'b1;
  assign last = (done == upd_copies);
  assign write_value = last ? '0 : done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fwd_valid <= 1'b0;
      fwd_head  <= '0;
      fwd_value <= '0;
    end else begin
      fwd_valid <= upd_valid;
      if (upd_valid) begin
        fwd_head  <= upd_head;
        fwd_value <= write_value;
      end
    end
  end

  // COUNTER BANKS
  for (genvar b = 0; b < CB.banks; b++) begin : g_bank
    assign bank_re[b] = req_valid && (req_bank == BANK_W'(b));
    assign bank_we[b] = init_we || (upd_valid && (upd_head[BANK_W-1:0] == BANK_W'(b)));

    hum_ram_1r1w #(
        .DEPTH(ROWS),
        .WIDTH(COPY_W)
    ) u_count (
        .clk  (clk),
        .we   (bank_we[b]),
        .waddr(init_we ? init_row : upd_head[PTR_W-1:BANK_W]),
        .wdata(init_we ? '0 : write_value),
        .re   (bank_re[b]),
        .raddr(req_row),
        .rdata(bank_rdata[b])
    );
  end

  // RESPONSE
  assign rsp_valid        = upd_valid;
  assign rsp_last         = upd_valid && last;
  assign rsp_chain.head   = CELL_W'(upd_head);
  assign rsp_chain.ncells = upd_ncells;

`ifndef SYNTHESIS
  // ASSERTIONS
  a_no_copy_in_sweep :
  assert property (@(posedge clk) disable iff (!rst_n) !(init_we && (req_valid || upd_valid)));

  a_copies_nonzero :
  assert property (@(posedge clk) disable iff (!rst_n) req_valid |-> (req.copies != '0));

  a_count_below_total :
  assert property (@(posedge clk) disable iff (!rst_n) upd_valid |-> (stored < upd_copies))
  else
    $error("hum_cb_copy_count: head %0d counted %0d of %0d copies", upd_head, stored, upd_copies);
`endif

endmodule
