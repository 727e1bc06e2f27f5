// Cell buffer with flat ports and a size chosen by plain parameters.
module hum_cb_tb_top
  import hum_pkg::*;
#(
    parameter  int unsigned CELLS   = 256,
    parameter  int unsigned BANKS   = 8,
    localparam cb_cfg_t     CB      = '{cells: CELLS, banks: BANKS, outputs: MAX_HOSTS},
    localparam int unsigned COUNT_W = $clog2(CELLS + 1)
) (
    input  logic clk,
    input  logic rst_n,
    output logic init_done,

    output logic [COUNT_W-1:0] cb_avail,
    input  logic               rsv_valid,
    input  logic [NCELL_W-1:0] rsv_cells,
    input  logic               rsv_ret_valid,
    input  logic [NCELL_W-1:0] rsv_ret_cells,

    input  logic              wr_valid,
    output logic              wr_ready,
    input  logic [DATA_W-1:0] wr_data,
    input  logic              wr_sop,
    output logic [CELL_W-1:0] wr_ptr,

    input  logic              walk_valid,
    output logic              walk_ready,
    input  logic [CELL_W-1:0] walk_ptr,
    input  logic [HOST_W-1:0] walk_tag,
    output logic              walk_rsp_valid,
    output logic [CELL_W-1:0] walk_rsp_next,
    output logic [HOST_W-1:0] walk_rsp_tag,

    input  logic              rd_valid,
    output logic              rd_ready,
    input  logic [CELL_W-1:0] rd_ptr,
    input  logic [HOST_W-1:0] rd_tag,
    input  logic              rd_last,
    input  logic              rd_free,
    output logic              rd_rsp_valid,
    output logic [DATA_W-1:0] rd_rsp_data,
    output logic [HOST_W-1:0] rd_rsp_tag,
    output logic              rd_rsp_last,

    input  logic               copy_valid,
    output logic               copy_ready,
    input  logic [ CELL_W-1:0] copy_head,
    input  logic [NCELL_W-1:0] copy_ncells,
    input  logic [ COPY_W-1:0] copy_copies,
    input  logic [ COPY_W-1:0] copy_count,
    input  logic               copy_hr,
    input  logic               copy_held,
    output logic               copy_rsp_valid,
    output logic               copy_rsp_last,
    output logic               copy_rsp_hr,

    input  logic               rcl_in_valid,
    output logic               rcl_in_ready,
    input  logic [ CELL_W-1:0] rcl_in_head,
    input  logic [NCELL_W-1:0] rcl_in_ncells,
    input  logic               rcl_rd_valid,
    output logic               rcl_rd_ready,
    input  logic [ CELL_W-1:0] rcl_rd_head,
    input  logic [NCELL_W-1:0] rcl_rd_ncells,

    output logic [COUNT_W-1:0] free_cells,
    output logic [COUNT_W-1:0] reserved_cells,
    output logic [COUNT_W-1:0] reclaim_backlog,
    output logic [COUNT_W-1:0] reclaim_held,
    output logic               rcl_last_held_done
);

  cb_wr_t       wr;
  cb_walk_t     walk;
  cb_walk_rsp_t walk_rsp;
  cb_rd_t       rd;
  cb_rd_rsp_t   rd_rsp;
  cb_copy_t     copy;
  cb_chain_t    rcl_in;
  cb_chain_t    rcl_rd;

  assign wr.data       = wr_data;
  assign wr.sop        = wr_sop;
  assign walk.ptr      = walk_ptr;
  assign walk.tag      = walk_tag;
  assign rd.ptr        = rd_ptr;
  assign rd.tag        = rd_tag;
  assign rd.last       = rd_last;
  assign rd.free       = rd_free;
  assign copy.head     = copy_head;
  assign copy.ncells   = copy_ncells;
  assign copy.copies   = copy_copies;
  assign copy.count    = copy_count;
  assign copy.hr       = copy_hr;
  assign copy.held     = copy_held;
  assign rcl_in.head   = rcl_in_head;
  assign rcl_in.ncells = rcl_in_ncells;
  assign rcl_rd.head   = rcl_rd_head;
  assign rcl_rd.ncells = rcl_rd_ncells;

  assign walk_rsp_next = walk_rsp.next;
  assign walk_rsp_tag  = walk_rsp.tag;
  assign rd_rsp_data   = rd_rsp.data;
  assign rd_rsp_tag    = rd_rsp.tag;
  assign rd_rsp_last   = rd_rsp.last;

  hum_cell_buffer #(
      .CB(CB)
  ) u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .init_done      (init_done),
      .cb_avail       (cb_avail),
      .rsv_valid      (rsv_valid),
      .rsv_cells      (rsv_cells),
      .rsv_ret_valid  (rsv_ret_valid),
      .rsv_ret_cells  (rsv_ret_cells),
      .wr_valid       (wr_valid),
      .wr_ready       (wr_ready),
      .wr             (wr),
      .wr_ptr         (wr_ptr),
      .walk_valid     (walk_valid),
      .walk_ready     (walk_ready),
      .walk           (walk),
      .walk_rsp_valid (walk_rsp_valid),
      .walk_rsp       (walk_rsp),
      .rd_valid       (rd_valid),
      .rd_ready       (rd_ready),
      .rd             (rd),
      .rd_rsp_valid   (rd_rsp_valid),
      .rd_rsp         (rd_rsp),
      .copy_valid     (copy_valid),
      .copy_ready     (copy_ready),
      .copy           (copy),
      .copy_rsp_valid (copy_rsp_valid),
      .copy_rsp_last  (copy_rsp_last),
      .copy_rsp_hr    (copy_rsp_hr),
      .rcl_in_valid   (rcl_in_valid),
      .rcl_in_ready   (rcl_in_ready),
      .rcl_in         (rcl_in),
      .rcl_rd_valid   (rcl_rd_valid),
      .rcl_rd_ready   (rcl_rd_ready),
      .rcl_rd         (rcl_rd),
      .rcl_rd_held    (1'b0),
      /* verilator lint_off PINCONNECTEMPTY */
      .rcl_held_done  (),
      /* verilator lint_on PINCONNECTEMPTY */
      .rcl_last_held_done(rcl_last_held_done),
      .free_cells     (free_cells),
      .reserved_cells (reserved_cells),
      .reclaim_backlog(reclaim_backlog),
      .reclaim_held   (reclaim_held)
  );

  // OWNERSHIP CHECK
  hum_cb_check #(
      .CELLS(CELLS)
  ) u_check (
      .clk             (clk),
      .rst_n           (rst_n),
      .alloc_valid     (wr_valid && wr_ready),
      .alloc_sop       (wr_sop),
      .alloc_cell      ($clog2(CELLS)'(wr_ptr)),
      .rd_free_fire    (rd_valid && rd_ready && rd_free),
      .rd_free_cell    ($clog2(CELLS)'(rd_ptr)),
      .chain_in_fire   (rcl_in_valid && rcl_in_ready),
      .chain_in        (rcl_in),
      .chain_rd_fire   (rcl_rd_valid && rcl_rd_ready),
      .chain_rd        (rcl_rd),
      .copy_fire       (copy_valid && copy_ready),
      .copy            (copy),
      .read_rel_valid  (u_dut.read_rel),
      .read_rel_cell   (u_dut.bank_read_ptr),
      .walker_rel_valid(u_dut.walker_rel),
      .walker_rel_cell (u_dut.walker_cell),
      .free_cells      (free_cells)
  );

endmodule
