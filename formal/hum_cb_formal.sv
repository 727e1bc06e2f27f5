// Cell buffer driven by a frame-level environment, with its ownership check.
module hum_cb_formal
  import hum_pkg::*;
#(
    parameter bit FULL = 1'b0,  // eight cells, so that traffic fills the buffer
    localparam cb_cfg_t CB = '{
        cells: FULL ? 8 : hum_formal_pkg::FORMAL_CFG.rx_cells,
        banks: hum_formal_pkg::FORMAL_CFG.rx_banks,
        outputs: 2
    },
    localparam int unsigned CELLS = CB.cells,
    localparam int unsigned PTR_W = $clog2(CELLS),
    localparam int unsigned COUNT_W = $clog2(CELLS + 1),
    localparam int unsigned SLOTS = 4,
    localparam int unsigned SLOT_W = $clog2(SLOTS),
    localparam int unsigned MAX_CELLS = 4,
    localparam int unsigned K_W = $clog2(MAX_CELLS + 1)
) (
    input logic clk,
    input logic rst_n,

    // choices of the environment
    input logic              go_rsv,
    input logic [       1:0] go_cells,
    input logic [SLOT_W-1:0] go_slot,
    input logic              go_wr,
    input logic              go_rd,
    input logic              go_in,
    input logic              go_rd_chain,
    input logic              go_copy,
    input logic              go_copy_both,
    input logic              go_walk,
    input logic [SLOT_W-1:0] pick_rd,
    input logic [SLOT_W-1:0] pick_in,
    input logic [SLOT_W-1:0] pick_rd_chain,
    input logic [SLOT_W-1:0] pick_copy,
    input logic [SLOT_W-1:0] pick_walk
);

  typedef struct packed {
    logic [7:0] data;
    logic       sop;
  } wr_t;

  typedef struct packed {
    logic [7:0]        data;
    logic [HOST_W-1:0] tag;
    logic              last;
  } rd_rsp_t;

  typedef enum logic [1:0] {
    SLOT_IDLE,
    SLOT_WRITING,
    SLOT_COMPLETE,
    SLOT_BUSY  // a release is under way
  } slot_e;

  // RESET
  logic first_cycle = 1'b1;

  always_ff @(posedge clk) first_cycle <= 1'b0;

  always_comb begin
    if (first_cycle)
      assume (!rst_n);
      else assume (rst_n);
  end

  // UNIT PORTS
  logic                                                 init_done;
  logic         [COUNT_W-1:0]                           cb_avail;
  logic                                                 rsv_valid;
  logic         [NCELL_W-1:0]                           rsv_cells;
  logic                                                 wr_valid;
  logic                                                 wr_ready;
  wr_t                                                  wr;
  logic         [ CELL_W-1:0]                           wr_ptr;
  logic                                                 walk_valid;
  logic                                                 walk_ready;
  cb_walk_t                                             walk;
  logic                                                 walk_rsp_valid;
  cb_walk_rsp_t                                         walk_rsp;
  logic                                                 rd_valid;
  logic                                                 rd_ready;
  cb_rd_t                                               rd;
  logic                                                 rd_rsp_valid;
  rd_rsp_t                                              rd_rsp;
  logic                                                 copy_valid;
  logic                                                 copy_ready;
  cb_copy_t                                             copy;
  logic                                                 copy_rsp_valid;
  logic                                                 copy_rsp_last;
  logic                                                 copy_rsp_hr;
  logic                                                 rcl_in_valid;
  logic                                                 rcl_in_ready;
  cb_chain_t                                            rcl_in;
  logic                                                 rcl_rd_valid;
  logic                                                 rcl_rd_ready;
  cb_chain_t                                            rcl_rd;
  logic         [COUNT_W-1:0]                           free_cells;
  logic         [COUNT_W-1:0]                           reserved_cells;
  logic         [COUNT_W-1:0]                           reclaim_backlog;

  // FRAME SLOTS
  slot_e        [  SLOTS-1:0]                           slot_state;
  logic         [  SLOTS-1:0][      K_W-1:0]            slot_cells;
  logic         [  SLOTS-1:0][      K_W-1:0]            slot_written;
  logic         [  SLOTS-1:0][MAX_CELLS-1:0][PTR_W-1:0] slot_cell;

  logic                                                 writing;
  logic         [ SLOT_W-1:0]                           write_slot;

  always_comb begin
    writing = 1'b0;
    write_slot = '0;
    for (int unsigned s = 0; s < SLOTS; s++) begin
      if (slot_state[s] == SLOT_WRITING) begin
        writing = 1'b1;
        write_slot = SLOT_W'(s);
      end
    end
  end

  // RESERVATION AND WRITES
  logic wr_hold;
  logic wr_fire;

  assign rsv_cells = NCELL_W'(go_cells) + 1'b1;
  assign rsv_valid = init_done && go_rsv && !writing && (slot_state[go_slot] == SLOT_IDLE) &&
      (COUNT_W'(rsv_cells) <= cb_avail);

  assign wr_valid = writing && (go_wr || wr_hold);
  assign wr.sop = (slot_written[write_slot] == '0);
  assign wr.data = 8'(slot_written[write_slot]);
  assign wr_fire = wr_valid && wr_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) wr_hold <= 1'b0;
    else wr_hold <= wr_valid && !wr_ready;
  end

  // RELEASE PORTS
  // Each port serves one complete slot at a time, picked when the port is idle.
  logic rd_active;
  logic [SLOT_W-1:0] rd_slot;
  logic [K_W-1:0] rd_index;
  logic in_active;
  logic [SLOT_W-1:0] in_slot;
  logic rd_chain_active;
  logic [SLOT_W-1:0] rd_chain_slot;
  logic copy_active;
  logic [SLOT_W-1:0] copy_slot;
  logic copy_second;  // one end already counted
  logic copy_both;  // both ends in one request
  logic walk_active;
  logic [SLOT_W-1:0] walk_slot;
  logic [K_W-1:0] walk_index;

  logic start_rd;
  logic start_in;
  logic start_rd_chain;
  logic start_copy;
  logic start_walk;

  assign start_rd = !rd_active && go_rd && (slot_state[pick_rd] == SLOT_COMPLETE);
  assign start_in = !in_active && go_in && (slot_state[pick_in] == SLOT_COMPLETE) &&
      !(start_rd && (pick_rd == pick_in));
  assign start_rd_chain = !rd_chain_active && go_rd_chain &&
      (slot_state[pick_rd_chain] == SLOT_COMPLETE) && !(start_rd && (pick_rd == pick_rd_chain)) &&
      !(start_in && (pick_in == pick_rd_chain));
  assign start_copy = !copy_active && go_copy && (slot_state[pick_copy] == SLOT_COMPLETE) &&
      !(start_rd && (pick_rd == pick_copy)) && !(start_in && (pick_in == pick_copy)) &&
      !(start_rd_chain && (pick_rd_chain == pick_copy));
  // A walk reads links of a complete slot that no release has taken yet.
  assign start_walk = !walk_active && go_walk && (slot_state[pick_walk] == SLOT_COMPLETE) &&
      !(start_rd && (pick_rd == pick_walk)) && !(start_in && (pick_in == pick_walk)) &&
      !(start_rd_chain && (pick_rd_chain == pick_walk)) &&
      !(start_copy && (pick_copy == pick_walk));

  assign rd_valid = rd_active;
  assign rd.ptr = CELL_W'(slot_cell[rd_slot][rd_index]);
  assign rd.tag = '0;
  assign rd.last = (rd_index + 1'b1 == slot_cells[rd_slot]);
  assign rd.free = 1'b1;

  assign rcl_in_valid = in_active;
  assign rcl_in.head = CELL_W'(slot_cell[in_slot][0]);
  assign rcl_in.ncells = NCELL_W'(slot_cells[in_slot]);
  assign rcl_rd_valid = rd_chain_active;
  assign rcl_rd.head = CELL_W'(slot_cell[rd_chain_slot][0]);
  assign rcl_rd.ncells = NCELL_W'(slot_cells[rd_chain_slot]);

  assign copy_valid = copy_active;
  assign copy.head = CELL_W'(slot_cell[copy_slot][0]);
  assign copy.ncells = NCELL_W'(slot_cells[copy_slot]);
  assign copy.copies = COPY_W'(2);
  assign copy.count = copy_both ? COPY_W'(2) : COPY_W'(1);
  assign copy.hr = 1'b0;
  assign copy.held = 1'b0;

  assign walk_valid = walk_active;
  assign walk.ptr = CELL_W'(slot_cell[walk_slot][walk_index]);
  assign walk.tag = '0;

  logic rd_fire;
  logic in_fire;
  logic rd_chain_fire;
  logic copy_fire;
  logic copy_last;
  logic walk_fire;

  assign rd_fire = rd_valid && rd_ready;
  assign in_fire = rcl_in_valid && rcl_in_ready;
  assign rd_chain_fire = rcl_rd_valid && rcl_rd_ready;
  assign copy_fire = copy_valid && copy_ready;
  assign copy_last = copy_fire && (copy_both || copy_second);
  assign walk_fire = walk_valid && walk_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_state <= {SLOTS{SLOT_IDLE}};
      slot_written <= '0;
      slot_cells <= '0;
      rd_active <= 1'b0;
      in_active <= 1'b0;
      rd_chain_active <= 1'b0;
      copy_active <= 1'b0;
      copy_second <= 1'b0;
      copy_both <= 1'b0;
      walk_active <= 1'b0;
      rd_index <= '0;
      walk_index <= '0;
      rd_slot <= '0;
      in_slot <= '0;
      rd_chain_slot <= '0;
      copy_slot <= '0;
      walk_slot <= '0;
    end else begin
      if (rsv_valid) begin
        slot_state[go_slot]   <= SLOT_WRITING;
        slot_cells[go_slot]   <= K_W'(rsv_cells);
        slot_written[go_slot] <= '0;
      end
      if (wr_fire) begin
        slot_cell[write_slot][slot_written[write_slot]] <= PTR_W'(wr_ptr);
        slot_written[write_slot] <= slot_written[write_slot] + 1'b1;
        if (slot_written[write_slot] + 1'b1 == slot_cells[write_slot]) begin
          slot_state[write_slot] <= SLOT_COMPLETE;
        end
      end

      // data reads that free each cell
      if (start_rd) begin
        rd_active <= 1'b1;
        rd_slot <= pick_rd;
        rd_index <= '0;
        slot_state[pick_rd] <= SLOT_BUSY;
      end else if (rd_fire) begin
        rd_index <= rd_index + 1'b1;
        if (rd.last) begin
          rd_active <= 1'b0;
          slot_state[rd_slot] <= SLOT_IDLE;
        end
      end

      // whole chains from outside
      if (start_in) begin
        in_active <= 1'b1;
        in_slot <= pick_in;
        slot_state[pick_in] <= SLOT_BUSY;
      end else if (in_fire) begin
        in_active <= 1'b0;
        slot_state[in_slot] <= SLOT_IDLE;
      end
      if (start_rd_chain) begin
        rd_chain_active <= 1'b1;
        rd_chain_slot <= pick_rd_chain;
        slot_state[pick_rd_chain] <= SLOT_BUSY;
      end else if (rd_chain_fire) begin
        rd_chain_active <= 1'b0;
        slot_state[rd_chain_slot] <= SLOT_IDLE;
      end

      // two copies of a replicated frame end, together or one after the other
      if (start_copy) begin
        copy_active <= 1'b1;
        copy_slot <= pick_copy;
        copy_second <= 1'b0;
        copy_both <= go_copy_both;
        slot_state[pick_copy] <= SLOT_BUSY;
      end else if (copy_fire) begin
        copy_second <= 1'b1;
        if (copy_last) begin
          copy_active <= 1'b0;
          slot_state[copy_slot] <= SLOT_IDLE;
        end
      end

      // link reads of a held frame
      if (start_walk) begin
        walk_active <= 1'b1;
        walk_slot   <= pick_walk;
        walk_index  <= '0;
      end else if (walk_fire) begin
        walk_index <= walk_index + 1'b1;
        if (walk_index + 1'b1 == slot_cells[walk_slot]) walk_active <= 1'b0;
      end
    end
  end

  // A walked slot stays out of the release ports until its walk ends.
  always_comb begin
    if (walk_active) begin
      assume (!(go_rd && pick_rd == walk_slot));
      assume (!(go_in && pick_in == walk_slot));
      assume (!(go_rd_chain && pick_rd_chain == walk_slot));
      assume (!(go_copy && pick_copy == walk_slot));
    end
  end

  hum_cell_buffer #(
      .CB      (CB),
      .wr_t    (wr_t),
      .rd_rsp_t(rd_rsp_t)
  ) u_cb (
      .clk            (clk),
      .rst_n          (rst_n),
      .init_done      (init_done),
      .cb_avail       (cb_avail),
      .rsv_valid      (rsv_valid),
      .rsv_cells      (rsv_cells),
      .rsv_ret_valid  (1'b0),
      .rsv_ret_cells  ('0),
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
      .rcl_last_held_done(),
      /* verilator lint_on PINCONNECTEMPTY */
      .free_cells     (free_cells),
      .reserved_cells (reserved_cells),
      .reclaim_backlog(reclaim_backlog),
      /* verilator lint_off PINCONNECTEMPTY */
      .reclaim_held   ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  hum_cb_check #(
      .CELLS    (CELLS),
      .MAX_CHAIN(MAX_CELLS)
  ) u_check (
      .clk             (clk),
      .rst_n           (rst_n),
      .alloc_valid     (wr_fire),
      .alloc_sop       (wr.sop),
      .alloc_cell      (PTR_W'(wr_ptr)),
      .rd_free_fire    (rd_fire && rd.free),
      .rd_free_cell    (PTR_W'(rd.ptr)),
      .chain_in_fire   (in_fire),
      .chain_in        (rcl_in),
      .chain_rd_fire   (rd_chain_fire),
      .chain_rd        (rcl_rd),
      .copy_fire       (copy_fire),
      .copy            (copy),
      .read_rel_valid  (u_cb.read_rel),
      .read_rel_cell   (u_cb.bank_read_ptr),
      .walker_rel_valid(u_cb.walker_rel),
      .walker_rel_cell (u_cb.walker_cell),
      .free_cells      (free_cells)
  );

  // REACHABILITY
  always_ff @(posedge clk) begin
    if (rst_n) begin
      c_read_release : cover (u_cb.read_rel);
      c_walker_release : cover (u_cb.walker_rel);
      c_copy_last : cover (copy_rsp_last);
      c_release_meets_alloc : cover (wr_fire && (u_cb.read_rel || u_cb.walker_rel));
      if (FULL) begin
        c_last_free_meets_release :
        cover (wr_fire && (u_cb.read_rel || u_cb.walker_rel) && (free_cells == COUNT_W'(1)));
      end
    end
  end

endmodule
