// =============================================================================
// snd_cpl_ring.sv
// Completion ring with rotated per-column writes
// =============================================================================

module snd_cpl_ring
  import snd_pkg::*;
(
    input logic clk,

    // Beat write, lanes in payload order
    input logic                   wr_en,
    input logic [RING_LINE_W-1:0] wr_line,
    input logic [            1:0] wr_rot,
    input logic [ TLP_KEEP_W-1:0] wr_keep,
    input logic [ TLP_DATA_W-1:0] wr_data,

    // Line read, data one cycle later
    input  logic                   rd_en,
    input  logic [RING_LINE_W-1:0] rd_line,
    output logic [ TLP_DATA_W-1:0] rd_data
);

  // Each DW column is its own RAM with its own write address. A beat that
  // starts at lane rot fills columns rot..3 of one line and columns 0..rot-1
  // of the next, so one write per beat never needs a second cycle.
  for (genvar col = 0; col < TLP_KEEP_W; col++) begin : g_col
    localparam logic [1:0] COL = 2'(col);

    logic [            2:0] diff;
    logic [            1:0] lane;
    logic                   wrap;
    logic [RING_LINE_W-1:0] line;

    // Payload lane for this column, borrowing into the next line
    assign diff = {1'b0, COL} - {1'b0, wr_rot};
    assign lane = diff[1:0];
    assign wrap = diff[2];
    assign line = wr_line + RING_LINE_W'(wrap);

    snd_ram_2p #(
        .DEPTH(RING_LINES),
        .WIDTH(32)
    ) u_ram (
        .clk    (clk),
        .wr_en  (wr_en && wr_keep[lane]),
        .wr_addr(line),
        .wr_mask(1'b1),
        .wr_data(wr_data[{lane, 5'd0}+:32]),
        .rd_en  (rd_en),
        .rd_addr(rd_line),
        .rd_data(rd_data[32*col+:32])
    );
  end

endmodule
