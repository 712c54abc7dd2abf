// ASAP7 standard cells that the synthesis views of the RAM wrappers instantiate.

module BUFx2_ASAP7_75t_R (
    output logic Y,
    input  logic A
);

  assign Y = A;

endmodule
