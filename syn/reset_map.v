// Synchronous resets are kept as one gate in front of the flop. Merged into
// the next-state logic they can leave a flop unknown in a gate-level run
// from X (x & ~x), although the silicon is reset.
module \$_SDFF_PN0_ (C, D, R, Q);
  input C;
  input D;
  input R;
  output Q;
  wire running = R;
  wire gated;
  AND2x2_ASAP7_75t_R reset_gate (.A(D), .B(running), .Y(gated));
  \$_DFF_P_ flop (.C(C), .D(gated), .Q(Q));
endmodule

module \$_SDFF_PN1_ (C, D, R, Q);
  input C;
  input D;
  input R;
  output Q;
  wire setting = ~R;
  wire gated;
  OR2x2_ASAP7_75t_R reset_gate (.A(D), .B(setting), .Y(gated));
  \$_DFF_P_ flop (.C(C), .D(gated), .Q(Q));
endmodule

module \$_SDFF_PP0_ (C, D, R, Q);
  input C;
  input D;
  input R;
  output Q;
  wire running = ~R;
  wire gated;
  AND2x2_ASAP7_75t_R reset_gate (.A(D), .B(running), .Y(gated));
  \$_DFF_P_ flop (.C(C), .D(gated), .Q(Q));
endmodule

module \$_SDFF_PP1_ (C, D, R, Q);
  input C;
  input D;
  input R;
  output Q;
  wire setting = R;
  wire gated;
  OR2x2_ASAP7_75t_R reset_gate (.A(D), .B(setting), .Y(gated));
  \$_DFF_P_ flop (.C(C), .D(gated), .Q(Q));
endmodule

module \$_SDFFE_PN0N_ (C, D, E, R, Q);
  input C;
  input D;
  input E;
  input R;
  output Q;
  wire next = ~E ? D : Q;
  wire running = R;
  wire gated;
  AND2x2_ASAP7_75t_R reset_gate (.A(next), .B(running), .Y(gated));
  \$_DFF_P_ flop (.C(C), .D(gated), .Q(Q));
endmodule

module \$_SDFFE_PN0P_ (C, D, E, R, Q);
  input C;
  input D;
  input E;
  input R;
  output Q;
  wire next = E ? D : Q;
  wire running = R;
  wire gated;
  AND2x2_ASAP7_75t_R reset_gate (.A(next), .B(running), .Y(gated));
  \$_DFF_P_ flop (.C(C), .D(gated), .Q(Q));
endmodule

module \$_SDFFE_PN1N_ (C, D, E, R, Q);
  input C;
  input D;
  input E;
  input R;
  output Q;
  wire next = ~E ? D : Q;
  wire setting = ~R;
  wire gated;
  OR2x2_ASAP7_75t_R reset_gate (.A(next), .B(setting), .Y(gated));
  \$_DFF_P_ flop (.C(C), .D(gated), .Q(Q));
endmodule

module \$_SDFFE_PN1P_ (C, D, E, R, Q);
  input C;
  input D;
  input E;
  input R;
  output Q;
  wire next = E ? D : Q;
  wire setting = ~R;
  wire gated;
  OR2x2_ASAP7_75t_R reset_gate (.A(next), .B(setting), .Y(gated));
  \$_DFF_P_ flop (.C(C), .D(gated), .Q(Q));
endmodule

module \$_SDFFE_PP0N_ (C, D, E, R, Q);
  input C;
  input D;
  input E;
  input R;
  output Q;
  wire next = ~E ? D : Q;
  wire running = ~R;
  wire gated;
  AND2x2_ASAP7_75t_R reset_gate (.A(next), .B(running), .Y(gated));
  \$_DFF_P_ flop (.C(C), .D(gated), .Q(Q));
endmodule

module \$_SDFFE_PP0P_ (C, D, E, R, Q);
  input C;
  input D;
  input E;
  input R;
  output Q;
  wire next = E ? D : Q;
  wire running = ~R;
  wire gated;
  AND2x2_ASAP7_75t_R reset_gate (.A(next), .B(running), .Y(gated));
  \$_DFF_P_ flop (.C(C), .D(gated), .Q(Q));
endmodule

module \$_SDFFE_PP1N_ (C, D, E, R, Q);
  input C;
  input D;
  input E;
  input R;
  output Q;
  wire next = ~E ? D : Q;
  wire setting = R;
  wire gated;
  OR2x2_ASAP7_75t_R reset_gate (.A(next), .B(setting), .Y(gated));
  \$_DFF_P_ flop (.C(C), .D(gated), .Q(Q));
endmodule

module \$_SDFFE_PP1P_ (C, D, E, R, Q);
  input C;
  input D;
  input E;
  input R;
  output Q;
  wire next = E ? D : Q;
  wire setting = R;
  wire gated;
  OR2x2_ASAP7_75t_R reset_gate (.A(next), .B(setting), .Y(gated));
  \$_DFF_P_ flop (.C(C), .D(gated), .Q(Q));
endmodule

module \$_SDFFCE_PN0N_ (C, D, E, R, Q);
  input C;
  input D;
  input E;
  input R;
  output Q;
  wire running = R;
  wire gated;
  AND2x2_ASAP7_75t_R reset_gate (.A(D), .B(running), .Y(gated));
  \$_DFFE_PN_ flop (.C(C), .D(gated), .E(E), .Q(Q));
endmodule

module \$_SDFFCE_PN0P_ (C, D, E, R, Q);
  input C;
  input D;
  input E;
  input R;
  output Q;
  wire running = R;
  wire gated;
  AND2x2_ASAP7_75t_R reset_gate (.A(D), .B(running), .Y(gated));
  \$_DFFE_PP_ flop (.C(C), .D(gated), .E(E), .Q(Q));
endmodule

module \$_SDFFCE_PN1N_ (C, D, E, R, Q);
  input C;
  input D;
  input E;
  input R;
  output Q;
  wire setting = ~R;
  wire gated;
  OR2x2_ASAP7_75t_R reset_gate (.A(D), .B(setting), .Y(gated));
  \$_DFFE_PN_ flop (.C(C), .D(gated), .E(E), .Q(Q));
endmodule

module \$_SDFFCE_PN1P_ (C, D, E, R, Q);
  input C;
  input D;
  input E;
  input R;
  output Q;
  wire setting = ~R;
  wire gated;
  OR2x2_ASAP7_75t_R reset_gate (.A(D), .B(setting), .Y(gated));
  \$_DFFE_PP_ flop (.C(C), .D(gated), .E(E), .Q(Q));
endmodule

module \$_SDFFCE_PP0N_ (C, D, E, R, Q);
  input C;
  input D;
  input E;
  input R;
  output Q;
  wire running = ~R;
  wire gated;
  AND2x2_ASAP7_75t_R reset_gate (.A(D), .B(running), .Y(gated));
  \$_DFFE_PN_ flop (.C(C), .D(gated), .E(E), .Q(Q));
endmodule

module \$_SDFFCE_PP0P_ (C, D, E, R, Q);
  input C;
  input D;
  input E;
  input R;
  output Q;
  wire running = ~R;
  wire gated;
  AND2x2_ASAP7_75t_R reset_gate (.A(D), .B(running), .Y(gated));
  \$_DFFE_PP_ flop (.C(C), .D(gated), .E(E), .Q(Q));
endmodule

module \$_SDFFCE_PP1N_ (C, D, E, R, Q);
  input C;
  input D;
  input E;
  input R;
  output Q;
  wire setting = R;
  wire gated;
  OR2x2_ASAP7_75t_R reset_gate (.A(D), .B(setting), .Y(gated));
  \$_DFFE_PN_ flop (.C(C), .D(gated), .E(E), .Q(Q));
endmodule

module \$_SDFFCE_PP1P_ (C, D, E, R, Q);
  input C;
  input D;
  input E;
  input R;
  output Q;
  wire setting = R;
  wire gated;
  OR2x2_ASAP7_75t_R reset_gate (.A(D), .B(setting), .Y(gated));
  \$_DFFE_PP_ flop (.C(C), .D(gated), .E(E), .Q(Q));
endmodule
