// =============================================================================
// snd_pnr_ds_pq.sv
// Flat-port layout wrapper of the posted queue
// =============================================================================

module snd_pnr_ds_pq
  import snd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic active,
    input logic flush,

    // Posted requests
    input  logic                  p_req_valid,
    output logic                  p_req_ready,
    input  logic                  p_req_sop,
    input  logic                  p_req_eop,
    input  logic [ TLP_HDR_W-1:0] p_req_hdr,
    input  logic [TLP_DATA_W-1:0] p_req_data,
    input  logic [TLP_KEEP_W-1:0] p_req_keep,

    // Head descriptor
    output logic                 head_valid,
    output logic [TLP_HDR_W-1:0] head_hdr,
    input  logic                 take,

    // Line stream
    output logic                  line_valid,
    output logic                  line_eop,
    output logic [TLP_KEEP_W-1:0] line_keep,
    output logic [TLP_DATA_W-1:0] line_data,
    input  logic                  line_pop,

    // Events and status
    output logic commit,
    output logic discard,
    output logic waiting,
    output logic empty
);

  // ===========================================================================
  // Interfaces
  // ===========================================================================
  snd_tlp_if p_req ();

  assign p_req.valid = p_req_valid;
  assign p_req_ready = p_req.ready;
  assign p_req.sop   = p_req_sop;
  assign p_req.eop   = p_req_eop;
  assign p_req.hdr   = p_req_hdr;
  assign p_req.data  = p_req_data;
  assign p_req.keep  = p_req_keep;

  // ===========================================================================
  // Unit
  // ===========================================================================
  snd_ds_pq u_pq (
      .clk       (clk),
      .rst_n     (rst_n),
      .active    (active),
      .flush     (flush),
      .p_req     (p_req),
      .head_valid(head_valid),
      .head_hdr  (head_hdr),
      .take      (take),
      .line_valid(line_valid),
      .line_eop  (line_eop),
      .line_keep (line_keep),
      .line_data (line_data),
      .line_pop  (line_pop),
      .commit    (commit),
      .discard   (discard),
      .waiting   (waiting),
      .empty     (empty)
  );

endmodule
