// Generic gates onto ASAP7 RVT cells

module \$_NOT_ (
    input  A,
    output Y
);
  INVx2_ASAP7_75t_R cell (
      .A(A),
      .Y(Y)
  );
endmodule

module \$_BUF_ (
    input  A,
    output Y
);
  BUFx2_ASAP7_75t_R cell (
      .A(A),
      .Y(Y)
  );
endmodule

module \$_AND_ (
    input  A,
    input  B,
    output Y
);
  AND2x2_ASAP7_75t_R cell (
      .A(A),
      .B(B),
      .Y(Y)
  );
endmodule

module \$_NAND_ (
    input  A,
    input  B,
    output Y
);
  NAND2x1_ASAP7_75t_R cell (
      .A(A),
      .B(B),
      .Y(Y)
  );
endmodule

module \$_OR_ (
    input  A,
    input  B,
    output Y
);
  OR2x2_ASAP7_75t_R cell (
      .A(A),
      .B(B),
      .Y(Y)
  );
endmodule

module \$_NOR_ (
    input  A,
    input  B,
    output Y
);
  NOR2x1_ASAP7_75t_R cell (
      .A(A),
      .B(B),
      .Y(Y)
  );
endmodule

module \$_XOR_ (
    input  A,
    input  B,
    output Y
);
  XOR2x1_ASAP7_75t_R cell (
      .A(A),
      .B(B),
      .Y(Y)
  );
endmodule

module \$_XNOR_ (
    input  A,
    input  B,
    output Y
);
  XNOR2x1_ASAP7_75t_R cell (
      .A(A),
      .B(B),
      .Y(Y)
  );
endmodule

module \$_ANDNOT_ (
    input  A,
    input  B,
    output Y
);
  wire b_n;
  INVx2_ASAP7_75t_R invert (
      .A(B),
      .Y(b_n)
  );
  AND2x2_ASAP7_75t_R cell (
      .A(A),
      .B(b_n),
      .Y(Y)
  );
endmodule

module \$_ORNOT_ (
    input  A,
    input  B,
    output Y
);
  wire b_n;
  INVx2_ASAP7_75t_R invert (
      .A(B),
      .Y(b_n)
  );
  OR2x2_ASAP7_75t_R cell (
      .A(A),
      .B(b_n),
      .Y(Y)
  );
endmodule

module \$_MUX_ (
    input  A,
    input  B,
    input  S,
    output Y
);
  wire s_n;
  INVx2_ASAP7_75t_R invert (
      .A(S),
      .Y(s_n)
  );
  AO22x1_ASAP7_75t_R cell (
      .A1(S),
      .A2(B),
      .B1(s_n),
      .B2(A),
      .Y(Y)
  );
endmodule
