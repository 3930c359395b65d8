module nzc_carrier_cordic
  import nzc_pkg::*;
(
    input  logic             clk,
    input  logic             rst_n,
    input  logic             in_valid,
    input  nzc_cplx_t        in_sample,
    output logic             out_valid,
    output logic      [15:0] out_angle
);

  localparam int unsigned ITERATIONS = 11;
  localparam int unsigned AXIS_W = 19;
  localparam int unsigned ANGLE_W = 16;

  typedef logic signed [AXIS_W-1:0] axis_t;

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

  logic valid_q[ITERATIONS+1];
  axis_t x_q[ITERATIONS+1];
  axis_t y_q[ITERATIONS+1];
  logic [ANGLE_W-1:0] angle_q[ITERATIONS+1];

  // half-plane fold
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q[0] <= 1'b0;
    end else begin
      valid_q[0] <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      if (in_sample.re < 0) begin
        x_q[0] <= -AXIS_W'(in_sample.re);
        y_q[0] <= -AXIS_W'(in_sample.im);
        angle_q[0] <= 16'd32768;
      end else begin
        x_q[0] <= AXIS_W'(in_sample.re);
        y_q[0] <= AXIS_W'(in_sample.im);
        angle_q[0] <= '0;
      end
    end
  end

  // vectoring iterations, one per stage
  for (genvar i = 0; i < ITERATIONS; i++) begin : g_iter
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        valid_q[i+1] <= 1'b0;
      end else begin
        valid_q[i+1] <= valid_q[i];
      end
    end

    always_ff @(posedge clk) begin
      if (valid_q[i]) begin
        if (!y_q[i][AXIS_W-1]) begin
          x_q[i+1] <= x_q[i] + (y_q[i] >>> i);
          y_q[i+1] <= y_q[i] - (x_q[i] >>> i);
          angle_q[i+1] <= angle_q[i] + atan_step(i);
        end else begin
          x_q[i+1] <= x_q[i] - (y_q[i] >>> i);
          y_q[i+1] <= y_q[i] + (x_q[i] >>> i);
          angle_q[i+1] <= angle_q[i] - atan_step(i);
        end
      end
    end
  end

  assign out_valid = valid_q[ITERATIONS];
  assign out_angle = angle_q[ITERATIONS];

endmodule
