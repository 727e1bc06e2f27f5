// Read engine and host egress adapters with flat ports for the unit testbench.
module hum_re_tb
  import hum_pkg::*;
#(
    parameter  bit       SMALL = 1'b0,
    localparam hum_cfg_t CFG   = SMALL ? HUM_CFG_SMALL : HUM_CFG_LARGE,
    localparam int       HOSTS = CFG.hosts
) (
    input logic clk,
    input logic rst_n,

    // QUEUE MANAGER
    input  logic                                  deq_valid,
    output logic                                  deq_ready,
    input  logic [       HOST_W-1:0]              deq_out,
    input  logic [      QUEUE_W-1:0]              deq_qid,
    input  logic [       CELL_W-1:0]              deq_head,
    input  logic [        LEN_W-1:0]              deq_len,
    input  logic [       PORT_W-1:0]              deq_port,
    input  logic [              1:0]              deq_pool,
    input  logic                                  deq_hr_frame,
    input  logic                                  deq_lossless,
    input  logic                                  deq_ecn,
    input  logic [       COPY_W-1:0]              deq_copies,
    input  logic                                  deq_discard,
    output logic [        HOSTS-1:0]              slot_free,
    output logic                                  flush_room,
    input  logic [CFG.functions-1:0]              flr,
    input  logic [        HOSTS-1:0]              link_drop,
    input  logic [       FUNC_W-1:0]              inflight_func,
    output logic [        HOSTS-1:0]              inflight_hit,
    output logic [        HOSTS-1:0]              held_valid,
    output logic [        HOSTS-1:0]              held_port,
    output logic [        HOSTS-1:0][CLASS_W-1:0] held_tclass,
    output logic [        HOSTS-1:0][NCELL_W-1:0] held_ncells,
    output logic [        HOSTS-1:0]              held_rep,
    output logic [        HOSTS-1:0][NCELL_W-1:0] held_left,
    output logic [        HOSTS-1:0][ CELL_W-1:0] held_head,
    output logic [        HOSTS-1:0]              link_discard_valid,
    output logic [        HOSTS-1:0][QUEUE_W-1:0] link_discard_qid,
    output logic [        HOSTS-1:0][  LEN_W-1:0] link_discard_len,

    // CELL BUFFER
    output logic               walk_valid,
    input  logic               walk_ready,
    output logic [ CELL_W-1:0] walk_ptr,
    output logic [ HOST_W-1:0] walk_tag,
    input  logic               walk_rsp_valid,
    input  logic [ CELL_W-1:0] walk_rsp_next,
    input  logic [ HOST_W-1:0] walk_rsp_tag,
    output logic               rd_valid,
    input  logic               rd_ready,
    output logic [ CELL_W-1:0] rd_ptr,
    output logic [ HOST_W-1:0] rd_tag,
    output logic               rd_last,
    output logic               rd_free,
    input  logic               rd_rsp_valid,
    input  logic [ DATA_W-1:0] rd_rsp_data,
    input  logic [ HOST_W-1:0] rd_rsp_tag,
    output logic               copy_valid,
    input  logic               copy_ready,
    output logic [ CELL_W-1:0] copy_head,
    output logic [NCELL_W-1:0] copy_ncells,
    output logic [ COPY_W-1:0] copy_copies,
    output logic [ COPY_W-1:0] copy_count,
    output logic               copy_hr,
    output logic               copy_held,
    input  logic               copy_rsp_valid,
    input  logic               copy_rsp_last,
    input  logic               copy_rsp_hr,
    input  logic               adm_end_valid,
    output logic               adm_end_ready,
    input  logic [ CELL_W-1:0] adm_end_head,
    input  logic [NCELL_W-1:0] adm_end_ncells,
    input  logic [ COPY_W-1:0] adm_end_copies,
    input  logic [ COPY_W-1:0] adm_end_count,
    input  logic               adm_end_hr,
    input  logic [ PORT_W-1:0] adm_end_port,
    input  logic [CLASS_W-1:0] adm_end_tclass,
    output logic               rcl_valid,
    input  logic               rcl_ready,
    output logic [ CELL_W-1:0] rcl_head,
    output logic [NCELL_W-1:0] rcl_ncells,
    output logic               rcl_held,
    input  logic               rcl_held_done,
    input  logic               rcl_last_held_done,
    output logic [  CNT_W-1:0] reclaim_cells,

    // ACCOUNTS
    output logic               rel_valid,
    output logic [ FUNC_W-1:0] rel_func,
    output logic [CLASS_W-1:0] rel_tclass,
    output logic [ PORT_W-1:0] rel_port,
    output logic [        1:0] rel_pool,
    output logic [NCELL_W-1:0] rel_ncells,
    output logic               rel_stall_out,
    output logic               stall_valid,
    output logic [ PORT_W-1:0] stall_port,
    output logic [CLASS_W-1:0] stall_tclass,
    output logic [NCELL_W-1:0] stall_ncells,
    output logic               hr_valid,
    output logic [ PORT_W-1:0] hr_port,
    output logic [CLASS_W-1:0] hr_tclass,
    output logic [NCELL_W-1:0] hr_ncells,

    // PCIE REFUNDS
    output logic               refund_valid,
    output logic [ HOST_W-1:0] refund_host,
    output logic [NCELL_W-1:0] refund_cells,

    // HOST LINKS
    output logic [HOSTS-1:0][ DATA_W-1:0] m_tdata,
    output logic [HOSTS-1:0][ KEEP_W-1:0] m_tkeep,
    output logic [HOSTS-1:0]              m_tlast,
    output logic [HOSTS-1:0]              m_tvalid,
    input  logic [HOSTS-1:0]              m_tready,
    output logic [HOSTS-1:0][ FUNC_W-1:0] m_func,
    output logic [HOSTS-1:0][CLASS_W-1:0] m_class,
    output logic [HOSTS-1:0][  LEN_W-1:0] m_len,
    output logic [HOSTS-1:0]              m_ecn
);

  qm_deq_t                  deq;
  cb_walk_t                 walk;
  cb_walk_rsp_t             walk_rsp;
  cb_rd_t                   rd;
  cb_rd_rsp_t               rd_rsp;
  cb_copy_t                 copy;
  cb_copy_t                 adm_end;
  acct_hr_t                 adm_end_rec;
  cb_chain_t                rcl;
  acct_copy_t               rel;
  acct_hr_t                 hr;
  acct_hr_t                 stall;
  acct_hr_t     [HOSTS-1:0] held_hr;
  rx_beat_t                 beat;
  logic         [HOSTS-1:0] beat_valid;
  logic         [HOSTS-1:0] beat_pop;
  logic         [HOSTS-1:0] frame_end;

  // RECORDS
  always_comb begin
    deq.out = deq_out;
    deq.qid = deq_qid;
    deq.pd.head = deq_head;
    deq.pd.len = deq_len;
    deq.pd.port = deq_port;
    deq.pd.pool = pool_e'(deq_pool);
    deq.pd.hr_frame = deq_hr_frame;
    deq.pd.lossless = deq_lossless;
    deq.pd.ecn = deq_ecn;
    deq.pd.copies = deq_copies;
    deq.discard = deq_discard;
    walk_rsp.next = walk_rsp_next;
    walk_rsp.tag = walk_rsp_tag;
    rd_rsp.data = rd_rsp_data;
    rd_rsp.tag = rd_rsp_tag;
    rd_rsp.last = 1'b0;
    adm_end = '{
        head: adm_end_head,
        ncells: adm_end_ncells,
        copies: adm_end_copies,
        count: adm_end_count,
        hr: adm_end_hr,
        held: 1'b0
    };
    adm_end_rec = '{
        port: adm_end_port,
        tclass: adm_end_tclass,
        ncells: adm_end_ncells,
        rep: 1'b0
    };
  end

  assign walk_ptr     = walk.ptr;
  assign walk_tag     = walk.tag;
  assign rd_ptr       = rd.ptr;
  assign rd_tag       = rd.tag;
  assign rd_last      = rd.last;
  assign rd_free      = rd.free;
  assign copy_head    = copy.head;
  assign copy_ncells  = copy.ncells;
  assign copy_copies  = copy.copies;
  assign copy_count   = copy.count;
  assign copy_hr      = copy.hr;
  assign copy_held    = copy.held;
  assign rcl_head     = rcl.head;
  assign rcl_ncells   = rcl.ncells;
  assign rel_func     = rel.func;
  assign rel_tclass   = rel.tclass;
  assign rel_port     = rel.port;
  assign rel_pool     = rel.pool;
  assign rel_ncells   = rel.ncells;
  assign hr_port      = hr.port;
  assign hr_tclass    = hr.tclass;
  assign hr_ncells    = hr.ncells;
  assign stall_port   = stall.port;
  assign stall_tclass = stall.tclass;
  assign stall_ncells = stall.ncells;

  for (genvar h = 0; h < HOSTS; h++) begin : g_held
    assign held_port[h]   = held_hr[h].port;
    assign held_tclass[h] = held_hr[h].tclass;
    assign held_ncells[h] = held_hr[h].ncells;
    assign held_rep[h]    = held_hr[h].rep;
  end

  // READ ENGINE
  hum_read_engine #(
      .CFG(CFG)
  ) u_read_engine (
      .clk               (clk),
      .rst_n             (rst_n),
      .deq_valid         (deq_valid),
      .deq_ready         (deq_ready),
      .deq               (deq),
      .slot_free         (slot_free),
      .flush_room        (flush_room),
      .flr               (flr),
      .link_drop         (link_drop),
      .inflight_func     (inflight_func),
      .inflight_hit      (inflight_hit),
      .held_valid        (held_valid),
      .held_hr           (held_hr),
      .held_left         (held_left),
      .held_head         (held_head),
      .hr_entries        (),
      .stall_valid       (stall_valid),
      .stall             (stall),
      .walk_valid        (walk_valid),
      .walk_ready        (walk_ready),
      .walk              (walk),
      .walk_rsp_valid    (walk_rsp_valid),
      .walk_rsp          (walk_rsp),
      .rd_valid          (rd_valid),
      .rd_ready          (rd_ready),
      .rd                (rd),
      .rd_rsp_valid      (rd_rsp_valid),
      .rd_rsp            (rd_rsp),
      .copy_valid        (copy_valid),
      .copy_ready        (copy_ready),
      .copy              (copy),
      .copy_rsp_valid    (copy_rsp_valid),
      .copy_rsp_last     (copy_rsp_last),
      .copy_rsp_hr       (copy_rsp_hr),
      .adm_end_valid     (adm_end_valid),
      .adm_end_ready     (adm_end_ready),
      .adm_end           (adm_end),
      .adm_end_hr        (adm_end_rec),
      .rcl_rd_valid      (rcl_valid),
      .rcl_rd_ready      (rcl_ready),
      .rcl_rd            (rcl),
      .rcl_rd_held       (rcl_held),
      .rcl_held_done     (rcl_held_done),
      .rcl_last_held_done(rcl_last_held_done),
      .rel_valid         (rel_valid),
      .rel               (rel),
      .rel_stall_out     (rel_stall_out),
      .hr_rel_valid      (hr_valid),
      .hr_rel            (hr),
      .reclaim_cells     (reclaim_cells),
      .pcie_refund_valid (refund_valid),
      .pcie_refund_host  (refund_host),
      .pcie_refund_cells (refund_cells),
      .link_discard_valid(link_discard_valid),
      .link_discard_qid  (link_discard_qid),
      .link_discard_len  (link_discard_len),
      .egress_valid      (beat_valid),
      .egress_beat       (beat),
      .egress_pop        (beat_pop),
      .egress_frame_end  (frame_end)
  );

  // HOST EGRESS
  for (genvar h = 0; h < HOSTS; h++) begin : g_host
    assign beat_pop[h]  = m_tvalid[h] && m_tready[h];
    assign frame_end[h] = beat_pop[h] && m_tlast[h];

    hum_egress #(
        .CFG(CFG)
    ) u_egress (
        .clk       (clk),
        .rst_n     (rst_n),
        .beat_valid(beat_valid[h]),
        .beat      (beat),
        .hold_next (1'b0),
        .m_tdata   (m_tdata[h]),
        .m_tkeep   (m_tkeep[h]),
        .m_tlast   (m_tlast[h]),
        .m_tvalid  (m_tvalid[h]),
        .m_tready  (m_tready[h]),
        .m_func    (m_func[h]),
        .m_class   (m_class[h]),
        .m_len     (m_len[h]),
        .m_ecn     (m_ecn[h])
    );
  end

endmodule
