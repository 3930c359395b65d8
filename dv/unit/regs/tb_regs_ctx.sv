module tb_regs_ctx
  import nzc_pkg::*;
#(
  parameter int unsigned CARRIERS = 16
) (
  input  logic                            clk,
  input  logic                            rst_n,
  input  logic                            regs_ctx_req_valid,
  input  nzc_ctx_reg_req_t                regs_ctx_req,
  output logic                            ctx_regs_req_ready,
  output logic                            ctx_regs_rsp_valid,
  output nzc_ctx_reg_rsp_t                ctx_regs_rsp,
  input  logic             [CARRIERS-1:0] regs_ctx_flip,
  output logic             [CARRIERS-1:0] ctx_regs_flip_done
);

  logic [63:0] shadow[CARRIERS][NZC_CTX_BANKS][16];
  bit hold[CARRIERS];
  int max_delay = 6;
  int flip_delay = 20;
  int requests;
  bit next_err;
  bit busy;
  int countdown;
  nzc_ctx_reg_rsp_t pending_rsp;
  int flip_count[CARRIERS];
  int flips_seen[CARRIERS];

  initial begin
    for (int c = 0; c < CARRIERS; c++) begin
      for (int b = 0; b < NZC_CTX_BANKS; b++) begin
        for (int w = 0; w < 16; w++) begin
          shadow[c][b][w] = '0;
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_regs_req_ready <= 1'b0;
      ctx_regs_rsp_valid <= 1'b0;
      ctx_regs_rsp <= '0;
      busy = 1'b0;
    end else begin
      ctx_regs_rsp_valid <= 1'b0;
      if (regs_ctx_req_valid && ctx_regs_req_ready) begin
        logic [63:0] word;
        requests++;
        word = shadow[regs_ctx_req.carrier][regs_ctx_req.bank][regs_ctx_req.word[3:0]];
        pending_rsp.rdata = regs_ctx_req.half ? word[63:32] : word[31:0];
        pending_rsp.err = next_err;
        next_err = 1'b0;
        if (regs_ctx_req.write) begin
          for (int i = 0; i < 4; i++) begin
            if (regs_ctx_req.strb[i]) begin
              word[regs_ctx_req.half*32+i*8+:8] = regs_ctx_req.wdata[i*8+:8];
            end
          end
          shadow[regs_ctx_req.carrier][regs_ctx_req.bank][regs_ctx_req.word[3:0]] = word;
        end
        busy = 1'b1;
        countdown = $urandom_range(max_delay);
        ctx_regs_req_ready <= 1'b0;
      end else if (busy) begin
        if (countdown == 0) begin
          ctx_regs_rsp_valid <= 1'b1;
          ctx_regs_rsp <= pending_rsp;
          busy = 1'b0;
        end else begin
          countdown--;
        end
      end else begin
        ctx_regs_req_ready <= $urandom_range(max_delay) == 0;
      end
    end
  end

  // flips complete after a delay unless the test holds them, as for a carrier with a job
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_regs_flip_done <= '0;
      for (int c = 0; c < CARRIERS; c++) begin
        flip_count[c] = 0;
      end
    end else begin
      ctx_regs_flip_done <= '0;
      for (int c = 0; c < CARRIERS; c++) begin
        if (!regs_ctx_flip[c] || ctx_regs_flip_done[c]) begin
          flip_count[c] = 0;
        end else if (!hold[c]) begin
          flip_count[c]++;
          if (flip_count[c] == flip_delay) begin
            ctx_regs_flip_done[c] <= 1'b1;
            flips_seen[c]++;
          end
        end
      end
    end
  end

endmodule
