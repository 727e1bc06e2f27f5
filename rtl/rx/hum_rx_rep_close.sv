// Replication entries opened and closed at admission stage 4, with the report of copies not admitted.
module hum_rx_rep_close
  import hum_pkg::*;
  import hum_rx_adm_pkg::*;
#(
    parameter hum_cfg_t CFG = HUM_CFG_LARGE,
    parameter type slot_t = hum_rx_adm_pkg::adm_slot_t,
    parameter type dcsn_t = hum_rx_adm_pkg::adm_dcsn_t,
    parameter type rec_t = hum_pkg::rx_rep_rec_t,
    parameter type end_t = hum_pkg::cb_copy_t,
    parameter type hr_t = hum_pkg::acct_hr_t,
    parameter int unsigned DEPTH = 4,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    // STAGE 4
    // Only the fields of an entry's first and last slots are read.
    /* verilator lint_off UNUSEDSIGNAL */
    input slot_t                     s4,
    input dcsn_t                     d4,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic  [CFG.functions-1:0] bitmap_4,
    input logic  [CFG.functions-1:0] flr,

    // ENTRY ACCOUNTS OF THE REPLICATION QUEUE
    output logic                     alloc_valid,
    output logic [CFG.functions-1:0] alloc_bitmap,
    output rec_t                     alloc_rec,
    output logic                     close_valid,
    output rec_t                     close_rec,

    // REFUSED COPIES, TO THE READ ENGINE
    output logic               end_push,
    output logic               end_valid,
    input  logic               end_ready,
    output end_t               end_copy,
    output hr_t                end_hr,
    output logic [COUNT_W-1:0] end_count
);

  // ENTRIES
  assign alloc_valid = s4.valid && (s4.op == OP_ACCEPT) && d4.rsv;
  assign close_valid = s4.valid && s4.rep && s4.last;

  // Functions in FLR lose their copies at acceptance, so that no frame accepted
  // after the sweep can reach the function's next tenant.
  assign alloc_bitmap = bitmap_4 & ~flr;

  assign close_rec = '{
          port: s4.port,
          tclass: s4.tclass,
          len: s4.len,
          ncells: s4.ncells,
          copies: s4.copies
      };

  assign alloc_rec = '{
          port: s4.port,
          tclass: s4.tclass,
          len: s4.len,
          ncells: s4.ncells,
          copies: s4.copies
      };

  // REFUSED COPIES
  // Copies that were refused or swept end in one report when the entry completes.
  typedef struct packed {
    end_t copy;
    hr_t  hr;
  } end_rec_t;

  logic     [COPY_W-1:0] refused_copies;
  logic                  end_in_ready;
  end_rec_t              end_in;
  end_rec_t              end_out;

  assign refused_copies = s4.copies - d4.frame_copies;
  assign end_push = close_valid && !s4.dead && (refused_copies != '0);

  always_comb begin
    end_in             = '0;
    end_in.copy.head   = s4.chain;
    end_in.copy.ncells = s4.ncells;
    end_in.copy.copies = s4.copies;
    end_in.copy.count  = refused_copies;
    end_in.copy.hr     = d4.frame_hr;
    end_in.hr.port     = s4.port;
    end_in.hr.tclass   = s4.tclass;
    end_in.hr.ncells   = s4.ncells;
    end_in.hr.rep      = 1'b1;
  end

  hum_fifo #(
      .DEPTH (DEPTH),
      .data_t(end_rec_t)
  ) u_end_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (end_push),
      .in_ready (end_in_ready),
      .in_data  (end_in),
      .out_valid(end_valid),
      .out_ready(end_ready),
      .out_data (end_out),
      .count    (end_count)
  );

  assign end_copy = end_out.copy;
  assign end_hr   = end_out.hr;

`ifndef SYNTHESIS
  // ASSERTIONS
  a_end_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      (end_valid && !end_ready) |=> (end_valid && $stable(
      end_copy
  )));

  a_end_room :
  assert property (@(posedge clk) disable iff (!rst_n) end_push |-> end_in_ready);

  a_refused_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      close_valid |-> (d4.frame_copies <= s4.copies));
`endif

endmodule
