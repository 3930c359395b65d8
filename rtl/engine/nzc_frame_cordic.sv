module nzc_frame_cordic #(
    parameter int unsigned InW = 23
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  in_valid,
    input  logic signed [InW-1:0] in_re,
    input  logic signed [InW-1:0] in_im,
    output logic                  out_valid,
    output logic        [   15:0] out_angle
);

  localparam int unsigned Stages = 6;
  localparam int unsigned AxisW = InW + 2;
  localparam int unsigned AngleW = 16;

  typedef logic signed [AxisW-1:0] axis_t;

  typedef struct packed {
    axis_t x;
    axis_t y;
    logic [AngleW-1:0] angle;
  } vec_t;

  function automatic logic [AngleW-1:0] atan_step(input int unsigned i);
    case (i)
      0: atan_step = 16'd8192;
      1: atan_step = 16'd4836;
      2: atan_step = 16'd2555;
      3: atan_step = 16'd1297;
      4: atan_step = 16'd651;
      5: atan_step = 16'd326;
      6: atan_step = 16'd163;
      7: atan_step = 16'd81;
      8: atan_step = 16'd41;
      9: atan_step = 16'd20;
      default: atan_step = 16'd10;
    endcase
  endfunction

  function automatic vec_t rotate(input vec_t v, input int unsigned i);
    vec_t r;
    if (!v.y[AxisW-1]) begin
      r.x = v.x + (v.y >>> i);
      r.y = v.y - (v.x >>> i);
      r.angle = v.angle + atan_step(i);
    end else begin
      r.x = v.x - (v.y >>> i);
      r.y = v.y + (v.x >>> i);
      r.angle = v.angle - atan_step(i);
    end
    return r;
  endfunction

  logic valid_q[Stages];
  vec_t vec_q  [Stages];
  vec_t fold;

  // half-plane fold
  always_comb begin
    if (in_re < 0) begin
      fold.x = -AxisW'(in_re);
      fold.y = -AxisW'(in_im);
      fold.angle = 16'd32768;
    end else begin
      fold.x = AxisW'(in_re);
      fold.y = AxisW'(in_im);
      fold.angle = '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 0; s < Stages; s++) begin
        valid_q[s] <= 1'b0;
      end
    end else begin
      valid_q[0] <= in_valid;
      for (int s = 1; s < Stages; s++) begin
        valid_q[s] <= valid_q[s-1];
      end
    end
  end

  // iteration 0 with the fold, then two iterations a stage
  always_ff @(posedge clk) begin
    if (in_valid) begin
      vec_q[0] <= rotate(fold, 0);
    end
  end

  for (genvar s = 1; s < Stages; s++) begin : g_stage
    always_ff @(posedge clk) begin
      if (valid_q[s-1]) begin
        vec_q[s] <= rotate(rotate(vec_q[s-1], 2 * s - 1), 2 * s);
      end
    end
  end

  assign out_valid = valid_q[Stages-1];
  assign out_angle = vec_q[Stages-1].angle;

endmodule
