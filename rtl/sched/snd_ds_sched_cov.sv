// =============================================================================
// snd_ds_sched_cov.sv
// Transmit TLP type, credit hold and ordering cover points
// =============================================================================

module snd_ds_sched_cov
  import snd_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
    input logic                 tx_valid,
    input logic                 tx_ready,
    input logic                 tx_sop,
    input logic [TLP_HDR_W-1:0] tx_hdr,

    // Queue heads and credit checks
    input logic p_head_valid,
    input logic np_head_valid,
    input logic np_head_eligible,
    input logic cpl_head,
    input logic cpl_eligible,
    input logic cpl_met,
    input logic cpl_reached,
    input logic cpl_relaxed,
    input logic cpl_take,
    input logic ph_ok,
    input logic pd_ok,
    input logic nph_ok,
    input logic npd_ok,
    input logic cplh_ok,
    input logic cpld_ok,
    input logic np_full,
    input logic np_valid,
    input logic p_sink,
    input logic cpl_sink,
    input logic stall
);

  logic      tx_start;
  fmt_type_t tx_type;

  assign tx_start = tx_valid && tx_ready && tx_sop;
  assign tx_type  = hdr_fmt_type(tx_hdr);

  // ===========================================================================
  // TLP types sent
  // ===========================================================================
  c_tx_mwr32 :
  cover property (@(posedge clk) disable iff (!rst_n) tx_start && tx_type == FT_MWR32);

  c_tx_mwr64 :
  cover property (@(posedge clk) disable iff (!rst_n) tx_start && tx_type == FT_MWR64);

  c_tx_mrd32 :
  cover property (@(posedge clk) disable iff (!rst_n) tx_start && tx_type == FT_MRD32);

  c_tx_mrd64 :
  cover property (@(posedge clk) disable iff (!rst_n) tx_start && tx_type == FT_MRD64);

  c_tx_cfgrd0 :
  cover property (@(posedge clk) disable iff (!rst_n) tx_start && tx_type == FT_CFGRD0);

  c_tx_cfgwr0 :
  cover property (@(posedge clk) disable iff (!rst_n) tx_start && tx_type == FT_CFGWR0);

  c_tx_cfgrd1 :
  cover property (@(posedge clk) disable iff (!rst_n) tx_start && tx_type == FT_CFGRD1);

  c_tx_cfgwr1 :
  cover property (@(posedge clk) disable iff (!rst_n) tx_start && tx_type == FT_CFGWR1);

  c_tx_cpl :
  cover property (@(posedge clk) disable iff (!rst_n) tx_start && tx_type == FT_CPL);

  c_tx_cpld :
  cover property (@(posedge clk) disable iff (!rst_n) tx_start && tx_type == FT_CPLD);

  // ===========================================================================
  // Head held by one credit type
  // ===========================================================================
  c_hold_ph :
  cover property (@(posedge clk) disable iff (!rst_n) p_head_valid && !ph_ok);

  c_hold_pd :
  cover property (@(posedge clk) disable iff (!rst_n) p_head_valid && ph_ok && !pd_ok);

  c_hold_nph :
  cover property (@(posedge clk) disable iff (!rst_n) np_head_valid && np_head_eligible && !nph_ok);

  c_hold_npd :
  cover property (@(posedge clk) disable iff (!rst_n) np_head_valid && np_head_eligible && nph_ok && !npd_ok);

  c_hold_cplh :
  cover property (@(posedge clk) disable iff (!rst_n) cpl_head && cpl_eligible && !cplh_ok);

  c_hold_cpld :
  cover property (@(posedge clk) disable iff (!rst_n) cpl_head && cpl_eligible && cplh_ok && !cpld_ok);

  // ===========================================================================
  // Ordering
  // ===========================================================================
  c_np_behind_posted :
  cover property (@(posedge clk) disable iff (!rst_n) np_head_valid && !np_head_eligible);

  c_cpl_behind_posted :
  cover property (@(posedge clk) disable iff (!rst_n) cpl_head && !cpl_eligible);

  c_cpl_ro_passes_posted :
  cover property (@(posedge clk) disable iff (!rst_n) cpl_take && cpl_relaxed && !cpl_met && !cpl_reached);

  c_npq_full :
  cover property (@(posedge clk) disable iff (!rst_n) np_full && np_valid);

  // ===========================================================================
  // Link down and stall
  // ===========================================================================
  c_posted_sunk :
  cover property (@(posedge clk) disable iff (!rst_n) p_sink);

  c_cpl_sunk :
  cover property (@(posedge clk) disable iff (!rst_n) cpl_sink);

  c_tx_stall :
  cover property (@(posedge clk) disable iff (!rst_n) stall);

endmodule

bind snd_ds_sched snd_ds_sched_cov u_cov (
    .clk             (clk),
    .rst_n           (rst_n),
    .tx_valid        (tx.valid),
    .tx_ready        (tx.ready),
    .tx_sop          (tx.sop),
    .tx_hdr          (tx.hdr),
    .p_head_valid    (p_head_valid),
    .np_head_valid   (np_head_valid),
    .np_head_eligible(np_head_eligible),
    .cpl_head        (cpl_head),
    .cpl_eligible    (cpl_eligible),
    .cpl_met         (cpl_met_q),
    .cpl_reached     (cpl_reached),
    .cpl_relaxed     (cpl_relaxed),
    .cpl_take        (cpl_take),
    .ph_ok           (ph_ok),
    .pd_ok           (pd_ok),
    .nph_ok          (nph_ok),
    .npd_ok          (npd_ok),
    .cplh_ok         (cplh_ok),
    .cpld_ok         (cpld_ok),
    .np_full         (np_full),
    .np_valid        (np_req.valid),
    .p_sink          (p_sink),
    .cpl_sink        (cpl_sink),
    .stall           (stall_q)
);
