module budget_pass (
    a,
    b,
    y
);
  input a;
  input b;
  output y;
  wire both;

  AND2x2_ASAP7_75t_R u_and (
      .A(a),
      .B(b),
      .Y(both)
  );
  BUFx2_ASAP7_75t_R u_buf (
      .A(both),
      .Y(y)
  );
endmodule

module budget_sink (
    clk,
    y,
    b,
    q
);
  input clk;
  input y;
  output b;
  output q;
  wire y_n;
  wire b_n;
  wire q_n;

  DFFHQNx1_ASAP7_75t_R u_source (
      .CLK(clk),
      .D(b_n),
      .QN(b_n)
  );
  INVx1_ASAP7_75t_R u_source_out (
      .A(b_n),
      .Y(b)
  );
  INVx1_ASAP7_75t_R u_in (
      .A(y),
      .Y(y_n)
  );
  DFFHQNx1_ASAP7_75t_R u_capture (
      .CLK(clk),
      .D(y_n),
      .QN(q_n)
  );
  INVx1_ASAP7_75t_R u_out (
      .A(q_n),
      .Y(q)
  );
endmodule

module budget_stage (
    clk,
    a,
    q
);
  input clk;
  input a;
  output q;
  wire b;
  wire y;

  budget_pass u_pass (
      .a(a),
      .b(b),
      .y(y)
  );
  budget_sink u_sink (
      .clk(clk),
      .y(y),
      .b(b),
      .q(q)
  );
endmodule
