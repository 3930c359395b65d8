module nzc_ram_1p #(
    parameter int unsigned DEPTH = 256,
    parameter int unsigned WIDTH = 64
) (
    input  logic                     clk,
    input  logic                     ram_req,
    input  logic                     ram_we,
    input  logic [$clog2(DEPTH)-1:0] ram_addr,
    input  logic [        WIDTH-1:0] ram_wdata,
    output logic [        WIDTH-1:0] ram_rdata
);

  localparam int unsigned ADDR_W = $clog2(DEPTH);
  localparam int unsigned FLOP_BITS = 4096;
  localparam int unsigned MAX_TILES = 64;

  // macro table, area in units of 0.01 um2 from the platform LEF
  localparam int unsigned MACROS = 9;
  localparam int unsigned MACRO_DEPTH[MACROS] = '{256, 64, 2048, 256, 256, 128, 256, 256, 512};
  localparam int unsigned MACRO_WIDTH[MACROS] = '{256, 256, 39, 32, 34, 64, 128, 64, 8};
  localparam int unsigned MACRO_AREA[MACROS] = '{
      279300,
      155610,
      338698,
      35112,
      37506,
      36115,
      140448,
      70224,
      17556
  };

  function automatic int unsigned tile_count(input int unsigned tile_depth,
                                             input int unsigned tile_width);
    return ((DEPTH + tile_depth - 1) / tile_depth) * ((WIDTH + tile_width - 1) / tile_width);
  endfunction

  // fewest macros, then least area
  function automatic int unsigned pick_macro();
    int unsigned best;
    int unsigned best_count;
    int unsigned count;
    best = 0;
    best_count = tile_count(MACRO_DEPTH[0], MACRO_WIDTH[0]);
    for (int unsigned macro = 1; macro < MACROS; macro++) begin
      count = tile_count(MACRO_DEPTH[macro], MACRO_WIDTH[macro]);
      if (count < best_count || (count == best_count && MACRO_AREA[macro] < MACRO_AREA[best])) begin
        best = macro;
        best_count = count;
      end
    end
    return best;
  endfunction

  logic read_en;

  assign read_en = ram_req && !ram_we;

  if (DEPTH < 2 || WIDTH < 1) begin : g_check
    $error("nzc_ram_1p: unsupported size %0dx%0d", DEPTH, WIDTH);
  end

  if (DEPTH * WIDTH <= FLOP_BITS) begin : g_flop
    logic write_en;
    logic [WIDTH-1:0] mem[DEPTH];
    logic [WIDTH-1:0] rdata_q;

    assign write_en = ram_req && ram_we;

    always_ff @(posedge clk) begin
      if (write_en) begin
        mem[ram_addr] <= ram_wdata;
      end
    end

    always_ff @(posedge clk) begin
      if (read_en) begin
        rdata_q <= mem[ram_addr];
      end
    end

    assign ram_rdata = rdata_q;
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
      $error("nzc_ram_1p: %0dx%0d needs %0d macros", DEPTH, WIDTH, ROWS * COLS);
    end

    logic [TILE_ADDR_W-1:0] tile_addr;
    logic [ROW_W-1:0] row_sel;
    logic [ROW_W-1:0] row_q;
    logic [PAD_W-1:0] wdata_pad;
    // padding columns beyond WIDTH are never read
    /* verilator lint_off UNUSEDSIGNAL */
    logic [ROWS-1:0][PAD_W-1:0] row_rdata;
    /* verilator lint_on UNUSEDSIGNAL */

    if (ROWS > 1) begin : g_rows
      assign tile_addr = ram_addr[TILE_ADDR_W-1:0];
      assign row_sel   = ROW_W'(ram_addr[ADDR_W-1:TILE_ADDR_W]);
    end else begin : g_one_row
      assign tile_addr = TILE_ADDR_W'(ram_addr);
      assign row_sel   = '0;
    end

    assign wdata_pad = PAD_W'(ram_wdata);

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      logic tile_ce;

      assign tile_ce = ram_req && row_sel == ROW_W'(row);

      for (genvar col = 0; col < COLS; col++) begin : g_col
        case (MACRO)
          0: begin : g_tile
            fakeram7_256x256 u_macro (
                .clk    (clk),
                .ce_in  (tile_ce),
                .we_in  (ram_we),
                .addr_in(tile_addr),
                .wd_in  (wdata_pad[col*TILE_WIDTH+:TILE_WIDTH]),
                .rd_out (row_rdata[row][col*TILE_WIDTH+:TILE_WIDTH])
            );
          end
          1: begin : g_tile
            fakeram7_64x256 u_macro (
                .clk    (clk),
                .ce_in  (tile_ce),
                .we_in  (ram_we),
                .addr_in(tile_addr),
                .wd_in  (wdata_pad[col*TILE_WIDTH+:TILE_WIDTH]),
                .rd_out (row_rdata[row][col*TILE_WIDTH+:TILE_WIDTH])
            );
          end
          2: begin : g_tile
            fakeram7_2048x39 u_macro (
                .clk    (clk),
                .ce_in  (tile_ce),
                .we_in  (ram_we),
                .addr_in(tile_addr),
                .wd_in  (wdata_pad[col*TILE_WIDTH+:TILE_WIDTH]),
                .rd_out (row_rdata[row][col*TILE_WIDTH+:TILE_WIDTH])
            );
          end
          3: begin : g_tile
            fakeram7_256x32 u_macro (
                .clk    (clk),
                .ce_in  (tile_ce),
                .we_in  (ram_we),
                .addr_in(tile_addr),
                .wd_in  (wdata_pad[col*TILE_WIDTH+:TILE_WIDTH]),
                .rd_out (row_rdata[row][col*TILE_WIDTH+:TILE_WIDTH])
            );
          end
          4: begin : g_tile
            fakeram7_256x34 u_macro (
                .clk    (clk),
                .ce_in  (tile_ce),
                .we_in  (ram_we),
                .addr_in(tile_addr),
                .wd_in  (wdata_pad[col*TILE_WIDTH+:TILE_WIDTH]),
                .rd_out (row_rdata[row][col*TILE_WIDTH+:TILE_WIDTH])
            );
          end
          5: begin : g_tile
            fakeram7_128x64 u_macro (
                .clk    (clk),
                .ce_in  (tile_ce),
                .we_in  (ram_we),
                .addr_in(tile_addr),
                .wd_in  (wdata_pad[col*TILE_WIDTH+:TILE_WIDTH]),
                .rd_out (row_rdata[row][col*TILE_WIDTH+:TILE_WIDTH])
            );
          end
          6: begin : g_tile
            fakeram_256x128 u_macro (
                .clk    (clk),
                .ce_in  (tile_ce),
                .we_in  (ram_we),
                .addr_in(tile_addr),
                .wd_in  (wdata_pad[col*TILE_WIDTH+:TILE_WIDTH]),
                .rd_out (row_rdata[row][col*TILE_WIDTH+:TILE_WIDTH])
            );
          end
          7: begin : g_tile
            fakeram_256x64 u_macro (
                .clk    (clk),
                .ce_in  (tile_ce),
                .we_in  (ram_we),
                .addr_in(tile_addr),
                .wd_in  (wdata_pad[col*TILE_WIDTH+:TILE_WIDTH]),
                .rd_out (row_rdata[row][col*TILE_WIDTH+:TILE_WIDTH])
            );
          end
          default:
          begin : g_tile
            fakeram_512x8 u_macro (
                .clk    (clk),
                .ce_in  (tile_ce),
                .we_in  (ram_we),
                .addr_in(tile_addr),
                .wd_in  (wdata_pad[col*TILE_WIDTH+:TILE_WIDTH]),
                .rd_out (row_rdata[row][col*TILE_WIDTH+:TILE_WIDTH])
            );
          end
        endcase
      end
    end

    // row of the last read, so the output holds across writes and idle cycles
    always_ff @(posedge clk) begin
      if (read_en) begin
        row_q <= row_sel;
      end
    end

    assign ram_rdata = row_rdata[row_q][WIDTH-1:0];
  end

endmodule
