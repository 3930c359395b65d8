module nzc_fifo #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 4
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       push_valid,
    output logic                       push_ready,
    input  logic [          WIDTH-1:0] push_data,
    output logic                       pop_valid,
    input  logic                       pop_ready,
    output logic [          WIDTH-1:0] pop_data,
    output logic [$clog2(DEPTH+1)-1:0] fifo_count
);

  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);
  localparam int unsigned PTR_W = DEPTH > 1 ? $clog2(DEPTH) : 1;
  localparam int unsigned FLOP_BITS = 4096;
  localparam logic [COUNT_W-1:0] FULL = COUNT_W'(DEPTH);

  logic push_fire;
  logic pop_fire;
  logic [COUNT_W-1:0] count_q;
  logic [COUNT_W-1:0] count_next;
  logic push_ready_q;

  assign push_fire = push_valid && push_ready;
  assign pop_fire  = pop_valid && pop_ready;

  if (DEPTH < 1 || WIDTH < 1) begin : g_check
    $error("nzc_fifo: unsupported size %0dx%0d", DEPTH, WIDTH);
  end

  // occupancy and registered ready, low in reset
  always_comb begin
    count_next = count_q;
    if (push_fire && !pop_fire) begin
      count_next = count_q + 1'b1;
    end else if (pop_fire && !push_fire) begin
      count_next = count_q - 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
      push_ready_q <= 1'b0;
    end else begin
      count_q <= count_next;
      push_ready_q <= count_next != FULL;
    end
  end

  assign push_ready = push_ready_q;
  assign fifo_count = count_q;

  if (DEPTH * WIDTH <= FLOP_BITS) begin : g_flop
    logic [WIDTH-1:0] mem[DEPTH];
    logic [PTR_W-1:0] wr_ptr_q;
    logic [PTR_W-1:0] rd_ptr_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        wr_ptr_q <= '0;
      end else if (push_fire) begin
        wr_ptr_q <= wr_ptr_q == PTR_W'(DEPTH - 1) ? '0 : wr_ptr_q + 1'b1;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        rd_ptr_q <= '0;
      end else if (pop_fire) begin
        rd_ptr_q <= rd_ptr_q == PTR_W'(DEPTH - 1) ? '0 : rd_ptr_q + 1'b1;
      end
    end

    always_ff @(posedge clk) begin
      if (push_fire) begin
        mem[wr_ptr_q] <= push_data;
      end
    end

    assign pop_valid = count_q != '0;
    assign pop_data  = mem[rd_ptr_q];
  end else begin : g_ram
    // a word goes to the ram unless the ram is empty and nothing is in flight,
    // then it goes straight to the prefetch buffer
    localparam int unsigned PREFETCH = 3;
    localparam int unsigned PF_PTR_W = 2;
    localparam logic [PF_PTR_W-1:0] PF_LAST = PF_PTR_W'(PREFETCH - 1);

    logic [PTR_W-1:0] ram_wr_ptr_q;
    logic [PTR_W-1:0] ram_rd_ptr_q;
    logic [COUNT_W-1:0] ram_count_q;
    logic ram_wr;
    logic ram_rd;
    logic [WIDTH-1:0] ram_rd_data;
    logic inflight_q;
    logic bypass;

    logic [WIDTH-1:0] pf_mem[PREFETCH];
    logic [PF_PTR_W-1:0] pf_wr_ptr_q;
    logic [PF_PTR_W-1:0] pf_rd_ptr_q;
    logic [PF_PTR_W-1:0] pf_count_q;
    logic pf_wr;
    logic [WIDTH-1:0] pf_wr_data;

    assign bypass = push_fire && ram_count_q == '0 && !inflight_q &&
        pf_count_q != PF_PTR_W'(PREFETCH);
    assign ram_wr = push_fire && !bypass;
    assign ram_rd = ram_count_q != '0 &&
        {1'b0, pf_count_q} + {{PF_PTR_W{1'b0}}, inflight_q} < (PF_PTR_W + 1)'(PREFETCH);

    nzc_ram_2p #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_ram (
        .clk    (clk),
        .wr_req (ram_wr),
        .wr_addr(ram_wr_ptr_q),
        .wr_data(push_data),
        .rd_req (ram_rd),
        .rd_addr(ram_rd_ptr_q),
        .rd_data(ram_rd_data)
    );

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ram_wr_ptr_q <= '0;
      end else if (ram_wr) begin
        ram_wr_ptr_q <= ram_wr_ptr_q == PTR_W'(DEPTH - 1) ? '0 : ram_wr_ptr_q + 1'b1;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ram_rd_ptr_q <= '0;
      end else if (ram_rd) begin
        ram_rd_ptr_q <= ram_rd_ptr_q == PTR_W'(DEPTH - 1) ? '0 : ram_rd_ptr_q + 1'b1;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ram_count_q <= '0;
      end else if (ram_wr != ram_rd) begin
        ram_count_q <= ram_wr ? ram_count_q + 1'b1 : ram_count_q - 1'b1;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        inflight_q <= 1'b0;
      end else begin
        inflight_q <= ram_rd;
      end
    end

    // prefetch buffer
    assign pf_wr = inflight_q || bypass;
    assign pf_wr_data = inflight_q ? ram_rd_data : push_data;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        pf_wr_ptr_q <= '0;
      end else if (pf_wr) begin
        pf_wr_ptr_q <= pf_wr_ptr_q == PF_LAST ? '0 : pf_wr_ptr_q + 1'b1;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        pf_rd_ptr_q <= '0;
      end else if (pop_fire) begin
        pf_rd_ptr_q <= pf_rd_ptr_q == PF_LAST ? '0 : pf_rd_ptr_q + 1'b1;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        pf_count_q <= '0;
      end else if (pf_wr != pop_fire) begin
        pf_count_q <= pf_wr ? pf_count_q + 1'b1 : pf_count_q - 1'b1;
      end
    end

    always_ff @(posedge clk) begin
      if (pf_wr) begin
        pf_mem[pf_wr_ptr_q] <= pf_wr_data;
      end
    end

    assign pop_valid = pf_count_q != '0;
    assign pop_data  = pf_mem[pf_rd_ptr_q];
  end

endmodule
