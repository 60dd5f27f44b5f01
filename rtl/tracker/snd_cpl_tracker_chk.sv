// =============================================================================
// snd_cpl_tracker_chk.sv
// Tag ownership and release assertions for the tracker
// =============================================================================

module snd_cpl_tracker_chk
  import snd_pkg::*;
#(
    parameter int TAGS      = NUM_TAG_VALUES,
    parameter int IN_FLIGHT = TAGS_IN_FLIGHT
) (
    input logic clk,
    input logic rst_n,
    input logic link_up,
    input logic flush,
    input logic rxc_busy,

    // Allocation handshake
    input logic                   alloc_valid,
    input logic                   alloc_ready,
    input logic [      TAG_W-1:0] alloc_tag,
    input logic                   alloc_cfg,
    input logic [MRD_BYTES_W-1:0] alloc_bytes,

    // First TX beat of a request and completion lookup
    input logic                    txnp_valid,
    input logic [       TAG_W-1:0] txnp_tag,
    input logic                    sop_beat,
    input logic [$clog2(TAGS)-1:0] sop_tag,
    input logic                    cur_alive,
    input logic                    acc_valid,

    // Release selection inside the tracker and the registered release
    input logic                           sel_valid,
    input logic        [$clog2(TAGS)-1:0] sel_tag,
    input logic                           sel_last,
    input logic                           rel_valid,
    input logic                           rel_last,
    input logic        [ RING_SPAN_W-1:0] rel_lines,
    input rel_status_e                    rel_status,

    // Tracker state
    input logic [               TAGS-1:0] inflight,
    input logic [               TAGS-1:0] quarantine,
    input logic [               TAGS-1:0] flush_wait,
    input logic [               TAGS-1:0] held,
    input logic [     $clog2(TAGS+1)-1:0] free_count,
    input logic [$clog2(IN_FLIGHT+1)-1:0] inflight_count,
    input logic [               TAGS-1:0] live,
    input logic [               TAGS-1:0] timer_on,
    input logic [               TAGS-1:0] pend,
    input logic [               TAGS-1:0] pend_last,
    input logic [       $clog2(TAGS)-1:0] list_slot     [TAGS],
    input logic [       $clog2(TAGS)-1:0] list_rd,
    input logic [       $clog2(TAGS)-1:0] list_wr,
    input logic                           busy,
    input logic                           idle,

    // Error events
    input err_vec_t err,
    input logic     err_hdr_valid
);

  localparam int TAG_BITS = $clog2(TAGS);
  localparam int FREE_W = $clog2(TAGS + 1);
  localparam logic [MRD_BYTES_W-1:0] MAX_READ_BYTES = MRD_BYTES_W'(512);
  localparam err_vec_t TRK_ERRS = err_vec_t'((1 << ERR_MALFORMED) | (1 << ERR_UNEXP_CPL) |
                                             (1 << ERR_CPL_TIMEOUT) | (1 << ERR_HOST_STALL));

  function automatic int ones(input logic [TAGS-1:0] vec);
    int total;
    total = 0;
    for (int i = 0; i < TAGS; i++) begin
      total += int'(vec[i]);
    end
    return total;
  endfunction

  // ===========================================================================
  // Shadow of the tags in flight
  // ===========================================================================
  logic            alloc_fire;
  logic [TAGS-1:0] shadow;
  logic [TAGS-1:0] shadow_next;

  assign alloc_fire = alloc_valid && alloc_ready;

  always_comb begin
    shadow_next = shadow;
    if (sel_last) begin
      shadow_next[sel_tag] = 1'b0;
    end
    if (alloc_fire) begin
      shadow_next[alloc_tag] = 1'b1;
    end
    if (flush) begin
      shadow_next = '0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shadow <= '0;
    end else begin
      shadow <= shadow_next;
    end
  end

  // ===========================================================================
  // Shadow of the requests sent on TX
  // ===========================================================================
  // A value is sent from the first TX beat of its request until it is freed or
  // allocated again. The first beat of a completion looks it up.
  logic [TAGS-1:0] sent;
  logic [TAGS-1:0] sent_next;
  logic            sop_sent;
  logic            sop_sent_q;

  always_comb begin
    sent_next = sent;
    for (int i = 0; i < TAGS; i++) begin
      if (txnp_valid && (txnp_tag == TAG_W'($unsigned(i))) && shadow[i]) begin
        sent_next[i] = 1'b1;
      end
    end
    if (sel_last) begin
      sent_next[sel_tag] = 1'b0;
    end
    if (alloc_fire) begin
      sent_next[alloc_tag] = 1'b0;
    end
    if (flush) begin
      sent_next = '0;
    end
  end

  assign sop_sent = sop_beat ? sent[sop_tag] : sop_sent_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sent       <= '0;
      sop_sent_q <= 1'b0;
    end else begin
      sent <= sent_next;
      if (sop_beat) begin
        sop_sent_q <= sent[sop_tag];
      end
    end
  end

  // ===========================================================================
  // Dry pool
  // ===========================================================================
  // State one cycle back
  logic            pool_dry;
  logic            pool_dry_q;
  logic            link_up_q;
  logic [TAGS-1:0] quarantine_q;

  assign pool_dry = (quarantine == '1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pool_dry_q   <= 1'b0;
      link_up_q    <= 1'b0;
      quarantine_q <= '0;
    end else begin
      pool_dry_q   <= pool_dry;
      link_up_q    <= link_up;
      quarantine_q <= quarantine;
    end
  end

`ifdef FORMAL

  // ===========================================================================
  // Immediate forms for the prover
  // ===========================================================================
  logic flush_q;
  logic wait_over_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flush_q     <= 1'b0;
      wait_over_q <= 1'b0;
    end else begin
      flush_q     <= flush;
      wait_over_q <= (flush_wait != '0) && !rxc_busy && !flush;
    end
  end

  // A memory read carries 1 to 512 bytes (MRRS at most)
  always_comb begin
    if (alloc_valid && !alloc_cfg) begin
      assume ((alloc_bytes != '0) && (alloc_bytes <= MAX_READ_BYTES));
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      if (alloc_fire) begin
        assert (!shadow[alloc_tag]);
        assert (!quarantine[alloc_tag] && !flush_wait[alloc_tag]);
      end
      if (sel_valid) begin
        assert (shadow[sel_tag]);
      end
      assert (ones(shadow) <= IN_FLIGHT);
      assert (shadow == inflight);
      assert (ones(inflight) == int'(inflight_count));
      assert (ones(held) + int'(free_count) == TAGS);
      assert (busy == (shadow != '0));
      assert (!idle || (!busy && !rel_valid));
      assert (!flush_q || !rel_valid);
      assert (!wait_over_q || (flush_wait == '0));
      if (rel_valid) begin
        assert (rel_lines != '0);
        assert ((rel_status == REL_OK) || rel_last);
      end
      assert ((err & ~TRK_ERRS) == '0);
      assert (!err_hdr_valid || err[ERR_UNEXP_CPL] || err[ERR_MALFORMED]);
      assert (!link_up_q || ((quarantine_q & ~quarantine) == '0));
      assert (err[ERR_HOST_STALL] == (pool_dry && !pool_dry_q));
      assert (!err[ERR_HOST_STALL] || err[ERR_CPL_TIMEOUT]);
      assert (!pool_dry || !alloc_ready);
      assert (!acc_valid || sop_sent);
      assert (!cur_alive || sop_sent_q);
      assert ((timer_on & ~sent) == '0);
      assert ((sent & ~shadow) == '0);
    end
  end

`else

  // ===========================================================================
  // Every tag is allocated and freed exactly once
  // ===========================================================================
  a_alloc_fresh :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_fire |-> !shadow[alloc_tag]);

  a_alloc_not_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    alloc_fire |-> !quarantine[alloc_tag] && !flush_wait[alloc_tag] && !held[alloc_tag]);

  a_free_owned :
  assert property (@(posedge clk) disable iff (!rst_n) sel_last |-> shadow[sel_tag]);

  a_max_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) ones(shadow) <= IN_FLIGHT);

  a_shadow_match :
  assert property (@(posedge clk) disable iff (!rst_n) shadow == inflight);

  a_count_match :
  assert property (@(posedge clk) disable iff (!rst_n) ones(inflight) == int'(inflight_count));

  a_values_kept :
  assert property (@(posedge clk) disable iff (!rst_n) ones(held) + int'(free_count) == TAGS);

  // Each allocation is ended by its final release or by a flush. The open
  // set is checked at the end of simulation instead of with s_eventually,
  // because Verilator keeps an s_eventually attempt waiting across reset.
  final begin
    a_alloc_ends :
    assert (!rst_n || (shadow == '0))
    else $error("tags %h allocated and never ended", shadow);
  end

  // Free list in slot order, each free value on it once and none held
  logic [TAGS-1:0] list_live;
  logic            list_ok;

  always_comb begin
    list_ok = 1'b1;
    for (int j = 0; j < TAGS; j++) begin
      logic [TAG_BITS-1:0] offset;
      offset       = TAG_BITS'(j) - list_rd;
      list_live[j] = (FREE_W'(offset) < free_count) || (free_count == FREE_W'(TAGS));
    end
    for (int j = 0; j < TAGS; j++) begin
      if (list_live[j] && held[list_slot[j]]) begin
        list_ok = 1'b0;
      end
      for (int k = j + 1; k < TAGS; k++) begin
        if (list_live[j] && list_live[k] && (list_slot[j] == list_slot[k])) begin
          list_ok = 1'b0;
        end
      end
    end
  end

  a_list_unique :
  assert property (@(posedge clk) disable iff (!rst_n) list_ok);

  a_list_pointers :
  assert property (@(posedge clk) disable iff (!rst_n) list_wr == (list_rd + TAG_BITS'(free_count)));

  a_hold_held :
  assert property (@(posedge clk) disable iff (!rst_n) ((inflight | quarantine | flush_wait) & ~held) == '0);

  a_flush_wait_apart :
  assert property (@(posedge clk) disable iff (!rst_n) (flush_wait & inflight) == '0);

  // Request state only inside the tags in flight
  a_state_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n)
    (((pend | live) & ~inflight) == '0) && ((timer_on & ~live) == '0) && ((pend & pend_last & live) == '0));

  // ===========================================================================
  // Completions answer sent requests only
  // ===========================================================================
  a_accept_sent :
  assert property (@(posedge clk) disable iff (!rst_n) acc_valid |-> sop_sent);

  a_alive_sent :
  assert property (@(posedge clk) disable iff (!rst_n) cur_alive |-> sop_sent_q);

  a_timer_sent :
  assert property (@(posedge clk) disable iff (!rst_n) (timer_on & ~sent) == '0);

  a_sent_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) (sent & ~shadow) == '0);

  // ===========================================================================
  // Release and allocation handshakes
  // ===========================================================================
  a_release_owned :
  assert property (@(posedge clk) disable iff (!rst_n) sel_valid |-> shadow[sel_tag]);

  a_release_known :
  assert property (@(posedge clk) disable iff (!rst_n) rel_valid |-> !$isunknown(
      {rel_last, rel_lines, rel_status}
  ) && (rel_lines != '0));

  a_no_release_after_flush :
  assert property (@(posedge clk) disable iff (!rst_n) flush |=> !rel_valid);

  a_error_ends_request :
  assert property (@(posedge clk) disable iff (!rst_n) rel_valid && (rel_status != REL_OK) |-> rel_last);

  a_alloc_size :
  assert property (@(posedge clk) disable iff (!rst_n)
    alloc_valid && !alloc_cfg |-> (alloc_bytes != '0) && (alloc_bytes <= MAX_READ_BYTES));

  a_ready_rule :
  assert property (@(posedge clk) disable iff (!rst_n)
    alloc_ready |-> (free_count != '0) && (int'(inflight_count) < IN_FLIGHT));

  a_ready_known :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_ready |-> !$isunknown(alloc_tag));

  a_busy :
  assert property (@(posedge clk) disable iff (!rst_n) busy == (shadow != '0));

  a_idle :
  assert property (@(posedge clk) disable iff (!rst_n) idle |-> !busy && !rel_valid);

  a_flush_wait_ends :
  assert property (@(posedge clk) disable iff (!rst_n)
    (flush_wait != '0) && !rxc_busy && !flush |=> (flush_wait == '0));

  // ===========================================================================
  // Error events
  // ===========================================================================
  a_err_codes :
  assert property (@(posedge clk) disable iff (!rst_n) (err & ~TRK_ERRS) == '0);

  a_err_header :
  assert property (@(posedge clk) disable iff (!rst_n)
    err_hdr_valid |-> err[ERR_UNEXP_CPL] || err[ERR_MALFORMED]);

  // ===========================================================================
  // Quarantine and host stall
  // ===========================================================================
  a_quarantine_kept :
  assert property (@(posedge clk) disable iff (!rst_n) link_up_q |-> (quarantine_q & ~quarantine) == '0);

  a_dry_not_ready :
  assert property (@(posedge clk) disable iff (!rst_n) pool_dry |-> !alloc_ready);

  // First cycle with every value quarantined
  a_host_stall_on_entry :
  assert property (@(posedge clk) disable iff (!rst_n) err[ERR_HOST_STALL] == (pool_dry && !pool_dry_q));

  a_host_stall_with_timeout :
  assert property (@(posedge clk) disable iff (!rst_n) err[ERR_HOST_STALL] |-> err[ERR_CPL_TIMEOUT]);

`endif

endmodule

bind snd_cpl_tracker snd_cpl_tracker_chk #(
    .TAGS     (NUM_TAGS),
    .IN_FLIGHT(IN_FLIGHT)
) u_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .link_up       (ctl.link_up),
    .flush         (ctl.flush),
    .rxc_busy      (rxc.busy),
    .alloc_valid   (tag.alloc_valid),
    .alloc_ready   (tag.alloc_ready),
    .alloc_tag     (tag.alloc_tag),
    .alloc_cfg     (tag.alloc_cfg),
    .alloc_bytes   (tag.alloc_bytes),
    .txnp_valid    (txnp.valid),
    .txnp_tag      (txnp.tag),
    .sop_beat      (sop_beat),
    .sop_tag       (sop_tag),
    .cur_alive     (cur_alive),
    .acc_valid     (acc_valid),
    .sel_valid     (sel_valid),
    .sel_tag       (sel_tag),
    .sel_last      (sel_last),
    .rel_valid     (tag.rel_valid),
    .rel_last      (tag.rel_last),
    .rel_lines     (tag.rel_lines),
    .rel_status    (tag.rel_status),
    .inflight      (inflight),
    .quarantine    (quarantine),
    .flush_wait    (flush_wait),
    .held          (free_held),
    .free_count    (free_count),
    .inflight_count(inflight_count),
    .live          (live),
    .timer_on      (timer_on),
    .pend          (pend),
    .pend_last     (pend_last),
    .list_slot     (u_free_list.slot),
    .list_rd       (u_free_list.rd_ptr),
    .list_wr       (u_free_list.wr_ptr),
    .busy          (tag.busy),
    .idle          (idle),
    .err           (err.err),
    .err_hdr_valid (err.hdr_valid)
);
