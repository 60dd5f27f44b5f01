// =============================================================================
// snd_ds_sched_chk.sv
// Handshake, ordering and credit assertions of the scheduler
// =============================================================================

module snd_ds_sched_chk
  import snd_pkg::*;
#(
    parameter  int                  P_DEPTH     = PQ_DEPTH,
    parameter  int                  NP_DEPTH    = NPQ_DEPTH,
    parameter  int                  P_LINES     = PQ_DATA_LINES,
    localparam int                  LPTR_W      = $clog2(P_LINES) + 1,
    localparam int                  DCNT_W      = $clog2(P_DEPTH + 1),
    localparam int                  NCNT_W      = $clog2(NP_DEPTH + 1),
    localparam int                  OWED_W      = 6,
    localparam int                  SH_DEPTH    = 2 * NP_DEPTH,
    localparam int                  SH_PTR_W    = $clog2(SH_DEPTH),
    localparam int                  SH_CNT_W    = $clog2(SH_DEPTH + 1),
    localparam int                  PO_DEPTH    = 2 * P_DEPTH,
    localparam int                  PO_PTR_W    = $clog2(PO_DEPTH),
    localparam logic [         4:0] MAX_P_BEATS = 5'd16,
    localparam logic [SH_CNT_W-1:0] NPQ_FULL    = SH_CNT_W'(NP_DEPTH),
    localparam logic [  LPTR_W-1:0] ALL_LINES   = LPTR_W'(P_LINES)
) (
    input logic clk,
    input logic rst_n,

    input logic active,
    input logic flush,
    input logic link_up,
    input logic ro_en,

    // Transmit stream
    input logic                  tx_valid,
    input logic                  tx_ready,
    input logic                  tx_sop,
    input logic                  tx_eop,
    input logic [ TLP_HDR_W-1:0] tx_hdr,
    input logic [TLP_DATA_W-1:0] tx_data,
    input logic [TLP_KEEP_W-1:0] tx_keep,

    // Posted requests
    input logic                  p_valid,
    input logic                  p_ready,
    input logic                  p_sop,
    input logic                  p_eop,
    input logic [ TLP_HDR_W-1:0] p_hdr,
    input logic [TLP_DATA_W-1:0] p_data,
    input logic [TLP_KEEP_W-1:0] p_keep,

    // Non-posted requests
    input logic                  np_valid,
    input logic                  np_ready,
    input logic                  np_sop,
    input logic                  np_eop,
    input logic [ TLP_HDR_W-1:0] np_hdr,
    input logic [TLP_DATA_W-1:0] np_data,
    input logic [TLP_KEEP_W-1:0] np_keep,

    // Completions
    input logic                  cpl_valid,
    input logic                  cpl_ready,
    input logic                  cpl_sop,
    input logic                  cpl_eop,
    input logic [ TLP_HDR_W-1:0] cpl_hdr,
    input logic [TLP_DATA_W-1:0] cpl_data,
    input logic [TLP_KEEP_W-1:0] cpl_keep,

    // Partner credit limits
    input logic [ FC_TYPES-1:0] fc_inf,
    input logic [ FC_HDR_W-1:0] fc_ph_limit,
    input logic [FC_DATA_W-1:0] fc_pd_limit,
    input logic [ FC_HDR_W-1:0] fc_nph_limit,
    input logic [FC_DATA_W-1:0] fc_npd_limit,
    input logic [ FC_HDR_W-1:0] fc_cplh_limit,
    input logic [FC_DATA_W-1:0] fc_cpld_limit,

    input logic             txnp_valid,
    input logic [TAG_W-1:0] txnp_tag,

    // Internal queues
    input logic              desc_push,
    input logic              desc_pop,
    input logic [DCNT_W-1:0] desc_count,
    input logic              line_read,
    input logic [LPTR_W-1:0] lines_used,
    input logic              pbuf_push,
    input logic              pbuf_push_ready,
    input logic              pbuf_pop,
    input logic              npq_push,
    input logic              npq_pop,
    input logic [NCNT_W-1:0] npq_count
);

  // ===========================================================================
  // TLP classes and credits
  // ===========================================================================
  function automatic logic is_posted(input logic [TLP_HDR_W-1:0] hdr);
    return hdr_fmt_type(hdr) inside {FT_MWR32, FT_MWR64};
  endfunction

  function automatic logic is_cpl(input logic [TLP_HDR_W-1:0] hdr);
    return hdr_fmt_type(hdr) inside {FT_CPL, FT_CPLD, FT_CPLLK, FT_CPLDLK};
  endfunction

  function automatic logic [FC_DATA_W-1:0] payload_credits(input logic [TLP_HDR_W-1:0] hdr);
    logic [FC_DATA_W-1:0] dws;
    if (!hdr[DW0+30]) begin
      return '0;
    end
    dws = (hdr[DW0+:10] == 10'd0) ? FC_DATA_W'(1024) : FC_DATA_W'(hdr[DW0+:10]);
    return (dws + 12'd3) >> 2;
  endfunction

  function automatic logic [OWED_W-1:0] sat_dec(input logic [OWED_W-1:0] value, input logic dec);
    return (dec && (value != '0)) ? value - 1'b1 : value;
  endfunction

  // ===========================================================================
  // Events
  // ===========================================================================
  logic tx_hs;
  logic p_hs;
  logic np_hs;
  logic cpl_hs;
  logic tx_sop_hs;
  logic p_sent;
  logic np_sent;
  logic cpl_sent;
  logic held_p;
  logic held_np;

  assign tx_hs     = tx_valid && tx_ready;
  assign p_hs      = p_valid && p_ready;
  assign np_hs     = np_valid && np_ready;
  assign cpl_hs    = cpl_valid && cpl_ready;
  assign tx_sop_hs = tx_hs && tx_sop;
  assign p_sent    = tx_sop_hs && is_posted(tx_hdr);
  assign cpl_sent  = tx_sop_hs && is_cpl(tx_hdr);
  assign np_sent   = tx_sop_hs && !is_posted(tx_hdr) && !is_cpl(tx_hdr);
  assign held_p    = tx_valid && !tx_ready && tx_sop && is_posted(tx_hdr);
  assign held_np   = tx_valid && !tx_ready && tx_sop && !is_posted(tx_hdr) && !is_cpl(tx_hdr);

  // ===========================================================================
  // Posted TLPs owed to TX
  // ===========================================================================
  // A posted TLP is enqueued at its eop unless a flush or an inactive port
  // was seen from its sop to its eop. A flush discards every enqueued TLP
  // whose first beat is not yet presented on TX.
  logic              p_busy;
  logic              p_bad;
  logic              p_enq;
  logic [       4:0] p_beats;
  logic [OWED_W-1:0] p_owed;

  assign p_enq = p_hs && p_eop && !(flush || !active || (p_bad && !p_sop));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      p_busy  <= 1'b0;
      p_bad   <= 1'b0;
      p_beats <= '0;
      p_owed  <= '0;
    end else begin
      if (p_hs) begin
        p_busy  <= !p_eop;
        p_bad   <= !p_eop && ((p_bad && !p_sop) || flush || !active);
        p_beats <= p_sop ? 5'd1 : p_beats + 1'b1;
      end else if (p_busy && (flush || !active)) begin
        p_bad <= 1'b1;
      end

      if (!link_up) begin
        p_owed <= '0;
      end else if (flush) begin
        p_owed <= OWED_W'(held_p);
      end else begin
        p_owed <= p_owed + OWED_W'(p_enq) - OWED_W'(p_sent);
      end
    end
  end

  // ===========================================================================
  // Headers of the posted TLPs owed to TX
  // ===========================================================================
  // Kept in queue order, so a posted TLP that passes another or leaves with
  // a changed header is caught. The TLP held on TX at a flush is the oldest.
  logic [TLP_HDR_W-1:0] po_hdr      [PO_DEPTH];
  logic [TLP_HDR_W-1:0] p_first_hdr;
  logic [ PO_PTR_W-1:0] po_rd;
  logic [ PO_PTR_W-1:0] po_wr;
  logic                 p_order_ok;

  assign p_order_ok = (p_owed != '0) && (tx_hdr == po_hdr[po_rd]);

  always_ff @(posedge clk) begin
    if (p_hs && p_sop) begin
      p_first_hdr <= p_hdr;
    end
    if (p_enq) begin
      po_hdr[po_wr] <= p_sop ? p_hdr : p_first_hdr;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      po_rd <= '0;
      po_wr <= '0;
    end else if (!link_up) begin
      po_rd <= po_rd + PO_PTR_W'(p_sent);
      po_wr <= po_rd + PO_PTR_W'(p_sent);
    end else if (flush) begin
      po_rd <= po_rd + PO_PTR_W'(p_sent);
      po_wr <= po_rd + PO_PTR_W'(p_sent) + PO_PTR_W'(held_p);
    end else begin
      po_rd <= po_rd + PO_PTR_W'(p_sent);
      po_wr <= po_wr + PO_PTR_W'(p_enq);
    end
  end

  // ===========================================================================
  // Posted TLPs ahead of each queued NP
  // ===========================================================================
  // One more than the queue, for the NP held in the TX register
  logic [   OWED_W-1:0] sh_ahead    [SH_DEPTH];
  logic [TLP_HDR_W-1:0] sh_hdr      [SH_DEPTH];
  logic [ SH_PTR_W-1:0] sh_rd;
  logic [ SH_PTR_W-1:0] sh_wr;
  logic [ SH_CNT_W-1:0] sh_count;
  logic                 np_enq;
  logic [   OWED_W-1:0] ahead_now;
  logic                 np_order_ok;

  assign np_enq      = np_hs && active && !flush;
  assign ahead_now   = p_owed - OWED_W'(p_sent);
  assign np_order_ok = (sh_count != '0) && (sh_ahead[sh_rd] == '0) && (tx_hdr == sh_hdr[sh_rd]);

  always_ff @(posedge clk) begin
    if (np_enq) begin
      sh_hdr[sh_wr] <= np_hdr;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sh_rd    <= '0;
      sh_wr    <= '0;
      sh_count <= '0;
    end else begin
      for (int i = 0; i < SH_DEPTH; i++) begin
        sh_ahead[i] <= sat_dec(sh_ahead[i], p_sent);
      end
      if (np_enq) begin
        sh_ahead[sh_wr] <= ahead_now;
      end

      if (!link_up) begin
        sh_rd    <= sh_rd + SH_PTR_W'(np_sent);
        sh_wr    <= sh_rd + SH_PTR_W'(np_sent);
        sh_count <= '0;
      end else if (flush) begin
        // Only an NP already presented on TX survives a flush
        sh_rd    <= sh_rd + SH_PTR_W'(np_sent);
        sh_wr    <= sh_rd + SH_PTR_W'(np_sent) + SH_PTR_W'(held_np);
        sh_count <= SH_CNT_W'(held_np);
      end else begin
        sh_rd    <= sh_rd + SH_PTR_W'(np_sent);
        sh_wr    <= sh_wr + SH_PTR_W'(np_enq);
        sh_count <= sh_count + SH_CNT_W'(np_enq) - SH_CNT_W'(np_sent);
      end
    end
  end

  // ===========================================================================
  // Posted TLPs ahead of the completion at the input and on TX
  // ===========================================================================
  logic                 cin_valid;
  logic [   OWED_W-1:0] cin_ahead;
  logic [   OWED_W-1:0] cin_now;
  logic                 cout_valid;
  logic [   OWED_W-1:0] cout_ahead;
  logic                 cout_relaxed;
  logic [TLP_HDR_W-1:0] cout_hdr;
  logic                 cpl_in_tlp;
  logic                 cpl_queued;
  logic                 cpl_order_ok;

  // A completion taken by an inactive or flushed port is dropped, not queued
  assign cpl_queued   = cpl_hs && cpl_sop && active && !flush;
  assign cin_now      = cin_valid ? sat_dec(cin_ahead, p_sent) : ahead_now;
  assign cpl_order_ok = cout_valid && ((cout_ahead == '0) || cout_relaxed) && (tx_hdr == cout_hdr);

  always_ff @(posedge clk) begin
    if (cpl_queued) begin
      cout_hdr <= cpl_hdr;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cin_valid    <= 1'b0;
      cin_ahead    <= '0;
      cout_valid   <= 1'b0;
      cout_ahead   <= '0;
      cout_relaxed <= 1'b0;
      cpl_in_tlp   <= 1'b0;
    end else begin
      if (cpl_hs) begin
        cpl_in_tlp <= !cpl_eop;
      end

      // Discarded posted TLPs no longer hold a waiting completion
      if (cpl_valid && cpl_sop && !cpl_hs) begin
        cin_valid <= 1'b1;
        cin_ahead <= (flush && (cin_now > OWED_W'(held_p))) ? OWED_W'(held_p) : cin_now;
      end else begin
        cin_valid <= 1'b0;
      end

      if (!link_up) begin
        cout_valid <= 1'b0;
      end else if (cpl_queued) begin
        cout_valid   <= 1'b1;
        cout_ahead   <= cin_now;
        cout_relaxed <= hdr_ro(cpl_hdr) && ro_en;
      end else if (cpl_sent) begin
        cout_valid <= 1'b0;
      end else begin
        cout_ahead <= sat_dec(cout_ahead, p_sent);
      end
    end
  end

  // ===========================================================================
  // Credits consumed on TX
  // ===========================================================================
  logic [ FC_HDR_W-1:0] used_h    [3];
  logic [FC_DATA_W-1:0] used_d    [3];
  logic [          1:0] tx_class;
  logic [FC_DATA_W-1:0] tx_need;
  logic                 link_up_q;
  logic                 credit_ok;
  logic                 h_ok;
  logic                 d_ok;
  logic [ FC_HDR_W-1:0] lim_h;
  logic [FC_DATA_W-1:0] lim_d;
  logic                 inf_h;
  logic                 inf_d;

  always_comb begin
    tx_class = is_posted(tx_hdr) ? 2'd0 : (is_cpl(tx_hdr) ? 2'd2 : 2'd1);
    tx_need  = payload_credits(tx_hdr);
    case (tx_class)
      2'd0: begin
        lim_h = fc_ph_limit;
        lim_d = fc_pd_limit;
        inf_h = fc_inf[FC_PH];
        inf_d = fc_inf[FC_PD];
      end
      2'd1: begin
        lim_h = fc_nph_limit;
        lim_d = fc_npd_limit;
        inf_h = fc_inf[FC_NPH];
        inf_d = fc_inf[FC_NPD];
      end
      default: begin
        lim_h = fc_cplh_limit;
        lim_d = fc_cpld_limit;
        inf_h = fc_inf[FC_CPLH];
        inf_d = fc_inf[FC_CPLD];
      end
    endcase
    h_ok      = inf_h || fc_hdr_ok(lim_h, used_h[tx_class], FC_HDR_W'(1));
    d_ok      = inf_d || fc_data_ok(lim_d, used_d[tx_class], tx_need);
    credit_ok = h_ok && d_ok;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || (link_up && !link_up_q)) begin
      for (int i = 0; i < 3; i++) begin
        used_h[i] <= '0;
        used_d[i] <= '0;
      end
    end else if (tx_sop_hs) begin
      used_h[tx_class] <= used_h[tx_class] + 1'b1;
      used_d[tx_class] <= used_d[tx_class] + tx_need;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      link_up_q <= 1'b0;
    end else begin
      link_up_q <= link_up;
    end
  end

  // ===========================================================================
  // TX framing state
  // ===========================================================================
  logic tx_in_tlp;

  always_ff @(posedge clk) begin
    if (!rst_n || !link_up) begin
      tx_in_tlp <= 1'b0;
    end else if (tx_hs) begin
      tx_in_tlp <= !tx_eop;
    end
  end

`ifndef FORMAL
  // ===========================================================================
  // Handshakes
  // ===========================================================================
  // A held beat may be withdrawn only after a cycle with the link down
  a_tx_hold :
  assert property (@(posedge clk) disable iff (!rst_n) tx_valid && !tx_ready |=> (!tx_valid && !$past(
      link_up
  )) || (tx_valid && $stable(
      tx_sop
  ) && $stable(
      tx_eop
  ) && $stable(
      tx_data
  ) && $stable(
      tx_keep
  ) && (!tx_sop || $stable(
      tx_hdr
  ))));

  a_p_hold :
  assert property (@(posedge clk) disable iff (!rst_n) p_valid && !p_ready |=> p_valid && $stable(
      p_sop
  ) && $stable(
      p_eop
  ) && $stable(
      p_data
  ) && $stable(
      p_keep
  ) && (!p_sop || $stable(
      p_hdr
  )));

  a_np_hold :
  assert property (@(posedge clk) disable iff (!rst_n) np_valid && !np_ready |=> np_valid && $stable(
      np_hdr
  ) && $stable(
      np_data
  ) && $stable(
      np_keep
  ));

  a_cpl_hold :
  assert property (@(posedge clk) disable iff (!rst_n) cpl_valid && !cpl_ready |=> cpl_valid && $stable(
      cpl_sop
  ) && $stable(
      cpl_eop
  ) && $stable(
      cpl_data
  ) && $stable(
      cpl_keep
  ) && (!cpl_sop || $stable(
      cpl_hdr
  )));

  // Sources keep their framing
  a_np_single :
  assert property (@(posedge clk) disable iff (!rst_n)
    np_valid |-> np_sop && np_eop && ((np_keep & 4'b1110) == '0));

  a_p_sop :
  assert property (@(posedge clk) disable iff (!rst_n) p_valid |-> p_sop == !p_busy);

  a_p_length :
  assert property (@(posedge clk) disable iff (!rst_n) p_hs && !p_sop |-> p_beats < MAX_P_BEATS);

  a_cpl_no_gap :
  assert property (@(posedge clk) disable iff (!rst_n) cpl_hs && !cpl_eop |=> cpl_valid);

  a_cpl_sop :
  assert property (@(posedge clk) disable iff (!rst_n) cpl_valid |-> cpl_sop == !cpl_in_tlp);

  // ===========================================================================
  // TX framing
  // ===========================================================================
  a_tx_no_gap :
  assert property (@(posedge clk) disable iff (!rst_n) tx_hs && !tx_eop && link_up |=> tx_valid);

  a_tx_sop :
  assert property (@(posedge clk) disable iff (!rst_n) tx_valid |-> tx_sop == !tx_in_tlp);

  a_tx_inactive :
  assert property (@(posedge clk) disable iff (!rst_n)
    !active && !(tx_valid && !tx_ready) |=> !(tx_valid && tx_sop));

  a_txnp :
  assert property (@(posedge clk) disable iff (!rst_n) txnp_valid == np_sent);

  a_txnp_tag :
  assert property (@(posedge clk) disable iff (!rst_n) txnp_valid |-> txnp_tag == tx_hdr[DW1+8+:TAG_W]);

  // ===========================================================================
  // Queue contents
  // ===========================================================================
  // Counted from the source handshakes, so a queue that takes an entry or a
  // line beyond its size, or yields one it never took, breaks a bound below.
  // Lines are held by the TLP in assembly, then committed in the RAM, then
  // read out to the two-line prefetch buffer.
  localparam int QCNT_W = LPTR_W + 1;
  localparam logic [QCNT_W-1:0] PBUF_LINES = QCNT_W'(2);

  logic              p_kept;
  logic [QCNT_W-1:0] lines_asm;
  logic [QCNT_W-1:0] lines_ram;
  logic [QCNT_W-1:0] lines_out;
  logic              line_read_q;
  logic [QCNT_W-1:0] desc_held;
  logic [QCNT_W-1:0] npq_held;

  assign p_kept = p_hs && !(flush || !active || (p_bad && !p_sop));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lines_asm   <= '0;
      lines_ram   <= '0;
      lines_out   <= '0;
      line_read_q <= 1'b0;
      desc_held   <= '0;
      npq_held    <= '0;
    end else begin
      if (flush || !active || (p_kept && p_eop)) begin
        lines_asm <= '0;
      end else if (p_kept) begin
        lines_asm <= lines_asm + 1'b1;
      end

      lines_ram   <= lines_ram + (p_enq ? lines_asm + 1'b1 : '0) - QCNT_W'(line_read);
      lines_out   <= lines_out + QCNT_W'(line_read) - QCNT_W'(pbuf_pop);
      line_read_q <= line_read;
      desc_held   <= desc_held + QCNT_W'(p_enq) - QCNT_W'(desc_pop);

      if (flush) begin
        npq_held <= '0;
      end else begin
        npq_held <= npq_held + QCNT_W'(np_enq) - QCNT_W'(npq_pop);
      end
    end
  end

  // Posted descriptors
  a_desc_push :
  assert property (@(posedge clk) disable iff (!rst_n) desc_push == p_enq);
  a_desc_over :
  assert property (@(posedge clk) disable iff (!rst_n) desc_held <= QCNT_W'(P_DEPTH));
  a_desc_under :
  assert property (@(posedge clk) disable iff (!rst_n) desc_pop |-> desc_held != '0);
  a_desc_count :
  assert property (@(posedge clk) disable iff (!rst_n) QCNT_W'(desc_count) == desc_held);

  // Posted data lines, read only once committed
  a_line_over :
  assert property (@(posedge clk) disable iff (!rst_n) lines_asm + lines_ram <= QCNT_W'(ALL_LINES));
  a_line_count :
  assert property (@(posedge clk) disable iff (!rst_n) QCNT_W'(lines_used) == lines_asm + lines_ram);
  a_line_committed :
  assert property (@(posedge clk) disable iff (!rst_n) line_read |-> lines_ram != '0);
  a_pbuf_over :
  assert property (@(posedge clk) disable iff (!rst_n) pbuf_push |-> pbuf_push_ready);
  a_pbuf_depth :
  assert property (@(posedge clk) disable iff (!rst_n) lines_out <= PBUF_LINES);
  a_pbuf_under :
  assert property (@(posedge clk) disable iff (!rst_n) pbuf_pop |-> lines_out > QCNT_W'(line_read_q));

  // Non-posted queue, emptied by a flush
  a_npq_push :
  assert property (@(posedge clk) disable iff (!rst_n) npq_push == np_enq);
  a_npq_over :
  assert property (@(posedge clk) disable iff (!rst_n) npq_held <= QCNT_W'(NP_DEPTH));
  a_npq_under :
  assert property (@(posedge clk) disable iff (!rst_n) npq_pop |-> npq_held != '0);
  a_npq_count :
  assert property (@(posedge clk) disable iff (!rst_n) QCNT_W'(npq_count) == npq_held);

  a_shadow_over :
  assert property (@(posedge clk) disable iff (!rst_n) np_enq |-> sh_count <= NPQ_FULL);

  // ===========================================================================
  // Ordering and credits
  // ===========================================================================
  a_p_enqueued :
  assert property (@(posedge clk) disable iff (!rst_n) p_sent |-> p_owed != '0);
  a_p_order :
  assert property (@(posedge clk) disable iff (!rst_n) p_sent |-> p_order_ok);
  a_np_order :
  assert property (@(posedge clk) disable iff (!rst_n) np_sent |-> np_order_ok);
  a_cpl_order :
  assert property (@(posedge clk) disable iff (!rst_n) cpl_sent |-> cpl_order_ok);
  a_cpl_one :
  assert property (@(posedge clk) disable iff (!rst_n) cpl_queued |-> !cout_valid || cpl_sent);
  a_credit :
  assert property (@(posedge clk) disable iff (!rst_n) tx_sop_hs |-> credit_ok);

`else
  // ===========================================================================
  // Immediate forms for SymbiYosys
  // ===========================================================================
  // Sources behave as their interfaces require, the partner only raises its
  // limits, and the link state holds through the run.
  localparam logic [FC_HDR_W-1:0] HDR_STEP = 8'd1;
  localparam logic [FC_DATA_W-1:0] DATA_STEP = 12'd16;
  localparam logic [FC_DATA_W-1:0] NPD_STEP = 12'd1;

  logic                 f_past;
  logic                 f_first = 1'b1;
  logic [ FC_HDR_W-1:0] f_ph_prev;
  logic [FC_DATA_W-1:0] f_pd_prev;
  logic [ FC_HDR_W-1:0] f_nph_prev;
  logic [FC_DATA_W-1:0] f_npd_prev;
  logic [ FC_HDR_W-1:0] f_cplh_prev;
  logic [FC_DATA_W-1:0] f_cpld_prev;
  logic [ FC_HDR_W-1:0] f_ph_step;
  logic [FC_DATA_W-1:0] f_pd_step;
  logic [ FC_HDR_W-1:0] f_nph_step;
  logic [FC_DATA_W-1:0] f_npd_step;
  logic [ FC_HDR_W-1:0] f_cplh_step;
  logic [FC_DATA_W-1:0] f_cpld_step;

  always_ff @(posedge clk) begin
    f_past      <= rst_n;
    f_first     <= 1'b0;
    f_ph_prev   <= fc_ph_limit;
    f_pd_prev   <= fc_pd_limit;
    f_nph_prev  <= fc_nph_limit;
    f_npd_prev  <= fc_npd_limit;
    f_cplh_prev <= fc_cplh_limit;
    f_cpld_prev <= fc_cpld_limit;
  end

  assign f_ph_step   = fc_ph_limit - f_ph_prev;
  assign f_pd_step   = fc_pd_limit - f_pd_prev;
  assign f_nph_step  = fc_nph_limit - f_nph_prev;
  assign f_npd_step  = fc_npd_limit - f_npd_prev;
  assign f_cplh_step = fc_cplh_limit - f_cplh_prev;
  assign f_cpld_step = fc_cpld_limit - f_cpld_prev;

  always_comb begin
    if (f_first) begin
      assume (!rst_n);
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n && f_past) begin
      if ($past(p_valid && !p_ready)) begin
        assume (p_valid && (p_sop == $past(p_sop)) && (p_eop == $past(p_eop)) &&
                (!p_sop || (p_hdr == $past(p_hdr))));
      end
      if ($past(np_valid && !np_ready)) begin
        assume (np_valid && (np_hdr == $past(np_hdr)));
      end
      if ($past(cpl_valid && !cpl_ready)) begin
        assume (cpl_valid && (cpl_sop == $past(cpl_sop)) && (cpl_eop == $past(cpl_eop)) &&
                (!cpl_sop || (cpl_hdr == $past(cpl_hdr))));
      end
      if ($past(cpl_hs && !cpl_eop)) begin
        assume (cpl_valid);
      end
      assume (link_up == $past(link_up));
      assume (fc_inf == $past(fc_inf));
      assume ((f_ph_step <= HDR_STEP) && (f_pd_step <= DATA_STEP));
      assume ((f_nph_step <= HDR_STEP) && (f_npd_step <= NPD_STEP));
      assume ((f_cplh_step <= HDR_STEP) && (f_cpld_step <= DATA_STEP));
    end
  end

  // The partner never advertises more than half the counter range unused
  always_comb begin
    assume (fc_hdr_ok(fc_ph_limit, used_h[0], '0) && fc_data_ok(fc_pd_limit, used_d[0], '0));
    assume (fc_hdr_ok(fc_nph_limit, used_h[1], '0) && fc_data_ok(fc_npd_limit, used_d[1], '0));
    assume (fc_hdr_ok(fc_cplh_limit, used_h[2], '0) && fc_data_ok(fc_cpld_limit, used_d[2], '0));
  end

  always_comb begin
    if (p_valid && p_sop) begin
      assume (is_posted(p_hdr));
    end
    if (p_valid) begin
      assume ((p_sop == !p_busy) && (p_sop || (p_beats < MAX_P_BEATS)));
    end
    if (np_valid) begin
      assume (np_sop && np_eop && !is_posted(np_hdr) && !is_cpl(np_hdr));
    end
    if (cpl_valid) begin
      assume ((cpl_sop == !cpl_in_tlp) && (!cpl_sop || is_cpl(cpl_hdr)));
    end
  end

  // Ordering and credit invariants
  always_ff @(posedge clk) begin
    if (rst_n) begin
      assert (!np_sent || np_order_ok);
      assert (!cpl_sent || cpl_order_ok);
      assert (!p_sent || (p_owed != '0));
      assert (!p_sent || p_order_ok);
      assert (!tx_sop_hs || credit_ok);
    end
  end
`endif

endmodule

bind snd_ds_sched snd_ds_sched_chk #(
    .P_DEPTH (P_DEPTH),
    .NP_DEPTH(NP_DEPTH),
    .P_LINES (P_DATA_LINES)
) u_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .active         (ctl.active),
    .flush          (ctl.flush),
    .link_up        (ctl.link_up),
    .ro_en          (cfg.port[PORT].ro_en),
    .tx_valid       (tx.valid),
    .tx_ready       (tx.ready),
    .tx_sop         (tx.sop),
    .tx_eop         (tx.eop),
    .tx_hdr         (tx.hdr),
    .tx_data        (tx.data),
    .tx_keep        (tx.keep),
    .p_valid        (p_req.valid),
    .p_ready        (p_req.ready),
    .p_sop          (p_req.sop),
    .p_eop          (p_req.eop),
    .p_hdr          (p_req.hdr),
    .p_data         (p_req.data),
    .p_keep         (p_req.keep),
    .np_valid       (np_req.valid),
    .np_ready       (np_req.ready),
    .np_sop         (np_req.sop),
    .np_eop         (np_req.eop),
    .np_hdr         (np_req.hdr),
    .np_data        (np_req.data),
    .np_keep        (np_req.keep),
    .cpl_valid      (cpl.valid),
    .cpl_ready      (cpl.ready),
    .cpl_sop        (cpl.sop),
    .cpl_eop        (cpl.eop),
    .cpl_hdr        (cpl.hdr),
    .cpl_data       (cpl.data),
    .cpl_keep       (cpl.keep),
    .fc_inf         (fc_inf),
    .fc_ph_limit    (fc_ph_limit),
    .fc_pd_limit    (fc_pd_limit),
    .fc_nph_limit   (fc_nph_limit),
    .fc_npd_limit   (fc_npd_limit),
    .fc_cplh_limit  (fc_cplh_limit),
    .fc_cpld_limit  (fc_cpld_limit),
    .txnp_valid     (txnp.valid),
    .txnp_tag       (txnp.tag),
    .desc_push      (u_pq.commit),
    .desc_pop       (u_pq.desc_pop),
    .desc_count     (u_pq.desc_count),
    .line_read      (u_pq.rd_issue),
    .lines_used     (u_pq.lines_used),
    .pbuf_push      (u_pq.rd_pending),
    .pbuf_push_ready(u_pq.pbuf_count != 2'd2),
    .pbuf_pop       (u_pq.pbuf_pop),
    .npq_push       (np_push),
    .npq_pop        (np_take),
    .npq_count      (np_count)
);
