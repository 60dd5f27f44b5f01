// =============================================================================
// snd_containment_fv.sv
// Proof harness and gate properties of containment
// =============================================================================

module snd_containment_fv
  import snd_pkg::*;
(
  input logic                          clk,
  input logic                          rst_n,

  // Modes and register writes
  input trigger_e [NUM_PORTS-1:0]      trigger,
  input err_vec_t [NUM_PORTS-1:0]      err_mask,
  input err_vec_t [NUM_PORTS-1:0]      err_clear,
  input logic     [NUM_PORTS-1:0]      log_clear,
  input logic     [NUM_PORTS-1:0]      release_port,

  // Error sources, rx, tracker, scheduler, host, dma
  input err_vec_t [NUM_PORTS-1:0][4:0] source_err,
  input logic     [NUM_PORTS-1:0][4:0] source_hdr_valid,

  // Link and drain
  input logic     [NUM_PORTS-1:0]      dl_up,
  input logic     [NUM_PORTS-1:0]      drained
);

  localparam int SOURCES = 5;

  snd_cfg_if cfg ();
  snd_csr_if csr ();
  snd_ctl_if ctl       [NUM_PORTS] ();
  snd_err_if err_rx    [NUM_PORTS] ();
  snd_err_if err_trk   [NUM_PORTS] ();
  snd_err_if err_sched [NUM_PORTS] ();
  snd_err_if err_host  [NUM_PORTS] ();
  snd_err_if err_dma   [NUM_PORTS] ();

  logic [NUM_PORTS-1:0] link_disable;
  logic                 irq_err;

  // ===========================================================================
  // Unit
  // ===========================================================================
  always_comb begin
    cfg.port = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      cfg.port[p].trigger = trigger[p];
    end
    cfg.glb  = '0;
    cfg.tick = 1'b0;
  end

  assign csr.err_mask     = err_mask;
  assign csr.err_clear    = err_clear;
  assign csr.log_clear    = log_clear;
  assign csr.release_port = release_port;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_src
    assign ctl[p].drained         = drained[p];
    assign err_rx[p].err          = source_err[p][0];
    assign err_trk[p].err         = source_err[p][1];
    assign err_sched[p].err       = source_err[p][2];
    assign err_host[p].err        = source_err[p][3];
    assign err_dma[p].err         = source_err[p][4];
    assign err_rx[p].hdr_valid    = source_hdr_valid[p][0];
    assign err_trk[p].hdr_valid   = source_hdr_valid[p][1];
    assign err_sched[p].hdr_valid = source_hdr_valid[p][2];
    assign err_host[p].hdr_valid  = source_hdr_valid[p][3];
    assign err_dma[p].hdr_valid   = source_hdr_valid[p][4];
    assign err_rx[p].hdr          = '0;
    assign err_trk[p].hdr         = '0;
    assign err_sched[p].hdr       = '0;
    assign err_host[p].hdr        = '0;
    assign err_dma[p].hdr         = '0;
  end

  snd_containment u_cont (
    .clk          (clk),
    .rst_n        (rst_n),
    .cfg          (cfg),
    .ctl          (ctl),
    .err_rx       (err_rx),
    .err_trk      (err_trk),
    .err_sched    (err_sched),
    .err_host     (err_host),
    .err_dma      (err_dma),
    .csr          (csr),
    .dl_up        (dl_up),
    .link_disable (link_disable),
    .irq_err      (irq_err)
  );

  // ===========================================================================
  // Reset
  // ===========================================================================
  logic started = 1'b0;
  logic checking;
  logic reset_q;

  always_ff @(posedge clk) begin
    started  <= 1'b1;
    checking <= started && rst_n;
    reset_q  <= !rst_n;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
  end

  // ===========================================================================
  // Per-port properties
  // ===========================================================================
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    port_state_e state;
    logic        gate;
    logic        active;
    logic        flush;
    logic        link_up;
    err_vec_t    events;
    err_vec_t    mask;
    logic        triggered;
    logic        contain;
    logic        surprise;

    port_state_e state_q;
    logic        link_disable_q;
    logic        triggered_q;
    logic        contain_q;
    logic        surprise_q;
    logic        flush_q;
    logic        dl_up_q;
    logic        enter_ok_q;
    logic        enter_now_q;
    err_vec_t    events_q;
    err_vec_t    kept_q;
    logic        seen_low;
    logic        seen_drained;
    logic        seen_release;
    logic        fall_due;
    logic        fall_due_q;

    assign state   = csr.state[p];
    assign gate    = ctl[p].gate;
    assign active  = ctl[p].active;
    assign flush   = ctl[p].flush;
    assign link_up = ctl[p].link_up;

    // Events and trigger classes as the error table gives them
    always_comb begin
      events = '0;
      for (int source = 0; source < SOURCES; source++) begin
        events = events | source_err[p][source];
      end
      surprise = (state == PST_NORMAL) && !dl_up[p];
      if (surprise) begin
        events[ERR_LINK_DOWN] = 1'b1;
      end

      case (trigger[p])
        TRIG_ANY_UNCOR:  mask = ERR_UNCOR_MASK;
        TRIG_FATAL_ONLY: mask = ERR_FATAL_MASK;
        default:         mask = '0;
      endcase
    end

    assign triggered = (events & mask) != '0;
    assign contain   = triggered && (state != PST_CONTAINED);

    // Every hold-down condition met, so link_disable falls in the next cycle
    assign fall_due = link_disable[p] && !contain && (seen_low || !dl_up[p]) && (seen_drained || drained[p]) &&
                      ((state != PST_CONTAINED) || seen_release || release_port[p]);

    // Hold-down conditions met since link_disable last rose
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        seen_low     <= 1'b0;
        seen_drained <= 1'b0;
        seen_release <= 1'b0;
      end else if (contain || surprise || !link_disable[p]) begin
        seen_low     <= (link_disable[p] && seen_low) || !dl_up[p];
        seen_drained <= 1'b0;
        seen_release <= 1'b0;
      end else begin
        seen_low     <= seen_low || !dl_up[p];
        seen_drained <= seen_drained || drained[p];
        seen_release <= (state == PST_CONTAINED) && (seen_release || release_port[p]);
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        state_q        <= PST_DOWN;
        link_disable_q <= 1'b1;
        triggered_q    <= 1'b0;
        contain_q      <= 1'b0;
        surprise_q     <= 1'b0;
        flush_q        <= 1'b0;
        dl_up_q        <= 1'b0;
        enter_ok_q     <= 1'b0;
        enter_now_q    <= 1'b0;
        fall_due_q     <= 1'b0;
        events_q       <= '0;
        kept_q         <= '0;
      end else begin
        state_q        <= state;
        link_disable_q <= link_disable[p];
        triggered_q    <= triggered;
        contain_q      <= contain;
        surprise_q     <= surprise;
        flush_q        <= flush;
        dl_up_q        <= dl_up[p];
        enter_ok_q     <= (state == PST_DOWN) && !link_disable[p] && dl_up[p];
        enter_now_q    <= (state == PST_DOWN) && !link_disable[p] && dl_up[p] && !triggered;
        fall_due_q     <= fall_due;
        events_q       <= events;
        kept_q         <= csr.err_status[p] & ~err_clear[p];
      end
    end

    always_comb begin
      if (checking && rst_n) begin
        // Gate and flush
        assert (!triggered_q || (gate && !active));
        assert (!contain_q || (link_disable[p] && (state == PST_CONTAINED)));
        assert (gate == (state != PST_NORMAL));
        assert (active == (state == PST_NORMAL));
        assert (flush == ((state_q == PST_NORMAL) && (state != PST_NORMAL)));
        assert (!flush_q || !flush);
        assert (!surprise_q || ((state != PST_NORMAL) && flush && csr.err_status[p][ERR_LINK_DOWN]));

        // Link hold-down
        if (link_disable_q && !link_disable[p]) begin
          assert (seen_low && seen_drained);
          assert ((state_q != PST_CONTAINED) || seen_release);
          assert (state == PST_DOWN);
        end
        assert (!fall_due_q || !link_disable[p]);
        assert ((state != PST_NORMAL) || (state_q == PST_NORMAL) || enter_ok_q);
        assert ((state != PST_NORMAL) || (!link_disable[p] && link_up));
        assert (!enter_now_q || ((state == PST_NORMAL) && link_up));
        assert (!link_up || dl_up_q);
        assert (!csr.release_pending[p] || (state == PST_CONTAINED));
        assert ((state_q != PST_CONTAINED) || (state == PST_CONTAINED) || !link_disable[p]);

        // Status bits
        assert ((csr.err_status[p] & events_q) == events_q);
        assert ((csr.err_status[p] & kept_q) == kept_q);
      end
      if (started && reset_q) begin
        assert (link_disable[p] && (state == PST_DOWN) && gate && !active && !flush && !link_up);
      end
    end
  end

endmodule
