module \$_DFF_P_ (
    input  wire D,
    input  wire C,
    output wire Q
);

  DFFHQx4_ASAP7_75t_R _TECHMAP_REPLACE_ (
      .CLK(C),
      .D  (D),
      .Q  (Q)
  );

endmodule
