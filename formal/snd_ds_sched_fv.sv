// =============================================================================
// snd_ds_sched_fv.sv
// Proof harness of one downstream scheduler
// =============================================================================

module snd_ds_sched_fv
  import snd_pkg::*;
#(
  // Reduced queues
  parameter int P_DEPTH      = 2,
  parameter int P_DATA_LINES = 4,
  parameter int NP_DEPTH     = 2
) (
  input  logic                  clk,
  input  logic                  rst_n,

  // Modes and port state
  input  logic                  tick,
  input  logic                  ro_en,
  input  logic                  ido_en,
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

  // Free choice of the TLPs to follow
  input  logic                  watch_p,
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
    cfg.port[PORT].ido_en = ido_en;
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
    .PORT         (PORT),
    .P_DEPTH      (P_DEPTH),
    .P_DATA_LINES (P_DATA_LINES),
    .NP_DEPTH     (NP_DEPTH)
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
  // Transmit events
  // ===========================================================================
  localparam int OWED_W = $clog2(P_DEPTH + 2) + 1;
  localparam int WAIT_W = $clog2(NP_DEPTH + 2) + 1;

  logic tx_hs;
  logic tx_first;
  logic tx_held_first;
  logic p_sent;
  logic np_sent;
  logic cpl_sent;
  logic held_p;
  logic held_np;

  assign tx_hs         = tx.valid && tx.ready;
  assign tx_first      = tx_hs && tx.sop;
  assign tx_held_first = tx.valid && tx.sop && !tx.ready;
  assign p_sent        = tx_first && is_posted(tx.hdr);
  assign cpl_sent      = tx_first && is_cpl(tx.hdr);
  assign np_sent       = tx_first && !is_posted(tx.hdr) && !is_cpl(tx.hdr);
  assign held_p        = tx_held_first && is_posted(tx.hdr);
  assign held_np       = tx_held_first && !is_posted(tx.hdr) && !is_cpl(tx.hdr);

  function automatic logic [OWED_W-1:0] less_sent(input logic [OWED_W-1:0] count, input logic sent);
    return (sent && (count != '0)) ? count - 1'b1 : count;
  endfunction

  // ===========================================================================
  // Posted TLPs owed to TX
  // ===========================================================================
  // A posted TLP is owed from its last beat, unless a flush or an inactive
  // port met it, until its first beat is taken on TX. A flush discards every
  // owed TLP but the one held on TX, and a link down discards that one too.
  logic              p_bad;
  logic              p_hs;
  logic              p_queue;
  logic [OWED_W-1:0] p_owed;

  assign p_hs    = p_valid && p_req.ready;
  assign p_queue = p_hs && p_eop && active && !flush && !(p_bad && !p_sop);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      p_bad  <= 1'b0;
      p_owed <= '0;
    end else begin
      if (p_hs) begin
        p_bad <= !p_eop && ((p_bad && !p_sop) || flush || !active);
      end else if (p_open && (flush || !active)) begin
        p_bad <= 1'b1;
      end

      if (!link_up) begin
        p_owed <= '0;
      end else if (flush) begin
        p_owed <= OWED_W'(held_p);
      end else begin
        p_owed <= p_owed + OWED_W'(p_queue) - OWED_W'(p_sent);
      end
    end
  end

  // ===========================================================================
  // Followed posted TLP
  // ===========================================================================
  logic                 p_watch;
  logic [OWED_W-1:0]    p_ahead;
  logic [TLP_HDR_W-1:0] p_first_hdr;
  logic [TLP_HDR_W-1:0] p_watch_hdr;
  logic                 p_is_watched;

  assign p_is_watched = p_watch && (p_ahead == '0);

  always_ff @(posedge clk) begin
    if (p_hs && p_sop) begin
      p_first_hdr <= p_hdr;
    end
    if (!p_watch && p_queue && watch_p) begin
      p_watch_hdr <= p_sop ? p_hdr : p_first_hdr;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      p_watch <= 1'b0;
      p_ahead <= '0;
    end else if (p_watch) begin
      if (!link_up || (p_sent && p_is_watched)) begin
        p_watch <= 1'b0;
      end else if (flush) begin
        p_watch <= p_is_watched && held_p;
      end else if (p_sent) begin
        p_ahead <= p_ahead - 1'b1;
      end
    end else if (p_queue && watch_p) begin
      p_watch <= 1'b1;
      p_ahead <= p_owed - OWED_W'(p_sent);
    end
  end

  // ===========================================================================
  // Followed non-posted request
  // ===========================================================================
  // Requests queued and not sent, the followed request's place among them,
  // and the posted TLPs still owed that were queued before it.
  logic                 np_queue;
  logic [WAIT_W-1:0]    np_waiting;
  logic                 np_watch;
  logic [WAIT_W-1:0]    np_ahead;
  logic [OWED_W-1:0]    np_posted;
  logic [TLP_HDR_W-1:0] np_watch_hdr;
  logic                 np_is_watched;

  assign np_queue      = np_valid && np_req.ready && active && !flush;
  assign np_is_watched = np_watch && (np_ahead == '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      np_waiting <= '0;
      np_watch   <= 1'b0;
      np_ahead   <= '0;
      np_posted  <= '0;
    end else begin
      if (!link_up) begin
        np_waiting <= '0;
      end else if (flush) begin
        np_waiting <= WAIT_W'(held_np);
      end else begin
        np_waiting <= np_waiting + WAIT_W'(np_queue) - WAIT_W'(np_sent);
      end

      if (np_watch) begin
        if (!link_up || (np_sent && np_is_watched)) begin
          np_watch <= 1'b0;
        end else if (flush) begin
          np_watch <= np_is_watched && held_np;
        end else begin
          np_ahead  <= np_ahead - WAIT_W'(np_sent);
          np_posted <= less_sent(np_posted, p_sent);
        end
      end else if (np_queue && watch_np) begin
        np_watch  <= 1'b1;
        np_ahead  <= np_waiting - WAIT_W'(np_sent);
        np_posted <= p_owed - OWED_W'(p_sent);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!np_watch && np_queue && watch_np) begin
      np_watch_hdr <= np_hdr;
    end
  end

  // ===========================================================================
  // Followed completion
  // ===========================================================================
  // The posted TLPs ahead of a completion are those owed in the first cycle
  // it is presented.
  logic                 cpl_first;
  logic                 cpl_waiting_q;
  logic [OWED_W-1:0]    cpl_wait_posted;
  logic [OWED_W-1:0]    cpl_posted_now;
  logic                 cpl_queue;
  logic [WAIT_W-1:0]    cpl_pending;
  logic                 cpl_watch;
  logic [WAIT_W-1:0]    cpl_ahead;
  logic [OWED_W-1:0]    cpl_posted;
  logic                 cpl_relaxed;
  logic [TLP_HDR_W-1:0] cpl_watch_hdr;
  logic                 cpl_is_watched;

  assign cpl_first      = cpl_valid && cpl_sop && !cpl_waiting_q;
  assign cpl_posted_now = cpl_first ? p_owed - OWED_W'(p_sent) : less_sent(cpl_wait_posted, p_sent);
  assign cpl_queue      = cpl_valid && cpl.ready && cpl_sop && active && !flush;
  assign cpl_is_watched = cpl_watch && (cpl_ahead == '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cpl_waiting_q   <= 1'b0;
      cpl_wait_posted <= '0;
    end else begin
      cpl_waiting_q   <= cpl_valid && cpl_sop && !cpl.ready;
      cpl_wait_posted <= cpl_posted_now;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cpl_pending <= '0;
      cpl_watch   <= 1'b0;
      cpl_ahead   <= '0;
      cpl_posted  <= '0;
    end else begin
      if (!link_up) begin
        cpl_pending <= '0;
      end else begin
        cpl_pending <= cpl_pending + WAIT_W'(cpl_queue) - WAIT_W'(cpl_sent);
      end

      if (cpl_watch) begin
        if (!link_up || (cpl_sent && cpl_is_watched)) begin
          cpl_watch <= 1'b0;
        end else begin
          cpl_ahead  <= cpl_ahead - WAIT_W'(cpl_sent);
          cpl_posted <= less_sent(cpl_posted, p_sent);
        end
      end else if (cpl_queue && watch_cpl) begin
        cpl_watch  <= 1'b1;
        cpl_ahead  <= cpl_pending - WAIT_W'(cpl_sent);
        cpl_posted <= cpl_posted_now;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!cpl_watch && cpl_queue && watch_cpl) begin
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
  logic [2:0]           inf_h_q;
  logic [2:0]           inf_d_q;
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
  assign inf_h_q = {fc_inf_q[FC_CPLH], fc_inf_q[FC_NPH], fc_inf_q[FC_PH]};
  assign inf_d_q = {fc_inf_q[FC_CPLD], fc_inf_q[FC_NPD], fc_inf_q[FC_PD]};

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

`ifdef SND_FV_ORDER
  `define SND_FV_INDUCTION
`elsif SND_FV_CREDIT
  `define SND_FV_INDUCTION
`endif

`ifdef SND_FV_INDUCTION
  // ===========================================================================
  // Strengthening for induction
  // ===========================================================================
  // Harness counts against the scheduler's own queues. A posted TLP is owed
  // while its descriptor is queued and not marked for discard, or while its
  // first beat waits on TX. The followed request's stamp stands as many
  // posted TLPs ahead of the grant count as the harness still counts ahead
  // of it, less those a flush has marked for discard.
  localparam int DPTR_W = $clog2(P_DEPTH);
  localparam int NPTR_W = $clog2(NP_DEPTH);
  localparam int DESC_W = TLP_HDR_W + $clog2(P_DATA_LINES) + 1 + TLP_KEEP_W;
  localparam logic [1:0] CUR_CPL = 2'd2;

  logic                 out_first;
  logic [TLP_HDR_W-1:0] out_hdr;
  logic                 out_p;
  logic                 out_np;
  logic                 out_cpl;
  logic [OWED_W-1:0]    desc_count;
  logic [OWED_W-1:0]    disc_pending;
  logic [OWED_W-1:0]    live_p;
  logic [WAIT_W-1:0]    np_count;
  logic [DPTR_W-1:0]    desc_rd;
  logic [NPTR_W-1:0]    np_rd;
  logic [DPTR_W-1:0]    p_slot;
  logic [NPTR_W-1:0]    np_slot;
  logic [SEQ_W-1:0]     np_lead;
  logic [SEQ_W-1:0]     cpl_lead;
  logic [OWED_W-1:0]    np_beyond;
  logic [OWED_W-1:0]    cpl_beyond;
  logic [FC_HDR_W-1:0]  used_h_rtl [3];
  logic [FC_DATA_W-1:0] used_d_rtl [3];
  logic [2:0]           out_class;
  logic [FC_DATA_W-1:0] out_need;

  typedef logic [$clog2(2 * P_DEPTH)-1:0] chk_po_ptr_t;
  typedef logic [$clog2(2 * NP_DEPTH)-1:0] chk_sh_ptr_t;

  chk_sh_ptr_t          chk_slot;
  logic [NPTR_W-1:0]    entry;
  logic [SEQ_W-1:0]     entry_lead;

  function automatic logic [TLP_HDR_W-1:0] desc_hdr(input logic [DPTR_W-1:0] slot);
    return u_sched.u_pq.u_desc_fifo.mem[slot][DESC_W-1-:TLP_HDR_W];
  endfunction

  always_comb begin
    out_first    = u_sched.out_valid_q && u_sched.out_sop_q;
    out_hdr      = u_sched.out_hdr_q;
    out_np       = out_first && u_sched.out_np_q;
    out_p        = out_first && !u_sched.out_np_q && is_posted(out_hdr);
    out_cpl      = out_first && !u_sched.out_np_q && is_cpl(out_hdr);
    desc_count   = OWED_W'(u_sched.u_pq.desc_count);
    disc_pending = OWED_W'(u_sched.u_pq.disc_pending);
    live_p       = desc_count - disc_pending;
    np_count     = WAIT_W'(u_sched.u_npq.count);
    desc_rd      = u_sched.u_pq.u_desc_fifo.rd_ptr;
    np_rd        = u_sched.u_npq.rd_ptr;
    p_slot       = desc_rd + DPTR_W'(disc_pending + p_ahead - OWED_W'(out_p));
    np_slot      = np_rd + NPTR_W'(np_ahead - WAIT_W'(out_np));
    np_lead      = u_sched.u_npq.stamp_mem[np_slot] - u_sched.p_granted;
    cpl_lead     = u_sched.cpl_stamp_q - u_sched.p_granted;
    np_beyond    = (OWED_W'(np_lead) > disc_pending) ? OWED_W'(np_lead) - disc_pending : '0;
    cpl_beyond   = (OWED_W'(cpl_lead) > disc_pending) ? OWED_W'(cpl_lead) - disc_pending : '0;

    used_h_rtl   = '{u_sched.ph_used, u_sched.nph_used, u_sched.cplh_used};
    used_d_rtl   = '{u_sched.pd_used, u_sched.npd_used, u_sched.cpld_used};
    out_class    = {out_cpl, out_np, out_p};
    out_need     = data_need(out_hdr);
  end

  always_comb begin
    chk_slot   = '0;
    entry      = '0;
    entry_lead = '0;
    if (started && rst_n) begin
      // Port state and framing
      assert (link_up_q == u_sched.link_up_q);
      assert (link_up_q || !u_sched.out_valid_q);
      assert (p_open == u_sched.u_pq.asm_busy);
      assert (p_bad == u_sched.u_pq.asm_drop);
      assert (!p_bad || p_open);
      assert (cpl_open == ((u_sched.cur_q == CUR_CPL) || u_sched.cpl_sink_q));
      assert (!((u_sched.cur_q == CUR_CPL) && u_sched.cpl_sink_q));
      assert (u_sched.cur_q != 2'd3);
      if (out_first) begin
        assert (u_sched.out_np_q ? is_request(out_hdr) : (is_posted(out_hdr) || is_cpl(out_hdr)));
      end
      if (out_first && u_sched.out_np_q) begin
        assert (!hdr_has_data(out_hdr) || (hdr_length(out_hdr) == 10'd1));
      end

      // Registered flags of the completion fast path
      assert (u_sched.p_clear_q == (u_sched.p_enq == u_sched.p_granted));
      if (u_sched.cplh_room_q || u_sched.cpld_room_q) begin
        assert (link_up_q);
      end

      // Completion granted a cycle ahead, held unchanged since
      if (u_sched.cpl_go_q) begin
        assert (cpl_hold && cpl_sop_q && u_sched.cpl_seen_q);
        assert (active_q && link_up_q && (u_sched.cur_q != CUR_CPL));
      end

      // Queue classes
      if (p_open && !p_bad) begin
        assert (is_posted(u_sched.u_pq.asm_hdr));
        assert (u_sched.u_pq.asm_hdr == p_first_hdr);
      end
      assert (desc_count <= OWED_W'(P_DEPTH));
      assert (u_sched.u_pq.u_desc_fifo.wr_ptr == DPTR_W'(desc_rd + DPTR_W'(desc_count)));
      for (int k = 0; k < P_DEPTH; k++) begin
        if (OWED_W'(k) < desc_count) begin
          assert (is_posted(desc_hdr(desc_rd + DPTR_W'(k))));
        end
      end
      assert (np_count <= WAIT_W'(NP_DEPTH));
      assert (u_sched.u_npq.wr_ptr == NPTR_W'(np_rd + NPTR_W'(np_count)));
      for (int k = 0; k < NP_DEPTH; k++) begin
        if (WAIT_W'(k) < np_count) begin
          assert (is_request(u_sched.u_npq.hdr_mem[np_rd + NPTR_W'(k)]));
          assert (!hdr_has_data(u_sched.u_npq.hdr_mem[np_rd + NPTR_W'(k)]) ||
                  (hdr_length(u_sched.u_npq.hdr_mem[np_rd + NPTR_W'(k)]) == 10'd1));
        end
      end

`ifdef SND_FV_ORDER
      // Counts
      assert (disc_pending <= desc_count);
      assert (active_q || (disc_pending == desc_count));
      assert (active_q || (np_count == '0));
      assert (SEQ_W'(u_sched.p_enq - u_sched.p_granted) == SEQ_W'(desc_count));
      assert (p_owed == live_p + OWED_W'(out_p));
      assert (np_waiting == np_count + WAIT_W'(out_np));
      assert (cpl_pending == WAIT_W'(out_cpl));

      // Followed posted TLP
      if (p_watch) begin
        assert (p_ahead < p_owed);
        if (out_p && (p_ahead == '0)) begin
          assert (out_hdr == p_watch_hdr);
        end else begin
          assert (desc_hdr(p_slot) == p_watch_hdr);
        end
      end

      // Followed request
      if (np_watch) begin
        assert (np_ahead < np_waiting);
        if (out_np && (np_ahead == '0)) begin
          assert (out_hdr == np_watch_hdr);
          assert (np_posted == '0);
        end else begin
          assert (u_sched.u_npq.hdr_mem[np_slot] == np_watch_hdr);
          if (u_sched.u_npq.met[np_slot]) begin
            assert (np_posted <= OWED_W'(out_p));
          end else begin
            assert (np_lead <= SEQ_W'(desc_count));
            assert (OWED_W'(np_lead) >= disc_pending);
            assert (np_posted == np_beyond + OWED_W'(out_p));
          end
        end
      end

      // Completion at the input, and the followed one on TX
      if (u_sched.cpl_seen_q && !u_sched.cpl_met_q) begin
        assert (cpl_lead <= SEQ_W'(desc_count));
      end
      if (cpl_waiting_q) begin
        assert (u_sched.cpl_seen_q);
        if (u_sched.cpl_met_q) begin
          assert (cpl_wait_posted <= OWED_W'(out_p));
        end else begin
          assert (cpl_wait_posted <= cpl_beyond + OWED_W'(out_p));
        end
      end else if (u_sched.cpl_seen_q) begin
        assert (p_owed == OWED_W'(out_p));
      end
      if (cpl_watch) begin
        assert (cpl_ahead == '0);
        assert (out_cpl);
        assert (out_hdr == cpl_watch_hdr);
        assert (cpl_relaxed || (cpl_posted == '0));
      end
`endif

`ifdef SND_FV_CHK
      // Checker shadows against the harness counts and the queues
      assert (u_sched.u_chk.link_up_q == link_up_q);
      assert (u_sched.u_chk.p_busy == p_open);
      assert (u_sched.u_chk.p_bad == p_bad);
      assert (u_sched.u_chk.p_owed == 6'(p_owed));
      if (p_open) begin
        assert (u_sched.u_chk.p_first_hdr == p_first_hdr);
      end
      assert (u_sched.u_chk.po_wr == chk_po_ptr_t'(u_sched.u_chk.po_rd + chk_po_ptr_t'(p_owed)));
      for (int k = 0; k < P_DEPTH + 1; k++) begin
        if (OWED_W'(k) < p_owed) begin
          if (out_p && (k == 0)) begin
            assert (u_sched.u_chk.po_hdr[u_sched.u_chk.po_rd] == out_hdr);
          end else begin
            assert (u_sched.u_chk.po_hdr[chk_po_ptr_t'(u_sched.u_chk.po_rd + chk_po_ptr_t'(k))] ==
                    desc_hdr(desc_rd + DPTR_W'(disc_pending + OWED_W'(k) - OWED_W'(out_p))));
          end
        end
      end

      assert (WAIT_W'(u_sched.u_chk.sh_count) == np_waiting);
      assert (u_sched.u_chk.sh_wr == chk_sh_ptr_t'(u_sched.u_chk.sh_rd + chk_sh_ptr_t'(np_waiting)));
      for (int k = 0; k < NP_DEPTH + 1; k++) begin
        if (WAIT_W'(k) < np_waiting) begin
          chk_slot = u_sched.u_chk.sh_rd + chk_sh_ptr_t'(k);
          if (out_np && (k == 0)) begin
            assert (u_sched.u_chk.sh_hdr[chk_slot] == out_hdr);
            assert (u_sched.u_chk.sh_ahead[chk_slot] == '0);
          end else begin
            entry      = np_rd + NPTR_W'(WAIT_W'(k) - WAIT_W'(out_np));
            entry_lead = u_sched.u_npq.stamp_mem[entry] - u_sched.p_granted;
            assert (u_sched.u_chk.sh_hdr[chk_slot] == u_sched.u_npq.hdr_mem[entry]);
            if (u_sched.u_npq.met[entry]) begin
              assert (u_sched.u_chk.sh_ahead[chk_slot] <= 6'(out_p));
            end else begin
              assert (entry_lead <= SEQ_W'(desc_count));
              assert (OWED_W'(entry_lead) >= disc_pending);
              assert (u_sched.u_chk.sh_ahead[chk_slot] ==
                      6'(OWED_W'(entry_lead) - disc_pending + OWED_W'(out_p)));
            end
          end
        end
      end

      assert (u_sched.u_chk.cpl_in_tlp == cpl_open);
      assert (u_sched.u_chk.cin_valid == cpl_waiting_q);
      if (cpl_waiting_q) begin
        if (u_sched.cpl_met_q) begin
          assert (u_sched.u_chk.cin_ahead <= 6'(out_p));
        end else begin
          assert (u_sched.u_chk.cin_ahead <= 6'(cpl_beyond + OWED_W'(out_p)));
        end
      end
      assert (u_sched.u_chk.cout_valid == out_cpl);
      if (out_cpl) begin
        assert (u_sched.u_chk.cout_hdr == out_hdr);
        assert (u_sched.u_chk.cout_relaxed || (u_sched.u_chk.cout_ahead == '0));
      end

      for (int i = 0; i < 3; i++) begin
        assert (u_sched.u_chk.used_h[i] == used_h[i]);
        assert (u_sched.u_chk.used_d[i] == used_d[i]);
      end
`endif
`ifdef SND_FV_CREDIT
      // While the link stays up, a completion granted a cycle ahead still has
      // its credits and the registered room covers the largest completion
      if (u_sched.cpl_go_q && link_up) begin
        assert (u_sched.cplh_ok && u_sched.cpld_ok);
      end
      if (u_sched.cplh_room_q && link_up) begin
        assert (FC_HDR_W'(fc_cplh_limit - u_sched.cplh_used - 1'b1) <= FC_HDR_W'(1 << (FC_HDR_W - 1)));
      end
      if (u_sched.cpld_room_q && link_up) begin
        assert (FC_DATA_W'(fc_cpld_limit - u_sched.cpld_used - FC_DATA_W'(256)) <=
                FC_DATA_W'(1 << (FC_DATA_W - 1)));
      end

      // Consumed counts, with the TLP whose first beat waits on TX counted
      // by the scheduler only, and that TLP within the last limits
      if (link_up_q) begin
        for (int i = 0; i < 3; i++) begin
          assert (used_h_rtl[i] == used_h[i] + FC_HDR_W'(out_class[i]));
          assert (used_d_rtl[i] == used_d[i] + (out_class[i] ? out_need : '0));
          if (out_class[i] && !inf_h_q[i]) begin
            assert (FC_HDR_W'(limit_h_q[i] - used_h[i] - 1'b1) <= FC_HDR_W'(1 << (FC_HDR_W - 1)));
          end
          if (out_class[i] && !inf_d_q[i]) begin
            assert (FC_DATA_W'(limit_d_q[i] - used_d[i] - out_need) <= FC_DATA_W'(1 << (FC_DATA_W - 1)));
          end
        end
      end
`endif
    end
  end
`endif

`ifdef SND_FV_COVER
  // ===========================================================================
  // Reach of the reduced queues
  // ===========================================================================
  // The queues fill, drain again, and a followed request or completion
  // waits behind posted TLPs, so that a bounded run of this depth is known
  // to meet the full and waiting cases.
  logic np_behind;
  logic cpl_behind;
  logic p_filled;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      np_behind  <= 1'b0;
      cpl_behind <= 1'b0;
      p_filled   <= 1'b0;
    end else begin
      if (!np_watch && np_queue && watch_np) begin
        np_behind <= p_owed != '0;
      end
      if (!cpl_watch && cpl_queue && watch_cpl) begin
        cpl_behind <= (cpl_first ? p_owed : cpl_wait_posted) != '0;
      end
      if (u_sched.u_pq.desc_count == P_DEPTH) begin
        p_filled <= 1'b1;
      end
    end
  end

  always_comb begin
    if (started && rst_n) begin
      cover (u_sched.u_pq.desc_count == P_DEPTH);
      cover (u_sched.u_pq.lines_used == P_DATA_LINES);
      cover (u_sched.u_npq.count == NP_DEPTH);
      cover (p_filled && (p_owed == '0) && link_up && active);
      cover (np_sent && np_is_watched && np_behind);
      cover (cpl_sent && cpl_is_watched && cpl_behind && !cpl_relaxed);
      cover (cpl_sent && cpl_is_watched && cpl_relaxed && (cpl_posted != '0));
      cover (p_sent && p_is_watched && (p_owed > OWED_W'(1)));
    end
  end
`endif

  // ===========================================================================
  // Properties
  // ===========================================================================
  always_comb begin
    if (started && rst_n) begin
`ifdef SND_FV_ORDER
      // Posted TLPs leave in order, and no request or completion passes a
      // posted TLP queued before it
      assert (!p_sent || (p_owed != '0));
      if (p_sent && p_is_watched) begin
        assert (tx.hdr == p_watch_hdr);
      end
      if (np_sent && np_is_watched) begin
        assert (np_posted == '0);
        assert (tx.hdr == np_watch_hdr);
      end
      if (cpl_sent && cpl_is_watched) begin
        assert (cpl_relaxed || (cpl_posted == '0));
        assert (tx.hdr == cpl_watch_hdr);
      end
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

`undef SND_FV_INDUCTION

endmodule
