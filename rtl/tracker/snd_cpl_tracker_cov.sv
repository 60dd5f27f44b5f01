// =============================================================================
// snd_cpl_tracker_cov.sv
// Tag pool, split completion and timer cover points
// =============================================================================

module snd_cpl_tracker_cov
  import snd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Allocation
    input logic                                alloc_fire,
    input logic [                   TAG_W-1:0] alloc_tag,
    input logic [$clog2(TAGS_IN_FLIGHT+1)-1:0] inflight_count,
    input logic                                free_not_empty,

    // Acceptance at the last beat
    input logic                             acc_valid,
    input logic                             acc_finish,
    input rel_status_e                      acc_status,
    input logic        [         TAG_W-1:0] e_tag,
    input logic        [NUM_TAG_VALUES-1:0] is_cfg,
    input logic        [NUM_TAG_VALUES-1:0] is_write,
    input logic                             rcb_128,
    input logic                             no_wait,
    input logic                             ido,
    input logic                             ido_en,
    input logic                             crs_fill,
    input logic                             unexpected,
    input logic                             malformed,
    input logic                             unsent,

    // Release and timers
    input logic [NUM_TAG_VALUES-1:0] pend,
    input logic [NUM_TAG_VALUES-1:0] pend_ready,
    input logic [NUM_TAG_VALUES-1:0] expiring,
    input logic [NUM_TAG_VALUES-1:0] timeout,
    input logic [NUM_TAG_VALUES-1:0] quarantine,
    input logic [NUM_TAG_VALUES-1:0] flush_wait,
    input logic                      bypass,
    input logic                      grant_valid
);

  localparam int TAGS = NUM_TAG_VALUES;
  localparam int SPLIT_MAX = 8;
  localparam int SPLIT_W = 4;

  // ===========================================================================
  // Tag pool
  // ===========================================================================
  c_tags_all_in_flight :
  cover property (@(posedge clk) disable iff (!rst_n) int'(inflight_count) == TAGS_IN_FLIGHT);

  c_free_list_empty :
  cover property (@(posedge clk) disable iff (!rst_n) !free_not_empty);

  c_quarantine :
  cover property (@(posedge clk) disable iff (!rst_n) quarantine != '0);

  c_pool_dry :
  cover property (@(posedge clk) disable iff (!rst_n) quarantine == '1);

  c_pool_dry_returned :
  cover property (@(posedge clk) disable iff (!rst_n) quarantine == '1 ##1 quarantine == '0);

  c_flush_wait :
  cover property (@(posedge clk) disable iff (!rst_n) flush_wait != '0);

  // ===========================================================================
  // Completions per request
  // ===========================================================================
  logic [   TAGS-1:0][SPLIT_W-1:0] split_count;
  logic [SPLIT_W-1:0]              split_total;
  logic                            read_done;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      split_count <= '0;
    end else begin
      if (acc_valid) begin
        split_count[e_tag] <= split_count[e_tag] + 1'b1;
      end
      if (alloc_fire) begin
        split_count[alloc_tag] <= '0;
      end
    end
  end

  assign split_total = split_count[e_tag] + 1'b1;
  assign read_done = acc_valid && acc_finish && (acc_status == REL_OK) && !is_cfg[e_tag] && !is_write[e_tag];

  for (genvar count = 1; count <= SPLIT_MAX; count++) begin : g_split
    c_rcb64_completions :
    cover property (@(posedge clk) disable iff (!rst_n) read_done && !rcb_128 && int'(split_total) == count);
  end

  for (genvar count = 1; count <= SPLIT_MAX / 2; count++) begin : g_split_128
    c_rcb128_completions :
    cover property (@(posedge clk) disable iff (!rst_n) read_done && rcb_128 && int'(split_total) == count);
  end

  // ===========================================================================
  // Fences
  // ===========================================================================
  logic [TAGS-1:0] others_waiting;

  always_comb begin
    others_waiting        = pend & ~pend_ready;
    others_waiting[e_tag] = 1'b0;
  end

  c_ro_passes_fenced :
  cover property (@(posedge clk) disable iff (!rst_n)
    acc_valid && no_wait && bypass && (others_waiting != '0));

  c_ido_passes_fenced :
  cover property (@(posedge clk) disable iff (!rst_n)
    acc_valid && ido && ido_en && !no_wait && bypass && (others_waiting != '0));

  c_release_waits_fence :
  cover property (@(posedge clk) disable iff (!rst_n) (pend & ~pend_ready) != '0 && !grant_valid);

  // ===========================================================================
  // Timers
  // ===========================================================================
  c_last_cpl_at_expiry :
  cover property (@(posedge clk) disable iff (!rst_n) acc_valid && acc_finish && expiring[e_tag]);

  c_partial_cpl_at_expiry :
  cover property (@(posedge clk) disable iff (!rst_n) acc_valid && !acc_finish && expiring[e_tag]);

  c_timeout :
  cover property (@(posedge clk) disable iff (!rst_n) timeout != '0);

  // ===========================================================================
  // Checks
  // ===========================================================================
  c_unexpected :
  cover property (@(posedge clk) disable iff (!rst_n) unexpected);

  c_malformed :
  cover property (@(posedge clk) disable iff (!rst_n) malformed);

  c_cpl_for_unsent :
  cover property (@(posedge clk) disable iff (!rst_n) unsent);

  c_crs_vendor_id :
  cover property (@(posedge clk) disable iff (!rst_n) crs_fill);

endmodule

bind snd_cpl_tracker snd_cpl_tracker_cov u_cov (
    .clk           (clk),
    .rst_n         (rst_n),
    .alloc_fire    (alloc_fire),
    .alloc_tag     (free_head),
    .inflight_count(inflight_count),
    .free_not_empty(free_not_empty),
    .acc_valid     (acc_valid),
    .acc_finish    (acc_finish),
    .acc_status    (acc_status),
    .e_tag         (e_tag),
    .is_cfg        (is_cfg),
    .is_write      (is_write),
    .rcb_128       (cfg.port[PORT].rcb == RCB_128),
    .no_wait       (rxc.no_wait),
    .ido           (snd_pkg::hdr_ido(rxc.hdr)),
    .ido_en        (cfg.port[PORT].ido_en),
    .crs_fill      (sop_beat && sop_crs_fill),
    .unexpected    (unexpected),
    .malformed     (malformed),
    .unsent        (sop_beat && live[sop_tag] && !timer_on[sop_tag]),
    .pend          (pend),
    .pend_ready    (pend_ready),
    .expiring      (expiring),
    .timeout       (timeout),
    .quarantine    (quarantine),
    .flush_wait    (flush_wait),
    .bypass        (bypass),
    .grant_valid   (grant_valid)
);
