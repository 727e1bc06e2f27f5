// Two-port RAM tiled from the ASAP7 1R1W register file macros.
module hum_ram_1r1w_tiles #(
    parameter  int unsigned DEPTH  = 2048,
    parameter  int unsigned WIDTH  = 64,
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

  // MACRO TABLE
  // Depth, width and footprint in nm from the macro LEFs, with the 2 um halo.
  localparam int unsigned KINDS = 3;
  localparam int unsigned KIND_DEPTH[KINDS] = '{128, 64, 32};
  localparam int unsigned KIND_WIDTH[KINDS] = '{64, 64, 46};
  localparam int unsigned KIND_X_NM[KINDS] = '{8360, 8360, 6080};
  localparam int unsigned KIND_Y_NM[KINDS] = '{33600, 28000, 16800};
  localparam int unsigned HALO_NM = 4000;

  // Smallest total footprint wins, then the fewest macros.
  function automatic int unsigned pick_kind();
    longint unsigned best_area;
    int unsigned     best_count;
    int unsigned     best;
    best_area  = '1;
    best_count = '1;
    best       = 0;
    for (int unsigned k = 0; k < KINDS; k++) begin
      int unsigned     count;
      longint unsigned area;
      count = ((DEPTH + KIND_DEPTH[k] - 1) / KIND_DEPTH[k]) *
          ((WIDTH + KIND_WIDTH[k] - 1) / KIND_WIDTH[k]);
      area = longint'(count) * longint'(KIND_X_NM[k] + HALO_NM) * longint'(KIND_Y_NM[k] + HALO_NM);
      if (area < best_area || (area == best_area && count < best_count)) begin
        best_area  = area;
        best_count = count;
        best       = k;
      end
    end
    return best;
  endfunction

  localparam int unsigned KIND = pick_kind();
  localparam int unsigned MACRO_DEPTH = KIND_DEPTH[KIND];
  localparam int unsigned MACRO_WIDTH = KIND_WIDTH[KIND];
  localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam int unsigned ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int unsigned COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int unsigned WIDE_W = COLS * MACRO_WIDTH;

  logic [MACRO_ADDR_W-1:0]             write_word;
  logic [MACRO_ADDR_W-1:0]             read_word;
  logic [       ROW_W-1:0]             write_row;
  logic [       ROW_W-1:0]             read_row;
  logic [        ROWS-1:0]             write_enable;
  logic [        ROWS-1:0]             read_enable;
  logic [      WIDE_W-1:0]             wide_wdata;
  logic [        ROWS-1:0][WIDE_W-1:0] row_rdata;
  logic                                read_q;
  logic [       ROW_W-1:0]             row_q;
  logic [       WIDTH-1:0]             selected;
  logic [       WIDTH-1:0]             hold_q;

  // ADDRESS SPLIT
  assign write_word = MACRO_ADDR_W'(waddr);
  assign read_word  = MACRO_ADDR_W'(raddr);
  if (ROWS > 1) begin : g_rows
    assign write_row = ROW_W'(waddr >> MACRO_ADDR_W);
    assign read_row  = ROW_W'(raddr >> MACRO_ADDR_W);
  end else begin : g_one_row
    assign write_row = '0;
    assign read_row  = '0;
  end

  always_comb begin
    for (int unsigned r = 0; r < ROWS; r++) begin
      write_enable[r] = we && (write_row == ROW_W'(r));
      read_enable[r]  = re && (read_row == ROW_W'(r));
    end
  end

  assign wide_wdata = WIDE_W'(wdata);

  // MACRO ARRAY
  for (genvar r = 0; r < ROWS; r++) begin : g_row
    for (genvar c = 0; c < COLS; c++) begin : g_col
      case (KIND)
        0: begin : g_128x64
          fakeregfile_128x64 u_macro (
              .rclk     (clk),
              .wclk     (clk),
              .ren_in   (read_enable[r]),
              .raddr_in (read_word),
              .rdata_out(row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH]),
              .wen_in   (write_enable[r]),
              .waddr_in (write_word),
              .wdata_in (wide_wdata[c*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in ({MACRO_WIDTH{1'b1}})
          );
        end
        1: begin : g_64x64
          fakeregfile_64x64 u_macro (
              .rclk     (clk),
              .wclk     (clk),
              .ren_in   (read_enable[r]),
              .raddr_in (read_word),
              .rdata_out(row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH]),
              .wen_in   (write_enable[r]),
              .waddr_in (write_word),
              .wdata_in (wide_wdata[c*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in ({MACRO_WIDTH{1'b1}})
          );
        end
        default:
        begin : g_32x46
          fakeregfile_32x46 u_macro (
              .rclk     (clk),
              .wclk     (clk),
              .ren_in   (read_enable[r]),
              .raddr_in (read_word),
              .rdata_out(row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH]),
              .wen_in   (write_enable[r]),
              .waddr_in (write_word),
              .wdata_in (wide_wdata[c*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in ({MACRO_WIDTH{1'b1}})
          );
        end
      endcase
    end
  end

  // READ DATA
  // A same-address read and write in one clock are assumed to return the old
  // word, as in the behavioural view. The macro LIB does not state it. The macro
  // output is not held, so the last read is kept in a register.
  always_ff @(posedge clk) begin
    read_q <= re;
    if (re) row_q <= read_row;
    if (read_q) hold_q <= selected;
  end

  assign selected = row_rdata[row_q][WIDTH-1:0];
  assign rdata    = read_q ? selected : hold_q;

endmodule
