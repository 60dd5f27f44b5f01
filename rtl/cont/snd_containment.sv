// =============================================================================
// snd_containment.sv
// Error classes, first-error log and per-port containment
// =============================================================================

module snd_containment
  import snd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    snd_cfg_if.unit cfg,
    snd_ctl_if.cont ctl[NUM_PORTS],

    // Error sources
    snd_err_if.dst err_rx   [NUM_PORTS],
    snd_err_if.dst err_trk  [NUM_PORTS],
    snd_err_if.dst err_sched[NUM_PORTS],
    snd_err_if.dst err_host [NUM_PORTS],
    snd_err_if.dst err_dma  [NUM_PORTS],

    snd_csr_if.cont csr,

    // Link control
    input  logic [NUM_PORTS-1:0] dl_up,
    output logic [NUM_PORTS-1:0] link_disable,

    output logic irq_err
);

  localparam int SOURCES = 5;

  err_vec_t [NUM_PORTS-1:0] port_events;
  logic     [NUM_PORTS-1:0] port_gate;
  logic     [NUM_PORTS-1:0] port_active;
  logic     [NUM_PORTS-1:0] port_flush;
  logic     [NUM_PORTS-1:0] port_drained;
  logic     [NUM_PORTS-1:0] irq_port;
  logic                     irq_q;

  // Lowest error code of a vector
  function automatic err_code_e first_code(input err_vec_t errors);
    err_code_e code;
    code = ERR_MALFORMED;
    for (int bit_index = ERR_NUM - 1; bit_index >= 0; bit_index--) begin
      if (errors[bit_index]) begin
        code = err_code_e'(bit_index);
      end
    end
    return code;
  endfunction

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    err_vec_t                                   source_err       [SOURCES];
    logic        [  SOURCES-1:0]                source_hdr_valid;
    logic        [  SOURCES-1:0][TLP_HDR_W-1:0] source_hdr;

    logic                                       surprise_down;
    err_vec_t                                   events;
    err_vec_t                                   trigger_mask;
    logic                                       contain;

    port_state_e                                state_q;
    port_state_e                                state_d;
    logic                                       link_disable_q;
    logic                                       link_disable_d;
    logic                                       link_up_q;
    logic                                       gate_q;
    logic                                       contained_q;
    logic                                       active_q;
    logic                                       flush_q;
    logic                                       seen_low_q;
    logic                                       seen_low_d;
    logic                                       drained_q;
    logic                                       drained_d;
    logic                                       release_q;
    logic                                       release_d;
    logic                                       seen_low_now;
    logic                                       drained_now;
    logic                                       release_now;
    logic                                       hold_over;
    logic                                       enter_normal;

    err_vec_t                                   status_q;
    logic                                       log_valid_q;
    err_code_e                                  log_code_q;
    logic        [TLP_HDR_W-1:0]                log_hdr_q;
    logic                                       log_take;
    err_code_e                                  log_code_d;
    logic        [TLP_HDR_W-1:0]                log_hdr_d;

    // =========================================================================
    // Event collection
    // =========================================================================
    assign source_err[0]       = err_rx[p].err;
    assign source_err[1]       = err_trk[p].err;
    assign source_err[2]       = err_sched[p].err;
    assign source_err[3]       = err_host[p].err;
    assign source_err[4]       = err_dma[p].err;
    assign source_hdr_valid[0] = err_rx[p].hdr_valid;
    assign source_hdr_valid[1] = err_trk[p].hdr_valid;
    assign source_hdr_valid[2] = err_sched[p].hdr_valid;
    assign source_hdr_valid[3] = err_host[p].hdr_valid;
    assign source_hdr_valid[4] = err_dma[p].hdr_valid;
    assign source_hdr[0]       = err_rx[p].hdr;
    assign source_hdr[1]       = err_trk[p].hdr;
    assign source_hdr[2]       = err_sched[p].hdr;
    assign source_hdr[3]       = err_host[p].hdr;
    assign source_hdr[4]       = err_dma[p].hdr;

    // link_disable is always low in NORMAL, so any fall there is a surprise
    assign surprise_down       = (state_q == PST_NORMAL) && !dl_up[p];

    always_comb begin
      events = '0;
      for (int source = 0; source < SOURCES; source++) begin
        events = events | source_err[source];
      end
      events[ERR_LINK_DOWN] = events[ERR_LINK_DOWN] || surprise_down;
    end

    always_comb begin
      case (cfg.port[p].trigger)
        TRIG_ANY_UNCOR:  trigger_mask = ERR_UNCOR_MASK;
        TRIG_FATAL_ONLY: trigger_mask = ERR_FATAL_MASK;
        TRIG_OFF:        trigger_mask = '0;
        default:         trigger_mask = '0;
      endcase
    end

    assign port_events[p] = events;
    assign contain        = ((port_events[p] & trigger_mask) != '0) && (state_q != PST_CONTAINED);

    // =========================================================================
    // Port state and link hold-down
    // =========================================================================
    assign seen_low_now   = seen_low_q || !dl_up[p];
    assign drained_now    = drained_q || port_drained[p];
    assign release_now    = release_q || csr.release_port[p];
    assign hold_over      = seen_low_now && drained_now && ((state_q != PST_CONTAINED) || release_now);
    assign enter_normal   = (state_q == PST_DOWN) && !link_disable_q && dl_up[p];

    always_comb begin
      state_d        = state_q;
      link_disable_d = link_disable_q;
      seen_low_d     = seen_low_q;
      drained_d      = drained_q;
      release_d      = 1'b0;

      // A containment during a drain keeps the dl_up low already seen, so a
      // link that retrained while held down needs only the release.
      if (contain) begin
        state_d        = PST_CONTAINED;
        link_disable_d = 1'b1;
        seen_low_d     = seen_low_now;
        drained_d      = 1'b0;
      end else if (surprise_down) begin
        state_d        = PST_DRAINING;
        link_disable_d = 1'b1;
        seen_low_d     = 1'b1;
        drained_d      = 1'b0;
      end else if (link_disable_q) begin
        if (hold_over) begin
          state_d        = PST_DOWN;
          link_disable_d = 1'b0;
          seen_low_d     = 1'b0;
          drained_d      = 1'b0;
        end else begin
          seen_low_d = seen_low_now;
          drained_d  = drained_now;
          release_d  = release_now && (state_q == PST_CONTAINED);
        end
      end else if (enter_normal) begin
        state_d = PST_NORMAL;
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        state_q        <= PST_DOWN;
        link_disable_q <= 1'b1;
        seen_low_q     <= 1'b0;
        drained_q      <= 1'b0;
        release_q      <= 1'b0;
        link_up_q      <= 1'b0;
        gate_q         <= 1'b1;
        contained_q    <= 1'b0;
        active_q       <= 1'b0;
        flush_q        <= 1'b0;
      end else begin
        state_q        <= state_d;
        link_disable_q <= link_disable_d;
        seen_low_q     <= seen_low_d;
        drained_q      <= drained_d;
        release_q      <= release_d;
        link_up_q      <= dl_up[p] && (link_up_q || enter_normal);
        gate_q         <= state_d != PST_NORMAL;
        contained_q    <= state_d == PST_CONTAINED;
        active_q       <= state_d == PST_NORMAL;
        flush_q        <= (state_q == PST_NORMAL) && (state_d != PST_NORMAL);
      end
    end

    assign port_drained[p]        = ctl[p].drained;
    assign port_gate[p]           = gate_q;
    assign port_active[p]         = active_q;
    assign port_flush[p]          = flush_q;
    assign ctl[p].link_up         = link_up_q;
    assign ctl[p].active          = port_active[p];
    assign ctl[p].gate            = port_gate[p];
    assign ctl[p].contained       = contained_q;
    assign ctl[p].flush           = port_flush[p];
    assign link_disable[p]        = link_disable_q;
    assign csr.state[p]           = state_q;
    assign csr.link_up[p]         = link_up_q;
    assign csr.release_pending[p] = release_q;

    // =========================================================================
    // Status and first-error log
    // =========================================================================
    // Sources are taken in a fixed order when several log in one cycle. A
    // headerless error of the same source and cycle never names the header.
    always_comb begin
      log_take   = 1'b0;
      log_code_d = ERR_MALFORMED;
      log_hdr_d  = source_hdr[0];
      for (int source = SOURCES - 1; source >= 0; source--) begin
        if (source_hdr_valid[source] && ((source_err[source] & ERR_HDR_MASK) != '0)) begin
          log_take   = 1'b1;
          log_code_d = first_code(source_err[source] & ERR_HDR_MASK);
          log_hdr_d  = source_hdr[source];
        end
      end
    end

    // LOG_HDR is readable before the first error, so the header is reset too.
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        status_q    <= '0;
        log_valid_q <= 1'b0;
        log_code_q  <= ERR_MALFORMED;
        log_hdr_q   <= '0;
      end else begin
        status_q <= (status_q & ~csr.err_clear[p]) | port_events[p];
        if (log_take && (!log_valid_q || csr.log_clear[p])) begin
          log_valid_q <= 1'b1;
          log_code_q  <= log_code_d;
          log_hdr_q   <= log_hdr_d;
        end else if (csr.log_clear[p]) begin
          log_valid_q <= 1'b0;
        end
      end
    end

    assign csr.err_status[p] = status_q;
    assign csr.log_valid[p]  = log_valid_q;
    assign csr.log_code[p]   = log_code_q;
    assign csr.log_hdr[p]    = log_hdr_q;

    assign irq_port[p]       = (status_q & ~csr.err_mask[p]) != '0;
  end

  // ===========================================================================
  // Error interrupt
  // ===========================================================================
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      irq_q <= 1'b0;
    end else begin
      irq_q <= irq_port != '0;
    end
  end

  assign irq_err = irq_q;

endmodule
