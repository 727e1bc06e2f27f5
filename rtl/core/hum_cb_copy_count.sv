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

    // accepted ends of copies
    input logic  req_valid,
    input copy_t req,

    // one cycle later
    output logic   rsp_valid,
    output logic   rsp_last,
    output logic   rsp_hr,     // some end of the frame held headroom
    output logic   rsp_held,   // the end is a discard whose charge waits for the chain
    output chain_t rsp_chain
);

  typedef logic [COPY_W-1:0] count_t;

  // Ends counted so far, and whether any of them held headroom
  typedef struct packed {
    count_t done;
    logic   hr;
  } entry_t;

  // The counters are banked like the cells, so the reset sweep clears them in
  // one pass over the rows together with the link memory.
  logic   [CB.banks-1:0] bank_re;
  logic   [CB.banks-1:0] bank_we;
  entry_t                bank_rdata    [CB.banks];
  entry_t                write_value;

  logic   [  BANK_W-1:0] req_bank;
  logic   [   ROW_W-1:0] req_row;

  // UPDATE STAGE
  logic                  update_valid;
  logic   [   PTR_W-1:0] update_head;
  logic   [ NCELL_W-1:0] update_ncells;
  count_t                update_copies;
  count_t                update_count;
  logic                  update_hr;
  logic                  update_held;

  // LAST WRITE FOR FORWARDING
  logic                  fwd_valid;
  logic   [   PTR_W-1:0] fwd_head;
  entry_t                fwd_value;

  entry_t                stored;
  count_t                done;
  logic                  last;

  assign req_bank = req.head[BANK_W-1:0];
  assign req_row  = req.head[PTR_W-1:BANK_W];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      update_valid  <= 1'b0;
      update_head   <= '0;
      update_ncells <= '0;
      update_copies <= '0;
      update_count  <= '0;
      update_hr     <= 1'b0;
      update_held   <= 1'b0;
    end else begin
      update_valid <= req_valid;
      if (req_valid) begin
        update_head   <= PTR_W'(req.head);
        update_ncells <= req.ncells;
        update_copies <= req.copies;
        update_count  <= req.count;
        update_hr     <= req.hr;
        update_held   <= req.held;
      end
    end
  end

  // The RAM returns the old value when the previous cycle wrote the same
  // counter, so that write is forwarded.
  assign stored = (fwd_valid && (fwd_head == update_head)) ? fwd_value :
      bank_rdata[update_head[BANK_W-1:0]];
  assign done = stored.done + update_count;
  assign last = (done == update_copies);
  assign write_value = last ? '0 : '{done: done, hr: stored.hr || update_hr};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fwd_valid <= 1'b0;
      fwd_head  <= '0;
      fwd_value <= '0;
    end else begin
      fwd_valid <= update_valid;
      if (update_valid) begin
        fwd_head  <= update_head;
        fwd_value <= write_value;
      end
    end
  end

  // COUNTER BANKS
  for (genvar b = 0; b < CB.banks; b++) begin : g_bank
    assign bank_re[b] = req_valid && (req_bank == BANK_W'(b));
    assign bank_we[b] = init_we || (update_valid && (update_head[BANK_W-1:0] == BANK_W'(b)));

    hum_ram_1r1w #(
        .DEPTH(ROWS),
        .WIDTH($bits(entry_t))
    ) u_count (
        .clk  (clk),
        .we   (bank_we[b]),
        .waddr(init_we ? init_row : update_head[PTR_W-1:BANK_W]),
        .wdata(init_we ? '0 : write_value),
        .re   (bank_re[b]),
        .raddr(req_row),
        .rdata(bank_rdata[b])
    );
  end

  // RESPONSE
  assign rsp_valid        = update_valid;
  assign rsp_last         = update_valid && last;
  assign rsp_hr           = stored.hr || update_hr;
  assign rsp_held         = update_held;
  assign rsp_chain.head   = CELL_W'(update_head);
  assign rsp_chain.ncells = update_ncells;

`ifndef SYNTHESIS
  // ASSERTIONS
  a_no_copy_in_sweep :
  assert property (@(posedge clk) disable iff (!rst_n) !(init_we && (req_valid || update_valid)));

  // A count of zero only asks for the headroom flag of a frame that is not done.
  a_copies_nonzero :
  assert property (@(posedge clk) disable iff (!rst_n)
      req_valid |-> ((req.copies != '0) && ((req.count != '0) || !req.held)));

  a_count_within_total :
  assert property (@(posedge clk) disable iff (!rst_n)
      update_valid |-> ((stored.done < update_copies) &&
      ((COPY_W + 1)'(stored.done) + (COPY_W + 1)'(update_count) <= (COPY_W + 1)'(update_copies))))
  else
    $error(
        "hum_cb_copy_count: head %0d counted %0d and %0d more of %0d copies",
        update_head,
        stored.done,
        update_count,
        update_copies
    );
`endif

endmodule
