// =============================================================================
// tb_tracker.sv
// Completion tracker testbench wrapper with flat ports
// =============================================================================

module tb_tracker
  import snd_pkg::*;
#(
  parameter int PORT = 1
) (
  input  logic                   clk,
  input  logic                   rst_n,

  // Port modes and tick
  input  logic [15:0]            req_id,
  input  logic                   rcb_128,
  input  logic                   crs_vis,
  input  logic [CTO_W-1:0]       cto_us,
  input  logic                   tick,

  // Containment
  input  logic                   link_up,
  input  logic                   flush,

  // Allocation
  input  logic                   alloc_valid,
  output logic                   alloc_ready,
  output logic [TAG_W-1:0]       alloc_tag,
  input  logic                   alloc_cfg,
  input  logic                   alloc_write,
  input  logic                   alloc_vid,
  input  logic [RT_IDX_W-1:0]    alloc_entry,
  input  logic [RING_LINE_W-1:0] alloc_line,
  input  logic [MRD_BYTES_W-1:0] alloc_bytes,
  input  logic [6:0]             alloc_lower,

  // Release
  output logic                   rel_valid,
  output logic [RT_IDX_W-1:0]    rel_entry,
  output logic                   rel_write,
  output logic [2:0]             rel_status,
  output logic                   rel_last,
  output logic [RING_LINE_W-1:0] rel_line,
  output logic [RING_SPAN_W-1:0] rel_lines,

  // Ring read
  input  logic                   ring_rd_en,
  input  logic [RING_LINE_W-1:0] ring_rd_line,
  output logic [TLP_DATA_W-1:0]  ring_rd_data,
  output logic                   busy,
  output logic                   idle,

  // Completion stream
  input  logic                   rxc_valid,
  input  logic                   rxc_sop,
  input  logic                   rxc_eop,
  input  logic [TLP_HDR_W-1:0]   rxc_hdr,
  input  logic [TLP_DATA_W-1:0]  rxc_data,
  input  logic [TLP_KEEP_W-1:0]  rxc_keep,
  input  logic                   rxc_bad,
  input  logic                   rxc_poison,
  input  logic [SEQ_W-1:0]       rxc_stamp,
  input  logic                   rxc_no_wait,
  input  logic                   rxc_busy,

  // Request sent, fence and errors
  input  logic                   txnp_valid,
  input  logic [TAG_W-1:0]       txnp_tag,
  input  logic [SEQ_W-1:0]       retired,
  output err_vec_t               err,
  output logic                   err_hdr_valid,
  output logic [TLP_HDR_W-1:0]   err_hdr
);

  snd_cfg_if   cfg ();
  snd_ctl_if   ctl ();
  snd_tag_if   tag ();
  snd_rxc_if   rxc ();
  snd_txnp_if  txnp ();
  snd_fence_if fence ();
  snd_err_if   err_trk ();

  // Modes, with the other port set to values that must not be used
  always_comb begin
    cfg.port = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      cfg.port[p].req_id  = ~req_id;
      cfg.port[p].rcb     = rcb_e'(~rcb_128);
      cfg.port[p].crs_vis = ~crs_vis;
      cfg.port[p].cto_us  = 16'd7;
    end
    cfg.port[PORT].req_id  = req_id;
    cfg.port[PORT].rcb     = rcb_e'(rcb_128);
    cfg.port[PORT].crs_vis = crs_vis;
    cfg.port[PORT].cto_us  = cto_us;
    cfg.glb  = '0;
    cfg.tick = tick;
  end

  assign ctl.link_up = link_up;
  assign ctl.active  = link_up;
  assign ctl.gate    = 1'b0;
  assign ctl.flush   = flush;

  assign tag.alloc_valid  = alloc_valid;
  assign alloc_ready      = tag.alloc_ready;
  assign alloc_tag        = tag.alloc_tag;
  assign tag.alloc_cfg    = alloc_cfg;
  assign tag.alloc_write  = alloc_write;
  assign tag.alloc_vid    = alloc_vid;
  assign tag.alloc_entry  = alloc_entry;
  assign tag.alloc_line   = alloc_line;
  assign tag.alloc_bytes  = alloc_bytes;
  assign tag.alloc_lower  = alloc_lower;
  assign rel_valid        = tag.rel_valid;
  assign rel_entry        = tag.rel_entry;
  assign rel_write        = tag.rel_write;
  assign rel_status       = tag.rel_status;
  assign rel_last         = tag.rel_last;
  assign rel_line         = tag.rel_line;
  assign rel_lines        = tag.rel_lines;
  assign tag.ring_rd_en   = ring_rd_en;
  assign tag.ring_rd_line = ring_rd_line;
  assign ring_rd_data     = tag.ring_rd_data;
  assign busy             = tag.busy;

  assign rxc.valid   = rxc_valid;
  assign rxc.sop     = rxc_sop;
  assign rxc.eop     = rxc_eop;
  assign rxc.hdr     = rxc_hdr;
  assign rxc.data    = rxc_data;
  assign rxc.keep    = rxc_keep;
  assign rxc.bad     = rxc_bad;
  assign rxc.poison  = rxc_poison;
  assign rxc.stamp   = rxc_stamp;
  assign rxc.no_wait = rxc_no_wait;
  assign rxc.busy    = rxc_busy;

  assign txnp.valid    = txnp_valid;
  assign txnp.tag      = txnp_tag;
  assign fence.retired = retired;

  assign err           = err_trk.err;
  assign err_hdr_valid = err_trk.hdr_valid;
  assign err_hdr       = err_trk.hdr;

  snd_cpl_tracker #(
    .PORT (PORT)
  ) u_dut (
    .clk   (clk),
    .rst_n (rst_n),
    .cfg   (cfg),
    .ctl   (ctl),
    .tag   (tag),
    .rxc   (rxc),
    .txnp  (txnp),
    .fence (fence),
    .err   (err_trk),
    .idle  (idle)
  );

endmodule
