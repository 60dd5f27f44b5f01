// =============================================================================
// snd_ram_2p_chk.sv
// Two-port RAM same-address collision check
// =============================================================================

module snd_ram_2p_chk #(
    parameter  int DEPTH  = 64,
    parameter  int WIDTH  = 128,
    localparam int ADDR_W = $clog2(DEPTH),
    localparam int COLS   = WIDTH / 32
) (
    input logic              clk,
    input logic              wr_en,
    input logic [ADDR_W-1:0] wr_addr,
    input logic [  COLS-1:0] wr_mask,
    input logic              rd_en,
    input logic [ADDR_W-1:0] rd_addr
);

  logic collision;

  assign collision = wr_en && rd_en && (wr_addr == rd_addr) && (wr_mask != '0);

  // No read of the address being written
  a_no_collision :
  assert property (@(posedge clk) !collision)
  else $error("snd_ram_2p: read and write of address %0d in one cycle", rd_addr);

endmodule

bind snd_ram_2p snd_ram_2p_chk #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH)
) u_ram_2p_chk (
    .clk    (clk),
    .wr_en  (wr_en),
    .wr_addr(wr_addr),
    .wr_mask(wr_mask),
    .rd_en  (rd_en),
    .rd_addr(rd_addr)
);
