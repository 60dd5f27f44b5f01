// =============================================================================
// snd_cont_bound_fv.sv
// Containment gate bound at the unit interface
// =============================================================================

module snd_cont_bound_fv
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
  // Gate within one cycle of detection
  // ===========================================================================
  // Only the unit's ports are read, so the proof does not depend on how the
  // unit releases a port. The gate in cycle d+1 keeps every unit from
  // presenting a new transfer of the port at AXI from cycle d+2.
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    port_state_e state;
    err_vec_t    events;
    err_vec_t    mask;
    logic        surprise;
    logic        triggered;
    port_state_e state_q;
    logic        triggered_q;
    logic        surprise_q;
    logic        flush_q;

    assign state = csr.state[p];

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

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        state_q     <= PST_DOWN;
        triggered_q <= 1'b0;
        surprise_q  <= 1'b0;
        flush_q     <= 1'b0;
      end else begin
        state_q     <= state;
        triggered_q <= triggered;
        surprise_q  <= surprise;
        flush_q     <= ctl[p].flush;
      end
    end

    always_comb begin
      if (checking && rst_n) begin
        // Gated and inactive in the cycle after detection
        assert (!triggered_q || (ctl[p].gate && !ctl[p].active));
        assert (!surprise_q || (ctl[p].gate && ctl[p].flush));

        // Gate held for as long as the port is out of NORMAL
        assert (ctl[p].gate == (state != PST_NORMAL));
        assert (ctl[p].active == (state == PST_NORMAL));
        assert (!ctl[p].active || ctl[p].link_up);

        // One flush pulse as the port leaves NORMAL
        assert (ctl[p].flush == ((state_q == PST_NORMAL) && (state != PST_NORMAL)));
        assert (!flush_q || !ctl[p].flush);
      end
      if (started && reset_q) begin
        assert (ctl[p].gate && !ctl[p].active && !ctl[p].flush && link_disable[p]);
      end
    end
  end

endmodule
