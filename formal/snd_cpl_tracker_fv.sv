// =============================================================================
// snd_cpl_tracker_fv.sv
// Proof harness of one completion tracker
// =============================================================================

module snd_cpl_tracker_fv
  import snd_pkg::*;
(
  input logic                   clk,
  input logic                   rst_n,

  // Modes and port state
  input logic [15:0]            req_id,
  input logic                   rcb_128,
  input logic                   crs_vis,
  input logic [CTO_W-1:0]       cto_us,
  input logic                   tick,
  input logic                   link_up,
  input logic                   active,
  input logic                   flush,

  // Allocation and ring read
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

  // Checked completions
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

  // Timer start and fence
  input logic                   txnp_valid,
  input logic [TAG_W-1:0]       txnp_tag,
  input logic [SEQ_W-1:0]       retired
);

  // Reduced pool, so that it fills, drains and reuses every value
  localparam int PORT      = 0;
  localparam int TAGS      = 4;
  localparam int IN_FLIGHT = 2;
  localparam int TIMER_W   = 3;
  localparam int TAG_BITS  = $clog2(TAGS);

  snd_cfg_if   cfg ();
  snd_ctl_if   ctl ();
  snd_tag_if   tag ();
  snd_rxc_if   rxc ();
  snd_txnp_if  txnp ();
  snd_fence_if fence ();
  snd_err_if   err ();

  logic idle;

  // ===========================================================================
  // Modes and port state
  // ===========================================================================
  always_comb begin
    cfg.port                = '0;
    cfg.port[PORT].req_id   = req_id;
    cfg.port[PORT].rcb      = rcb_128 ? RCB_128 : RCB_64;
    cfg.port[PORT].crs_vis  = crs_vis;
    cfg.port[PORT].cto_us   = cto_us;
    cfg.glb                 = '0;
    cfg.tick                = tick;
  end

  assign ctl.link_up = link_up;
  assign ctl.active  = active;
  assign ctl.gate    = !active;
  assign ctl.flush   = flush;

  // ===========================================================================
  // Sources
  // ===========================================================================
  assign tag.alloc_valid  = alloc_valid;
  assign tag.alloc_cfg    = alloc_cfg;
  assign tag.alloc_write  = alloc_write;
  assign tag.alloc_vid    = alloc_vid;
  assign tag.alloc_entry  = alloc_entry;
  assign tag.alloc_line   = alloc_line;
  assign tag.alloc_bytes  = alloc_bytes;
  assign tag.alloc_lower  = alloc_lower;
  assign tag.ring_rd_en   = ring_rd_en;
  assign tag.ring_rd_line = ring_rd_line;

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

  snd_cpl_tracker #(
    .PORT      (PORT),
    .NUM_TAGS  (TAGS),
    .IN_FLIGHT (IN_FLIGHT),
    .TIMER_W   (TIMER_W)
  ) u_tracker (
    .clk   (clk),
    .rst_n (rst_n),
    .cfg   (cfg),
    .ctl   (ctl),
    .tag   (tag),
    .rxc   (rxc),
    .txnp  (txnp),
    .fence (fence),
    .err   (err),
    .idle  (idle)
  );

  // ===========================================================================
  // Environment
  // ===========================================================================
  // Reset first, then completion beats framed as the receive checker sends
  // them, with busy covering every beat of an open completion.
  logic started = 1'b0;
  logic rxc_open;

  always_ff @(posedge clk) begin
    started <= 1'b1;

    if (!rst_n) begin
      rxc_open <= 1'b0;
    end else if (rxc_valid) begin
      rxc_open <= !rxc_eop;
    end
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
    if (rxc_valid) begin
      assume (rxc_sop == !rxc_open);
      assume (rxc_busy);
    end
    if (rxc_open) begin
      assume (rxc_busy);
    end
  end

  // ===========================================================================
  // Tag ownership
  // ===========================================================================
  // Own record of the tags in flight, from allocation to final release
  localparam int FREE_W = $clog2(TAGS + 1);

  typedef logic [TAGS-1:0] tag_vec_t;

  function automatic logic [FREE_W-1:0] ones(input tag_vec_t vec);
    logic [FREE_W-1:0] total;
    total = '0;
    for (int i = 0; i < TAGS; i++) begin
      total = total + FREE_W'(vec[i]);
    end
    return total;
  endfunction

  logic       alloc_fire;
  logic       release_fire;
  logic [TAG_BITS-1:0] release_tag;
  tag_vec_t   owned;
  tag_vec_t   held;
  tag_vec_t   hold;
  tag_vec_t   final_pending;

  assign alloc_fire    = tag.alloc_valid && tag.alloc_ready;
  assign release_fire  = u_tracker.sel_last;
  assign release_tag   = u_tracker.sel_tag;
  assign held          = u_tracker.free_held;
  assign hold          = u_tracker.inflight | u_tracker.quarantine | u_tracker.flush_wait;
  assign final_pending = u_tracker.pend & u_tracker.pend_last;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      owned <= '0;
    end else begin
      if (release_fire) begin
        owned[release_tag] <= 1'b0;
      end
      if (alloc_fire) begin
        owned[tag.alloc_tag] <= 1'b1;
      end
    end
  end

  // Own record of the timed-out values, kept until the link goes down
  tag_vec_t timed_out;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      timed_out <= '0;
    end else if (!link_up) begin
      timed_out <= u_tracker.timeout;
    end else begin
      timed_out <= timed_out | u_tracker.timeout;
    end
  end

  // Free list contents in slot order, every value off the list exactly once
  logic [TAG_BITS-1:0] list_offset [TAGS];
  logic             list_live   [TAGS];

  always_comb begin
    for (int j = 0; j < TAGS; j++) begin
      list_offset[j] = TAG_BITS'(j) - u_tracker.u_free_list.rd_ptr;
      list_live[j]   = (FREE_W'(list_offset[j]) < u_tracker.free_count) ||
                       (u_tracker.free_count == FREE_W'(TAGS));
    end
  end

  always_comb begin
    if (started && rst_n) begin
      // Allocated and freed exactly once
      if (alloc_fire) begin
        assert (!owned[tag.alloc_tag]);
        assert (!u_tracker.quarantine[tag.alloc_tag] && !u_tracker.flush_wait[tag.alloc_tag]);
        assert (!timed_out[tag.alloc_tag[TAG_BITS-1:0]]);
      end
      if (u_tracker.sel_valid) begin
        assert (owned[u_tracker.sel_tag]);
      end
      assert (owned == u_tracker.inflight);
      assert (ones(held) + u_tracker.free_count == FREE_W'(TAGS));
      assert (ones(owned) <= FREE_W'(IN_FLIGHT));
      assert (ones(u_tracker.inflight) == FREE_W'(u_tracker.inflight_count));

      // Strengthening for induction
      assert (timed_out == u_tracker.quarantine);
      assert ((u_tracker.pend & ~u_tracker.inflight) == '0);
      assert ((u_tracker.live & ~u_tracker.inflight) == '0);
      assert ((u_tracker.timer_on & ~u_tracker.live) == '0);
      assert ((final_pending & u_tracker.live) == '0);
      assert ((u_tracker.flush_wait & u_tracker.inflight) == '0);
      assert (!u_tracker.cur_alive || u_tracker.live[u_tracker.cur_tag]);
      assert ((hold & ~held) == '0);
      assert (u_tracker.u_free_list.wr_ptr ==
              TAG_BITS'(u_tracker.u_free_list.rd_ptr + TAG_BITS'(u_tracker.free_count)));
      assert (!u_tracker.cur_alive || (u_tracker.cur_status == REL_OK) || u_tracker.cur_finish);
      for (int i = 0; i < TAGS; i++) begin
        if (u_tracker.pend[i] && (u_tracker.pend_status[i] != REL_OK)) begin
          assert (u_tracker.pend_last[i]);
        end
      end
      for (int j = 0; j < TAGS; j++) begin
        if (list_live[j]) begin
          assert (!held[u_tracker.u_free_list.slot[j]]);
          for (int k = j + 1; k < TAGS; k++) begin
            if (list_live[k]) begin
              assert (u_tracker.u_free_list.slot[j] != u_tracker.u_free_list.slot[k]);
            end
          end
        end
      end
    end
  end

  // ===========================================================================
  // Ring lines of each request
  // ===========================================================================
  // Lines still to be written follow from the lower address and the bytes
  // still expected, lines written but not released lie between rel_from and
  // next_line, and the whole request spans at most 33 lines.
  localparam int LINE_W = RING_LINE_W;
  localparam logic [LINE_W-1:0] MAX_SPAN = LINE_W'(33);

  function automatic logic [LINE_W-1:0] span(input logic [6:0] lower, input logic [MRD_BYTES_W-1:0] bytes);
    return LINE_W'((11'(lower[3:0]) + 11'(bytes) + 11'd15) >> 4);
  endfunction

  always_comb begin
    if (started && rst_n) begin
      for (int i = 0; i < TAGS; i++) begin
        if (u_tracker.inflight[i]) begin
          assert (LINE_W'(u_tracker.end_line[i] - u_tracker.rel_from[i]) <= MAX_SPAN);
          assert (LINE_W'(u_tracker.next_line[i] - u_tracker.rel_from[i]) <=
                  LINE_W'(u_tracker.end_line[i] - u_tracker.rel_from[i]));
          assert (u_tracker.pend[i] == (u_tracker.next_line[i] != u_tracker.rel_from[i]));
          if (u_tracker.live[i]) begin
            assert ((u_tracker.remain[i] != '0) && (u_tracker.remain[i] <= MRD_BYTES_W'(512)));
            assert (LINE_W'(u_tracker.end_line[i] - u_tracker.next_line[i]) ==
                    span(u_tracker.lower[i], u_tracker.remain[i]));
          end else begin
            assert (u_tracker.next_line[i] == u_tracker.end_line[i]);
          end
        end
      end
      if (u_tracker.cur_alive && u_tracker.cur_header_ok) begin
        if (u_tracker.cur_finish) begin
          assert (u_tracker.cur_next_line == u_tracker.end_line[u_tracker.cur_tag]);
        end else begin
          assert ((u_tracker.cur_remain != '0) && (u_tracker.cur_lower[3:0] == '0));
          assert (LINE_W'(u_tracker.cur_next_line - u_tracker.next_line[u_tracker.cur_tag]) != '0);
          assert (LINE_W'(u_tracker.end_line[u_tracker.cur_tag] - u_tracker.cur_next_line) ==
                  span(u_tracker.cur_lower, u_tracker.cur_remain));
          assert (u_tracker.cur_remain < u_tracker.remain[u_tracker.cur_tag]);
        end
      end
    end
  end

`ifdef SND_FV_COVER
  // ===========================================================================
  // Reach of the reduced pool
  // ===========================================================================
  // Values that came back through quarantine at a link down or through a
  // flush, and the pool cycle
  tag_vec_t from_quarantine;
  tag_vec_t from_flush;
  logic     was_full;
  logic     drained_after_full;
  logic     was_dry;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      from_quarantine    <= '0;
      from_flush         <= '0;
      was_full           <= 1'b0;
      drained_after_full <= 1'b0;
      was_dry            <= 1'b0;
    end else begin
      from_quarantine <= from_quarantine | (link_up ? '0 : u_tracker.quarantine);
      from_flush      <= from_flush | u_tracker.flush_wait;
      if (alloc_fire) begin
        from_quarantine[tag.alloc_tag[TAG_BITS-1:0]] <= 1'b0;
        from_flush[tag.alloc_tag[TAG_BITS-1:0]]      <= 1'b0;
      end
      if (u_tracker.free_count == '0) begin
        was_full <= 1'b1;
      end
      if (was_full && (u_tracker.free_count == FREE_W'(TAGS))) begin
        drained_after_full <= 1'b1;
      end
      if (u_tracker.quarantine == '1) begin
        was_dry <= 1'b1;
      end
    end
  end

  always_comb begin
    if (started && rst_n) begin
      cover (u_tracker.free_count == '0);
      cover ((u_tracker.free_count == '0) && (u_tracker.quarantine != '0) && (u_tracker.inflight_count == IN_FLIGHT));
      cover (alloc_fire && from_quarantine[tag.alloc_tag[TAG_BITS-1:0]]);
      cover (alloc_fire && from_flush[tag.alloc_tag[TAG_BITS-1:0]]);
      cover (drained_after_full);
      cover (drained_after_full && (u_tracker.free_count == '0));
      cover ((u_tracker.quarantine == '1) && err.err[ERR_HOST_STALL]);
      cover (alloc_fire && was_dry);
      cover (u_tracker.unexpected && u_tracker.live[u_tracker.e_tag] && !u_tracker.timer_on[u_tracker.e_tag]);
      cover (u_tracker.acc_valid && rcb_128 && !u_tracker.acc_finish && (u_tracker.e_lower == 7'h40));
    end
  end

`endif
endmodule
