// =============================================================================
// snd_pnr_tracker.sv
// Flat-port layout wrapper of the completion tracker
// =============================================================================

module snd_pnr_tracker
  import snd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Configuration
    input port_cfg_t [NUM_PORTS-1:0] cfg_port,
    input glb_cfg_t                  cfg_glb,
    input logic                      cfg_tick,

    // Port control
    input logic ctl_link_up,
    input logic ctl_active,
    input logic ctl_gate,
    input logic ctl_flush,

    // Tag allocation
    input  logic                   tag_alloc_valid,
    output logic                   tag_alloc_ready,
    output logic [      TAG_W-1:0] tag_alloc_tag,
    input  logic                   tag_alloc_cfg,
    input  logic                   tag_alloc_write,
    input  logic                   tag_alloc_vid,
    input  logic [   RT_IDX_W-1:0] tag_alloc_entry,
    input  logic [RING_LINE_W-1:0] tag_alloc_line,
    input  logic [MRD_BYTES_W-1:0] tag_alloc_bytes,
    input  logic [            6:0] tag_alloc_lower,

    // Tag release
    output logic                          tag_rel_valid,
    output logic        [   RT_IDX_W-1:0] tag_rel_entry,
    output logic                          tag_rel_write,
    output rel_status_e                   tag_rel_status,
    output logic                          tag_rel_last,
    output logic        [RING_LINE_W-1:0] tag_rel_line,
    output logic        [RING_SPAN_W-1:0] tag_rel_lines,

    // Completion ring read
    input  logic                   tag_ring_rd_en,
    input  logic [RING_LINE_W-1:0] tag_ring_rd_line,
    output logic [ TLP_DATA_W-1:0] tag_ring_rd_data,
    output logic                   tag_busy,

    // Classified completions
    input logic                  rxc_valid,
    input logic                  rxc_sop,
    input logic                  rxc_eop,
    input logic [ TLP_HDR_W-1:0] rxc_hdr,
    input logic [TLP_DATA_W-1:0] rxc_data,
    input logic [TLP_KEEP_W-1:0] rxc_keep,
    input logic                  rxc_bad,
    input logic                  rxc_poison,
    input logic [     SEQ_W-1:0] rxc_stamp,
    input logic                  rxc_no_wait,
    input logic                  rxc_busy,

    // Issued non-posted tags and retired device writes
    input logic             txnp_valid,
    input logic [TAG_W-1:0] txnp_tag,
    input logic [SEQ_W-1:0] fence_retired,

    // Errors and status
    output err_vec_t                 err_err,
    output logic                     err_hdr_valid,
    output logic     [TLP_HDR_W-1:0] err_hdr,
    output logic                     idle
);

  // ===========================================================================
  // Interfaces
  // ===========================================================================
  snd_cfg_if cfg ();
  snd_ctl_if ctl ();
  snd_tag_if tag ();
  snd_rxc_if rxc ();
  snd_txnp_if txnp ();
  snd_fence_if fence ();
  snd_err_if err ();

  assign cfg.port         = cfg_port;
  assign cfg.glb          = cfg_glb;
  assign cfg.tick         = cfg_tick;

  assign ctl.link_up      = ctl_link_up;
  assign ctl.active       = ctl_active;
  assign ctl.gate         = ctl_gate;
  assign ctl.flush        = ctl_flush;

  assign tag.alloc_valid  = tag_alloc_valid;
  assign tag_alloc_ready  = tag.alloc_ready;
  assign tag_alloc_tag    = tag.alloc_tag;
  assign tag.alloc_cfg    = tag_alloc_cfg;
  assign tag.alloc_write  = tag_alloc_write;
  assign tag.alloc_vid    = tag_alloc_vid;
  assign tag.alloc_entry  = tag_alloc_entry;
  assign tag.alloc_line   = tag_alloc_line;
  assign tag.alloc_bytes  = tag_alloc_bytes;
  assign tag.alloc_lower  = tag_alloc_lower;
  assign tag_rel_valid    = tag.rel_valid;
  assign tag_rel_entry    = tag.rel_entry;
  assign tag_rel_write    = tag.rel_write;
  assign tag_rel_status   = tag.rel_status;
  assign tag_rel_last     = tag.rel_last;
  assign tag_rel_line     = tag.rel_line;
  assign tag_rel_lines    = tag.rel_lines;
  assign tag.ring_rd_en   = tag_ring_rd_en;
  assign tag.ring_rd_line = tag_ring_rd_line;
  assign tag_ring_rd_data = tag.ring_rd_data;
  assign tag_busy         = tag.busy;

  assign rxc.valid        = rxc_valid;
  assign rxc.sop          = rxc_sop;
  assign rxc.eop          = rxc_eop;
  assign rxc.hdr          = rxc_hdr;
  assign rxc.data         = rxc_data;
  assign rxc.keep         = rxc_keep;
  assign rxc.bad          = rxc_bad;
  assign rxc.poison       = rxc_poison;
  assign rxc.stamp        = rxc_stamp;
  assign rxc.no_wait      = rxc_no_wait;
  assign rxc.busy         = rxc_busy;

  assign txnp.valid       = txnp_valid;
  assign txnp.tag         = txnp_tag;
  assign fence.retired    = fence_retired;

  assign err_err          = err.err;
  assign err_hdr_valid    = err.hdr_valid;
  assign err_hdr          = err.hdr;

  // ===========================================================================
  // Unit
  // ===========================================================================
  snd_cpl_tracker #(
      .PORT(0)
  ) u_cpl_tracker (
      .clk  (clk),
      .rst_n(rst_n),
      .cfg  (cfg),
      .ctl  (ctl),
      .tag  (tag),
      .rxc  (rxc),
      .txnp (txnp),
      .fence(fence),
      .err  (err),
      .idle (idle)
  );

endmodule
