// Proof flow of the link harnesses: each clock becomes an enable of the solver's step
(* techmap_celltype = "$_DFF_P_" *)
module _90_kt_ring_link_tick (
    C,
    D,
    Q
);
  input C, D;
  output Q;

  \$_FF_ _TECHMAP_REPLACE_ (
      .D(C ? D : Q),
      .Q(Q)
  );
endmodule
