// Transmit ingress: fetched frames into the TX buffer against their reservations.
module hum_tx_ingress
  import hum_pkg::*;
#(
    parameter hum_cfg_t CFG = HUM_CFG_LARGE,
    parameter type fetch_t = hum_pkg::tx_fetch_t,
    parameter type wr_t = hum_pkg::cb_wr_t,
    parameter type chain_t = hum_pkg::cb_chain_t,
    parameter type enq_t = hum_pkg::qm_enq_t,
    parameter type copy_t = hum_pkg::acct_copy_t
) (
    input logic clk,
    input logic rst_n,
    input logic init_done,
    input logic hold,       // end no frame

    // OUTSTANDING FETCHES
    // The handle is for the DMA engine and is not checked here.
    input  logic   ofs_valid,
    output logic   ofs_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    input  fetch_t ofs,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic   ofs_void,   // never sent, so released without data

    // FETCHED DATA
    input  logic [DATA_W-1:0] s_txd_tdata,
    input  logic [KEEP_W-1:0] s_txd_tkeep,
    input  logic              s_txd_tlast,
    input  logic              s_txd_tuser,
    input  logic              s_txd_tvalid,
    output logic              s_txd_tready,

    // CELL BUFFER
    output logic                 wr_valid,
    input  logic                 wr_ready,
    output wr_t                  wr,
    input  logic   [ CELL_W-1:0] wr_ptr,
    output logic                 rcl_in_valid,
    input  logic                 rcl_in_ready,
    output chain_t               rcl_in,
    output logic                 rsv_ret_valid,
    output logic   [NCELL_W-1:0] rsv_ret_cells,

    // QUEUE MANAGER
    output logic enq_valid,
    input  logic enq_ready,
    output enq_t enq,

    // FUNCTIONS IN FLR
    input logic [CFG.functions-1:0] flr,

    // DROPS
    output logic                drop_valid,      // accounts
    output copy_t               drop,
    output logic                tok_drop_valid,  // token unit
    output logic  [ FUNC_W-1:0] tok_drop_func,
    output logic  [  LEN_W-1:0] tok_drop_len,
    output logic                err_valid,
    output logic  [ FUNC_W-1:0] err_func,
    output logic  [CLASS_W-1:0] err_class
);

  localparam int unsigned SKID = 4;
  localparam int unsigned FUNC_IDX_W = $clog2(CFG.functions);
  localparam int unsigned SKID_CNT_W = $clog2(SKID + 1);

  // Frame fields carried with every beat
  typedef struct packed {
    logic [FUNC_W-1:0]  func;
    logic [CLASS_W-1:0] tclass;
    logic [PORT_W-1:0]  port;
    logic [LEN_W-1:0]   len;
    logic [NCELL_W-1:0] ncells;
  } frame_t;

  typedef struct packed {
    logic [DATA_W-1:0] data;
    logic              sop;
    logic              last;
    logic              write;  // within the reservation
    logic              drop;   // frame fails a check, valid on the last beat
    frame_t            frame;
  } beat_t;

  // ===========================================================================
  // INPUT REGISTER
  // ===========================================================================
  logic                    accept;
  logic                    in_frame;  // the next beat is not a first beat
  logic   [SKID_CNT_W-1:0] skid_count;
  logic                    in_valid;
  logic   [    DATA_W-1:0] in_data;
  logic   [    KEEP_W-1:0] in_keep;
  logic                    in_last;
  logic                    in_user;
  logic                    in_sop;
  frame_t                  cur;
  logic   [    KEEP_W-1:0] cur_last_keep;
  logic   [CELL_SHIFT-1:0] tail_bytes;
  logic   [    KEEP_W-1:0] last_keep;

  // A first beat needs the fetch it answers, and ready comes from registers only.
  // A void fetch is released once the frames ahead of it have left the skid FIFO,
  // so its release never meets a frame end.
  logic                    void_take;

  assign s_txd_tready = init_done && ((32'(skid_count) + 32'(in_valid)) < SKID) &&
      (in_frame || (ofs_valid && !ofs_void));
  assign accept = s_txd_tvalid && s_txd_tready;
  assign void_take = init_done && ofs_valid && ofs_void && !in_frame && !in_valid
      && (skid_count == '0);
  assign ofs_ready = (accept && !in_frame) || void_take;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_valid <= 1'b0;
      in_frame <= 1'b0;
    end else begin
      in_valid <= accept;
      if (accept) in_frame <= !s_txd_tlast;
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      in_data <= s_txd_tdata;
      in_keep <= s_txd_tkeep;
      in_last <= s_txd_tlast;
      in_user <= s_txd_tuser;
      in_sop  <= !in_frame;
    end
  end

  // Bytes on the last beat are ((len - 1) mod 128) + 1
  always_comb begin
    tail_bytes = CELL_SHIFT'(ofs.len - 1'b1);
    for (int unsigned b = 0; b < KEEP_W; b++) begin
      last_keep[b] = (b <= 32'(tail_bytes));
    end
  end

  always_ff @(posedge clk) begin
    if (ofs_valid && ofs_ready) begin
      cur.func      <= ofs.func;
      cur.tclass    <= ofs.tclass;
      cur.port      <= ofs.port;
      cur.len       <= ofs.len;
      cur.ncells    <= cells_of_len(ofs.len);
      cur_last_keep <= last_keep;
    end
  end

  // ===========================================================================
  // BEAT CHECKS
  // ===========================================================================
  logic  beat_write;
  logic  beat_drop;
  logic  skid_in_ready;
  beat_t beat_in;

  hum_frame_check u_check (
      .clk       (clk),
      .rst_n     (rst_n),
      .beat_valid(in_valid),
      .sop       (in_sop),
      .last      (in_last),
      .keep      (in_keep),
      .user      (in_user),
      .ncells    (cur.ncells),
      .last_keep (cur_last_keep),
      .write     (beat_write),
      .drop      (beat_drop)
  );

  always_comb begin
    beat_in       = '0;
    beat_in.data  = in_data;
    beat_in.sop   = in_sop;
    beat_in.last  = in_last;
    beat_in.write = beat_write;
    beat_in.drop  = beat_drop;
    beat_in.frame = cur;
  end

  // ===========================================================================
  // SKID FIFO
  // ===========================================================================
  logic  skid_valid;
  logic  skid_pop;
  beat_t head;

  hum_fifo #(
      .DEPTH (SKID),
      .data_t(beat_t)
  ) u_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_ready (skid_in_ready),
      .in_data  (beat_in),
      .out_valid(skid_valid),
      .out_ready(skid_pop),
      .out_data (head),
      .count    (skid_count)
  );

  // ===========================================================================
  // CELL WRITES
  // ===========================================================================
  logic               blocked;
  logic [ CELL_W-1:0] head_cell;
  logic [ CELL_W-1:0] head_now;
  logic [NCELL_W-1:0] written;
  logic [NCELL_W-1:0] written_now;
  logic               frame_end;
  logic               flr_end;
  logic               good_end;
  logic               bad_end;

  // A frame end waits while the previous end still holds its output.
  assign blocked = head.last && (hold || (enq_valid && !enq_ready) || (rcl_in_valid && !rcl_in_ready));
  assign wr_valid = skid_valid && !blocked && head.write;
  assign skid_pop = skid_valid && !blocked && (!head.write || wr_ready);
  assign frame_end = skid_pop && head.last;
  assign flr_end = frame_end && flr[FUNC_IDX_W'(head.frame.func)];
  assign good_end = frame_end && !head.drop && !flr_end;
  assign bad_end = frame_end && (head.drop || flr_end);

  assign wr.data = head.data;
  assign wr.sop = head.sop;

  assign head_now = head.sop ? wr_ptr : head_cell;
  assign written_now = (head.sop ? '0 : written) + NCELL_W'(head.write);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written <= '0;
    end else if (skid_pop) begin
      written <= written_now;
    end
  end

  always_ff @(posedge clk) begin
    if (skid_pop && head.sop) head_cell <= wr_ptr;
  end

  // ===========================================================================
  // FRAME END
  // ===========================================================================
  // Good frames go to their queue. A failed frame, or a frame of a function in
  // FLR, returns its chain and unused cells, and its reservation is released.
  // Only a failed frame counts as an error.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enq_valid      <= 1'b0;
      rcl_in_valid   <= 1'b0;
      drop_valid     <= 1'b0;
      tok_drop_valid <= 1'b0;
      err_valid      <= 1'b0;
    end else begin
      if (good_end) enq_valid <= 1'b1;
      else if (enq_ready) enq_valid <= 1'b0;
      if (bad_end) rcl_in_valid <= 1'b1;
      else if (rcl_in_ready) rcl_in_valid <= 1'b0;
      drop_valid     <= bad_end || void_take;
      tok_drop_valid <= bad_end || void_take;
      err_valid      <= frame_end && head.drop;
    end
  end

  always_ff @(posedge clk) begin
    if (good_end) begin
      enq           <= '0;
      enq.qid       <= queue_of(CFG, head.frame.func, head.frame.tclass);
      enq.pd.head   <= head_now;
      enq.pd.len    <= head.frame.len;
      enq.pd.port   <= head.frame.port;
      enq.pd.pool   <= POOL_MIN;
      enq.pd.copies <= COPY_W'(1);
    end
    if (bad_end) begin
      rcl_in.head   <= head_now;
      rcl_in.ncells <= written_now;
    end
    if (frame_end) begin
      drop.func     <= head.frame.func;
      drop.tclass   <= head.frame.tclass;
      drop.port     <= head.frame.port;
      drop.pool     <= POOL_MIN;
      drop.ncells   <= head.frame.ncells;
      tok_drop_func <= head.frame.func;
      tok_drop_len  <= head.frame.len;
      err_func      <= head.frame.func;
      err_class     <= head.frame.tclass;
    end else if (void_take) begin
      drop.func     <= ofs.func;
      drop.tclass   <= ofs.tclass;
      drop.port     <= ofs.port;
      drop.pool     <= POOL_MIN;
      drop.ncells   <= cells_of_len(ofs.len);
      tok_drop_func <= ofs.func;
      tok_drop_len  <= ofs.len;
    end
  end

  assign rsv_ret_valid = (bad_end && (written_now != head.frame.ncells)) || void_take;
  assign rsv_ret_cells = void_take ? cells_of_len(ofs.len) : (head.frame.ncells - written_now);

`ifndef SYNTHESIS
  // ASSERTIONS
  // A source restarts with a first beat after a reset, so a beat offered during the
  // initialization sweep may be replaced.
  a_stream_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      (s_txd_tvalid && !s_txd_tready && init_done) |=> (s_txd_tvalid && $stable(
      {s_txd_tdata, s_txd_tkeep, s_txd_tlast, s_txd_tuser}
  )));

  a_no_ready_before_init :
  assert property (@(posedge clk) disable iff (!rst_n) !init_done |-> !s_txd_tready);

  a_skid_room :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> skid_in_ready);

  a_wr_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      (wr_valid && !wr_ready) |=> (wr_valid && $stable(
      wr
  )));

  a_enq_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      (enq_valid && !enq_ready) |=> (enq_valid && $stable(
      enq
  )));

  a_rcl_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      (rcl_in_valid && !rcl_in_ready) |=> (rcl_in_valid && $stable(
      rcl_in
  )));

  a_write_in_reservation :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_valid |-> ((head.sop ? '0 : written) < head.frame.ncells));

  a_good_frame_whole :
  assert property (@(posedge clk) disable iff (!rst_n)
      good_end |-> (written_now == head.frame.ncells));

  a_void_alone :
  assert property (@(posedge clk) disable iff (!rst_n) void_take |-> !frame_end && !accept);

  a_chain_not_empty :
  assert property (@(posedge clk) disable iff (!rst_n) bad_end |-> (written_now != '0));
`endif

endmodule
