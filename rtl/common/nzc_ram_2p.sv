module nzc_ram_2p #(
    parameter int unsigned DEPTH = 128,
    parameter int unsigned WIDTH = 64
) (
    input  logic                     clk,
    input  logic                     wr_req,
    input  logic [$clog2(DEPTH)-1:0] wr_addr,
    input  logic [        WIDTH-1:0] wr_data,
    input  logic                     rd_req,
    input  logic [$clog2(DEPTH)-1:0] rd_addr,
    output logic [        WIDTH-1:0] rd_data
);

  localparam int unsigned AddrW = $clog2(DEPTH);
  localparam int unsigned FlopBits = 4096;
  localparam int unsigned MaxTiles = 64;

  // macro table, area in units of 0.01 um2 from the platform LEF
  localparam int unsigned Macros = 3;
  localparam int unsigned MacroDepth[Macros] = '{128, 64, 32};
  localparam int unsigned MacroWidth[Macros] = '{64, 64, 46};
  localparam int unsigned MacroArea[Macros] = '{28090, 23408, 10214};

  function automatic int unsigned tile_count(input int unsigned tile_depth,
                                             input int unsigned tile_width);
    return ((DEPTH + tile_depth - 1) / tile_depth) * ((WIDTH + tile_width - 1) / tile_width);
  endfunction

  // least total area, then fewest macros
  function automatic int unsigned pick_macro();
    int unsigned best;
    int unsigned best_count;
    int unsigned count;
    best = 0;
    best_count = tile_count(MacroDepth[0], MacroWidth[0]);
    for (int unsigned macro = 1; macro < Macros; macro++) begin
      count = tile_count(MacroDepth[macro], MacroWidth[macro]);
      if (count * MacroArea[macro] < best_count * MacroArea[best] ||
          (count * MacroArea[macro] == best_count * MacroArea[best] && count < best_count)) begin
        best = macro;
        best_count = count;
      end
    end
    return best;
  endfunction

  if (DEPTH < 2 || WIDTH < 1) begin : g_check
    $error("nzc_ram_2p: unsupported size %0dx%0d", DEPTH, WIDTH);
  end

  if (DEPTH * WIDTH <= FlopBits) begin : g_flop
    logic [WIDTH-1:0] mem[DEPTH];
    logic [WIDTH-1:0] rdata_q;

    always_ff @(posedge clk) begin
      if (wr_req) begin
        mem[wr_addr] <= wr_data;
      end
    end

    always_ff @(posedge clk) begin
      if (rd_req) begin
        rdata_q <= mem[rd_addr];
      end
    end

    assign rd_data = rdata_q;
  end else begin : g_macro
    localparam int unsigned Macro = pick_macro();
    localparam int unsigned TileDepth = MacroDepth[Macro];
    localparam int unsigned TileWidth = MacroWidth[Macro];
    localparam int unsigned TileAddrW = $clog2(TileDepth);
    localparam int unsigned Rows = (DEPTH + TileDepth - 1) / TileDepth;
    localparam int unsigned Cols = (WIDTH + TileWidth - 1) / TileWidth;
    localparam int unsigned RowW = Rows > 1 ? $clog2(Rows) : 1;
    localparam int unsigned PadW = Cols * TileWidth;

    if (Rows * Cols > MaxTiles) begin : g_check
      $error("nzc_ram_2p: %0dx%0d needs %0d macros", DEPTH, WIDTH, Rows * Cols);
    end

    logic [TileAddrW-1:0] tile_waddr;
    logic [TileAddrW-1:0] tile_raddr;
    logic [RowW-1:0] wr_row;
    logic [RowW-1:0] rd_row;
    logic [RowW-1:0] rd_row_q;
    logic [PadW-1:0] wdata_pad;
    // padding columns beyond WIDTH are never read
    /* verilator lint_off UNUSEDSIGNAL */
    logic [Rows-1:0][PadW-1:0] row_rdata;
    /* verilator lint_on UNUSEDSIGNAL */

    if (Rows > 1) begin : g_rows
      assign tile_waddr = wr_addr[TileAddrW-1:0];
      assign tile_raddr = rd_addr[TileAddrW-1:0];
      assign wr_row = RowW'(wr_addr[AddrW-1:TileAddrW]);
      assign rd_row = RowW'(rd_addr[AddrW-1:TileAddrW]);
    end else begin : g_one_row
      assign tile_waddr = TileAddrW'(wr_addr);
      assign tile_raddr = TileAddrW'(rd_addr);
      assign wr_row = '0;
      assign rd_row = '0;
    end

    assign wdata_pad = PadW'(wr_data);

    for (genvar row = 0; row < Rows; row++) begin : g_row
      logic tile_wen;
      logic tile_ren;

      assign tile_wen = wr_req && wr_row == RowW'(row);
      assign tile_ren = rd_req && rd_row == RowW'(row);

      for (genvar col = 0; col < Cols; col++) begin : g_col
        case (Macro)
          0: begin : g_tile
            fakeregfile_128x64 u_macro (
                .wclk     (clk),
                .wen_in   (tile_wen),
                .waddr_in (tile_waddr),
                .wdata_in (wdata_pad[col*TileWidth+:TileWidth]),
                .wmask_in ({TileWidth{1'b1}}),
                .rclk     (clk),
                .ren_in   (tile_ren),
                .raddr_in (tile_raddr),
                .rdata_out(row_rdata[row][col*TileWidth+:TileWidth])
            );
          end
          1: begin : g_tile
            fakeregfile_64x64 u_macro (
                .wclk     (clk),
                .wen_in   (tile_wen),
                .waddr_in (tile_waddr),
                .wdata_in (wdata_pad[col*TileWidth+:TileWidth]),
                .wmask_in ({TileWidth{1'b1}}),
                .rclk     (clk),
                .ren_in   (tile_ren),
                .raddr_in (tile_raddr),
                .rdata_out(row_rdata[row][col*TileWidth+:TileWidth])
            );
          end
          default:
          begin : g_tile
            fakeregfile_32x46 u_macro (
                .wclk     (clk),
                .wen_in   (tile_wen),
                .waddr_in (tile_waddr),
                .wdata_in (wdata_pad[col*TileWidth+:TileWidth]),
                .wmask_in ({TileWidth{1'b1}}),
                .rclk     (clk),
                .ren_in   (tile_ren),
                .raddr_in (tile_raddr),
                .rdata_out(row_rdata[row][col*TileWidth+:TileWidth])
            );
          end
        endcase
      end
    end

    // row of the last read, so the output holds until the next read
    always_ff @(posedge clk) begin
      if (rd_req) begin
        rd_row_q <= rd_row;
      end
    end

    assign rd_data = row_rdata[rd_row_q][WIDTH-1:0];
  end

endmodule
