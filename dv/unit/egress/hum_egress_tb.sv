// Output link adapter with a tag in place of the beat data, for its unit test.
module hum_egress_tb
  import hum_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic              beat_valid,
    input logic [      31:0] beat_tag,
    input logic              beat_last,
    input logic [FUNC_W-1:0] beat_func,
    input logic [ LEN_W-1:0] beat_len,
    input logic              hold_next,

    output logic [      31:0] m_tag,
    output logic              m_tlast,
    output logic              m_tvalid,
    input  logic              m_tready,
    output logic [FUNC_W-1:0] m_func,
    output logic [ LEN_W-1:0] m_len
);

  rx_beat_t               beat;
  logic     [ DATA_W-1:0] m_tdata;
  logic     [ KEEP_W-1:0] m_tkeep;
  logic     [CLASS_W-1:0] m_class;
  logic                   m_ecn;

  always_comb begin
    beat             = '0;
    beat.data[31:0]  = beat_tag;
    beat.keep        = '1;
    beat.last        = beat_last;
    beat.side.func   = beat_func;
    beat.side.len    = beat_len;
    beat.side.tclass = CLASS_W'(beat_func);
  end

  assign m_tag = m_tdata[31:0];

  hum_egress #(
      .CFG(HUM_CFG_SMALL)
  ) u_egress (
      .clk       (clk),
      .rst_n     (rst_n),
      .beat_valid(beat_valid),
      .beat      (beat),
      .hold_next (hold_next),
      .m_tdata   (m_tdata),
      .m_tkeep   (m_tkeep),
      .m_tlast   (m_tlast),
      .m_tvalid  (m_tvalid),
      .m_tready  (m_tready),
      .m_func    (m_func),
      .m_class   (m_class),
      .m_len     (m_len),
      .m_ecn     (m_ecn)
  );

endmodule
