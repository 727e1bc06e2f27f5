// Output link adapter: a beat FIFO in front of one host or port AXI4-Stream.
module hum_egress
  import hum_pkg::*;
#(
    parameter hum_cfg_t CFG = HUM_CFG_LARGE,
    parameter type beat_t = hum_pkg::rx_beat_t
) (
    input logic clk,
    input logic rst_n,

    // BEATS FROM THE READ ENGINE
    // The read engine counts the beats that leave from the link handshake itself.
    input logic  beat_valid,  // pushed against the read engine's credit
    input beat_t beat,
    input logic  hold_next,   // offer no new last beat from the next cycle

    // HOST LINK
    output logic [ DATA_W-1:0] m_tdata,
    output logic [ KEEP_W-1:0] m_tkeep,
    output logic               m_tlast,
    output logic               m_tvalid,
    input  logic               m_tready,
    output logic [ FUNC_W-1:0] m_func,
    output logic [CLASS_W-1:0] m_class,
    output logic [  LEN_W-1:0] m_len,
    output logic               m_ecn
);

  // Must equal the credit in the read engine contexts. It covers the read round
  // trip of CB_RD_LAT + 2 cycles with room to spare.
  localparam int unsigned EGRESS_BEATS = CB_RD_LAT + 5;
  localparam int unsigned COUNT_W = $clog2(EGRESS_BEATS + 1);

  logic                fifo_ready;
  logic                out_valid;
  beat_t               out_beat;
  logic  [COUNT_W-1:0] count;
  logic                shown;  // beat offered and not yet taken
  logic                hold;
  logic                held;
  logic                offer;
  logic                take;

  // A hold keeps back a last beat that is not yet offered, so the link ends no
  // frame until the hold falls. A beat already offered stays offered. The hold
  // comes a cycle early and is registered here, so that the link outputs come
  // from flops only.
  assign held  = hold && out_beat.last && !shown;
  assign offer = out_valid && !held;
  assign take  = offer && m_tready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shown <= 1'b0;
      hold  <= 1'b0;
    end else begin
      shown <= offer && !m_tready;
      hold  <= hold_next;
    end
  end

  // BEAT FIFO
  hum_fifo #(
      .DEPTH (EGRESS_BEATS),
      .data_t(beat_t)
  ) u_beats (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (beat_valid),
      .in_ready (fifo_ready),
      .in_data  (beat),
      .out_valid(out_valid),
      .out_ready(m_tready && !held),
      .out_data (out_beat),
      .count    (count)
  );

  // HOST LINK
  // Every beat of a frame carries the same sideband, so it holds through the frame.
  // Control and sideband are forced to zero while idle, because the FIFO slots are
  // not reset and the outputs must be known after reset.
  assign m_tvalid = offer;
  assign m_tdata  = out_beat.data;
  assign m_tkeep  = offer ? out_beat.keep : '0;
  assign m_tlast  = offer && out_beat.last;
  assign m_func   = offer ? out_beat.side.func : '0;
  assign m_class  = offer ? out_beat.side.tclass : '0;
  assign m_len    = offer ? out_beat.side.len : '0;
  assign m_ecn    = offer && out_beat.side.ecn;

`ifndef SYNTHESIS
  // ASSERTIONS
  logic               mid_frame;
  logic [ FUNC_W-1:0] frame_func;
  logic [CLASS_W-1:0] frame_class;
  logic [  LEN_W-1:0] frame_len;
  logic [NCELL_W-1:0] frame_beats;  // beats of the current frame already sent

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mid_frame   <= 1'b0;
      frame_beats <= '0;
    end else if (take) begin
      mid_frame   <= !m_tlast;
      frame_beats <= m_tlast ? '0 : frame_beats + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      frame_func  <= m_func;
      frame_class <= m_class;
      frame_len   <= m_len;
    end
  end

  a_fifo_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) beat_valid |-> fifo_ready);

  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) count <= COUNT_W'(EGRESS_BEATS));

  a_stream_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      (m_tvalid && !m_tready) |=> (m_tvalid && $stable(
      m_tdata
  ) && $stable(
      m_tkeep
  ) && $stable(
      m_tlast
  ) && $stable(
      m_func
  ) && $stable(
      m_len
  )));

  a_side_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      (m_tvalid && mid_frame) |->
      (m_func == frame_func) && (m_class == frame_class) && (m_len == frame_len));

  // Each frame leaves as exactly its own cells, in order.
  a_frame_beats :
  assert property (@(posedge clk) disable iff (!rst_n)
      take |-> (m_tlast == (frame_beats == cells_of_len(
      m_len
  ) - 1'b1)));

  // Under a hold only a last beat already offered stays on the link.
  a_hold_no_new_last :
  assert property (@(posedge clk) disable iff (!rst_n) (hold && m_tvalid && m_tlast) |-> $past(
      m_tvalid && m_tlast && !m_tready
  ));

  a_keep_full :
  assert property (@(posedge clk) disable iff (!rst_n) (m_tvalid && !m_tlast) |-> (m_tkeep == '1));

  a_config :
  assert property (@(posedge clk) disable iff (!rst_n) CFG.hosts <= MAX_HOSTS);
`endif

endmodule
