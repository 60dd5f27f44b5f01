// =============================================================================
// snd_cpl_tracker_eq.sv
// Equivalence miter of the tracker and a mutant copy
// =============================================================================

module snd_cpl_tracker_eq
  import snd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Modes and port state
    input logic [      15:0] req_id,
    input logic              rcb_128,
    input logic              crs_vis,
    input logic [CTO_W-1:0]  cto_us,
    input logic              tick,
    input logic              link_up,
    input logic              active,
    input logic              flush,

    // Allocation and ring read
    input logic                   alloc_valid,
    input logic                   alloc_cfg,
    input logic                   alloc_write,
    input logic                   alloc_vid,
    input logic [   RT_IDX_W-1:0] alloc_entry,
    input logic [RING_LINE_W-1:0] alloc_line,
    input logic [MRD_BYTES_W-1:0] alloc_bytes,
    input logic [            6:0] alloc_lower,
    input logic                   ring_rd_en,
    input logic [RING_LINE_W-1:0] ring_rd_line,

    // Checked completions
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

    // Timer start and fence
    input logic             txnp_valid,
    input logic [TAG_W-1:0] txnp_tag,
    input logic [SEQ_W-1:0] retired
);

  localparam int PORT = 0;

  // ===========================================================================
  // Shared inputs
  // ===========================================================================
  snd_cfg_if   cfg ();
  snd_ctl_if   ctl ();
  snd_rxc_if   rxc ();
  snd_txnp_if  txnp ();
  snd_fence_if fence ();

  always_comb begin
    cfg.port               = '0;
    cfg.port[PORT].req_id  = req_id;
    cfg.port[PORT].rcb     = rcb_128 ? RCB_128 : RCB_64;
    cfg.port[PORT].crs_vis = crs_vis;
    cfg.port[PORT].cto_us  = cto_us;
    cfg.glb                = '0;
    cfg.tick               = tick;
  end

  assign ctl.link_up     = link_up;
  assign ctl.active      = active;
  assign ctl.gate        = !active;
  assign ctl.flush       = flush;

  assign rxc.valid       = rxc_valid;
  assign rxc.sop         = rxc_sop;
  assign rxc.eop         = rxc_eop;
  assign rxc.hdr         = rxc_hdr;
  assign rxc.data        = rxc_data;
  assign rxc.keep        = rxc_keep;
  assign rxc.bad         = rxc_bad;
  assign rxc.poison      = rxc_poison;
  assign rxc.stamp       = rxc_stamp;
  assign rxc.no_wait     = rxc_no_wait;
  assign rxc.busy        = rxc_busy;

  assign txnp.valid      = txnp_valid;
  assign txnp.tag        = txnp_tag;
  assign fence.retired   = retired;

  // ===========================================================================
  // Original and mutant
  // ===========================================================================
  snd_tag_if tag_gold ();
  snd_tag_if tag_gate ();
  snd_err_if err_gold ();
  snd_err_if err_gate ();
  logic      idle_gold;
  logic      idle_gate;

  assign tag_gold.alloc_valid  = alloc_valid;
  assign tag_gold.alloc_cfg    = alloc_cfg;
  assign tag_gold.alloc_write  = alloc_write;
  assign tag_gold.alloc_vid    = alloc_vid;
  assign tag_gold.alloc_entry  = alloc_entry;
  assign tag_gold.alloc_line   = alloc_line;
  assign tag_gold.alloc_bytes  = alloc_bytes;
  assign tag_gold.alloc_lower  = alloc_lower;
  assign tag_gold.ring_rd_en   = ring_rd_en;
  assign tag_gold.ring_rd_line = ring_rd_line;

  assign tag_gate.alloc_valid  = alloc_valid;
  assign tag_gate.alloc_cfg    = alloc_cfg;
  assign tag_gate.alloc_write  = alloc_write;
  assign tag_gate.alloc_vid    = alloc_vid;
  assign tag_gate.alloc_entry  = alloc_entry;
  assign tag_gate.alloc_line   = alloc_line;
  assign tag_gate.alloc_bytes  = alloc_bytes;
  assign tag_gate.alloc_lower  = alloc_lower;
  assign tag_gate.ring_rd_en   = ring_rd_en;
  assign tag_gate.ring_rd_line = ring_rd_line;

  snd_cpl_tracker #(
      .PORT(PORT)
  ) u_gold (
      .clk  (clk),
      .rst_n(rst_n),
      .cfg  (cfg),
      .ctl  (ctl),
      .tag  (tag_gold),
      .rxc  (rxc),
      .txnp (txnp),
      .fence(fence),
      .err  (err_gold),
      .idle (idle_gold)
  );

  snd_cpl_tracker_mutant #(
      .PORT(PORT)
  ) u_gate (
      .clk  (clk),
      .rst_n(rst_n),
      .cfg  (cfg),
      .ctl  (ctl),
      .tag  (tag_gate),
      .rxc  (rxc),
      .txnp (txnp),
      .fence(fence),
      .err  (err_gate),
      .idle (idle_gate)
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
  // Equal outputs
  // ===========================================================================
  // The ring RAM is left out of both sides, so its write requests are compared
  // in place of its read data. Data fields count only with their valid.
  always_comb begin
    if (started) begin
      assert (tag_gold.alloc_ready == tag_gate.alloc_ready);
      assert (tag_gold.alloc_tag == tag_gate.alloc_tag);
      assert (tag_gold.rel_valid == tag_gate.rel_valid);
      assert (tag_gold.rel_entry == tag_gate.rel_entry);
      assert (tag_gold.rel_write == tag_gate.rel_write);
      assert (tag_gold.rel_status == tag_gate.rel_status);
      assert (tag_gold.rel_last == tag_gate.rel_last);
      assert (tag_gold.rel_line == tag_gate.rel_line);
      assert (tag_gold.rel_lines == tag_gate.rel_lines);
      assert (tag_gold.busy == tag_gate.busy);
      assert (err_gold.err == err_gate.err);
      assert (err_gold.hdr_valid == err_gate.hdr_valid);
      assert (idle_gold == idle_gate);
      assert (u_gold.ring_wr_en == u_gate.ring_wr_en);
      if (err_gold.hdr_valid) begin
        assert (err_gold.hdr == err_gate.hdr);
      end
      if (u_gold.ring_wr_en) begin
        assert (u_gold.ring_wr_line == u_gate.ring_wr_line);
        assert (u_gold.ring_wr_rot == u_gate.ring_wr_rot);
        assert (u_gold.ring_wr_keep == u_gate.ring_wr_keep);
        assert (u_gold.ring_wr_data == u_gate.ring_wr_data);
      end
    end
  end

`ifdef SND_EQ_INDUCT
  // ===========================================================================
  // Induction strengthening
  // ===========================================================================
  // Both sides hold the same state, except the byte counts of a tag that is
  // not live and the fields latched from the first beat of a completion that
  // will not be accepted. Every register is listed, so a missing one fails
  // the induction rather than weakening it.
  always_comb begin
    if (started) begin
      // A completion is looked up by its timer, which runs only while the tag
      // is live, so the byte count it reads is one that both sides share
      assert ((u_gold.timer_on & ~u_gold.live) == '0);

      assert (u_gold.tick_count == u_gate.tick_count);
      assert (u_gold.inflight == u_gate.inflight);
      assert (u_gold.live == u_gate.live);
      assert (u_gold.timer_on == u_gate.timer_on);
      assert (u_gold.quarantine == u_gate.quarantine);
      assert (u_gold.flush_wait == u_gate.flush_wait);
      assert (u_gold.pend == u_gate.pend);
      assert (u_gold.pend_met == u_gate.pend_met);
      assert (u_gold.pend_last == u_gate.pend_last);
      assert (u_gold.inflight_count == u_gate.inflight_count);
      assert (u_gold.is_cfg == u_gate.is_cfg);
      assert (u_gold.is_write == u_gate.is_write);
      assert (u_gold.is_vid == u_gate.is_vid);
      for (int i = 0; i < NUM_TAG_VALUES; i++) begin
        assert (u_gold.entry[i] == u_gate.entry[i]);
        assert (u_gold.lower[i] == u_gate.lower[i]);
        assert (u_gold.next_line[i] == u_gate.next_line[i]);
        assert (u_gold.end_line[i] == u_gate.end_line[i]);
        assert (u_gold.rel_from[i] == u_gate.rel_from[i]);
        assert (u_gold.deadline[i] == u_gate.deadline[i]);
        assert (u_gold.pend_status[i] == u_gate.pend_status[i]);
        assert (u_gold.pend_stamp[i] == u_gate.pend_stamp[i]);
        if (u_gold.live[i]) begin
          assert (u_gold.remain[i] == u_gate.remain[i]);
        end
        assert (u_gold.u_free_list.slot[i] == u_gate.u_free_list.slot[i]);
      end
      assert (u_gold.u_free_list.rd_ptr == u_gate.u_free_list.rd_ptr);
      assert (u_gold.u_free_list.wr_ptr == u_gate.u_free_list.wr_ptr);
      assert (u_gold.u_free_list.count == u_gate.u_free_list.count);
      assert (u_gold.u_free_list.held == u_gate.u_free_list.held);
      assert (u_gold.u_free_list.u_return_arb.last == u_gate.u_free_list.u_return_arb.last);
      assert (u_gold.u_rel_arb.last == u_gate.u_rel_arb.last);

      assert (u_gold.cur_alive == u_gate.cur_alive);
      assert (u_gold.cur_data_wr == u_gate.cur_data_wr);
      assert (u_gold.cur_tag == u_gate.cur_tag);
      assert (u_gold.cur_hdr == u_gate.cur_hdr);
      assert (u_gold.cur_finish == u_gate.cur_finish);
      assert (u_gold.cur_status == u_gate.cur_status);
      assert (u_gold.cur_next_line == u_gate.cur_next_line);
      assert (u_gold.cur_lower == u_gate.cur_lower);
      assert (u_gold.cur_rot == u_gate.cur_rot);
      assert (u_gold.cur_len == u_gate.cur_len);
      assert (u_gold.cur_beat_line == u_gate.cur_beat_line);
      assert (u_gold.cur_dw == u_gate.cur_dw);
      if (u_gold.cur_alive) begin
        assert (u_gold.cur_header_ok == u_gate.cur_header_ok);
        if (!u_gold.cur_finish) begin
          assert (u_gold.cur_remain == u_gate.cur_remain);
        end
      end

      assert (tag_gold.rel_valid == tag_gate.rel_valid);
      assert (err_gold.hdr == err_gate.hdr);
    end
  end
`endif

endmodule
