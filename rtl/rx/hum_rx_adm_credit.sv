// Read allowance of replicated copies: the cell reads per cycle that unicast and flushes leave.
module hum_rx_adm_credit
  import hum_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // CELLS SPENT
    input logic               unicast_valid,  // unicast copy admitted
    input logic [NCELL_W-1:0] unicast_cells,
    input logic               flush_valid,    // PD flushed by the queue manager
    input logic               copy_valid,     // replicated copy issued
    input logic [NCELL_W-1:0] copy_cells,

    output logic copy_ok  // a copy of any length may issue
);

  // The allowance must reach one maximum frame, or a jumbo copy would never issue,
  // and its ceiling of two keeps the burst after an idle spell to about one more.
  localparam int unsigned FRAME_CELLS = MAX_FRAME_CELLS;
  localparam int unsigned CEILING = 2 * FRAME_CELLS;
  localparam int unsigned ALLOW_W = $clog2(CEILING + 1) + 3;
  localparam int signed FLOOR = -(2 ** (ALLOW_W - 2));

  typedef logic signed [ALLOW_W-1:0] allow_t;

  allow_t allowance;
  allow_t spent;
  allow_t allowance_next;
  allow_t pending;  // copy issued last cycle, not yet spent
  logic flush_q;
  logic copy_q;
  logic [NCELL_W-1:0] copy_cells_q;

  // Issues and flushes are registered before they are spent, to keep the add off
  // the slot choice and the queue manager's dequeue. The copy issued last cycle is
  // taken off the test at once.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_q <= 1'b0;
      copy_q  <= 1'b0;
    end else begin
      flush_q <= flush_valid;
      copy_q  <= copy_valid;
    end
  end

  always_ff @(posedge clk) begin
    copy_cells_q <= copy_cells;
  end

  assign pending = copy_q ? allow_t'(copy_cells_q) : '0;

  // ONE CELL PER CYCLE, LESS WHAT WAS SPENT
  // A flushed PD takes one dequeue cycle, which is counted as one cell.
  always_comb begin
    spent = (unicast_valid ? allow_t'(unicast_cells) : '0) + allow_t'(flush_q) + pending;
    allowance_next = allowance + allow_t'(1) - spent;
    if (allowance_next > allow_t'(CEILING)) allowance_next = allow_t'(CEILING);
    if (allowance_next < allow_t'(FLOOR)) allowance_next = allow_t'(FLOOR);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      allowance <= allow_t'(CEILING);
    end else begin
      allowance <= allowance_next;
    end
  end

  // Testing against a whole frame keeps the copy's own length off this path. Its
  // cells are spent when it issues, so the rate over a run is exact.
  assign copy_ok = ((allowance - pending) >= allow_t'(FRAME_CELLS));

`ifndef SYNTHESIS
  // ASSERTIONS
  a_copy_covered :
  assert property (@(posedge clk) disable iff (!rst_n) copy_valid |-> copy_ok);

  a_allowance_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      (allowance <= allow_t'(CEILING)) && (allowance >= allow_t'(FLOOR)));
`endif

endmodule
