// ============================================================================
// kd_ram_1r1w.sv
// One-read one-write RAM tiled from ASAP7 register files
// ============================================================================

`include "kd_assert.svh"

module kd_ram_1r1w #(
  parameter int unsigned WIDTH         = 32,
  parameter int unsigned DEPTH         = 64,
  parameter bit          WRITE_ON_FALL = 1'b0
) (
  input  logic                                         clk_i,
  input  logic                                         rst_ni,
  input  logic                                         re_i,
  input  logic [((DEPTH > 1) ? $clog2(DEPTH) : 1)-1:0] raddr_i,
  output logic [                            WIDTH-1:0] rdata_o,
  input  logic                                         we_i,
  input  logic [((DEPTH > 1) ? $clog2(DEPTH) : 1)-1:0] waddr_i,
  input  logic [                            WIDTH-1:0] wdata_i
);

  localparam int unsigned AddrWidth = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int unsigned FlopLimit = 4096;

  // ----------------------------------------------------------------------------
  // Macro catalogue
  // ----------------------------------------------------------------------------

  // Outline in units of 10 nm, from the macro LEF
  typedef struct packed {
    int unsigned depth;
    int unsigned width;
    int unsigned size_x;
    int unsigned size_y;
  } macro_shape_t;

  localparam int unsigned MacroCount = 3;
  localparam int unsigned HaloSpan = 400;

  // verilog_format: off
  localparam macro_shape_t Catalogue[MacroCount] = '{
    '{  128,   64,   836,   3360},  // fakeregfile_128x64
    '{   64,   64,   836,   2800},  // fakeregfile_64x64
    '{   32,   46,   608,   1680}   // fakeregfile_32x46
  };
  // verilog_format: on

  // The cheapest tiling by footprint with placement halo, then by macro count
  function automatic int unsigned choose_macro();
    longint unsigned best_cost = '1;
    int unsigned     best_tiles = '1;
    int unsigned     best = 0;
    for (int unsigned m = 0; m < MacroCount; m++) begin
      int unsigned     rows;
      int unsigned     cols;
      int unsigned     tiles;
      longint unsigned cost;
      rows = (DEPTH + Catalogue[m].depth - 1) / Catalogue[m].depth;
      cols = (WIDTH + Catalogue[m].width - 1) / Catalogue[m].width;
      tiles = rows * cols;
      cost = 64'(tiles) * 64'(Catalogue[m].size_x + HaloSpan) * 64'(Catalogue[m].size_y + HaloSpan);
      if (cost < best_cost || (cost == best_cost && tiles < best_tiles)) begin
        best_cost  = cost;
        best_tiles = tiles;
        best       = m;
      end
    end
    return best;
  endfunction

  localparam int unsigned Choice = choose_macro();
  localparam int unsigned TileDepth = Catalogue[Choice].depth;
  localparam int unsigned TileWidth = Catalogue[Choice].width;
  localparam int unsigned Rows = (DEPTH + TileDepth - 1) / TileDepth;
  localparam int unsigned Cols = (WIDTH + TileWidth - 1) / TileWidth;
  localparam int unsigned TileAddrWidth = $clog2(TileDepth);
  localparam int unsigned RowWidth = (Rows > 1) ? $clog2(Rows) : 1;
  localparam int unsigned PaddedWidth = Cols * TileWidth;

  if (WIDTH * DEPTH <= FlopLimit) begin : g_flops

    // --------------------------------------------------------------------------
    // Small arrays in flops
    // --------------------------------------------------------------------------

    logic [WIDTH-1:0] memory_q[DEPTH];
    logic [WIDTH-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      if (re_i) begin
        rdata_q <= memory_q[raddr_i];
      end
      if (we_i) begin
        memory_q[waddr_i] <= wdata_i;
      end
    end

    assign rdata_o = rdata_q;

  end else begin : g_macros

    // --------------------------------------------------------------------------
    // Address split
    // --------------------------------------------------------------------------

    logic [         Rows-1:0] read_enable;
    logic [         Rows-1:0] write_enable;
    logic [TileAddrWidth-1:0] tile_raddr;
    logic [TileAddrWidth-1:0] tile_waddr;
    logic [     RowWidth-1:0] read_row;
    logic [     RowWidth-1:0] write_row;
    logic [  PaddedWidth-1:0] padded_wdata;
    logic [  PaddedWidth-1:0] row_rdata      [Rows];
    logic [  PaddedWidth-1:0] selected_rdata;
    logic [    TileWidth-1:0] write_mask;
    logic [     RowWidth-1:0] row_q;

    assign tile_raddr = TileAddrWidth'(raddr_i);
    assign tile_waddr = TileAddrWidth'(waddr_i);

    if (Rows > 1) begin : g_rows
      assign read_row  = raddr_i[AddrWidth-1:TileAddrWidth];
      assign write_row = waddr_i[AddrWidth-1:TileAddrWidth];
    end else begin : g_one_row
      assign read_row  = '0;
      assign write_row = '0;
    end

    for (genvar row = 0; row < Rows; row++) begin : g_enable
      assign read_enable[row]  = re_i && (read_row == RowWidth'(row));
      assign write_enable[row] = we_i && (write_row == RowWidth'(row));
    end

    assign padded_wdata = PaddedWidth'(wdata_i);

    // Write clock
    //
    // The register files hold their write enable, address and data 50 ps
    // past the clock edge at both corners, so a write driven from ports or
    // flops of the same edge needs that much hold delay on every bit. An
    // instance whose write inputs settle within half a cycle takes the write
    // on the falling edge instead, which leaves them half a cycle of setup
    // and of hold.
    logic write_clock;

    if (WRITE_ON_FALL) begin : g_write_fall
      assign write_clock = ~clk_i;
    end else begin : g_write_rise
      assign write_clock = clk_i;
    end
    assign write_mask = '1;

    // --------------------------------------------------------------------------
    // Macro array
    // --------------------------------------------------------------------------

    for (genvar row = 0; row < Rows; row++) begin : g_row
      for (genvar col = 0; col < Cols; col++) begin : g_col
        case (Choice)
          0: begin : g_fakeregfile_128x64
            fakeregfile_128x64 u_macro (
              .rclk     (clk_i),
              .ren_in   (read_enable[row]),
              .raddr_in (tile_raddr),
              .rdata_out(row_rdata[row][col*TileWidth+:TileWidth]),
              .wclk     (write_clock),
              .wen_in   (write_enable[row]),
              .waddr_in (tile_waddr),
              .wdata_in (padded_wdata[col*TileWidth+:TileWidth]),
              .wmask_in (write_mask)
            );
          end
          1: begin : g_fakeregfile_64x64
            fakeregfile_64x64 u_macro (
              .rclk     (clk_i),
              .ren_in   (read_enable[row]),
              .raddr_in (tile_raddr),
              .rdata_out(row_rdata[row][col*TileWidth+:TileWidth]),
              .wclk     (write_clock),
              .wen_in   (write_enable[row]),
              .waddr_in (tile_waddr),
              .wdata_in (padded_wdata[col*TileWidth+:TileWidth]),
              .wmask_in (write_mask)
            );
          end
          default:
          begin : g_fakeregfile_32x46
            fakeregfile_32x46 u_macro (
              .rclk     (clk_i),
              .ren_in   (read_enable[row]),
              .raddr_in (tile_raddr),
              .rdata_out(row_rdata[row][col*TileWidth+:TileWidth]),
              .wclk     (write_clock),
              .wen_in   (write_enable[row]),
              .waddr_in (tile_waddr),
              .wdata_in (padded_wdata[col*TileWidth+:TileWidth]),
              .wmask_in (write_mask)
            );
          end
        endcase
      end
    end

    // --------------------------------------------------------------------------
    // Read select
    // --------------------------------------------------------------------------

    // row_q has no reset because rdata_o is undefined until the first read.
    always_ff @(posedge clk_i) begin
      if (re_i) begin
        row_q <= read_row;
      end
    end

    assign selected_rdata = row_rdata[row_q];
    assign rdata_o        = selected_rdata[WIDTH-1:0];

    if (PaddedWidth > WIDTH) begin : g_padding
      logic unused_padding;
      assign unused_padding = ^selected_rdata[PaddedWidth-1:WIDTH];
    end

  end

  // ----------------------------------------------------------------------------
  // Assertions
  // ----------------------------------------------------------------------------

  `KD_ASSERT(ReadInRange_A, re_i |-> 32'(raddr_i) < DEPTH)
  `KD_ASSERT(WriteInRange_A, we_i |-> 32'(waddr_i) < DEPTH)

endmodule
