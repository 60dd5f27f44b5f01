// =============================================================================
// snd_cpl_ring_stub.sv
// Completion ring without storage, for equivalence runs
// =============================================================================

module snd_cpl_ring
  import snd_pkg::*;
(
    input logic clk,

    input logic                   wr_en,
    input logic [RING_LINE_W-1:0] wr_line,
    input logic [            1:0] wr_rot,
    input logic [ TLP_KEEP_W-1:0] wr_keep,
    input logic [ TLP_DATA_W-1:0] wr_data,

    input  logic                   rd_en,
    input  logic [RING_LINE_W-1:0] rd_line,
    output logic [ TLP_DATA_W-1:0] rd_data
);

  assign rd_data = '0;

endmodule
