// Beat count, tkeep and error checks of a frame against its expected cell count.
module hum_frame_check
  import hum_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic               beat_valid,
    input logic               sop,
    input logic               last,
    input logic [ KEEP_W-1:0] keep,
    input logic               user,
    input logic [NCELL_W-1:0] ncells,
    input logic [ KEEP_W-1:0] last_keep,   // tkeep expected on the last beat

    output logic write,  // the beat falls within the frame's cells
    output logic drop    // the frame fails a check, valid on its last beat
);

  localparam int unsigned BEAT_W = NCELL_W + 1;  // beat index, saturating
  localparam logic [BEAT_W-1:0] BEAT_MAX = '1;
  localparam logic [KEEP_W-1:0] KEEP_ALL = '1;

  logic [BEAT_W-1:0] beat_index;  // beats of the frame before this one
  logic [BEAT_W-1:0] index_now;
  logic              fault_seen;  // earlier beats failed the tkeep check
  logic              keep_fault;

  assign index_now = sop ? '0 : beat_index;
  assign keep_fault = last ? (keep != last_keep) : (keep != KEEP_ALL);
  assign write = (index_now < BEAT_W'(ncells));
  assign drop = (!sop && fault_seen) || keep_fault || user ||
      ((index_now + 1'b1) != BEAT_W'(ncells));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_index <= '0;
      fault_seen <= 1'b0;
    end else if (beat_valid) begin
      beat_index <= (index_now == BEAT_MAX) ? BEAT_MAX : index_now + 1'b1;
      fault_seen <= (!sop && fault_seen) || keep_fault;
    end
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  a_cells_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_valid |-> ((ncells != '0) && (32'(ncells) <= MAX_FRAME_CELLS)));
`endif

endmodule
