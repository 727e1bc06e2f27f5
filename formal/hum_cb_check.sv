// Ownership shadow of the cells, checked against the cell buffer counts.
module hum_cb_check
  import hum_pkg::*;
#(
    parameter  int unsigned CELLS     = 16,
    parameter  int unsigned MAX_CHAIN = MAX_FRAME_CELLS,   // longest chain handed over
    localparam int unsigned PTR_W     = $clog2(CELLS),
    localparam int unsigned COUNT_W   = $clog2(CELLS + 1)
) (
    input logic clk,
    input logic rst_n,

    // allocation by a cell write, which links it behind the previous one
    input logic             alloc_valid,
    input logic             alloc_sop,
    input logic [PTR_W-1:0] alloc_cell,

    // releases handed to the unit: a read that frees its cell, whole chains,
    // and ends of copies of a replicated frame
    input logic                  rd_free_fire,
    input logic      [PTR_W-1:0] rd_free_cell,
    input logic                  chain_in_fire,
    input cb_chain_t             chain_in,
    input logic                  chain_rd_fire,
    input cb_chain_t             chain_rd,
    input logic                  copy_fire,
    input cb_copy_t              copy,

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
  logic               read_handed_ok;
  logic               walker_handed_ok;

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

  // CHAINS HANDED OVER
  // The check links cells in write order itself, counts the ends of each
  // replicated frame, and clears a cell's live bit once its release is handed
  // over. A released cell must not be live.
  logic [CELLS-1:0][PTR_W-1:0] link;
  logic [CELLS-1:0][COPY_W-1:0] copies_done;
  logic [CELLS-1:0] live;
  logic [PTR_W-1:0] last_alloc;
  logic copy_last;
  logic [CELLS-1:0] handed;

  assign copy_last = copy_fire &&
      ((COPY_W + 1)'(copies_done[PTR_W'(copy.head)]) + (COPY_W + 1)'(copy.count) ==
       (COPY_W + 1)'(copy.copies));

  function automatic logic [CELLS-1:0] chain_cells(input logic [CELLS-1:0][PTR_W-1:0] links,
                                                   input logic [PTR_W-1:0] head,
                                                   input logic [NCELL_W-1:0] count);
    logic [CELLS-1:0] cells;
    logic [PTR_W-1:0] position;
    cells = '0;
    position = head;
    for (int unsigned k = 0; k < MAX_CHAIN; k++) begin
      if (k < 32'(count)) begin
        cells[position] = 1'b1;
        position = links[position];
      end
    end
    return cells;
  endfunction

  always_comb begin
    handed = '0;
    if (rd_free_fire) handed[rd_free_cell] = 1'b1;
    if (chain_in_fire) handed |= chain_cells(link, PTR_W'(chain_in.head), chain_in.ncells);
    if (chain_rd_fire) handed |= chain_cells(link, PTR_W'(chain_rd.head), chain_rd.ncells);
    if (copy_last) handed |= chain_cells(link, PTR_W'(copy.head), copy.ncells);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live        <= '0;
      copies_done <= '0;
      last_alloc  <= '0;
    end else begin
      live <= (live & ~handed) | (alloc_valid ? (CELLS'(1) << alloc_cell) : '0);
      if (alloc_valid) last_alloc <= alloc_cell;
      if (copy_fire) begin
        copies_done[PTR_W'(copy.head)] <= copy_last ? '0 :
            copies_done[PTR_W'(copy.head)] + copy.count;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (alloc_valid && !alloc_sop) link[last_alloc] <= alloc_cell;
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
  assign read_handed_ok = !live[read_rel_cell];
  assign walker_handed_ok = !live[walker_rel_cell];

  // PROPERTIES
`ifdef FORMAL
  always_ff @(posedge clk) begin
    if (rst_n) begin
      if (alloc_valid) a_alloc_free : assert (alloc_ok);
      if (read_rel_valid) a_read_release_owned : assert (read_rel_ok);
      if (walker_rel_valid) a_walker_release_owned : assert (walker_rel_ok);
      a_conservation : assert (conserved);
      if (read_rel_valid) a_read_release_handed : assert (read_handed_ok);
      if (walker_rel_valid) a_walker_release_handed : assert (walker_handed_ok);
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

  a_read_release_handed :
  assert property (@(posedge clk) disable iff (!rst_n) read_rel_valid |-> read_handed_ok)
  else
    $error(
        "hum_cb_check: read released cell %0d before its release was handed over", read_rel_cell
    );

  a_walker_release_handed :
  assert property (@(posedge clk) disable iff (!rst_n) walker_rel_valid |-> walker_handed_ok)
  else
    $error(
        "hum_cb_check: walker released cell %0d before its chain was handed over", walker_rel_cell
    );
`endif

endmodule
