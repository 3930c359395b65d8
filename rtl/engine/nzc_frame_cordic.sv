module nzc_frame_cordic #(
    parameter int unsigned IN_W = 23
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   in_valid,
    input  logic signed [IN_W-1:0] in_re,
    input  logic signed [IN_W-1:0] in_im,
    output logic                   out_valid,
    output logic        [    15:0] out_angle
);

  localparam int unsigned STAGES = 6;
  localparam int unsigned AXIS_W = IN_W + 2;
  localparam int unsigned ANGLE_W = 16;

  typedef logic signed [AXIS_W-1:0] axis_t;

  typedef struct packed {
    axis_t x;
    axis_t y;
    logic [ANGLE_W-1:0] angle;
  } vec_t;

  function automatic logic [ANGLE_W-1:0] atan_step(input int unsigned i);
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
    if (!v.y[AXIS_W-1]) begin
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

  logic valid_q[STAGES];
  vec_t vec_q  [STAGES];
  vec_t fold;

  // half-plane fold
  always_comb begin
    if (in_re < 0) begin
      fold.x = -AXIS_W'(in_re);
      fold.y = -AXIS_W'(in_im);
      fold.angle = 16'd32768;
    end else begin
      fold.x = AXIS_W'(in_re);
      fold.y = AXIS_W'(in_im);
      fold.angle = '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 0; s < STAGES; s++) begin
        valid_q[s] <= 1'b0;
      end
    end else begin
      valid_q[0] <= in_valid;
      for (int s = 1; s < STAGES; s++) begin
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

  for (genvar s = 1; s < STAGES; s++) begin : g_stage
    always_ff @(posedge clk) begin
      if (valid_q[s-1]) begin
        vec_q[s] <= rotate(rotate(vec_q[s-1], 2 * s - 1), 2 * s);
      end
    end
  end

  assign out_valid = valid_q[STAGES-1];
  assign out_angle = vec_q[STAGES-1].angle;

endmodule
