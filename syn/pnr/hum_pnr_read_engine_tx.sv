// TX read engine for layout, with the ports that the transmit path ties or leaves open removed.
module hum_pnr_read_engine_tx
  import hum_pkg::*;
#(
    parameter hum_cfg_t CFG = HUM_CFG_SMALL,
    localparam hum_cfg_t RE = cfg_tx_view(CFG),
    localparam int unsigned NP = RE.hosts
) (
    input logic clk,
    input logic rst_n,

    // QUEUE MANAGER
    input  logic             deq_valid,
    output logic             deq_ready,
    input  qm_deq_t          deq,
    output logic    [NP-1:0] slot_free,
    output logic             flush_room,

    input logic [CFG.functions-1:0] flr,

    // CELL BUFFER
    output logic         walk_valid,
    input  logic         walk_ready,
    output cb_walk_t     walk,
    input  logic         walk_rsp_valid,
    input  cb_walk_rsp_t walk_rsp,
    output logic         rd_valid,
    input  logic         rd_ready,
    output cb_rd_t       rd,
    input  logic         rd_rsp_valid,
    input  cb_rd_rsp_t   rd_rsp,
    output logic         copy_valid,
    input  logic         copy_ready,
    output cb_copy_t     copy,
    input  logic         copy_rsp_valid,
    input  logic         copy_rsp_last,
    input  logic         copy_rsp_hr,
    output logic         rcl_rd_valid,
    input  logic         rcl_rd_ready,
    output cb_chain_t    rcl_rd,
    output logic         rcl_rd_held,
    input  logic         rcl_held_done,

    // ACCOUNTS AND PORT BUDGET
    output logic                     rel_valid,
    output acct_copy_t               rel,
    output logic                     pcie_refund_valid,
    output logic       [ HOST_W-1:0] pcie_refund_host,
    output logic       [NCELL_W-1:0] pcie_refund_cells,

    // PORT EGRESS
    output logic     [NP-1:0] egress_valid,
    output rx_beat_t          egress_beat,
    input  logic     [NP-1:0] egress_pop,
    input  logic     [NP-1:0] egress_frame_end
);

  // The transmit path ties the admission, link and in-flight ports, and reads
  // neither the headroom nor the link outputs.
  hum_read_engine #(
      .CFG(RE)
  ) u_read_engine (
      .clk               (clk),
      .rst_n             (rst_n),
      .deq_valid         (deq_valid),
      .deq_ready         (deq_ready),
      .deq               (deq),
      .slot_free         (slot_free),
      .flush_room        (flush_room),
      .flr               (flr),
      .link_drop         ('0),
      .inflight_func     ('0),
      /* verilator lint_off PINCONNECTEMPTY */
      .inflight_hit      (),
      .held_valid        (),
      .held_hr           (),
      .held_left         (),
      .held_head         (),
      .hr_entries        (),
      .stall_valid       (),
      .stall             (),
      .rel_stall_out     (),
      /* verilator lint_on PINCONNECTEMPTY */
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
      .adm_end_valid     (1'b0),
      /* verilator lint_off PINCONNECTEMPTY */
      .adm_end_ready     (),
      /* verilator lint_on PINCONNECTEMPTY */
      .adm_end           ('0),
      .adm_end_hr        ('0),
      .rcl_rd_valid      (rcl_rd_valid),
      .rcl_rd_ready      (rcl_rd_ready),
      .rcl_rd            (rcl_rd),
      .rcl_rd_held       (rcl_rd_held),
      .rcl_held_done     (rcl_held_done),
      .rcl_last_held_done(1'b0),
      .rel_valid         (rel_valid),
      .rel               (rel),
      /* verilator lint_off PINCONNECTEMPTY */
      .hr_rel_valid      (),
      .hr_rel            (),
      .reclaim_cells     (),
      /* verilator lint_on PINCONNECTEMPTY */
      .pcie_refund_valid (pcie_refund_valid),
      .pcie_refund_host  (pcie_refund_host),
      .pcie_refund_cells (pcie_refund_cells),
      /* verilator lint_off PINCONNECTEMPTY */
      .link_discard_valid(),
      .link_discard_qid  (),
      .link_discard_len  (),
      /* verilator lint_on PINCONNECTEMPTY */
      .egress_valid      (egress_valid),
      .egress_beat       (egress_beat),
      .egress_pop        (egress_pop),
      .egress_frame_end  (egress_frame_end)
  );

endmodule
