// =============================================================================
// snd_gate_sram_watch.sv
// Write and read of one RAM line together
// =============================================================================

`timescale 1ns / 10ps

module snd_gate_sram_watch #(
    parameter int ADDR_W = 16,
    parameter int COLS   = 8
) (
    input  logic              wr_en,
    input  logic [  COLS-1:0] wr_mask,
    input  logic [ADDR_W-1:0] wr_addr,
    input  logic              rd_en,
    input  logic [ADDR_W-1:0] rd_addr,
    output logic [  COLS-1:0] collide
);

  assign collide = (wr_en && rd_en && (wr_addr == rd_addr)) ? wr_mask : '0;

endmodule
