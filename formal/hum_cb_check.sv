// Ownership shadow of the cells, checked against the cell buffer counts.
module hum_cb_check #(
    parameter  int unsigned CELLS   = 16,
    localparam int unsigned PTR_W   = $clog2(CELLS),
    localparam int unsigned COUNT_W = $clog2(CELLS + 1)
) (
    input logic clk,
    input logic rst_n,

    // allocation by a cell write
    input logic             alloc_valid,
    input logic [PTR_W-1:0] alloc_cell,

    // releases by a data read and by the reclaim walker
    input logic             read_rel_valid,
    input logic [PTR_W-1:0] read_rel_cell,
    input logic             walker_rel_valid,
    input logic [PTR_W-1:0] walker_rel_cell,

    // physically free cells, reserved ones included
    input logic [COUNT_W-1:0] free_cells
);

  // OWNERSHIP SHADOW
  logic [  CELLS-1:0] owned;
  logic [COUNT_W-1:0] free_expect;  // cells less those owned
  logic               alloc_ok;
  logic               read_rel_ok;
  logic               walker_rel_ok;
  logic               conserved;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owned       <= '0;
      free_expect <= COUNT_W'(CELLS);
    end else begin
      if (alloc_valid) owned[alloc_cell] <= 1'b1;
      if (read_rel_valid) owned[read_rel_cell] <= 1'b0;
      if (walker_rel_valid) owned[walker_rel_cell] <= 1'b0;
      free_expect <= free_expect + COUNT_W'(2'(read_rel_valid) + 2'(walker_rel_valid)) -
          COUNT_W'(alloc_valid);
    end
  end

  // A cell can be released and handed out again in the same cycle only through
  // two different cells, because a released cell is usable from the next cycle.
  assign alloc_ok = !owned[alloc_cell] &&
      !(read_rel_valid && (read_rel_cell == alloc_cell)) &&
      !(walker_rel_valid && (walker_rel_cell == alloc_cell));
  assign read_rel_ok = owned[read_rel_cell];
  assign walker_rel_ok = owned[walker_rel_cell] &&
      !(read_rel_valid && (read_rel_cell == walker_rel_cell));
  assign conserved = (free_cells == free_expect);

  // PROPERTIES
`ifdef FORMAL
  always_ff @(posedge clk) begin
    if (rst_n) begin
      if (alloc_valid) a_alloc_free : assert (alloc_ok);
      if (read_rel_valid) a_read_release_owned : assert (read_rel_ok);
      if (walker_rel_valid) a_walker_release_owned : assert (walker_rel_ok);
      a_conservation : assert (conserved);
    end
  end
`else
  a_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_valid |-> alloc_ok)
  else $error("hum_cb_check: cell %0d handed out while owned", alloc_cell);

  a_read_release_owned :
  assert property (@(posedge clk) disable iff (!rst_n) read_rel_valid |-> read_rel_ok)
  else $error("hum_cb_check: read released cell %0d, which is free", read_rel_cell);

  a_walker_release_owned :
  assert property (@(posedge clk) disable iff (!rst_n) walker_rel_valid |-> walker_rel_ok)
  else $error("hum_cb_check: walker released cell %0d, which is free", walker_rel_cell);

  a_conservation :
  assert property (@(posedge clk) disable iff (!rst_n) conserved)
  else $error("hum_cb_check: %0d free cells, ownership gives %0d", free_cells, free_expect);
`endif

endmodule
