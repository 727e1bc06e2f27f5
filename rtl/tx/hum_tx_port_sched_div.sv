// Shift-subtract divider for the function and class charges of one port.
module hum_tx_port_sched_div
  import hum_pkg::*;
#(
    parameter hum_cfg_t CFG = HUM_CFG_LARGE,
    localparam int unsigned ENTRIES = CFG.functions + CFG.classes,
    localparam int unsigned ENTRY_W = $clog2(ENTRIES),
    localparam int unsigned QUO_W = $clog2(QUANTUM_BYTES) + CFG.tag_frac + 1
) (
    input logic clk,
    input logic rst_n,

    // Functions first, then classes
    input  logic                             start,
    input  logic [ENTRIES-1:0][WEIGHT_W-1:0] weight,
    output logic                             busy,

    output logic                upd_valid,
    output logic [ ENTRY_W-1:0] upd_entry,
    output logic [   QUO_W-1:0] upd_quo,
    output logic [WEIGHT_W-1:0] upd_rem,
    output logic [WEIGHT_W-1:0] upd_weight  // divisor, zero taken as one
);

  // The dividend 2048 * 2^F is a single one bit, at the top of the quotient.
  localparam int unsigned STEP_W = $clog2(QUO_W);
  localparam logic [STEP_W-1:0] LAST_STEP = STEP_W'(QUO_W - 1);
  localparam logic [ENTRY_W-1:0] LAST_ENTRY = ENTRY_W'(ENTRIES - 1);

  typedef enum logic [1:0] {
    DIV_IDLE,
    DIV_LOAD,
    DIV_STEP
  } div_state_e;

  div_state_e                state;
  logic       [ ENTRY_W-1:0] entry;
  logic       [  STEP_W-1:0] step;
  logic       [WEIGHT_W-1:0] divisor;
  logic       [  WEIGHT_W:0] partial;
  logic       [   QUO_W-2:0] quotient;  // bits taken so far
  logic       [  WEIGHT_W:0] shifted;
  logic                      fits;
  logic                      last_step;

  // ONE QUOTIENT BIT PER CYCLE
  assign shifted   = {partial[WEIGHT_W-1:0], (step == '0)};
  assign fits      = (shifted >= {1'b0, divisor});
  assign last_step = (state == DIV_STEP) && (step == LAST_STEP);
  assign busy      = (state != DIV_IDLE);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state    <= DIV_IDLE;
      entry    <= '0;
      step     <= '0;
      divisor  <= WEIGHT_W'(1);
      partial  <= '0;
      quotient <= '0;
    end else begin
      case (state)
        DIV_IDLE: begin
          if (start) begin
            entry <= '0;
            state <= DIV_LOAD;
          end
        end

        DIV_LOAD: begin
          divisor  <= (weight[entry] == '0) ? WEIGHT_W'(1) : weight[entry];
          partial  <= '0;
          quotient <= '0;
          step     <= '0;
          state    <= DIV_STEP;
        end

        DIV_STEP: begin
          partial  <= fits ? shifted - {1'b0, divisor} : shifted;
          quotient <= {quotient[QUO_W-3:0], fits};
          step     <= step + 1'b1;
          if (step == LAST_STEP) begin
            if (entry == LAST_ENTRY) begin
              state <= DIV_IDLE;
            end else begin
              entry <= entry + 1'b1;
              state <= DIV_LOAD;
            end
          end
        end

        default: state <= DIV_IDLE;
      endcase
    end
  end

  // RESULT
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) upd_valid <= 1'b0;
    else upd_valid <= last_step;
  end

  always_ff @(posedge clk) begin
    if (last_step) begin
      upd_entry  <= entry;
      upd_quo    <= {quotient, fits};
      upd_rem    <= fits ? WEIGHT_W'(shifted - {1'b0, divisor}) : WEIGHT_W'(shifted);
      upd_weight <= divisor;
    end
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  a_entry_range :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(entry) < ENTRIES);

  a_partial_below_divisor :
  assert property (@(posedge clk) disable iff (!rst_n)
      (state == DIV_STEP) |-> (partial < {1'b0, divisor}));

  a_no_restart :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> (state == DIV_IDLE));

  a_result_exact :
  assert property (@(posedge clk) disable iff (!rst_n)
      upd_valid |-> (((QUO_W + WEIGHT_W)'(upd_quo) * upd_weight + (QUO_W + WEIGHT_W)'(upd_rem))
                     == (QUO_W + WEIGHT_W)'(QUANTUM_BYTES) << CFG.tag_frac)
                    && (upd_rem < upd_weight));
`endif

endmodule
