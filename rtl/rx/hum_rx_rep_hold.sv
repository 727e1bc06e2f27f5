// Replicated headroom charges: cells of replicated frames held per port and priority.
module hum_rx_rep_hold
  import hum_pkg::*;
#(
    parameter hum_cfg_t CFG = HUM_CFG_LARGE,
    parameter type hr_t = hum_pkg::acct_hr_t
) (
    input logic clk,
    input logic rst_n,

    // FIRST HEADROOM COPY OF A REPLICATED FRAME
    input logic               charge_valid,
    input logic [ PORT_W-1:0] charge_port,
    input logic [CLASS_W-1:0] charge_class,
    input logic [NCELL_W-1:0] charge_cells,

    // FRAME CELLS FREED, FROM THE READ SIDE
    input logic hr_rel_valid,
    input hr_t  hr_rel,

    output logic [CFG.ports-1:0][CFG.classes-1:0]            held,       // to PFC
    output logic [CFG.ports-1:0][CFG.classes-1:0][CNT_W-1:0] held_cells
);

  localparam int unsigned WIDE_W = CNT_W + 1;

  typedef logic [WIDE_W-1:0] wide_t;

  // RETURN INPUT REGISTER
  // Registered as the accounts register it, so a replicated charge and a port
  // headroom charge return in the same cycle after the read side frees them.
  logic free_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  hr_t  ret_q;  // flag used before the register
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_valid <= 1'b0;
    end else begin
      free_valid <= hr_rel_valid && hr_rel.rep;
    end
  end

  always_ff @(posedge clk) begin
    ret_q <= hr_rel;
  end

  // COUNTS PER PAIR
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_cells <= '0;
    end else begin
      for (int unsigned p = 0; p < CFG.ports; p++) begin
        for (int unsigned c = 0; c < CFG.classes; c++) begin
          wide_t inc;
          wide_t dec;
          inc = (charge_valid && (charge_port == PORT_W'(p)) && (charge_class == CLASS_W'(c))) ?
              WIDE_W'(charge_cells) : '0;
          dec = (free_valid && (ret_q.port == PORT_W'(p)) && (ret_q.tclass == CLASS_W'(c))) ?
              WIDE_W'(ret_q.ncells) : '0;
          held_cells[p][c] <= CNT_W'(WIDE_W'(held_cells[p][c]) + inc - dec);
        end
      end
    end
  end

  always_comb begin
    for (int unsigned p = 0; p < CFG.ports; p++) begin
      for (int unsigned c = 0; c < CFG.classes; c++) begin
        held[p][c] = (held_cells[p][c] != '0);
      end
    end
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  // A return never exceeds what its pair holds, counting a charge in the same cycle
  for (genvar gp = 0; gp < CFG.ports; gp++) begin : g_port
    for (genvar gc = 0; gc < CFG.classes; gc++) begin : g_class
      a_return_held :
      assert property (@(posedge clk) disable iff (!rst_n)
          (free_valid && (ret_q.port == PORT_W'(gp)) && (ret_q.tclass == CLASS_W'(gc))) |->
          ((WIDE_W'(held_cells[gp][gc]) + ((charge_valid && (charge_port == PORT_W'(gp)) &&
          (charge_class == CLASS_W'(gc))) ? WIDE_W'(charge_cells) : '0)) >=
          WIDE_W'(ret_q.ncells)));
    end
  end

  a_charge_cells :
  assert property (@(posedge clk) disable iff (!rst_n) charge_valid |-> (charge_cells != '0));
`endif

endmodule
