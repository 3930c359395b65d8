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

  localparam int unsigned ADDR_W = $clog2(DEPTH);
  localparam int unsigned FLOP_BITS = 4096;
  localparam int unsigned MAX_TILES = 64;

  // macro table, area in units of 0.01 um2 from the platform LEF
  localparam int unsigned MACROS = 3;
  localparam int unsigned MACRO_DEPTH[MACROS] = '{128, 64, 32};
  localparam int unsigned MACRO_WIDTH[MACROS] = '{64, 64, 46};
  localparam int unsigned MACRO_AREA[MACROS] = '{28090, 23408, 10214};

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
    best_count = tile_count(MACRO_DEPTH[0], MACRO_WIDTH[0]);
    for (int unsigned macro = 1; macro < MACROS; macro++) begin
      count = tile_count(MACRO_DEPTH[macro], MACRO_WIDTH[macro]);
      if (count * MACRO_AREA[macro] < best_count * MACRO_AREA[best] ||
          (count * MACRO_AREA[macro] == best_count * MACRO_AREA[best] && count < best_count)) begin
        best = macro;
        best_count = count;
      end
    end
    return best;
  endfunction

  if (DEPTH < 2 || WIDTH < 1) begin : g_check
    $error("nzc_ram_2p: unsupported size %0dx%0d", DEPTH, WIDTH);
  end

  if (DEPTH * WIDTH <= FLOP_BITS) begin : g_flop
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
    localparam int unsigned MACRO = pick_macro();
    localparam int unsigned TILE_DEPTH = MACRO_DEPTH[MACRO];
    localparam int unsigned TILE_WIDTH = MACRO_WIDTH[MACRO];
    localparam int unsigned TILE_ADDR_W = $clog2(TILE_DEPTH);
    localparam int unsigned ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
    localparam int unsigned COLS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
    localparam int unsigned ROW_W = ROWS > 1 ? $clog2(ROWS) : 1;
    localparam int unsigned PAD_W = COLS * TILE_WIDTH;

    if (ROWS * COLS > MAX_TILES) begin : g_check
      $error("nzc_ram_2p: %0dx%0d needs %0d macros", DEPTH, WIDTH, ROWS * COLS);
    end

    logic [TILE_ADDR_W-1:0] tile_waddr;
    logic [TILE_ADDR_W-1:0] tile_raddr;
    logic [ROW_W-1:0] wr_row;
    logic [ROW_W-1:0] rd_row;
    logic [ROW_W-1:0] rd_row_q;
    logic [PAD_W-1:0] wdata_pad;
    // padding columns beyond WIDTH are never read
    /* verilator lint_off UNUSEDSIGNAL */
    logic [ROWS-1:0][PAD_W-1:0] row_rdata;
    /* verilator lint_on UNUSEDSIGNAL */

    if (ROWS > 1) begin : g_rows
      assign tile_waddr = wr_addr[TILE_ADDR_W-1:0];
      assign tile_raddr = rd_addr[TILE_ADDR_W-1:0];
      assign wr_row = ROW_W'(wr_addr[ADDR_W-1:TILE_ADDR_W]);
      assign rd_row = ROW_W'(rd_addr[ADDR_W-1:TILE_ADDR_W]);
    end else begin : g_one_row
      assign tile_waddr = TILE_ADDR_W'(wr_addr);
      assign tile_raddr = TILE_ADDR_W'(rd_addr);
      assign wr_row = '0;
      assign rd_row = '0;
    end

    assign wdata_pad = PAD_W'(wr_data);

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      logic tile_wen;
      logic tile_ren;

      assign tile_wen = wr_req && wr_row == ROW_W'(row);
      assign tile_ren = rd_req && rd_row == ROW_W'(row);

      for (genvar col = 0; col < COLS; col++) begin : g_col
        case (MACRO)
          0: begin : g_tile
            fakeregfile_128x64 u_macro (
                .wclk     (clk),
                .wen_in   (tile_wen),
                .waddr_in (tile_waddr),
                .wdata_in (wdata_pad[col*TILE_WIDTH+:TILE_WIDTH]),
                .wmask_in ({TILE_WIDTH{1'b1}}),
                .rclk     (clk),
                .ren_in   (tile_ren),
                .raddr_in (tile_raddr),
                .rdata_out(row_rdata[row][col*TILE_WIDTH+:TILE_WIDTH])
            );
          end
          1: begin : g_tile
            fakeregfile_64x64 u_macro (
                .wclk     (clk),
                .wen_in   (tile_wen),
                .waddr_in (tile_waddr),
                .wdata_in (wdata_pad[col*TILE_WIDTH+:TILE_WIDTH]),
                .wmask_in ({TILE_WIDTH{1'b1}}),
                .rclk     (clk),
                .ren_in   (tile_ren),
                .raddr_in (tile_raddr),
                .rdata_out(row_rdata[row][col*TILE_WIDTH+:TILE_WIDTH])
            );
          end
          default:
          begin : g_tile
            fakeregfile_32x46 u_macro (
                .wclk     (clk),
                .wen_in   (tile_wen),
                .waddr_in (tile_waddr),
                .wdata_in (wdata_pad[col*TILE_WIDTH+:TILE_WIDTH]),
                .wmask_in ({TILE_WIDTH{1'b1}}),
                .rclk     (clk),
                .ren_in   (tile_ren),
                .raddr_in (tile_raddr),
                .rdata_out(row_rdata[row][col*TILE_WIDTH+:TILE_WIDTH])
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
