// =============================================================================
// snd_rx_check_fv.sv
// Proof harness of one receive checker
// =============================================================================

module snd_rx_check_fv
  import snd_pkg::*;
  import snd_rx_pkg::*;
#(
  // Reduced posted buffer
  parameter int POST_HDRS   = 4,
  parameter int POST_HALVES = 32
) (
  input logic                  clk,
  input logic                  rst_n,

  // Modes and port state
  input mps_e                  mps,
  input logic                  ro_en,
  input logic                  ido_en,
  input logic                  link_up,
  input logic                  active,
  input logic                  flush,

  // Receive stream
  input logic                  rx_valid,
  input logic                  rx_sop,
  input logic                  rx_eop,
  input logic [TLP_HDR_W-1:0]  rx_hdr,
  input logic [TLP_DATA_W-1:0] rx_data,
  input logic [TLP_KEEP_W-1:0] rx_keep,

  // Posted and non-posted consumers
  input logic                  post_ready,
  input logic                  post_rd_en,
  input logic [PRX_HALF_W-1:0] post_rd_half,
  input logic                  post_free,
  input logic                  np_free,
  input logic [SEQ_W-1:0]      retired,

  // Free header for the decoder facts
  input logic [TLP_HDR_W-1:0]  any_hdr,
  input mps_e                  any_mps
);

  localparam int PORT   = 0;
  localparam int                   SLOT_W = $clog2(POST_HDRS) + 1;
  localparam int                   PH_W   = $clog2(POST_HDRS) + 1;
  localparam int                   PD_W   = $clog2(POST_HALVES) + 1;
  localparam logic [FC_HDR_W-1:0]  PH_ADV = FC_HDR_W'(POST_HDRS);
  localparam logic [FC_DATA_W-1:0] PD_ADV = FC_DATA_W'(POST_HALVES);

  snd_cfg_if   cfg ();
  snd_ctl_if   ctl ();
  snd_tlp_if   rx ();
  snd_rxc_if   rxc ();
  snd_np_if    np ();
  snd_post_if  post ();
  snd_fence_if fence ();
  snd_err_if   err ();

  logic [FC_HDR_W-1:0]  fc_ph_alloc;
  logic [FC_DATA_W-1:0] fc_pd_alloc;
  logic [FC_HDR_W-1:0]  fc_nph_alloc;
  logic [FC_DATA_W-1:0] fc_npd_alloc;
  logic                 idle;

  // ===========================================================================
  // Modes and port state
  // ===========================================================================
  always_comb begin
    cfg.port              = '0;
    cfg.port[PORT].mps    = mps;
    cfg.port[PORT].ro_en  = ro_en;
    cfg.port[PORT].ido_en = ido_en;
    cfg.glb               = '0;
    cfg.tick              = 1'b0;
  end

  assign ctl.link_up = link_up;
  assign ctl.active  = active;
  assign ctl.gate    = !active;
  assign ctl.flush   = flush;

  // ===========================================================================
  // Stream and consumers
  // ===========================================================================
  assign rx.valid      = rx_valid;
  assign rx.sop        = rx_sop;
  assign rx.eop        = rx_eop;
  assign rx.hdr        = rx_hdr;
  assign rx.data       = rx_data;
  assign rx.keep       = rx_keep;

  assign post.ready    = post_ready;
  assign post.rd_en    = post_rd_en;
  assign post.rd_half  = post_rd_half;
  assign post.free     = post_free;
  assign np.free       = np_free;
  assign fence.retired = retired;

  snd_rx_check #(
    .PORT        (PORT),
    .POST_HDRS   (POST_HDRS),
    .POST_HALVES (POST_HALVES)
  ) u_rx (
    .clk          (clk),
    .rst_n        (rst_n),
    .cfg          (cfg),
    .ctl          (ctl),
    .rx           (rx),
    .rxc          (rxc),
    .np           (np),
    .post         (post),
    .fence        (fence),
    .fc_ph_alloc  (fc_ph_alloc),
    .fc_pd_alloc  (fc_pd_alloc),
    .fc_nph_alloc (fc_nph_alloc),
    .fc_npd_alloc (fc_npd_alloc),
    .err          (err),
    .idle         (idle)
  );

  // ===========================================================================
  // Environment
  // ===========================================================================
  // The link model frames TLPs. The memory
  // side frees only TLPs it has been shown, and returns NPH only for requests
  // it was handed. The containment unit pulses flush as the port leaves
  // NORMAL, is NORMAL only with the link up, and brings the link back only
  // after the drain has freed every released TLP and request.
  logic                 started = 1'b0;
  logic                 rx_open;
  logic                 active_q;
  logic                 link_up_q;
  logic                 link_up_qq;
  logic [SLOT_W-1:0]    shown;
  logic [FC_HDR_W-1:0]  np_out;

  always_ff @(posedge clk) begin
    started <= 1'b1;

    if (!rst_n) begin
      rx_open   <= 1'b0;
      active_q   <= 1'b0;
      link_up_q  <= 1'b0;
      link_up_qq <= 1'b0;
      shown     <= '0;
      np_out    <= '0;
    end else begin
      if (rx_valid && rx.ready) begin
        rx_open <= !rx_eop;
      end else if (!link_up) begin
        rx_open <= 1'b0;
      end
      active_q  <= active;
      link_up_q  <= link_up;
      link_up_qq <= link_up_q;
      shown     <= shown + SLOT_W'(post.valid && post_ready) - SLOT_W'(post_free);
      np_out    <= np_out + FC_HDR_W'(np.valid) - FC_HDR_W'(np_free);
    end
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
    if (!rst_n) begin
      assume (!active && !flush && !link_up);
    end else begin
      assume (!(rx_valid && rx_sop && rx_open));
      assume (!(rx_valid && !rx_sop && !rx_open));
      assume (!post_free || (shown != '0));
      assume (!np_free || (np_out != '0));
      assume (flush == (active_q && !active));
      if (active) begin
        assume (link_up);
      end
      if (link_up && !link_up_q) begin
        assume (!link_up_qq && !post.valid && (shown == '0) && (np_out == '0));
      end
    end
  end

  // ===========================================================================
  // Decoder facts
  // ===========================================================================
  // Proved here on a free header, and taken as given for the decoder in the
  // pipeline, which the window proof cuts out to keep induction fast.
  function automatic logic decode_ok(input rx_decode_t decode);
    return (decode.posted_fc == (decode.kind inside {KIND_WRITE, KIND_INTX, KIND_ERR_MSG,
                                                     KIND_MSG})) &&
           (decode.np_fc == (decode.kind == KIND_REQUEST)) &&
           (decode.payload_dw <= PAYLOAD_DW_W'(1024)) &&
           (decode.data_credits == FC_DATA_W'((decode.payload_dw + 2'd3) >> 2)) &&
           ((decode.kind != KIND_INTX) || decode.hdr_bad || (decode.payload_dw == '0));
  endfunction

  rx_decode_t any_decode;

  snd_rx_decode u_any_decode (
    .hdr    (any_hdr),
    .mps    (any_mps),
    .decode (any_decode)
  );

  always_comb begin
    assert (decode_ok(any_decode));
    assume (decode_ok(u_rx.pin_decode));
  end

  // ===========================================================================
  // Strengthening for induction
  // ===========================================================================
  // Credits counted at the first beat of the TLP still in the pipeline, the
  // occupied descriptor window and its payload halves.
  logic                 counted;
  logic [FC_HDR_W-1:0]  ph_pending;
  logic [FC_DATA_W-1:0] pd_pending;
  logic [FC_DATA_W-1:0] npd_pending;
  logic [SLOT_W-1:0]    window;
  logic [SLOT_W-1:0]    window_shown;

  assign counted      = u_rx.s1_open_q;
  assign ph_pending   = FC_HDR_W'(counted && u_rx.tlp.posted_fc);
  assign pd_pending   = (counted && u_rx.tlp.posted_fc) ? u_rx.tlp.data_credits : '0;
  assign npd_pending  = (counted && u_rx.tlp.np_fc) ? u_rx.tlp.data_credits : '0;
  assign window       = u_rx.u_post_buf.push_ptr - u_rx.u_post_buf.free_ptr;
  assign window_shown = u_rx.u_post_buf.show_ptr - u_rx.u_post_buf.free_ptr;

  // Payload halves as running totals. Each descriptor keeps the total pushed
  // up to its own end, so a push or a free touches one entry and the
  // occupancy never has to be summed.
  logic [FC_DATA_W-1:0] pushed_total;
  logic [FC_DATA_W-1:0] freed_total;
  logic [FC_DATA_W-1:0] end_total [POST_HDRS];
  logic [SLOT_W-2:0]    head;
  logic [SLOT_W-2:0]    tail;

  assign head = u_rx.u_post_buf.free_ptr[SLOT_W-2:0];
  assign tail = u_rx.u_post_buf.push_ptr[SLOT_W-2:0] - 1'b1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pushed_total <= '0;
      freed_total  <= '0;
    end else begin
      if (u_rx.post_push) begin
        pushed_total <= pushed_total + FC_DATA_W'(u_rx.push_halves);
      end
      if (u_rx.buf_free) begin
        freed_total <= freed_total + FC_DATA_W'(u_rx.free_halves);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (u_rx.post_push) begin
      end_total[u_rx.u_post_buf.push_ptr[SLOT_W-2:0]] <= pushed_total +
                                                         FC_DATA_W'(u_rx.push_halves);
    end
  end

  // The window invariants are proved on their own (rx_window) and taken as
  // given by the balance proof (rx_credits), so neither has to carry both
  // the payload sum and the credit counters.
`ifdef SND_FV_RX_BALANCE
  `define SND_FV_WINDOW assume
`else
  `define SND_FV_WINDOW assert
`endif

  always_comb begin
    if (started && rst_n) begin
      // Occupancy within the advertised credits
      `SND_FV_WINDOW (u_rx.ph_used <= PH_W'(POST_HDRS));
      `SND_FV_WINDOW (u_rx.pd_used <= PD_W'(POST_HALVES));
      `SND_FV_WINDOW (window <= SLOT_W'(POST_HDRS));
      `SND_FV_WINDOW (window_shown <= window);
      `SND_FV_WINDOW (window_shown == shown);
      `SND_FV_WINDOW (FC_DATA_W'(u_rx.pd_used) == pushed_total - freed_total);
      for (int i = 0; i < POST_HDRS; i++) begin
        if (((SLOT_W - 1)'(i) - head < (SLOT_W - 1)'(window)) || (window == SLOT_W'(POST_HDRS))) begin
          `SND_FV_WINDOW (end_total[i] - freed_total <= FC_DATA_W'(u_rx.pd_used));
          `SND_FV_WINDOW (end_total[i] - freed_total >= FC_DATA_W'(u_rx.u_post_buf.desc_halves[i]));
          if ((SLOT_W - 1)'(i) == head) begin
            `SND_FV_WINDOW (end_total[i] - FC_DATA_W'(u_rx.u_post_buf.desc_halves[i]) ==
                           freed_total);
          end else begin
            `SND_FV_WINDOW (end_total[i] - FC_DATA_W'(u_rx.u_post_buf.desc_halves[i]) ==
                           end_total[(SLOT_W - 1)'(i) - 1'b1]);
          end
        end
      end
      if (window != '0) begin
        `SND_FV_WINDOW (end_total[tail] == pushed_total);
      end else begin
        `SND_FV_WINDOW (pushed_total == freed_total);
      end

      // Class register and pipeline framing
      `SND_FV_WINDOW (decode_ok(u_rx.tlp));
      `SND_FV_WINDOW (rx_open == u_rx.pin_open_q);
      `SND_FV_WINDOW (link_up_q == u_rx.u_rx_check_chk.link_up_q);
      `SND_FV_WINDOW (!u_rx.s1_valid || link_up_q);
      `SND_FV_WINDOW (!u_rx.pin_open_q || link_up_q);
      `SND_FV_WINDOW (!u_rx.s1_open_q || link_up_q || link_up_qq);
      `SND_FV_WINDOW (!u_rx.s1_valid || (u_rx.s1_sop != u_rx.s1_open_q));
      if (!link_up_q) begin
        `SND_FV_WINDOW (u_rx.fc_ph_alloc == PH_ADV);
        `SND_FV_WINDOW (u_rx.fc_pd_alloc == PD_ADV);
        `SND_FV_WINDOW (u_rx.fc_nph_alloc == ADV_NPH);
        `SND_FV_WINDOW (u_rx.fc_npd_alloc == ADV_NPD);
        `SND_FV_WINDOW (u_rx.ph_rcvd == '0);
        `SND_FV_WINDOW (u_rx.pd_rcvd == '0);
        `SND_FV_WINDOW (u_rx.nph_rcvd == '0);
        `SND_FV_WINDOW (u_rx.npd_rcvd == '0);
      end
      if (link_up_q || !link_up_qq) begin
        `SND_FV_WINDOW (u_rx.pin_open_q == (u_rx.s1_valid ? !u_rx.s1_eop : u_rx.s1_open_q));
      end

      // Space checked at the first beat still holds
      if (counted && u_rx.store_q) begin
        `SND_FV_WINDOW ((u_rx.tlp.kind == KIND_WRITE) && !u_rx.over_q);
      end
      if (counted && u_rx.tlp.posted_fc && !u_rx.over_q) begin
        `SND_FV_WINDOW (u_rx.ph_used < PH_W'(POST_HDRS));
        `SND_FV_WINDOW (FC_DATA_W'(u_rx.pd_used) + u_rx.tlp.data_credits <= PD_ADV);
      end

`ifdef SND_FV_RX_BALANCE
      // Credits held by the partner, with the TLP counted but not yet ended
      if (link_up_q) begin
        assert (FC_HDR_W'(u_rx.fc_ph_alloc - u_rx.ph_rcvd + FC_HDR_W'(u_rx.ph_used) + ph_pending) ==
                PH_ADV);
        assert (FC_DATA_W'(u_rx.fc_pd_alloc - u_rx.pd_rcvd + FC_DATA_W'(u_rx.pd_used) + pd_pending) ==
                PD_ADV);
        assert (FC_DATA_W'(u_rx.fc_npd_alloc - u_rx.npd_rcvd + npd_pending) == ADV_NPD);
      end
`endif
    end
  end

`undef SND_FV_WINDOW

`ifdef SND_FV_COVER
  // ===========================================================================
  // Reach of the reduced buffer
  // ===========================================================================
  // Every header credit is taken, a TLP is refused for lack of credits or
  // space, and a stored write of several beats is released and freed.
  logic freed_write;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      freed_write <= 1'b0;
    end else if (u_rx.buf_free && (u_rx.free_halves >= PD_W'(4))) begin
      freed_write <= 1'b1;
    end
  end

  always_comb begin
    if (started && rst_n) begin
      cover (u_rx.ph_used == PH_W'(POST_HDRS));
      cover (link_up_q && (u_rx.ph_rcvd == u_rx.fc_ph_alloc));
      cover (u_rx.err.err[ERR_RX_OVERFLOW]);
      cover (freed_write && (u_rx.ph_used == '0) && link_up_q);
    end
  end
`endif

endmodule
