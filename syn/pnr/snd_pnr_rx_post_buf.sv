// =============================================================================
// snd_pnr_rx_post_buf.sv
// Flat-port layout wrapper of the posted payload buffer
// =============================================================================

module snd_pnr_rx_post_buf
  import snd_pkg::*;
#(
    localparam int HALF_W = $clog2(PRX_HALVES),
    localparam int PH_W   = $clog2(PRX_HDRS) + 1,
    localparam int PD_W   = HALF_W + 1
) (
    input logic clk,
    input logic rst_n,

    // Payload write
    input logic                  wr_en,
    input logic [PRX_HALF_W-1:0] wr_half,
    input logic [TLP_KEEP_W-1:0] wr_mask,
    input logic [TLP_DATA_W-1:0] wr_data,

    // Release of a checked TLP
    input  logic                  push,
    input  logic [ TLP_HDR_W-1:0] push_hdr,
    input  logic [      PD_W-1:0] push_halves,
    output logic [PRX_HALF_W-1:0] next_base,

    // Occupancy and freed credits
    output logic [PH_W-1:0] ph_used,
    output logic [PD_W-1:0] pd_used,
    output logic            free,
    output logic [PD_W-1:0] free_halves,

    // Posted requests and their payload
    output logic                  post_valid,
    input  logic                  post_ready,
    output logic [ TLP_HDR_W-1:0] post_hdr,
    output logic [PRX_HALF_W-1:0] post_base,
    input  logic                  post_rd_en,
    input  logic [PRX_HALF_W-1:0] post_rd_half,
    output logic [MEM_DATA_W-1:0] post_rd_data,
    input  logic                  post_free
);

  // ===========================================================================
  // Interfaces
  // ===========================================================================
  snd_post_if post ();

  assign post_valid   = post.valid;
  assign post.ready   = post_ready;
  assign post_hdr     = post.hdr;
  assign post_base    = post.base;
  assign post.rd_en   = post_rd_en;
  assign post.rd_half = post_rd_half;
  assign post_rd_data = post.rd_data;
  assign post.free    = post_free;

  // ===========================================================================
  // Unit
  // ===========================================================================
  snd_rx_post_buf u_post_buf (
      .clk        (clk),
      .rst_n      (rst_n),
      .wr_en      (wr_en),
      .wr_half    (wr_half),
      .wr_mask    (wr_mask),
      .wr_data    (wr_data),
      .push       (push),
      .push_hdr   (push_hdr),
      .push_halves(push_halves),
      .next_base  (next_base),
      .ph_used    (ph_used),
      .pd_used    (pd_used),
      .free       (free),
      .free_halves(free_halves),
      .post       (post)
  );

endmodule
