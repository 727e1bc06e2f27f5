// Receive ingress: frame checks, skid FIFO and cell writes against the reservation.
module hum_rx_ingress
  import hum_pkg::*;
#(
    parameter hum_cfg_t CFG = HUM_CFG_LARGE,
    parameter type frm_t = hum_pkg::rx_frame_t,
    parameter type eop_t = hum_pkg::rx_eop_t,
    parameter type wr_t = hum_pkg::cb_wr_t,
    parameter type chain_t = hum_pkg::cb_chain_t,
    parameter type ev_t = hum_pkg::rx_event_t
) (
    input logic clk,
    input logic rst_n,

    input logic init_done,

    // STREAM FROM MAC AND STEERING
    input  logic [       DATA_W-1:0] s_rx_tdata,
    input  logic [       KEEP_W-1:0] s_rx_tkeep,
    input  logic                     s_rx_tlast,
    input  logic                     s_rx_tuser,
    input  logic                     s_rx_tvalid,
    output logic                     s_rx_tready,
    input  logic [       PORT_W-1:0] s_rx_port,
    input  logic [CFG.functions-1:0] s_rx_bitmap,
    input  logic [      CLASS_W-1:0] s_rx_class,
    input  logic [        LEN_W-1:0] s_rx_len,

    // ADMISSION
    output logic frm_valid,
    input  logic frm_ready,
    output frm_t frm,
    input  logic dec_valid,
    input  logic dec_keep,
    output logic eop_valid,
    output eop_t eop,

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

    // ERROR EVENTS
    output logic err_valid,
    output ev_t  err
);

  localparam int unsigned SKID = CFG.skid_beats;
  localparam int unsigned SKID_CNT_W = $clog2(SKID + 1);
  localparam int unsigned FRAMES = CFG.skid_beats;  // frames from first beat to last write
  localparam int unsigned FRAMES_W = $clog2(FRAMES + 1);
  localparam int unsigned BEAT_W = NCELL_W + 1;  // beat index, saturating
  localparam logic [BEAT_W-1:0] BEAT_MAX = '1;
  localparam logic [KEEP_W-1:0] KEEP_ALL = '1;

  // Beat in the skid FIFO
  typedef struct packed {
    logic [DATA_W-1:0]  data;
    logic               sop;
    logic               last;
    logic               write;   // within the reservation
    logic               drop;    // frame fails a check, valid on the last beat
    logic               bad;     // descriptor error, the frame never reaches admission
    logic [NCELL_W-1:0] ncells;
  } beat_t;

  // ===========================================================================
  // INPUT REGISTER
  // ===========================================================================
  logic                  accept;
  logic                  in_frame;  // the next beat is not a first beat
  logic [  FRAMES_W-1:0] frames_open;
  logic [SKID_CNT_W-1:0] skid_count;
  logic                  in_valid;
  logic [    DATA_W-1:0] in_data;
  logic [    KEEP_W-1:0] in_keep;
  logic                  in_last;
  logic                  in_user;
  logic                  in_sop;
  logic                  frame_done;

  // Ready comes from registers only. The input register always finds room in the
  // skid FIFO, because it is counted as taken.
  assign s_rx_tready = init_done && ((32'(skid_count) + 32'(in_valid)) < SKID) &&
      (in_frame || (32'(frames_open) < FRAMES));
  assign accept = s_rx_tvalid && s_rx_tready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_valid    <= 1'b0;
      in_frame    <= 1'b0;
      frames_open <= '0;
    end else begin
      in_valid <= accept;
      if (accept) in_frame <= !s_rx_tlast;
      frames_open <= frames_open + FRAMES_W'(accept && !in_frame) - FRAMES_W'(frame_done);
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      in_data <= s_rx_tdata;
      in_keep <= s_rx_tkeep;
      in_last <= s_rx_tlast;
      in_user <= s_rx_tuser;
      in_sop  <= !in_frame;
    end
  end

  // DESCRIPTOR OF THE FRAME IN THE INPUT REGISTER
  logic [CFG.functions-1:0] desc_bitmap;
  logic [       PORT_W-1:0] desc_port;
  logic [      CLASS_W-1:0] desc_class;
  logic [        LEN_W-1:0] desc_len;
  logic [      NCELL_W-1:0] desc_ncells;
  logic [       KEEP_W-1:0] desc_last_keep;  // tkeep expected on the last beat
  logic                     desc_bad;
  logic [       FUNC_W-1:0] desc_func;  // lowest function of the bitmap, for the error count
  logic [       KEEP_W-1:0] last_keep;
  logic [   CELL_SHIFT-1:0] tail_bytes;
  logic [CFG.functions-1:0] low_prefix;
  logic [CFG.functions-1:0] low_bit;
  logic [       FUNC_W-1:0] low_func;

  // Bytes on the last beat are ((len - 1) mod 128) + 1
  always_comb begin
    tail_bytes = CELL_SHIFT'(s_rx_len - 1'b1);
    for (int unsigned b = 0; b < KEEP_W; b++) begin
      last_keep[b] = (b <= 32'(tail_bytes));
    end
    low_prefix = s_rx_bitmap;
    for (int unsigned span = 1; span < CFG.functions; span = span * 2) begin
      low_prefix = low_prefix | (low_prefix << span);
    end
    low_bit  = s_rx_bitmap & ~(low_prefix << 1);
    low_func = '0;
    for (int unsigned f = 0; f < CFG.functions; f++) begin
      if (low_bit[f]) low_func = low_func | FUNC_W'(f);
    end
  end

  always_ff @(posedge clk) begin
    if (accept && !in_frame) begin
      desc_bitmap <= s_rx_bitmap;
      desc_port <= s_rx_port;
      desc_class <= s_rx_class;
      desc_len <= s_rx_len;
      desc_ncells <= cells_of_len(s_rx_len);
      desc_last_keep <= last_keep;
      desc_bad <= (s_rx_len < LEN_W'(MIN_FRAME)) || (s_rx_len > LEN_W'(MAX_FRAME)) ||
          (s_rx_bitmap == '0) || (32'(s_rx_class) >= CFG.classes) ||
          (32'(s_rx_port) >= CFG.ports);
      desc_func <= low_func;
    end
  end

  // ===========================================================================
  // BEAT CHECKS
  // ===========================================================================
  logic  [BEAT_W-1:0] beat_index;  // beats of the frame before this one
  logic  [BEAT_W-1:0] index_now;
  logic               fault_seen;  // earlier beats of the frame failed a check
  logic               keep_fault;
  logic               beat_write;
  logic               beat_drop;
  beat_t              beat_in;
  logic               skid_in_ready;

  assign index_now = in_sop ? '0 : beat_index;
  assign keep_fault = in_last ? (in_keep != desc_last_keep) : (in_keep != KEEP_ALL);
  assign beat_write = (index_now < BEAT_W'(desc_ncells));
  assign beat_drop = (!in_sop && fault_seen) || keep_fault || in_user ||
      ((index_now + 1'b1) != BEAT_W'(desc_ncells));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_index <= '0;
      fault_seen <= 1'b0;
    end else if (in_valid) begin
      beat_index <= (index_now == BEAT_MAX) ? BEAT_MAX : index_now + 1'b1;
      fault_seen <= (!in_sop && fault_seen) || keep_fault;
    end
  end

  always_comb begin
    beat_in        = '0;
    beat_in.data   = in_data;
    beat_in.sop    = in_sop;
    beat_in.last   = in_last;
    beat_in.write  = beat_write && !desc_bad;
    beat_in.drop   = beat_drop;
    beat_in.bad    = desc_bad;
    beat_in.ncells = desc_ncells;
  end

  // Descriptor to admission
  logic frm_push;
  logic frm_in_ready;
  frm_t frm_in;
  logic [FRAMES_W-1:0] frm_count;

  assign frm_push = in_valid && in_sop && !desc_bad;

  always_comb begin
    frm_in = '0;
    frm_in.bitmap[CFG.functions-1:0] = desc_bitmap;
    frm_in.port = desc_port;
    frm_in.tclass = desc_class;
    frm_in.len = desc_len;
    frm_in.ncells = desc_ncells;
    frm_in.bad = 1'b0;
  end

  hum_fifo #(
      .DEPTH (FRAMES),
      .data_t(frm_t)
  ) u_frm_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (frm_push),
      .in_ready (frm_in_ready),
      .in_data  (frm_in),
      .out_valid(frm_valid),
      .out_ready(frm_ready),
      .out_data (frm),
      .count    (frm_count)
  );

  // Error count, one per failed frame at its last beat
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_valid <= 1'b0;
    end else begin
      err_valid <= in_valid && in_last && (desc_bad || beat_drop);
    end
  end

  always_ff @(posedge clk) begin
    err.whole  <= 1'b0;
    err.count  <= COPY_W'(1);
    err.kind   <= EV_ERROR;
    err.func   <= desc_func;
    err.tclass <= desc_class;
    err.port   <= desc_port;
    err.len    <= desc_len;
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

  // Decisions from admission, in frame order
  logic                dec_out_valid;
  logic                dec_out_keep;
  logic                dec_pop;
  logic                dec_in_ready;
  logic [FRAMES_W-1:0] dec_count;

  hum_fifo #(
      .DEPTH(FRAMES),
      .WIDTH(1)
  ) u_dec_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (dec_valid),
      .in_ready (dec_in_ready),
      .in_data  (dec_keep),
      .out_valid(dec_out_valid),
      .out_ready(dec_pop),
      .out_data (dec_out_keep),
      .count    (dec_count)
  );

  // ===========================================================================
  // CELL WRITES
  // ===========================================================================
  logic               keep_frame;  // decision of the frame at the skid head
  logic               keep_now;
  logic               decided;
  logic               blocked;
  logic               write_now;
  logic [ CELL_W-1:0] head_cell;
  logic [ CELL_W-1:0] head_now;
  logic [NCELL_W-1:0] written;
  logic [NCELL_W-1:0] written_now;
  logic               frame_end;

  assign keep_now = head.sop ? (!head.bad && dec_out_keep) : keep_frame;
  assign decided = !head.sop || head.bad || dec_out_valid;
  assign blocked = head.last && head.drop && keep_now && rcl_in_valid;
  assign write_now = keep_now && head.write;
  assign wr_valid = skid_valid && decided && !blocked && write_now;
  assign skid_pop = skid_valid && decided && !blocked && (!write_now || wr_ready);
  assign dec_pop = skid_pop && head.sop && !head.bad;
  assign frame_end = skid_pop && head.last;
  assign frame_done = frame_end;

  assign wr.data = head.data;
  assign wr.sop = head.sop;

  assign head_now = head.sop ? wr_ptr : head_cell;
  assign written_now = (head.sop ? '0 : written) + NCELL_W'(write_now);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      keep_frame <= 1'b0;
      written    <= '0;
    end else if (skid_pop) begin
      keep_frame <= keep_now;
      written    <= written_now;
    end
  end

  always_ff @(posedge clk) begin
    if (skid_pop && head.sop) head_cell <= wr_ptr;
  end

  // END OF FRAME
  assign eop_valid = frame_end && keep_now;
  assign eop.head = head_now;
  assign eop.written = written_now;
  assign eop.drop = head.drop;

  assign rsv_ret_valid = eop_valid && head.drop && (written_now != head.ncells);
  assign rsv_ret_cells = head.ncells - written_now;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rcl_in_valid <= 1'b0;
    end else if (eop_valid && head.drop) begin
      rcl_in_valid <= 1'b1;
    end else if (rcl_in_ready) begin
      rcl_in_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (eop_valid && head.drop) begin
      rcl_in.head   <= head_now;
      rcl_in.ncells <= written_now;
    end
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  a_stream_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      (s_rx_tvalid && !s_rx_tready) |=> (s_rx_tvalid && $stable(
      {s_rx_tdata, s_rx_tkeep, s_rx_tlast, s_rx_tuser}
  )));

  a_no_ready_before_init :
  assert property (@(posedge clk) disable iff (!rst_n) !init_done |-> !s_rx_tready);

  a_skid_room :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> skid_in_ready);

  a_frm_room :
  assert property (@(posedge clk) disable iff (!rst_n) frm_push |-> frm_in_ready);

  a_dec_room :
  assert property (@(posedge clk) disable iff (!rst_n) dec_valid |-> dec_in_ready);

  a_frames_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      (32'(frames_open) <= FRAMES) && (32'(frm_count) <= 32'(frames_open)) &&
      (32'(dec_count) <= 32'(frames_open)));

  a_wr_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      (wr_valid && !wr_ready) |=> (wr_valid && $stable(
      wr
  )));

  a_rcl_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      (rcl_in_valid && !rcl_in_ready) |=> (rcl_in_valid && $stable(
      rcl_in
  )));

  a_write_in_reservation :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_valid |-> ((head.sop ? '0 : written) < head.ncells));

  a_kept_frame_written :
  assert property (@(posedge clk) disable iff (!rst_n)
      eop_valid |-> ((written_now != '0) && (written_now <= head.ncells)));

  a_good_frame_whole :
  assert property (@(posedge clk) disable iff (!rst_n)
      (eop_valid && !head.drop) |-> (written_now == head.ncells));
`endif

endmodule
