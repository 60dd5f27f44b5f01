// =============================================================================
// snd_ds_sched_fv.sv
// Proof harness of one downstream scheduler
// =============================================================================

module snd_ds_sched_fv
  import snd_pkg::*;
(
  input  logic                  clk,
  input  logic                  rst_n,

  // Modes and port state
  input  logic                  tick,
  input  logic                  ro_en,
  input  logic [CTO_W-1:0]      cto_us,
  input  logic                  link_up,
  input  logic                  active,
  input  logic                  flush,

  // Posted requests
  input  logic                  p_valid,
  input  logic                  p_sop,
  input  logic                  p_eop,
  input  logic [TLP_HDR_W-1:0]  p_hdr,
  input  logic [TLP_DATA_W-1:0] p_data,
  input  logic [TLP_KEEP_W-1:0] p_keep,

  // Non-posted requests
  input  logic                  np_valid,
  input  logic                  np_sop,
  input  logic                  np_eop,
  input  logic [TLP_HDR_W-1:0]  np_hdr,
  input  logic [TLP_DATA_W-1:0] np_data,
  input  logic [TLP_KEEP_W-1:0] np_keep,

  // Completions
  input  logic                  cpl_valid,
  input  logic                  cpl_sop,
  input  logic                  cpl_eop,
  input  logic [TLP_HDR_W-1:0]  cpl_hdr,
  input  logic [TLP_DATA_W-1:0] cpl_data,
  input  logic [TLP_KEEP_W-1:0] cpl_keep,

  // Transmit stream and partner limits
  input  logic                  tx_ready,
  input  logic [FC_TYPES-1:0]   fc_inf,
  input  logic [FC_HDR_W-1:0]   fc_ph_limit,
  input  logic [FC_DATA_W-1:0]  fc_pd_limit,
  input  logic [FC_HDR_W-1:0]   fc_nph_limit,
  input  logic [FC_DATA_W-1:0]  fc_npd_limit,
  input  logic [FC_HDR_W-1:0]   fc_cplh_limit,
  input  logic [FC_DATA_W-1:0]  fc_cpld_limit,

  // Free choice of the request and completion to follow
  input  logic                  watch_np,
  input  logic                  watch_cpl
);

  localparam int PORT = 0;

  snd_cfg_if  cfg ();
  snd_ctl_if  ctl ();
  snd_tlp_if  p_req ();
  snd_tlp_if  np_req ();
  snd_tlp_if  cpl ();
  snd_tlp_if  tx ();
  snd_txnp_if txnp ();
  snd_err_if  err ();

  logic idle;

  // ===========================================================================
  // Modes and port state
  // ===========================================================================
  always_comb begin
    cfg.port              = '0;
    cfg.port[PORT].ro_en  = ro_en;
    cfg.port[PORT].cto_us = cto_us;
    cfg.glb               = '0;
    cfg.tick              = tick;
  end

  assign ctl.link_up = link_up;
  assign ctl.active  = active;
  assign ctl.gate    = !active;
  assign ctl.flush   = flush;

  // ===========================================================================
  // Sources and sink
  // ===========================================================================
  assign p_req.valid  = p_valid;
  assign p_req.sop    = p_sop;
  assign p_req.eop    = p_eop;
  assign p_req.hdr    = p_hdr;
  assign p_req.data   = p_data;
  assign p_req.keep   = p_keep;

  assign np_req.valid = np_valid;
  assign np_req.sop   = np_sop;
  assign np_req.eop   = np_eop;
  assign np_req.hdr   = np_hdr;
  assign np_req.data  = np_data;
  assign np_req.keep  = np_keep;

  assign cpl.valid    = cpl_valid;
  assign cpl.sop      = cpl_sop;
  assign cpl.eop      = cpl_eop;
  assign cpl.hdr      = cpl_hdr;
  assign cpl.data     = cpl_data;
  assign cpl.keep     = cpl_keep;

  assign tx.ready     = tx_ready;

  snd_ds_sched #(
    .PORT (PORT)
  ) u_sched (
    .clk           (clk),
    .rst_n         (rst_n),
    .cfg           (cfg),
    .ctl           (ctl),
    .p_req         (p_req),
    .np_req        (np_req),
    .cpl           (cpl),
    .tx            (tx),
    .fc_inf        (fc_inf),
    .fc_ph_limit   (fc_ph_limit),
    .fc_pd_limit   (fc_pd_limit),
    .fc_nph_limit  (fc_nph_limit),
    .fc_npd_limit  (fc_npd_limit),
    .fc_cplh_limit (fc_cplh_limit),
    .fc_cpld_limit (fc_cpld_limit),
    .txnp          (txnp),
    .err           (err),
    .idle          (idle)
  );

  // ===========================================================================
  // Environment
  // ===========================================================================
  // Reset first. The containment unit pulses flush as the port leaves
  // NORMAL, is NORMAL only with the link up, and keeps the link down for at
  // least two cycles. Sources frame their TLPs within MPS and hold a
  // presented beat, and every queue entry has the class of its queue.
  localparam int CNT_W = SEQ_W;
  localparam logic [9:0] MPS_DWS = 10'd64;

  function automatic logic is_posted(input logic [TLP_HDR_W-1:0] hdr);
    return hdr_fmt_type(hdr) inside {FT_MWR32, FT_MWR64};
  endfunction

  function automatic logic is_cpl(input logic [TLP_HDR_W-1:0] hdr);
    return hdr_fmt_type(hdr) inside {FT_CPL, FT_CPLD};
  endfunction

  function automatic logic is_request(input logic [TLP_HDR_W-1:0] hdr);
    return hdr_fmt_type(hdr) inside {FT_MRD32, FT_MRD64, FT_CFGRD0, FT_CFGWR0, FT_CFGRD1,
                                     FT_CFGWR1};
  endfunction

  function automatic logic [FC_DATA_W-1:0] data_need(input logic [TLP_HDR_W-1:0] hdr);
    logic [10:0] dws;
    dws = (hdr_length(hdr) == '0) ? 11'd1024 : {1'b0, hdr_length(hdr)};
    return hdr_has_data(hdr) ? FC_DATA_W'((dws + 11'd3) >> 2) : '0;
  endfunction

  logic started = 1'b0;
  logic active_q;
  logic link_up_q;
  logic link_up_qq;
  logic p_open;
  logic cpl_open;
  logic p_hold;
  logic np_hold;
  logic cpl_hold;
  logic [TLP_HDR_W-1:0] p_hdr_q;
  logic [TLP_HDR_W-1:0] np_hdr_q;
  logic [TLP_HDR_W-1:0] cpl_hdr_q;
  logic p_sop_q;
  logic p_eop_q;
  logic cpl_sop_q;
  logic cpl_eop_q;

  always_ff @(posedge clk) begin
    started <= 1'b1;

    if (!rst_n) begin
      active_q   <= 1'b0;
      link_up_q  <= 1'b0;
      link_up_qq <= 1'b0;
      p_open    <= 1'b0;
      cpl_open  <= 1'b0;
      p_hold    <= 1'b0;
      np_hold   <= 1'b0;
      cpl_hold  <= 1'b0;
    end else begin
      active_q  <= active;
      link_up_q  <= link_up;
      link_up_qq <= link_up_q;
      if (p_valid && p_req.ready) begin
        p_open <= !p_eop;
      end
      if (cpl_valid && cpl.ready) begin
        cpl_open <= !cpl_eop;
      end
      p_hold   <= p_valid && !p_req.ready;
      np_hold  <= np_valid && !np_req.ready;
      cpl_hold <= cpl_valid && !cpl.ready;
    end

    p_hdr_q   <= p_hdr;
    np_hdr_q  <= np_hdr;
    cpl_hdr_q <= cpl_hdr;
    p_sop_q   <= p_sop;
    p_eop_q   <= p_eop;
    cpl_sop_q <= cpl_sop;
    cpl_eop_q <= cpl_eop;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
    if (!rst_n) begin
      assume (!active && !flush && !link_up);
    end else begin
      assume (flush == (active_q && !active));
      if (active) begin
        assume (link_up);
      end
      if (link_up && !link_up_q) begin
        assume (!link_up_qq);
      end

      // Framing and classes
      if (p_valid) begin
        assume (p_sop == !p_open);
        assume (!p_sop || (is_posted(p_hdr) && (hdr_length(p_hdr) != '0) &&
                           (hdr_length(p_hdr) <= MPS_DWS)));
      end
      if (np_valid) begin
        assume (np_sop && np_eop && is_request(np_hdr));
        assume (!hdr_has_data(np_hdr) || (hdr_length(np_hdr) == 10'd1));
      end
      if (cpl_valid) begin
        assume (cpl_sop == !cpl_open);
        assume (!cpl_sop || (is_cpl(cpl_hdr) && (!hdr_has_data(cpl_hdr) ||
                             ((hdr_length(cpl_hdr) != '0) && (hdr_length(cpl_hdr) <= MPS_DWS)))));
      end

      // Presented beats are held
      if (p_hold) begin
        assume (p_valid && (p_sop == p_sop_q) && (p_eop == p_eop_q) && (!p_sop || (p_hdr == p_hdr_q)));
      end
      if (np_hold) begin
        assume (np_valid && (np_hdr == np_hdr_q));
      end
      if (cpl_hold) begin
        assume (cpl_valid && (cpl_sop == cpl_sop_q) && (cpl_eop == cpl_eop_q) &&
                (!cpl_sop || (cpl_hdr == cpl_hdr_q)));
      end
    end
  end

  // ===========================================================================
  // Posted TLPs queued and done
  // ===========================================================================
  // A posted TLP is queued at its last beat unless a flush or an inactive
  // port met it. It is done when its first beat is taken on TX, when a
  // flush discards it before its first beat is presented, or at a link down.
  logic             tx_hs;
  logic             tx_first;
  logic             tx_held_first;
  logic             p_sent;
  logic             np_sent;
  logic             cpl_sent;
  logic             p_bad;
  logic             p_queue;
  logic             p_hs;
  logic [CNT_W-1:0] p_in;
  logic [CNT_W-1:0] p_done;

  assign tx_hs         = tx.valid && tx.ready;
  assign tx_first      = tx_hs && tx.sop;
  assign tx_held_first = tx.valid && tx.sop && !tx.ready;
  assign p_sent        = tx_first && is_posted(tx.hdr);
  assign cpl_sent      = tx_first && is_cpl(tx.hdr);
  assign np_sent       = tx_first && !is_posted(tx.hdr) && !is_cpl(tx.hdr);
  assign p_hs          = p_valid && p_req.ready;
  assign p_queue       = p_hs && p_eop && active && !flush && !(p_bad && !p_sop);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      p_bad  <= 1'b0;
      p_in   <= '0;
      p_done <= '0;
    end else begin
      if (p_hs) begin
        p_bad <= !p_eop && ((p_bad && !p_sop) || flush || !active);
      end else if (p_open && (flush || !active)) begin
        p_bad <= 1'b1;
      end

      p_in <= p_in + CNT_W'(p_queue);
      if (!link_up) begin
        p_done <= p_in;
      end else if (flush) begin
        p_done <= p_in - CNT_W'(tx_held_first && is_posted(tx.hdr));
      end else begin
        p_done <= p_done + CNT_W'(p_sent);
      end
    end
  end

  // ===========================================================================
  // Followed non-posted request
  // ===========================================================================
  logic                 np_queue;
  logic [CNT_W-1:0]     np_waiting;
  logic                 np_watch;
  logic [CNT_W-1:0]     np_ahead;
  logic [CNT_W-1:0]     np_stamp;
  logic [TLP_HDR_W-1:0] np_watch_hdr;
  logic                 np_is_watched;
  logic [CNT_W-1:0]     np_gap;

  assign np_queue      = np_valid && np_req.ready && active && !flush;
  assign np_is_watched = np_watch && (np_ahead == '0);
  assign np_gap        = p_done - np_stamp;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      np_waiting <= '0;
      np_watch   <= 1'b0;
      np_ahead   <= '0;
    end else begin
      if (!link_up) begin
        np_waiting <= '0;
      end else if (flush) begin
        np_waiting <= CNT_W'(tx_held_first && !is_posted(tx.hdr) && !is_cpl(tx.hdr));
      end else begin
        np_waiting <= np_waiting + CNT_W'(np_queue) - CNT_W'(np_sent);
      end

      if (np_watch) begin
        if (!link_up || (np_sent && np_is_watched)) begin
          np_watch <= 1'b0;
        end else if (flush) begin
          np_watch <= np_is_watched && tx_held_first && !is_posted(tx.hdr) && !is_cpl(tx.hdr);
        end else if (np_sent) begin
          np_ahead <= np_ahead - 1'b1;
        end
      end else if (np_queue && watch_np) begin
        np_watch <= 1'b1;
        np_ahead <= np_waiting - CNT_W'(np_sent);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!np_watch && np_queue && watch_np) begin
      np_stamp     <= p_in;
      np_watch_hdr <= np_hdr;
    end
  end

  // ===========================================================================
  // Followed completion
  // ===========================================================================
  logic                 cpl_first;
  logic                 cpl_waiting_q;
  logic [CNT_W-1:0]     cpl_seen_stamp;
  logic [CNT_W-1:0]     cpl_stamp_now;
  logic                 cpl_queue;
  logic [CNT_W-1:0]     cpl_pending;
  logic                 cpl_watch;
  logic [CNT_W-1:0]     cpl_ahead;
  logic [CNT_W-1:0]     cpl_stamp;
  logic                 cpl_relaxed;
  logic [TLP_HDR_W-1:0] cpl_watch_hdr;
  logic                 cpl_is_watched;
  logic [CNT_W-1:0]     cpl_gap;

  // Stamp at the first cycle a completion is presented
  assign cpl_first      = cpl_valid && cpl_sop && !cpl_waiting_q;
  assign cpl_stamp_now  = cpl_first ? p_in : cpl_seen_stamp;
  assign cpl_queue      = cpl_valid && cpl.ready && cpl_sop && active && !flush;
  assign cpl_is_watched = cpl_watch && (cpl_ahead == '0);
  assign cpl_gap        = p_done - cpl_stamp;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cpl_waiting_q <= 1'b0;
    end else begin
      cpl_waiting_q <= cpl_valid && cpl_sop && !cpl.ready;
    end
    if (cpl_first) begin
      cpl_seen_stamp <= p_in;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cpl_pending <= '0;
      cpl_watch   <= 1'b0;
      cpl_ahead   <= '0;
    end else begin
      if (!link_up) begin
        cpl_pending <= '0;
      end else begin
        cpl_pending <= cpl_pending + CNT_W'(cpl_queue) - CNT_W'(cpl_sent);
      end

      if (cpl_watch) begin
        if (!link_up || (cpl_sent && cpl_is_watched)) begin
          cpl_watch <= 1'b0;
        end else if (cpl_sent) begin
          cpl_ahead <= cpl_ahead - 1'b1;
        end
      end else if (cpl_queue && watch_cpl) begin
        cpl_watch <= 1'b1;
        cpl_ahead <= cpl_pending - CNT_W'(cpl_sent);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!cpl_watch && cpl_queue && watch_cpl) begin
      cpl_stamp     <= cpl_stamp_now;
      cpl_relaxed   <= hdr_ro(cpl_hdr) && ro_en;
      cpl_watch_hdr <= cpl_hdr;
    end
  end

  // ===========================================================================
  // Credits consumed on TX
  // ===========================================================================
  // The partner's limits never fall, and never stand more than half the
  // counter range beyond what it has received.
  logic [FC_HDR_W-1:0]  used_h [3];
  logic [FC_DATA_W-1:0] used_d [3];
  logic [FC_HDR_W-1:0]  limit_h [3];
  logic [FC_DATA_W-1:0] limit_d [3];
  logic [FC_HDR_W-1:0]  limit_h_q [3];
  logic [FC_DATA_W-1:0] limit_d_q [3];
  logic [2:0]           inf_h;
  logic [2:0]           inf_d;
  logic [FC_TYPES-1:0]  fc_inf_q;
  logic [1:0]           tx_class;
  logic [FC_DATA_W-1:0] tx_need;
  logic                 link_rise;
  logic [FC_HDR_W-1:0]  base_h [3];
  logic [FC_DATA_W-1:0] base_d [3];

  assign limit_h = '{fc_ph_limit, fc_nph_limit, fc_cplh_limit};
  assign limit_d = '{fc_pd_limit, fc_npd_limit, fc_cpld_limit};
  assign inf_h   = {fc_inf[FC_CPLH], fc_inf[FC_NPH], fc_inf[FC_PH]};
  assign inf_d   = {fc_inf[FC_CPLD], fc_inf[FC_NPD], fc_inf[FC_PD]};

  always_comb begin
    tx_class = is_posted(tx.hdr) ? 2'd0 : (is_cpl(tx.hdr) ? 2'd2 : 2'd1);
    tx_need  = data_need(tx.hdr);
  end

  // Counts restart at each port start, with any TLP taken in that cycle
  assign link_rise = link_up && !link_up_q;

  always_comb begin
    for (int i = 0; i < 3; i++) begin
      base_h[i] = link_rise ? '0 : used_h[i];
      base_d[i] = link_rise ? '0 : used_d[i];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < 3; i++) begin
        used_h[i] <= '0;
        used_d[i] <= '0;
      end
    end else begin
      for (int i = 0; i < 3; i++) begin
        used_h[i] <= base_h[i];
        used_d[i] <= base_d[i];
      end
      if (tx_first) begin
        used_h[tx_class] <= base_h[tx_class] + 1'b1;
        used_d[tx_class] <= base_d[tx_class] + tx_need;
      end
    end
    limit_h_q <= limit_h;
    limit_d_q <= limit_d;
    fc_inf_q  <= fc_inf;
  end

  always_comb begin
    if (rst_n && link_up) begin
      for (int i = 0; i < 3; i++) begin
        assume (FC_HDR_W'(limit_h[i] - base_h[i]) <= FC_HDR_W'(1 << (FC_HDR_W - 1)));
        assume (FC_DATA_W'(limit_d[i] - base_d[i]) <= FC_DATA_W'(1 << (FC_DATA_W - 1)));
        if (link_up_q) begin
          assume (FC_HDR_W'(limit_h[i] - base_h[i]) >= FC_HDR_W'(limit_h_q[i] - base_h[i]));
          assume (FC_DATA_W'(limit_d[i] - base_d[i]) >= FC_DATA_W'(limit_d_q[i] - base_d[i]));
        end
      end
      if (link_up_q) begin
        assume (fc_inf == fc_inf_q);
      end
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================
  always_comb begin
    if (started && rst_n) begin
`ifdef SND_FV_ORDER
      // No request or completion passes a posted TLP queued before it
      if (np_sent && np_is_watched) begin
        assert (!np_gap[CNT_W-1]);
        assert (tx.hdr == np_watch_hdr);
      end
      if (cpl_sent && cpl_is_watched) begin
        assert (cpl_relaxed || !cpl_gap[CNT_W-1]);
        assert (tx.hdr == cpl_watch_hdr);
      end
      assert (!p_sent || (p_in != p_done));
`endif
`ifdef SND_FV_CREDIT
      // Partner credits are never exceeded
      if (tx_first && link_up) begin
        assert (inf_h[tx_class] ||
                (FC_HDR_W'(limit_h[tx_class] - base_h[tx_class] - 1'b1) <=
                 FC_HDR_W'(1 << (FC_HDR_W - 1))));
        assert (inf_d[tx_class] ||
                (FC_DATA_W'(limit_d[tx_class] - base_d[tx_class] - tx_need) <=
                 FC_DATA_W'(1 << (FC_DATA_W - 1))));
      end
`endif
    end
  end

endmodule
