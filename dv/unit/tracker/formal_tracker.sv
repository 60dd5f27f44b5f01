// =============================================================================
// formal_tracker.sv
// Proof harness starting the tracker from reset
// =============================================================================

module formal_tracker
  import snd_pkg::*;
(
  input logic                   clk,
  input logic                   rst_n,
  input logic [15:0]            req_id,
  input logic                   rcb_128,
  input logic                   crs_vis,
  input logic [CTO_W-1:0]       cto_us,
  input logic                   tick,
  input logic                   link_up,
  input logic                   flush,
  input logic                   alloc_valid,
  input logic                   alloc_cfg,
  input logic                   alloc_write,
  input logic                   alloc_vid,
  input logic [RT_IDX_W-1:0]    alloc_entry,
  input logic [RING_LINE_W-1:0] alloc_line,
  input logic [MRD_BYTES_W-1:0] alloc_bytes,
  input logic [6:0]             alloc_lower,
  input logic                   ring_rd_en,
  input logic [RING_LINE_W-1:0] ring_rd_line,
  input logic                   rxc_valid,
  input logic                   rxc_sop,
  input logic                   rxc_eop,
  input logic [TLP_HDR_W-1:0]   rxc_hdr,
  input logic [TLP_DATA_W-1:0]  rxc_data,
  input logic [TLP_KEEP_W-1:0]  rxc_keep,
  input logic                   rxc_bad,
  input logic                   rxc_poison,
  input logic [SEQ_W-1:0]       rxc_stamp,
  input logic                   rxc_no_wait,
  input logic                   rxc_busy,
  input logic                   txnp_valid,
  input logic [TAG_W-1:0]       txnp_tag,
  input logic [SEQ_W-1:0]       retired
);

  // Reset in the first cycle, inputs free afterwards
  logic started;

  initial started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
  end

  tb_tracker u_tb (
    .clk           (clk),
    .rst_n         (rst_n),
    .req_id        (req_id),
    .rcb_128       (rcb_128),
    .crs_vis       (crs_vis),
    .cto_us        (cto_us),
    .tick          (tick),
    .link_up       (link_up),
    .flush         (flush),
    .alloc_valid   (alloc_valid),
    .alloc_ready   (),
    .alloc_tag     (),
    .alloc_cfg     (alloc_cfg),
    .alloc_write   (alloc_write),
    .alloc_vid     (alloc_vid),
    .alloc_entry   (alloc_entry),
    .alloc_line    (alloc_line),
    .alloc_bytes   (alloc_bytes),
    .alloc_lower   (alloc_lower),
    .rel_valid     (),
    .rel_entry     (),
    .rel_write     (),
    .rel_status    (),
    .rel_last      (),
    .rel_line      (),
    .rel_lines     (),
    .ring_rd_en    (ring_rd_en),
    .ring_rd_line  (ring_rd_line),
    .ring_rd_data  (),
    .busy          (),
    .idle          (),
    .rxc_valid     (rxc_valid),
    .rxc_sop       (rxc_sop),
    .rxc_eop       (rxc_eop),
    .rxc_hdr       (rxc_hdr),
    .rxc_data      (rxc_data),
    .rxc_keep      (rxc_keep),
    .rxc_bad       (rxc_bad),
    .rxc_poison    (rxc_poison),
    .rxc_stamp     (rxc_stamp),
    .rxc_no_wait   (rxc_no_wait),
    .rxc_busy      (rxc_busy),
    .txnp_valid    (txnp_valid),
    .txnp_tag      (txnp_tag),
    .retired       (retired),
    .err           (),
    .err_hdr_valid (),
    .err_hdr       ()
  );

endmodule
