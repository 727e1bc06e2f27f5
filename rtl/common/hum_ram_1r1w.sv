// Two-port RAM with one read and one write port, read data one cycle after a read.
module hum_ram_1r1w #(
    parameter  int unsigned DEPTH  = 64,
    parameter  int unsigned WIDTH  = 32,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              we,
    input  logic [ADDR_W-1:0] waddr,
    input  logic [ WIDTH-1:0] wdata,
    input  logic              re,
    input  logic [ADDR_W-1:0] raddr,
    output logic [ WIDTH-1:0] rdata
);

`ifdef HUM_RAM_MACROS
  localparam bit USE_MACROS = (DEPTH * WIDTH) > 4096;
`else
  localparam bit USE_MACROS = 1'b0;
`endif

  if (USE_MACROS) begin : g_macro
`ifdef HUM_RAM_MACROS
    hum_ram_1r1w_tiles #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_tiles (
        .clk  (clk),
        .we   (we),
        .waddr(waddr),
        .wdata(wdata),
        .re   (re),
        .raddr(raddr),
        .rdata(rdata)
    );
`endif
  end else begin : g_array
    logic [WIDTH-1:0] mem[DEPTH];

    // Plain always for the array, because the model's initial block also writes it.
    always @(posedge clk) begin
      if (we) mem[waddr] <= wdata;
    end

    // A read and a write of one address in the same cycle return the old data.
    always_ff @(posedge clk) begin
      if (re) rdata <= mem[raddr];
    end

`ifndef SYNTHESIS
    // RANDOM POWER-UP CONTENTS
    localparam int unsigned FILL_WORDS = (WIDTH + 31) / 32;
    initial begin
      logic [WIDTH-1:0] fill;
      for (int unsigned i = 0; i < DEPTH; i++) begin
        for (int unsigned w = 0; w < FILL_WORDS; w++) fill = WIDTH'({fill, $urandom});
        mem[i] = fill;
      end
    end
`endif
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  // The random start state can show an edge at time zero, before any reset was
  // applied to the units that drive these ports, so the checks start after it.
  a_waddr_range :
  assert property (@(posedge clk) disable iff ($realtime == 0) (we === 1'b1) |-> (32'(waddr) < DEPTH))
  else $error("hum_ram_1r1w: write address %0d out of range", waddr);

  a_raddr_range :
  assert property (@(posedge clk) disable iff ($realtime == 0) (re === 1'b1) |-> (32'(raddr) < DEPTH))
  else $error("hum_ram_1r1w: read address %0d out of range", raddr);
`endif

endmodule
