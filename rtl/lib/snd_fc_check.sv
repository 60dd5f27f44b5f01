// =============================================================================
// snd_fc_check.sv
// Modulo credit check of one credit type
// =============================================================================

module snd_fc_check #(
    parameter int W = 8
) (
    input  logic         infinite,
    input  logic [W-1:0] limit,
    input  logic [W-1:0] consumed,
    input  logic [W-1:0] needed,
    output logic         ok
);

  logic [W-1:0] margin;

  // (limit - consumed - needed) mod 2^W must not exceed 2^(W-1)
  assign margin = limit - consumed - needed;
  assign ok     = infinite || (margin <= W'(1 << (W - 1)));

endmodule
